/* Test cases for the testbench: build, lay out, expect, compare, decode */
#include "snk_model_dpi.h"
#include "snk_model.h"

#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#define MAX_CASES 64
#define MAX_ROT 64

typedef struct {
  int op;
  int log_n;
  int top;
  int special;
  int dnum;
  int level;
  long long base;
  long long ws_size;
  int irq;
  long long tag;
  snk_conv_t cv;
  int rotations;
  int outputs;
  int rescale;
  long long rot[MAX_ROT];
  int conj[MAX_ROT];
  int unit_weights;
  int bad_keydir;
  int bad_header;
  int bad_header_call;
  int bad_desc;
  int after;

  /* MUL: level of B, square, relinearization marks and raw header scales */
  int level_b;
  int square;
  int mark_entry;
  int mark_key;
  long long header_scale_a;
  long long header_scale_b;
  int seed;
  int built;

  /* plan lines in the log, and outputs placed over the input */
  int show_plan;
  int streamed_calls;
  long long out_shift;
  long long out_stride_set;

  /* build parameters of the engine under test */
  int lanes;
  int banks;
  int bank_rows;
  int max_log_n;
  int max_limbs;

  /* input taken from the first output of an earlier case */
  int chained;
  int have_input;

  snk_ctx_t ctx;
  snk_rng_t rng;
  snk_secret_t sk;

  int nkeys;
  snk_key_t *keys;
  uint64_t *key_addr;

  int ndir;
  uint32_t *dir;

  snk_ct_t in;
  snk_ct_t in_b;
  int have_in_b;
  int nweights;
  snk_pt_t *weights;
  int nmasks;
  snk_pt_t *masks;

  int status;
  int run_status;
  int capacity;
  int failed_entry;
  int failed_call;
  int header_call;
  int header_end;
  int nout;
  snk_ct_t *expect;
  uint8_t **expect_bytes;
  uint8_t **actual;
  size_t out_bytes;

  /* float64 reference */
  double *ref_in;
  double *ref_w;
  double *ref_out;
  snk_cplx_t *ref_slots;
  snk_cplx_t *ref_a;
  snk_cplx_t *ref_b;

  snk_image_t im;
  uint64_t addr_desc, addr_ctx, addr_keydir, addr_in, addr_out, addr_weight, addr_mask, addr_ws;
  uint64_t addr_ct_b;
  uint64_t out_stride, w_stride;

  int mismatch[3];
} snk_case_t;

static snk_case_t *cases[MAX_CASES];

static snk_case_t *get(int h) {
  if (h < 0 || h >= MAX_CASES || !cases[h]) {
    fprintf(stderr, "snk_model: bad handle %d\n", h);
    return NULL;
  }
  return cases[h];
}

int snk_model_new(int seed) {
  for (int h = 0; h < MAX_CASES; h++) {
    if (cases[h]) continue;
    snk_case_t *c = (snk_case_t *)calloc(1, sizeof(snk_case_t));
    if (!c) return -1;
    c->op = 1;
    c->log_n = 12;
    c->top = 3;
    c->special = 2;
    c->dnum = 2;
    c->level = -1;
    c->base = 0x10000000ll;
    c->irq = 1;
    c->tag = 0x5A5A0001ll;
    c->cv.height = 4;
    c->cv.width = 4;
    c->cv.ch_in = 4;
    c->cv.ch_out = 8;
    c->cv.gap = 1;
    c->cv.kernel = 3;
    c->cv.stride = 2;
    c->rotations = 2;
    c->outputs = 1;
    for (int r = 0; r < MAX_ROT; r++) c->rot[r] = r;
    c->bad_keydir = -1;
    c->after = -1;
    c->level_b = -1;
    c->mark_entry = -1;
    c->mark_key = -1;
    c->header_scale_a = -1;
    c->header_scale_b = -1;
    c->ws_size = -1;
    c->out_shift = -1;
    c->lanes = 64;
    c->banks = 64;
    c->bank_rows = 512;
    c->max_log_n = 16;
    c->max_limbs = 32;
    c->seed = seed;
    cases[h] = c;
    return h;
  }
  return -1;
}

/* Keys, weights and masks of a built case; freeing them twice is harmless */
static void release_keys(snk_case_t *c) {
  for (int i = 0; i < c->nkeys; i++) snk_key_free(&c->ctx, &c->keys[i]);
  for (int i = 0; i < c->nweights; i++) snk_pt_free(&c->weights[i]);
  for (int i = 0; i < c->nmasks; i++) snk_pt_free(&c->masks[i]);
}

void snk_model_free(int h) {
  snk_case_t *c = get(h);
  if (!c) return;
  if (c->built) {
    release_keys(c);
    for (int o = 0; o < c->nout; o++) {
      if (c->expect) snk_ct_free(&c->expect[o]);
      if (c->expect_bytes) free(c->expect_bytes[o]);
      if (c->actual) free(c->actual[o]);
    }
    snk_ct_free(&c->in);
    if (c->have_in_b) snk_ct_free(&c->in_b);
    snk_secret_free(&c->sk);
    snk_image_free(&c->im);
    snk_ctx_free(&c->ctx);
  }
  free(c->keys);
  free(c->key_addr);
  free(c->dir);
  free(c->weights);
  free(c->masks);
  free(c->expect);
  free(c->expect_bytes);
  free(c->actual);
  free(c->ref_in);
  free(c->ref_w);
  free(c->ref_out);
  free(c->ref_slots);
  free(c->ref_a);
  free(c->ref_b);
  free(c);
  cases[h] = NULL;
}

int snk_model_set(int h, const char *name, long long value) {
  snk_case_t *c = get(h);
  if (!c || c->built) return -1;
  struct {
    const char *name;
    long long *wide;
    int *narrow;
  } table[] = {
      {"op", NULL, &c->op},
      {"log_n", NULL, &c->log_n},
      {"top", NULL, &c->top},
      {"special", NULL, &c->special},
      {"dnum", NULL, &c->dnum},
      {"level", NULL, &c->level},
      {"base", &c->base, NULL},
      {"ws_size", &c->ws_size, NULL},
      {"irq", NULL, &c->irq},
      {"tag", &c->tag, NULL},
      {"height", NULL, &c->cv.height},
      {"width", NULL, &c->cv.width},
      {"channels_in", NULL, &c->cv.ch_in},
      {"channels_out", NULL, &c->cv.ch_out},
      {"gap", NULL, &c->cv.gap},
      {"kernel", NULL, &c->cv.kernel},
      {"stride", NULL, &c->cv.stride},
      {"depthwise", NULL, &c->cv.depthwise},
      {"rotations", NULL, &c->rotations},
      {"outputs", NULL, &c->outputs},
      {"rescale", NULL, &c->rescale},
      {"unit_weights", NULL, &c->unit_weights},
      {"bad_keydir", NULL, &c->bad_keydir},
      {"bad_header", NULL, &c->bad_header},
      {"bad_header_call", NULL, &c->bad_header_call},
      {"bad_desc", NULL, &c->bad_desc},
      {"after", NULL, &c->after},
      {"lanes", NULL, &c->lanes},
      {"banks", NULL, &c->banks},
      {"bank_rows", NULL, &c->bank_rows},
      {"max_log_n", NULL, &c->max_log_n},
      {"max_limbs", NULL, &c->max_limbs},
      {"show_plan", NULL, &c->show_plan},
      {"out_shift", &c->out_shift, NULL},
      {"out_stride", &c->out_stride_set, NULL},
      {"level_b", NULL, &c->level_b},
      {"square", NULL, &c->square},
      {"mark_entry", NULL, &c->mark_entry},
      {"mark_key", NULL, &c->mark_key},
      {"header_scale_a", &c->header_scale_a, NULL},
      {"header_scale_b", &c->header_scale_b, NULL},
  };
  for (size_t i = 0; i < sizeof(table) / sizeof(table[0]); i++) {
    if (strcmp(name, table[i].name)) continue;
    if (table[i].wide) {
      *table[i].wide = value;
    } else {
      *table[i].narrow = (int)value;
    }
    return 0;
  }
  int r;
  if (sscanf(name, "rot%d", &r) == 1 && r >= 0 && r < MAX_ROT) {
    c->rot[r] = value;
    return 0;
  }
  if (sscanf(name, "conj%d", &r) == 1 && r >= 0 && r < MAX_ROT) {
    c->conj[r] = (int)value;
    return 0;
  }
  fprintf(stderr, "snk_model: unknown parameter %s\n", name);
  return -1;
}

static int ilog2_exact(int x) {
  int r = 0;
  while ((1 << r) < x) r++;
  return r;
}

/* Keys */

static const snk_key_t *lookup(void *user, uint32_t galois) {
  snk_case_t *c = (snk_case_t *)user;
  for (int i = 0; i < c->nkeys; i++) {
    if (c->keys[i].galois == galois) return &c->keys[i];
  }
  return NULL;
}

static void make_keys(snk_case_t *c) {
  c->keys = (snk_key_t *)calloc(c->ndir ? c->ndir : 1, sizeof(snk_key_t));
  c->key_addr = (uint64_t *)calloc(c->ndir ? c->ndir : 1, sizeof(uint64_t));
  if (c->op == 3) {
    snk_keygen_relin(&c->ctx, &c->rng, &c->sk, &c->keys[c->nkeys++]);
    return;
  }
  for (int i = 0; i < c->ndir; i++) {
    if (c->dir[i] == 1 || lookup(c, c->dir[i])) continue;
    snk_keygen(&c->ctx, &c->rng, &c->sk, c->dir[i], &c->keys[c->nkeys++]);
  }
}

/* Inputs, weights and masks of a layer */

static snk_cplx_t *slots_zero(const snk_case_t *c) {
  return (snk_cplx_t *)calloc(c->ctx.slots, sizeof(snk_cplx_t));
}

static int conv_setup(snk_case_t *c) {
  const snk_conv_t *cv = &c->cv;
  snk_ctx_t *ctx = &c->ctx;
  int l = c->level;
  int f = cv->kernel, f2 = f * f, h = (f - 1) / 2, s = cv->stride;
  int hi = cv->height, wi = cv->width, ci = cv->ch_in, co = cv->ch_out;
  int ho = hi / s, wo = wi / s;
  int wsize = cv->depthwise ? ci * f2 : co * ci * f2;

  c->ref_in = (double *)malloc(sizeof(double) * ci * hi * wi);
  c->ref_w = (double *)malloc(sizeof(double) * wsize);
  c->ref_out = (double *)calloc((size_t)co * ho * wo, sizeof(double));
  for (int i = 0; i < ci * hi * wi; i++) c->ref_in[i] = snk_rng_uniform(&c->rng, -1.0, 1.0);
  for (int i = 0; i < wsize; i++) c->ref_w[i] = snk_rng_uniform(&c->rng, -1.0 / 12, 1.0 / 12);

  /* float64 reference, in[c][y][x], w[o][c][a][b] or w[c][a][b] */
  for (int o = 0; o < co; o++) {
    for (int y = 0; y < ho; y++) {
      for (int x = 0; x < wo; x++) {
        double acc = 0;
        for (int ch = 0; ch < ci; ch++) {
          if (cv->depthwise && ch != o) continue;
          for (int a = 0; a < f; a++) {
            for (int b = 0; b < f; b++) {
              int yy = s * y + a - h, xx = s * x + b - h;
              if (yy < 0 || yy >= hi || xx < 0 || xx >= wi) continue;
              double wv = cv->depthwise ? c->ref_w[(ch * f + a) * f + b]
                                        : c->ref_w[((o * ci + ch) * f + a) * f + b];
              acc += wv * c->ref_in[(ch * hi + yy) * wi + xx];
            }
          }
        }
        c->ref_out[(o * ho + y) * wo + x] = acc;
      }
    }
  }

  /* Input ciphertext, p copies */
  snk_cplx_t *z = slots_zero(c);
  for (int pi = 0; pi < cv->copies; pi++) {
    for (int ch = 0; ch < ci; ch++) {
      for (int y = 0; y < hi; y++) {
        for (int x = 0; x < wi; x++) {
          int slot = pi * cv->t_in * cv->block + snk_conv_slot(cv->gap, cv->pitch, cv->block, y, x, ch);
          z[slot] = snk_cplx(c->ref_in[(ch * hi + y) * wi + x], 0);
        }
      }
    }
  }
  if (!c->have_input) {
    snk_pt_t pt;
    snk_pt_encode(ctx, z, exp2(36.0), snk_scale_q16(36.0), l, 0, &pt);
    snk_encrypt(ctx, &c->rng, &c->sk, &pt, &c->in);
    snk_pt_free(&pt);
    c->have_input = 1;
  }

  /* Weights U[g][r], scale q_l */
  int groups = cv->groups, m = cv->per_group;
  int special = groups <= f2;
  c->nweights = groups * f2;
  c->weights = (snk_pt_t *)calloc(c->nweights, sizeof(snk_pt_t));
  for (int g = 0; g < groups; g++) {
    for (int r = 0; r < f2; r++) {
      int a = r / f, b = r % f;
      memset(z, 0, sizeof(snk_cplx_t) * ctx->slots);
      int copies = cv->depthwise ? 1 : m;
      for (int pi = 0; pi < copies; pi++) {
        int o = g * m + pi;
        for (int y = 0; y < hi; y += s) {
          for (int x = 0; x < wi; x += s) {
            if (y + a - h < 0 || y + a - h >= hi || x + b - h < 0 || x + b - h >= wi) continue;
            for (int ch = 0; ch < ci; ch++) {
              int slot = pi * cv->t_in * cv->block + snk_conv_slot(cv->gap, cv->pitch, cv->block, y, x, ch);
              z[slot] = snk_cplx(cv->depthwise ? c->ref_w[(ch * f + a) * f + b]
                                               : c->ref_w[((o * ci + ch) * f + a) * f + b],
                                 0);
            }
          }
        }
      }
      snk_pt_encode(ctx, z, (double)ctx->pr[l].q, ctx->pr[l].log2q, l, special,
                    &c->weights[g * f2 + r]);
    }
  }

  /* Masks M[o], scale q_(l-1) */
  c->nmasks = co;
  c->masks = (snk_pt_t *)calloc(co, sizeof(snk_pt_t));
  for (int o = 0; o < co; o++) {
    memset(z, 0, sizeof(snk_cplx_t) * ctx->slots);
    for (int y = 0; y < ho; y++) {
      for (int x = 0; x < wo; x++) {
        z[snk_conv_slot(cv->gap_out, cv->pitch, cv->block, y, x, o)] = snk_cplx(1.0, 0);
      }
    }
    int ml = l > 0 ? l - 1 : 0;
    snk_pt_encode(ctx, z, (double)ctx->pr[ml].q, ctx->pr[ml].log2q, ml, 1, &c->masks[o]);
  }
  free(z);
  return 0;
}

static int rotsum_setup(snk_case_t *c) {
  snk_ctx_t *ctx = &c->ctx;
  int l = c->level, n = ctx->slots, R = c->rotations, O = c->outputs;
  snk_cplx_t *z = slots_zero(c);
  c->ref_slots = (snk_cplx_t *)calloc((size_t)O * n, sizeof(snk_cplx_t));
  snk_cplx_t *in = (snk_cplx_t *)malloc(sizeof(snk_cplx_t) * n);
  for (int i = 0; i < n; i++) {
    double re = snk_rng_uniform(&c->rng, -1.0, 1.0);
    double im = snk_rng_uniform(&c->rng, -1.0, 1.0);
    in[i] = snk_cplx(re, im);
  }
  if (!c->have_input) {
    snk_pt_t pt;
    snk_pt_encode(ctx, in, exp2(36.0), snk_scale_q16(36.0), l, 0, &pt);
    snk_encrypt(ctx, &c->rng, &c->sk, &pt, &c->in);
    snk_pt_free(&pt);
    c->have_input = 1;
  }

  int special = O <= R;
  c->nweights = O * R;
  c->weights = (snk_pt_t *)calloc(c->nweights, sizeof(snk_pt_t));
  int64_t *one = (int64_t *)calloc(ctx->n, sizeof(int64_t));
  one[0] = 1;
  for (int o = 0; o < O; o++) {
    for (int r = 0; r < R; r++) {
      snk_pt_t *w = &c->weights[o * R + r];
      if (c->unit_weights) {
        for (int i = 0; i < n; i++) z[i] = snk_cplx(1.0, 0);
        snk_pt_make(ctx, one, l, special, 0, w);
      } else {
        for (int i = 0; i < n; i++) z[i] = snk_cplx(snk_rng_uniform(&c->rng, -1.0, 1.0), 0);
        snk_pt_encode(ctx, z, (double)ctx->pr[l].q, ctx->pr[l].log2q, l, special, w);
      }
      long long rot = ((c->rot[r] % n) + n) % n;
      for (int i = 0; i < n; i++) {
        snk_cplx_t v = c->conj[r] ? snk_cconj(in[i]) : in[(i + rot) % n];
        snk_cplx_t *acc = &c->ref_slots[(size_t)o * n + i];
        *acc = snk_cadd(*acc, snk_cmul(z[i], v));
      }
    }
  }
  free(one);
  free(in);
  free(z);
  return 0;
}

/* Random slots of a MUL input, real and imaginary parts in [-1, 1] */
static snk_cplx_t *random_slots(snk_case_t *c) {
  snk_cplx_t *z = slots_zero(c);
  for (int i = 0; i < c->ctx.slots; i++) {
    double re = snk_rng_uniform(&c->rng, -1.0, 1.0);
    double im = snk_rng_uniform(&c->rng, -1.0, 1.0);
    z[i] = snk_cplx(re, im);
  }
  return z;
}

static void encrypt_slots(snk_case_t *c, const snk_cplx_t *z, int level, snk_ct_t *ct) {
  snk_pt_t pt;
  snk_pt_encode(&c->ctx, z, exp2(36.0), snk_scale_q16(36.0), level, 0, &pt);
  snk_encrypt(&c->ctx, &c->rng, &c->sk, &pt, ct);
  snk_pt_free(&pt);
}

/*
 * Inputs A and B of a MUL. A chained A is the earlier case's output, and its message is taken
 * from its decryption. The header scales only change the metadata.
 */
static void mul_setup(snk_case_t *c) {
  int n = c->ctx.slots;
  if (c->have_input) {
    c->ref_a = (snk_cplx_t *)malloc(sizeof(snk_cplx_t) * n);
    snk_decrypt_wide(&c->ctx, &c->sk, &c->in, c->ref_a);
  } else {
    c->ref_a = random_slots(c);
    encrypt_slots(c, c->ref_a, c->level, &c->in);
    c->have_input = 1;
  }
  if (!c->square) {
    c->ref_b = random_slots(c);
    encrypt_slots(c, c->ref_b, c->level_b, &c->in_b);
    c->have_in_b = 1;
  }
  uint64_t mask = (1ull << 48) - 1;
  if (c->header_scale_a >= 0) c->in.scale = (uint64_t)c->header_scale_a & mask;
  if (c->header_scale_b >= 0 && c->have_in_b) c->in_b.scale = (uint64_t)c->header_scale_b & mask;
}

/* Descriptor and image */

static void put_desc(snk_case_t *c) {
  snk_image_t *im = &c->im;
  uint64_t d = c->addr_desc;
  int flags = c->irq ? 1 : 0;
  snk_image_put_u8(im, d + 0, c->op);
  if (c->op == 1 && c->cv.depthwise) flags |= 2;
  if (c->op != 1 && c->rescale) flags |= 4;
  snk_image_put_u8(im, d + 1, flags);
  snk_image_put_u32(im, d + 4, (uint32_t)c->tag);
  if (c->op == 1) {
    snk_image_put_u16(im, d + 8, c->cv.height);
    snk_image_put_u16(im, d + 10, c->cv.width);
    snk_image_put_u16(im, d + 12, c->cv.ch_in);
    snk_image_put_u16(im, d + 14, c->cv.ch_out);
    snk_image_put_u16(im, d + 16, c->cv.gap);
    snk_image_put_u8(im, d + 18, c->cv.kernel);
    snk_image_put_u8(im, d + 19, c->cv.stride);
  } else if (c->op == 2) {
    snk_image_put_u16(im, d + 8, c->rotations);
    snk_image_put_u16(im, d + 10, c->outputs);
    snk_image_put_u32(im, d + 12, (uint32_t)c->out_stride);
    snk_image_put_u32(im, d + 16, (uint32_t)c->w_stride);
  }
  snk_image_put_u32(im, d + 24, (uint32_t)c->ws_size);
  snk_image_put_addr(im, d + 28, c->addr_ctx);
  snk_image_put_addr(im, d + 33, c->addr_keydir);
  snk_image_put_addr(im, d + 38, c->addr_in);
  snk_image_put_addr(im, d + 43, c->addr_out);
  snk_image_put_addr(im, d + 48, c->addr_weight);
  snk_image_put_addr(im, d + 53, c->addr_ws);
  snk_image_put_addr(im, d + 58, c->op == 1 ? c->addr_mask : 0);
}

static void layout(snk_case_t *c) {
  snk_ctx_t *ctx = &c->ctx;
  snk_image_t *im = &c->im;
  snk_image_init(im, (uint64_t)c->base);
  c->addr_desc = snk_image_reserve(im, 64);
  if (c->chained) {
    const snk_case_t *prev = cases[c->after];
    c->addr_ctx = prev->addr_ctx;
  } else {
    c->addr_ctx = snk_image_context(im, ctx);
  }

  for (int i = 0; i < c->nkeys; i++) c->key_addr[i] = snk_image_key(im, ctx, &c->keys[i]);
  uint64_t *entry_key = (uint64_t *)calloc(c->ndir ? c->ndir : 1, sizeof(uint64_t));
  uint32_t *entry_gal = (uint32_t *)malloc(sizeof(uint32_t) * (c->ndir ? c->ndir : 1));
  for (int i = 0; i < c->ndir; i++) {
    entry_gal[i] = c->dir[i];
    for (int k = 0; k < c->nkeys; k++) {
      if (c->keys[k].galois == c->dir[i]) entry_key[i] = c->key_addr[k];
    }
  }
  if (c->bad_keydir >= 0 && c->bad_keydir < c->ndir) {
    uint32_t g = (entry_gal[c->bad_keydir] + 2) % (2u * ctx->n);
    entry_gal[c->bad_keydir] = g == 1 ? 3 : g;
  }
  c->addr_keydir = snk_image_keydir(im, c->ndir, entry_gal, entry_key);

  /* RELIN marks of the entries and key headers, flipped where the case asks */
  uint8_t *key_header = NULL;
  if (c->mark_key >= 0 && c->mark_key < c->ndir && entry_key[c->mark_key])
    key_header = im->data + (entry_key[c->mark_key] - im->base);
  for (int i = 0; i < c->ndir; i++) {
    uint32_t flags = (c->op == 3) ^ (i == c->mark_entry);
    snk_image_put_u32(im, c->addr_keydir + 16 * i + 4, flags);
    if (c->op == 3) snk_image_put_u64(im, c->addr_keydir + 16 * i + 8, entry_key[i]);
  }
  if (key_header) key_header[7] ^= 1;
  free(entry_key);
  free(entry_gal);

  c->addr_in = c->chained ? cases[c->after]->addr_out : snk_image_ct(im, ctx, &c->in);
  if (c->op == 3) c->addr_ct_b = c->square ? c->addr_in : snk_image_ct(im, ctx, &c->in_b);
  c->out_stride = c->out_stride_set > 0 ? (uint64_t)c->out_stride_set : c->out_bytes;
  if (c->out_shift >= 0 && !c->chained) {
    /* Outputs from out_shift bytes past the input, with room reserved behind the input */
    uint64_t in_end = c->addr_in + snk_ct_bytes(ctx, c->level);
    uint64_t out_end =
        c->addr_in + (uint64_t)c->out_shift + c->out_stride * (c->nout - 1) + c->out_bytes;
    if (out_end > in_end) snk_image_reserve(im, out_end - in_end);
    c->addr_out = c->addr_in + (uint64_t)c->out_shift;
  }
  c->addr_weight = 0;
  for (int i = 0; i < c->nweights; i++) {
    uint64_t a = snk_image_pt(im, ctx, &c->weights[i]);
    if (i == 0) c->addr_weight = a;
  }
  c->w_stride = c->nweights ? snk_pt_bytes(ctx, c->weights[0].level, c->weights[0].special) : 0;
  if (c->op == 3) c->addr_weight = c->addr_ct_b;
  c->addr_mask = 0;
  for (int i = 0; i < c->nmasks; i++) {
    uint64_t a = snk_image_pt(im, ctx, &c->masks[i]);
    if (i == 0) c->addr_mask = a;
  }
  if (c->out_shift < 0 || c->chained)
    c->addr_out = snk_image_reserve(im, c->out_stride * (c->nout - 1) + c->out_bytes);
  c->addr_ws = snk_image_reserve(im, (size_t)c->ws_size);
  put_desc(c);
}

/* Placeholder inputs at the case levels, for a case that will never run */
static void input_placeholder(snk_case_t *c) {
  snk_cplx_t *z = slots_zero(c);
  if (!c->have_input) {
    encrypt_slots(c, z, c->level, &c->in);
    c->have_input = 1;
  }
  if (c->op == 3 && !c->square && !c->have_in_b) {
    encrypt_slots(c, z, c->level_b, &c->in_b);
    c->have_in_b = 1;
  }
  free(z);
}

/* Level of a MUL job, the lower of its inputs */
static int mul_level(const snk_case_t *c) {
  return c->square || c->level < c->level_b ? c->level : c->level_b;
}

/* Level of the output that the case writes, or would write */
static int output_level(const snk_case_t *c) {
  int in_level = c->op == 3 ? mul_level(c) : c->level;
  int out_level = c->op == 1 ? c->level - 2 : in_level - (c->rescale ? 1 : 0);
  return out_level < 0 ? 0 : out_level;
}

/* Takes the ring, key and input of the earlier case named by "after" */
static int chain(snk_case_t *c) {
  snk_case_t *prev = get(c->after);
  if (!prev || !prev->built || prev == c) {
    fprintf(stderr, "snk_model: case named by after is not built\n");
    return -1;
  }
  c->log_n = prev->log_n;
  c->top = prev->top;
  c->special = prev->special;
  c->dnum = prev->dnum;
  c->level = prev->status == SNK_OK ? prev->expect[0].level : output_level(prev);
  c->chained = 1;
  return 0;
}

/* The secret of a chained case is the earlier case's, drawn again from its seed */
static void make_secret(snk_case_t *c) {
  if (c->chained) {
    snk_rng_t rng;
    snk_rng_seed(&rng, (uint64_t)(uint32_t)cases[c->after]->seed);
    snk_secret_gen(&c->ctx, &rng, &c->sk);
    snk_ct_copy(&c->ctx, &c->in, &cases[c->after]->expect[0]);
    c->have_input = cases[c->after]->status == SNK_OK;
  } else {
    snk_secret_gen(&c->ctx, &c->rng, &c->sk);
  }
}

/*
 * Whether any directory entry in [first, first + count) is keyed. The External interface
 * specification, section "Call parameters", keys a call on an entry whose Galois element is
 * not 1, so a conjugation (2N - 1) counts.
 */
static int keyed_entries(const snk_case_t *c, int first, int count) {
  for (int i = first; i < first + count && i < c->ndir; i++) {
    if (c->dir[i] != 1) return 1;
  }
  return 0;
}

/*
 * Whether a ROTSUM output meets the input, and whether one that does starts at another address
 * (External interface specification, section "Streamed placement"). Outputs lie apart from the
 * input unless out_shift places output 0 that many bytes past ct_in.
 */
static void outputs_meet(const snk_case_t *c, int *meets, int *elsewhere) {
  long long in_bytes = (long long)snk_ct_bytes(&c->ctx, c->level);
  long long out_bytes = (long long)snk_ct_bytes(&c->ctx, output_level(c));
  long long stride = c->out_stride_set > 0 ? c->out_stride_set : out_bytes;
  *meets = 0;
  *elsewhere = 0;
  if (c->op != 2 || c->out_shift < 0) return;
  for (int o = 0; o < c->outputs; o++) {
    long long start = c->out_shift + o * stride;
    if (start >= in_bytes) continue;
    *meets = 1;
    if (start != 0) *elsewhere = 1;
  }
}

static const char *placement_name(int placement) {
  static const char *const names[] = {"none", "resident", "spilled", "spilled outputs",
                                      "streamed"};
  return names[placement];
}

/* One line a call, for logs and for the figures of a test's case */
static void show_call(int index, const snk_call_t *call, const snk_plan_t *plan, int code) {
  printf("snk_model: call %d level %d R %d O %d%s%s%s%s: resident %d spilled %d/%d", index,
         call->level, call->rotations, call->outputs, call->unit ? " unit" : "",
         call->rescale ? " rescale" : "", call->keyed ? " keyed" : "", call->mul ? " mul" : "",
         plan->resident, plan->spilled, plan->spilled_outputs);
  if (plan->placement == SNK_PLACE_STREAMED || plan->streamed_first)
    printf(" streamed %d (J=1 %d, base %d) J_max %d H %d J %d T_d %d buffers %d copy %d",
           plan->streamed, plan->streamed_first, plan->streamed_base, plan->j_max, plan->groups,
           plan->group_size, plan->moddown_targets, plan->digit_buffers, plan->copies);
  printf(" of %d: %s, %lld limbs, %lld bytes, code %d\n", plan->slots,
         placement_name(plan->placement), plan->limbs, plan->workspace, code);
}

/*
 * CAPACITY rule, job by job. Returns the code, the workspace the job needs to run (its own
 * part and the largest spill of any call), and the key-directory entry that ends the failing
 * call's entries (0 when the job fails before its first call, ndir when no call fails).
 */
static int job_capacity(snk_case_t *c, long long ws_size, long long *need, int *entry,
                        int *failed_call) {
  snk_build_t build = {c->lanes, c->banks, c->bank_rows};
  snk_plan_t plan;
  snk_call_t call;
  int status = SNK_OK;
  memset(&call, 0, sizeof(call));
  int calls = 0;
  *need = 0;
  *entry = c->ndir;
  *failed_call = 1 << 30;
  c->streamed_calls = 0;

  if (c->op != 1) {
    call.level = c->op == 3 ? mul_level(c) : c->level;
    call.rotations = c->op == 3 ? 1 : c->rotations;
    call.outputs = c->op == 3 ? 1 : c->outputs;
    call.unit = c->op == 3;
    call.rescale = c->rescale;
    call.keyed = c->op == 3 || keyed_entries(c, 0, c->ndir);
    call.mul = c->op == 3;
    outputs_meet(c, &call.meets, &call.meets_elsewhere);
    status = snk_capacity_call(&build, &c->ctx, &call, ws_size, &plan);
    if (c->show_plan) show_call(0, &call, &plan, status);
    c->streamed_calls = plan.placement == SNK_PLACE_STREAMED;
    *need = plan.workspace;
    if (status != SNK_OK) *failed_call = 0;
    return status;
  }

  const snk_conv_t *cv = &c->cv;
  int l = c->level;
  long long own = (long long)(cv->groups + 4) * (64 + 2ll * (l + 1) * (long long)snk_limb_bytes(&c->ctx));
  long long largest = 0;
  *need = own;
  if (c->show_plan)
    printf("snk_model: layer G %d m %d p %d p_o %d, own workspace %lld bytes\n", cv->groups,
           cv->per_group, cv->copies, cv->copies_out, own);
  if (cv->groups > 64 || cv->per_group > 64 || own > ws_size) {
    *entry = 0;
    *failed_call = -1;
    return SNK_ERR_CAPACITY;
  }

  /* The calls of the layer in order, with the directory entries each one reads */
  int f2 = cv->kernel * cv->kernel;
  int nsum = cv->depthwise ? 0 : 2 * ilog2_exact(cv->gap) + ilog2_exact(cv->t_in);
  int replications = ilog2_exact(cv->copies_out);
  int next = 0;
#define SNK_CALL(lev, r, o, u, z, key, entries)                                        \
  do {                                                                             \
    call.level = (lev);                                                            \
    call.rotations = (r);                                                          \
    call.outputs = (o);                                                            \
    call.unit = (u);                                                               \
    call.rescale = (z);                                                            \
    call.keyed = (key);                                                            \
    int code_ = snk_capacity_call(&build, &c->ctx, &call, ws_size - own, &plan);   \
    if (c->show_plan) show_call(calls, &call, &plan, code_);                       \
    c->streamed_calls += plan.placement == SNK_PLACE_STREAMED;                     \
    if (plan.workspace > largest) largest = plan.workspace;                        \
    next += (entries);                                                             \
    if (code_ && !status) {                                                        \
      status = code_;                                                              \
      *entry = next;                                                               \
      *failed_call = calls;                                                        \
    }                                                                              \
    calls++;                                                                       \
  } while (0)
  SNK_CALL(l, f2, cv->groups, 0, 0, keyed_entries(c, next, f2), f2);
  for (int g = 0; g < cv->groups; g++) {
    for (int s = 0; s < nsum; s++) SNK_CALL(l, 2, 1, 1, s == nsum - 1, 1, 2);
    if (nsum == 0) SNK_CALL(l, 1, 1, 1, 1, 0, 0);
    SNK_CALL(l - 1, cv->per_group, 1, 0, 0, keyed_entries(c, next, cv->per_group), cv->per_group);
  }
  for (int e = 0; e < replications; e++) SNK_CALL(l - 1, 2, 1, 1, e == replications - 1, 1, 2);
  if (replications == 0) SNK_CALL(l - 1, 1, 1, 1, 1, 0, 0);
#undef SNK_CALL
  *need = own + largest;
  if (c->show_plan) printf("snk_model: job needs %lld bytes of workspace, code %d\n", *need, status);
  return status;
}

/*
 * The call whose first weight header a bad_header fault spoils: the rotation sum, a layer's
 * kernel call (0), or the placement of group g (g + 1), whose first weight is mask g*m. Gives
 * the call's place in the job's order and the end of its directory entries, or -1.
 */
static int find_header_call(const snk_case_t *c, int *entries_end) {
  if (c->op == 2) {
    *entries_end = c->ndir;
    return c->bad_header_call == 0 ? 0 : -1;
  }
  const snk_conv_t *cv = &c->cv;
  int f2 = cv->kernel * cv->kernel;
  int nsum = cv->depthwise ? 0 : 2 * ilog2_exact(cv->gap) + ilog2_exact(cv->t_in);
  int group = c->bad_header_call - 1;
  if (group < 0) {
    *entries_end = f2;
    return 0;
  }
  if (group >= cv->groups) return -1;
  int group_calls = (nsum ? nsum : 1) + 1;
  *entries_end = f2 + (group + 1) * (2 * nsum + cv->per_group);
  return 1 + group * group_calls + group_calls - 1;
}

/* Address of the plaintext header (or MUL input header) that a bad_header fault spoils */
static uint64_t header_addr(const snk_case_t *c) {
  if (c->op == 3) return c->bad_header_call ? c->addr_ct_b : c->addr_in;
  if (c->op == 2 || c->bad_header_call == 0) return c->addr_weight;
  int first = (c->bad_header_call - 1) * c->cv.per_group;
  return c->addr_mask + (uint64_t)first * snk_pt_bytes(&c->ctx, c->masks[0].level, 1);
}

/*
 * Code of a case with a bad directory entry (ndir for none) and its own header fault, in the
 * order of the External interface specification, section "Order of the tries": the calls run
 * in order, and within a call's setup the key directory and key headers come first, then the
 * weight header, and the placements last. A CAPACITY before the first call has call -1.
 */
static int first_fault(const snk_case_t *c, int bad_entry) {
  int keydir = bad_entry < c->ndir;
  int header = c->bad_header ? c->header_call : -1;
  int capacity = c->capacity != SNK_OK;
  if (keydir && (!capacity || bad_entry < c->failed_entry) &&
      (header < 0 || bad_entry < c->header_end))
    return SNK_ERR_KEYDIR;
  if (header >= 0 && (!capacity || header <= c->failed_call)) return SNK_ERR_DESC;
  if (capacity) return SNK_ERR_CAPACITY;
  return keydir ? SNK_ERR_KEYDIR : SNK_OK;
}

/*
 * First directory entry that the case itself spoils, or ndir: a bad Galois element, a flipped
 * RELIN mark, or a flipped mark in a key header, which is found at the first entry that names
 * that key
 */
static int case_fault_entry(const snk_case_t *c) {
  int first = c->ndir;
  if (c->bad_keydir >= 0 && c->bad_keydir < first) first = c->bad_keydir;
  if (c->mark_entry >= 0 && c->mark_entry < first) first = c->mark_entry;
  if (c->mark_key >= 0 && c->mark_key < c->ndir) {
    int named = c->mark_key;
    for (int i = 0; i < c->mark_key; i++) {
      if (c->dir[i] == c->dir[c->mark_key]) {
        named = i;
        break;
      }
    }
    if (named < first) first = named;
  }
  return first;
}

/* Room for every spilled pool, unless the test draws the size */
static long long default_workspace(const snk_case_t *c, long long need) {
  int many = c->op == 1 ? c->cv.groups : c->outputs;
  if (many < 1) many = 1;
  long long room = (long long)(many + 4) * 2 * (long long)snk_pt_bytes(&c->ctx, c->level, 1);
  return room > need ? room : need;
}

/* Context checks of the sequencer against the build */
static int context_fits_build(const snk_case_t *c) {
  return c->log_n >= 12 && c->log_n <= c->max_log_n && c->top + 1 <= c->max_limbs;
}

/*
 * Writes one wrong field into the spoiled weight header: log N plus one, one Q limb too many,
 * or the special limbs of the other side of ModDown.
 */
static void spoil_header(snk_case_t *c) {
  uint64_t addr = header_addr(c);
  uint8_t *field = c->im.data + (addr - c->im.base) + (c->bad_header - 1);
  if (c->op == 3 && c->bad_header == 2) {
    *field = (uint8_t)(c->ctx.top + 1);
  } else if (c->bad_header == 3) {
    *field = *field ? 0 : (uint8_t)c->ctx.special;
  } else {
    *field = (uint8_t)(*field + 1);
  }
}

/*
 * Spoils one descriptor field that the command unit checks: a reserved geometry byte, the mask
 * field of a ROTSUM or MUL, or a flag of another opcode
 */
static void spoil_desc(snk_case_t *c) {
  uint64_t d = c->addr_desc;
  if (c->bad_desc == 1) snk_image_put_u8(&c->im, d + (c->op == 3 ? 8 : 20), 1);
  if (c->bad_desc == 2) snk_image_put_addr(&c->im, d + 58, c->addr_in);
  if (c->bad_desc == 3) {
    uint8_t *flags = c->im.data + (d + 1 - c->im.base);
    *flags |= c->op == 1 ? 4 : 2;
  }
}

int snk_model_build(int h) {
  snk_case_t *c = get(h);
  if (!c || c->built) return -1;
  if (c->after >= 0 && chain(c)) return -1;
  if (c->level < 0) c->level = c->top;
  if (c->level_b < 0 || c->square) c->level_b = c->level;
  if (c->log_n < 7 || c->level > c->top || c->level_b > c->top || c->op < 1 || c->op > 3 ||
      (c->base & 63) || (c->ws_size > 0 && (c->ws_size & 63))) {
    fprintf(stderr, "snk_model: case parameters out of range\n");
    return -1;
  }
  int mul_header_ok = !c->bad_header ||
                      (c->bad_header <= 2 && (c->bad_header_call == 0 || c->bad_header_call == 1) &&
                       !(c->bad_header_call == 1 && c->square) &&
                       !(c->bad_header_call == 0 && c->chained));
  if (c->op == 3 && (c->bad_keydir > 0 || c->mark_entry > 0 || c->mark_key > 0 || !mul_header_ok ||
                     (c->chained && c->header_scale_a >= 0))) {
    fprintf(stderr, "snk_model: a MUL has one directory entry, spoils the header of A (0) or B "
                    "(1) and, when chained, keeps the earlier output's header\n");
    return -1;
  }
  if (c->bad_desc < 0 || c->bad_desc > 3 || (c->bad_desc == 2 && c->op == 1)) {
    fprintf(stderr, "snk_model: bad_desc must be 1 to 3, and 2 only for ROTSUM or MUL\n");
    return -1;
  }
  if (snk_ctx_init(&c->ctx, c->log_n, c->top, c->special, c->dnum)) {
    fprintf(stderr, "snk_model: context parameters out of range\n");
    return -1;
  }
  c->built = 1;
  snk_ctx_t *ctx = &c->ctx;
  snk_rng_seed(&c->rng, (uint64_t)(uint32_t)c->seed);
  if (c->chained && cases[c->after]->status != SNK_OK) {
    snk_secret_gen(ctx, &c->rng, &c->sk);
  } else {
    make_secret(c);
  }
  int desc_ok = context_fits_build(c);

  if (c->op == 1) {
    if (snk_conv_derive(&c->cv, ctx->slots)) desc_ok = 0;
    if (desc_ok) {
      c->ndir = snk_conv_keydir(ctx, &c->cv, NULL, 0);
      c->dir = (uint32_t *)malloc(sizeof(uint32_t) * c->ndir);
      snk_conv_keydir(ctx, &c->cv, c->dir, c->ndir);
      conv_setup(c);
    }
    c->nout = 1;
  } else if (c->op == 3) {
    c->ndir = 1;
    c->dir = (uint32_t *)malloc(sizeof(uint32_t));
    c->dir[0] = 1;
    if (desc_ok) mul_setup(c);
    c->nout = 1;
  } else {
    if (c->rotations < 1 || c->rotations > MAX_ROT || c->outputs < 1 || c->outputs > 64) {
      fprintf(stderr, "snk_model: rotation sum size out of range\n");
      return -1;
    }
    c->ndir = c->rotations;
    c->dir = (uint32_t *)malloc(sizeof(uint32_t) * c->ndir);
    for (int r = 0; r < c->rotations; r++) {
      c->dir[r] = c->conj[r] ? snk_galois_conj(ctx) : snk_galois_rot(ctx, c->rot[r]);
    }
    if (c->bad_keydir >= 0 && c->bad_keydir < c->ndir && c->dir[c->bad_keydir] == 1) {
      fprintf(stderr, "snk_model: bad_keydir must name a keyed entry of a rotation sum\n");
      return -1;
    }
    if (desc_ok) rotsum_setup(c);
    c->nout = c->outputs;
  }
  if (c->op != 3 && c->mark_key >= 0 && (c->mark_key >= c->ndir || c->dir[c->mark_key] == 1)) {
    fprintf(stderr, "snk_model: mark_key must name a keyed entry\n");
    return -1;
  }
  if (c->mark_entry >= c->ndir) {
    fprintf(stderr, "snk_model: mark_entry must name an entry of the directory\n");
    return -1;
  }
  input_placeholder(c);
  make_keys(c);

  /* Workspace: the default leaves room; a drawn size can be exactly the need or a beat short */
  long long need = 0;
  int failed_entry = c->ndir;
  int failed_call = 1 << 30;
  /* A ROTSUM or MUL that rescales at level 0 ends with LEVEL when its input headers are read,
   * ahead of its directory, key headers, weight header and CAPACITY (External interface
   * specification, section "Capacity") */
  int call_level = c->op == 3 ? mul_level(c) : c->level;
  int level_ok = c->op == 1 ? c->level >= 2 : !(c->rescale && call_level == 0);
  int show_plan = c->show_plan;
  c->show_plan = 0;
  if (desc_ok && level_ok) job_capacity(c, 1ll << 62, &need, &failed_entry, &failed_call);
  c->show_plan = show_plan;
  if (c->ws_size == -1) c->ws_size = default_workspace(c, need);
  if (c->ws_size == -2) c->ws_size = need;
  if (c->ws_size == -3) c->ws_size = need >= 64 ? need - 64 : 0;
  int capacity = SNK_OK;
  if (desc_ok && level_ok)
    capacity = job_capacity(c, c->ws_size, &need, &failed_entry, &failed_call);
  if (c->bad_header && c->op == 3) {
    c->header_call = -1;
  } else if (c->bad_header) {
    c->header_call = desc_ok ? find_header_call(c, &c->header_end) : 0;
    if (c->bad_header < 1 || c->bad_header > 3 || c->header_call < 0) {
      fprintf(stderr, "snk_model: bad_header must be 1 to 3 and name a call with weights\n");
      return -1;
    }
  }

  /* Run the model */
  c->expect = (snk_ct_t *)calloc(c->nout, sizeof(snk_ct_t));
  if (!desc_ok) {
    c->status = SNK_ERR_DESC;
  } else if (c->op == 1) {
    const snk_pt_t **w = (const snk_pt_t **)malloc(sizeof(snk_pt_t *) * c->nweights);
    const snk_pt_t **m = (const snk_pt_t **)malloc(sizeof(snk_pt_t *) * c->nmasks);
    for (int i = 0; i < c->nweights; i++) w[i] = &c->weights[i];
    for (int i = 0; i < c->nmasks; i++) m[i] = &c->masks[i];
    c->status = snk_conv_run(ctx, &c->cv, &c->in, w, m, lookup, c, &c->expect[0]);
    free(w);
    free(m);
  } else if (c->op == 3) {
    c->status = snk_mul(ctx, &c->in, c->square ? &c->in : &c->in_b, &c->keys[0], c->rescale,
                        &c->expect[0]);
  } else {
    const snk_pt_t **w = (const snk_pt_t **)malloc(sizeof(snk_pt_t *) * c->nweights);
    for (int i = 0; i < c->nweights; i++) w[i] = &c->weights[i];
    c->status = snk_rotsum(ctx, &c->in, c->rotations, c->dir, lookup, c, c->outputs, w,
                           c->rescale, c->expect);
    free(w);
  }
  int have_output = c->status == SNK_OK;
  c->run_status = c->status;
  c->capacity = capacity;
  c->failed_entry = failed_entry;
  c->failed_call = failed_call;

  /* DESC and LEVEL first, then KEYDIR, weight headers and CAPACITY call by call */
  if (c->status == SNK_OK) c->status = first_fault(c, case_fault_entry(c));

  /* The descriptor, and the input headers of a MUL, are checked before anything else */
  if (c->bad_desc || (c->op == 3 && c->bad_header && desc_ok)) {
    c->status = SNK_ERR_DESC;
    c->run_status = SNK_ERR_DESC;
  }

  c->out_bytes = snk_ct_bytes(ctx, output_level(c));
  c->expect_bytes = (uint8_t **)calloc(c->nout, sizeof(uint8_t *));
  c->actual = (uint8_t **)calloc(c->nout, sizeof(uint8_t *));
  for (int o = 0; o < c->nout; o++) {
    c->expect_bytes[o] = (uint8_t *)calloc(1, c->out_bytes);
    c->actual[o] = (uint8_t *)calloc(1, c->out_bytes);
    if (c->status == SNK_OK) snk_ct_write(ctx, &c->expect[o], c->expect_bytes[o]);
  }
  if (c->status != SNK_OK) {
    for (int o = 0; o < c->nout && have_output; o++) snk_ct_free(&c->expect[o]);
    free(c->expect);
    c->expect = NULL;
  }

  layout(c);
  if (c->bad_header && desc_ok) spoil_header(c);
  if (c->bad_desc) spoil_desc(c);
  return 0;
}

int snk_model_predict(int h) {
  snk_case_t *c = get(h);
  if (!c || c->built) return -1;
  snk_case_t t = *c;
  int status = SNK_OK;
  if (t.level < 0) t.level = t.top;
  if (t.level_b < 0 || t.square) t.level_b = t.level;
  if (snk_ctx_init(&t.ctx, t.log_n, t.top, t.special, t.dnum)) return SNK_ERR_DESC;
  if (!context_fits_build(&t)) status = SNK_ERR_DESC;
  if (t.op == 1) {
    if (snk_conv_derive(&t.cv, t.ctx.slots)) status = SNK_ERR_DESC;
    if (status == SNK_OK) {
      t.ndir = snk_conv_keydir(&t.ctx, &t.cv, NULL, 0);
      t.dir = (uint32_t *)malloc(sizeof(uint32_t) * t.ndir);
      snk_conv_keydir(&t.ctx, &t.cv, t.dir, t.ndir);
    }
    if (status == SNK_OK && t.level < 2) status = SNK_ERR_LEVEL;
  } else if (t.op == 3) {
    t.ndir = 1;
    t.dir = (uint32_t *)malloc(sizeof(uint32_t));
    t.dir[0] = 1;
    if (status == SNK_OK && t.rescale && mul_level(&t) == 0) status = SNK_ERR_LEVEL;
  } else {
    t.ndir = t.rotations < MAX_ROT ? t.rotations : MAX_ROT;
    t.dir = (uint32_t *)malloc(sizeof(uint32_t) * (t.ndir ? t.ndir : 1));
    for (int r = 0; r < t.ndir; r++) {
      t.dir[r] = t.conj[r] ? snk_galois_conj(&t.ctx) : snk_galois_rot(&t.ctx, t.rot[r]);
    }
    if (t.rescale && t.level == 0) status = SNK_ERR_LEVEL;
  }
  if (status == SNK_OK) {
    long long need;
    int entry;
    int call;
    status = job_capacity(&t, t.ws_size < 0 ? 1ll << 62 : t.ws_size, &need, &entry, &call);
  }
  free(t.dir);
  snk_ctx_free(&t.ctx);
  return status;
}

long long snk_model_image_size(int h) {
  snk_case_t *c = get(h);
  return c && c->built ? (long long)c->im.size : 0;
}

long long snk_model_addr(int h, const char *name) {
  snk_case_t *c = get(h);
  if (!c || !c->built) return -1;
  if (!strcmp(name, "desc")) return (long long)c->addr_desc;
  if (!strcmp(name, "ctx")) return (long long)c->addr_ctx;
  if (!strcmp(name, "keydir")) return (long long)c->addr_keydir;
  if (!strcmp(name, "ct_in")) return (long long)c->addr_in;
  if (!strcmp(name, "ct_out")) return (long long)c->addr_out;
  if (!strcmp(name, "weight")) return (long long)c->addr_weight;
  if (!strcmp(name, "ct_b")) return (long long)(c->op == 3 ? c->addr_ct_b : c->addr_weight);
  if (!strcmp(name, "mask")) return (long long)c->addr_mask;
  if (!strcmp(name, "ws")) return (long long)c->addr_ws;
  if (!strcmp(name, "end")) return (long long)(c->im.base + c->im.size);
  return -1;
}

static void to_beat(const uint8_t *src, size_t avail, uint32_t *beat) {
  for (int w = 0; w < 16; w++) {
    uint32_t v = 0;
    for (int b = 0; b < 4; b++) {
      size_t i = (size_t)w * 4 + b;
      if (i < avail) v |= (uint32_t)src[i] << (8 * b);
    }
    beat[w] = v;
  }
}

void snk_model_drop_keys(int h) {
  snk_case_t *c = get(h);
  if (!c || !c->built) return;
  release_keys(c);
}

/* The size stays, because the "end" address is taken from it */
void snk_model_drop_image(int h) {
  snk_case_t *c = get(h);
  if (!c || !c->built) return;
  free(c->im.data);
  c->im.data = NULL;
  c->im.cap = 0;
}

void snk_model_image_beat(int h, long long offset, uint32_t *beat) {
  snk_case_t *c = get(h);
  if (!c || !c->built || !c->im.data || offset < 0 || (size_t)offset >= c->im.size) {
    memset(beat, 0, 64);
    return;
  }
  to_beat(c->im.data + offset, c->im.size - (size_t)offset, beat);
}

int snk_model_expect_status(int h) {
  snk_case_t *c = get(h);
  return c && c->built ? c->status : -1;
}

int snk_model_streamed_calls(int h) {
  snk_case_t *c = get(h);
  return c && c->built ? c->streamed_calls : -1;
}

int snk_model_keydir_entries(int h) {
  snk_case_t *c = get(h);
  return c && c->built ? c->ndir : -1;
}

int snk_model_expect_keydir(int h, int entry) {
  snk_case_t *c = get(h);
  if (!c || !c->built || entry < 0 || entry >= c->ndir) return -1;
  if (c->run_status != SNK_OK) return c->run_status;
  int first = case_fault_entry(c);
  return first_fault(c, entry < first ? entry : first);
}

int snk_model_expect_level(int h) {
  snk_case_t *c = get(h);
  return c && c->built && c->expect ? c->expect[0].level : 0;
}

long long snk_model_expect_scale(int h) {
  snk_case_t *c = get(h);
  return c && c->built && c->expect ? (long long)c->expect[0].scale : 0;
}

int snk_model_outputs(int h) {
  snk_case_t *c = get(h);
  return c && c->built ? c->nout : 0;
}

long long snk_model_output_size(int h) {
  snk_case_t *c = get(h);
  return c && c->built ? (long long)c->out_bytes : 0;
}

void snk_model_expect_beat(int h, int out, long long offset, uint32_t *beat) {
  snk_case_t *c = get(h);
  if (!c || !c->built || out < 0 || out >= c->nout || offset < 0 ||
      (size_t)offset >= c->out_bytes) {
    memset(beat, 0, 64);
    return;
  }
  to_beat(c->expect_bytes[out] + offset, c->out_bytes - (size_t)offset, beat);
}

void snk_model_actual_beat(int h, int out, long long offset, const uint32_t *beat) {
  snk_case_t *c = get(h);
  if (!c || !c->built || out < 0 || out >= c->nout || offset < 0 ||
      (size_t)offset >= c->out_bytes) {
    return;
  }
  for (int i = 0; i < 64 && (size_t)offset + i < c->out_bytes; i++) {
    c->actual[out][offset + i] = (uint8_t)(beat[i / 4] >> (8 * (i % 4)));
  }
}

int snk_model_compare(int h, int out) {
  snk_case_t *c = get(h);
  if (!c || !c->built || out < 0 || out >= c->nout) return -1;
  if (!c->expect) {
    fprintf(stderr, "snk_model: case %d expects status %d and no output\n", h, c->status);
    return -1;
  }
  const snk_ct_t *e = &c->expect[out];
  const uint8_t *a = c->actual[out];
  int bad = 0;
  c->mismatch[0] = c->mismatch[1] = c->mismatch[2] = -2;
  uint64_t scale = 0;
  for (int i = 0; i < 6; i++) scale |= (uint64_t)a[8 + i] << (8 * i);
  int header[3][2] = {{a[0], c->ctx.log_n}, {a[1], e->level}, {0, 0}};
  for (int f = 0; f < 2; f++) {
    if (header[f][0] != header[f][1]) {
      if (!bad) {
        fprintf(stderr, "snk_model: output %d header byte %d is %d, expected %d\n", out, f,
                header[f][0], header[f][1]);
        c->mismatch[0] = -1;
        c->mismatch[1] = f;
        c->mismatch[2] = 0;
      }
      bad++;
    }
  }
  if (scale != e->scale) {
    if (!bad) {
      fprintf(stderr, "snk_model: output %d scale 0x%012llx, expected 0x%012llx\n", out,
              (unsigned long long)scale, (unsigned long long)e->scale);
      c->mismatch[0] = -1;
      c->mismatch[1] = 8;
      c->mismatch[2] = 0;
    }
    bad++;
  }
  if (bad) return bad;
  size_t lb = snk_limb_bytes(&c->ctx);
  uint64_t *got = (uint64_t *)malloc(sizeof(uint64_t) * c->ctx.n);
  for (int p = 0; p < 2; p++) {
    for (int j = 0; j <= e->level; j++) {
      snk_unpack_coeffs(a + 64 + ((size_t)p * (e->level + 1) + j) * lb, got, c->ctx.n);
      const uint64_t *want = snk_limb(&c->ctx, &e->c[p], j);
      for (int k = 0; k < c->ctx.n; k++) {
        if (got[k] == want[k]) continue;
        if (!bad) {
          fprintf(stderr,
                  "snk_model: output %d first mismatch at poly %d limb %d coefficient %d: "
                  "0x%09llx, expected 0x%09llx\n",
                  out, p, j, k, (unsigned long long)got[k], (unsigned long long)want[k]);
          c->mismatch[0] = p;
          c->mismatch[1] = j;
          c->mismatch[2] = k;
        }
        bad++;
      }
    }
  }
  free(got);
  return bad;
}

int snk_model_mismatch(int h, int field) {
  snk_case_t *c = get(h);
  if (!c || field < 0 || field > 2) return -2;
  return c->mismatch[field];
}

/* Decrypt the actual output and measure it against the float64 reference */
static int decode_actual(snk_case_t *c, int out, snk_cplx_t *z) {
  snk_ct_t ct;
  if (snk_ct_read(&c->ctx, c->actual[out], &ct)) return -1;
  if (c->op == 3) {
    snk_decrypt_wide(&c->ctx, &c->sk, &ct, z);
  } else {
    snk_decrypt(&c->ctx, &c->sk, &ct, z);
  }
  snk_ct_free(&ct);
  return 0;
}

double snk_model_decode_error(int h, int out, int max) {
  snk_case_t *c = get(h);
  if (!c || !c->built || out < 0 || out >= c->nout || (c->chained && c->op != 3) ||
      (c->op == 3 && !c->ref_a))
    return -1.0;
  int n = c->ctx.slots;
  snk_cplx_t *z = (snk_cplx_t *)malloc(sizeof(snk_cplx_t) * n);
  if (decode_actual(c, out, z)) {
    free(z);
    return -1.0;
  }
  double sum = 0, worst = 0;
  long count = 0;
  if (c->op == 1) {
    const snk_conv_t *cv = &c->cv;
    int ho = cv->height / cv->stride, wo = cv->width / cv->stride;
    for (int copy = 0; copy < cv->copies_out; copy++) {
      for (int o = 0; o < cv->ch_out; o++) {
        for (int y = 0; y < ho; y++) {
          for (int x = 0; x < wo; x++) {
            int slot = copy * cv->t_out * cv->block +
                       snk_conv_slot(cv->gap_out, cv->pitch, cv->block, y, x, o);
            double err = fabs(z[slot].re - c->ref_out[(o * ho + y) * wo + x]);
            sum += err;
            if (err > worst) worst = err;
            count++;
          }
        }
      }
    }
  } else if (c->op == 3) {
    for (int i = 0; i < n; i++) {
      snk_cplx_t want = snk_cmul(c->ref_a[i], c->square ? c->ref_a[i] : c->ref_b[i]);
      snk_cplx_t d = snk_csub(z[i], want);
      double err = hypot(d.re, d.im);
      sum += err;
      if (err > worst) worst = err;
      count++;
    }
  } else {
    for (int i = 0; i < n; i++) {
      snk_cplx_t d = snk_csub(z[i], c->ref_slots[(size_t)out * n + i]);
      double err = hypot(d.re, d.im);
      sum += err;
      if (err > worst) worst = err;
      count++;
    }
  }
  free(z);
  return max ? worst : sum / (double)count;
}

/* The input messages and the decoded product of a MUL, one slot a line */
static int dump_mul(snk_case_t *c, const char *path) {
  int n = c->ctx.slots;
  snk_cplx_t *z = (snk_cplx_t *)malloc(sizeof(snk_cplx_t) * n);
  if (!c->ref_a || decode_actual(c, 0, z)) {
    free(z);
    return -1;
  }
  FILE *fp = fopen(path, "w");
  if (!fp) {
    free(z);
    return -1;
  }
  const snk_cplx_t *b = c->square ? c->ref_a : c->ref_b;
  fprintf(fp, "snk_mul %d %d %d\n", n, c->square, c->rescale);
  fprintf(fp, "a %d\n", n);
  for (int i = 0; i < n; i++) fprintf(fp, "%.17g %.17g\n", c->ref_a[i].re, c->ref_a[i].im);
  fprintf(fp, "b %d\n", n);
  for (int i = 0; i < n; i++) fprintf(fp, "%.17g %.17g\n", b[i].re, b[i].im);
  fprintf(fp, "output %d\n", n);
  for (int i = 0; i < n; i++) fprintf(fp, "%.17g %.17g\n", z[i].re, z[i].im);
  free(z);
  return fclose(fp) ? -1 : 0;
}

int snk_model_dump(int h, int out, const char *path) {
  snk_case_t *c = get(h);
  if (c && c->built && c->op == 3 && out == 0) return dump_mul(c, path);
  if (!c || !c->built || c->op != 1 || out != 0) return -1;
  const snk_conv_t *cv = &c->cv;
  int n = c->ctx.slots;
  snk_cplx_t *z = (snk_cplx_t *)malloc(sizeof(snk_cplx_t) * n);
  if (decode_actual(c, out, z)) {
    free(z);
    return -1;
  }
  FILE *fp = fopen(path, "w");
  if (!fp) {
    free(z);
    return -1;
  }
  int f = cv->kernel, ho = cv->height / cv->stride, wo = cv->width / cv->stride;
  int wsize = cv->depthwise ? cv->ch_in * f * f : cv->ch_out * cv->ch_in * f * f;
  fprintf(fp, "snk_conv %d %d %d %d %d %d %d\n", cv->height, cv->width, cv->ch_in, cv->ch_out,
          f, cv->stride, cv->depthwise);
  fprintf(fp, "input %d\n", cv->ch_in * cv->height * cv->width);
  for (int i = 0; i < cv->ch_in * cv->height * cv->width; i++) fprintf(fp, "%.17g\n", c->ref_in[i]);
  fprintf(fp, "weight %d\n", wsize);
  for (int i = 0; i < wsize; i++) fprintf(fp, "%.17g\n", c->ref_w[i]);
  fprintf(fp, "output %d\n", cv->ch_out * ho * wo);
  for (int o = 0; o < cv->ch_out; o++) {
    for (int y = 0; y < ho; y++) {
      for (int x = 0; x < wo; x++) {
        int slot = snk_conv_slot(cv->gap_out, cv->pitch, cv->block, y, x, o);
        fprintf(fp, "%.17g\n", z[slot].re);
      }
    }
  }
  free(z);
  return fclose(fp) ? -1 : 0;
}
