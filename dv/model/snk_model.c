/* Residue arithmetic, transforms, key switching and the layer walk */
#include "snk_model.h"

#include <stdio.h>
#include <stdlib.h>
#include <string.h>
#include <math.h>

static void *snk_alloc(size_t bytes) {
  void *p = calloc(1, bytes ? bytes : 1);
  if (!p) {
    fprintf(stderr, "snk_model: out of memory (%zu bytes)\n", bytes);
    exit(2);
  }
  return p;
}

/* Modular arithmetic */

uint64_t snk_barrett(u128 x, const snk_prime_t *p) {
  /* Small test primes (the galois cross-check) fall outside the 36-bit Barrett window */
  if (p->q < (1ull << 35)) return (uint64_t)(x % p->q);
  u128 t = ((x >> 35) * (u128)p->mu) >> 37;
  uint64_t r = (uint64_t)(x - t * p->q);
  if (r >= p->q) r -= p->q;
  if (r >= p->q) r -= p->q;
  return r;
}

uint64_t snk_mulmod(uint64_t a, uint64_t b, const snk_prime_t *p) {
  return snk_barrett((u128)a * b, p);
}

uint64_t snk_powmod(uint64_t a, uint64_t e, uint64_t q) {
  u128 r = 1;
  u128 b = a % q;
  while (e) {
    if (e & 1) r = r * b % q;
    b = b * b % q;
    e >>= 1;
  }
  return (uint64_t)r;
}

uint64_t snk_invmod(uint64_t a, uint64_t q) {
  return snk_powmod(a, q - 2, q);
}

int snk_is_prime(uint64_t n) {
  static const uint64_t bases[12] = {2, 3, 5, 7, 11, 13, 17, 19, 23, 29, 31, 37};
  if (n < 2) return 0;
  for (int i = 0; i < 12; i++) {
    if (n % bases[i] == 0) return n == bases[i];
  }
  uint64_t d = n - 1;
  int s = 0;
  while (!(d & 1)) {
    d >>= 1;
    s++;
  }
  for (int i = 0; i < 12; i++) {
    u128 x = snk_powmod(bases[i], d, n);
    if (x == 1 || x == n - 1) continue;
    int witness = 1;
    for (int r = 1; r < s; r++) {
      x = x * x % n;
      if (x == n - 1) {
        witness = 0;
        break;
      }
    }
    if (witness) return 0;
  }
  return 1;
}

int snk_primes(int count, uint64_t *out) {
  int found = 0;
  for (uint64_t m = 1; found < count && m < (1u << 18); m++) {
    uint64_t q = (1ull << 36) + 1 - (m << 17);
    if (snk_is_prime(q)) out[found++] = q;
  }
  return found;
}

uint64_t snk_find_psi(uint64_t q, int log_n) {
  uint64_t two_n = 2ull << log_n;
  for (uint64_t x = 2; x < q; x++) {
    uint64_t w = snk_powmod(x, (q - 1) / two_n, q);
    if (snk_powmod(w, two_n / 2, q) == q - 1) return w;
  }
  return 0;
}

uint32_t snk_brev(uint32_t x, int bits) {
  uint32_t r = 0;
  for (int i = 0; i < bits; i++) {
    r = (r << 1) | (x & 1);
    x >>= 1;
  }
  return r;
}

/* Context */

int snk_special_index(const snk_ctx_t *ctx, int i) {
  return ctx->top + 1 + i;
}

uint64_t snk_scale_q16(double log2_scale) {
  return (uint64_t)llround(log2_scale * 4294967296.0) & ((1ull << 48) - 1);
}

double snk_scale_value(uint64_t scale_q16) {
  return (double)scale_q16 / 4294967296.0;
}

static uint64_t prod_mod(const snk_ctx_t *ctx, const int *idx, int count, int skip, uint64_t t) {
  u128 r = 1;
  for (int i = 0; i < count; i++) {
    if (i == skip) continue;
    r = r * (ctx->pr[idx[i]].q % t) % t;
  }
  return (uint64_t)r;
}

static int digit_primes(const snk_ctx_t *ctx, int level, int d, int *idx) {
  int first = d * ctx->alpha;
  int last = first + ctx->alpha;
  if (last > level + 1) last = level + 1;
  int count = 0;
  for (int j = first; j < last; j++) idx[count++] = j;
  return count;
}

static int num_digits(const snk_ctx_t *ctx, int level) {
  return (level + ctx->alpha) / ctx->alpha;
}

int snk_ctx_init(snk_ctx_t *ctx, int log_n, int top, int special, int dnum) {
  memset(ctx, 0, sizeof(*ctx));
  if (log_n < 3 || log_n > 16 || top < 0 || top > 31 || special < 1 || special > 32 ||
      top + 1 + special > SNK_MAX_PRIMES || dnum < 1 || dnum > SNK_MAX_DNUM) {
    return -1;
  }
  ctx->log_n = log_n;
  ctx->n = 1 << log_n;
  ctx->slots = ctx->n / 2;
  ctx->top = top;
  ctx->special = special;
  ctx->dnum = dnum;
  ctx->alpha = (top + 1 + dnum - 1) / dnum;
  ctx->nprimes = top + 1 + special;

  uint64_t q[SNK_MAX_PRIMES];
  if (snk_primes(ctx->nprimes, q) != ctx->nprimes) return -1;

  ctx->brev = (uint32_t *)snk_alloc(sizeof(uint32_t) * ctx->n);
  for (int i = 0; i < ctx->n; i++) ctx->brev[i] = snk_brev(i, log_n);

  for (int j = 0; j < ctx->nprimes; j++) {
    snk_prime_t *p = &ctx->pr[j];
    p->q = q[j];
    p->mu = (uint64_t)(((u128)1 << 72) / q[j]);
    p->psi = snk_find_psi(q[j], log_n);
    p->psi_inv = snk_invmod(p->psi, q[j]);
    p->n_inv = snk_invmod(ctx->n, q[j]);
    p->log2q = snk_scale_q16(log2((double)q[j]));
    p->tw = (uint64_t *)snk_alloc(sizeof(uint64_t) * ctx->n);
    p->tw_inv = (uint64_t *)snk_alloc(sizeof(uint64_t) * ctx->n);
    uint64_t w = 1, wi = 1;
    for (int i = 0; i < ctx->n; i++) {
      p->tw[ctx->brev[i]] = w;
      p->tw_inv[ctx->brev[i]] = wi;
      w = snk_mulmod(w, p->psi, p);
      wi = snk_mulmod(wi, p->psi_inv, p);
    }
  }

  /* Level constants */
  int np = ctx->nprimes;
  ctx->lconst = (uint64_t *)snk_alloc(sizeof(uint64_t) * 4 * (top + 1) * np);
  int sp[SNK_MAX_PRIMES];
  for (int i = 0; i < special; i++) sp[i] = snk_special_index(ctx, i);
  for (int l = 0; l <= top; l++) {
    for (int j = 0; j < np; j++) {
      uint64_t *w = &ctx->lconst[((size_t)l * np + j) * 4];
      uint64_t qj = ctx->pr[j].q;
      if (j <= top) {
        if (j <= l) {
          int idx[SNK_MAX_PRIMES];
          int count = digit_primes(ctx, l, j / ctx->alpha, idx);
          int self = j - idx[0];
          w[0] = snk_invmod(prod_mod(ctx, idx, count, self, qj), qj);
        }
        w[1] = prod_mod(ctx, sp, special, -1, qj);
        w[2] = snk_invmod(w[1], qj);
        if (j < l) w[3] = snk_invmod(ctx->pr[l].q % qj, qj);
      } else {
        int self = j - (top + 1);
        w[0] = snk_invmod(prod_mod(ctx, sp, special, self, qj), qj);
      }
    }
  }
  return 0;
}

void snk_ctx_free(snk_ctx_t *ctx) {
  for (int j = 0; j < ctx->nprimes; j++) {
    free(ctx->pr[j].tw);
    free(ctx->pr[j].tw_inv);
  }
  free(ctx->brev);
  free(ctx->lconst);
  memset(ctx, 0, sizeof(*ctx));
}

uint64_t snk_lconst(const snk_ctx_t *ctx, int level, int prime, int word) {
  return ctx->lconst[((size_t)level * ctx->nprimes + prime) * 4 + word];
}

uint32_t snk_galois_rot(const snk_ctx_t *ctx, long long rot) {
  long long r = rot % ctx->slots;
  if (r < 0) r += ctx->slots;
  return (uint32_t)snk_powmod(5, (uint64_t)r, 2ull * ctx->n);
}

uint32_t snk_galois_conj(const snk_ctx_t *ctx) {
  return (uint32_t)(2 * ctx->n - 1);
}

/* Polynomials */

void snk_poly_alloc(const snk_ctx_t *ctx, snk_poly_t *p, int nlimbs, const int *idx) {
  p->nlimbs = nlimbs;
  for (int i = 0; i < nlimbs; i++) p->idx[i] = idx[i];
  p->c = (uint64_t *)snk_alloc(sizeof(uint64_t) * (size_t)ctx->n * (nlimbs ? nlimbs : 1));
}

void snk_poly_q(const snk_ctx_t *ctx, snk_poly_t *p, int level) {
  int idx[SNK_MAX_PRIMES];
  for (int j = 0; j <= level; j++) idx[j] = j;
  snk_poly_alloc(ctx, p, level + 1, idx);
}

void snk_poly_ext(const snk_ctx_t *ctx, snk_poly_t *p, int level) {
  int idx[SNK_MAX_PRIMES];
  int count = 0;
  for (int j = 0; j <= level; j++) idx[count++] = j;
  for (int i = 0; i < ctx->special; i++) idx[count++] = snk_special_index(ctx, i);
  snk_poly_alloc(ctx, p, count, idx);
}

void snk_poly_free(snk_poly_t *p) {
  free(p->c);
  p->c = NULL;
  p->nlimbs = 0;
}

void snk_poly_copy(const snk_ctx_t *ctx, snk_poly_t *dst, const snk_poly_t *src) {
  snk_poly_alloc(ctx, dst, src->nlimbs, src->idx);
  memcpy(dst->c, src->c, sizeof(uint64_t) * (size_t)ctx->n * src->nlimbs);
}

uint64_t *snk_limb(const snk_ctx_t *ctx, const snk_poly_t *p, int i) {
  return p->c + (size_t)i * ctx->n;
}

int snk_limb_of(const snk_poly_t *p, int prime) {
  for (int i = 0; i < p->nlimbs; i++) {
    if (p->idx[i] == prime) return i;
  }
  return -1;
}

void snk_ct_alloc(const snk_ctx_t *ctx, snk_ct_t *ct, int level) {
  ct->level = level;
  ct->scale = 0;
  snk_poly_q(ctx, &ct->c[0], level);
  snk_poly_q(ctx, &ct->c[1], level);
}

void snk_ct_free(snk_ct_t *ct) {
  snk_poly_free(&ct->c[0]);
  snk_poly_free(&ct->c[1]);
}

void snk_ct_copy(const snk_ctx_t *ctx, snk_ct_t *dst, const snk_ct_t *src) {
  dst->level = src->level;
  dst->scale = src->scale;
  snk_poly_copy(ctx, &dst->c[0], &src->c[0]);
  snk_poly_copy(ctx, &dst->c[1], &src->c[1]);
}

void snk_pt_free(snk_pt_t *pt) {
  snk_poly_free(&pt->m);
}

void snk_key_free(const snk_ctx_t *ctx, snk_key_t *key) {
  for (int d = 0; d < ctx->dnum; d++) {
    snk_poly_free(&key->b[d]);
    snk_poly_free(&key->a[d]);
  }
}

/* Transforms */

void snk_ntt_fwd(const snk_ctx_t *ctx, int prime, uint64_t *a) {
  const snk_prime_t *p = &ctx->pr[prime];
  uint64_t q = p->q;
  int n = ctx->n;
  int t = n;
  for (int m = 1; m < n; m <<= 1) {
    t >>= 1;
    for (int i = 0; i < m; i++) {
      uint64_t w = p->tw[m + i];
      uint64_t *x = a + 2 * i * t;
      for (int j = 0; j < t; j++) {
        uint64_t u = x[j];
        uint64_t v = snk_mulmod(x[j + t], w, p);
        x[j] = snk_addmod(u, v, q);
        x[j + t] = snk_submod(u, v, q);
      }
    }
  }
}

void snk_ntt_inv(const snk_ctx_t *ctx, int prime, uint64_t *a) {
  const snk_prime_t *p = &ctx->pr[prime];
  uint64_t q = p->q;
  int n = ctx->n;
  int t = 1;
  for (int m = n >> 1; m >= 1; m >>= 1) {
    for (int i = 0; i < m; i++) {
      uint64_t w = p->tw_inv[m + i];
      uint64_t *x = a + 2 * i * t;
      for (int j = 0; j < t; j++) {
        uint64_t u = x[j];
        uint64_t v = x[j + t];
        x[j] = snk_addmod(u, v, q);
        x[j + t] = snk_mulmod(snk_submod(u, v, q), w, p);
      }
    }
    t <<= 1;
  }
  for (int i = 0; i < n; i++) a[i] = snk_mulmod(a[i], p->n_inv, p);
}

void snk_auto_eval(const snk_ctx_t *ctx, uint32_t g, const uint64_t *src, uint64_t *dst) {
  int n = ctx->n;
  uint64_t mask = 2ull * n - 1;
  for (int j = 0; j < n; j++) {
    uint64_t e = ((2ull * ctx->brev[j] + 1) * g) & mask;
    dst[j] = src[ctx->brev[(e - 1) >> 1]];
  }
}

void snk_auto_coeff(const snk_ctx_t *ctx, uint32_t g, uint64_t q, const uint64_t *src,
                    uint64_t *dst) {
  int n = ctx->n;
  uint64_t mask = 2ull * n - 1;
  for (int i = 0; i < n; i++) {
    uint64_t e = ((uint64_t)i * g) & mask;
    if (e >= (uint64_t)n) {
      dst[e - n] = src[i] ? q - src[i] : 0;
    } else {
      dst[e] = src[i];
    }
  }
}

/* Base conversion */

void snk_bconv(const snk_ctx_t *ctx, int nsrc, const int *src_prime, const uint64_t *const *src,
               const uint64_t *mult, int dst_prime, uint64_t *dst) {
  const snk_prime_t *t = &ctx->pr[dst_prime];
  uint64_t tq = t->q;
  uint64_t m_mod = prod_mod(ctx, src_prime, nsrc, -1, tq);
  uint64_t hat[SNK_MAX_PRIMES];
  uint64_t half[SNK_MAX_PRIMES];
  for (int i = 0; i < nsrc; i++) {
    hat[i] = prod_mod(ctx, src_prime, nsrc, i, tq);
    half[i] = (ctx->pr[src_prime[i]].q - 1) / 2;
  }
  for (int k = 0; k < ctx->n; k++) {
    u128 acc = 0;
    uint64_t over = 0;
    for (int i = 0; i < nsrc; i++) {
      const snk_prime_t *s = &ctx->pr[src_prime[i]];
      uint64_t v = snk_mulmod(src[i][k], mult[i], s);
      if (v > half[i]) over++;
      acc += (u128)(v % tq) * hat[i];
    }
    uint64_t y = (uint64_t)(acc % tq);
    uint64_t sub = (uint64_t)((u128)over * m_mod % tq);
    dst[k] = snk_submod(y, sub, tq);
  }
}

/* Key switching */

/* digits[d] holds digit d extended to Q_level and the special primes, evaluation form */
void snk_modup(const snk_ctx_t *ctx, const snk_poly_t *c1, int level, snk_poly_t *digits) {
  int n = ctx->n;
  int ndig = num_digits(ctx, level);
  snk_poly_t coeff;
  snk_poly_copy(ctx, &coeff, c1);
  for (int j = 0; j <= level; j++) snk_ntt_inv(ctx, j, snk_limb(ctx, &coeff, j));

  for (int d = 0; d < ndig; d++) {
    int idx[SNK_MAX_PRIMES];
    int count = digit_primes(ctx, level, d, idx);
    const uint64_t *src[SNK_MAX_PRIMES];
    uint64_t mult[SNK_MAX_PRIMES];
    for (int i = 0; i < count; i++) {
      src[i] = snk_limb(ctx, &coeff, idx[i]);
      mult[i] = snk_lconst(ctx, level, idx[i], 0);
    }
    snk_poly_ext(ctx, &digits[d], level);
    for (int li = 0; li < digits[d].nlimbs; li++) {
      int prime = digits[d].idx[li];
      uint64_t *out = snk_limb(ctx, &digits[d], li);
      if (prime <= level && prime >= idx[0] && prime <= idx[count - 1]) {
        memcpy(out, snk_limb(ctx, c1, prime), sizeof(uint64_t) * n);
      } else {
        snk_bconv(ctx, count, idx, src, mult, prime, out);
        snk_ntt_fwd(ctx, prime, out);
      }
    }
  }
  snk_poly_free(&coeff);
}

void snk_moddown(const snk_ctx_t *ctx, const snk_poly_t *x, int level, snk_poly_t *out) {
  int n = ctx->n;
  int k = ctx->special;
  snk_poly_t sp;
  int sidx[SNK_MAX_PRIMES];
  for (int i = 0; i < k; i++) sidx[i] = snk_special_index(ctx, i);
  snk_poly_alloc(ctx, &sp, k, sidx);
  const uint64_t *src[SNK_MAX_PRIMES];
  uint64_t mult[SNK_MAX_PRIMES];
  for (int i = 0; i < k; i++) {
    uint64_t *limb = snk_limb(ctx, &sp, i);
    memcpy(limb, snk_limb(ctx, x, level + 1 + i), sizeof(uint64_t) * n);
    snk_ntt_inv(ctx, sidx[i], limb);
    src[i] = limb;
    mult[i] = snk_lconst(ctx, level, sidx[i], 0);
  }
  snk_poly_q(ctx, out, level);
  uint64_t *y = (uint64_t *)snk_alloc(sizeof(uint64_t) * n);
  for (int j = 0; j <= level; j++) {
    const snk_prime_t *p = &ctx->pr[j];
    snk_bconv(ctx, k, sidx, src, mult, j, y);
    snk_ntt_fwd(ctx, j, y);
    uint64_t pinv = snk_lconst(ctx, level, j, 2);
    const uint64_t *xj = snk_limb(ctx, x, j);
    uint64_t *oj = snk_limb(ctx, out, j);
    for (int t = 0; t < n; t++) oj[t] = snk_mulmod(snk_submod(xj[t], y[t], p->q), pinv, p);
  }
  free(y);
  snk_poly_free(&sp);
}

void snk_rescale(const snk_ctx_t *ctx, snk_ct_t *ct) {
  int n = ctx->n;
  int l = ct->level;
  uint64_t *r = (uint64_t *)snk_alloc(sizeof(uint64_t) * n);
  uint64_t *y = (uint64_t *)snk_alloc(sizeof(uint64_t) * n);
  uint64_t one = 1;
  for (int pi = 0; pi < 2; pi++) {
    snk_poly_t np;
    snk_poly_q(ctx, &np, l - 1);
    memcpy(r, snk_limb(ctx, &ct->c[pi], l), sizeof(uint64_t) * n);
    snk_ntt_inv(ctx, l, r);
    const uint64_t *src[1] = {r};
    int sidx[1] = {l};
    for (int j = 0; j < l; j++) {
      const snk_prime_t *p = &ctx->pr[j];
      snk_bconv(ctx, 1, sidx, src, &one, j, y);
      snk_ntt_fwd(ctx, j, y);
      uint64_t qinv = snk_lconst(ctx, l, j, 3);
      const uint64_t *cj = snk_limb(ctx, &ct->c[pi], j);
      uint64_t *oj = snk_limb(ctx, &np, j);
      for (int t = 0; t < n; t++) oj[t] = snk_mulmod(snk_submod(cj[t], y[t], p->q), qinv, p);
    }
    snk_poly_free(&ct->c[pi]);
    ct->c[pi] = np;
  }
  ct->scale = (ct->scale - ctx->pr[l].log2q) & ((1ull << 48) - 1);
  ct->level = l - 1;
  free(r);
  free(y);
}

void snk_ct_add(const snk_ctx_t *ctx, snk_ct_t *acc, const snk_ct_t *b) {
  int n = ctx->n;
  for (int pi = 0; pi < 2; pi++) {
    for (int j = 0; j <= acc->level; j++) {
      uint64_t q = ctx->pr[j].q;
      uint64_t *a = snk_limb(ctx, &acc->c[pi], j);
      const uint64_t *x = snk_limb(ctx, &b->c[pi], j);
      for (int t = 0; t < n; t++) a[t] = snk_addmod(a[t], x[t], q);
    }
  }
}

/*
 * Extended terms T_0, T_1 of one rotation. A rotation by 0 without a key takes the short form.
 * With both_terms the c1 term joins T_1 as the c0 term joins T_0, which is the relinearization
 * of MUL (g = 1 with the relinearization key).
 */
static int rot_terms(const snk_ctx_t *ctx, const snk_ct_t *ct, const snk_poly_t *digits,
                     uint32_t g, const snk_key_t *key, int both_terms, snk_poly_t *term) {
  int n = ctx->n;
  int l = ct->level;
  int ndig = num_digits(ctx, l);
  snk_poly_ext(ctx, &term[0], l);
  snk_poly_ext(ctx, &term[1], l);
  uint64_t *tmp = (uint64_t *)snk_alloc(sizeof(uint64_t) * n);
  for (int li = 0; li < term[0].nlimbs; li++) {
    int prime = term[0].idx[li];
    const snk_prime_t *p = &ctx->pr[prime];
    uint64_t *t0 = snk_limb(ctx, &term[0], li);
    uint64_t *t1 = snk_limb(ctx, &term[1], li);
    uint64_t pmod = prime <= ctx->top ? snk_lconst(ctx, l, prime, 1) : 0;
    if (g == 1 && !key) {
      if (prime <= l) {
        const uint64_t *c0 = snk_limb(ctx, &ct->c[0], prime);
        const uint64_t *c1 = snk_limb(ctx, &ct->c[1], prime);
        for (int t = 0; t < n; t++) {
          t0[t] = snk_mulmod(pmod, c0[t], p);
          t1[t] = snk_mulmod(pmod, c1[t], p);
        }
      }
      continue;
    }
    for (int d = 0; d < ndig; d++) {
      snk_auto_eval(ctx, g, snk_limb(ctx, &digits[d], li), tmp);
      const uint64_t *kb = snk_limb(ctx, &key->b[d], prime);
      const uint64_t *ka = snk_limb(ctx, &key->a[d], prime);
      for (int t = 0; t < n; t++) {
        t0[t] = snk_addmod(t0[t], snk_mulmod(tmp[t], kb[t], p), p->q);
        t1[t] = snk_addmod(t1[t], snk_mulmod(tmp[t], ka[t], p), p->q);
      }
    }
    if (prime <= l) {
      snk_auto_eval(ctx, g, snk_limb(ctx, &ct->c[0], prime), tmp);
      for (int t = 0; t < n; t++) t0[t] = snk_addmod(t0[t], snk_mulmod(pmod, tmp[t], p), p->q);
    }
    if (prime <= l && both_terms) {
      snk_auto_eval(ctx, g, snk_limb(ctx, &ct->c[1], prime), tmp);
      for (int t = 0; t < n; t++) t1[t] = snk_addmod(t1[t], snk_mulmod(pmod, tmp[t], p), p->q);
    }
  }
  free(tmp);
  return 0;
}

/* Multiply-accumulate a plaintext (or the constant 1) into acc over acc's limbs */
static void mac_weight(const snk_ctx_t *ctx, snk_poly_t *acc, const snk_poly_t *x,
                       const snk_pt_t *w) {
  int n = ctx->n;
  for (int li = 0; li < acc->nlimbs; li++) {
    int prime = acc->idx[li];
    const snk_prime_t *p = &ctx->pr[prime];
    uint64_t *a = snk_limb(ctx, acc, li);
    const uint64_t *xv = snk_limb(ctx, x, snk_limb_of(x, prime));
    if (!w) {
      for (int t = 0; t < n; t++) a[t] = snk_addmod(a[t], xv[t], p->q);
      continue;
    }
    int wl = snk_limb_of(&w->m, prime);
    const uint64_t *wv = snk_limb(ctx, &w->m, wl);
    for (int t = 0; t < n; t++) a[t] = snk_addmod(a[t], snk_mulmod(wv[t], xv[t], p), p->q);
  }
}

static int weights_ok(const snk_ctx_t *ctx, const snk_pt_t *w, int level, int special) {
  if (!w) return 1;
  for (int j = 0; j <= level; j++) {
    if (snk_limb_of(&w->m, j) < 0) return 0;
  }
  if (special) {
    for (int i = 0; i < ctx->special; i++) {
      if (snk_limb_of(&w->m, snk_special_index(ctx, i)) < 0) return 0;
    }
  }
  return 1;
}

int snk_rotsum(const snk_ctx_t *ctx, const snk_ct_t *ct, int nrot, const uint32_t *galois,
               snk_key_lookup_fn lookup, void *user, int nout, const snk_pt_t *const *weights,
               int rescale, snk_ct_t *out) {
  int l = ct->level;
  int before = nout <= nrot;
  if (rescale && l == 0) return SNK_ERR_LEVEL;
  for (int i = 0; i < nout * nrot; i++) {
    if (weights && !weights_ok(ctx, weights[i], l, before)) {
      fprintf(stderr, "snk_model: weight %d lacks limbs for level %d\n", i, l);
      return SNK_ERR_DESC;
    }
  }
  const snk_key_t *keys[256];
  if (nrot > 256) return SNK_ERR_DESC;
  for (int r = 0; r < nrot; r++) {
    keys[r] = NULL;
    if (galois[r] == 1) continue;
    if (!(galois[r] & 1) || galois[r] >= 2u * ctx->n) return SNK_ERR_KEYDIR;
    keys[r] = lookup(user, galois[r]);
    if (!keys[r] || keys[r]->galois != galois[r]) return SNK_ERR_KEYDIR;
  }

  snk_poly_t digits[SNK_MAX_DNUM];
  int ndig = num_digits(ctx, l);
  int need_modup = 0;
  for (int r = 0; r < nrot; r++) need_modup |= galois[r] != 1;
  if (need_modup) snk_modup(ctx, &ct->c[1], l, digits);

  uint64_t wscale = (weights && weights[0]) ? weights[0]->scale : 0;
  if (before) {
    snk_poly_t acc[64][2];
    if (nout > 64) return SNK_ERR_DESC;
    for (int o = 0; o < nout; o++) {
      snk_poly_ext(ctx, &acc[o][0], l);
      snk_poly_ext(ctx, &acc[o][1], l);
    }
    for (int r = 0; r < nrot; r++) {
      snk_poly_t term[2];
      rot_terms(ctx, ct, digits, galois[r], keys[r], 0, term);
      for (int o = 0; o < nout; o++) {
        const snk_pt_t *w = weights ? weights[o * nrot + r] : NULL;
        mac_weight(ctx, &acc[o][0], &term[0], w);
        mac_weight(ctx, &acc[o][1], &term[1], w);
      }
      snk_poly_free(&term[0]);
      snk_poly_free(&term[1]);
    }
    for (int o = 0; o < nout; o++) {
      out[o].level = l;
      out[o].scale = (ct->scale + wscale) & ((1ull << 48) - 1);
      snk_moddown(ctx, &acc[o][0], l, &out[o].c[0]);
      snk_moddown(ctx, &acc[o][1], l, &out[o].c[1]);
      snk_poly_free(&acc[o][0]);
      snk_poly_free(&acc[o][1]);
    }
  } else {
    for (int o = 0; o < nout; o++) {
      snk_ct_alloc(ctx, &out[o], l);
      out[o].scale = (ct->scale + wscale) & ((1ull << 48) - 1);
    }
    for (int r = 0; r < nrot; r++) {
      snk_poly_t term[2];
      snk_ct_t c;
      rot_terms(ctx, ct, digits, galois[r], keys[r], 0, term);
      c.level = l;
      snk_moddown(ctx, &term[0], l, &c.c[0]);
      snk_moddown(ctx, &term[1], l, &c.c[1]);
      snk_poly_free(&term[0]);
      snk_poly_free(&term[1]);
      for (int o = 0; o < nout; o++) {
        const snk_pt_t *w = weights ? weights[o * nrot + r] : NULL;
        mac_weight(ctx, &out[o].c[0], &c.c[0], w);
        mac_weight(ctx, &out[o].c[1], &c.c[1], w);
      }
      snk_ct_free(&c);
    }
  }
  if (need_modup) {
    for (int d = 0; d < ndig; d++) snk_poly_free(&digits[d]);
  }
  if (rescale) {
    for (int o = 0; o < nout; o++) snk_rescale(ctx, &out[o]);
  }
  return SNK_OK;
}

/* Multiplication */

/* d[0], d[1], d[2] of the tensor product on the limbs of Q_level */
void snk_tensor(const snk_ctx_t *ctx, const snk_ct_t *a, const snk_ct_t *b, int level,
                snk_poly_t *d) {
  int n = ctx->n;
  for (int i = 0; i < 3; i++) snk_poly_q(ctx, &d[i], level);
  for (int j = 0; j <= level; j++) {
    const snk_prime_t *p = &ctx->pr[j];
    const uint64_t *a0 = snk_limb(ctx, &a->c[0], j);
    const uint64_t *a1 = snk_limb(ctx, &a->c[1], j);
    const uint64_t *b0 = snk_limb(ctx, &b->c[0], j);
    const uint64_t *b1 = snk_limb(ctx, &b->c[1], j);
    uint64_t *d0 = snk_limb(ctx, &d[0], j);
    uint64_t *d1 = snk_limb(ctx, &d[1], j);
    uint64_t *d2 = snk_limb(ctx, &d[2], j);
    for (int t = 0; t < n; t++) {
      d0[t] = snk_mulmod(a0[t], b0[t], p);
      d1[t] = snk_addmod(snk_mulmod(a0[t], b1[t], p), snk_mulmod(a1[t], b0[t], p), p->q);
      d2[t] = snk_mulmod(a1[t], b1[t], p);
    }
  }
}

/*
 * The product of a and b at the lower of their levels, relinearized as a one-term hoisted sum:
 * d2 goes through ModUp in place of c1, and (d0, d1) enter as the terms of a rotation by 0.
 */
int snk_mul(const snk_ctx_t *ctx, const snk_ct_t *a, const snk_ct_t *b, const snk_key_t *relin,
            int rescale, snk_ct_t *out) {
  int l = a->level < b->level ? a->level : b->level;
  if (rescale && l == 0) return SNK_ERR_LEVEL;
  if (!relin || relin->galois != 1 || !relin->relin) return SNK_ERR_KEYDIR;

  snk_poly_t d[3];
  snk_tensor(ctx, a, b, l, d);
  snk_poly_t digits[SNK_MAX_DNUM];
  int ndig = num_digits(ctx, l);
  snk_modup(ctx, &d[2], l, digits);

  snk_ct_t pair;
  pair.level = l;
  pair.scale = 0;
  pair.c[0] = d[0];
  pair.c[1] = d[1];
  snk_poly_t term[2];
  rot_terms(ctx, &pair, digits, 1, relin, 1, term);
  out->level = l;
  out->scale = (a->scale + b->scale) & ((1ull << 48) - 1);
  snk_moddown(ctx, &term[0], l, &out->c[0]);
  snk_moddown(ctx, &term[1], l, &out->c[1]);

  snk_poly_free(&term[0]);
  snk_poly_free(&term[1]);
  for (int dd = 0; dd < ndig; dd++) snk_poly_free(&digits[dd]);
  for (int i = 0; i < 3; i++) snk_poly_free(&d[i]);
  if (rescale) snk_rescale(ctx, out);
  return SNK_OK;
}

/* Convolution layer */

static int is_pow2(int x) {
  return x > 0 && (x & (x - 1)) == 0;
}

static int ilog2(int x) {
  int r = 0;
  while ((1 << r) < x) r++;
  return r;
}

int snk_conv_derive(snk_conv_t *cv, int slots) {
  if (!is_pow2(cv->height) || !is_pow2(cv->width) || !is_pow2(cv->ch_in) ||
      !is_pow2(cv->ch_out) || !is_pow2(cv->gap) || cv->gap > 128) {
    return SNK_ERR_DESC;
  }
  if (cv->kernel != 1 && cv->kernel != 3 && cv->kernel != 5 && cv->kernel != 7) return SNK_ERR_DESC;
  if (cv->stride != 1 && cv->stride != 2) return SNK_ERR_DESC;
  if (cv->stride > cv->height || cv->stride > cv->width) return SNK_ERR_DESC;
  if (cv->gap * cv->gap > cv->ch_in) return SNK_ERR_DESC;
  if (cv->depthwise && cv->ch_in != cv->ch_out) return SNK_ERR_DESC;
  long long in_size = (long long)cv->height * cv->width * cv->ch_in;
  long long out_size =
      (long long)(cv->height / cv->stride) * (cv->width / cv->stride) * cv->ch_out;
  if (in_size > slots || out_size > slots) return SNK_ERR_DESC;

  cv->pitch = cv->gap * cv->width;
  cv->block = cv->gap * cv->gap * cv->height * cv->width;
  cv->t_in = cv->ch_in / (cv->gap * cv->gap);
  cv->copies = (int)(slots / in_size);
  cv->gap_out = cv->gap * cv->stride;
  cv->t_out = cv->ch_out / (cv->gap_out * cv->gap_out);
  if (cv->t_out < 1) cv->t_out = 1;
  cv->copies_out = slots / (cv->t_out * cv->block);
  if (cv->depthwise) {
    cv->groups = 1;
    cv->per_group = cv->ch_out;
  } else {
    cv->groups = cv->ch_out > cv->copies ? cv->ch_out / cv->copies : 1;
    cv->per_group = cv->ch_out < cv->copies ? cv->ch_out : cv->copies;
  }
  return SNK_OK;
}

int snk_conv_slot(int gap, int pitch, int block, int y, int x, int c) {
  int g2 = gap * gap;
  return (c / g2) * block + (gap * y + (c % g2) / gap) * pitch + gap * x + (c % gap);
}

static long long conv_kernel_rot(const snk_conv_t *cv, int r) {
  int h = (cv->kernel - 1) / 2;
  int a = r / cv->kernel;
  int b = r % cv->kernel;
  return (long long)cv->gap * ((long long)(a - h) * cv->pitch + (b - h));
}

static int conv_sum_steps(const snk_conv_t *cv, long long *delta) {
  int count = 0;
  if (cv->depthwise) return 0;
  for (int e = 0; e < ilog2(cv->gap); e++) delta[count++] = 1ll << e;
  for (int e = 0; e < ilog2(cv->gap); e++) delta[count++] = (1ll << e) * cv->pitch;
  for (int e = 0; e < ilog2(cv->t_in); e++) delta[count++] = (1ll << e) * cv->block;
  return count;
}

static long long conv_place_rot(const snk_conv_t *cv, int slots, int g, int pi) {
  long long src, dst;
  int o = g * cv->per_group + pi;
  if (cv->depthwise) {
    src = snk_conv_slot(cv->gap, cv->pitch, cv->block, 0, 0, o);
  } else {
    src = (long long)pi * cv->t_in * cv->block;
  }
  dst = snk_conv_slot(cv->gap_out, cv->pitch, cv->block, 0, 0, o);
  long long r = (src - dst) % slots;
  return r < 0 ? r + slots : r;
}

int snk_conv_keydir(const snk_ctx_t *ctx, const snk_conv_t *cv, uint32_t *galois, int max) {
  int count = 0;
  long long delta[64];
  int nsum = conv_sum_steps(cv, delta);
  int f2 = cv->kernel * cv->kernel;
#define SNK_PUSH(value)                 \
  do {                                  \
    if (count < max) galois[count] = (value); \
    count++;                            \
  } while (0)
  for (int r = 0; r < f2; r++) SNK_PUSH(snk_galois_rot(ctx, conv_kernel_rot(cv, r)));
  for (int g = 0; g < cv->groups; g++) {
    for (int s = 0; s < nsum; s++) {
      SNK_PUSH(1);
      SNK_PUSH(snk_galois_rot(ctx, delta[s]));
    }
    for (int pi = 0; pi < cv->per_group; pi++) {
      SNK_PUSH(snk_galois_rot(ctx, conv_place_rot(cv, ctx->slots, g, pi)));
    }
  }
  for (int e = 0; e < ilog2(cv->copies_out); e++) {
    SNK_PUSH(1);
    SNK_PUSH(snk_galois_rot(ctx, (1ll << e) * cv->t_out * cv->block));
  }
#undef SNK_PUSH
  return count;
}

int snk_conv_run(const snk_ctx_t *ctx, const snk_conv_t *cv, const snk_ct_t *in,
                 const snk_pt_t *const *weights, const snk_pt_t *const *masks,
                 snk_key_lookup_fn lookup, void *user, snk_ct_t *out) {
  int l = in->level;
  if (l < 2) return SNK_ERR_LEVEL;
  int f2 = cv->kernel * cv->kernel;
  int groups = cv->groups;
  int status;
  uint32_t pair[2];
  long long delta[64];
  int nsum = conv_sum_steps(cv, delta);

  /* Kernel offsets */
  uint32_t kgal[49];
  for (int r = 0; r < f2; r++) kgal[r] = snk_galois_rot(ctx, conv_kernel_rot(cv, r));
  snk_ct_t *y = (snk_ct_t *)snk_alloc(sizeof(snk_ct_t) * groups);
  status = snk_rotsum(ctx, in, f2, kgal, lookup, user, groups, weights, 0, y);
  if (status) {
    free(y);
    return status;
  }

  snk_ct_t z;
  int have_z = 0;
  for (int g = 0; g < groups && !status; g++) {
    /* Channel sum */
    for (int s = 0; s < nsum && !status; s++) {
      snk_ct_t next;
      pair[0] = 1;
      pair[1] = snk_galois_rot(ctx, delta[s]);
      status = snk_rotsum(ctx, &y[g], 2, pair, lookup, user, 1, NULL, 0, &next);
      if (!status) {
        snk_ct_free(&y[g]);
        y[g] = next;
      }
    }
    if (status) break;
    snk_rescale(ctx, &y[g]);

    /* Placement */
    uint32_t pgal[4096];
    const snk_pt_t *pw[4096];
    int m = cv->per_group;
    if (m > 4096) {
      status = SNK_ERR_CAPACITY;
      break;
    }
    for (int pi = 0; pi < m; pi++) {
      pgal[pi] = snk_galois_rot(ctx, conv_place_rot(cv, ctx->slots, g, pi));
      pw[pi] = masks[g * m + pi];
    }
    snk_ct_t placed;
    status = snk_rotsum(ctx, &y[g], m, pgal, lookup, user, 1, pw, 0, &placed);
    if (status) break;
    if (have_z) {
      snk_ct_add(ctx, &z, &placed);
      snk_ct_free(&placed);
    } else {
      z = placed;
      have_z = 1;
    }
  }
  for (int g = 0; g < groups; g++) snk_ct_free(&y[g]);
  free(y);
  if (status) {
    if (have_z) snk_ct_free(&z);
    return status;
  }

  /* Replication */
  for (int e = 0; e < ilog2(cv->copies_out) && !status; e++) {
    snk_ct_t next;
    pair[0] = 1;
    pair[1] = snk_galois_rot(ctx, (1ll << e) * cv->t_out * cv->block);
    status = snk_rotsum(ctx, &z, 2, pair, lookup, user, 1, NULL, 0, &next);
    if (!status) {
      snk_ct_free(&z);
      z = next;
    }
  }
  if (status) {
    snk_ct_free(&z);
    return status;
  }
  snk_rescale(ctx, &z);
  *out = z;
  return SNK_OK;
}

/* Capacity of one call: the placements of the interface specification, section "Capacity" */

static int round_to_bank(int slots, int bank) {
  return (slots + bank - 1) / bank * bank;
}

static int table_words(int sources, int targets) {
  int words = sources + targets * (sources + 1);
  return (words + 127) / 128 * 128;
}

static int spilled_placement(const snk_call_t *call, int bank, int n, int digits, int tables,
                             int ring, int weights, int inner, int moddown, int alpha, int special,
                             int spill_outputs) {
  int outputs = call->rescale ? (spill_outputs ? 1 : 2 * call->outputs * n) : 0;
  int total = 2 + outputs;
  int last_source = total - 1;
  int accumulators = 2 * inner > special ? 2 * inner : special;
  total += n + n + (call->mul ? n : 0) + tables + 2 * ring + weights + 2 * inner + 2 + moddown + alpha + accumulators;
  /* Same bank as the last source slot: the running total and that slot share a quotient by b */
  if (total / bank == last_source / bank) total = round_to_bank(total, bank);
  total = round_to_bank(total + 1, bank);
  return total + 2 * digits + 2 + (call->rescale ? 1 : 0);
}

/* Pool sizes of a call that every placement reads */
typedef struct {
  int n;
  int digits;
  int after;
  int inner;
  int tables;
} call_shape_t;

/*
 * Streamed placement with J accumulators, the given ModDown targets and digit buffers, in the
 * walk of the interface specification, section "Streamed placement". Returns its slots and
 * gives F_J.
 */
static int streamed_placement(const snk_call_t *call, const call_shape_t *shape, int log_n,
                              int bank, int j, int targets, int buffers, int *blocks) {
  int keyed = call->keyed;
  int rescale = call->rescale ? 1 : 0;
  int weighted = !shape->after && !call->unit;
  int ring = (keyed ? 2 * shape->digits : 0) + (weighted ? j : (shape->after ? 1 : 0));
  int block_slots = (int)((2ll * ring * 4096 + (1ll << log_n) - 1) >> log_n);
  int total = 1 + rescale + 1 + (keyed ? 0 : 1) + (call->mul ? 1 : 0) +
              ((keyed || rescale) ? shape->tables : 0);
  if (keyed) total += 2 + 1 + 2 * j * targets;
  total += block_slots + (weighted ? (log_n == 12 ? 4 : 2) : 0) + 2 * j + 2;
  total = round_to_bank(total, bank);
  total += (keyed ? shape->digits * buffers : 0) + 1 + rescale;
  *blocks = ring;
  return round_to_bank(total, bank) + 1;
}

static int streamed_fits(const snk_call_t *call, const call_shape_t *shape, int log_n, int bank,
                         int slots, int j, int targets, int buffers, int *total) {
  int blocks;
  *total = streamed_placement(call, shape, log_n, bank, j, targets, buffers, &blocks);
  return *total <= slots && blocks <= 12;
}

/*
 * Groups, extras and workspace limbs of a streamed call. Returns 0 when J = 1 does not fit.
 * The extras come in their order (a second ModDown target, the second digit buffer, further
 * targets up to n), and the first that does not fit ends them.
 */
static int streamed_plan(const snk_call_t *call, const call_shape_t *shape, const snk_ctx_t *ctx,
                         int bank, snk_plan_t *plan) {
  int total;
  int n = shape->n;
  plan->j_max = 0;
  for (int j = 1; j <= shape->inner; j++) {
    if (!streamed_fits(call, shape, ctx->log_n, bank, plan->slots, j, 1, 1, &total)) continue;
    plan->j_max = j;
    if (j == 1) plan->streamed_first = total;
  }
  if (!plan->j_max) {
    streamed_fits(call, shape, ctx->log_n, bank, plan->slots, 1, 1, 1, &plan->streamed_first);
    return 0;
  }
  int groups = (shape->inner + plan->j_max - 1) / plan->j_max;
  int j = (shape->inner + groups - 1) / groups;
  int targets = 1;
  int buffers = 1;
  streamed_fits(call, shape, ctx->log_n, bank, plan->slots, j, 1, 1, &plan->streamed_base);
  plan->streamed = plan->streamed_base;
  if (call->keyed) {
    /* A second target, if n allows one, then the second buffer, then targets up to n */
    int second = n >= 2 && streamed_fits(call, shape, ctx->log_n, bank, plan->slots, j, 2, 1,
                                         &total);
    if (second) {
      targets = 2;
      plan->streamed = total;
    }
    if ((second || n < 2) &&
        streamed_fits(call, shape, ctx->log_n, bank, plan->slots, j, targets, 2, &total)) {
      buffers = 2;
      plan->streamed = total;
      while (targets < n &&
             streamed_fits(call, shape, ctx->log_n, bank, plan->slots, j, targets + 1, 2, &total)) {
        targets++;
        plan->streamed = total;
      }
    }
  }
  plan->groups = groups;
  plan->group_size = j;
  plan->moddown_targets = call->keyed ? targets : 0;
  plan->digit_buffers = call->keyed ? buffers : 0;

  /* Workspace limbs, and the copy of the input */
  long long limbs = 0;
  int k = ctx->special;
  if (call->keyed) limbs += n + 2ll * j * k;
  if (call->rescale || (shape->after && groups > 1)) limbs += 2ll * call->outputs * n;
  if (call->keyed && groups > 1) limbs += (long long)shape->digits * k + (shape->digits - 1ll) * n;
  if (!call->rescale)
    plan->copies = (shape->after || groups == 1) ? call->meets_elsewhere : call->meets;
  if (plan->copies) limbs += 2ll * n;
  plan->limbs = limbs;
  return 1;
}

/* Conversion tables share one slot when each fits an eighth of it */
static int table_slots(const snk_ctx_t *ctx, int n) {
  int alpha = ctx->alpha;
  int limit = ctx->n / 8;
  for (int d = 0; d < ctx->dnum; d++) {
    if (d * alpha >= n) continue;
    int sources = ((d + 1) * alpha < n ? (d + 1) * alpha : n) - d * alpha;
    if (table_words(sources, n - sources + ctx->special) > limit) return 6;
  }
  if (table_words(ctx->special, n) > limit) return 6;
  if (n > 1 && table_words(1, n - 1) > limit) return 6;
  return 1;
}

static int bank_of(const snk_build_t *build, const snk_ctx_t *ctx) {
  int rows = ctx->n / build->lanes;
  return rows > build->bank_rows ? 1 : build->bank_rows / rows;
}

int snk_streamed_slots(const snk_build_t *build, const snk_ctx_t *ctx, const snk_call_t *call,
                       int j) {
  int n = call->level + 1;
  int after = call->outputs > call->rotations;
  call_shape_t shape = {n, (n + ctx->alpha - 1) / ctx->alpha, after,
                        after ? call->rotations : call->outputs, table_slots(ctx, n)};
  int blocks;
  return streamed_placement(call, &shape, ctx->log_n, bank_of(build, ctx), j, 1, 1, &blocks);
}

int snk_capacity_call(const snk_build_t *build, const snk_ctx_t *ctx, const snk_call_t *call,
                      long long ws_left, snk_plan_t *plan) {
  int rows = ctx->n / build->lanes;
  int bank = bank_of(build, ctx);
  int n = call->level + 1;
  int alpha = ctx->alpha;
  int digits = (n + alpha - 1) / alpha;
  int after = call->outputs > call->rotations;
  int inner = after ? call->rotations : call->outputs;
  int ring = 2 * digits + ((!after && !call->unit) ? call->outputs : 0);
  int weights = (after || call->unit) ? 0 : 4;
  int moddown = after ? 2 * inner : 0;
  int stage = call->rescale ? 1 : 0;
  int tables = table_slots(ctx, n);
  long long limb_bytes = (long long)ctx->n * 9 / 2;

  memset(plan, 0, sizeof(*plan));
  plan->slots = (int)((long long)build->banks * build->bank_rows / rows);
  plan->bank_slots = bank;

  /* Resident, then spilled with and without the outputs */
  int keyring_fits = ring <= 12;
  int spill_outputs = 0;
  int fits = 0;
  if (keyring_fits) {
    int total = 2 + n + n + (call->mul ? n : 0) + tables + 2 * ring + weights + 4 * inner +
                (call->rescale ? 2 * call->outputs * n : 0) + 2 + moddown;
    total = round_to_bank(total, bank);
    total += n + 2 * digits + 2 * inner * ctx->special + 2 + stage;
    total = round_to_bank(total, bank) + 1;
    plan->resident = total;
    if (total <= plan->slots) {
      plan->placement = SNK_PLACE_RESIDENT;
      return SNK_OK;
    }
  }
  if (keyring_fits && call->keyed) {
    plan->spilled = spilled_placement(call, bank, n, digits, tables, ring, weights, inner,
                                      moddown, alpha, ctx->special, 0);
    fits = plan->spilled <= plan->slots;
    if (!fits && call->rescale) {
      spill_outputs = 1;
      plan->spilled_outputs = spilled_placement(call, bank, n, digits, tables, ring, weights,
                                                inner, moddown, alpha, ctx->special, 1);
      fits = plan->spilled_outputs <= plan->slots;
    }
  }
  if (fits) {
    plan->placement = spill_outputs ? SNK_PLACE_SPILLED_OUTPUTS : SNK_PLACE_SPILLED;
    plan->limbs = n + 2ll * inner * ctx->special + (spill_outputs ? 2ll * call->outputs * n : 0);
  } else {
    call_shape_t shape = {n, digits, after, inner, tables};
    if (!streamed_plan(call, &shape, ctx, bank, plan)) return SNK_ERR_CAPACITY;
    plan->placement = SNK_PLACE_STREAMED;

    /* A streamed MUL first writes d0, d2 and d1 of every Q limb to the workspace */
    if (call->mul) plan->limbs += 3ll * n;
  }
  plan->workspace = plan->limbs * limb_bytes;
  return plan->workspace > ws_left ? SNK_ERR_CAPACITY : SNK_OK;
}
