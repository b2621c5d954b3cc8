#include <stdlib.h>
#include <string.h>

#include "fbref.h"

#ifdef __cplusplus
extern "C" {
#endif

/* encoder side */
static fb_frame_config_t dpi_config;
static uint16_t *dpi_frame;
static uint16_t *dpi_recon;
static int *dpi_near_map;
static fb_packet_list_t dpi_packets;
static int dpi_next_packet;
static int dpi_next_beat;
static FILE *dpi_ctxdump;

/* decoder side */
static fb_packet_list_t dpi_rx;
static uint8_t *dpi_rx_beats;
static int dpi_rx_count;
static int dpi_rx_capacity;
static fb_decoded_frame_t *dpi_decoded;
static int dpi_decoded_count;
static fb_counters_t dpi_counters;

int fbref_dpi_config(int width, int height, int bits, int lanes, int t1, int t2, int t3, int restart_lines,
                     int near_ceiling, int lock_mask, int frame_number) {
  size_t pixels;
  memset(&dpi_config, 0, sizeof(dpi_config));
  dpi_config.width = width;
  dpi_config.height = height;
  dpi_config.bits = bits;
  dpi_config.lanes = lanes;
  dpi_config.t1 = t1;
  dpi_config.t2 = t2;
  dpi_config.t3 = t3;
  dpi_config.restart_lines = restart_lines;
  dpi_config.near_ceiling = near_ceiling;
  dpi_config.lock_mask = (unsigned)lock_mask;
  dpi_config.frame_number = frame_number;
  if (!fb_frame_config_check(&dpi_config)) return -1;
  pixels = (size_t)width * (size_t)height;
  free(dpi_frame);
  free(dpi_recon);
  free(dpi_near_map);
  dpi_frame = (uint16_t *)calloc(pixels, sizeof(uint16_t));
  dpi_recon = (uint16_t *)calloc(pixels, sizeof(uint16_t));
  dpi_near_map = NULL;
  fb_packet_list_free(&dpi_packets);
  return 0;
}

static size_t dpi_plane(void) { return (size_t)dpi_config.width * (size_t)dpi_config.height; }

/* after fbref_dpi_config: the mode of the frame, which clears all of its planes */
int fbref_dpi_config_mode(int mode) {
  size_t samples;
  if (!dpi_frame || mode < FB_MODE_GRAY || mode > FB_MODE_XFORM) return -1;
  dpi_config.mode = mode;
  samples = dpi_plane() * (size_t)fb_mode_planes(mode);
  free(dpi_frame);
  free(dpi_recon);
  dpi_frame = (uint16_t *)calloc(samples, sizeof(uint16_t));
  dpi_recon = (uint16_t *)calloc(samples, sizeof(uint16_t));
  fb_packet_list_free(&dpi_packets);
  return 0;
}

void fbref_dpi_set_sample(int comp, int x, int y, int value) {
  if (dpi_frame && comp >= 0 && comp < fb_mode_planes(dpi_config.mode) && x >= 0 && x < dpi_config.width &&
      y >= 0 && y < dpi_config.height)
    dpi_frame[(size_t)comp * dpi_plane() + (size_t)y * dpi_config.width + x] = (uint16_t)value;
}

int fbref_dpi_recon_sample(int comp, int x, int y) {
  if (!dpi_recon || comp < 0 || comp >= fb_mode_planes(dpi_config.mode) || x < 0 || x >= dpi_config.width ||
      y < 0 || y >= dpi_config.height)
    return -1;
  return dpi_recon[(size_t)comp * dpi_plane() + (size_t)y * dpi_config.width + x];
}

/* raw little-endian 16-bit file of frames, each its planes back to back; frame n of the file */
int fbref_dpi_load_planes(const char *path, int n) {
  FILE *f = fopen(path, "rb");
  size_t samples = dpi_plane() * (size_t)fb_mode_planes(dpi_config.mode);
  size_t i;
  if (!f || !dpi_frame) {
    if (f) fclose(f);
    return -1;
  }
  if (fseek(f, (long)(samples * 2 * (size_t)n), SEEK_SET) != 0) {
    fclose(f);
    return -1;
  }
  for (i = 0; i < samples; i++) {
    int low = fgetc(f);
    int high = fgetc(f);
    if (low == EOF || high == EOF) {
      fclose(f);
      return -1;
    }
    dpi_frame[i] = (uint16_t)(high << 8 | low);
  }
  fclose(f);
  return 0;
}

void fbref_dpi_set_pixel(int x, int y, int value) {
  if (dpi_frame && x >= 0 && x < dpi_config.width && y >= 0 && y < dpi_config.height)
    dpi_frame[(size_t)y * dpi_config.width + x] = (uint16_t)value;
}

/* raw little-endian 16-bit frame, frame index n of the file */
int fbref_dpi_load_frame(const char *path, int n) {
  FILE *f = fopen(path, "rb");
  size_t pixels = (size_t)dpi_config.width * (size_t)dpi_config.height;
  size_t i;
  if (!f || !dpi_frame) return -1;
  if (fseek(f, (long)(pixels * 2 * (size_t)n), SEEK_SET) != 0) {
    fclose(f);
    return -1;
  }
  for (i = 0; i < pixels; i++) {
    int low = fgetc(f);
    int high = fgetc(f);
    if (low == EOF || high == EOF) {
      fclose(f);
      return -1;
    }
    dpi_frame[i] = (uint16_t)(high << 8 | low);
  }
  fclose(f);
  return 0;
}

/* NEAR of one stripe-line as the device chose it; once called, every line needs one */
void fbref_dpi_set_near(int line, int stripe, int near) {
  if (!dpi_frame || line < 0 || line >= dpi_config.height || stripe < 0 || stripe >= dpi_config.lanes) return;
  if (!dpi_near_map) {
    int i;
    dpi_near_map = (int *)malloc((size_t)dpi_config.height * dpi_config.lanes * sizeof(int));
    for (i = 0; i < dpi_config.height * dpi_config.lanes; i++) dpi_near_map[i] = 0;
  }
  dpi_near_map[line * dpi_config.lanes + stripe] = near;
}

int fbref_dpi_ctxdump(const char *path) {
  if (dpi_ctxdump) fclose(dpi_ctxdump);
  dpi_ctxdump = path && path[0] ? fopen(path, "w") : NULL;
  return dpi_ctxdump ? 0 : -1;
}

/* codes the loaded frame; returns the number of packets */
int fbref_dpi_encode_frame(void) {
  if (!dpi_frame) return -1;
  fb_packet_list_free(&dpi_packets);
  if (fb_encode_frame(&dpi_config, dpi_frame, dpi_near_map, &dpi_packets, dpi_recon, dpi_ctxdump) < 0) return -1;
  if (dpi_ctxdump) fflush(dpi_ctxdump);
  dpi_next_packet = 0;
  dpi_next_beat = 0;
  return dpi_packets.count;
}

/* payload bits of the last coded frame, raw component-lines at SW x B */
int fbref_dpi_payload_bits(void) {
  long bits = 0;
  int i;
  for (i = 0; i < dpi_packets.count; i++) {
    fb_header_t h;
    fb_header_unpack(dpi_packets.packets[i].beats, &h);
    bits += h.length;
  }
  return (int)bits;
}

int fbref_dpi_packet_beats(int packet) {
  if (packet < 0 || packet >= dpi_packets.count) return 0;
  return dpi_packets.packets[packet].beat_count;
}

/* bits [32 word + 31 : 32 word] of a beat */
int fbref_dpi_beat_word(int packet, int beat, int word) {
  const uint8_t *b;
  if (packet < 0 || packet >= dpi_packets.count || beat < 0 || beat >= dpi_packets.packets[packet].beat_count ||
      word < 0 || word > 3)
    return 0;
  b = dpi_packets.packets[packet].beats + (size_t)beat * FB_BEAT_BYTES + 4 * word;
  return (int)((uint32_t)b[0] | (uint32_t)b[1] << 8 | (uint32_t)b[2] << 16 | (uint32_t)b[3] << 24);
}

/* transmit-order iterator; returns 0 after the last beat */
int fbref_dpi_next_beat(int *w0, int *w1, int *w2, int *w3, int *last) {
  int count;
  if (dpi_next_packet >= dpi_packets.count) return 0;
  count = dpi_packets.packets[dpi_next_packet].beat_count;
  *w0 = fbref_dpi_beat_word(dpi_next_packet, dpi_next_beat, 0);
  *w1 = fbref_dpi_beat_word(dpi_next_packet, dpi_next_beat, 1);
  *w2 = fbref_dpi_beat_word(dpi_next_packet, dpi_next_beat, 2);
  *w3 = fbref_dpi_beat_word(dpi_next_packet, dpi_next_beat, 3);
  *last = dpi_next_beat == count - 1;
  if (++dpi_next_beat == count) {
    dpi_next_beat = 0;
    dpi_next_packet++;
  }
  return 1;
}

int fbref_dpi_recon_pixel(int x, int y) {
  if (!dpi_recon || x < 0 || x >= dpi_config.width || y < 0 || y >= dpi_config.height) return -1;
  return dpi_recon[(size_t)y * dpi_config.width + x];
}

/* decoder side: collect received beats, then decode the whole collection */
void fbref_dpi_rx_clear(void) {
  int i;
  fb_packet_list_free(&dpi_rx);
  dpi_rx_count = 0;
  for (i = 0; i < dpi_decoded_count; i++) fb_decoded_free(&dpi_decoded[i]);
  free(dpi_decoded);
  dpi_decoded = NULL;
  dpi_decoded_count = 0;
}

void fbref_dpi_rx_beat(int w0, int w1, int w2, int w3, int last) {
  int words[4];
  int i;
  uint8_t *b;
  words[0] = w0;
  words[1] = w1;
  words[2] = w2;
  words[3] = w3;
  if (dpi_rx_count == dpi_rx_capacity) {
    dpi_rx_capacity = dpi_rx_capacity ? 2 * dpi_rx_capacity : 64;
    dpi_rx_beats = (uint8_t *)realloc(dpi_rx_beats, (size_t)dpi_rx_capacity * FB_BEAT_BYTES);
  }
  b = dpi_rx_beats + (size_t)dpi_rx_count * FB_BEAT_BYTES;
  for (i = 0; i < FB_BEAT_BYTES; i++) b[i] = (uint8_t)((uint32_t)words[i / 4] >> (8 * (i % 4)));
  dpi_rx_count++;
  if (last) {
    fb_packet_list_add(&dpi_rx, dpi_rx_beats, dpi_rx_count);
    dpi_rx_count = 0;
  }
}

/* returns the number of frames started; build_color 0 decodes as a COLOR 0 build */
int fbref_dpi_rx_decode_color(int build_lanes, int max_bits, int build_color, const char *ctxdump_path) {
  FILE *dump = ctxdump_path && ctxdump_path[0] ? fopen(ctxdump_path, "w") : NULL;
  int i;
  for (i = 0; i < dpi_decoded_count; i++) fb_decoded_free(&dpi_decoded[i]);
  free(dpi_decoded);
  fb_decode_stream_color(&dpi_rx, build_lanes, max_bits, build_color, 0, &dpi_decoded, &dpi_decoded_count,
                         &dpi_counters, dump);
  if (dump) fclose(dump);
  return dpi_decoded_count;
}

int fbref_dpi_rx_decode(int build_lanes, int max_bits, const char *ctxdump_path) {
  return fbref_dpi_rx_decode_color(build_lanes, max_bits, 1, ctxdump_path);
}

int fbref_dpi_dec_pixel(int frame, int x, int y) {
  const fb_decoded_frame_t *f;
  if (frame < 0 || frame >= dpi_decoded_count) return -1;
  f = &dpi_decoded[frame];
  if (x < 0 || x >= f->width || y < 0 || y >= f->height) return -1;
  return f->pixels[(size_t)y * f->width + x];
}

int fbref_dpi_dec_sample(int frame, int comp, int x, int y) {
  const fb_decoded_frame_t *f;
  if (frame < 0 || frame >= dpi_decoded_count) return -1;
  f = &dpi_decoded[frame];
  if (comp < 0 || comp >= f->planes || x < 0 || x >= f->width || y < 0 || y >= f->height) return -1;
  return f->pixels[(size_t)comp * f->width * f->height + (size_t)y * f->width + x];
}

/* -1 never written, 0 decoded, 1 concealed */
int fbref_dpi_dec_comp_line_status(int frame, int line, int comp, int stripe) {
  const fb_decoded_frame_t *f;
  if (frame < 0 || frame >= dpi_decoded_count) return -1;
  f = &dpi_decoded[frame];
  if (line < 0 || line >= f->height || comp < 0 || comp >= f->planes || stripe < 0 || stripe >= f->lanes)
    return -1;
  return f->concealed[(line * f->planes + comp) * f->lanes + stripe];
}

int fbref_dpi_dec_line_status(int frame, int line, int stripe) {
  return fbref_dpi_dec_comp_line_status(frame, line, 0, stripe);
}

int fbref_dpi_dec_frame_mode(int frame) {
  if (frame < 0 || frame >= dpi_decoded_count) return -1;
  return dpi_decoded[frame].mode;
}

/* 0 frames, 1 lines decoded, 2 lines written, 3 crc errors, 4 header errors, 5 lost lines,
   6 concealed lines, 7 raw lines, 8 decode errors, 9 largest NEAR seen */
int fbref_dpi_counter(int id) {
  switch (id) {
    case 0: return (int)dpi_counters.frames;
    case 1: return (int)dpi_counters.lines_decoded;
    case 2: return (int)dpi_counters.lines_written;
    case 3: return (int)dpi_counters.crc_errors;
    case 4: return (int)dpi_counters.header_errors;
    case 5: return (int)dpi_counters.lost_lines;
    case 6: return (int)dpi_counters.concealed_lines;
    case 7: return (int)dpi_counters.raw_lines;
    case 8: return (int)dpi_counters.decode_errors;
    case 9: return dpi_counters.near_max_seen;
    default: return -1;
  }
}

#ifdef __cplusplus
}
#endif
