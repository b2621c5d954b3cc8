#include "fbref.h"

#include <assert.h>
#include <stdlib.h>
#include <string.h>

const int fb_j_table[32] = {0, 0, 0, 0, 1, 1, 1, 1, 2,  2,  2,  2,  3,  3,  3,  3,
                            4, 4, 5, 5, 6, 6, 7, 7, 8, 9, 10, 11, 12, 13, 14, 15};

FILE *fb_trace = NULL;
fb_stats_t fb_stats;

static int imin(int a, int b) { return a < b ? a : b; }
static int imax(int a, int b) { return a > b ? a : b; }
static int iabs(int a) { return a < 0 ? -a : a; }

/* per-line constants */

int fb_range(int bits, int near) {
  int maxval = (1 << bits) - 1;
  return (maxval + 2 * near) / (2 * near + 1) + 1;
}

void fb_default_thresholds(int bits, int *t1, int *t2, int *t3) {
  int maxval = (1 << bits) - 1;
  int factor = (imin(maxval, 4095) + 128) >> 8;
  *t1 = factor + 2;
  *t2 = 4 * factor + 3;
  *t3 = 17 * factor + 4;
}

void fb_line_params(fb_line_params_t *p, int bits, int near, int t1, int t2, int t3, int sw) {
  p->bits = bits;
  p->near = near;
  p->t1 = t1;
  p->t2 = t2;
  p->t3 = t3;
  p->sw = sw;
  p->maxval = (1 << bits) - 1;
  p->range = fb_range(bits, near);
  p->qbpp = 0;
  while ((1 << p->qbpp) < p->range) p->qbpp++;
  p->limit = 2 * (bits + imax(8, bits));
  p->initial_a = imax(2, (p->range + 32) >> 6);
}

void fb_state_reset(fb_state_t *st, const fb_line_params_t *p) {
  int bank, row, i;
  for (bank = 0; bank < FB_BANKS; bank++) {
    for (row = 0; row < FB_ROWS; row++) {
      st->regular[bank][row].a = p->initial_a;
      st->regular[bank][row].b = 0;
      st->regular[bank][row].c = 0;
      st->regular[bank][row].n = 1;
      st->regular[bank][row].valid = 0;
    }
  }
  for (i = 0; i < 2; i++) {
    st->ri[i].a = p->initial_a;
    st->ri[i].n = 1;
    st->ri[i].nn = 0;
    st->ri[i].valid = 0;
  }
  st->run_index = 0;
  st->reset_pending = 0;
  for (i = 0; i < FB_COMPONENTS; i++) st->comp_run_index[i] = 0;
}

int fb_context_row(int q1, int q2) {
  if (q1 == 0) return q2;
  return 5 + (q1 - 1) * 9 + (q2 + 4);
}

/* bit strings */

void fb_bits_init(fb_bits_t *b) {
  b->data = NULL;
  b->capacity = 0;
  b->bits = 0;
}

void fb_bits_free(fb_bits_t *b) {
  free(b->data);
  fb_bits_init(b);
}

static void bits_put_bit(fb_bits_t *b, int bit) {
  size_t byte = b->bits >> 3;
  if (byte >= b->capacity) {
    size_t capacity = b->capacity ? 2 * b->capacity : 256;
    b->data = (uint8_t *)realloc(b->data, capacity);
    memset(b->data + b->capacity, 0, capacity - b->capacity);
    b->capacity = capacity;
  }
  if (bit) b->data[byte] |= (uint8_t)(0x80u >> (b->bits & 7));
  b->bits++;
}

void fb_bits_put(fb_bits_t *b, uint64_t value, int count) {
  int i;
  for (i = count - 1; i >= 0; i--) bits_put_bit(b, (int)((value >> i) & 1u));
}

int fb_bits_get(const fb_bits_t *b, size_t pos) { return (b->data[pos >> 3] >> (7 - (pos & 7))) & 1; }

void fb_golomb_put(fb_bits_t *b, uint32_t value, int k, int limit, int qbpp) {
  uint32_t high = value >> k;
  if (high < (uint32_t)(limit - qbpp - 1)) {
    fb_bits_put(b, 0, (int)high);
    fb_bits_put(b, 1, 1);
    fb_bits_put(b, value & ((1u << k) - 1u), k);
  } else {
    fb_stats.escapes++;
    fb_bits_put(b, 0, limit - qbpp - 1);
    fb_bits_put(b, 1, 1);
    fb_bits_put(b, value - 1u, qbpp);
  }
}

/* reader over a payload */
typedef struct {
  const uint8_t *data;
  size_t length;
  size_t pos;
  int error;
} bit_reader_t;

static int reader_bit(bit_reader_t *r) {
  int bit;
  if (r->pos >= r->length) {
    r->error = FB_ERR_EXHAUSTED;
    return 0;
  }
  bit = (r->data[r->pos >> 3] >> (7 - (r->pos & 7))) & 1;
  r->pos++;
  return bit;
}

static uint32_t reader_bits(bit_reader_t *r, int count) {
  uint32_t value = 0;
  int i;
  for (i = 0; i < count; i++) value = (value << 1) | (uint32_t)reader_bit(r);
  return value;
}

static uint32_t golomb_get(bit_reader_t *r, int k, int limit, int qbpp) {
  int zeros = 0;
  while (!r->error && reader_bit(r) == 0) {
    if (r->error) break;
    zeros++;
    if (zeros > limit - qbpp - 1) {
      r->error = FB_ERR_UNARY;
      return 0;
    }
  }
  if (r->error) return 0;
  if (zeros < limit - qbpp - 1) return ((uint32_t)zeros << k) | reader_bits(r, k);
  return reader_bits(r, qbpp) + 1u;
}

/* shared steps of the coding loop */

static int quantize_gradient(const fb_line_params_t *p, int d) {
  if (d >= -p->near && d <= p->near) return 0;
  if (d <= -p->t3) return -4;
  if (d <= -p->t2) return -3;
  if (d <= -p->t1) return -2;
  if (d < 0) return -1;
  if (d < p->t1) return 1;
  if (d < p->t2) return 2;
  if (d < p->t3) return 3;
  return 4;
}

static int med_predict(int ra, int rb, int rc) {
  if (rc >= imax(ra, rb)) return imin(ra, rb);
  if (rc <= imin(ra, rb)) return imax(ra, rb);
  return ra + rb - rc;
}

static int near_quantize(const fb_line_params_t *p, int errval) {
  if (p->near == 0) return errval;
  if (errval > 0) return (errval + p->near) / (2 * p->near + 1);
  return -((p->near - errval) / (2 * p->near + 1));
}

static int reconstruct(const fb_line_params_t *p, int px, int sign, int errval) {
  int step = 2 * p->near + 1;
  int rx = px + sign * errval * step;
  if (rx < -p->near) {
    rx += p->range * step;
    fb_stats.wraps++;
  } else if (rx > p->maxval + p->near) {
    rx -= p->range * step;
    fb_stats.wraps++;
  }
  if (rx < 0) rx = 0;
  if (rx > p->maxval) rx = p->maxval;
  return rx;
}

static int modulo_reduce(const fb_line_params_t *p, int errval) {
  if (errval < 0) errval += p->range;
  if (errval >= (p->range + 1) / 2) errval -= p->range;
  return errval;
}

static int golomb_k(int n, int a) {
  int k = 0;
  while (((int64_t)n << k) < a) k++;
  return k;
}

static void context_update(const fb_line_params_t *p, fb_context_t *c, int errval) {
  c->b += errval * (2 * p->near + 1);
  c->a += iabs(errval);
  if (c->n == FB_RESET) {
    fb_stats.halvings++;
    c->a >>= 1;
    c->b = c->b >= 0 ? c->b >> 1 : -((1 - c->b) >> 1);
    c->n >>= 1;
  }
  c->n += 1;
  if (c->b <= -c->n) {
    c->b += c->n;
    if (c->c > -128) c->c--;
    if (c->b <= -c->n) c->b = -c->n + 1;
  } else if (c->b > 0) {
    c->b -= c->n;
    if (c->c < 127) c->c++;
    if (c->b > 0) c->b = 0;
  }
  c->valid = 1;
}

static void ri_update(fb_ri_context_t *c, int errval, int emerrval, int ritype) {
  if (errval < 0) c->nn += 1;
  c->a += (emerrval + 1 - ritype) >> 1;
  if (c->n == FB_RESET) {
    fb_stats.ri_halvings++;
    c->a >>= 1;
    c->n >>= 1;
    c->nn >>= 1;
  }
  c->n += 1;
  c->valid = 1;
}

typedef struct {
  int ra;
  int rb;
  int rc;
  int rd;
} neighbours_t;

/* component 0's value at x under the transform, 0 without it */
static int base_at(const uint16_t *base, int x) { return base ? base[x] : 0; }

static int clamp_sample(const fb_line_params_t *p, int value) {
  if (value < 0) return 0;
  if (value > p->maxval) return p->maxval;
  return value;
}

/* clamp of a value formed on differences, counted for the self-tests */
static int clamp_xform(const fb_line_params_t *p, const uint16_t *base, int value) {
  int clamped = clamp_sample(p, value);
  if (base && clamped != value) fb_stats.xform_clamps++;
  return clamped;
}

/* differences from component 0 are formed inside the stripe only, then the edge rules apply to them */
static neighbours_t neighbours(const fb_line_params_t *p, const uint16_t *above, const uint16_t *recon,
                               const uint16_t *base, const uint16_t *base_above, int x) {
  neighbours_t n;
  n.rb = above[x] - base_at(base_above, x);
  n.rd = x == p->sw - 1 ? n.rb : above[x + 1] - base_at(base_above, x + 1);
  if (x == 0) {
    n.ra = n.rb;
    n.rc = n.rb;
  } else {
    n.ra = recon[x - 1] - base_at(base, x - 1);
    n.rc = above[x - 1] - base_at(base_above, x - 1);
  }
  return n;
}

typedef struct {
  int run;
  int sign;
  int bank;
  int row;
} context_t;

static context_t classify(const fb_line_params_t *p, const neighbours_t *n) {
  context_t ctx;
  int q1 = quantize_gradient(p, n->rd - n->rb);
  int q2 = quantize_gradient(p, n->rb - n->rc);
  int q3 = quantize_gradient(p, n->rc - n->ra);
  ctx.run = q1 == 0 && q2 == 0 && q3 == 0;
  ctx.sign = 1;
  if (q1 != 0 || q2 != 0) {
    if (q1 < 0 || (q1 == 0 && q2 < 0)) {
      ctx.sign = -1;
      q1 = -q1;
      q2 = -q2;
      q3 = -q3;
    }
  } else if (q3 < 0) {
    ctx.sign = -1;
    q3 = -q3;
  }
  ctx.bank = q3 + 4;
  ctx.row = fb_context_row(q1, q2);
  return ctx;
}

static int map_regular(const fb_line_params_t *p, const fb_context_t *c, int k, int errval) {
  if (p->near == 0 && k == 0 && 2 * c->b <= -c->n)
    return errval >= 0 ? 2 * errval + 1 : -2 * (errval + 1);
  return errval >= 0 ? 2 * errval : -2 * errval - 1;
}

static int unmap_regular(const fb_line_params_t *p, const fb_context_t *c, int k, int merrval) {
  if (p->near == 0 && k == 0 && 2 * c->b <= -c->n)
    return (merrval & 1) ? (merrval - 1) / 2 : -(merrval / 2) - 1;
  return (merrval & 1) ? -((merrval + 1) / 2) : merrval / 2;
}

static int ri_k(const fb_ri_context_t *c, int ritype) {
  int temp = ritype ? c->a + (c->n >> 1) : c->a;
  return golomb_k(c->n, temp);
}

static void advance_run_index(fb_state_t *st, int length) {
  while (length >= (1 << fb_j_table[st->run_index])) {
    length -= 1 << fb_j_table[st->run_index];
    if (st->run_index < 31) st->run_index++;
  }
}

static void apply_pending_reset(const fb_line_params_t *p, fb_state_t *st) {
  if (st->reset_pending) fb_state_reset(st, p);
}

/* encoder */

/* the prediction returns to the sample's own values before the one clamp */
static int regular_prediction(const fb_line_params_t *p, const neighbours_t *n, const context_t *ctx,
                              const fb_context_t *c, const uint16_t *base, int x) {
  int px = med_predict(n->ra, n->rb, n->rc);
  px += ctx->sign * c->c;
  return clamp_xform(p, base, px + base_at(base, x));
}

static void encode_regular(const fb_line_params_t *p, const neighbours_t *n, const context_t *ctx,
                           int ix, const uint16_t *base, fb_state_t *st, fb_bits_t *out, uint16_t *recon, int x) {
  fb_context_t *c = &st->regular[ctx->bank][ctx->row];
  size_t start = out->bits;
  int px = regular_prediction(p, n, ctx, c, base, x);
  int errval, rx, k, merrval;
  errval = ix - px;
  if (ctx->sign < 0) errval = -errval;
  errval = near_quantize(p, errval);
  rx = reconstruct(p, px, ctx->sign, errval);
  assert(iabs(rx - ix) <= p->near);
  errval = modulo_reduce(p, errval);
  k = golomb_k(c->n, c->a);
  merrval = map_regular(p, c, k, errval);
  fb_golomb_put(out, (uint32_t)merrval, k, p->limit, p->qbpp);
  if (fb_trace) {
    size_t i;
    fprintf(fb_trace, "x=%d regular Ra=%d Rb=%d Rc=%d Rd=%d bank=%d row=%d sign=%+d C=%d Px=%d Ix=%d Errval=%d A=%d B=%d N=%d k=%d MErrval=%d Rx=%d bits=",
            x, n->ra, n->rb, n->rc, n->rd, ctx->bank, ctx->row, ctx->sign, c->c, px, ix, errval, c->a, c->b,
            c->n, k, merrval, rx);
    for (i = start; i < out->bits; i++) fputc('0' + fb_bits_get(out, i), fb_trace);
    fputc('\n', fb_trace);
  }
  context_update(p, c, errval);
  recon[x] = (uint16_t)rx;
}

static void encode_interruption(const fb_line_params_t *p, const neighbours_t *n, int ix, const uint16_t *base,
                                fb_state_t *st, fb_bits_t *out, uint16_t *recon, int x) {
  int ritype = iabs(n->ra - n->rb) <= p->near;
  fb_ri_context_t *c = &st->ri[ritype];
  size_t start = out->bits;
  fb_stats.interruptions[ritype]++;
  int px = clamp_xform(p, base, (ritype ? n->ra : n->rb) + base_at(base, x));
  int sign = 1;
  int errval = ix - px;
  int rx, k, map, emerrval, limit;
  if (!ritype && n->ra > n->rb) {
    errval = -errval;
    sign = -1;
  }
  errval = near_quantize(p, errval);
  rx = reconstruct(p, px, sign, errval);
  assert(iabs(rx - ix) <= p->near);
  errval = modulo_reduce(p, errval);
  k = ri_k(c, ritype);
  map = (k == 0 && errval > 0 && 2 * c->nn < c->n) || (errval < 0 && (2 * c->nn >= c->n || k != 0));
  emerrval = 2 * iabs(errval) - ritype - map;
  limit = p->limit - fb_j_table[st->run_index] - 1;
  fb_golomb_put(out, (uint32_t)emerrval, k, limit, p->qbpp);
  if (fb_trace) {
    size_t i;
    fprintf(fb_trace, "x=%d interruption Ra=%d Rb=%d RItype=%d Px=%d Ix=%d Errval=%d A=%d N=%d Nn=%d k=%d map=%d EMErrval=%d limit=%d Rx=%d bits=",
            x, n->ra, n->rb, ritype, px, ix, errval, c->a, c->n, c->nn, k, map, emerrval, limit, rx);
    for (i = start; i < out->bits; i++) fputc('0' + fb_bits_get(out, i), fb_trace);
    fputc('\n', fb_trace);
  }
  ri_update(c, errval, emerrval, ritype);
  if (st->run_index > 0) st->run_index--;
  recon[x] = (uint16_t)rx;
}

size_t fb_encode_line(const fb_line_params_t *p, const uint16_t *source, const uint16_t *above,
                      fb_state_t *st, fb_bits_t *out, uint16_t *recon, int *raw) {
  return fb_encode_line_xform(p, source, above, NULL, NULL, st, out, recon, raw);
}

size_t fb_encode_line_xform(const fb_line_params_t *p, const uint16_t *source, const uint16_t *above,
                            const uint16_t *base, const uint16_t *base_above, fb_state_t *st, fb_bits_t *out,
                            uint16_t *recon, int *raw) {
  size_t start = out->bits;
  int x = 0;
  apply_pending_reset(p, st);
  while (x < p->sw) {
    neighbours_t n = neighbours(p, above, recon, base, base_above, x);
    context_t ctx = classify(p, &n);
    if (!ctx.run) {
      encode_regular(p, &n, &ctx, source[x], base, st, out, recon, x);
      x++;
      continue;
    }

    {
      int runval = n.ra;
      int length = 0;
      size_t run_start = out->bits;
      int run_index_start = st->run_index;
      /* the run goes on while the sample is within NEAR of its reconstruction, the clamp included */
      while (x + length < p->sw &&
             iabs((int)source[x + length] - clamp_sample(p, runval + base_at(base, x + length))) <= p->near) {
        recon[x + length] = (uint16_t)clamp_xform(p, base, runval + base_at(base, x + length));
        length++;
      }
      if (x + length == p->sw) {
        fb_stats.eol_runs++;
        advance_run_index(st, length);
        if (fb_trace)
          fprintf(fb_trace, "x=%d run to end of line RUNval=%d length=%d RUNindex %d->%d bits=\n", x, runval,
                  length, run_index_start, st->run_index);
        x = p->sw;
        break;
      }
      {
        int remaining = length;
        while (remaining >= (1 << fb_j_table[st->run_index])) {
          fb_bits_put(out, 1, 1);
          remaining -= 1 << fb_j_table[st->run_index];
          if (st->run_index < 31) st->run_index++;
        }
        fb_bits_put(out, 0, 1);
        fb_bits_put(out, (uint64_t)remaining, fb_j_table[st->run_index]);
      }
      if (fb_trace) {
        size_t i;
        fprintf(fb_trace, "x=%d run RUNval=%d length=%d RUNindex %d->%d bits=", x, runval, length,
                run_index_start, st->run_index);
        for (i = run_start; i < out->bits; i++) fputc('0' + fb_bits_get(out, i), fb_trace);
        fputc('\n', fb_trace);
      }
      /* Ra' of the interruption sample is RUNval', which a clamped run reconstruction does not give back */
      x += length;
      n = neighbours(p, above, recon, base, base_above, x);
      n.ra = runval;
      encode_interruption(p, &n, source[x], base, st, out, recon, x);
      x++;
    }
  }
  *raw = out->bits - start > (size_t)p->sw * (size_t)p->bits;
  if (*raw) {
    st->reset_pending = 1;
    fb_stats.raw_lines++;
  }
  if (out->bits == start) fb_stats.empty_lines++;
  return out->bits - start;
}

void fb_raw_payload(const fb_line_params_t *p, const uint16_t *recon, fb_bits_t *out) {
  int x;
  for (x = 0; x < p->sw; x++) fb_bits_put(out, recon[x], p->bits);
}

/* decoder */

int fb_decode_line(const fb_line_params_t *p, const uint8_t *payload, size_t length_bits, int raw,
                   const uint16_t *above, fb_state_t *st, uint16_t *recon) {
  return fb_decode_line_xform(p, payload, length_bits, raw, above, NULL, NULL, st, recon);
}

int fb_decode_line_xform(const fb_line_params_t *p, const uint8_t *payload, size_t length_bits, int raw,
                         const uint16_t *above, const uint16_t *base, const uint16_t *base_above, fb_state_t *st,
                         uint16_t *recon) {
  bit_reader_t r;
  int x = 0;
  r.data = payload;
  r.length = length_bits;
  r.pos = 0;
  r.error = FB_OK;
  apply_pending_reset(p, st);

  if (raw) {
    if (length_bits != (size_t)p->sw * (size_t)p->bits) return FB_ERR_LENGTH;
    for (x = 0; x < p->sw; x++) recon[x] = (uint16_t)reader_bits(&r, p->bits);
    st->reset_pending = 1;
    return r.error;
  }

  while (x < p->sw) {
    neighbours_t n = neighbours(p, above, recon, base, base_above, x);
    context_t ctx = classify(p, &n);
    if (!ctx.run) {
      fb_context_t *c = &st->regular[ctx.bank][ctx.row];
      int px = regular_prediction(p, &n, &ctx, c, base, x);
      int k = golomb_k(c->n, c->a);
      int merrval, errval;
      merrval = (int)golomb_get(&r, k, p->limit, p->qbpp);
      if (r.error) return r.error;
      errval = unmap_regular(p, c, k, merrval);
      recon[x] = (uint16_t)reconstruct(p, px, ctx.sign, errval);
      context_update(p, c, errval);
      x++;
      continue;
    }

    {
      int runval = n.ra;
      int length = 0;
      int i;
      if (r.pos == r.length) {
        for (i = x; i < p->sw; i++) recon[i] = (uint16_t)clamp_sample(p, runval + base_at(base, i));
        advance_run_index(st, p->sw - x);
        x = p->sw;
        break;
      }
      for (;;) {
        int bit = reader_bit(&r);
        if (r.error) return r.error;
        if (bit) {
          length += 1 << fb_j_table[st->run_index];
          if (x + length >= p->sw) return FB_ERR_RUN;
          if (st->run_index < 31) st->run_index++;
        } else {
          length += (int)reader_bits(&r, fb_j_table[st->run_index]);
          if (r.error) return r.error;
          if (x + length >= p->sw) return FB_ERR_RUN;
          break;
        }
      }
      for (i = 0; i < length; i++) recon[x + i] = (uint16_t)clamp_sample(p, runval + base_at(base, x + i));
      x += length;
      n = neighbours(p, above, recon, base, base_above, x);
      n.ra = runval;
      {
        int ritype = iabs(n.ra - n.rb) <= p->near;
        fb_ri_context_t *c = &st->ri[ritype];
        int px = clamp_xform(p, base, (ritype ? n.ra : n.rb) + base_at(base, x));
        int sign = (!ritype && n.ra > n.rb) ? -1 : 1;
        int k = ri_k(c, ritype);
        int limit = p->limit - fb_j_table[st->run_index] - 1;
        int emerrval = (int)golomb_get(&r, k, limit, p->qbpp);
        int map, magnitude, errval;
        if (r.error) return r.error;
        map = (emerrval + ritype) & 1;
        magnitude = (emerrval + ritype + map) / 2;
        if (k == 0 && 2 * c->nn < c->n)
          errval = map ? magnitude : -magnitude;
        else
          errval = map ? -magnitude : magnitude;
        recon[x] = (uint16_t)reconstruct(p, px, sign, errval);
        ri_update(c, errval, emerrval, ritype);
        if (st->run_index > 0) st->run_index--;
        x++;
      }
    }
  }
  if (r.pos != r.length) return FB_ERR_TRAILING;
  return FB_OK;
}

/* crc-32, ieee 802.3 reflected */

uint32_t fb_crc32(uint32_t crc, const uint8_t *data, size_t length) {
  size_t i;
  int bit;
  for (i = 0; i < length; i++) {
    crc ^= data[i];
    for (bit = 0; bit < 8; bit++) crc = (crc >> 1) ^ (0xEDB88320u & (0u - (crc & 1u)));
  }
  return crc;
}

/* packets */

void fb_packet_list_init(fb_packet_list_t *list) {
  list->packets = NULL;
  list->count = 0;
  list->capacity = 0;
}

void fb_packet_list_free(fb_packet_list_t *list) {
  int i;
  for (i = 0; i < list->count; i++) free(list->packets[i].beats);
  free(list->packets);
  fb_packet_list_init(list);
}

void fb_packet_list_add(fb_packet_list_t *list, const uint8_t *beats, int beat_count) {
  fb_packet_t *packet;
  if (list->count == list->capacity) {
    list->capacity = list->capacity ? 2 * list->capacity : 64;
    list->packets = (fb_packet_t *)realloc(list->packets, (size_t)list->capacity * sizeof(fb_packet_t));
  }
  packet = &list->packets[list->count++];
  packet->beat_count = beat_count;
  packet->beats = (uint8_t *)malloc((size_t)beat_count * FB_BEAT_BYTES);
  memcpy(packet->beats, beats, (size_t)beat_count * FB_BEAT_BYTES);
}

/* field access in a beat, bit i of the beat is bit i%8 of byte i/8 */
static void field_put(uint8_t *beat, int lsb, int width, uint32_t value) {
  int i;
  for (i = 0; i < width; i++) {
    int bit = lsb + i;
    if ((value >> i) & 1u)
      beat[bit >> 3] |= (uint8_t)(1u << (bit & 7));
    else
      beat[bit >> 3] &= (uint8_t)~(1u << (bit & 7));
  }
}

static uint32_t field_get(const uint8_t *beat, int lsb, int width) {
  uint32_t value = 0;
  int i;
  for (i = 0; i < width; i++) {
    int bit = lsb + i;
    value |= (uint32_t)((beat[bit >> 3] >> (bit & 7)) & 1) << i;
  }
  return value;
}

void fb_header_pack(const fb_header_t *h, uint8_t *beats) {
  uint8_t *beat0 = beats;
  uint8_t *beat1 = beats + FB_BEAT_BYTES;
  memset(beats, 0, 2 * FB_BEAT_BYTES);
  field_put(beat0, 0, 16, FB_PKT_SYNC);
  field_put(beat0, 16, 4, h->mode ? FB_PKT_VERSION_COLOR : FB_PKT_VERSION);
  field_put(beat0, 20, 4, (uint32_t)h->near);
  field_put(beat0, 24, 16, (uint32_t)h->frame);
  field_put(beat0, 40, 12, (uint32_t)h->line);
  field_put(beat0, 52, 3, (uint32_t)h->stripe);
  field_put(beat0, 55, 1, (uint32_t)h->raw);
  field_put(beat0, 56, 1, (uint32_t)h->band_start);
  field_put(beat0, 57, 1, (uint32_t)h->ctx_reset);
  if (h->mode) {
    field_put(beat0, 58, 2, (uint32_t)h->comp);
    field_put(beat0, 60, 2, (uint32_t)h->mode);
  }
  field_put(beat0, 64, 13, (uint32_t)h->length);
  field_put(beat1, 0, 13, (uint32_t)h->width);
  field_put(beat1, 16, 12, (uint32_t)h->height);
  field_put(beat1, 32, 5, (uint32_t)h->bits);
  field_put(beat1, 40, 4, (uint32_t)h->lanes);
  field_put(beat1, 48, 16, (uint32_t)h->t1);
  field_put(beat1, 64, 16, (uint32_t)h->t2);
  field_put(beat1, 80, 16, (uint32_t)h->t3);
  field_put(beat1, 96, 16, (uint32_t)h->p0);
}

static int header_version(const uint8_t *beats) { return (int)field_get(beats, 16, 4); }

static int header_sync_ok(const uint8_t *beats, int build_color) {
  int version = header_version(beats);
  if (field_get(beats, 0, 16) != FB_PKT_SYNC) return 0;
  return version == FB_PKT_VERSION || (build_color && version == FB_PKT_VERSION_COLOR);
}

void fb_header_unpack(const uint8_t *beats, fb_header_t *h) {
  const uint8_t *beat0 = beats;
  const uint8_t *beat1 = beats + FB_BEAT_BYTES;
  h->near = (int)field_get(beat0, 20, 4);
  h->frame = (int)field_get(beat0, 24, 16);
  h->line = (int)field_get(beat0, 40, 12);
  h->stripe = (int)field_get(beat0, 52, 3);
  h->raw = (int)field_get(beat0, 55, 1);
  h->band_start = (int)field_get(beat0, 56, 1);
  h->ctx_reset = (int)field_get(beat0, 57, 1);
  h->length = (int)field_get(beat0, 64, 13);
  h->width = (int)field_get(beat1, 0, 13);
  h->height = (int)field_get(beat1, 16, 12);
  h->bits = (int)field_get(beat1, 32, 5);
  h->lanes = (int)field_get(beat1, 40, 4);
  h->t1 = (int)field_get(beat1, 48, 16);
  h->t2 = (int)field_get(beat1, 64, 16);
  h->t3 = (int)field_get(beat1, 80, 16);
  h->p0 = (int)field_get(beat1, 96, 16);
  /* bits [61:58] are reserved in a grayscale header */
  if (header_version(beats) == FB_PKT_VERSION_COLOR) {
    h->comp = (int)field_get(beat0, 58, 2);
    h->mode = (int)field_get(beat0, 60, 2);
  } else {
    h->comp = 0;
    h->mode = 0;
  }
}

void fb_frame_thresholds(const fb_frame_config_t *cfg, int *t1, int *t2, int *t3) {
  int d1, d2, d3;
  fb_default_thresholds(cfg->bits, &d1, &d2, &d3);
  *t1 = cfg->t1 ? cfg->t1 : d1;
  *t2 = cfg->t2 ? cfg->t2 : d2;
  *t3 = cfg->t3 ? cfg->t3 : d3;
}

int fb_frame_config_check(const fb_frame_config_t *cfg) {
  int t1, t2, t3, sw;
  if (cfg->lanes != 1 && cfg->lanes != 2 && cfg->lanes != 4 && cfg->lanes != 8) return 0;
  if (cfg->bits < FB_BITS_MIN || cfg->bits > FB_BITS_MAX) return 0;
  if (cfg->width <= 0 || cfg->width % (8 * cfg->lanes) != 0) return 0;
  sw = cfg->width / cfg->lanes;
  if (sw < 8 || sw > FB_SW_MAX) return 0;
  if (cfg->height < 8 || cfg->height > 4095) return 0;
  if (cfg->restart_lines < 0 || cfg->restart_lines > 255) return 0;
  if (cfg->near_ceiling < 0 || cfg->near_ceiling > FB_NEAR_MAX) return 0;
  if (cfg->mode < FB_MODE_GRAY || cfg->mode > FB_MODE_XFORM) return 0;
  fb_frame_thresholds(cfg, &t1, &t2, &t3);
  if (!(t1 <= t2 && t2 <= t3 && t3 <= (1 << cfg->bits) - 1)) return 0;
  return 1;
}

static int band_start_line(int restart_lines, int y) {
  return y == 0 || (restart_lines != 0 && y % restart_lines == 0);
}

static int band_last_line(int restart_lines, int height, int y) {
  return y == height - 1 || (restart_lines != 0 && (y + 1) % restart_lines == 0);
}

static void dump_state(FILE *f, const char *side, int frame, int stripe, int line, int planes,
                       const fb_state_t *st) {
  int bank, row, i;
  int pending = st->reset_pending;
  if (!f) return;
  for (bank = 0; bank < FB_BANKS; bank++) {
    for (row = 0; row < FB_ROWS; row++) {
      const fb_context_t *c = &st->regular[bank][row];
      int valid = c->valid && !pending;
      if (row == 0 && bank <= 4) continue;
      fprintf(f, "%s ctx %d %d %d %d %d %d %d %d %d %d\n", side, frame, stripe, line, bank, row, valid,
              valid ? c->a : 0, valid ? c->b : 0, valid ? c->c : 0, valid ? c->n : 0);
    }
  }
  for (i = 0; i < 2; i++) {
    const fb_ri_context_t *c = &st->ri[i];
    int valid = c->valid && !pending;
    fprintf(f, "%s ri %d %d %d %d %d %d %d %d\n", side, frame, stripe, line, i, valid, valid ? c->a : 0,
            valid ? c->n : 0, valid ? c->nn : 0);
  }
  if (planes == 1) {
    fprintf(f, "%s runindex %d %d %d %d\n", side, frame, stripe, line, pending ? 0 : st->run_index);
  } else {
    fprintf(f, "%s runindex %d %d %d", side, frame, stripe, line);
    for (i = 0; i < planes; i++) fprintf(f, " %d", pending ? 0 : st->comp_run_index[i]);
    fputc('\n', f);
  }
}

int fb_mode_planes(int mode) { return mode == FB_MODE_GRAY ? 1 : FB_COMPONENTS; }

/* a color component-line runs with its own RUNindex in the shared set */
static void run_index_enter(fb_state_t *st, int planes, int comp) {
  if (planes > 1) st->run_index = st->comp_run_index[comp];
}

static void run_index_leave(fb_state_t *st, int planes, int comp) {
  if (planes > 1) st->comp_run_index[comp] = st->run_index;
}

static int fixed_near(const fb_frame_config_t *cfg, int stripe) {
  return ((cfg->lock_mask >> stripe) & 1u) ? 0 : cfg->near_ceiling;
}

int fb_encode_frame(const fb_frame_config_t *cfg, const uint16_t *frame, const int *near_map,
                    fb_packet_list_t *out, uint16_t *recon, FILE *ctxdump) {
  int t1, t2, t3, sw, y, s, x, comp, planes;
  size_t plane;
  fb_state_t *states;
  uint16_t above[FB_SW_MAX];
  uint16_t base_above[FB_SW_MAX];
  uint16_t line_recon[FB_SW_MAX];
  uint8_t beats[(FB_HEADER_BEATS + 2 + (FB_SW_MAX * FB_BITS_MAX) / 128) * FB_BEAT_BYTES];
  int raw_lines = 0;

  if (!fb_frame_config_check(cfg)) return -1;
  fb_frame_thresholds(cfg, &t1, &t2, &t3);
  sw = cfg->width / cfg->lanes;
  planes = fb_mode_planes(cfg->mode);
  plane = (size_t)cfg->width * (size_t)cfg->height;
  states = (fb_state_t *)calloc((size_t)cfg->lanes, sizeof(fb_state_t));

  /* transmit order: line, then component, then lane; each lane codes its components in turn */
  for (y = 0; y < cfg->height; y++) {
    int band_start = band_start_line(cfg->restart_lines, y);
    for (comp = 0; comp < planes; comp++) {
      for (s = 0; s < cfg->lanes; s++) {
        size_t at = (size_t)y * cfg->width + (size_t)s * sw;
        const uint16_t *source = frame + comp * plane + at;
        uint16_t *row = recon + comp * plane + at;
        const uint16_t *base = NULL;
        const uint16_t *base_row_above = NULL;
        int near = near_map ? near_map[y * cfg->lanes + s] : fixed_near(cfg, s);
        fb_line_params_t p;
        fb_header_t h;
        fb_bits_t bits;
        int raw, payload_beats, beat_count;
        uint32_t crc;

        fb_line_params(&p, cfg->bits, near, t1, t2, t3, sw);
        memset(&h, 0, sizeof(h));
        /* each component-line of a band's first line begins with a reset of the whole set */
        h.ctx_reset = band_start || states[s].reset_pending;
        if (band_start) {
          fb_state_reset(&states[s], &p);
          h.p0 = source[0];
          for (x = 0; x < sw; x++) above[x] = source[0];
        } else {
          for (x = 0; x < sw; x++) above[x] = row[(ptrdiff_t)x - cfg->width];
        }
        if (cfg->mode == FB_MODE_XFORM && comp > 0) {
          /* component 0 of this line is coded already; on a band's first line its row above is c(0) */
          base = recon + at;
          if (band_start) {
            for (x = 0; x < sw; x++) base_above[x] = frame[at];
            base_row_above = base_above;
          } else {
            base_row_above = recon + at - cfg->width;
          }
        }

        fb_bits_init(&bits);
        run_index_enter(&states[s], planes, comp);
        fb_encode_line_xform(&p, source, above, base, base_row_above, &states[s], &bits, line_recon, &raw);
        run_index_leave(&states[s], planes, comp);
        if (raw) {
          fb_bits_free(&bits);
          fb_raw_payload(&p, line_recon, &bits);
          raw_lines++;
        }
        for (x = 0; x < sw; x++) row[x] = line_recon[x];

        h.frame = cfg->frame_number & 0xFFFF;
        h.line = y;
        h.stripe = s;
        h.near = near;
        h.raw = raw;
        h.band_start = band_start;
        h.length = (int)bits.bits;
        h.width = cfg->width;
        h.height = cfg->height;
        h.bits = cfg->bits;
        h.lanes = cfg->lanes;
        h.t1 = t1;
        h.t2 = t2;
        h.t3 = t3;
        h.comp = planes > 1 ? comp : 0;
        h.mode = cfg->mode;
        payload_beats = (int)((bits.bits + 127) / 128);
        beat_count = FB_HEADER_BEATS + payload_beats + 1;
        memset(beats, 0, (size_t)beat_count * FB_BEAT_BYTES);
        fb_header_pack(&h, beats);
        if (bits.bits) memcpy(beats + FB_HEADER_BEATS * FB_BEAT_BYTES, bits.data, (bits.bits + 7) / 8);
        crc = ~fb_crc32(0xFFFFFFFFu, beats, (size_t)(beat_count - 1) * FB_BEAT_BYTES);
        field_put(beats + (size_t)(beat_count - 1) * FB_BEAT_BYTES, 0, 32, crc);
        fb_packet_list_add(out, beats, beat_count);
        fb_bits_free(&bits);

        if (comp == planes - 1 && band_last_line(cfg->restart_lines, cfg->height, y))
          dump_state(ctxdump, "enc", cfg->frame_number & 0xFFFF, s, y, planes, &states[s]);
      }
    }
  }
  free(states);
  return raw_lines;
}

/* stream decoder with loss handling */

void fb_decoded_free(fb_decoded_frame_t *f) {
  free(f->pixels);
  free(f->near_used);
  free(f->concealed);
}

/* expected: the next coding position of the lane, line x planes + component */
typedef struct {
  int frame_index;
  int last_index;
  int frame;
  int expected;
  int in_step;
  int band_p0[FB_COMPONENTS];
  fb_state_t state;
} lane_t;

static int line_cell(const fb_decoded_frame_t *f, int y, int comp, int stripe) {
  return (y * f->planes + comp) * f->lanes + stripe;
}

static uint16_t *stripe_row(fb_decoded_frame_t *f, int comp, int y, int stripe) {
  int sw = f->width / f->lanes;
  return f->pixels + (size_t)comp * f->width * f->height + (size_t)y * f->width + (size_t)stripe * sw;
}

/* a concealed component-line copies the row above of its own component */
static void conceal_line(fb_decoded_frame_t *f, int stripe, int position, fb_counters_t *counters) {
  int sw = f->width / f->lanes;
  int y = position / f->planes;
  int comp = position % f->planes;
  int x;
  uint16_t *row = stripe_row(f, comp, y, stripe);
  for (x = 0; x < sw; x++) row[x] = y == 0 ? 0 : row[x - f->width];
  f->concealed[line_cell(f, y, comp, stripe)] = 1;
  f->near_used[line_cell(f, y, comp, stripe)] = -1;
  counters->concealed_lines++;
  counters->lost_lines++;
  counters->lines_written++;
}

/* receive checks: 0 intact, 1 header error, 2 crc error */
static int packet_check(const fb_packet_t *packet, int build_lanes, int max_bits, int build_color, fb_header_t *h) {
  uint32_t crc;
  int payload_beats, sw;
  if (packet->beat_count < FB_HEADER_BEATS + 1) return 1;
  fb_header_unpack(packet->beats, h);
  if (!header_sync_ok(packet->beats, build_color)) return 1;
  if (header_version(packet->beats) == FB_PKT_VERSION_COLOR &&
      (h->comp >= FB_COMPONENTS || (h->mode != FB_MODE_COMP3 && h->mode != FB_MODE_XFORM)))
    return 1;
  if (build_lanes ? h->lanes != build_lanes : (h->lanes != 1 && h->lanes != 2 && h->lanes != 4 && h->lanes != 8))
    return 1;
  if (h->stripe >= h->lanes) return 1;
  if (h->bits < FB_BITS_MIN || h->bits > max_bits) return 1;
  if (h->width == 0 || h->width % (8 * h->lanes) != 0) return 1;
  sw = h->width / h->lanes;
  if (sw > FB_SW_MAX || h->line >= h->height) return 1;
  if (h->length > sw * h->bits || (h->raw && h->length != sw * h->bits)) return 1;
  payload_beats = (h->length + 127) / 128;
  if (packet->beat_count != FB_HEADER_BEATS + payload_beats + 1) return 1;
  crc = ~fb_crc32(0xFFFFFFFFu, packet->beats, (size_t)(packet->beat_count - 1) * FB_BEAT_BYTES);
  if (crc != field_get(packet->beats + (size_t)(packet->beat_count - 1) * FB_BEAT_BYTES, 0, 32)) return 2;
  return 0;
}

static int new_frame_record(fb_decoded_frame_t **frames, int *count, const fb_header_t *h,
                            fb_counters_t *counters) {
  int planes = fb_mode_planes(h->mode);
  size_t cells = (size_t)h->height * (size_t)h->lanes * (size_t)planes;
  fb_decoded_frame_t *f;
  size_t c;
  *frames = (fb_decoded_frame_t *)realloc(*frames, (size_t)(*count + 1) * sizeof(fb_decoded_frame_t));
  f = &(*frames)[*count];
  memset(f, 0, sizeof(*f));
  f->frame = h->frame;
  f->width = h->width;
  f->height = h->height;
  f->bits = h->bits;
  f->lanes = h->lanes;
  f->mode = h->mode;
  f->planes = planes;
  f->pixels = (uint16_t *)calloc((size_t)h->width * (size_t)h->height * (size_t)planes, sizeof(uint16_t));
  f->near_used = (int *)malloc(cells * sizeof(int));
  f->concealed = (int *)malloc(cells * sizeof(int));
  for (c = 0; c < cells; c++) {
    f->near_used[c] = -1;
    f->concealed[c] = -1;
  }
  counters->frames++;
  return (*count)++;
}

/* the decoder keeps the destination of its last four decoder frames: a new one ends the frame four starts back,
   and every lane still in it leaves it with the lines it has not received lost */
#define FB_DEC_COPIES 4

static void evict_frame(fb_decoded_frame_t *frames, int index, lane_t *lanes, fb_counters_t *counters) {
  fb_decoded_frame_t *f = &frames[index];
  int l;
  f->evicted = 1;
  for (l = 0; l < FB_LANES_MAX; l++) {
    if (lanes[l].frame_index != index) continue;
    if (lanes[l].expected < f->height * f->planes) counters->lost_lines += f->height * f->planes - lanes[l].expected;
    f->left[l] = 1;
    lanes[l].frame_index = -1;
    lanes[l].frame = -1;
    lanes[l].expected = 0;
    lanes[l].in_step = 0;
  }
}

/* ended: evicted, or every lane has written the last line or joined a newer frame */
static void mark_ended(fb_decoded_frame_t *frames, int count) {
  int i, j, l;
  for (i = 0; i < count; i++) {
    fb_decoded_frame_t *f = &frames[i];
    f->ended = 1;
    if (f->evicted) continue;
    for (l = 0; l < f->lanes && f->ended; l++) {
      int later = 0;
      if (f->concealed[line_cell(f, f->height - 1, f->planes - 1, l)] >= 0) continue;
      for (j = i + 1; j < count && !later; j++) later = frames[j].joined[l];
      if (!later) f->ended = 0;
    }
  }
}

static int same_frame(const fb_decoded_frame_t *f, const fb_header_t *h) {
  return f->frame == h->frame && f->width == h->width && f->height == h->height && f->bits == h->bits &&
         f->lanes == h->lanes && f->mode == h->mode;
}

int fb_decode_stream(const fb_packet_list_t *in, int build_lanes, int max_bits, fb_decoded_frame_t **frames_out,
                     int *frame_count, fb_counters_t *counters, FILE *ctxdump) {
  return fb_decode_stream_color(in, build_lanes, max_bits, 1, 0, frames_out, frame_count, counters, ctxdump);
}

int fb_decode_stream_stop(const fb_packet_list_t *in, int build_lanes, int max_bits, int stop,
                          fb_decoded_frame_t **frames_out, int *frame_count, fb_counters_t *counters,
                          FILE *ctxdump) {
  return fb_decode_stream_color(in, build_lanes, max_bits, 1, stop, frames_out, frame_count, counters, ctxdump);
}

int fb_decode_stream_color(const fb_packet_list_t *in, int build_lanes, int max_bits, int build_color, int stop,
                           fb_decoded_frame_t **frames_out, int *frame_count, fb_counters_t *counters,
                           FILE *ctxdump) {
  lane_t lanes[FB_LANES_MAX];
  fb_decoded_frame_t *frames = NULL;
  int count = 0;
  int i, l;

  memset(counters, 0, sizeof(*counters));
  memset(lanes, 0, sizeof(lanes));
  for (l = 0; l < FB_LANES_MAX; l++) {
    lanes[l].frame_index = -1;
    lanes[l].last_index = -1;
    lanes[l].frame = -1;
    lanes[l].expected = 0;
    lanes[l].in_step = 0;
  }

  for (i = 0; i < in->count; i++) {
    const fb_packet_t *packet = &in->packets[i];
    fb_header_t h;
    lane_t *lane;
    fb_decoded_frame_t *f;
    int sw, q, x, verdict, planes, position, resync;

    verdict = packet_check(packet, build_lanes, max_bits, build_color, &h);
    if (verdict == 1) {
      counters->header_errors++;
      continue;
    }
    if (verdict == 2) {
      counters->crc_errors++;
      continue;
    }
    if (h.near > counters->near_max_seen) counters->near_max_seen = h.near;
    lane = &lanes[h.stripe];
    planes = fb_mode_planes(h.mode);
    position = h.line * planes + h.comp;

    /* another frame number, geometry or mode, or an earlier coding position starts a new frame for this lane */
    if (lane->frame_index < 0 || h.frame != lane->frame || position < lane->expected ||
        h.width != frames[lane->frame_index].width || h.height != frames[lane->frame_index].height ||
        h.bits != frames[lane->frame_index].bits || h.lanes != frames[lane->frame_index].lanes ||
        h.mode != frames[lane->frame_index].mode) {
      int index = -1;
      int j;
      /* lines still owed for the old frame are never written, so they cannot overwrite the new one */
      if (lane->frame_index >= 0) {
        f = &frames[lane->frame_index];
        if (lane->expected < f->height * f->planes) counters->lost_lines += f->height * f->planes - lane->expected;
        f->left[h.stripe] = 1;
        lane->frame_index = -1;
      }
      for (j = lane->last_index + 1; j < count; j++) {
        if (same_frame(&frames[j], &h) && !frames[j].joined[h.stripe] && !frames[j].evicted) {
          index = j;
          break;
        }
      }
      if (index < 0) {
        index = new_frame_record(&frames, &count, &h, counters);
        if (index >= FB_DEC_COPIES) evict_frame(frames, index - FB_DEC_COPIES, lanes, counters);
      }
      frames[index].joined[h.stripe] = 1;
      lane->frame_index = index;
      lane->last_index = index;
      lane->frame = h.frame;
      lane->expected = 0;
      lane->in_step = 0;
    }

    f = &frames[lane->frame_index];
    for (q = lane->expected; q < position; q++) {
      conceal_line(f, h.stripe, q, counters);
      lane->in_step = 0;
    }
    /* decoding resumes only at component 0 of a band's first line */
    resync = h.band_start && h.comp == 0;
    if (resync && lane->in_step && h.line > 0)
      dump_state(ctxdump, "dec", h.frame, h.stripe, h.line - 1, planes, &lane->state);
    lane->expected = position + 1;
    if (resync) lane->in_step = 1;
    if (!lane->in_step) {
      conceal_line(f, h.stripe, position, counters);
      continue;
    }

    sw = h.width / h.lanes;
    {
      fb_line_params_t p;
      uint16_t above[FB_SW_MAX];
      uint16_t base_above[FB_SW_MAX];
      uint16_t line_recon[FB_SW_MAX];
      uint16_t *row = stripe_row(f, h.comp, h.line, h.stripe);
      const uint16_t *base = NULL;
      const uint16_t *base_row_above = NULL;
      int status;
      fb_line_params(&p, h.bits, h.near, h.t1, h.t2, h.t3, sw);
      if (h.band_start) {
        fb_state_reset(&lane->state, &p);
        lane->band_p0[h.comp] = h.p0;
        for (x = 0; x < sw; x++) above[x] = (uint16_t)h.p0;
      } else {
        for (x = 0; x < sw; x++) above[x] = row[x - h.width];
      }
      if (h.mode == FB_MODE_XFORM && h.comp > 0) {
        base = stripe_row(f, 0, h.line, h.stripe);
        if (h.band_start) {
          for (x = 0; x < sw; x++) base_above[x] = (uint16_t)lane->band_p0[0];
          base_row_above = base_above;
        } else {
          base_row_above = base - h.width;
        }
      }
      run_index_enter(&lane->state, planes, h.comp);
      status = fb_decode_line_xform(&p, packet->beats + FB_HEADER_BEATS * FB_BEAT_BYTES, (size_t)h.length, h.raw,
                                    above, base, base_row_above, &lane->state, line_recon);
      run_index_leave(&lane->state, planes, h.comp);
      if (status != FB_OK) {
        counters->decode_errors++;
        lane->in_step = 0;
        conceal_line(f, h.stripe, position, counters);
        continue;
      }
      for (x = 0; x < sw; x++) row[x] = line_recon[x];
      f->near_used[line_cell(f, h.line, h.comp, h.stripe)] = h.near;
      f->concealed[line_cell(f, h.line, h.comp, h.stripe)] = 0;
      counters->lines_decoded++;
      counters->lines_written++;
      if (h.raw) counters->raw_lines++;
      if (h.line == h.height - 1 && h.comp == planes - 1)
        dump_state(ctxdump, "dec", h.frame, h.stripe, h.line, planes, &lane->state);
    }
  }
  /* a decoder disabled after the last packet conceals the rest of every lane's frame */
  if (stop) {
    for (l = 0; l < FB_LANES_MAX; l++) {
      fb_decoded_frame_t *f;
      int q;
      if (lanes[l].frame_index < 0) continue;
      f = &frames[lanes[l].frame_index];
      for (q = lanes[l].expected; q < f->height * f->planes; q++) conceal_line(f, l, q, counters);
      lanes[l].expected = f->height * f->planes;
    }
  }
  mark_ended(frames, count);
  *frames_out = frames;
  *frame_count = count;
  return 0;
}

/* one intact grayscale packet; above is the row above, ignored on a band start */
int fb_decode_packet(const fb_packet_t *packet, const uint16_t *above, fb_state_t *st, uint16_t *recon,
                     fb_header_t *h) {
  fb_line_params_t p;
  uint16_t band_row[FB_SW_MAX];
  int sw, x;
  if (packet_check(packet, 0, FB_BITS_MAX, 0, h) != 0) return FB_ERR_LENGTH;
  sw = h->width / h->lanes;
  fb_line_params(&p, h->bits, h->near, h->t1, h->t2, h->t3, sw);
  if (h->band_start) {
    fb_state_reset(st, &p);
    for (x = 0; x < sw; x++) band_row[x] = (uint16_t)h->p0;
    above = band_row;
  }
  return fb_decode_line(&p, packet->beats + FB_HEADER_BEATS * FB_BEAT_BYTES, (size_t)h->length, h->raw, above, st,
                        recon);
}

/* packet files: one beat a line, tlast digit then tdata[127:0] as 32 hex digits */

int fb_write_packets(FILE *f, const fb_packet_list_t *list) {
  int i, b, byte;
  for (i = 0; i < list->count; i++) {
    const fb_packet_t *packet = &list->packets[i];
    for (b = 0; b < packet->beat_count; b++) {
      const uint8_t *beat = packet->beats + (size_t)b * FB_BEAT_BYTES;
      fputc(b == packet->beat_count - 1 ? '1' : '0', f);
      for (byte = FB_BEAT_BYTES - 1; byte >= 0; byte--) fprintf(f, "%02x", beat[byte]);
      fputc('\n', f);
    }
  }
  return 0;
}

static int hex_value(int ch) {
  if (ch >= '0' && ch <= '9') return ch - '0';
  if (ch >= 'a' && ch <= 'f') return ch - 'a' + 10;
  if (ch >= 'A' && ch <= 'F') return ch - 'A' + 10;
  return -1;
}

int fb_read_packets(FILE *f, fb_packet_list_t *list) {
  char line[256];
  uint8_t *beats = NULL;
  int count = 0;
  int capacity = 0;
  int line_number = 0;
  while (fgets(line, sizeof(line), f)) {
    char digits[40];
    int n = 0;
    int i, last;
    char *c;
    line_number++;
    for (c = line; *c && *c != '\n'; c++) {
      if (c[0] == '/' && c[1] == '/') break;
      if (*c == '_' || *c == ' ' || *c == '\t' || *c == '\r') continue;
      if (hex_value(*c) < 0 || n >= 33) {
        fprintf(stderr, "packet file line %d: bad beat\n", line_number);
        free(beats);
        return -1;
      }
      digits[n++] = *c;
    }
    if (n == 0) continue;
    if (n != 33 || (digits[0] != '0' && digits[0] != '1')) {
      fprintf(stderr, "packet file line %d: expected 33 hex digits\n", line_number);
      free(beats);
      return -1;
    }
    if (count == capacity) {
      capacity = capacity ? 2 * capacity : 64;
      beats = (uint8_t *)realloc(beats, (size_t)capacity * FB_BEAT_BYTES);
    }
    for (i = 0; i < FB_BEAT_BYTES; i++) {
      int high = hex_value(digits[1 + 2 * (FB_BEAT_BYTES - 1 - i)]);
      int low = hex_value(digits[2 + 2 * (FB_BEAT_BYTES - 1 - i)]);
      beats[(size_t)count * FB_BEAT_BYTES + i] = (uint8_t)(high << 4 | low);
    }
    count++;
    last = digits[0] == '1';
    if (last) {
      fb_packet_list_add(list, beats, count);
      count = 0;
    }
  }
  free(beats);
  if (count) {
    fprintf(stderr, "packet file ends inside a packet\n");
    return -1;
  }
  return 0;
}
