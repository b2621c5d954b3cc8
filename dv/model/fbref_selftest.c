#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "fbref.h"

static int passed;
static int failed;
static int verbose;

static void check(int condition, const char *name) {
  if (condition) {
    passed++;
    if (verbose) printf("pass %s\n", name);
  } else {
    failed++;
    printf("FAIL %s\n", name);
  }
}

static uint32_t random_state = 1;

static uint32_t random_next(void) {
  random_state ^= random_state << 13;
  random_state ^= random_state >> 17;
  random_state ^= random_state << 5;
  return random_state;
}

static int random_below(int limit) { return (int)(random_next() % (uint32_t)limit); }

static int bits_equal(const fb_bits_t *b, const char *expected) {
  size_t i, n = strlen(expected);
  if (b->bits != n) return 0;
  for (i = 0; i < n; i++)
    if (fb_bits_get(b, i) != expected[i] - '0') return 0;
  return 1;
}

static char *repeat(char *buffer, char ch, int count, const char *tail) {
  memset(buffer, ch, (size_t)count);
  strcpy(buffer + count, tail);
  return buffer;
}

/* known answers */

static void test_crc(void) {
  const char *text = "123456789";
  uint32_t crc = ~fb_crc32(0xFFFFFFFFu, (const uint8_t *)text, 9);
  check(crc == 0xCBF43926u, "crc32 of 123456789 is cbf43926");
}

static void test_constants(void) {
  int t1, t2, t3;
  fb_line_params_t p;
  fb_default_thresholds(8, &t1, &t2, &t3);
  check(t1 == 3 && t2 == 7 && t3 == 21, "default thresholds at 8 bits are 3 7 21");
  fb_default_thresholds(12, &t1, &t2, &t3);
  check(t1 == 18 && t2 == 67 && t3 == 276, "default thresholds at 12 bits are 18 67 276");
  fb_default_thresholds(16, &t1, &t2, &t3);
  check(t1 == 18 && t2 == 67 && t3 == 276, "default thresholds at 16 bits are 18 67 276");
  fb_default_thresholds(10, &t1, &t2, &t3);
  check(t1 == 6 && t2 == 19 && t3 == 72, "default thresholds at 10 bits are 6 19 72");
  fb_line_params(&p, 8, 0, 3, 7, 21, 8);
  check(p.range == 256 && p.qbpp == 8 && p.limit == 32 && p.initial_a == 4, "8 bits near 0 constants");
  fb_line_params(&p, 8, 2, 3, 7, 21, 8);
  check(p.range == 52 && p.qbpp == 6 && p.limit == 32 && p.initial_a == 2, "8 bits near 2 constants");
  fb_line_params(&p, 16, 0, 18, 67, 276, 8);
  check(p.range == 65536 && p.qbpp == 16 && p.limit == 64 && p.initial_a == 1024, "16 bits near 0 constants");
  fb_line_params(&p, 16, 15, 18, 67, 276, 8);
  check(p.range == 2116 && p.qbpp == 12 && p.limit == 64 && p.initial_a == 33, "16 bits near 15 constants");
  fb_line_params(&p, 12, 3, 18, 67, 276, 8);
  check(p.range == 586 && p.qbpp == 10 && p.limit == 48 && p.initial_a == 9, "12 bits near 3 constants");
  check(fb_context_row(0, 0) == 0 && fb_context_row(0, 4) == 4 && fb_context_row(1, -4) == 5 &&
            fb_context_row(4, 4) == 40 && fb_context_row(2, 0) == 18,
        "context row numbering");
}

static void test_golomb(void) {
  fb_bits_t b;
  char expected[80];
  fb_bits_init(&b);
  fb_golomb_put(&b, 5, 1, 32, 8);
  check(bits_equal(&b, "0011"), "golomb 5 k1 is 0011");
  fb_bits_free(&b);
  fb_golomb_put(&b, 0, 0, 32, 8);
  check(bits_equal(&b, "1"), "golomb 0 k0 is 1");
  fb_bits_free(&b);
  fb_golomb_put(&b, 22, 0, 32, 8);
  check(bits_equal(&b, repeat(expected, '0', 22, "1")), "golomb 22 k0 limit 32 is 22 zeros and a one");
  fb_bits_free(&b);
  fb_golomb_put(&b, 23, 0, 32, 8);
  check(bits_equal(&b, repeat(expected, '0', 23, "100010110")), "golomb 23 k0 limit 32 escapes with 22 in 8 bits");
  fb_bits_free(&b);
  fb_golomb_put(&b, 100, 0, 32, 8);
  check(bits_equal(&b, repeat(expected, '0', 23, "101100011")), "golomb 100 k0 limit 32 escapes with 99");
  fb_bits_free(&b);
  fb_golomb_put(&b, 65535, 0, 64, 16);
  check(bits_equal(&b, repeat(expected, '0', 47, "11111111111111110")) && b.bits == 64,
        "golomb escape at 16 bits is 64 bits long");
  fb_bits_free(&b);
  fb_golomb_put(&b, 46 << 3 | 5, 3, 64, 16);
  check(bits_equal(&b, repeat(expected, '0', 46, "1101")), "golomb 373 k3 limit 64 is 46 zeros 1 101");
  fb_bits_free(&b);
}

/* run mode and the two worked examples, expected bits worked out by hand */

static int line_case(int bits, int near, const uint16_t *source, const uint16_t *above, int sw,
                     const char *expected, const uint16_t *expected_recon, int expected_run_index) {
  fb_line_params_t p;
  fb_state_t st, st_dec;
  fb_bits_t b;
  uint16_t recon[FB_SW_MAX], decoded[FB_SW_MAX];
  int t1, t2, t3, raw, ok;
  fb_default_thresholds(bits, &t1, &t2, &t3);
  fb_line_params(&p, bits, near, t1, t2, t3, sw);
  fb_state_reset(&st, &p);
  st_dec = st;
  fb_bits_init(&b);
  fb_encode_line(&p, source, above, &st, &b, recon, &raw);
  ok = bits_equal(&b, expected) && !raw && st.run_index == expected_run_index;
  if (expected_recon) ok = ok && memcmp(recon, expected_recon, (size_t)sw * 2) == 0;
  ok = ok && fb_decode_line(&p, b.data, b.bits, 0, above, &st_dec, decoded) == FB_OK;
  ok = ok && memcmp(decoded, recon, (size_t)sw * 2) == 0 && st_dec.run_index == st.run_index;
  fb_bits_free(&b);
  return ok;
}

static void test_run_mode(void) {
  uint16_t flat[8] = {77, 77, 77, 77, 77, 77, 77, 77};
  uint16_t example0[8] = {50, 50, 50, 50, 50, 50, 60, 63};
  uint16_t above0[8] = {50, 50, 50, 50, 50, 50, 50, 50};
  uint16_t example2_src[8] = {101, 104, 103, 109, 108, 120, 113, 90};
  uint16_t example2_above[8] = {100, 102, 104, 106, 108, 110, 112, 114};
  uint16_t example2_recon[8] = {100, 105, 105, 110, 110, 120, 115, 90};
  uint16_t edge_src[8] = {9, 9, 9, 9, 9, 9, 9, 30};
  uint16_t edge_above[8] = {9, 9, 9, 9, 9, 9, 9, 9};
  check(line_case(8, 0, flat, flat, 8, "", flat, 6), "flat line codes no bits and leaves RUNindex 6");
  check(line_case(8, 0, example0, above0, 8, "111110000001110101", example0, 4),
        "worked example at 8 bits near 0");
  {
    fb_line_params_t p;
    fb_state_t st;
    fb_bits_t b;
    uint16_t recon[8];
    int raw;
    fb_line_params(&p, 8, 0, 3, 7, 21, 8);
    fb_state_reset(&st, &p);
    fb_bits_init(&b);
    fb_encode_line(&p, example0, above0, &st, &b, recon, &raw);
    check(st.ri[1].a == 13 && st.ri[1].n == 2 && st.ri[1].nn == 0 && st.regular[7][0].a == 7 &&
              st.regular[7][0].b == -1 && st.regular[7][0].c == -1 && st.regular[7][0].n == 2 &&
              b.data[0] == 0xF8 && b.data[1] == 0x1D && b.data[2] == 0x40,
          "worked example at 8 bits near 0: contexts after the line and payload bytes");
    fb_bits_free(&b);
  }
  check(line_case(8, 2, example2_src, example2_above, 8, "1011100111000101000000000001", example2_recon, 0),
        "worked example at 8 bits near 2");
  /* run of 7 interrupted at the last pixel: 1111 (J 0 0 0 0), 1 (J 1), 0, 1 in J[5] = 1 bit */
  check(line_case(8, 0, edge_src, edge_above, 8, "11111010000000000101", edge_src, 4), "run interrupted at the stripe edge");
}

/* random frames */

static void make_frame(uint16_t *frame, int width, int height, int bits, int style) {
  int maxval = (1 << bits) - 1;
  int x, y;
  int base = random_below(maxval + 1);
  for (y = 0; y < height; y++) {
    int row_style = style == 4 ? random_below(4) : style;
    int amplitude = 1 << random_below(bits);
    for (x = 0; x < width; x++) {
      int v;
      switch (row_style) {
        case 0: /* flat with rare marks */
          v = random_below(40) == 0 ? random_below(maxval + 1) : base;
          break;
        case 1: /* ramp with noise */
          v = (base + x * (1 + y % 5) + y * 3 + random_below(amplitude) - amplitude / 2);
          break;
        case 2: /* full range noise */
          v = random_below(maxval + 1);
          break;
        default: /* text on a dark field: full scale jumps */
          v = ((x / 3 + y / 2) % 7 == 0) ? maxval : (random_below(8) == 0 ? 0 : maxval / 16);
          break;
      }
      if (v < 0) v = 0;
      if (v > maxval) v = maxval;
      frame[(size_t)y * width + x] = (uint16_t)v;
    }
  }
}

static int compare_dumps(FILE *enc, FILE *dec) {
  char a[256], b[256];
  int lines = 0;
  rewind(enc);
  rewind(dec);
  for (;;) {
    char *ra = fgets(a, sizeof(a), enc);
    char *rb = fgets(b, sizeof(b), dec);
    if (!ra || !rb) return (!ra && !rb) ? lines : -1;
    if (strcmp(a + 3, b + 3) != 0) return -1;
    lines++;
  }
}

typedef struct {
  int ok;
  int exact;
  int bound;
  int dumps;
  fb_counters_t counters;
} round_trip_t;

static round_trip_t round_trip(const fb_frame_config_t *cfg, const uint16_t *frame, const int *near_map) {
  fb_packet_list_t packets;
  fb_decoded_frame_t *frames;
  int frame_count;
  round_trip_t r;
  size_t pixels = (size_t)cfg->width * cfg->height;
  uint16_t *recon = (uint16_t *)malloc(pixels * sizeof(uint16_t));
  FILE *enc_dump = tmpfile();
  FILE *dec_dump = tmpfile();
  size_t i;
  memset(&r, 0, sizeof(r));
  fb_packet_list_init(&packets);
  if (fb_encode_frame(cfg, frame, near_map, &packets, recon, enc_dump) < 0) {
    free(recon);
    return r;
  }
  fb_decode_stream(&packets, cfg->lanes, 16, &frames, &frame_count, &r.counters, dec_dump);
  r.ok = frame_count == 1 && r.counters.lines_decoded == (long)cfg->height * cfg->lanes &&
         r.counters.concealed_lines == 0 && r.counters.crc_errors == 0 && r.counters.decode_errors == 0;
  if (frame_count == 1) {
    r.exact = memcmp(frames[0].pixels, recon, pixels * 2) == 0;
    r.bound = 1;
    for (i = 0; i < pixels; i++) {
      int stripe = (int)(i % cfg->width) / (cfg->width / cfg->lanes);
      int y = (int)(i / cfg->width);
      int near = near_map ? near_map[y * cfg->lanes + stripe]
                          : (((cfg->lock_mask >> stripe) & 1u) ? 0 : cfg->near_ceiling);
      int error = (int)frames[0].pixels[i] - (int)frame[i];
      if (error < -near || error > near) r.bound = 0;
    }
  }
  r.dumps = compare_dumps(enc_dump, dec_dump);
  fclose(enc_dump);
  fclose(dec_dump);
  for (i = 0; i < (size_t)frame_count; i++) fb_decoded_free(&frames[i]);
  free(frames);
  fb_packet_list_free(&packets);
  free(recon);
  return r;
}

static void test_round_trips(void) {
  int bits, near, style;
  char name[128];
  fb_stats_t before = fb_stats;
  for (bits = 8; bits <= 16; bits++) {
    for (near = 0; near <= 15; near++) {
      fb_frame_config_t cfg;
      uint16_t *frame;
      int ok = 1;
      memset(&cfg, 0, sizeof(cfg));
      cfg.width = 64;
      cfg.height = 20;
      cfg.bits = bits;
      cfg.lanes = 2;
      cfg.restart_lines = 8;
      cfg.near_ceiling = near;
      cfg.lock_mask = (bits + near) % 3 == 0 ? 1u : 0u;
      cfg.frame_number = bits * 16 + near;
      frame = (uint16_t *)malloc((size_t)cfg.width * cfg.height * sizeof(uint16_t));
      for (style = 0; style < 5; style++) {
        round_trip_t r;
        make_frame(frame, cfg.width, cfg.height, bits, style);
        r = round_trip(&cfg, frame, NULL);
        if (!(r.ok && r.exact && r.bound && r.dumps > 0)) {
          printf("  bits %d near %d style %d: decode %d exact %d bound %d dumps %d\n", bits, near, style, r.ok,
                 r.exact, r.bound, r.dumps);
          ok = 0;
        }
      }
      free(frame);
      snprintf(name, sizeof(name), "round trip at %d bits near %d", bits, near);
      check(ok, name);
    }
  }

  /* NEAR moving by line inside bands, thresholds from registers */
  for (bits = 8; bits <= 16; bits += 4) {
    fb_frame_config_t cfg;
    uint16_t *frame;
    int *near_map;
    int i, ok = 1;
    memset(&cfg, 0, sizeof(cfg));
    cfg.width = 128;
    cfg.height = 40;
    cfg.bits = bits;
    cfg.lanes = 4;
    cfg.restart_lines = 0;
    cfg.t1 = 2;
    cfg.t2 = 9;
    cfg.t3 = 40;
    frame = (uint16_t *)malloc((size_t)cfg.width * cfg.height * sizeof(uint16_t));
    near_map = (int *)malloc((size_t)cfg.height * cfg.lanes * sizeof(int));
    for (i = 0; i < cfg.height * cfg.lanes; i++) near_map[i] = random_below(16);
    for (style = 0; style < 5; style++) {
      round_trip_t r;
      make_frame(frame, cfg.width, cfg.height, bits, style);
      r = round_trip(&cfg, frame, near_map);
      ok = ok && r.ok && r.exact && r.bound && r.dumps > 0;
    }
    snprintf(name, sizeof(name), "round trip at %d bits with NEAR changing every line", bits);
    check(ok, name);
    free(frame);
    free(near_map);
  }

  check(fb_stats.escapes > before.escapes, "random frames reach length-limited escapes");
  check(fb_stats.wraps > before.wraps, "random frames reach the decoder's modulo wrap");
  check(fb_stats.halvings > before.halvings && fb_stats.ri_halvings > before.ri_halvings,
        "random frames reach context halving");
  check(fb_stats.interruptions[0] > before.interruptions[0] && fb_stats.interruptions[1] > before.interruptions[1],
        "random frames reach both run interruption types");
  check(fb_stats.eol_runs > before.eol_runs && fb_stats.empty_lines > before.empty_lines,
        "random frames reach end-of-line runs and empty payloads");
  check(fb_stats.raw_lines > before.raw_lines, "random frames reach raw lines");
  if (verbose)
    printf("escapes %ld wraps %ld halvings %ld/%ld interruptions %ld/%ld eol runs %ld raw %ld empty %ld\n",
           fb_stats.escapes - before.escapes, fb_stats.wraps - before.wraps, fb_stats.halvings - before.halvings,
           fb_stats.ri_halvings - before.ri_halvings, fb_stats.interruptions[0] - before.interruptions[0],
           fb_stats.interruptions[1] - before.interruptions[1], fb_stats.eol_runs - before.eol_runs,
           fb_stats.raw_lines - before.raw_lines, fb_stats.empty_lines - before.empty_lines);
}

/* a half-scale checkerboard sends every line raw; one of 0 and MAXVAL would not, because
   modulo reduction turns its full-scale errors into errors of one */

static void test_checkerboard(void) {
  fb_frame_config_t cfg;
  uint16_t frame[64 * 16];
  fb_packet_list_t packets;
  uint16_t recon[64 * 16];
  int x, y, i, all_raw = 1;
  round_trip_t r;
  memset(&cfg, 0, sizeof(cfg));
  cfg.width = 64;
  cfg.height = 16;
  cfg.bits = 12;
  cfg.lanes = 2;
  cfg.restart_lines = 4;
  for (y = 0; y < 16; y++)
    for (x = 0; x < 64; x++) frame[y * 64 + x] = ((x + y) & 1) ? 2048 : 0;
  fb_packet_list_init(&packets);
  fb_encode_frame(&cfg, frame, NULL, &packets, recon, NULL);
  for (i = 0; i < packets.count; i++) {
    fb_header_t h;
    fb_header_unpack(packets.packets[i].beats, &h);
    if (!h.raw || h.length != 32 * 12 || packets.packets[i].beat_count != 2 + 3 + 1) all_raw = 0;
    if (h.ctx_reset != 1) all_raw = 0;
  }
  check(packets.count == 32 && all_raw, "checkerboard at 12 bits: every line raw, 384 bits, 6 beats, ctx reset");
  fb_packet_list_free(&packets);
  r = round_trip(&cfg, frame, NULL);
  check(r.ok && r.exact && r.bound && r.dumps > 0 && r.counters.raw_lines == 32,
        "checkerboard decodes exactly and context stores match");
}

/* header fields at their bit positions */

static void test_header(void) {
  fb_header_t h, g;
  uint8_t beats[32];
  memset(&h, 0, sizeof(h));
  h.frame = 0x1234;
  h.line = 0xABC;
  h.stripe = 5;
  h.near = 9;
  h.raw = 1;
  h.band_start = 0;
  h.ctx_reset = 1;
  h.length = 7680;
  h.width = 3840;
  h.height = 2160;
  h.bits = 12;
  h.lanes = 8;
  h.t1 = 18;
  h.t2 = 67;
  h.t3 = 276;
  h.p0 = 0xBEEF;
  fb_header_pack(&h, beats);
  check(beats[0] == 0x5A && beats[1] == 0xFB && beats[2] == 0x91 && beats[3] == 0x34 && beats[4] == 0x12 &&
            beats[5] == 0xBC && beats[6] == 0xDA && beats[7] == 0x02 && beats[8] == 0x00 && beats[9] == 0x1E,
        "header beat 0 bytes");
  check(beats[16] == 0x00 && beats[17] == 0x0F && beats[18] == 0x70 && beats[19] == 0x08 && beats[20] == 12 &&
            beats[21] == 8 && beats[22] == 18 && beats[23] == 0 && beats[28] == 0xEF && beats[29] == 0xBE,
        "header beat 1 bytes");
  fb_header_unpack(beats, &g);
  check(memcmp(&h, &g, sizeof(h)) == 0, "header unpack inverts pack");
}

/* losses, corruption and frame changes; expected counts follow the loss rules */

static void test_losses(void) {
  fb_frame_config_t cfg;
  uint16_t frame[64 * 20], recon[64 * 20];
  fb_packet_list_t packets, damaged;
  fb_decoded_frame_t *frames;
  fb_counters_t counters;
  int frame_count, i, x, y, ok;
  memset(&cfg, 0, sizeof(cfg));
  cfg.width = 64;
  cfg.height = 20;
  cfg.bits = 10;
  cfg.lanes = 2;
  cfg.restart_lines = 8;
  cfg.near_ceiling = 0;
  make_frame(frame, 64, 20, 10, 1);
  fb_packet_list_init(&packets);
  fb_encode_frame(&cfg, frame, NULL, &packets, recon, NULL);

  /* drop line 3 of stripe 1: lines 3..7 of stripe 1 concealed as copies of line 2 */
  fb_packet_list_init(&damaged);
  for (i = 0; i < packets.count; i++)
    if (i != 3 * 2 + 1) fb_packet_list_add(&damaged, packets.packets[i].beats, packets.packets[i].beat_count);
  fb_decode_stream(&damaged, 2, 16, &frames, &frame_count, &counters, NULL);
  ok = frame_count == 1 && counters.concealed_lines == 5 && counters.lost_lines == 5 && counters.crc_errors == 0 &&
       counters.lines_written == 40 && counters.lines_decoded == 35;
  for (y = 0; ok && y < 20; y++)
    for (x = 0; x < 64; x++) {
      uint16_t expected = frame[y * 64 + x];
      if (x >= 32 && y >= 3 && y <= 7) expected = frame[2 * 64 + x];
      if (frames[0].pixels[y * 64 + x] != expected) ok = 0;
    }
  check(ok, "lost packet: rest of the band concealed as the line above, next band exact");
  for (i = 0; i < frame_count; i++) fb_decoded_free(&frames[i]);
  free(frames);
  fb_packet_list_free(&damaged);

  /* flip one payload bit of line 10 stripe 0: CRC error, lines 10..15 of stripe 0 concealed */
  fb_packet_list_init(&damaged);
  for (i = 0; i < packets.count; i++) fb_packet_list_add(&damaged, packets.packets[i].beats, packets.packets[i].beat_count);
  damaged.packets[10 * 2].beats[2 * 16 + 3] ^= 0x10;
  fb_decode_stream(&damaged, 2, 16, &frames, &frame_count, &counters, NULL);
  ok = frame_count == 1 && counters.crc_errors == 1 && counters.concealed_lines == 6 && counters.lost_lines == 6;
  for (y = 10; ok && y < 16; y++)
    for (x = 0; x < 32; x++)
      if (frames[0].pixels[y * 64 + x] != frame[9 * 64 + x]) ok = 0;
  ok = ok && memcmp(frames[0].pixels + 16 * 64, frame + 16 * 64, 4 * 64 * 2) == 0;
  check(ok, "corrupted packet: CRC error counted, band concealed, resync at the next band");
  for (i = 0; i < frame_count; i++) fb_decoded_free(&frames[i]);
  free(frames);
  fb_packet_list_free(&damaged);

  /* frame cut after line 12, then a whole frame 1: the rest of frame 0 is lost, never written */
  fb_packet_list_init(&damaged);
  for (i = 0; i < 13 * 2; i++) fb_packet_list_add(&damaged, packets.packets[i].beats, packets.packets[i].beat_count);
  cfg.frame_number = 1;
  fb_encode_frame(&cfg, frame, NULL, &damaged, recon, NULL);
  fb_decode_stream(&damaged, 2, 16, &frames, &frame_count, &counters, NULL);
  ok = frame_count == 2 && counters.concealed_lines == 0 && counters.lost_lines == 14 && counters.frames == 2 &&
       counters.lines_written == 66 && memcmp(frames[1].pixels, frame, sizeof(frame)) == 0;
  for (y = 0; ok && y < 20; y++)
    if (frames[0].concealed[y * 2] != (y < 13 ? 0 : -1) || frames[0].concealed[y * 2 + 1] != (y < 13 ? 0 : -1)) ok = 0;
  check(ok, "frame change leaves the rest of the old frame unwritten, counted as lost, and decodes the new one");
  for (i = 0; i < frame_count; i++) fb_decoded_free(&frames[i]);
  free(frames);
  fb_packet_list_free(&damaged);

  /* encoder restarted at frame 0 after line 12 of frame 0: lower line starts a new frame */
  fb_packet_list_init(&damaged);
  for (i = 0; i < 13 * 2; i++) fb_packet_list_add(&damaged, packets.packets[i].beats, packets.packets[i].beat_count);
  for (i = 0; i < packets.count; i++) fb_packet_list_add(&damaged, packets.packets[i].beats, packets.packets[i].beat_count);
  fb_decode_stream(&damaged, 2, 16, &frames, &frame_count, &counters, NULL);
  ok = frame_count == 2 && counters.lost_lines == 14 && memcmp(frames[1].pixels, frame, sizeof(frame)) == 0;
  check(ok, "restarted encoder with the same frame number starts a new frame");
  for (i = 0; i < frame_count; i++) fb_decoded_free(&frames[i]);
  free(frames);
  fb_packet_list_free(&damaged);

  /* bad sync counts as a header error only; a wrong LANES field against the build too */
  fb_packet_list_init(&damaged);
  for (i = 0; i < packets.count; i++) fb_packet_list_add(&damaged, packets.packets[i].beats, packets.packets[i].beat_count);
  damaged.packets[5].beats[0] ^= 0x01;
  fb_decode_stream(&damaged, 2, 16, &frames, &frame_count, &counters, NULL);
  ok = counters.header_errors == 1 && counters.crc_errors == 0;
  for (i = 0; i < frame_count; i++) fb_decoded_free(&frames[i]);
  free(frames);
  fb_decode_stream(&packets, 4, 16, &frames, &frame_count, &counters, NULL);
  ok = ok && counters.header_errors == 40 && frame_count == 0;
  free(frames);
  fb_decode_stream(&packets, 2, 8, &frames, &frame_count, &counters, NULL);
  ok = ok && counters.header_errors == 40 && frame_count == 0;
  free(frames);
  check(ok, "header errors: bad sync, LANES other than the build's, BITS above MAX_BITS");
  fb_packet_list_free(&damaged);

  /* packet by packet through one lane state equals the stream decoder */
  {
    fb_state_t st;
    uint16_t above[32], line[32];
    fb_header_t h;
    ok = 1;
    memset(&st, 0, sizeof(st));
    for (i = 0; i < packets.count && ok; i++) {
      if (i % 2 != 1) continue;
      ok = fb_decode_packet(&packets.packets[i], above, &st, line, &h) == FB_OK && h.stripe == 1 &&
           memcmp(line, recon + h.line * 64 + 32, sizeof(line)) == 0;
      memcpy(above, line, sizeof(line));
    }
    check(ok, "packet decoder on stripe 1 matches the encoder's reconstruction");
  }

  /* packet file round trip */
  {
    FILE *f = tmpfile();
    fb_packet_list_t read_back;
    fb_packet_list_init(&read_back);
    fb_write_packets(f, &packets);
    rewind(f);
    ok = fb_read_packets(f, &read_back) == 0 && read_back.count == packets.count;
    for (i = 0; ok && i < packets.count; i++)
      ok = read_back.packets[i].beat_count == packets.packets[i].beat_count &&
           memcmp(read_back.packets[i].beats, packets.packets[i].beats,
                  (size_t)packets.packets[i].beat_count * FB_BEAT_BYTES) == 0;
    fclose(f);
    fb_packet_list_free(&read_back);
    check(ok, "packet file write and read back");
  }
  fb_packet_list_free(&packets);
}

static void free_frames(fb_decoded_frame_t *frames, int count) {
  int i;
  for (i = 0; i < count; i++) fb_decoded_free(&frames[i]);
  free(frames);
}

static void copy_packets(fb_packet_list_t *to, const fb_packet_list_t *from, int first, int end) {
  int i;
  for (i = first; i < end && i < from->count; i++)
    fb_packet_list_add(to, from->packets[i].beats, from->packets[i].beat_count);
}

/* lines first to last of a stripe all in one state: 0 decoded, 1 concealed, -1 unwritten */
static int line_states(const fb_decoded_frame_t *f, int stripe, int first, int last, int state) {
  int y;
  for (y = first; y <= last; y++)
    if (f->concealed[y * f->lanes + stripe] != state) return 0;
  return 1;
}

static int line_equals(const fb_decoded_frame_t *f, int stripe, int y, const uint16_t *expected) {
  int sw = f->width / f->lanes;
  return memcmp(f->pixels + (size_t)y * f->width + (size_t)stripe * sw, expected, (size_t)sw * 2) == 0;
}

/* the loss rules one by one, each with counts worked out by hand */
static void test_loss_rules(void) {
  fb_frame_config_t cfg;
  uint16_t frame[64 * 20], recon[64 * 20], zeros[32];
  fb_packet_list_t packets, other, damaged;
  fb_decoded_frame_t *frames;
  fb_counters_t counters;
  int frame_count, i, y, ok;
  memset(&cfg, 0, sizeof(cfg));
  memset(zeros, 0, sizeof(zeros));
  cfg.width = 64;
  cfg.height = 20;
  cfg.bits = 10;
  cfg.lanes = 2;
  cfg.restart_lines = 8;
  cfg.frame_number = 7;
  make_frame(frame, 64, 20, 10, 1);
  fb_packet_list_init(&packets);
  fb_encode_frame(&cfg, frame, NULL, &packets, recon, NULL);

  /* lines 5..7 of stripe 0 lost: line 8 starts a band, so decoding resumes with it */
  fb_packet_list_init(&damaged);
  for (i = 0; i < packets.count; i++)
    if (!(i % 2 == 0 && i / 2 >= 5 && i / 2 <= 7)) copy_packets(&damaged, &packets, i, i + 1);
  fb_decode_stream(&damaged, 2, 16, &frames, &frame_count, &counters, NULL);
  ok = frame_count == 1 && counters.lost_lines == 3 && counters.concealed_lines == 3 && counters.lines_decoded == 37 &&
       counters.lines_written == 40 && line_states(&frames[0], 0, 5, 7, 1) && line_states(&frames[0], 0, 8, 19, 0);
  for (y = 5; ok && y <= 7; y++) ok = line_equals(&frames[0], 0, y, recon + 4 * 64);
  check(ok, "loss revealed by a band start resumes with that packet");
  free_frames(frames, frame_count);
  fb_packet_list_free(&damaged);

  /* one line lost on both lanes at once */
  fb_packet_list_init(&damaged);
  for (i = 0; i < packets.count; i++)
    if (i / 2 != 10) copy_packets(&damaged, &packets, i, i + 1);
  fb_decode_stream(&damaged, 2, 16, &frames, &frame_count, &counters, NULL);
  ok = frame_count == 1 && counters.lost_lines == 12 && counters.concealed_lines == 12 &&
       line_states(&frames[0], 0, 10, 15, 1) && line_states(&frames[0], 1, 10, 15, 1) &&
       line_states(&frames[0], 1, 16, 19, 0) && line_equals(&frames[0], 1, 15, recon + 9 * 64 + 32);
  check(ok, "one line lost on every lane conceals the rest of the band on each");
  free_frames(frames, frame_count);
  fb_packet_list_free(&damaged);

  /* the last line of a frame lost at one band a frame: frame 8 starts a new frame and decodes whole */
  cfg.restart_lines = 0;
  fb_packet_list_free(&packets);
  fb_packet_list_init(&packets);
  fb_encode_frame(&cfg, frame, NULL, &packets, recon, NULL);
  fb_packet_list_init(&damaged);
  copy_packets(&damaged, &packets, 0, 19 * 2 + 1);
  cfg.frame_number = 8;
  fb_encode_frame(&cfg, frame, NULL, &damaged, recon, NULL);
  fb_decode_stream(&damaged, 2, 16, &frames, &frame_count, &counters, NULL);
  ok = frame_count == 2 && counters.lost_lines == 1 && counters.concealed_lines == 0 && counters.lines_written == 79 &&
       frames[0].concealed[19 * 2 + 1] == -1 && line_states(&frames[1], 1, 0, 19, 0) &&
       memcmp(frames[1].pixels, recon, sizeof(recon)) == 0;
  check(ok, "last line lost at RESTART_LINES 0: counted as lost, never written, next frame whole");
  free_frames(frames, frame_count);
  fb_packet_list_free(&damaged);
  cfg.restart_lines = 8;
  cfg.frame_number = 7;
  fb_packet_list_free(&packets);
  fb_packet_list_init(&packets);
  fb_encode_frame(&cfg, frame, NULL, &packets, recon, NULL);

  /* frame 7 cut after line 12, resumed at line 10 of frame 263 (same low 8 bits) and cut after line 14, then
     line 3 of a frame with the same 16-bit number: each starts a new frame, zeros from line 0 up to the band */
  cfg.frame_number = 263;
  fb_packet_list_init(&other);
  fb_encode_frame(&cfg, frame, NULL, &other, recon, NULL);
  fb_packet_list_init(&damaged);
  copy_packets(&damaged, &packets, 0, 13 * 2);
  copy_packets(&damaged, &other, 10 * 2, 15 * 2);
  copy_packets(&damaged, &other, 3 * 2, other.count);
  fb_decode_stream(&damaged, 2, 16, &frames, &frame_count, &counters, NULL);
  ok = frame_count == 3 && frames[1].frame == 263 && frames[2].frame == 263 &&
       counters.lost_lines == 14 + 2 * 15 + 2 * 5 + 2 * 8 && counters.concealed_lines == 2 * 15 + 2 * 8 &&
       counters.lines_written == 26 + 2 * 15 + 2 * 20 && line_states(&frames[1], 0, 0, 14, 1) &&
       line_states(&frames[1], 1, 15, 19, -1) && line_states(&frames[2], 1, 0, 7, 1) &&
       line_states(&frames[2], 0, 8, 19, 0) && line_equals(&frames[2], 0, 7, zeros) &&
       memcmp(frames[2].pixels + 8 * 64, recon + 8 * 64, 12 * 64 * 2) == 0;
  check(ok, "frame number repeat: a lower line starts a new frame whatever FRAME holds");
  free_frames(frames, frame_count);
  fb_packet_list_free(&damaged);
  fb_packet_list_free(&other);

  /* decoder stopped after line 12 of stripe 0 and line 9 of stripe 1: the rest is concealed */
  fb_packet_list_init(&damaged);
  for (i = 0; i < packets.count; i++)
    if ((i % 2 == 0 && i / 2 <= 12) || (i % 2 == 1 && i / 2 <= 9)) copy_packets(&damaged, &packets, i, i + 1);
  fb_decode_stream_stop(&damaged, 2, 16, 1, &frames, &frame_count, &counters, NULL);
  ok = frame_count == 1 && counters.concealed_lines == 7 + 10 && counters.lost_lines == 17 &&
       counters.lines_written == 40 && line_states(&frames[0], 0, 13, 19, 1) && line_states(&frames[0], 1, 10, 19, 1) &&
       line_equals(&frames[0], 0, 19, recon + 12 * 64) && line_equals(&frames[0], 1, 19, recon + 9 * 64 + 32);
  free_frames(frames, frame_count);
  fb_decode_stream(&damaged, 2, 16, &frames, &frame_count, &counters, NULL);
  ok = ok && counters.concealed_lines == 0 && counters.lost_lines == 0 && line_states(&frames[0], 0, 13, 19, -1);
  check(ok, "decoder stopped with the link quiet conceals the rest of every lane's frame");
  free_frames(frames, frame_count);
  fb_packet_list_free(&damaged);

  /* a payload that passes the CRC but has bits after its last pixel: lost, concealed up to the band */
  {
    int target = -1;
    for (i = 2 * 2; i < 6 * 2 && target < 0; i++) {
      fb_header_t h;
      fb_header_unpack(packets.packets[i].beats, &h);
      if (!h.raw && h.length % 128 != 0) target = i;
    }
    ok = target >= 0;
    if (ok) {
      fb_packet_t *p;
      fb_header_t h;
      uint32_t crc;
      int last;
      fb_packet_list_init(&damaged);
      copy_packets(&damaged, &packets, 0, packets.count);
      p = &damaged.packets[target];
      fb_header_unpack(p->beats, &h);
      h.length++;
      fb_header_pack(&h, p->beats);
      last = (p->beat_count - 1) * FB_BEAT_BYTES;
      crc = ~fb_crc32(0xFFFFFFFFu, p->beats, (size_t)last);
      p->beats[last] = (uint8_t)crc;
      p->beats[last + 1] = (uint8_t)(crc >> 8);
      p->beats[last + 2] = (uint8_t)(crc >> 16);
      p->beats[last + 3] = (uint8_t)(crc >> 24);
      fb_decode_stream(&damaged, 2, 16, &frames, &frame_count, &counters, NULL);
      y = target / 2;
      ok = counters.decode_errors == 1 && counters.crc_errors == 0 && counters.header_errors == 0 &&
           counters.lost_lines == 8 - y && counters.concealed_lines == 8 - y &&
           line_states(&frames[0], target % 2, y, 7, 1) && line_equals(&frames[0], target % 2, 7,
                                                                        recon + (y - 1) * 64 + (target % 2) * 32);
      free_frames(frames, frame_count);
      fb_packet_list_free(&damaged);
    }
    check(ok, "undecodable payload that passes the CRC is a lost line");
  }
  fb_packet_list_free(&packets);
}

/* color: three planes a frame, component 0 first */

static size_t plane_size(const fb_frame_config_t *cfg) { return (size_t)cfg->width * (size_t)cfg->height; }

/* correlated planes: component 0 from make_frame, the others tinted copies with their own noise, or noise */
static void make_color_frame(uint16_t *frame, const fb_frame_config_t *cfg, int style) {
  size_t plane = plane_size(cfg);
  int maxval = (1 << cfg->bits) - 1;
  size_t i;
  int comp;
  make_frame(frame, cfg->width, cfg->height, cfg->bits, style % 5);
  for (comp = 1; comp < FB_COMPONENTS; comp++) {
    int offset = random_below(maxval / 2 + 1) - maxval / 4;
    int noise = style >= 5 ? 1 << random_below(cfg->bits) : 1 + random_below(4);
    for (i = 0; i < plane; i++) {
      int v = style == 7 ? random_below(maxval + 1)
                         : (comp == 2 && style == 6 ? maxval - frame[i] : frame[i] + offset) + random_below(noise) -
                               noise / 2;
      if (v < 0) v = 0;
      if (v > maxval) v = maxval;
      frame[(size_t)comp * plane + i] = (uint16_t)v;
    }
  }
}

static int stripe_near(const fb_frame_config_t *cfg, const int *near_map, int y, int stripe) {
  if (near_map) return near_map[y * cfg->lanes + stripe];
  return ((cfg->lock_mask >> stripe) & 1u) ? 0 : cfg->near_ceiling;
}

/* encoder and decoder of one frame in any mode: the decode equals the encoder's reconstruction, every sample of
   every component lies within its stripe-line's NEAR of its source, and the two stores match at every band end */
static round_trip_t color_round_trip(const fb_frame_config_t *cfg, const uint16_t *frame, const int *near_map) {
  fb_packet_list_t packets;
  fb_decoded_frame_t *frames;
  int frame_count;
  round_trip_t r;
  int planes = fb_mode_planes(cfg->mode);
  size_t samples = plane_size(cfg) * (size_t)planes;
  uint16_t *recon = (uint16_t *)malloc(samples * sizeof(uint16_t));
  FILE *enc_dump = tmpfile();
  FILE *dec_dump = tmpfile();
  size_t i;
  memset(&r, 0, sizeof(r));
  fb_packet_list_init(&packets);
  if (fb_encode_frame(cfg, frame, near_map, &packets, recon, enc_dump) < 0) {
    free(recon);
    return r;
  }
  fb_decode_stream(&packets, cfg->lanes, 16, &frames, &frame_count, &r.counters, dec_dump);
  r.ok = frame_count == 1 && packets.count == cfg->height * cfg->lanes * planes &&
         r.counters.lines_decoded == (long)cfg->height * cfg->lanes * planes && r.counters.concealed_lines == 0 &&
         r.counters.crc_errors == 0 && r.counters.decode_errors == 0 && frames[0].mode == cfg->mode;
  if (frame_count == 1) {
    r.exact = memcmp(frames[0].pixels, recon, samples * 2) == 0;
    r.bound = 1;
    for (i = 0; i < samples; i++) {
      size_t at = i % plane_size(cfg);
      int stripe = (int)(at % cfg->width) / (cfg->width / cfg->lanes);
      int near = stripe_near(cfg, near_map, (int)(at / cfg->width), stripe);
      int error = (int)frames[0].pixels[i] - (int)frame[i];
      if (error < -near || error > near) r.bound = 0;
    }
  }
  r.dumps = compare_dumps(enc_dump, dec_dump);
  fclose(enc_dump);
  fclose(dec_dump);
  for (i = 0; i < (size_t)frame_count; i++) fb_decoded_free(&frames[i]);
  free(frames);
  fb_packet_list_free(&packets);
  free(recon);
  return r;
}

static void test_color_round_trips(void) {
  static const int bits_list[] = {8, 10, 12, 16};
  static const int near_list[] = {0, 1, 3, 15};
  fb_stats_t before = fb_stats;
  char name[128];
  int mode, b, n, style;
  for (mode = FB_MODE_GRAY; mode <= FB_MODE_XFORM; mode++) {
    for (b = 0; b < 4; b++) {
      for (n = 0; n < 4; n++) {
        fb_frame_config_t cfg;
        uint16_t *frame;
        int ok = 1;
        memset(&cfg, 0, sizeof(cfg));
        cfg.width = 64;
        cfg.height = 18;
        cfg.bits = bits_list[b];
        cfg.lanes = 2;
        cfg.restart_lines = 8;
        cfg.near_ceiling = near_list[n];
        cfg.lock_mask = (b + n) % 3 == 0 ? 2u : 0u;
        cfg.mode = mode;
        cfg.frame_number = 100 + mode * 16 + b * 4 + n;
        frame = (uint16_t *)malloc(plane_size(&cfg) * FB_COMPONENTS * sizeof(uint16_t));
        for (style = 0; style < 8; style++) {
          round_trip_t r;
          make_color_frame(frame, &cfg, style);
          r = color_round_trip(&cfg, frame, NULL);
          if (!(r.ok && r.exact && r.bound && r.dumps > 0)) {
            printf("  mode %d bits %d near %d style %d: decode %d exact %d bound %d dumps %d\n", mode, cfg.bits,
                   cfg.near_ceiling, style, r.ok, r.exact, r.bound, r.dumps);
            ok = 0;
          }
        }
        free(frame);
        snprintf(name, sizeof(name), "mode %d round trip at %d bits near %d%s", mode, cfg.bits, cfg.near_ceiling,
                 cfg.near_ceiling == 0 ? " is bit-exact" : " within NEAR");
        check(ok, name);
      }
    }
  }

  /* NEAR changing between stripe-lines under the transform, shared by the three components */
  for (b = 0; b < 4; b++) {
    fb_frame_config_t cfg;
    uint16_t *frame;
    int *near_map;
    int i, ok = 1;
    memset(&cfg, 0, sizeof(cfg));
    cfg.width = 128;
    cfg.height = 24;
    cfg.bits = bits_list[b];
    cfg.lanes = 4;
    cfg.restart_lines = b == 0 ? 0 : 7;
    cfg.mode = FB_MODE_XFORM;
    frame = (uint16_t *)malloc(plane_size(&cfg) * FB_COMPONENTS * sizeof(uint16_t));
    near_map = (int *)malloc((size_t)cfg.height * cfg.lanes * sizeof(int));
    for (i = 0; i < cfg.height * cfg.lanes; i++) near_map[i] = random_below(16);
    for (style = 0; style < 8; style++) {
      round_trip_t r;
      make_color_frame(frame, &cfg, style);
      r = color_round_trip(&cfg, frame, near_map);
      ok = ok && r.ok && r.exact && r.bound && r.dumps > 0;
    }
    snprintf(name, sizeof(name), "transform at %d bits with NEAR changing every stripe-line", cfg.bits);
    check(ok, name);
    free(frame);
    free(near_map);
  }
  check(fb_stats.xform_clamps > before.xform_clamps, "color frames reach the transform's clamp");
  check(fb_stats.raw_lines > before.raw_lines && fb_stats.eol_runs > before.eol_runs &&
            fb_stats.escapes > before.escapes,
        "color frames reach raw component-lines, end-of-line runs and escapes");
}

/* the NEAR 0 round trip gives back the source in every mode, checked against the source itself */
static void test_color_exact(void) {
  int mode, ok = 1;
  for (mode = FB_MODE_GRAY; mode <= FB_MODE_XFORM; mode++) {
    fb_frame_config_t cfg;
    fb_packet_list_t packets;
    fb_decoded_frame_t *frames;
    fb_counters_t counters;
    uint16_t *frame;
    uint16_t *recon;
    int frame_count, style;
    memset(&cfg, 0, sizeof(cfg));
    cfg.width = 96;
    cfg.height = 16;
    cfg.bits = 8 + 4 * mode;
    cfg.lanes = 4;
    cfg.restart_lines = 5;
    cfg.mode = mode;
    frame = (uint16_t *)malloc(plane_size(&cfg) * FB_COMPONENTS * sizeof(uint16_t));
    recon = (uint16_t *)malloc(plane_size(&cfg) * FB_COMPONENTS * sizeof(uint16_t));
    for (style = 0; style < 8; style++) {
      make_color_frame(frame, &cfg, style);
      fb_packet_list_init(&packets);
      fb_encode_frame(&cfg, frame, NULL, &packets, recon, NULL);
      fb_decode_stream(&packets, 4, 16, &frames, &frame_count, &counters, NULL);
      ok = ok && frame_count == 1 &&
           memcmp(frames[0].pixels, frame, plane_size(&cfg) * fb_mode_planes(mode) * 2) == 0;
      free_frames(frames, frame_count);
      fb_packet_list_free(&packets);
    }
    free(frame);
    free(recon);
  }
  check(ok, "NEAR 0 decodes every mode to its source bit for bit");
}

/* one component-line on its own, from a reset, with the transform's rows; expected bits worked out by hand */
static int xform_line_case(int near, const uint16_t *source, const uint16_t *above, const uint16_t *base,
                           const uint16_t *base_above, const char *expected, const uint16_t *expected_recon,
                           int expected_run_index) {
  fb_line_params_t p;
  fb_state_t st, st_dec;
  fb_bits_t b;
  uint16_t recon[8], decoded[8];
  int raw, ok;
  fb_line_params(&p, 8, near, 3, 7, 21, 8);
  fb_state_reset(&st, &p);
  st_dec = st;
  fb_bits_init(&b);
  fb_encode_line_xform(&p, source, above, base, base_above, &st, &b, recon, &raw);
  ok = bits_equal(&b, expected) && memcmp(recon, expected_recon, sizeof(recon)) == 0 && !raw &&
       st.run_index == expected_run_index;
  ok = ok && fb_decode_line_xform(&p, b.data, b.bits, 0, above, base, base_above, &st_dec, decoded) == FB_OK &&
       memcmp(decoded, recon, sizeof(recon)) == 0 && memcmp(&st, &st_dec, sizeof(st)) == 0;
  fb_bits_free(&b);
  return ok;
}

static void test_xform_examples(void) {
  /* band start, B 8, NEAR 0: c(0) = 50, c(1) = 80, so Rb' = 30 everywhere. The differences a' are 30 up to
     x = 6, then 36. Run from x = 0 with RUNval' = 30 for 7 samples: 1 1 1 1 (J 0), 1 (J 1, two samples), 0 and
     the remainder 1 in J[5] = 1 bit. Interruption at x = 7: Ra' = Rb' = 30, RItype 1, Px = 30 + 64 = 94,
     Errval = 6, TEMP = 4, k = 2, map 0, EMErrval = 11, limit 30: 00 1 11. RUNindex 5 back to 4. */
  static const uint16_t g1[8] = {50, 52, 54, 56, 58, 60, 62, 64};
  static const uint16_t src1[8] = {80, 82, 84, 86, 88, 90, 92, 100};
  static const uint16_t c0[8] = {50, 50, 50, 50, 50, 50, 50, 50};
  static const uint16_t c1[8] = {80, 80, 80, 80, 80, 80, 80, 80};
  /* band start with the clamp: c(0) = 10, c(1) = 60, RUNval' = 50. The run reconstructions are 60, 60, 250 and
     clamp(300) = 255 from x = 3 on, all equal to the source, so the run reaches the edge and codes no bits.
     RUNindex advances for 8 samples: 1, 1, 1, 1, 2, 2 leaves 0 at RUNindex 6. (Ending the run where the
     unclamped difference 255 - 250 = 5 differs from 50 would leave an interruption with Px = 255 = Ix and
     RItype 1, which has no code.) */
  static const uint16_t g2[8] = {10, 10, 200, 250, 250, 250, 250, 250};
  static const uint16_t src2[8] = {60, 60, 250, 255, 255, 255, 255, 255};
  static const uint16_t c0b[8] = {10, 10, 10, 10, 10, 10, 10, 10};
  static const uint16_t c1b[8] = {60, 60, 60, 60, 60, 60, 60, 60};
  /* the clamp at 0, NEAR 0: component 1's row above is component 0's row above minus 5, so Rb' = -5, and
     component 0 is 3 on the line. Run with RUNval' = -5 from x = 0: clamp(-2) = 0 equals the source up to x = 2,
     x = 3 (9) ends it: 1 1 1 (J 0), 0, no remainder bits at J[3] = 0. Interruption at x = 3: Ra' = RUNval' = -5
     (the reconstruction would give -3), Rb' = -5, RItype 1, Px = clamp(-2) = 0, Errval = 9, TEMP = 4, k = 2,
     map 0, EMErrval = 17, limit 31: 0000 1 01. RUNindex 3 back to 2. x = 4: Ra' = 6, Rb' = Rc' = Rd' = -5,
     D3 = -11, Q = (0, 0, -3), SIGN -1, bank 7, row 0, P' = MED(6, -5, -5) = 6, Px = 9, Errval 0, k = 2: 1 00.
     x = 5 to 7 in the same context with N = 2, 3, 4: k = 1, 1, 0, Errval 0: 1 0, 1 0, 1. */
  static const uint16_t g3[8] = {3, 3, 3, 3, 3, 3, 3, 3};
  static const uint16_t g3_above[8] = {20, 20, 20, 20, 20, 20, 20, 20};
  static const uint16_t above3[8] = {15, 15, 15, 15, 15, 15, 15, 15};
  static const uint16_t src3[8] = {0, 0, 0, 9, 9, 9, 9, 9};
  /* the color example of the bitstream specification, with the contexts it gives after the line */
  static const uint16_t g4[8] = {10, 10, 10, 10, 210, 200, 250, 250};
  static const uint16_t src4[8] = {60, 60, 60, 60, 255, 240, 255, 245};
  check(xform_line_case(0, src4, c1b, g4, c0b, "11110100001101000000111", src4, 3),
        "transform: the specification's color example");
  {
    fb_line_params_t p;
    fb_state_t st;
    fb_bits_t b;
    uint16_t recon[8];
    int raw;
    fb_line_params(&p, 8, 0, 3, 7, 21, 8);
    fb_state_reset(&st, &p);
    fb_bits_init(&b);
    fb_encode_line_xform(&p, src4, c1b, g4, c0b, &st, &b, recon, &raw);
    check(st.ri[1].a == 13 && st.ri[1].n == 2 && st.ri[1].nn == 1 && st.regular[7][0].a == 4 &&
              st.regular[7][0].b == 0 && st.regular[7][0].c == 0 && st.regular[7][0].n == 2 &&
              st.regular[8][0].a == 14 && st.regular[8][0].b == -1 && st.regular[8][0].c == -1 &&
              st.regular[8][0].n == 2,
          "transform: contexts after the specification's color example");
    fb_bits_free(&b);
  }
  check(xform_line_case(0, src1, c1, g1, c0, "111110100111", src1, 4),
        "transform example: band start, run of 7 and an interruption");
  check(xform_line_case(0, src2, c1b, g2, c0b, "", src2, 6), "transform example: clamped run reaches the edge");
  check(xform_line_case(0, src3, above3, g3, g3_above, "1110000010110010101", src3, 2),
        "transform example: run clamped at 0, interruption predicted from RUNval'");
}

/* component 0 at 0 under component 1 at MAXVAL and the reverse, with a band of mid values, at B 8 and 16 */
static void test_color_clamp(void) {
  int b, near, reverse;
  for (b = 8; b <= 16; b += 8) {
    for (near = 0; near <= 15; near += 15) {
      for (reverse = 0; reverse < 2; reverse++) {
        fb_frame_config_t cfg;
        uint16_t frame[64 * 16 * 3];
        fb_stats_t before = fb_stats;
        round_trip_t r;
        int maxval = (1 << b) - 1;
        int x, y;
        char name[128];
        memset(&cfg, 0, sizeof(cfg));
        cfg.width = 64;
        cfg.height = 16;
        cfg.bits = b;
        cfg.lanes = 2;
        cfg.restart_lines = 6;
        cfg.near_ceiling = near;
        cfg.mode = FB_MODE_XFORM;
        for (y = 0; y < 16; y++) {
          for (x = 0; x < 64; x++) {
            size_t at = (size_t)y * 64 + x;
            int low = (x / 5 + y) % 4 == 0 ? random_below(maxval / 8 + 1) : 0;
            int high = (x / 7 + y) % 3 == 0 ? maxval - random_below(maxval / 8 + 1) : maxval;
            frame[at] = (uint16_t)(reverse ? high : low);
            frame[64 * 16 + at] = (uint16_t)(reverse ? low : high);
            frame[2 * 64 * 16 + at] = (uint16_t)((x + y) % 11 == 0 ? maxval / 2 : (reverse ? 0 : maxval));
          }
        }
        r = color_round_trip(&cfg, frame, NULL);
        snprintf(name, sizeof(name), "clamp at %d bits near %d, component 0 at %s", b, near, reverse ? "MAXVAL" : "0");
        check(r.ok && r.exact && r.bound && r.dumps > 0 && fb_stats.xform_clamps > before.xform_clamps, name);
      }
    }
  }
}

/* component 2 ends each stripe-line in a run to the stripe edge; components 0 and 1 never start a run that
   reaches the edge, so every end-of-line run of the frame is component 2's */
static void test_color_run_edge(void) {
  fb_frame_config_t cfg;
  uint16_t frame[64 * 12 * 3];
  fb_stats_t before = fb_stats;
  round_trip_t r;
  int x, y;
  memset(&cfg, 0, sizeof(cfg));
  cfg.width = 64;
  cfg.height = 12;
  cfg.bits = 8;
  cfg.lanes = 2;
  cfg.restart_lines = 5;
  cfg.mode = FB_MODE_XFORM;
  for (y = 0; y < 12; y++) {
    for (x = 0; x < 64; x++) {
      size_t at = (size_t)y * 64 + x;
      int g = (x * 3 + y * 5) % 200;
      int sx = x % 32;
      frame[at] = (uint16_t)g;
      frame[64 * 12 + at] = (uint16_t)((x * 5 + y * 3 + 7) % 256);
      frame[2 * 64 * 12 + at] = (uint16_t)(sx == 0 ? g + 60 : sx < 16 ? random_below(256) : g + 50);
    }
  }
  r = color_round_trip(&cfg, frame, NULL);
  /* 12 lines, 3 of them band starts, 2 stripes */
  check(r.ok && r.exact && r.dumps > 0 && fb_stats.eol_runs - before.eol_runs == (12 - 3) * 2,
        "run to the stripe edge in component 2 under the transform");
}

static int packet_index(const fb_frame_config_t *cfg, int y, int comp, int stripe) {
  return (y * fb_mode_planes(cfg->mode) + comp) * cfg->lanes + stripe;
}

/* component 0 of line 1, stripe 0 turns raw on its last code: with another last sample the line fits SW x B,
   so every code before the last one fits. Components 1 and 2 follow the reset of the whole set */
static void test_color_raw_last_code(void) {
  fb_frame_config_t cfg;
  uint16_t frame[64 * 8 * 3], recon[64 * 8 * 3];
  fb_packet_list_t packets;
  int tries, found = 0, i;
  int target, value_raw = -1;
  memset(&cfg, 0, sizeof(cfg));
  cfg.width = 64;
  cfg.height = 8;
  cfg.bits = 16;
  cfg.lanes = 2;
  cfg.restart_lines = 0;
  cfg.mode = FB_MODE_XFORM;
  target = packet_index(&cfg, 1, 0, 0);
  for (tries = 0; tries < 2000 && !found; tries++) {
    int fits = 0, crosses = 0, candidate;
    /* noise of 13 to 16 bits puts the line's length near SW x B */
    int amplitude = 8192 + random_below(65536 - 8192);
    for (i = 0; i < 64 * 8; i++) {
      frame[i] = (uint16_t)random_below(amplitude);
      frame[64 * 8 + i] = (uint16_t)(frame[i] / 2 + random_below(16));
      frame[2 * 64 * 8 + i] = (uint16_t)(frame[i] / 2 + 1000);
    }
    for (candidate = 0; candidate < 4 && !(fits && crosses); candidate++) {
      fb_header_t h;
      int value = candidate == 0 ? frame[64 + 30] : candidate == 1 ? (frame[64 + 30] + 32768) % 65536
                                                                   : candidate == 2 ? 0 : 65535;
      frame[64 + 31] = (uint16_t)value;
      fb_packet_list_init(&packets);
      fb_encode_frame(&cfg, frame, NULL, &packets, recon, NULL);
      fb_header_unpack(packets.packets[target].beats, &h);
      if (h.raw) {
        crosses = 1;
        value_raw = value;
      } else {
        fits = 1;
      }
      fb_packet_list_free(&packets);
    }
    found = fits && crosses;
  }
  check(found, "a component-0 line that turns raw on its last code is found");
  if (!found) return;
  frame[64 + 31] = (uint16_t)value_raw;
  {
    fb_header_t h0, h1, h2;
    round_trip_t r = color_round_trip(&cfg, frame, NULL);
    fb_line_params_t p;
    fb_state_t st;
    fb_bits_t bits;
    uint16_t line[32];
    int raw, t1, t2, t3;
    fb_packet_list_init(&packets);
    fb_encode_frame(&cfg, frame, NULL, &packets, recon, NULL);
    fb_header_unpack(packets.packets[target].beats, &h0);
    fb_header_unpack(packets.packets[packet_index(&cfg, 1, 1, 0)].beats, &h1);
    fb_header_unpack(packets.packets[packet_index(&cfg, 1, 2, 0)].beats, &h2);
    /* component 1 coded on its own from a reset set with its rows must give the packet's payload */
    fb_default_thresholds(16, &t1, &t2, &t3);
    fb_line_params(&p, 16, 0, t1, t2, t3, 32);
    fb_state_reset(&st, &p);
    fb_bits_init(&bits);
    fb_encode_line_xform(&p, frame + 64 * 8 + 64, recon + 64 * 8, recon + 64, recon, &st, &bits, line, &raw);
    check(h0.raw && h0.length == 32 * 16 && h0.comp == 0 && h1.ctx_reset && !h1.band_start && h1.comp == 1 &&
              !h1.raw && !h2.ctx_reset && r.ok && r.exact && r.dumps > 0 && bits.bits == (size_t)h1.length &&
              memcmp(bits.data, packets.packets[packet_index(&cfg, 1, 1, 0)].beats + 32, (bits.bits + 7) / 8) == 0,
          "raw on the last code: CTXRST on component 1, which is coded from a reset set, all exact");
    fb_bits_free(&bits);
    fb_packet_list_free(&packets);
  }
}

static int comp_line_state(const fb_decoded_frame_t *f, int y, int comp, int stripe) {
  return f->concealed[(y * f->planes + comp) * f->lanes + stripe];
}

static int comp_line_equals(const fb_decoded_frame_t *f, int y, int comp, int stripe, const uint16_t *expected) {
  int sw = f->width / f->lanes;
  size_t at = (size_t)comp * f->width * f->height + (size_t)y * f->width + (size_t)stripe * sw;
  return memcmp(f->pixels + at, expected + at, (size_t)sw * 2) == 0;
}

/* the decoded frame holds the encoder's reconstruction, except for the listed component-lines of one stripe,
   which are concealed copies of the row above */
static int only_concealed(const fb_decoded_frame_t *f, const uint16_t *recon, int stripe, int first, int last) {
  int sw = f->width / f->lanes;
  int y, comp, s, ok = 1;
  for (y = 0; y < f->height; y++) {
    for (comp = 0; comp < f->planes; comp++) {
      for (s = 0; s < f->lanes; s++) {
        int position = y * f->planes + comp;
        if (s == stripe && position >= first && position <= last) {
          uint16_t *row = f->pixels + (size_t)comp * f->width * f->height + (size_t)y * f->width + (size_t)s * sw;
          ok = ok && comp_line_state(f, y, comp, s) == 1 && memcmp(row, row - f->width, (size_t)sw * 2) == 0;
        } else {
          ok = ok && comp_line_state(f, y, comp, s) == 0 && comp_line_equals(f, y, comp, s, recon);
        }
      }
    }
  }
  return ok;
}

static void test_color_losses(void) {
  fb_frame_config_t cfg;
  uint16_t frame[64 * 12 * 3], recon[64 * 12 * 3];
  fb_packet_list_t packets, damaged;
  fb_decoded_frame_t *frames;
  fb_counters_t counters;
  FILE *dump;
  int frame_count, i, ok;
  char text[256];
  memset(&cfg, 0, sizeof(cfg));
  cfg.width = 64;
  cfg.height = 12;
  cfg.bits = 10;
  cfg.lanes = 2;
  cfg.restart_lines = 4;
  cfg.near_ceiling = 2;
  cfg.mode = FB_MODE_XFORM;
  make_color_frame(frame, &cfg, 1);
  fb_packet_list_init(&packets);
  fb_encode_frame(&cfg, frame, NULL, &packets, recon, NULL);

  /* component 0 of line 3, stripe 1, the band's last line: components 1 and 2 of that line are dropped, and the
     band from line 4 decodes exactly although component 0's row 3 is a concealed copy */
  fb_packet_list_init(&damaged);
  for (i = 0; i < packets.count; i++)
    if (i != packet_index(&cfg, 3, 0, 1)) copy_packets(&damaged, &packets, i, i + 1);
  dump = tmpfile();
  fb_decode_stream(&damaged, 2, 16, &frames, &frame_count, &counters, dump);
  ok = frame_count == 1 && counters.lost_lines == 3 && counters.concealed_lines == 3 &&
       counters.lines_decoded == 72 - 3 && counters.lines_written == 72 && counters.decode_errors == 0 &&
       only_concealed(&frames[0], recon, 1, 9, 11);
  /* the decoder did not decode the first band of stripe 1 whole, so it has no dump for it */
  rewind(dump);
  while (fgets(text, sizeof(text), dump))
    if (!strncmp(text, "dec runindex 0 1 3 ", 19)) ok = 0;
  fclose(dump);
  check(ok, "lost component 0 in a band's last line: that line concealed, the next band exact");
  free_frames(frames, frame_count);
  fb_packet_list_free(&damaged);

  /* component 2 of line 3, stripe 0: the loss shows at component 0 of line 4, which is decoded at once */
  fb_packet_list_init(&damaged);
  for (i = 0; i < packets.count; i++)
    if (i != packet_index(&cfg, 3, 2, 0)) copy_packets(&damaged, &packets, i, i + 1);
  fb_decode_stream(&damaged, 2, 16, &frames, &frame_count, &counters, NULL);
  ok = frame_count == 1 && counters.lost_lines == 1 && counters.concealed_lines == 1 &&
       counters.lines_decoded == 71 && only_concealed(&frames[0], recon, 0, 11, 11);
  check(ok, "lost last component-line of a band: one component-line concealed, the next band decoded");
  free_frames(frames, frame_count);
  fb_packet_list_free(&damaged);

  /* component 1 of line 5, stripe 1: the rest of the band, up to component 2 of line 7, is concealed */
  fb_packet_list_init(&damaged);
  for (i = 0; i < packets.count; i++)
    if (i != packet_index(&cfg, 5, 1, 1)) copy_packets(&damaged, &packets, i, i + 1);
  fb_decode_stream(&damaged, 2, 16, &frames, &frame_count, &counters, NULL);
  ok = frame_count == 1 && counters.lost_lines == 8 && counters.concealed_lines == 8 &&
       only_concealed(&frames[0], recon, 1, 16, 23);
  check(ok, "lost component 1: concealed to the end of the band, each component from its own row above");
  free_frames(frames, frame_count);
  fb_packet_list_free(&damaged);

  /* a COLOR 0 build takes every color packet as a bad header */
  fb_decode_stream_color(&packets, 2, 16, 0, 0, &frames, &frame_count, &counters, NULL);
  check(frame_count == 0 && counters.header_errors == packets.count && counters.lines_written == 0 &&
            counters.lost_lines == 0,
        "COLOR 0 decoder counts every color packet in HDR_ERRORS and writes nothing");
  free_frames(frames, frame_count);

  /* the decoder stopped after line 6 of stripe 0: the rest of its frame is concealed component by component */
  fb_packet_list_init(&damaged);
  for (i = 0; i < packets.count; i++)
    if (i < packet_index(&cfg, 7, 0, 0) || i % 2 == 1) copy_packets(&damaged, &packets, i, i + 1);
  fb_decode_stream_stop(&damaged, 2, 16, 1, &frames, &frame_count, &counters, NULL);
  ok = frame_count == 1 && counters.concealed_lines == 15 && counters.lost_lines == 15 &&
       counters.lines_written == 72 && only_concealed(&frames[0], recon, 0, 21, 35);
  check(ok, "decoder stopped in a color frame conceals the rest of the lane's component-lines");
  free_frames(frames, frame_count);
  fb_packet_list_free(&damaged);
  fb_packet_list_free(&packets);
}

/* grayscale, color and grayscale frames back to back, and a MODE change alone starting a decoder frame */
static void test_color_mix(void) {
  fb_frame_config_t cfg;
  uint16_t frame[64 * 10 * 3], recon_gray[64 * 10], recon_comp3[64 * 10 * 3], recon_xform[64 * 10 * 3];
  fb_packet_list_t stream, other;
  fb_decoded_frame_t *frames;
  fb_counters_t counters;
  int frame_count, ok, i;
  memset(&cfg, 0, sizeof(cfg));
  cfg.width = 64;
  cfg.height = 10;
  cfg.bits = 12;
  cfg.lanes = 2;
  cfg.restart_lines = 5;
  cfg.near_ceiling = 1;
  make_color_frame(frame, &cfg, 0);
  fb_packet_list_init(&stream);
  cfg.frame_number = 1;
  fb_encode_frame(&cfg, frame, NULL, &stream, recon_gray, NULL);
  cfg.mode = FB_MODE_XFORM;
  cfg.frame_number = 2;
  fb_encode_frame(&cfg, frame, NULL, &stream, recon_xform, NULL);
  cfg.mode = FB_MODE_GRAY;
  cfg.frame_number = 3;
  fb_encode_frame(&cfg, frame, NULL, &stream, recon_gray, NULL);
  fb_decode_stream(&stream, 2, 16, &frames, &frame_count, &counters, NULL);
  ok = frame_count == 3 && frames[0].mode == 0 && frames[1].mode == 2 && frames[2].mode == 0 &&
       counters.lines_decoded == 20 + 60 + 20 && counters.lost_lines == 0 &&
       memcmp(frames[1].pixels, recon_xform, sizeof(recon_xform)) == 0 &&
       memcmp(frames[2].pixels, recon_gray, sizeof(recon_gray)) == 0;
  check(ok, "grayscale, color and grayscale frames back to back");
  free_frames(frames, frame_count);
  fb_packet_list_free(&stream);

  /* frame 4 grayscale up to line 3, then frame 4 in MODE 1 from line 5 (a band start), then MODE 2 from line 5:
     each MODE change starts a frame, whose lines before the band are concealed as zeros */
  fb_packet_list_init(&stream);
  fb_packet_list_init(&other);
  cfg.frame_number = 4;
  cfg.mode = FB_MODE_GRAY;
  fb_encode_frame(&cfg, frame, NULL, &other, recon_gray, NULL);
  copy_packets(&stream, &other, 0, 4 * 2);
  fb_packet_list_free(&other);
  cfg.mode = FB_MODE_COMP3;
  fb_packet_list_init(&other);
  fb_encode_frame(&cfg, frame, NULL, &other, recon_comp3, NULL);
  copy_packets(&stream, &other, packet_index(&cfg, 5, 0, 0), other.count);
  fb_packet_list_free(&other);
  cfg.mode = FB_MODE_XFORM;
  fb_packet_list_init(&other);
  fb_encode_frame(&cfg, frame, NULL, &other, recon_xform, NULL);
  copy_packets(&stream, &other, packet_index(&cfg, 5, 0, 0), other.count);
  fb_packet_list_free(&other);
  fb_decode_stream(&stream, 2, 16, &frames, &frame_count, &counters, NULL);
  ok = frame_count == 3 && frames[0].mode == 0 && frames[1].mode == 1 && frames[2].mode == 2 &&
       counters.lost_lines == 2 * 6 + 2 * 15 * 2 && counters.concealed_lines == 2 * 15 * 2 &&
       counters.lines_decoded == 8 + 2 * 15 * 2;
  for (i = 1; ok && i < 3; i++) {
    const uint16_t *recon = i == 1 ? recon_comp3 : recon_xform;
    int y, comp, s;
    for (y = 0; y < 10; y++)
      for (comp = 0; comp < 3; comp++)
        for (s = 0; s < 2; s++) {
          static const uint16_t zeros[64 * 10 * 3];
          ok = ok && comp_line_state(&frames[i], y, comp, s) == (y < 5) &&
               comp_line_equals(&frames[i], y, comp, s, y < 5 ? zeros : recon);
        }
  }
  ok = ok && comp_line_state(&frames[0], 3, 0, 1) == 0 && comp_line_state(&frames[0], 4, 0, 1) == -1;
  check(ok, "a MODE change alone starts a decoder frame");
  free_frames(frames, frame_count);
  fb_packet_list_free(&stream);
}

static void test_color_header(void) {
  fb_header_t h, g;
  uint8_t beats[32];
  fb_frame_config_t cfg;
  memset(&h, 0, sizeof(h));
  h.band_start = 1;
  h.ctx_reset = 1;
  h.comp = 2;
  h.mode = FB_MODE_XFORM;
  h.width = 64;
  fb_header_pack(&h, beats);
  fb_header_unpack(beats, &g);
  check(beats[2] == 0x02 && beats[7] == 0x2B && memcmp(&h, &g, sizeof(h)) == 0,
        "color header: VERSION 2, COMP in [59:58], MODE in [61:60]");
  h.comp = 0;
  h.mode = 0;
  fb_header_pack(&h, beats);
  beats[7] |= 0x3C;
  fb_header_unpack(beats, &g);
  check(beats[2] == 0x01 && g.comp == 0 && g.mode == 0, "grayscale header: VERSION 1, bits [61:58] ignored");
  memset(&cfg, 0, sizeof(cfg));
  cfg.width = 64;
  cfg.height = 8;
  cfg.bits = 8;
  cfg.lanes = 1;
  cfg.mode = 3;
  check(!fb_frame_config_check(&cfg), "MODE 3 is an invalid configuration");
}

int fb_selftest(int verbose_flag) {
  verbose = verbose_flag;
  test_crc();
  test_constants();
  test_golomb();
  test_run_mode();
  test_header();
  test_checkerboard();
  test_round_trips();
  test_losses();
  test_loss_rules();
  test_xform_examples();
  test_color_header();
  test_color_exact();
  test_color_round_trips();
  test_color_clamp();
  test_color_run_edge();
  test_color_raw_last_code();
  test_color_losses();
  test_color_mix();
  printf("%d passed, %d failed\n", passed, failed);
  return failed != 0;
}
