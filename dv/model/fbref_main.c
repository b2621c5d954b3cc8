#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "fbref.h"

int fb_selftest(int verbose);

static void usage(void) {
  fprintf(stderr,
          "usage:\n"
          "  fbref encode --cfg CFG --in FRAME.pgm|FRAME.ppm|FRAME.raw --out PACKETS.hex [--recon RECON.raw]\n"
          "               [--ctxdump FILE] [--near-from PACKETS.hex] [--near-map FILE] [--counters FILE]\n"
          "               [--trace FILE] [--mode MODE]\n"
          "  fbref decode --in PACKETS.hex --out FRAMES.raw [--counters FILE] [--lines FILE] [--ctxdump FILE]\n"
          "               [--geometry FILE] [--ends FILE] [--lanes LANES] [--max-bits MAX_BITS] [--color 0|1] [--stop]\n"
          "  fbref payload --cfg CFG --in FRAME.ppm|FRAME.raw [--modes M,M,..]\n"
          "  fbref line --bits B --near NEAR --pixels P,P,.. [--above P,P,..] [--t1 T --t2 T --t3 T]\n"
          "             [--base P,P,.. --base-above P,P,..]\n"
          "  fbref selftest [-v]\n");
}

static const char *option(int argc, char **argv, const char *name) {
  int i;
  for (i = 2; i < argc - 1; i++)
    if (strcmp(argv[i], name) == 0) return argv[i + 1];
  return NULL;
}

static int flag(int argc, char **argv, const char *name) {
  int i;
  for (i = 2; i < argc; i++)
    if (strcmp(argv[i], name) == 0) return 1;
  return 0;
}

static int read_config(const char *path, fb_frame_config_t *cfg) {
  FILE *f = fopen(path, "r");
  char line[256];
  memset(cfg, 0, sizeof(*cfg));
  cfg->lanes = 8;
  cfg->bits = 8;
  cfg->restart_lines = 16;
  if (!f) {
    fprintf(stderr, "cannot open %s\n", path);
    return -1;
  }
  while (fgets(line, sizeof(line), f)) {
    char key[64];
    char value[64];
    char *hash = strchr(line, '#');
    long number;
    if (hash) *hash = 0;
    if (sscanf(line, " %63[a-z_0-9] = %63s", key, value) != 2 && sscanf(line, " %63s %63s", key, value) != 2)
      continue;
    number = strtol(value, NULL, 0);
    if (!strcmp(key, "width")) cfg->width = (int)number;
    else if (!strcmp(key, "height")) cfg->height = (int)number;
    else if (!strcmp(key, "bits")) cfg->bits = (int)number;
    else if (!strcmp(key, "lanes")) cfg->lanes = (int)number;
    else if (!strcmp(key, "t1")) cfg->t1 = (int)number;
    else if (!strcmp(key, "t2")) cfg->t2 = (int)number;
    else if (!strcmp(key, "t3")) cfg->t3 = (int)number;
    else if (!strcmp(key, "restart_lines")) cfg->restart_lines = (int)number;
    else if (!strcmp(key, "near_ceiling")) cfg->near_ceiling = (int)number;
    else if (!strcmp(key, "lock_mask")) cfg->lock_mask = (unsigned)number;
    else if (!strcmp(key, "frame_number")) cfg->frame_number = (int)number;
    else if (!strcmp(key, "mode")) cfg->mode = (int)number;
    else {
      fprintf(stderr, "%s: unknown key %s\n", path, key);
      fclose(f);
      return -1;
    }
  }
  fclose(f);
  return 0;
}

/* pgm (one grayscale frame), ppm (one color frame, component 0 green, 1 red, 2 blue), 8 or 16 bit samples, or
   raw little-endian 16-bit with one or more frames, a color frame being its three planes back to back */
static uint16_t *read_frames(const char *path, const fb_frame_config_t *cfg, int *frames) {
  FILE *f = fopen(path, "rb");
  int planes = fb_mode_planes(cfg->mode);
  size_t plane = (size_t)cfg->width * (size_t)cfg->height;
  size_t pixels = plane * (size_t)planes;
  uint16_t *data;
  size_t i, length;
  int c;
  if (!f) {
    fprintf(stderr, "cannot open %s\n", path);
    return NULL;
  }
  c = fgetc(f);
  if (c == 'P' && fgetc(f) == (planes == 1 ? '5' : '6')) {
    int width, height, maxval;
    int channels = planes;
    /* ppm channel order r, g, b onto components 1, 0, 2 */
    static const int component_of[3] = {1, 0, 2};
    if (fscanf(f, " %d %d %d", &width, &height, &maxval) != 3 || width != cfg->width || height != cfg->height) {
      fprintf(stderr, "%s: size does not match the configuration\n", path);
      fclose(f);
      return NULL;
    }
    fgetc(f);
    data = (uint16_t *)malloc(pixels * sizeof(uint16_t));
    for (i = 0; i < plane * (size_t)channels; i++) {
      int high = fgetc(f);
      int low = maxval > 255 ? fgetc(f) : 0;
      int value = maxval > 255 ? (high << 8 | low) : high;
      if (high == EOF || low == EOF) {
        fprintf(stderr, "%s: short file\n", path);
        free(data);
        fclose(f);
        return NULL;
      }
      if (channels == 1)
        data[i] = (uint16_t)value;
      else
        data[(size_t)component_of[i % 3] * plane + i / 3] = (uint16_t)value;
    }
    *frames = 1;
    fclose(f);
    return data;
  }
  fseek(f, 0, SEEK_END);
  length = (size_t)ftell(f);
  fseek(f, 0, SEEK_SET);
  if (length == 0 || length % (pixels * 2) != 0) {
    fprintf(stderr, "%s: size is not a whole number of %dx%d 16-bit frames of %d plane%s\n", path, cfg->width,
            cfg->height, planes, planes == 1 ? "" : "s");
    fclose(f);
    return NULL;
  }
  *frames = (int)(length / (pixels * 2));
  data = (uint16_t *)malloc(length);
  for (i = 0; i < length / 2; i++) {
    int low = fgetc(f);
    int high = fgetc(f);
    data[i] = (uint16_t)(high << 8 | low);
  }
  fclose(f);
  return data;
}

static int write_raw(FILE *f, const uint16_t *data, size_t count) {
  size_t i;
  for (i = 0; i < count; i++) {
    fputc(data[i] & 0xFF, f);
    fputc(data[i] >> 8, f);
  }
  return 0;
}

static int command_encode(int argc, char **argv) {
  const char *cfg_path = option(argc, argv, "--cfg");
  const char *in_path = option(argc, argv, "--in");
  const char *out_path = option(argc, argv, "--out");
  const char *recon_path = option(argc, argv, "--recon");
  const char *dump_path = option(argc, argv, "--ctxdump");
  const char *near_from = option(argc, argv, "--near-from");
  const char *near_map_path = option(argc, argv, "--near-map");
  const char *counters_path = option(argc, argv, "--counters");
  const char *trace_path = option(argc, argv, "--trace");
  const char *mode_text = option(argc, argv, "--mode");
  long raw_lines = 0;
  fb_frame_config_t cfg;
  fb_packet_list_t packets, reference;
  uint16_t *frames, *recon;
  int frame_count, n, status = 0;
  size_t pixels;
  int *near_map = NULL;
  FILE *out, *dump = NULL, *recon_file = NULL;

  if (!cfg_path || !in_path || !out_path) {
    usage();
    return 2;
  }
  if (read_config(cfg_path, &cfg)) return 1;
  if (mode_text) cfg.mode = atoi(mode_text);
  if (!fb_frame_config_check(&cfg)) {
    fprintf(stderr, "invalid configuration\n");
    return 1;
  }
  frames = read_frames(in_path, &cfg, &frame_count);
  if (!frames) return 1;
  pixels = (size_t)cfg.width * (size_t)cfg.height * (size_t)fb_mode_planes(cfg.mode);
  recon = (uint16_t *)malloc(pixels * sizeof(uint16_t));
  fb_packet_list_init(&packets);
  fb_packet_list_init(&reference);
  if (near_from || near_map_path) near_map = (int *)malloc((size_t)frame_count * cfg.height * cfg.lanes * sizeof(int));
  if (near_map_path) {
    FILE *f = fopen(near_map_path, "r");
    int i;
    if (!f) {
      fprintf(stderr, "cannot open %s\n", near_map_path);
      return 1;
    }
    for (i = 0; i < frame_count * cfg.height * cfg.lanes; i++) {
      if (fscanf(f, "%d", &near_map[i]) != 1 || near_map[i] < 0 || near_map[i] > FB_NEAR_MAX) {
        fprintf(stderr, "%s: expected %d NEAR values\n", near_map_path, frame_count * cfg.height * cfg.lanes);
        fclose(f);
        return 1;
      }
    }
    fclose(f);
  }
  if (near_from) {
    FILE *f = fopen(near_from, "r");
    int i, seen = 0;
    if (!f || fb_read_packets(f, &reference)) {
      fprintf(stderr, "cannot read %s\n", near_from);
      return 1;
    }
    fclose(f);
    for (i = 0; i < frame_count * cfg.height * cfg.lanes; i++) near_map[i] = -1;
    /* packets are in transmit order, so frames follow one another */
    {
      int frame_index = -1;
      int last_frame = -1;
      for (i = 0; i < reference.count; i++) {
        fb_header_t h;
        fb_header_unpack(reference.packets[i].beats, &h);
        if (h.frame != last_frame) {
          frame_index++;
          last_frame = h.frame;
        }
        /* the three component-lines of a stripe-line share component 0's NEAR */
        if (frame_index < frame_count && h.line < cfg.height && h.stripe < cfg.lanes) {
          int *cell = &near_map[(frame_index * cfg.height + h.line) * cfg.lanes + h.stripe];
          if (h.comp == 0) {
            *cell = h.near;
            seen++;
          } else if (*cell != h.near) {
            fprintf(stderr, "%s: frame %d line %d stripe %d: component %d has NEAR %d, component 0 has %d\n",
                    near_from, h.frame, h.line, h.stripe, h.comp, h.near, *cell);
            return 1;
          }
        }
      }
    }
    for (i = 0; i < frame_count * cfg.height * cfg.lanes; i++) {
      if (near_map[i] < 0) {
        fprintf(stderr, "%s: no packet for frame %d line %d stripe %d\n", near_from, i / (cfg.height * cfg.lanes),
                (i / cfg.lanes) % cfg.height, i % cfg.lanes);
        return 1;
      }
    }
    (void)seen;
  }
  if (dump_path) dump = fopen(dump_path, "w");
  if (recon_path) recon_file = fopen(recon_path, "wb");
  if (trace_path) {
    fb_trace = fopen(trace_path, "w");
    if (!fb_trace) {
      fprintf(stderr, "cannot write %s\n", trace_path);
      return 1;
    }
  }
  for (n = 0; n < frame_count; n++) {
    fb_frame_config_t frame_cfg = cfg;
    frame_cfg.frame_number = (cfg.frame_number + n) & 0xFFFF;
    int raw = fb_encode_frame(&frame_cfg, frames + (size_t)n * pixels,
                              near_map ? near_map + (size_t)n * cfg.height * cfg.lanes : NULL, &packets, recon, dump);
    if (raw < 0) {
      status = 1;
      break;
    }
    raw_lines += raw;
    if (recon_file) write_raw(recon_file, recon, pixels);
  }
  if (fb_trace) {
    fclose(fb_trace);
    fb_trace = NULL;
  }
  out = fopen(out_path, "w");
  if (!out) {
    fprintf(stderr, "cannot write %s\n", out_path);
    return 1;
  }
  fb_write_packets(out, &packets);
  fclose(out);
  if (counters_path) {
    FILE *f = fopen(counters_path, "w");
    long payload_bits = 0;
    long packet_beats = 0;
    int i;
    if (!f) return 1;
    for (i = 0; i < packets.count; i++) {
      fb_header_t h;
      fb_header_unpack(packets.packets[i].beats, &h);
      payload_bits += h.length;
      packet_beats += packets.packets[i].beat_count;
    }
    fprintf(f, "frames %d\npackets %d\nraw_lines %ld\npayload_bits %ld\npacket_beats %ld\n", frame_count,
            packets.count, raw_lines, payload_bits, packet_beats);
    fclose(f);
  }
  if (dump) fclose(dump);
  if (recon_file) fclose(recon_file);
  fb_packet_list_free(&packets);
  fb_packet_list_free(&reference);
  free(near_map);
  free(frames);
  free(recon);
  return status;
}

static int command_decode(int argc, char **argv) {
  const char *in_path = option(argc, argv, "--in");
  const char *out_path = option(argc, argv, "--out");
  const char *counters_path = option(argc, argv, "--counters");
  const char *lines_path = option(argc, argv, "--lines");
  const char *dump_path = option(argc, argv, "--ctxdump");
  const char *geometry_path = option(argc, argv, "--geometry");
  const char *ends_path = option(argc, argv, "--ends");
  fb_packet_list_t packets;
  fb_decoded_frame_t *frames;
  fb_counters_t counters;
  int frame_count, i, y, s;
  FILE *f, *dump = NULL;

  if (!in_path || !out_path) {
    usage();
    return 2;
  }
  fb_packet_list_init(&packets);
  f = fopen(in_path, "r");
  if (!f || fb_read_packets(f, &packets)) {
    fprintf(stderr, "cannot read %s\n", in_path);
    return 1;
  }
  fclose(f);
  if (dump_path) dump = fopen(dump_path, "w");
  fb_decode_stream_color(&packets, option(argc, argv, "--lanes") ? atoi(option(argc, argv, "--lanes")) : 0,
                         option(argc, argv, "--max-bits") ? atoi(option(argc, argv, "--max-bits")) : FB_BITS_MAX,
                         option(argc, argv, "--color") ? atoi(option(argc, argv, "--color")) : 1,
                         flag(argc, argv, "--stop"), &frames, &frame_count, &counters, dump);
  if (dump) fclose(dump);
  f = fopen(out_path, "wb");
  if (!f) return 1;
  for (i = 0; i < frame_count; i++)
    write_raw(f, frames[i].pixels, (size_t)frames[i].width * (size_t)frames[i].height * (size_t)frames[i].planes);
  fclose(f);
  if (counters_path) {
    f = fopen(counters_path, "w");
    fprintf(f,
            "frames %ld\nlines_decoded %ld\nlines_written %ld\ncrc_errors %ld\nheader_errors %ld\n"
            "lost_lines %ld\nconcealed_lines %ld\nraw_lines %ld\ndecode_errors %ld\nnear_max_seen %d\n",
            counters.frames, counters.lines_decoded, counters.lines_written, counters.crc_errors,
            counters.header_errors, counters.lost_lines, counters.concealed_lines, counters.raw_lines,
            counters.decode_errors, counters.near_max_seen);
    fclose(f);
  }
  /* color frames add the component to each line record and the mode to the geometry */
  if (lines_path) {
    f = fopen(lines_path, "w");
    for (i = 0; i < frame_count; i++) {
      const fb_decoded_frame_t *d = &frames[i];
      int comp;
      for (y = 0; y < d->height; y++)
        for (comp = 0; comp < d->planes; comp++)
          for (s = 0; s < d->lanes; s++) {
            int cell = (y * d->planes + comp) * d->lanes + s;
            if (d->planes == 1)
              fprintf(f, "%d %d %d %d %d\n", d->frame, y, s, d->near_used[cell], d->concealed[cell]);
            else
              fprintf(f, "%d %d %d %d %d %d\n", d->frame, y, s, d->near_used[cell], d->concealed[cell], comp);
          }
    }
    fclose(f);
  }
  if (geometry_path) {
    f = fopen(geometry_path, "w");
    if (!f) return 1;
    for (i = 0; i < frame_count; i++) {
      fprintf(f, "%d %d %d %d %d", frames[i].frame, frames[i].width, frames[i].height, frames[i].bits,
              frames[i].lanes);
      if (frames[i].mode) fprintf(f, " %d", frames[i].mode);
      fputc('\n', f);
    }
    fclose(f);
  }
  /* per frame: ended, evicted, and the mask of lanes that left it */
  if (ends_path) {
    f = fopen(ends_path, "w");
    if (!f) return 1;
    for (i = 0; i < frame_count; i++) {
      int mask = 0;
      for (s = 0; s < FB_LANES_MAX; s++) mask |= frames[i].left[s] << s;
      fprintf(f, "%d %d %d\n", frames[i].ended, frames[i].evicted, mask);
    }
    fclose(f);
  }
  for (i = 0; i < frame_count; i++) fb_decoded_free(&frames[i]);
  free(frames);
  fb_packet_list_free(&packets);
  return 0;
}

/* payload of every frame in each color mode, for the compression report */
static int command_payload(int argc, char **argv) {
  const char *cfg_path = option(argc, argv, "--cfg");
  const char *in_path = option(argc, argv, "--in");
  const char *modes_text = option(argc, argv, "--modes");
  fb_frame_config_t cfg;
  uint16_t *frames, *recon;
  int modes[8];
  int mode_count = 0;
  int frame_count, n, m;
  size_t pixels;
  if (!cfg_path || !in_path) {
    usage();
    return 2;
  }
  if (read_config(cfg_path, &cfg)) return 1;
  if (!modes_text) modes_text = "1,2";
  while (*modes_text && mode_count < 8) {
    char *end;
    modes[mode_count++] = (int)strtol(modes_text, &end, 10);
    if (end == modes_text || (*end && *end != ',') || modes[mode_count - 1] < FB_MODE_COMP3 ||
        modes[mode_count - 1] > FB_MODE_XFORM) {
      fprintf(stderr, "--modes takes a list of 1 and 2\n");
      return 2;
    }
    modes_text = *end ? end + 1 : end;
  }
  cfg.mode = FB_MODE_COMP3;
  if (!fb_frame_config_check(&cfg)) {
    fprintf(stderr, "invalid configuration\n");
    return 1;
  }
  frames = read_frames(in_path, &cfg, &frame_count);
  if (!frames) return 1;
  pixels = (size_t)cfg.width * (size_t)cfg.height * FB_COMPONENTS;
  recon = (uint16_t *)malloc(pixels * sizeof(uint16_t));
  for (n = 0; n < frame_count; n++) {
    for (m = 0; m < mode_count; m++) {
      fb_frame_config_t frame_cfg = cfg;
      fb_packet_list_t packets;
      long payload_bits = 0;
      long packet_beats = 0;
      int raw, i;
      frame_cfg.mode = modes[m];
      frame_cfg.frame_number = (cfg.frame_number + n) & 0xFFFF;
      fb_packet_list_init(&packets);
      raw = fb_encode_frame(&frame_cfg, frames + (size_t)n * pixels, NULL, &packets, recon, NULL);
      if (raw < 0) {
        free(frames);
        free(recon);
        return 1;
      }
      for (i = 0; i < packets.count; i++) {
        fb_header_t h;
        fb_header_unpack(packets.packets[i].beats, &h);
        payload_bits += h.length;
        packet_beats += packets.packets[i].beat_count;
      }
      printf("frame %d mode %d payload_bits %ld packet_beats %ld packets %d raw_lines %d\n", n, modes[m],
             payload_bits, packet_beats, packets.count, raw);
      fb_packet_list_free(&packets);
    }
  }
  free(frames);
  free(recon);
  return 0;
}

static int parse_list(const char *text, uint16_t *values, int max) {
  int n = 0;
  while (text && *text && n < max) {
    char *end;
    values[n++] = (uint16_t)strtol(text, &end, 0);
    if (*end != ',') break;
    text = end + 1;
  }
  return n;
}

static int command_line(int argc, char **argv) {
  const char *bits_text = option(argc, argv, "--bits");
  const char *near_text = option(argc, argv, "--near");
  const char *pixels_text = option(argc, argv, "--pixels");
  const char *above_text = option(argc, argv, "--above");
  const char *base_text = option(argc, argv, "--base");
  const char *base_above_text = option(argc, argv, "--base-above");
  uint16_t base[FB_SW_MAX], base_above[FB_SW_MAX];
  uint16_t source[FB_SW_MAX], above[FB_SW_MAX], recon[FB_SW_MAX], decoded[FB_SW_MAX];
  fb_line_params_t p;
  fb_state_t st, st_dec;
  fb_bits_t bits;
  int sw, i, raw, t1, t2, t3, status;
  size_t length;
  if (!bits_text || !near_text || !pixels_text) {
    usage();
    return 2;
  }
  sw = parse_list(pixels_text, source, FB_SW_MAX);
  if (above_text) {
    if (parse_list(above_text, above, FB_SW_MAX) != sw) {
      fprintf(stderr, "--above needs %d values\n", sw);
      return 2;
    }
  } else {
    for (i = 0; i < sw; i++) above[i] = source[0];
  }
  /* the transform: component 0's reconstruction on the line and on the row above */
  if ((base_text != NULL) != (base_above_text != NULL) ||
      (base_text && (parse_list(base_text, base, FB_SW_MAX) != sw ||
                     parse_list(base_above_text, base_above, FB_SW_MAX) != sw))) {
    fprintf(stderr, "--base and --base-above need %d values each\n", sw);
    return 2;
  }
  fb_default_thresholds(atoi(bits_text), &t1, &t2, &t3);
  if (option(argc, argv, "--t1")) t1 = atoi(option(argc, argv, "--t1"));
  if (option(argc, argv, "--t2")) t2 = atoi(option(argc, argv, "--t2"));
  if (option(argc, argv, "--t3")) t3 = atoi(option(argc, argv, "--t3"));
  fb_line_params(&p, atoi(bits_text), atoi(near_text), t1, t2, t3, sw);
  printf("B=%d NEAR=%d SW=%d MAXVAL=%d RANGE=%d qbpp=%d LIMIT=%d initial A=%d T=%d,%d,%d\n", p.bits, p.near, sw,
         p.maxval, p.range, p.qbpp, p.limit, p.initial_a, t1, t2, t3);
  fb_state_reset(&st, &p);
  st_dec = st;
  fb_bits_init(&bits);
  fb_trace = stdout;
  length = fb_encode_line_xform(&p, source, above, base_text ? base : NULL, base_text ? base_above : NULL, &st,
                                &bits, recon, &raw);
  fb_trace = NULL;
  printf("length=%zu raw=%d payload=", length, raw);
  for (i = 0; i < (int)length; i++) putchar('0' + fb_bits_get(&bits, (size_t)i));
  printf("\nrecon=");
  for (i = 0; i < sw; i++) printf("%s%d", i ? "," : "", recon[i]);
  status = fb_decode_line_xform(&p, bits.data, length, 0, above, base_text ? base : NULL,
                                base_text ? base_above : NULL, &st_dec, decoded);
  printf("\ndecode status=%d match=%d\n", status, memcmp(decoded, recon, (size_t)sw * 2) == 0);
  fb_bits_free(&bits);
  return 0;
}

int main(int argc, char **argv) {
  if (argc < 2) {
    usage();
    return 2;
  }
  if (!strcmp(argv[1], "encode")) return command_encode(argc, argv);
  if (!strcmp(argv[1], "decode")) return command_decode(argc, argv);
  if (!strcmp(argv[1], "line")) return command_line(argc, argv);
  if (!strcmp(argv[1], "payload")) return command_payload(argc, argv);
  if (!strcmp(argv[1], "selftest")) return fb_selftest(argc > 2 && !strcmp(argv[2], "-v")) ? 1 : 0;
  usage();
  return 2;
}
