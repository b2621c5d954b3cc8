/* coding events of every packet that the reference model makes, for the testbench's covergroups */
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "fbref.h"

typedef struct {
  int run_to_edge;
  int whole_line_run;
  int interrupted_at_last;
  int escapes;
} events_t;

static int read_config(const char *path, fb_frame_config_t *cfg) {
  char line[256];
  FILE *f = fopen(path, "r");
  memset(cfg, 0, sizeof(*cfg));
  cfg->bits = 8;
  cfg->lanes = 8;
  cfg->restart_lines = 16;
  if (!f) return 1;
  while (fgets(line, sizeof(line), f)) {
    char key[64];
    long value;
    char *hash = strchr(line, '#');
    char *equals = strchr(line, '=');
    if (hash) *hash = '\0';
    if (equals) *equals = ' ';
    if (sscanf(line, "%63s %li", key, &value) != 2) continue;
    if (!strcmp(key, "width")) cfg->width = (int)value;
    else if (!strcmp(key, "height")) cfg->height = (int)value;
    else if (!strcmp(key, "bits")) cfg->bits = (int)value;
    else if (!strcmp(key, "lanes")) cfg->lanes = (int)value;
    else if (!strcmp(key, "t1")) cfg->t1 = (int)value;
    else if (!strcmp(key, "t2")) cfg->t2 = (int)value;
    else if (!strcmp(key, "t3")) cfg->t3 = (int)value;
    else if (!strcmp(key, "restart_lines")) cfg->restart_lines = (int)value;
    else if (!strcmp(key, "near_ceiling")) cfg->near_ceiling = (int)value;
    else if (!strcmp(key, "lock_mask")) cfg->lock_mask = (unsigned)value;
    else if (!strcmp(key, "frame_number")) cfg->frame_number = (int)value;
  }
  fclose(f);
  return 0;
}

/* one trace line of the model's encoder into the events of its stripe-line */
static void take_trace_line(const char *text, const fb_line_params_t *p, events_t *e) {
  int x, length, k, value, limit;
  const char *field;
  if (sscanf(text, "x=%d", &x) != 1) return;
  if (strstr(text, " run to end of line ")) {
    if (x == 0) e->whole_line_run++;
    else e->run_to_edge++;
    return;
  }
  if (strstr(text, " run RUNval=")) {
    field = strstr(text, "length=");
    if (field && sscanf(field, "length=%d", &length) == 1 && x + length == p->sw - 1) e->interrupted_at_last++;
    return;
  }
  field = strstr(text, " k=");
  if (!field || sscanf(field, " k=%d", &k) != 1) return;
  if (strstr(text, " regular ")) {
    field = strstr(text, "MErrval=");
    if (field && sscanf(field, "MErrval=%d", &value) == 1 && (value >> k) >= p->limit - p->qbpp - 1) e->escapes++;
    return;
  }
  field = strstr(text, "EMErrval=");
  if (!field || sscanf(field, "EMErrval=%d", &value) != 1) return;
  field = strstr(text, "limit=");
  if (field && sscanf(field, "limit=%d", &limit) == 1 && (value >> k) >= limit - p->qbpp - 1) e->escapes++;
}

int main(int argc, char **argv) {
  fb_frame_config_t cfg;
  fb_packet_list_t packets;
  uint16_t *frames, *recon;
  size_t pixels;
  long size;
  int frame_count, n, t1, t2, t3;
  FILE *in, *out;

  if (argc != 4) {
    fprintf(stderr, "usage: coding_events CONFIG FRAMES.raw OUT\n");
    return 2;
  }
  if (read_config(argv[1], &cfg) || !fb_frame_config_check(&cfg)) {
    fprintf(stderr, "%s: invalid configuration\n", argv[1]);
    return 1;
  }
  in = fopen(argv[2], "rb");
  if (!in) {
    fprintf(stderr, "cannot read %s\n", argv[2]);
    return 1;
  }
  fseek(in, 0, SEEK_END);
  size = ftell(in);
  rewind(in);
  pixels = (size_t)cfg.width * (size_t)cfg.height;
  frame_count = (int)((size_t)size / (2 * pixels));
  if (frame_count < 1) {
    fprintf(stderr, "%s holds no whole frame\n", argv[2]);
    return 1;
  }
  frames = (uint16_t *)malloc((size_t)frame_count * pixels * sizeof(uint16_t));
  recon = (uint16_t *)malloc(pixels * sizeof(uint16_t));
  for (n = 0; n < frame_count * (int)pixels; n++) {
    int low = fgetc(in);
    int high = fgetc(in);
    frames[n] = (uint16_t)(low | high << 8);
  }
  fclose(in);
  out = fopen(argv[3], "w");
  if (!out) {
    fprintf(stderr, "cannot write %s\n", argv[3]);
    return 1;
  }
  fb_frame_thresholds(&cfg, &t1, &t2, &t3);
  fb_packet_list_init(&packets);

  /* the encoder's trace gives every coding step. A stripe-line starts with a step at x=0 other than an
     interruption, which always follows its run and can sit at x=0 after a run of length 0 */
  for (n = 0; n < frame_count; n++) {
    fb_frame_config_t frame_cfg = cfg;
    char text[4096];
    int first = packets.count;
    int index = first - 1;
    events_t *events;
    fb_line_params_t p;
    frame_cfg.frame_number = (cfg.frame_number + n) & 0xFFFF;
    fb_trace = tmpfile();
    if (!fb_trace || fb_encode_frame(&frame_cfg, frames + (size_t)n * pixels, NULL, &packets, recon, NULL) < 0) {
      fprintf(stderr, "the model could not encode frame %d\n", n);
      return 1;
    }
    events = (events_t *)calloc((size_t)(packets.count - first), sizeof(events_t));
    rewind(fb_trace);
    memset(&p, 0, sizeof(p));
    while (fgets(text, sizeof(text), fb_trace)) {
      if (!strncmp(text, "x=0 ", 4) && !strstr(text, " interruption ")) {
        fb_header_t h;
        if (++index >= packets.count) break;
        fb_header_unpack(packets.packets[index].beats, &h);
        fb_line_params(&p, h.bits, h.near, t1, t2, t3, cfg.width / cfg.lanes);
      }
      if (index >= first) take_trace_line(text, &p, &events[index - first]);
    }
    fclose(fb_trace);
    fb_trace = NULL;
    if (index != packets.count - 1) {
      fprintf(stderr, "frame %d: the trace holds %d stripe-lines, %d packets were made\n", n, index - first + 1,
              packets.count - first);
      return 1;
    }
    for (index = first; index < packets.count; index++) {
      fb_header_t h;
      const events_t *e = &events[index - first];
      fb_header_unpack(packets.packets[index].beats, &h);
      /* a raw line sends none of its codes */
      fprintf(out, "%d %d %d %d %d %d %d %d %d %d\n", index, n, h.line, h.stripe, h.bits, h.raw,
              h.raw ? 0 : e->run_to_edge, h.raw ? 0 : e->whole_line_run, h.raw ? 0 : e->interrupted_at_last,
              h.raw ? 0 : e->escapes);
    }
    free(events);
  }
  fclose(out);
  fb_packet_list_free(&packets);
  free(frames);
  free(recon);
  return 0;
}
