#ifndef FBREF_H
#define FBREF_H

#include <stddef.h>
#include <stdint.h>
#include <stdio.h>

#ifdef __cplusplus
extern "C" {
#endif

#define FB_BANKS 9
#define FB_ROWS 41
#define FB_RESET 64
#define FB_SW_MAX 480
#define FB_LANES_MAX 8
#define FB_BITS_MIN 8
#define FB_BITS_MAX 16
#define FB_NEAR_MAX 15
#define FB_BEAT_BYTES 16
#define FB_HEADER_BEATS 2
#define FB_PKT_SYNC 0xFB5Au
#define FB_PKT_VERSION 1u
#define FB_PKT_VERSION_COLOR 2u
#define FB_COMPONENTS 3

/* FRAME_FMT MODE */
enum { FB_MODE_GRAY = 0, FB_MODE_COMP3 = 1, FB_MODE_XFORM = 2 };

/* context store */
typedef struct {
  int32_t a;
  int32_t b;
  int32_t c;
  int32_t n;
  int valid;
} fb_context_t;

typedef struct {
  int32_t a;
  int32_t n;
  int32_t nn;
  int valid;
} fb_ri_context_t;

typedef struct {
  fb_context_t regular[FB_BANKS][FB_ROWS];
  fb_ri_context_t ri[2];
  int run_index;
  /* reset requested at the end of a raw line, applied with the next line's NEAR */
  int reset_pending;
  /* color: RUNindex of each component, swapped into run_index around a component-line */
  int comp_run_index[FB_COMPONENTS];
} fb_state_t;

/* constants of one stripe-line */
typedef struct {
  int bits;
  int near;
  int t1;
  int t2;
  int t3;
  int sw;
  int maxval;
  int range;
  int qbpp;
  int limit;
  int initial_a;
} fb_line_params_t;

/* growable bit string, MSB first in each byte */
typedef struct {
  uint8_t *data;
  size_t capacity;
  size_t bits;
} fb_bits_t;

/* decoder errors */
enum {
  FB_OK = 0,
  FB_ERR_EXHAUSTED = 1,
  FB_ERR_UNARY = 2,
  FB_ERR_RUN = 3,
  FB_ERR_TRAILING = 4,
  FB_ERR_LENGTH = 5
};

extern const int fb_j_table[32];
extern FILE *fb_trace;

/* event counts, so tests can show which corners they reached */
typedef struct {
  long escapes;
  long wraps;
  long halvings;
  long ri_halvings;
  long interruptions[2];
  long eol_runs;
  long raw_lines;
  long empty_lines;
  /* transform predictions and run reconstructions that the clamp changed */
  long xform_clamps;
} fb_stats_t;

extern fb_stats_t fb_stats;

void fb_line_params(fb_line_params_t *p, int bits, int near, int t1, int t2, int t3, int sw);
void fb_default_thresholds(int bits, int *t1, int *t2, int *t3);
int fb_range(int bits, int near);
void fb_state_reset(fb_state_t *st, const fb_line_params_t *p);
int fb_context_row(int q1, int q2);

void fb_bits_init(fb_bits_t *b);
void fb_bits_free(fb_bits_t *b);
void fb_bits_put(fb_bits_t *b, uint64_t value, int count);
int fb_bits_get(const fb_bits_t *b, size_t pos);
void fb_golomb_put(fb_bits_t *b, uint32_t value, int k, int limit, int qbpp);

/* one stripe-line; returns the coded length in bits, *raw set when it exceeds SW * B */
size_t fb_encode_line(const fb_line_params_t *p, const uint16_t *source, const uint16_t *above,
                      fb_state_t *st, fb_bits_t *out, uint16_t *recon, int *raw);
void fb_raw_payload(const fb_line_params_t *p, const uint16_t *recon, fb_bits_t *out);
int fb_decode_line(const fb_line_params_t *p, const uint8_t *payload, size_t length_bits,
                   int raw, const uint16_t *above, fb_state_t *st, uint16_t *recon);

/* the transform: base is component 0's reconstruction on the current line, base_above its row above (the
   band-start constant c(0) on a band's first line); NULL for both codes a grayscale line */
size_t fb_encode_line_xform(const fb_line_params_t *p, const uint16_t *source, const uint16_t *above,
                            const uint16_t *base, const uint16_t *base_above, fb_state_t *st, fb_bits_t *out,
                            uint16_t *recon, int *raw);
int fb_decode_line_xform(const fb_line_params_t *p, const uint8_t *payload, size_t length_bits, int raw,
                         const uint16_t *above, const uint16_t *base, const uint16_t *base_above, fb_state_t *st,
                         uint16_t *recon);

uint32_t fb_crc32(uint32_t crc, const uint8_t *data, size_t length);

/* frames and packets */
typedef struct {
  int width;
  int height;
  int bits;
  int lanes;
  int t1;
  int t2;
  int t3;
  int restart_lines;
  int near_ceiling;
  unsigned lock_mask;
  int frame_number;
  int mode;
} fb_frame_config_t;

typedef struct {
  int frame;
  int line;
  int stripe;
  int near;
  int raw;
  int band_start;
  int ctx_reset;
  int length;
  int width;
  int height;
  int bits;
  int lanes;
  int t1;
  int t2;
  int t3;
  int p0;
  /* color packets (VERSION 2) only, zero in grayscale */
  int comp;
  int mode;
} fb_header_t;

typedef struct {
  uint8_t *beats;
  int beat_count;
} fb_packet_t;

typedef struct {
  fb_packet_t *packets;
  int count;
  int capacity;
} fb_packet_list_t;

void fb_packet_list_init(fb_packet_list_t *list);
void fb_packet_list_free(fb_packet_list_t *list);
void fb_packet_list_add(fb_packet_list_t *list, const uint8_t *beats, int beat_count);

void fb_header_pack(const fb_header_t *h, uint8_t *beats);
void fb_header_unpack(const uint8_t *beats, fb_header_t *h);
void fb_frame_thresholds(const fb_frame_config_t *cfg, int *t1, int *t2, int *t3);
int fb_frame_config_check(const fb_frame_config_t *cfg);

int fb_mode_planes(int mode);

/* frame and recon hold fb_mode_planes(mode) planes of width x height samples back to back.
   near_map: NULL for the fixed rule, else height x lanes NEAR values (from received headers), shared by the
   three component-lines of a stripe-line */
int fb_encode_frame(const fb_frame_config_t *cfg, const uint16_t *frame, const int *near_map,
                    fb_packet_list_t *out, uint16_t *recon, FILE *ctxdump);

typedef struct {
  long frames;
  long lines_decoded;
  long lines_written;
  long crc_errors;
  long header_errors;
  long lost_lines;
  long concealed_lines;
  long raw_lines;
  long decode_errors;
  int near_max_seen;
} fb_counters_t;

/* concealed: -1 never written (stream ended, or the lane started a new frame), 0 decoded, 1 concealed.
   pixels holds planes planes; near_used and concealed are indexed ((line * planes + comp) * lanes + stripe).
   left: the lane left the frame for a new frame of its own or when the frame was ended four decoder frame
   starts later (evicted); ended: the frame has ended, as the interface specification's "Interrupt" defines it */
typedef struct {
  int frame;
  int width;
  int height;
  int bits;
  int lanes;
  int joined[FB_LANES_MAX];
  int left[FB_LANES_MAX];
  int evicted;
  int ended;
  uint16_t *pixels;
  int *near_used;
  int *concealed;
  int mode;
  int planes;
} fb_decoded_frame_t;

/* one intact packet of a lane in step; returns FB_OK or an error */
int fb_decode_packet(const fb_packet_t *packet, const uint16_t *above, fb_state_t *st, uint16_t *recon,
                     fb_header_t *h);

void fb_decoded_free(fb_decoded_frame_t *f);
/* build_lanes 0 accepts any LANES field */
int fb_decode_stream(const fb_packet_list_t *in, int build_lanes, int max_bits, fb_decoded_frame_t **frames,
                     int *frame_count, fb_counters_t *counters, FILE *ctxdump);
/* stop set: the decoder is disabled after the last packet, so the rest of every lane's frame is concealed */
int fb_decode_stream_stop(const fb_packet_list_t *in, int build_lanes, int max_bits, int stop,
                          fb_decoded_frame_t **frames, int *frame_count, fb_counters_t *counters, FILE *ctxdump);
/* build_color 0 takes every color packet as a bad header, as a COLOR 0 build does */
int fb_decode_stream_color(const fb_packet_list_t *in, int build_lanes, int max_bits, int build_color, int stop,
                           fb_decoded_frame_t **frames, int *frame_count, fb_counters_t *counters, FILE *ctxdump);

int fb_write_packets(FILE *f, const fb_packet_list_t *list);
int fb_read_packets(FILE *f, fb_packet_list_t *list);

#ifdef __cplusplus
}
#endif

#endif
