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
  printf("%d passed, %d failed\n", passed, failed);
  return failed != 0;
}
