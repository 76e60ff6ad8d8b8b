/* Host side of CKKS: PRNG, canonical embedding, test keys, encryption */
#include "snk_model.h"

#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#define SNK_PI 3.14159265358979323846

/* PRNG: xoshiro256** seeded through splitmix64 */

static uint64_t splitmix64(uint64_t *x) {
  uint64_t z = (*x += 0x9E3779B97F4A7C15ull);
  z = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ull;
  z = (z ^ (z >> 27)) * 0x94D049BB133111EBull;
  return z ^ (z >> 31);
}

void snk_rng_seed(snk_rng_t *rng, uint64_t seed) {
  uint64_t x = seed;
  for (int i = 0; i < 4; i++) rng->s[i] = splitmix64(&x);
}

static uint64_t rotl(uint64_t x, int k) {
  return (x << k) | (x >> (64 - k));
}

uint64_t snk_rng_next(snk_rng_t *rng) {
  uint64_t *s = rng->s;
  uint64_t result = rotl(s[1] * 5, 7) * 9;
  uint64_t t = s[1] << 17;
  s[2] ^= s[0];
  s[3] ^= s[1];
  s[1] ^= s[2];
  s[0] ^= s[3];
  s[2] ^= t;
  s[3] = rotl(s[3], 45);
  return result;
}

double snk_rng_uniform(snk_rng_t *rng, double lo, double hi) {
  double u = (double)(snk_rng_next(rng) >> 11) / 9007199254740992.0;
  return lo + (hi - lo) * u;
}

static uint64_t rng_below(snk_rng_t *rng, uint64_t q) {
  for (;;) {
    uint64_t v = snk_rng_next(rng) >> 28;
    if (v < q) return v;
  }
}

static int rng_ternary(snk_rng_t *rng) {
  for (;;) {
    int v = (int)(snk_rng_next(rng) >> 62);
    if (v < 3) return v - 1;
  }
}

/* Centred binomial with 21 + 21 coin flips, standard deviation about 3.2 */
static int rng_error(snk_rng_t *rng) {
  uint64_t bits = snk_rng_next(rng);
  return __builtin_popcountll(bits & 0x1FFFFFull) - __builtin_popcountll((bits >> 21) & 0x1FFFFFull);
}

static uint64_t to_residue(int64_t v, uint64_t q) {
  int64_t r = v % (int64_t)q;
  return (uint64_t)(r < 0 ? r + (int64_t)q : r);
}

/* Complex FFT, length N, sign +1 or -1, natural order in and out */

static void fft(snk_cplx_t *a, int n, int sign) {
  for (int i = 1, j = 0; i < n; i++) {
    int bit = n >> 1;
    for (; j & bit; bit >>= 1) j ^= bit;
    j ^= bit;
    if (i < j) {
      snk_cplx_t t = a[i];
      a[i] = a[j];
      a[j] = t;
    }
  }
  for (int len = 2; len <= n; len <<= 1) {
    int half = len / 2;
    for (int k = 0; k < half; k++) {
      double ang = sign * 2.0 * SNK_PI * k / len;
      snk_cplx_t w = snk_cplx(cos(ang), sin(ang));
      for (int i = 0; i < n; i += len) {
        snk_cplx_t u = a[i + k];
        snk_cplx_t v = snk_cmul(a[i + k + half], w);
        a[i + k] = snk_cadd(u, v);
        a[i + k + half] = snk_csub(u, v);
      }
    }
  }
}

static snk_cplx_t zeta_pow(int n, long long e) {
  double ang = SNK_PI * (double)(e % (2 * n)) / n;
  return snk_cplx(cos(ang), sin(ang));
}

/* Slot i sits at root zeta^(5^i); that root is zeta^(2t+1) with t = (5^i mod 2N - 1)/2 */
void snk_encode(const snk_ctx_t *ctx, const snk_cplx_t *z, double scale, int64_t *coeff) {
  int n = ctx->n;
  snk_cplx_t *v = (snk_cplx_t *)calloc(n, sizeof(snk_cplx_t));
  uint64_t e = 1;
  for (int i = 0; i < ctx->slots; i++) {
    int t = (int)((e - 1) / 2);
    int tc = (int)((2 * n - e - 1) / 2);
    v[t] = z[i];
    v[tc] = snk_cconj(z[i]);
    e = e * 5 % (2ull * n);
  }
  fft(v, n, -1);
  for (int k = 0; k < n; k++) {
    snk_cplx_t u = snk_cmul(snk_cscale(v[k], 1.0 / n), zeta_pow(n, 2 * n - k));
    coeff[k] = llround(u.re * scale);
  }
  free(v);
}

void snk_decode(const snk_ctx_t *ctx, const double *coeff, double scale, snk_cplx_t *z) {
  int n = ctx->n;
  snk_cplx_t *v = (snk_cplx_t *)calloc(n, sizeof(snk_cplx_t));
  for (int k = 0; k < n; k++) v[k] = snk_cscale(zeta_pow(n, k), coeff[k]);
  fft(v, n, +1);
  uint64_t e = 1;
  for (int i = 0; i < ctx->slots; i++) {
    z[i] = snk_cscale(v[(e - 1) / 2], 1.0 / scale);
    e = e * 5 % (2ull * n);
  }
  free(v);
}

void snk_pt_make(const snk_ctx_t *ctx, const int64_t *coeff, int level, int special,
                 uint64_t scale_q16, snk_pt_t *pt) {
  pt->level = level;
  pt->special = special;
  pt->scale = scale_q16;
  if (special) {
    snk_poly_ext(ctx, &pt->m, level);
  } else {
    snk_poly_q(ctx, &pt->m, level);
  }
  for (int li = 0; li < pt->m.nlimbs; li++) {
    int prime = pt->m.idx[li];
    uint64_t q = ctx->pr[prime].q;
    uint64_t *limb = snk_limb(ctx, &pt->m, li);
    for (int k = 0; k < ctx->n; k++) limb[k] = to_residue(coeff[k], q);
    snk_ntt_fwd(ctx, prime, limb);
  }
}

void snk_pt_encode(const snk_ctx_t *ctx, const snk_cplx_t *z, double scale,
                   uint64_t scale_q16, int level, int special, snk_pt_t *pt) {
  int64_t *coeff = (int64_t *)malloc(sizeof(int64_t) * ctx->n);
  snk_encode(ctx, z, scale, coeff);
  snk_pt_make(ctx, coeff, level, special, scale_q16, pt);
  free(coeff);
}

/* Test secret: ternary, held in coefficient form and on every prime in evaluation form */
void snk_secret_gen(const snk_ctx_t *ctx, snk_rng_t *rng, snk_secret_t *sk) {
  int idx[SNK_MAX_PRIMES];
  sk->coeff = (int8_t *)malloc(ctx->n);
  for (int k = 0; k < ctx->n; k++) sk->coeff[k] = (int8_t)rng_ternary(rng);
  for (int j = 0; j < ctx->nprimes; j++) idx[j] = j;
  snk_poly_alloc(ctx, &sk->eval, ctx->nprimes, idx);
  for (int j = 0; j < ctx->nprimes; j++) {
    uint64_t *limb = snk_limb(ctx, &sk->eval, j);
    for (int k = 0; k < ctx->n; k++) limb[k] = to_residue(sk->coeff[k], ctx->pr[j].q);
    snk_ntt_fwd(ctx, j, limb);
  }
}

void snk_secret_free(snk_secret_t *sk) {
  free(sk->coeff);
  snk_poly_free(&sk->eval);
}

static void error_poly(const snk_ctx_t *ctx, snk_rng_t *rng, snk_poly_t *p) {
  int *e = (int *)malloc(sizeof(int) * ctx->n);
  for (int k = 0; k < ctx->n; k++) e[k] = rng_error(rng);
  for (int li = 0; li < p->nlimbs; li++) {
    int prime = p->idx[li];
    uint64_t *limb = snk_limb(ctx, p, li);
    for (int k = 0; k < ctx->n; k++) limb[k] = to_residue(e[k], ctx->pr[prime].q);
    snk_ntt_fwd(ctx, prime, limb);
  }
  free(e);
}

/*
 * b_d = -a_d*s + e_d + P*G_d*t on every prime, G_d being 1 on digit d's Q primes, where t is
 * sigma_g(s) for a rotation key and s^2 for the relinearization key
 */
static void keygen(const snk_ctx_t *ctx, snk_rng_t *rng, const snk_secret_t *sk, uint32_t galois,
                   int relin, snk_key_t *key) {
  int n = ctx->n;
  int idx[SNK_MAX_PRIMES];
  uint64_t *rot = (uint64_t *)malloc(sizeof(uint64_t) * n);
  key->galois = galois;
  key->relin = relin;
  for (int j = 0; j < ctx->nprimes; j++) idx[j] = j;
  for (int d = 0; d < ctx->dnum; d++) {
    snk_poly_alloc(ctx, &key->a[d], ctx->nprimes, idx);
    snk_poly_alloc(ctx, &key->b[d], ctx->nprimes, idx);
    error_poly(ctx, rng, &key->b[d]);
    for (int j = 0; j < ctx->nprimes; j++) {
      const snk_prime_t *p = &ctx->pr[j];
      uint64_t *a = snk_limb(ctx, &key->a[d], j);
      uint64_t *b = snk_limb(ctx, &key->b[d], j);
      const uint64_t *s = snk_limb(ctx, &sk->eval, j);
      for (int k = 0; k < n; k++) {
        a[k] = rng_below(rng, p->q);
        b[k] = snk_submod(b[k], snk_mulmod(a[k], s[k], p), p->q);
      }
      int in_digit = j <= ctx->top && j / ctx->alpha == d;
      if (in_digit) {
        uint64_t pmod = snk_lconst(ctx, ctx->top, j, 1);
        if (relin) {
          for (int k = 0; k < n; k++) rot[k] = snk_mulmod(s[k], s[k], p);
        } else {
          snk_auto_eval(ctx, galois, s, rot);
        }
        for (int k = 0; k < n; k++) b[k] = snk_addmod(b[k], snk_mulmod(pmod, rot[k], p), p->q);
      }
    }
  }
  free(rot);
}

void snk_keygen(const snk_ctx_t *ctx, snk_rng_t *rng, const snk_secret_t *sk, uint32_t galois,
                snk_key_t *key) {
  keygen(ctx, rng, sk, galois, 0, key);
}

void snk_keygen_relin(const snk_ctx_t *ctx, snk_rng_t *rng, const snk_secret_t *sk,
                      snk_key_t *key) {
  keygen(ctx, rng, sk, 1, 1, key);
}

void snk_encrypt(const snk_ctx_t *ctx, snk_rng_t *rng, const snk_secret_t *sk, const snk_pt_t *pt,
                 snk_ct_t *ct) {
  int level = pt->level;
  snk_ct_alloc(ctx, ct, level);
  ct->scale = pt->scale;
  error_poly(ctx, rng, &ct->c[0]);
  for (int j = 0; j <= level; j++) {
    const snk_prime_t *p = &ctx->pr[j];
    uint64_t *c0 = snk_limb(ctx, &ct->c[0], j);
    uint64_t *c1 = snk_limb(ctx, &ct->c[1], j);
    const uint64_t *s = snk_limb(ctx, &sk->eval, j);
    const uint64_t *m = snk_limb(ctx, &pt->m, snk_limb_of(&pt->m, j));
    for (int k = 0; k < ctx->n; k++) {
      c1[k] = rng_below(rng, p->q);
      uint64_t v = snk_addmod(c0[k], m[k], p->q);
      c0[k] = snk_submod(v, snk_mulmod(c1[k], s[k], p), p->q);
    }
  }
}

/* The decrypted value is small, so its centred residue modulo q_0*q_1 is exact */
void snk_decrypt_coeff(const snk_ctx_t *ctx, const snk_secret_t *sk, const snk_ct_t *ct,
                       double *coeff) {
  int n = ctx->n;
  int limbs = ct->level >= 1 ? 2 : 1;
  uint64_t *v[2];
  for (int j = 0; j < limbs; j++) {
    const snk_prime_t *p = &ctx->pr[j];
    v[j] = (uint64_t *)malloc(sizeof(uint64_t) * n);
    const uint64_t *c0 = snk_limb(ctx, &ct->c[0], j);
    const uint64_t *c1 = snk_limb(ctx, &ct->c[1], j);
    const uint64_t *s = snk_limb(ctx, &sk->eval, j);
    for (int k = 0; k < n; k++) v[j][k] = snk_addmod(c0[k], snk_mulmod(c1[k], s[k], p), p->q);
    snk_ntt_inv(ctx, j, v[j]);
  }
  uint64_t q0 = ctx->pr[0].q;
  if (limbs == 1) {
    for (int k = 0; k < n; k++) {
      coeff[k] = v[0][k] > q0 / 2 ? -(double)(q0 - v[0][k]) : (double)v[0][k];
    }
    free(v[0]);
    return;
  }
  uint64_t q1 = ctx->pr[1].q;
  u128 big = (u128)q0 * q1;
  uint64_t q0inv = snk_invmod(q0 % q1, q1);
  for (int k = 0; k < n; k++) {
    uint64_t diff = snk_submod(v[1][k], v[0][k] % q1, q1);
    uint64_t t = (uint64_t)((u128)diff * q0inv % q1);
    u128 x = (u128)t * q0 + v[0][k];
    coeff[k] = x > big / 2 ? -(double)(big - x) : (double)x;
  }
  free(v[0]);
  free(v[1]);
}

void snk_decrypt(const snk_ctx_t *ctx, const snk_secret_t *sk, const snk_ct_t *ct,
                 snk_cplx_t *z) {
  double *coeff = (double *)malloc(sizeof(double) * ctx->n);
  snk_decrypt_coeff(ctx, sk, ct, coeff);
  snk_decode(ctx, coeff, exp2(snk_scale_value(ct->scale)), z);
  free(coeff);
}

/*
 * Decryption from up to three limbs, for a product before its rescale, whose coefficients
 * reach the scale 2^72 and no longer fit the two-limb form
 */
void snk_decrypt_wide(const snk_ctx_t *ctx, const snk_secret_t *sk, const snk_ct_t *ct,
                      snk_cplx_t *z) {
  int n = ctx->n;
  int limbs = ct->level + 1 < 3 ? ct->level + 1 : 3;
  uint64_t *v[3];
  for (int j = 0; j < limbs; j++) {
    const snk_prime_t *p = &ctx->pr[j];
    v[j] = (uint64_t *)malloc(sizeof(uint64_t) * n);
    const uint64_t *c0 = snk_limb(ctx, &ct->c[0], j);
    const uint64_t *c1 = snk_limb(ctx, &ct->c[1], j);
    const uint64_t *s = snk_limb(ctx, &sk->eval, j);
    for (int k = 0; k < n; k++) v[j][k] = snk_addmod(c0[k], snk_mulmod(c1[k], s[k], p), p->q);
    snk_ntt_inv(ctx, j, v[j]);
  }

  /* Garner: x = v_0 + q_0*(t_1 + q_1*t_2) */
  u128 modulus = 1;
  uint64_t inv[3] = {0, 0, 0};
  for (int j = 0; j < limbs; j++) {
    inv[j] = snk_invmod((uint64_t)(modulus % ctx->pr[j].q), ctx->pr[j].q);
    modulus *= ctx->pr[j].q;
  }
  double *coeff = (double *)calloc(n, sizeof(double));
  for (int k = 0; k < n; k++) {
    u128 x = v[0][k];
    u128 base = ctx->pr[0].q;
    for (int j = 1; j < limbs; j++) {
      uint64_t q = ctx->pr[j].q;
      uint64_t have = (uint64_t)(x % q);
      uint64_t t = (uint64_t)((u128)snk_submod(v[j][k], have, q) * inv[j] % q);
      x += base * t;
      base *= q;
    }
    coeff[k] = x > modulus / 2 ? -(double)(modulus - x) : (double)x;
  }
  snk_decode(ctx, coeff, exp2(snk_scale_value(ct->scale)), z);
  free(coeff);
  for (int j = 0; j < limbs; j++) free(v[j]);
}
