/* reference packets and the symbol stream behind them, for the coding back-end testbench */
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "../../model/fbref.h"

#ifdef __cplusplus
extern "C" {
#endif

enum { KIND_REGULAR = 1, KIND_RUN_ONES = 2, KIND_RUN_END = 3, KIND_INTERRUPT = 4 };

typedef struct {
  int kind;
  int errval;
  int a;
  int b_or_nn;
  int n;
  int ritype;
  int count;
} lane_symbol_t;

typedef struct {
  lane_symbol_t *symbols;
  int count;
  int capacity;
} symbol_list_t;

static fb_frame_config_t model_config;
static uint16_t *model_frame;
static uint16_t *model_recon;
static fb_packet_list_t model_packets;
static symbol_list_t *model_lines;
static int model_line_count;

static void symbol_add(symbol_list_t *list, const lane_symbol_t *symbol) {
  if (list->count == list->capacity) {
    list->capacity = list->capacity ? 2 * list->capacity : 64;
    list->symbols = (lane_symbol_t *)realloc(list->symbols, (size_t)list->capacity * sizeof(lane_symbol_t));
  }
  list->symbols[list->count++] = *symbol;
}

static unsigned lcg_state;

static unsigned lcg_next(void) {
  lcg_state = lcg_state * 1103515245u + 12345u;
  return (lcg_state >> 8) & 0xFFFFFF;
}

/* test picture: flat areas, ramps, noise and strokes mixed (patterns 0 to 4), noise (5), checkerboard (6) */
static void make_frame(int pattern) {
  int x, y;
  int maxval = (1 << model_config.bits) - 1;
  for (y = 0; y < model_config.height; y++) {
    for (x = 0; x < model_config.width; x++) {
      int value;
      int kind = (pattern + y / 3 + x / 40) % 5;
      if (pattern == 5) kind = 2;
      if (pattern == 6) kind = 5;
      switch (kind) {
        case 0: value = maxval / 3; break;
        case 1: value = (x * 7 + y * 3) & maxval; break;
        case 2: value = (int)(lcg_next() & (unsigned)maxval); break;
        case 3: value = ((x / 3 + y) % 4 == 0) ? maxval : 0; break;
        case 4: value = (maxval / 2 + (int)(lcg_next() % 9) - 4) & maxval; break;
        default: value = ((x + y) & 1) ? maxval : 0; break;
      }
      model_frame[(size_t)y * model_config.width + x] = (uint16_t)value;
    }
  }
}

/* one trace record of the model becomes zero or more symbols */
static int parse_record(const char *text, symbol_list_t *line) {
  lane_symbol_t symbol;
  const char *field;
  memset(&symbol, 0, sizeof(symbol));
  if (strstr(text, " regular ")) {
    symbol.kind = KIND_REGULAR;
    if (sscanf(strstr(text, "Errval="), "Errval=%d A=%d B=%d N=%d", &symbol.errval, &symbol.a, &symbol.b_or_nn,
               &symbol.n) != 4)
      return -1;
    symbol_add(line, &symbol);
  } else if (strstr(text, " interruption ")) {
    int limit;
    symbol.kind = KIND_INTERRUPT;
    if (sscanf(strstr(text, "RItype="), "RItype=%d", &symbol.ritype) != 1) return -1;
    if (sscanf(strstr(text, "Errval="), "Errval=%d A=%d N=%d Nn=%d", &symbol.errval, &symbol.a, &symbol.n,
               &symbol.b_or_nn) != 4)
      return -1;
    if (sscanf(strstr(text, "limit="), "limit=%d", &limit) != 1) return -1;
    symbol.count = 4 * model_config.bits - limit - 1;
    symbol_add(line, &symbol);
  } else if (strstr(text, " run to end of line ")) {
    return 0;
  } else if (strstr(text, " run ")) {
    int ones = 0;
    int remainder = 0;
    int j = 0;
    field = strstr(text, "bits=") + 5;
    while (field[ones] == '1') ones++;
    if (field[ones] != '0') return -1;
    for (field += ones + 1; *field == '0' || *field == '1'; field++, j++) remainder = remainder * 2 + (*field - '0');
    while (ones > 0) {
      symbol.kind = KIND_RUN_ONES;
      symbol.count = ones > 8 ? 8 : ones;
      ones -= symbol.count;
      symbol_add(line, &symbol);
    }
    symbol.kind = KIND_RUN_END;
    symbol.count = j;
    symbol.errval = remainder;
    symbol_add(line, &symbol);
  } else {
    return -1;
  }
  return 0;
}

int lane_model_encode(int lanes, int bits, int width, int height, int restart_lines, int near_ceiling,
                      int lock_mask, int frame_number, int pattern, int seed) {
  char text[1024];
  FILE *trace;
  int i, current = -1;
  int run_at_zero = 0;
  size_t pixels = (size_t)width * (size_t)height;

  memset(&model_config, 0, sizeof(model_config));
  model_config.width = width;
  model_config.height = height;
  model_config.bits = bits;
  model_config.lanes = lanes;
  model_config.restart_lines = restart_lines;
  model_config.near_ceiling = near_ceiling;
  model_config.lock_mask = (unsigned)lock_mask;
  model_config.frame_number = frame_number;
  if (!fb_frame_config_check(&model_config)) return -1;

  free(model_frame);
  free(model_recon);
  for (i = 0; i < model_line_count; i++) free(model_lines[i].symbols);
  free(model_lines);
  fb_packet_list_free(&model_packets);
  fb_packet_list_init(&model_packets);
  model_frame = (uint16_t *)calloc(pixels, sizeof(uint16_t));
  model_recon = (uint16_t *)calloc(pixels, sizeof(uint16_t));
  model_line_count = height * lanes;
  model_lines = (symbol_list_t *)calloc((size_t)model_line_count, sizeof(symbol_list_t));
  lcg_state = (unsigned)seed;
  make_frame(pattern);

  trace = tmpfile();
  if (!trace) return -1;
  fb_trace = trace;
  if (fb_encode_frame(&model_config, model_frame, NULL, &model_packets, model_recon, NULL) < 0) {
    fb_trace = NULL;
    fclose(trace);
    return -1;
  }
  fb_trace = NULL;

  /* every stripe-line's trace starts at x = 0, stripe-lines come in packet order; an interruption at
     x = 0 belongs to the empty run just before it */
  rewind(trace);
  while (fgets(text, sizeof(text), trace)) {
    int at_zero = strncmp(text, "x=0 ", 4) == 0;
    if (at_zero && !(run_at_zero && strstr(text, " interruption "))) current++;
    run_at_zero = at_zero && strstr(text, " run ") && !strstr(text, " run to end of line ");
    if (current < 0 || current >= model_line_count || parse_record(text, &model_lines[current]) != 0) {
      fclose(trace);
      return -1;
    }
  }
  fclose(trace);
  if (current != model_line_count - 1 || model_packets.count != model_line_count) return -1;
  return model_packets.count;
}

int lane_model_packet_beats(int packet) { return model_packets.packets[packet].beat_count; }

int lane_model_beat_word(int packet, int beat, int word) {
  const uint8_t *bytes = model_packets.packets[packet].beats + (size_t)beat * FB_BEAT_BYTES + (size_t)word * 4;
  return (int)((uint32_t)bytes[0] | (uint32_t)bytes[1] << 8 | (uint32_t)bytes[2] << 16 | (uint32_t)bytes[3] << 24);
}

int lane_model_symbol_count(int packet) { return model_lines[packet].count; }

void lane_model_symbol(int packet, int index, int *kind, int *errval, int *a, int *b_or_nn, int *n, int *ritype,
                       int *count) {
  const lane_symbol_t *symbol = &model_lines[packet].symbols[index];
  *kind = symbol->kind;
  *errval = symbol->errval;
  *a = symbol->a;
  *b_or_nn = symbol->b_or_nn;
  *n = symbol->n;
  *ritype = symbol->ritype;
  *count = symbol->count;
}

/* reconstructed pixel x of the stripe-line of a packet */
int lane_model_recon(int packet, int x) {
  int line = packet / model_config.lanes;
  int stripe = packet % model_config.lanes;
  int sw = model_config.width / model_config.lanes;
  return model_recon[(size_t)line * model_config.width + (size_t)stripe * sw + x];
}

#ifdef __cplusplus
}
#endif
