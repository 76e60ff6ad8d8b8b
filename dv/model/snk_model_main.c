/* Self-checks of the reference model and small command-line helpers */
#include "snk_model.h"
#include "snk_model_dpi.h"

#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

static int passed;
static int failed;

static void check(int ok, const char *what) {
  if (ok) {
    passed++;
  } else {
    failed++;
    printf("FAIL %s\n", what);
  }
}

static uint64_t rand_below(snk_rng_t *rng, uint64_t q) {
  return snk_rng_next(rng) % q;
}

static void check_primes(void) {
  uint64_t q[16];
  static const uint64_t first[3] = {68718428161ull, 68712923137ull, 68712005633ull};
  check(snk_primes(16, q) == 16, "sixteen primes found");
  int ok = 1;
  for (int i = 0; i < 16; i++) {
    ok &= q[i] > (1ull << 35) && q[i] < (1ull << 36) && (q[i] & 0x1FFFF) == 1;
    if (i) ok &= q[i] < q[i - 1];
  }
  check(ok, "primes in range, 1 mod 2^17, descending");
  check(q[0] == first[0] && q[1] == first[1] && q[2] == first[2], "first primes as specified");
  check(snk_is_prime(1000000007ull) && !snk_is_prime(1000000007ull * 3), "Miller-Rabin sanity");
  for (int log_n = 12; log_n <= 16; log_n++) {
    uint64_t psi = snk_find_psi(q[0], log_n);
    uint64_t two_n = 2ull << log_n;
    check(snk_powmod(psi, two_n, q[0]) == 1 && snk_powmod(psi, two_n / 2, q[0]) == q[0] - 1,
          "psi has order 2N");
  }
}

static void check_barrett(void) {
  snk_ctx_t ctx;
  snk_rng_t rng;
  snk_rng_seed(&rng, 1);
  snk_ctx_init(&ctx, 4, 3, 1, 1);
  int ok = 1;
  for (int j = 0; j < ctx.nprimes; j++) {
    const snk_prime_t *p = &ctx.pr[j];
    ok &= p->mu >> 36 == 1;
    for (int i = 0; i < 200000; i++) {
      uint64_t a = rand_below(&rng, p->q), b = rand_below(&rng, p->q);
      if (i < 4) {
        a = i & 1 ? p->q - 1 : 0;
        b = i & 2 ? p->q - 1 : 1;
      }
      u128 x = (u128)a * b;
      u128 t = ((x >> 35) * (u128)p->mu) >> 37;
      u128 r = x - t * p->q;
      ok &= r < 3 * (u128)p->q;
      ok &= snk_mulmod(a, b, p) == (uint64_t)(x % p->q);
    }
  }
  check(ok, "Barrett reduction matches and stays below 3q");
  snk_ctx_free(&ctx);
}

static void check_ntt(void) {
  snk_rng_t rng;
  snk_rng_seed(&rng, 2);
  for (int log_n = 2; log_n <= 6; log_n++) {
    snk_ctx_t ctx;
    snk_ctx_init(&ctx, log_n, 2, 1, 1);
    int n = ctx.n, ok = 1;
    uint64_t *a = (uint64_t*)malloc(8 * n), *b = (uint64_t*)malloc(8 * n);
    for (int j = 0; j < ctx.nprimes; j++) {
      const snk_prime_t *p = &ctx.pr[j];
      for (int i = 0; i < n; i++) a[i] = b[i] = rand_below(&rng, p->q);
      snk_ntt_fwd(&ctx, j, b);
      for (int k = 0; k < n; k++) {
        uint64_t e = 2ull * snk_brev(k, log_n) + 1;
        uint64_t acc = 0;
        for (int i = 0; i < n; i++) {
          acc = snk_addmod(acc, snk_mulmod(a[i], snk_powmod(p->psi, e * i, p->q), p), p->q);
        }
        ok &= acc == b[k];
      }
    }
    check(ok, "forward NTT equals the evaluation definition");
    free(a);
    free(b);
    snk_ctx_free(&ctx);
  }
  for (int log_n = 12; log_n <= 16; log_n += 2) {
    snk_ctx_t ctx;
    snk_ctx_init(&ctx, log_n, 1, 1, 1);
    int n = ctx.n, ok = 1;
    uint64_t *a = (uint64_t*)malloc(8 * n), *b = (uint64_t*)malloc(8 * n);
    for (int j = 0; j < ctx.nprimes; j++) {
      for (int i = 0; i < n; i++) a[i] = b[i] = rand_below(&rng, ctx.pr[j].q);
      snk_ntt_fwd(&ctx, j, b);
      snk_ntt_inv(&ctx, j, b);
      ok &= !memcmp(a, b, 8 * n);
    }
    check(ok, "NTT round trip");
    free(a);
    free(b);
    snk_ctx_free(&ctx);
  }
}

static void check_automorphism(void) {
  snk_rng_t rng;
  snk_rng_seed(&rng, 3);
  for (int log_n = 5; log_n <= 13; log_n += 4) {
    snk_ctx_t ctx;
    snk_ctx_init(&ctx, log_n, 1, 1, 1);
    int n = ctx.n, ok = 1;
    uint64_t *a = (uint64_t*)malloc(8 * n), *b = (uint64_t*)malloc(8 * n), *c = (uint64_t*)malloc(8 * n), *d = (uint64_t*)malloc(8 * n);
    uint32_t gs[5] = {snk_galois_rot(&ctx, 1), snk_galois_rot(&ctx, ctx.slots - 1),
                      snk_galois_rot(&ctx, 7), snk_galois_conj(&ctx), 1};
    for (int gi = 0; gi < 5; gi++) {
      const snk_prime_t *p = &ctx.pr[0];
      for (int i = 0; i < n; i++) a[i] = rand_below(&rng, p->q);
      snk_auto_coeff(&ctx, gs[gi], p->q, a, b);
      snk_ntt_fwd(&ctx, 0, b);
      memcpy(c, a, 8 * n);
      snk_ntt_fwd(&ctx, 0, c);
      snk_auto_eval(&ctx, gs[gi], c, d);
      ok &= !memcmp(b, d, 8 * n);
    }
    check(ok, "automorphism in evaluation form equals the coefficient definition");
    free(a);
    free(b);
    free(c);
    free(d);
    snk_ctx_free(&ctx);
  }
}

/* Centred conversion against exact integers for up to three sources */
static void check_bconv(void) {
  snk_ctx_t ctx;
  snk_rng_t rng;
  snk_rng_seed(&rng, 4);
  snk_ctx_init(&ctx, 6, 5, 2, 2);
  int n = ctx.n, ok = 1;
  for (int ns = 1; ns <= 3; ns++) {
    int src[3] = {0, 1, 2};
    uint64_t mult[3];
    uint64_t *x[3];
    for (int i = 0; i < ns; i++) {
      x[i] = (uint64_t*)malloc(8 * n);
      mult[i] = rand_below(&rng, ctx.pr[i].q - 1) + 1;
    }
    u128 m = 1;
    for (int i = 0; i < ns; i++) m *= ctx.pr[i].q;
    for (int k = 0; k < n; k++) {
      for (int i = 0; i < ns; i++) {
        x[i][k] = rand_below(&rng, ctx.pr[i].q);
        if (k == 0) x[i][k] = 0;
        if (k == 1) x[i][k] = ctx.pr[i].q - 1;
      }
    }
    uint64_t *y = (uint64_t*)malloc(8 * n);
    for (int t = 3; t < ctx.nprimes; t++) {
      uint64_t tq = ctx.pr[t].q;
      snk_bconv(&ctx, ns, src, (const uint64_t *const *)x, mult, t, y);
      for (int k = 0; k < n; k++) {
        /* sum of centred v_i * (M/s_i), reduced mod t, via signed 128-bit terms */
        __int128 acc = 0;
        for (int i = 0; i < ns; i++) {
          uint64_t s = ctx.pr[i].q;
          uint64_t v = (uint64_t)((u128)x[i][k] * mult[i] % s);
          __int128 cv = v > (s - 1) / 2 ? (__int128)v - (__int128)s : (__int128)v;
          __int128 hat = (__int128)(m / s);
          acc += (cv % (__int128)tq) * (hat % (__int128)tq) % (__int128)tq;
        }
        acc %= (__int128)tq;
        if (acc < 0) acc += tq;
        ok &= (uint64_t)acc == y[k];
      }
    }
    for (int i = 0; i < ns; i++) free(x[i]);
    free(y);
  }
  check(ok, "centred base conversion matches exact integers");
  snk_ctx_free(&ctx);
}

static void check_encoding(void) {
  snk_ctx_t ctx;
  snk_rng_t rng;
  snk_rng_seed(&rng, 5);
  snk_ctx_init(&ctx, 12, 1, 1, 1);
  int n = ctx.slots;
  snk_cplx_t *z = (snk_cplx_t *)malloc(sizeof(snk_cplx_t) * n);
  snk_cplx_t *back = (snk_cplx_t *)malloc(sizeof(snk_cplx_t) * n);
  int64_t *m = (int64_t*)malloc(8 * ctx.n);
  double *md = (double*)malloc(sizeof(double) * ctx.n);
  for (int i = 0; i < n; i++) {
    double re = snk_rng_uniform(&rng, -1, 1);
    z[i] = snk_cplx(re, snk_rng_uniform(&rng, -1, 1));
  }
  snk_encode(&ctx, z, exp2(36), m);
  for (int k = 0; k < ctx.n; k++) md[k] = (double)m[k];
  snk_decode(&ctx, md, exp2(36), back);
  double worst = 0;
  for (int i = 0; i < n; i++) {
    snk_cplx_t d = snk_csub(z[i], back[i]);
    worst = fmax(worst, hypot(d.re, d.im));
  }
  check(worst < 1e-9, "encode and decode round trip");

  /* m(zeta^(5^i)) = Delta*z_i checked directly on a few slots */
  double err = 0;
  for (int i = 0; i < 4; i++) {
    uint64_t e = snk_powmod(5, i, 2ull * ctx.n);
    snk_cplx_t acc = snk_cplx(0, 0);
    for (int k = 0; k < ctx.n; k++) {
      double ang = 3.14159265358979323846 * (double)((e * k) % (2ull * ctx.n)) / ctx.n;
      acc = snk_cadd(acc, snk_cplx(md[k] * cos(ang), md[k] * sin(ang)));
    }
    snk_cplx_t d = snk_csub(snk_cscale(acc, exp2(-36)), z[i]);
    err = fmax(err, hypot(d.re, d.im));
  }
  check(err < 1e-9, "slot i is the evaluation at zeta^(5^i)");
  free(z);
  free(back);
  free(m);
  free(md);
  snk_ctx_free(&ctx);
}

static uint64_t get_le(const uint8_t *p, int bytes) {
  uint64_t v = 0;
  for (int i = 0; i < bytes; i++) v |= (uint64_t)p[i] << (8 * i);
  return v;
}

/* Conversions through the context image, as the base converter reads it */
static void check_context_image(void) {
  snk_ctx_t ctx;
  snk_rng_t rng;
  snk_image_t im;
  snk_rng_seed(&rng, 6);
  snk_ctx_init(&ctx, 12, 6, 3, 3);
  snk_image_init(&im, 0x4000);
  uint64_t base = snk_image_context(&im, &ctx);
  const uint8_t *img = im.data + (base - im.base);
  int np = ctx.nprimes, n = ctx.n, ok = 1;
  ok &= img[0] == 12 && img[1] == 6 && img[2] == 3 && img[3] == 3 && img[4] == 3;
  for (int j = 0; j < np; j++) {
    const uint8_t *e = img + 64 + 64 * j;
    ok &= get_le(e, 8) == ctx.pr[j].q && get_le(e + 8, 8) == ctx.pr[j].mu;
    ok &= get_le(e + 16, 8) == ctx.pr[j].psi && get_le(e + 32, 8) == ctx.pr[j].n_inv;
  }
  size_t levels = 64 + (size_t)np * 64;
  size_t dir = levels + (((size_t)(ctx.top + 1) * np * 32 + 63) & ~(size_t)63);

  uint64_t *src[SNK_MAX_PRIMES];
  for (int j = 0; j < np; j++) {
    src[j] = (uint64_t *)malloc(8 * n);
    for (int k = 0; k < n; k++) src[j][k] = rand_below(&rng, ctx.pr[j].q);
  }
  uint64_t *want = (uint64_t *)malloc(8 * n);
  int tables = 0;
  for (int l = 0; l <= ctx.top; l++) {
    for (int kind = 0; kind < ctx.dnum + 2; kind++) {
      const uint8_t *e = img + dir + ((size_t)l * (ctx.dnum + 2) + kind) * 16;
      uint64_t addr = get_le(e, 8);
      uint64_t words = get_le(e + 8, 4);
      if (!addr) continue;
      tables++;
      ok &= words % 128 == 0 && addr % 64 == 0;
      uint64_t *w = (uint64_t *)malloc(8 * words);
      snk_unpack_coeffs(im.data + (addr - im.base), w, words);

      /* the source moduli come first, then one group per target in prime order */
      int ns = 0, sidx[SNK_MAX_PRIMES];
      if (kind < ctx.dnum) {
        for (int j = kind * ctx.alpha; j < (kind + 1) * ctx.alpha && j <= l; j++) sidx[ns++] = j;
      } else if (kind == ctx.dnum) {
        for (int i = 0; i < ctx.special; i++) sidx[ns++] = snk_special_index(&ctx, i);
      } else {
        sidx[ns++] = l;
      }
      for (int i = 0; i < ns; i++) ok &= w[i] == ctx.pr[sidx[i]].q;
      uint64_t mult[SNK_MAX_PRIMES];
      const uint64_t *in[SNK_MAX_PRIMES];
      for (int i = 0; i < ns; i++) {
        mult[i] = get_le(img + levels + ((size_t)l * np + sidx[i]) * 32, 8);
        if (kind == ctx.dnum + 1) mult[i] = 1;
        in[i] = src[sidx[i]];
      }
      size_t pos = ns;
      for (int t = 0; t < np && pos + ns + 1 <= words; t++) {
        int is_source = 0;
        for (int i = 0; i < ns; i++) is_source |= sidx[i] == t;
        int in_level = t <= l || t > ctx.top;
        if (kind == ctx.dnum) in_level = t <= l;
        if (kind == ctx.dnum + 1) in_level = t < l;
        if (is_source || !in_level) continue;
        const snk_prime_t *p = &ctx.pr[t];
        snk_bconv(&ctx, ns, sidx, in, mult, t, want);
        for (int k = 0; k < n; k += 97) {
          u128 acc = 0;
          uint64_t over = 0;
          for (int i = 0; i < ns; i++) {
            const snk_prime_t *s = &ctx.pr[sidx[i]];
            uint64_t v = snk_mulmod(in[i][k], mult[i], s);
            if (v > (s->q - 1) / 2) over++;
            acc += (u128)(v % p->q) * w[pos + 1 + i];
          }
          uint64_t y = (uint64_t)((acc + (u128)over * (p->q - w[pos])) % p->q);
          ok &= y == want[k];
        }
        pos += ns + 1;
      }
      free(w);
    }
  }
  int expected_tables = 2 * ctx.top + 1;
  for (int l = 0; l <= ctx.top; l++) expected_tables += (l + ctx.alpha) / ctx.alpha;
  ok &= tables == expected_tables;
  check(ok, "conversion tables and level constants in the context image");
  for (int j = 0; j < np; j++) free(src[j]);
  free(want);
  snk_image_free(&im);
  snk_ctx_free(&ctx);
}

/* ModUp commutes with the automorphism, which is what makes hoisting exact */
static void check_hoisting(void) {
  snk_ctx_t ctx;
  snk_rng_t rng;
  snk_rng_seed(&rng, 7);
  snk_ctx_init(&ctx, 12, 5, 3, 3);
  int n = ctx.n, level = 4, ok = 1;
  snk_poly_t c1, rc1, up[SNK_MAX_DNUM], uprot[SNK_MAX_DNUM];
  snk_poly_q(&ctx, &c1, level);
  snk_poly_q(&ctx, &rc1, level);
  uint32_t g = snk_galois_rot(&ctx, 3);
  for (int j = 0; j <= level; j++) {
    uint64_t *limb = snk_limb(&ctx, &c1, j);
    for (int k = 0; k < n; k++) limb[k] = rand_below(&rng, ctx.pr[j].q);
    snk_auto_eval(&ctx, g, limb, snk_limb(&ctx, &rc1, j));
  }
  snk_modup(&ctx, &c1, level, up);
  snk_modup(&ctx, &rc1, level, uprot);
  uint64_t *tmp = (uint64_t *)malloc(8 * n);
  int digits = (level + ctx.alpha) / ctx.alpha;
  for (int d = 0; d < digits; d++) {
    for (int li = 0; li < up[d].nlimbs; li++) {
      snk_auto_eval(&ctx, g, snk_limb(&ctx, &up[d], li), tmp);
      ok &= !memcmp(tmp, snk_limb(&ctx, &uprot[d], li), 8 * n);
    }
    snk_poly_free(&up[d]);
    snk_poly_free(&uprot[d]);
  }
  check(ok, "ModUp commutes with the automorphism");
  free(tmp);
  snk_poly_free(&c1);
  snk_poly_free(&rc1);
  snk_ctx_free(&ctx);
}

/* A DPI case that checks its expected output bit for bit and decrypts within the bound */
static int run_case(const char *what, int seed, const char *const *names, const long long *values,
                    int count, double bound, int want_status) {
  int h = snk_model_new(seed);
  for (int i = 0; i < count; i++) {
    if (snk_model_set(h, names[i], values[i])) {
      check(0, what);
      snk_model_free(h);
      return -1;
    }
  }
  if (snk_model_build(h)) {
    check(0, what);
    snk_model_free(h);
    return -1;
  }
  int status = snk_model_expect_status(h);
  if (status != want_status) {
    printf("%s: status %d, expected %d\n", what, status, want_status);
    check(0, what);
    snk_model_free(h);
    return -1;
  }
  if (status != 0) {
    check(1, what);
    snk_model_free(h);
    return 0;
  }
  int ok = 1;
  uint32_t beat[16];
  for (int o = 0; o < snk_model_outputs(h); o++) {
    for (long long off = 0; off < snk_model_output_size(h); off += 64) {
      snk_model_expect_beat(h, o, off, beat);
      snk_model_actual_beat(h, o, off, beat);
    }
    ok &= snk_model_compare(h, o) == 0;
    double mean = snk_model_decode_error(h, o, 0);
    double worst = snk_model_decode_error(h, o, 1);
    printf("%-44s out %d  mean %.3e (2^%.1f)  max %.3e (2^%.1f)\n", what, o, mean, log2(mean),
           worst, log2(worst));
    ok &= mean >= 0 && worst >= 0 && worst < bound;

    /* a corrupted coefficient is found */
    uint32_t fault[16] = {0xFFFFFFFFu};
    snk_model_actual_beat(h, o, 128, fault);
    ok &= snk_model_compare(h, o) > 0 && snk_model_mismatch(h, 0) == 0;
  }
  check(ok, what);
  snk_model_free(h);
  return ok ? 0 : -1;
}

#define CASE(what, seed, bound, status, ...)                                             \
  do {                                                                                   \
    const char *names_[] = {__VA_ARGS__};                                                \
    run_case(what, seed, names_, values_, (int)(sizeof(names_) / sizeof(names_[0])),     \
             bound, status);                                                             \
  } while (0)

static void check_rotations(void) {
  char what[96];
  for (int dnum = 1; dnum <= 4; dnum++) {
    for (int level = 2; level <= 4; level += 2) {
      long long rots[5] = {1, 2047, 0, 37, -1};
      for (int i = 0; i < 5; i++) {
        int conj = i == 4;
        /* k = alpha, the smallest special basis the engine supports */
        long long values_[] = {2, 12, 4, (5 + dnum - 1) / dnum, dnum, level, 1, 1, 1,
                               conj ? 0 : rots[i], conj};
        if (conj) {
          snprintf(what, sizeof(what), "conjugation dnum %d level %d", dnum, level);
        } else {
          snprintf(what, sizeof(what), "rotation %lld dnum %d level %d", rots[i], dnum, level);
        }
        CASE(what, 10 + dnum, 1e-5, 0, "op", "log_n", "top", "special", "dnum", "level", "rotations",
             "outputs", "unit_weights", "rot0", "conj0");
      }
    }
  }
}

static void check_rotsums(void) {
  {
    long long values_[] = {2, 12, 5, 3, 3, 5, 4, 2, 1, 0, 5, 2047, 100};
    CASE("rotation sum R 4 O 2 (weights before ModDown)", 20, 1e-4, 0, "op", "log_n", "top",
         "special", "dnum", "level", "rotations", "outputs", "rescale", "rot0", "rot1", "rot2",
         "rot3");
  }
  {
    long long values_[] = {2, 12, 5, 3, 3, 4, 2, 5, 1, 0, 3};
    CASE("rotation sum R 2 O 5 (weights after ModDown)", 21, 1e-4, 0, "op", "log_n", "top",
         "special", "dnum", "level", "rotations", "outputs", "rescale", "rot0", "rot1");
  }
  {
    long long values_[] = {2, 12, 31, 9, 4, 3, 1, 1, 2047, 0, 1};
    CASE("rotation sum N 2^12 with 32 limbs", 24, 1e-5, 0, "op", "log_n", "top", "special",
         "dnum", "rotations", "outputs", "rot0", "rot1", "rot2", "rescale");
  }
  {
    long long values_[] = {2, 12, 3, 2, 2, 0, 2, 1, 1};
    CASE("rotation sum rescale at level 0", 22, 1, 4, "op", "log_n", "top", "special", "dnum",
         "level", "rotations", "outputs", "rescale");
  }
  {
    long long values_[] = {2, 12, 3, 2, 2, 2, 1, 1};
    CASE("rotation sum key directory fault", 23, 1, 5, "op", "log_n", "top", "special", "dnum",
         "rotations", "outputs", "bad_keydir");
  }
}

static void check_convs(void) {
  {
    long long values_[] = {1, 12, 5, 3, 3, 4, 4, 4, 8, 1, 3, 2, 0};
    CASE("conv 4x4x4 to 2x2x8 k3 s2", 30, 1e-4, 0, "op", "log_n", "top", "special", "dnum",
         "height", "width", "channels_in", "channels_out", "gap", "kernel", "stride", "depthwise");
  }
  {
    long long values_[] = {1, 12, 5, 6, 1, 8, 8, 16, 16, 2, 3, 1, 0};
    CASE("conv 8x8x16 gap 2 to 8x8x16 k3 s1", 31, 1e-4, 0, "op", "log_n", "top", "special",
         "dnum", "height", "width", "channels_in", "channels_out", "gap", "kernel", "stride",
         "depthwise");
  }
  {
    /* Eight groups before ModDown with three digits need a key ring of 14 entries, so the
       kernel call streams */
    long long values_[] = {1, 12, 5, 3, 3, 8, 8, 16, 16, 2, 3, 1, 0};
    CASE("conv 8x8x16 gap 2 k3 s1 in three digits", 31, 1e-4, 0, "op", "log_n", "top",
         "special", "dnum", "height", "width", "channels_in", "channels_out", "gap", "kernel",
         "stride", "depthwise");
  }
  {
    long long values_[] = {1, 12, 5, 3, 3, 8, 8, 4, 16, 2, 5, 2, 0};
    CASE("conv 8x8x4 gap 2 to 4x4x16 k5 s2", 32, 1e-4, 0, "op", "log_n", "top", "special", "dnum",
         "height", "width", "channels_in", "channels_out", "gap", "kernel", "stride", "depthwise");
  }
  {
    long long values_[] = {1, 12, 5, 3, 3, 8, 8, 8, 8, 1, 3, 1, 1};
    CASE("depthwise 8x8x8 k3 s1", 33, 1e-4, 0, "op", "log_n", "top", "special", "dnum", "height",
         "width", "channels_in", "channels_out", "gap", "kernel", "stride", "depthwise");
  }
  {
    long long values_[] = {1, 12, 5, 3, 3, 8, 8, 16, 16, 2, 3, 2, 1};
    CASE("depthwise 8x8x16 gap 2 k3 s2", 34, 1e-4, 0, "op", "log_n", "top", "special", "dnum",
         "height", "width", "channels_in", "channels_out", "gap", "kernel", "stride", "depthwise");
  }
  {
    long long values_[] = {1, 12, 5, 3, 3, 4, 4, 8, 2, 1, 1, 1, 0};
    CASE("conv 4x4x8 to 4x4x2 k1 s1", 35, 1e-4, 0, "op", "log_n", "top", "special", "dnum",
         "height", "width", "channels_in", "channels_out", "gap", "kernel", "stride", "depthwise");
  }
  {
    long long values_[] = {1, 12, 5, 3, 3, 1};
    CASE("conv at level 1", 36, 1, 4, "op", "log_n", "top", "special", "dnum", "level");
  }
  {
    long long values_[] = {1, 12, 5, 3, 3, 7};
    CASE("conv key directory fault", 37, 1, 5, "op", "log_n", "top", "special", "dnum",
         "bad_keydir");
  }
}

/* Code that a case would end with, from its parameters alone */
static int predict_case(const char *const *names, const long long *values, int count) {
  int h = snk_model_new(1);
  for (int i = 0; i < count; i++) snk_model_set(h, names[i], values[i]);
  int code = snk_model_predict(h);
  snk_model_free(h);
  return code;
}

#define PREDICT(what, status, ...)                                                        \
  do {                                                                                   \
    const char *names_[] = {__VA_ARGS__};                                                \
    check(predict_case(names_, values_, (int)(sizeof(names_) / sizeof(names_[0]))) ==    \
              (status),                                                                  \
          what);                                                                         \
  } while (0)

/* The worked examples of the interface specification, section "Capacity" */
static void check_capacity(void) {
  snk_ctx_t ctx;
  snk_plan_t plan;
  snk_build_t full = {64, 64, 512};
  snk_build_t reduced = {8, 8, 4096};
  snk_call_t wide = {31, 3, 2, 0, 1, 1, 0, 0, 0};
  snk_call_t small = {4, 4, 2, 0, 0, 1, 0, 0, 0};
  int status;

  snk_ctx_init(&ctx, 12, 31, 12, 3);
  status = snk_capacity_call(&full, &ctx, &wide, 0, &plan);
  check(status == SNK_OK && plan.slots == 512 && plan.bank_slots == 8 && plan.resident == 329 &&
            plan.workspace == 0,
        "capacity: 32 limbs on the full build run resident in 329 of 512 slots");
  status = snk_capacity_call(&reduced, &ctx, &wide, 1ll << 40, &plan);
  check(status == SNK_OK && plan.slots == 64 && plan.resident == 329 && plan.spilled == 257 &&
            plan.spilled_outputs == 129 && plan.placement == SNK_PLACE_STREAMED,
        "capacity: 32 limbs on the reduced build take 329, 257 and 129 slots and stream");
  snk_ctx_free(&ctx);

  snk_ctx_init(&ctx, 12, 4, 3, 2);
  status = snk_capacity_call(&reduced, &ctx, &small, 313344, &plan);
  check(status == SNK_OK && plan.resident == 65 && plan.spilled == 54 && plan.workspace == 313344,
        "capacity: 5 limbs on the reduced build spill 17 limbs into 313,344 bytes");
  status = snk_capacity_call(&reduced, &ctx, &small, 313344 - 64, &plan);
  check(status == SNK_ERR_CAPACITY, "capacity: one beat less of workspace fails");
  small.keyed = 0;
  status = snk_capacity_call(&reduced, &ctx, &small, 1ll << 40, &plan);
  check(status == SNK_OK && plan.spilled == 0 && plan.placement == SNK_PLACE_STREAMED,
        "capacity: a call with no key does not spill and streams");
  snk_ctx_free(&ctx);

  /* The same through the test cases, with the build's parameters */
  {
    long long values_[] = {2, 12, 31, 12, 3, 3, 2, 1, 8, 8, 4096, 12, 32};
    CASE("capacity: 32 limbs on the reduced build", 40, 1e-4, 0, "op", "log_n", "top",
         "special", "dnum", "rotations", "outputs", "rescale", "lanes", "banks", "bank_rows",
         "max_log_n", "max_limbs");
  }
  {
    long long values_[] = {2, 12, 4, 3, 2, 4, 2, 8, 8, 4096, 12, -3};
    CASE("capacity: 5 limbs spilled with a beat too little workspace", 41, 1, SNK_ERR_CAPACITY,
         "op", "log_n", "top", "special", "dnum", "rotations", "outputs", "lanes", "banks",
         "bank_rows", "max_log_n", "ws_size");
  }
  {
    long long values_[] = {2, 12, 4, 3, 2, 4, 2, 8, 8, 4096, 12, -2};
    CASE("capacity: 5 limbs spilled with exactly the workspace", 41, 1e-4, SNK_OK, "op", "log_n",
         "top", "special", "dnum", "rotations", "outputs", "lanes", "banks", "bank_rows",
         "max_log_n", "ws_size");
    PREDICT("prediction: 5 limbs spilled", SNK_OK, "op", "log_n", "top", "special", "dnum",
            "rotations", "outputs", "lanes", "banks", "bank_rows", "max_log_n", "ws_size");
  }
  {
    long long values_[] = {2, 12, 31, 12, 3, 3, 2, 1, 8, 8, 4096, 12, 32};
    PREDICT("prediction: 32 limbs on the reduced build", SNK_OK, "op", "log_n", "top",
            "special", "dnum", "rotations", "outputs", "rescale", "lanes", "banks", "bank_rows",
            "max_log_n", "max_limbs");
  }
  {
    long long values_[] = {1, 12, 5, 3, 3, 8, 8, 16, 16, 2, 3, 1, 0};
    PREDICT("prediction: eight groups in three digits", SNK_OK, "op", "log_n", "top",
            "special", "dnum", "height", "width", "channels_in", "channels_out", "gap", "kernel",
            "stride", "depthwise");
  }
  {
    long long values_[] = {1, 12, 5, 3, 3, 1};
    PREDICT("prediction: conv at level 1", SNK_ERR_LEVEL, "op", "log_n", "top", "special", "dnum",
            "level");
  }
  {
    long long values_[] = {1, 12, 3, 2, 2, 4, 4, 4, 8, 2, 3, 2, 0};
    PREDICT("prediction: gap 2 over 4 channels fits", SNK_OK, "op", "log_n", "top", "special",
            "dnum", "height", "width", "channels_in", "channels_out", "gap", "kernel", "stride",
            "depthwise");
  }
  {
    long long values_[] = {1, 12, 3, 2, 2, 4, 4, 2, 8, 2, 3, 2, 0};
    PREDICT("prediction: gap 2 over 2 channels is DESC", SNK_ERR_DESC, "op", "log_n", "top",
            "special", "dnum", "height", "width", "channels_in", "channels_out", "gap", "kernel",
            "stride", "depthwise");
    CASE("DESC: gap 2 over 2 channels", 42, 1, SNK_ERR_DESC, "op", "log_n", "top", "special",
         "dnum", "height", "width", "channels_in", "channels_out", "gap", "kernel", "stride",
         "depthwise");
  }
}

/* Streamed placement: the figures of the interface and microarchitecture documents */

/* The capacity rule reads only N, k, dnum and alpha of a context, so no tables are made */
static snk_ctx_t plan_ctx(int log_n, int top, int special, int dnum) {
  snk_ctx_t ctx;
  memset(&ctx, 0, sizeof(ctx));
  ctx.log_n = log_n;
  ctx.n = 1 << log_n;
  ctx.slots = ctx.n / 2;
  ctx.top = top;
  ctx.special = special;
  ctx.dnum = dnum;
  ctx.alpha = (top + dnum) / dnum;
  ctx.nprimes = top + 1 + special;
  return ctx;
}

static snk_plan_t plan_call(const snk_build_t *build, const snk_ctx_t *ctx, int level, int rotations,
                            int outputs, int unit, int rescale, int keyed, int meets,
                            int elsewhere, long long ws, int *code) {
  snk_call_t call = {level, rotations, outputs, unit, rescale, keyed, meets, elsewhere, 0};
  snk_plan_t plan;
  *code = snk_capacity_call(build, ctx, &call, ws, &plan);
  return plan;
}

static int streamed_is(const snk_plan_t *p, int first, int base, int slots, int j_max, int groups,
                       int j, int targets, int buffers, int copies, long long limbs) {
  return p->placement == SNK_PLACE_STREAMED && (first < 0 || p->streamed_first == first) &&
         (base < 0 || p->streamed_base == base) && (slots < 0 || p->streamed == slots) &&
         p->j_max == j_max && p->groups == groups && p->group_size == j &&
         (targets < 0 || p->moddown_targets == targets) &&
         (buffers < 0 || p->digit_buffers == buffers) && p->copies == copies &&
         p->limbs == limbs;
}

/* Code of a case at a given ws_size, from its parameters alone */
static int predict_streamed(const char *const *names, const long long *values, int count,
                            long long ws) {
  int h = snk_model_new(1);
  for (int i = 0; i < count; i++) snk_model_set(h, names[i], values[i]);
  snk_model_set(h, "ws_size", ws);
  int code = snk_model_predict(h);
  snk_model_free(h);
  return code;
}

/* Runs with exactly the workspace, ends with CAPACITY one beat short */
#define PREDICT_NEED(what, need, ...)                                                      \
  do {                                                                                    \
    const char *names_[] = {__VA_ARGS__};                                                 \
    int count_ = (int)(sizeof(names_) / sizeof(names_[0]));                               \
    check(predict_streamed(names_, values_, count_, need) == SNK_OK &&                     \
              predict_streamed(names_, values_, count_, (need) - 64) == SNK_ERR_CAPACITY, \
          what);                                                                          \
  } while (0)

/*
 * Largest streamed placement at J = 1 over every call within the ranges: n and L + 1 to 32,
 * k to 32 with L + 1 + k to 64, dnum 1 to 4, weights before or after ModDown or units, and
 * with and without keys and RESCALE
 */
static int largest_first(const snk_build_t *build, int log_n) {
  int largest = 0;
  for (int limbs = 1; limbs <= 32; limbs++) {
    for (int dnum = 1; dnum <= 4; dnum++) {
      for (int special = 1; special <= 32 && limbs + special <= 64; special++) {
        snk_ctx_t ctx = plan_ctx(log_n, limbs - 1, special, dnum);
        for (int n = 1; n <= limbs; n++) {
          for (int shape = 0; shape < 24; shape++) {
            int after = shape % 3 == 1;
            int unit = shape % 3 == 2;
            int rescale = (shape / 3) % 2;
            int keyed = (shape / 6) % 2;
            int outputs = after ? 2 : 1;
            if (shape / 12 && !after) outputs = 2;
            int rotations = after ? 1 : 2;
            snk_call_t call = {n - 1, rotations, outputs, unit, rescale, keyed, 0, 0, 0};
            int slots = snk_streamed_slots(build, &ctx, &call, 1);
            if (slots > largest) largest = slots;
          }
        }
      }
    }
  }
  return largest;
}

static void check_streamed(void) {
  snk_build_t full = {64, 64, 512};
  snk_build_t reduced = {8, 8, 4096};
  snk_ctx_t ctx;
  snk_plan_t p;
  int code;
  long long big = 1ll << 40;

  /* Few limbs at 2^16: 9 limbs of 294,912 bytes */
  ctx = plan_ctx(16, 2, 3, 1);
  p = plan_call(&full, &ctx, 2, 1, 1, 0, 0, 1, 0, 0, 2654208, &code);
  check(code == SNK_OK && p.resident == 39 && p.spilled == 34 &&
            streamed_is(&p, 18, 18, 23, 1, 1, 1, 3, 2, 0, 9) && p.workspace == 2654208,
        "streamed: few limbs at 2^16 take 39, 34 and 18 slots, 23 with the extras, 9 limbs");
  p = plan_call(&full, &ctx, 2, 1, 1, 0, 0, 1, 0, 0, 2654208 - 64, &code);
  check(code == SNK_ERR_CAPACITY, "streamed: few limbs at 2^16 with a beat less workspace");

  /* The same call on 32 limbs, and the two forms of the budget */
  ctx = plan_ctx(16, 31, 12, 3);
  p = plan_call(&full, &ctx, 31, 8, 1, 0, 0, 1, 0, 0, big, &code);
  check(code == SNK_OK && streamed_is(&p, 20, 20, 31, 1, 1, 1, 5, 2, 0, 56),
        "streamed: 32 limbs at 2^16, dnum 3, R = 8 take 31 slots with T_d 5 and 56 limbs");
  ctx = plan_ctx(16, 31, 12, 4);
  p = plan_call(&full, &ctx, 31, 8, 1, 0, 1, 1, 0, 0, big, &code);
  check(code == SNK_OK && streamed_is(&p, 24, 24, 32, 1, 1, 1, 3, 2, 0, 32 + 24 + 64),
        "streamed: budget at 2^16, dnum 4 with RESCALE takes 24 slots, 32 with the extras");

  /* The calls of the 32x32x32 layer at 2^16 */
  ctx = plan_ctx(16, 31, 12, 3);
  p = plan_call(&full, &ctx, 31, 9, 32, 0, 0, 1, 0, 0, big, &code);
  check(code == SNK_OK && p.resident == 392 && p.spilled == 155 &&
            streamed_is(&p, -1, 26, 32, 4, 3, 3, 2, 1, 0, 2252),
        "streamed: kernel call of 32 outputs in three groups of rotations, 2,252 limbs");
  p = plan_call(&full, &ctx, 31, 2, 1, 1, 0, 1, 0, 0, big, &code);
  check(code == SNK_OK && p.resident == 150 && p.spilled == 115 &&
            streamed_is(&p, 18, 18, 31, 1, 1, 1, -1, 2, 0, 56),
        "streamed: channel sum, 31 slots and 56 limbs");
  p = plan_call(&full, &ctx, 31, 2, 1, 1, 1, 1, 0, 0, big, &code);
  check(code == SNK_OK && p.resident == 215 && p.spilled == 180 && p.spilled_outputs == 117 &&
            streamed_is(&p, -1, -1, 31, 1, 1, 1, -1, 2, 0, 120),
        "streamed: last channel sum with RESCALE, 31 slots and 120 limbs");
  p = plan_call(&full, &ctx, 30, 1, 1, 0, 0, 0, 0, 0, big, &code);
  check(code == SNK_OK && p.resident == 153 && p.spilled == 0 &&
            streamed_is(&p, 12, 12, 12, 1, 1, 1, 0, 0, 0, 0) && p.workspace == 0,
        "streamed: placement by rotation 0 takes 12 slots and no workspace");
  p = plan_call(&full, &ctx, 30, 1, 1, 0, 0, 1, 0, 0, big, &code);
  check(code == SNK_OK && p.resident == 153 && p.spilled == 119 &&
            streamed_is(&p, -1, -1, 31, 1, 1, 1, -1, 2, 0, 55),
        "streamed: keyed placement at n = 31, 31 slots and 55 limbs");
  p = plan_call(&full, &ctx, 30, 1, 1, 1, 1, 0, 0, 0, big, &code);
  check(code == SNK_OK && p.resident == 210 && p.spilled == 0 &&
            streamed_is(&p, 12, 12, 12, 1, 1, 1, 0, 0, 0, 62),
        "streamed: final rescale takes 12 slots and 62 limbs");
  {
    long long values_[] = {1, 16, 31, 12, 3, 32, 32, 32, 32, 1, 3, 1, 0};
    PREDICT_NEED("streamed: the 32x32x32 layer at 2^16 needs 1,343,621,376 bytes",
                 1343621376ll, "op", "log_n", "top", "special", "dnum", "height", "width",
                 "channels_in", "channels_out", "gap", "kernel", "stride", "depthwise");
  }

  /* Outputs over the input at 2^16 */
  ctx = plan_ctx(16, 31, 12, 3);
  p = plan_call(&full, &ctx, 31, 8, 8, 0, 0, 1, 1, 0, big, &code);
  check(code == SNK_OK && streamed_is(&p, -1, 29, 29, 3, 3, 3, 1, 1, 1, 268) &&
            p.workspace == 79036416,
        "streamed: O = 8 on the input in three groups copies it, 268 limbs");
  p = plan_call(&full, &ctx, 31, 8, 2, 0, 0, 1, 1, 0, big, &code);
  check(code == SNK_OK && streamed_is(&p, -1, 24, 31, 2, 1, 2, 2, 2, 0, 80),
        "streamed: O = 2 at the input's address in one group makes no copy, 80 limbs");
  p = plan_call(&full, &ctx, 31, 8, 2, 0, 0, 1, 1, 1, big, &code);
  check(code == SNK_OK && streamed_is(&p, -1, 24, 31, 2, 1, 2, 2, 2, 1, 144),
        "streamed: O = 2 meeting the input elsewhere copies it");
  p = plan_call(&full, &ctx, 31, 8, 8, 0, 1, 1, 1, 1, big, &code);
  check(code == SNK_OK && streamed_is(&p, -1, 31, 31, 3, 3, 3, 1, 1, 0, 716) &&
            p.workspace == 211156992,
        "streamed: O = 8 with RESCALE over the input makes no copy, 716 limbs");
  p = plan_call(&full, &ctx, 31, 9, 32, 0, 0, 1, 1, 0, big, &code);
  check(code == SNK_OK && p.groups == 3 && p.copies == 0 && p.limbs == 2252,
        "streamed: R = 9, O = 32 with output 0 on the input makes no copy");
  {
    long long values_[] = {2, 16, 31, 12, 3, 8, 8, 0, 1, 2, 3, 4, 5, 6, 7, 8};
    PREDICT_NEED("streamed: ROTSUM of 8 outputs over its input needs 79,036,416 bytes",
                 79036416ll, "op", "log_n", "top", "special", "dnum", "rotations", "outputs",
                 "out_shift", "rot0", "rot1", "rot2", "rot3", "rot4", "rot5", "rot6", "rot7");
  }
  {
    long long values_[] = {2, 16, 31, 12, 3, 8, 2, 0, 1, 2, 3, 4, 5, 6, 7, 8};
    PREDICT_NEED("streamed: ROTSUM of 2 outputs from its input needs 80 limbs", 80ll * 294912,
                 "op", "log_n", "top", "special", "dnum", "rotations", "outputs", "out_shift",
                 "rot0", "rot1", "rot2", "rot3", "rot4", "rot5", "rot6", "rot7");
  }
  {
    long long values_[] = {2, 16, 31, 12, 3, 8, 8, 1, 0, 1, 2, 3, 4, 5, 6, 7, 8};
    PREDICT_NEED("streamed: ROTSUM of 8 outputs with RESCALE needs 211,156,992 bytes",
                 211156992ll, "op", "log_n", "top", "special", "dnum", "rotations", "outputs",
                 "rescale", "out_shift", "rot0", "rot1", "rot2", "rot3", "rot4", "rot5", "rot6",
                 "rot7");
  }

  /* Reduced build at 2^12: the first example, and weights after ModDown in two groups */
  ctx = plan_ctx(12, 31, 12, 3);
  p = plan_call(&reduced, &ctx, 31, 3, 2, 0, 1, 1, 0, 0, big, &code);
  check(code == SNK_OK && p.resident == 329 && p.spilled == 257 && p.spilled_outputs == 129 &&
            streamed_is(&p, 41, 49, -1, 2, 1, 2, -1, -1, 0, 208) && p.workspace == 3833856,
        "streamed: reduced ROTSUM on 32 limbs takes 41 and 49 slots, H = 1, 208 limbs");
  ctx = plan_ctx(12, 31, 20, 4);
  p = plan_call(&reduced, &ctx, 31, 8, 9, 0, 0, 1, 0, 0, big, &code);
  check(code == SNK_OK && streamed_is(&p, 49, 57, -1, 4, 2, 4, -1, -1, 0, 944) &&
            p.workspace == 17399808,
        "streamed: weights after ModDown, J_max 4, two groups of 4, 944 limbs");
  {
    long long values_[] = {2, 12, 31, 12, 3, 3, 2, 1, 8, 8, 4096, 12, 1, 2, 3};
    PREDICT_NEED("streamed: reduced ROTSUM on 32 limbs needs 3,833,856 bytes", 3833856ll, "op",
                 "log_n", "top", "special", "dnum", "rotations", "outputs", "rescale", "lanes",
                 "banks", "bank_rows", "max_log_n", "rot0", "rot1", "rot2");
  }

  /* A key ring over 12 entries now streams: R = O = 9 on two digits */
  ctx = plan_ctx(12, 4, 3, 2);
  p = plan_call(&full, &ctx, 4, 9, 9, 0, 0, 1, 0, 0, big, &code);
  check(code == SNK_OK && p.placement == SNK_PLACE_STREAMED && p.resident == 0 && p.spilled == 0 &&
            p.j_max == 8 && p.groups == 2 && p.group_size == 5,
        "streamed: F = 13 skips resident and spilled and runs in two groups");

  /* A layer with m or G above 64 ends with CAPACITY before its first call */
  {
    long long values_[] = {1, 12, 3, 2, 2, 2, 2, 1, 128, 1, 1, 1, 0};
    PREDICT("streamed: m = 128 ends with CAPACITY", SNK_ERR_CAPACITY, "op", "log_n", "top",
            "special", "dnum", "height", "width", "channels_in", "channels_out", "gap", "kernel",
            "stride", "depthwise");
  }
  {
    long long values_[] = {1, 12, 3, 2, 2, 8, 8, 32, 128, 1, 1, 2, 0};
    PREDICT("streamed: G = 128 ends with CAPACITY", SNK_ERR_CAPACITY, "op", "log_n", "top",
            "special", "dnum", "height", "width", "channels_in", "channels_out", "gap", "kernel",
            "stride", "depthwise");
  }

  /* Largest placement at J = 1 of every call within the ranges */
  {
    static const int expect[6] = {49, 41, 27, 25, 24, 49};
    int ok = 1;
    for (int i = 0; i < 6; i++) {
      int got = largest_first(i < 5 ? &full : &reduced, i < 5 ? 12 + i : 12);
      if (got != expect[i]) {
        printf("largest streamed placement at J = 1, %s 2^%d: %d, expected %d\n",
               i < 5 ? "full" : "reduced", i < 5 ? 12 + i : 12, got, expect[i]);
        ok = 0;
      }
    }
    check(ok, "streamed: largest placement at J = 1 on each build and N");
  }
}

/* A case that reads an earlier case's output shares its context and starts at its level */
static void check_chain(void) {
  const char *names[] = {"op", "top", "special", "dnum", "rotations", "outputs", "rescale"};
  long long first_values[] = {2, 4, 3, 2, 2, 1, 1};
  int first = snk_model_new(50);
  for (int i = 0; i < 7; i++) snk_model_set(first, names[i], first_values[i]);
  int built = snk_model_build(first) == 0;
  int second = snk_model_new(51);
  snk_model_set(second, "after", first);
  snk_model_set(second, "height", 4);
  snk_model_set(second, "width", 4);
  built &= snk_model_build(second) == 0;
  check(built && snk_model_expect_status(first) == SNK_OK &&
            snk_model_expect_status(second) == SNK_OK &&
            snk_model_addr(second, "ct_in") == snk_model_addr(first, "ct_out") &&
            snk_model_addr(second, "ctx") == snk_model_addr(first, "ctx") &&
            snk_model_expect_level(first) == 3 && snk_model_expect_level(second) == 1,
        "chain: a layer reads a rotation sum's output at level 3");
  snk_model_free(second);
  snk_model_free(first);
}

/* A key directory or key header fault against the other codes of the case */
static int keydir_code(const char *const *names, const long long *values, int count, int entry,
                       int *entries) {
  int h = snk_model_new(60);
  for (int i = 0; i < count; i++) snk_model_set(h, names[i], values[i]);
  int code = snk_model_build(h) == 0 ? snk_model_expect_keydir(h, entry) : -2;
  *entries = snk_model_keydir_entries(h);
  snk_model_free(h);
  return code;
}

static void check_keydir_order(void) {
  int entries;
  {
    const char *names[] = {"op", "log_n", "top", "special", "dnum", "rotations", "outputs"};
    long long values[] = {2, 12, 3, 2, 2, 3, 1};
    check(keydir_code(names, values, 7, 2, &entries) == SNK_ERR_KEYDIR && entries == 3,
          "keydir fault: a rotation sum that runs ends with KEYDIR");
    check(keydir_code(names, values, 7, 3, &entries) == -1,
          "keydir fault: an entry past the directory is refused");
  }
  {
    /* The call's own key checks come before its CAPACITY */
    const char *names[] = {"op",    "log_n", "top",       "special",   "dnum",    "rotations",
                           "outputs", "lanes", "banks", "bank_rows", "max_log_n", "ws_size"};
    long long values[] = {2, 12, 4, 3, 2, 4, 2, 8, 8, 4096, 12, -3};
    check(keydir_code(names, values, 12, 3, &entries) == SNK_ERR_KEYDIR,
          "keydir fault: KEYDIR before the same call's CAPACITY");
  }
  {
    /* A layer without its own workspace ends before its first call */
    const char *names[] = {"op", "log_n", "top", "special", "dnum", "ws_size"};
    long long values[] = {1, 12, 5, 3, 3, 0};
    check(keydir_code(names, values, 6, 0, &entries) == SNK_ERR_CAPACITY && entries > 0,
          "keydir fault: CAPACITY of the layer's workspace comes first");
  }
  {
    const char *names[] = {"op", "log_n", "top", "special", "dnum", "level"};
    long long values[] = {1, 12, 5, 3, 3, 1};
    check(keydir_code(names, values, 6, 0, &entries) == SNK_ERR_LEVEL,
          "keydir fault: LEVEL of the layer comes first");
  }
}

/* Multiplication */

/* Centred value of x modulo q */
static long long centred(uint64_t x, uint64_t q) {
  return x > q / 2 ? -(long long)(q - x) : (long long)x;
}

/*
 * b_d + a_d*s - P*G_d*s^2 of the relinearization key is one small error polynomial on every
 * prime, with s^2 the limb-by-limb square of the secret in evaluation form
 */
static int relin_key_ok(int log_n, int top, int special, int dnum, int seed, long long *error) {
  snk_ctx_t ctx;
  snk_rng_t rng;
  snk_secret_t sk;
  snk_key_t key;
  snk_rng_seed(&rng, (uint64_t)seed);
  if (snk_ctx_init(&ctx, log_n, top, special, dnum)) return 0;
  snk_secret_gen(&ctx, &rng, &sk);
  memset(&key, 0, sizeof(key));
  snk_keygen_relin(&ctx, &rng, &sk, &key);
  int n = ctx.n, ok = key.galois == 1 && key.relin == 1;
  long long largest = 0;
  uint64_t *v = (uint64_t *)malloc(8 * n);
  long long *first = (long long *)malloc(sizeof(long long) * n);
  for (int d = 0; d < ctx.dnum; d++) {
    for (int j = 0; j < ctx.nprimes; j++) {
      const snk_prime_t *p = &ctx.pr[j];
      const uint64_t *a = snk_limb(&ctx, &key.a[d], j);
      const uint64_t *b = snk_limb(&ctx, &key.b[d], j);
      const uint64_t *sv = snk_limb(&ctx, &sk.eval, j);
      int in_digit = j <= ctx.top && j / ctx.alpha == d;
      uint64_t pmod = snk_lconst(&ctx, ctx.top, j, 1);
      for (int k = 0; k < n; k++) {
        v[k] = snk_addmod(b[k], snk_mulmod(a[k], sv[k], p), p->q);
        if (in_digit) {
          uint64_t square = snk_mulmod(sv[k], sv[k], p);
          v[k] = snk_submod(v[k], snk_mulmod(pmod, square, p), p->q);
        }
      }
      snk_ntt_inv(&ctx, j, v);
      for (int k = 0; k < n; k++) {
        long long e = centred(v[k], p->q);
        if (j == 0) first[k] = e;
        ok &= e == first[k];
        if (llabs(e) > largest) largest = llabs(e);
      }
    }
  }

  /* s^2 in evaluation form is the negacyclic square of the ternary secret */
  long long *square = (long long *)calloc(n, sizeof(long long));
  for (int i = 0; i < n; i++) {
    if (!sk.coeff[i]) continue;
    for (int k = 0; k < n; k++) {
      int t = i + k;
      long long term = (long long)sk.coeff[i] * sk.coeff[k];
      if (t >= n) {
        square[t - n] -= term;
      } else {
        square[t] += term;
      }
    }
  }
  const snk_prime_t *p = &ctx.pr[1];
  const uint64_t *sv = snk_limb(&ctx, &sk.eval, 1);
  for (int k = 0; k < n; k++) v[k] = snk_mulmod(sv[k], sv[k], p);
  snk_ntt_inv(&ctx, 1, v);
  for (int k = 0; k < n; k++) ok &= centred(v[k], p->q) == square[k];
  *error = largest;
  free(square);
  free(first);
  free(v);
  snk_key_free(&ctx, &key);
  snk_secret_free(&sk);
  snk_ctx_free(&ctx);
  return ok;
}

static void check_relin_key(void) {
  long long error;
  int ok = relin_key_ok(12, 6, 3, 3, 70, &error) && error <= 21;
  check(ok, "relinearization key: b_d + a_d*s - P*G_d*s^2 is one error within 21 on every prime");
}

/* The relinearization key of a context given as LOG_N TOP SPECIAL DNUM SEED */
static int relin_tool(int argc, char **argv) {
  if (argc != 5) return 2;
  long long error;
  int ok = relin_key_ok(atoi(argv[0]), atoi(argv[1]), atoi(argv[2]), atoi(argv[3]), atoi(argv[4]),
                        &error);
  printf("relinearization key: one error polynomial on every prime %s, largest |e| %lld\n",
         ok ? "yes" : "no", error);
  return ok ? 0 : 1;
}

/*
 * snk_mul against the same product taken the long way: the key switch (t0, t1) of (0, d2) with
 * a ModDown of its own, plus (d0, d1), which must agree bit for bit
 */
static void check_mul_split(void) {
  snk_ctx_t ctx;
  snk_rng_t rng;
  snk_secret_t sk;
  snk_key_t key;
  snk_ct_t a, b, out;
  snk_rng_seed(&rng, 71);
  snk_ctx_init(&ctx, 12, 6, 3, 3);
  snk_secret_gen(&ctx, &rng, &sk);
  memset(&key, 0, sizeof(key));
  snk_keygen_relin(&ctx, &rng, &sk, &key);
  int n = ctx.n, ok = 1;
  snk_ct_alloc(&ctx, &a, 6);
  snk_ct_alloc(&ctx, &b, 4);
  for (int p = 0; p < 2; p++) {
    for (int j = 0; j <= 6; j++) {
      uint64_t *limb = snk_limb(&ctx, &a.c[p], j);
      for (int k = 0; k < n; k++) limb[k] = rand_below(&rng, ctx.pr[j].q);
    }
    for (int j = 0; j <= 4; j++) {
      uint64_t *limb = snk_limb(&ctx, &b.c[p], j);
      for (int k = 0; k < n; k++) limb[k] = rand_below(&rng, ctx.pr[j].q);
    }
  }
  a.scale = 0xFFF000000000ull;
  b.scale = 0x002000000001ull;
  int l = 4;
  ok &= snk_mul(&ctx, &a, &b, &key, 0, &out) == SNK_OK && out.level == l &&
        out.scale == ((a.scale + b.scale) & ((1ull << 48) - 1));

  snk_poly_t d[3], digits[SNK_MAX_DNUM], ext[2], t[2];
  snk_tensor(&ctx, &a, &b, l, d);
  snk_modup(&ctx, &d[2], l, digits);
  for (int p = 0; p < 2; p++) snk_poly_ext(&ctx, &ext[p], l);
  int ndig = (l + ctx.alpha) / ctx.alpha;
  for (int li = 0; li < ext[0].nlimbs; li++) {
    int prime = ext[0].idx[li];
    const snk_prime_t *pr = &ctx.pr[prime];
    for (int dd = 0; dd < ndig; dd++) {
      const uint64_t *u = snk_limb(&ctx, &digits[dd], li);
      for (int p = 0; p < 2; p++) {
        const uint64_t *k = snk_limb(&ctx, p ? &key.a[dd] : &key.b[dd], prime);
        uint64_t *x = snk_limb(&ctx, &ext[p], li);
        for (int c = 0; c < n; c++) x[c] = snk_addmod(x[c], snk_mulmod(u[c], k[c], pr), pr->q);
      }
    }
  }
  for (int p = 0; p < 2; p++) {
    snk_moddown(&ctx, &ext[p], l, &t[p]);
    for (int j = 0; j <= l; j++) {
      uint64_t *x = snk_limb(&ctx, &t[p], j);
      const uint64_t *y = snk_limb(&ctx, &d[p], j);
      for (int c = 0; c < n; c++) x[c] = snk_addmod(x[c], y[c], ctx.pr[j].q);
      ok &= !memcmp(x, snk_limb(&ctx, &out.c[p], j), 8 * n);
    }
  }

  /* a square has d1 = 2*a0*a1 */
  snk_poly_t sq[3];
  snk_tensor(&ctx, &a, &a, 6, sq);
  for (int j = 0; j <= 6; j++) {
    const snk_prime_t *pr = &ctx.pr[j];
    const uint64_t *a0 = snk_limb(&ctx, &a.c[0], j);
    const uint64_t *a1 = snk_limb(&ctx, &a.c[1], j);
    const uint64_t *d1 = snk_limb(&ctx, &sq[1], j);
    for (int c = 0; c < n; c++) ok &= d1[c] == snk_mulmod(2, snk_mulmod(a0[c], a1[c], pr), pr);
  }
  check(ok, "MUL: relinearization with (d0, d1) in the terms equals a key switch of d2 plus (d0, d1)");

  snk_ct_t low;
  snk_ct_alloc(&ctx, &low, 0);
  check(snk_mul(&ctx, &low, &a, &key, 1, &out) == SNK_ERR_LEVEL, "MUL: RESCALE at level 0 is LEVEL");
  snk_ct_free(&low);
  for (int i = 0; i < 3; i++) {
    snk_poly_free(&d[i]);
    snk_poly_free(&sq[i]);
  }
  for (int dd = 0; dd < ndig; dd++) snk_poly_free(&digits[dd]);
  for (int p = 0; p < 2; p++) {
    snk_poly_free(&ext[p]);
    snk_poly_free(&t[p]);
  }
  snk_ct_free(&out);
  snk_ct_free(&a);
  snk_ct_free(&b);
  snk_key_free(&ctx, &key);
  snk_secret_free(&sk);
  snk_ctx_free(&ctx);
}

/* Little-endian field of a built case's image */
static uint64_t image_field(int h, long long addr, int bytes) {
  uint32_t beat[16];
  long long offset = addr - snk_model_addr(h, "desc");
  snk_model_image_beat(h, offset & ~63ll, beat);
  uint64_t v = 0;
  for (int i = 0; i < bytes; i++) {
    int byte = (int)(offset & 63) + i;
    v |= (uint64_t)((beat[byte / 4] >> (8 * (byte % 4))) & 0xFF) << (8 * i);
  }
  return v;
}

/* Directory entry 0 and the header of the key it names: Galois element, RELIN flags */
static int mul_marks(int seed, const char *name, long long value, uint64_t *fields) {
  int h = snk_model_new(seed);
  snk_model_set(h, "op", 3);
  snk_model_set(h, "top", 4);
  snk_model_set(h, "special", 3);
  snk_model_set(h, "dnum", 2);
  if (name) snk_model_set(h, name, value);
  if (snk_model_build(h)) return -1;
  long long dir = snk_model_addr(h, "keydir");
  fields[0] = image_field(h, dir, 4);
  fields[1] = image_field(h, dir + 4, 4);
  fields[2] = image_field(h, dir + 8, 8);
  fields[3] = fields[2] ? image_field(h, (long long)fields[2], 4) : 0;
  fields[4] = fields[2] ? image_field(h, (long long)fields[2] + 7, 1) : 0;
  int code = snk_model_expect_status(h);
  snk_model_free(h);
  return code;
}

static void check_muls(void) {
  char what[96];

  /* Product and square, with and without RESCALE, at N = 2^12 */
  for (int square = 0; square <= 1; square++) {
    for (int rescale = 0; rescale <= 1; rescale++) {
      long long values_[] = {3, 12, 5, 3, 3, square, rescale};
      snprintf(what, sizeof(what), "MUL%s%s", square ? " square" : "", rescale ? " rescale" : "");
      CASE(what, 80 + 2 * square + rescale, 1e-6, 0, "op", "log_n", "top", "special", "dnum",
           "square", "rescale");
    }
  }

  /* Inputs at different levels both ways, and a short final digit (5 limbs, alpha 2) */
  {
    long long values_[] = {3, 12, 6, 3, 3, 6, 3, 1};
    CASE("MUL A at level 6, B at level 3", 84, 1e-6, 0, "op", "log_n", "top", "special", "dnum",
         "level", "level_b", "rescale");
  }
  {
    long long values_[] = {3, 12, 6, 3, 3, 2, 5, 1};
    CASE("MUL A at level 2, B at level 5", 85, 1e-6, 0, "op", "log_n", "top", "special", "dnum",
         "level", "level_b", "rescale");
  }
  {
    long long values_[] = {3, 12, 5, 2, 3, 4, 0};
    CASE("MUL at level 4, dnum 3, short final digit", 86, 1e-6, 0, "op", "log_n", "top",
         "special", "dnum", "level", "rescale");
  }
  {
    long long values_[] = {3, 12, 31, 9, 4, 1};
    CASE("MUL at N 2^12 with 32 limbs", 87, 1e-6, 0, "op", "log_n", "top", "special", "dnum",
         "rescale");
  }
  {
    long long values_[] = {3, 12, 3, 2, 2, 1, 0};
    CASE("MUL RESCALE at level 0", 88, 1, SNK_ERR_LEVEL, "op", "log_n", "top", "special",
         "dnum", "rescale", "level");
    PREDICT("prediction: MUL RESCALE at level 0", SNK_ERR_LEVEL, "op", "log_n", "top", "special",
            "dnum", "rescale", "level");
  }
  {
    long long values_[] = {3, 12, 3, 2, 2, 1, 3, 0};
    CASE("MUL RESCALE with B at level 0", 88, 1, SNK_ERR_LEVEL, "op", "log_n", "top", "special",
         "dnum", "rescale", "level", "level_b");
    PREDICT("prediction: MUL RESCALE with B at level 0", SNK_ERR_LEVEL, "op", "log_n", "top",
            "special", "dnum", "rescale", "level", "level_b");
  }
  {
    long long values_[] = {3, 12, 3, 2, 2, 0, 0};
    PREDICT("prediction: MUL without RESCALE at level 0 runs", SNK_OK, "op", "log_n", "top",
            "special", "dnum", "rescale", "level");
  }

  /* Scale sum modulo 2^48, taken from the headers */
  {
    int h = snk_model_new(89);
    const char *names[] = {"op", "top", "special", "dnum", "rescale", "header_scale_a",
                           "header_scale_b"};
    long long values[] = {3, 4, 3, 2, 1, 0xFFFF00000000ll, 0x2400000000ll};
    for (int i = 0; i < 7; i++) snk_model_set(h, names[i], values[i]);
    snk_ctx_t ctx;
    snk_ctx_init(&ctx, 3, 4, 3, 2);
    uint64_t want = (0xFFFF00000000ull + 0x2400000000ull - ctx.pr[4].log2q) & ((1ull << 48) - 1);
    snk_ctx_free(&ctx);
    int ok = snk_model_build(h) == 0 && snk_model_expect_status(h) == SNK_OK &&
             (uint64_t)snk_model_expect_scale(h) == want && snk_model_expect_level(h) == 3 &&
             image_field(h, snk_model_addr(h, "ct_in") + 8, 8) == 0xFFFF00000000ull &&
             image_field(h, snk_model_addr(h, "ct_b") + 8, 8) == 0x2400000000ull;
    check(ok, "MUL: the output scale is the header scales' sum less log2 q_l, modulo 2^48");
    snk_model_free(h);
  }

  /* Descriptor, directory entry and key header */
  {
    int h = snk_model_new(90);
    snk_model_set(h, "op", 3);
    snk_model_set(h, "rescale", 1);
    snk_model_set(h, "square", 1);
    int ok = snk_model_build(h) == 0;
    long long desc = snk_model_addr(h, "desc");
    ok &= image_field(h, desc, 1) == 3 && image_field(h, desc + 1, 1) == 5 &&
          image_field(h, desc + 8, 8) == 0 && image_field(h, desc + 16, 8) == 0 &&
          image_field(h, desc + 48, 5) == (uint64_t)snk_model_addr(h, "ct_in") &&
          image_field(h, desc + 58, 5) == 0 && snk_model_keydir_entries(h) == 1 &&
          snk_model_outputs(h) == 1;
    check(ok, "MUL: descriptor of a square with RESCALE");
    snk_model_free(h);
  }
  {
    uint64_t f[5];
    int code = mul_marks(91, NULL, 0, f);
    check(code == SNK_OK && f[0] == 1 && f[1] == 1 && f[2] != 0 && f[3] == 1 && f[4] == 1,
          "MUL: entry g = 1 with RELIN names a key with galois 1 and RELIN");
    code = mul_marks(91, "mark_entry", 0, f);
    check(code == SNK_ERR_KEYDIR && f[0] == 1 && f[1] == 0 && f[4] == 1,
          "MUL: entry with RELIN clear is KEYDIR");
    code = mul_marks(91, "mark_key", 0, f);
    check(code == SNK_ERR_KEYDIR && f[1] == 1 && f[3] == 1 && f[4] == 0,
          "MUL: key header with RELIN clear is KEYDIR");
    code = mul_marks(91, "bad_keydir", 0, f);
    check(code == SNK_ERR_KEYDIR && f[0] != 1 && f[1] == 1, "MUL: entry with g other than 1 is KEYDIR");
  }
  {
    /* LEVEL goes ahead of the directory */
    const char *names[] = {"op", "top", "special", "dnum", "rescale", "level", "mark_entry"};
    long long values[] = {3, 3, 2, 2, 1, 0, 0};
    int entries;
    int code = keydir_code(names, values, 7, 0, &entries);
    check(code == SNK_ERR_LEVEL && entries == 1, "MUL: LEVEL before KEYDIR");
  }
  {
    /* KEYDIR of the relinearization key goes ahead of the call's CAPACITY */
    const char *names[] = {"op", "log_n", "top", "special", "dnum", "rescale", "lanes", "banks",
                           "bank_rows", "max_log_n", "ws_size"};
    long long values[] = {3, 12, 31, 12, 3, 1, 8, 8, 4096, 12, -3};
    int entries;
    check(keydir_code(names, values, 11, 0, &entries) == SNK_ERR_KEYDIR,
          "MUL: KEYDIR before the call's CAPACITY");
  }

  /* DESC from the descriptor and the input headers, ahead of LEVEL and KEYDIR */
  {
    static const char *const faults[6] = {"bad_desc", "bad_desc", "bad_desc", "bad_header",
                                          "bad_header", "bad_header"};
    static const long long values[6] = {1, 2, 3, 1, 2, 2};
    int ok = 1;
    for (int i = 0; i < 6; i++) {
      int h = snk_model_new(96);
      const char *names[] = {"op", "top", "special", "dnum", "rescale", "level", "mark_entry"};
      long long fields[] = {3, 3, 2, 2, 1, 0, 0};
      for (int f = 0; f < 7; f++) snk_model_set(h, names[f], fields[f]);
      snk_model_set(h, faults[i], values[i]);
      if (i == 5) snk_model_set(h, "bad_header_call", 1);
      ok &= snk_model_build(h) == 0 && snk_model_expect_status(h) == SNK_ERR_DESC &&
            snk_model_expect_keydir(h, 0) == SNK_ERR_DESC;
      snk_model_free(h);
    }
    check(ok, "MUL: DESC of the descriptor and of either input header before LEVEL and KEYDIR");
  }

  /* RELIN marks in a rotation sum and a layer */
  {
    const char *names[] = {"op", "top", "special", "dnum", "rotations", "rot0", "rot1",
                           "mark_entry"};
    long long values[] = {2, 3, 2, 2, 2, 0, 1, 0};
    int entries;
    check(keydir_code(names, values, 8, 1, &entries) == SNK_ERR_KEYDIR,
          "ROTSUM: a rotation by 0 with RELIN is KEYDIR");
  }
  {
    int h = snk_model_new(92);
    const char *names[] = {"op", "top", "special", "dnum", "rotations", "rot0", "rot1",
                           "mark_key"};
    long long values[] = {2, 3, 2, 2, 2, 0, 1, 1};
    for (int i = 0; i < 8; i++) snk_model_set(h, names[i], values[i]);
    int ok = snk_model_build(h) == 0 && snk_model_expect_status(h) == SNK_ERR_KEYDIR;
    long long dir = snk_model_addr(h, "keydir");
    uint64_t key = image_field(h, dir + 16 + 8, 8);
    ok &= key && image_field(h, (long long)key + 7, 1) == 1 && image_field(h, dir + 4, 4) == 0;
    check(ok, "ROTSUM: a key header with RELIN is KEYDIR");
    snk_model_free(h);
  }
  {
    /* A mark at the layer's last directory entry comes after the first group's CAPACITY */
    const char *names[] = {"op", "log_n", "top", "special", "dnum", "mark_entry"};
    long long values[] = {1, 12, 5, 3, 3, 6};
    int entries;
    check(keydir_code(names, values, 6, 7, &entries) == SNK_ERR_KEYDIR && entries > 7,
          "CONV: an entry with RELIN is KEYDIR");
  }

  /* Output over A and into B */
  {
    int h = snk_model_new(97);
    const char *names[] = {"op", "top", "special", "dnum", "rescale", "out_shift"};
    long long values[] = {3, 4, 3, 2, 1, 64 * 1024};
    for (int i = 0; i < 6; i++) snk_model_set(h, names[i], values[i]);
    int ok = snk_model_build(h) == 0 && snk_model_expect_status(h) == SNK_OK &&
             snk_model_addr(h, "ct_out") == snk_model_addr(h, "ct_in") + 64 * 1024 &&
             snk_model_addr(h, "ct_out") + snk_model_output_size(h) > snk_model_addr(h, "ct_b") &&
             snk_model_addr(h, "ct_out") + snk_model_output_size(h) <= snk_model_addr(h, "end") &&
             snk_model_streamed_calls(h) == 0;
    check(ok, "MUL: an output placed over A and B");
    snk_model_free(h);
  }

  /* Chained: a layer, then the square of its output in the same ring */
  {
    int first = snk_model_new(93);
    const char *names[] = {"op", "top", "special", "dnum"};
    long long values[] = {1, 5, 3, 3};
    for (int i = 0; i < 4; i++) snk_model_set(first, names[i], values[i]);
    int ok = snk_model_build(first) == 0 && snk_model_expect_status(first) == SNK_OK;
    int second = snk_model_new(94);
    snk_model_set(second, "op", 3);
    snk_model_set(second, "after", first);
    snk_model_set(second, "square", 1);
    snk_model_set(second, "rescale", 1);
    ok &= snk_model_build(second) == 0 && snk_model_expect_status(second) == SNK_OK;
    ok &= snk_model_addr(second, "ct_in") == snk_model_addr(first, "ct_out") &&
          snk_model_addr(second, "ct_b") == snk_model_addr(second, "ct_in") &&
          snk_model_addr(second, "ctx") == snk_model_addr(first, "ctx") &&
          snk_model_expect_level(second) == 2;
    uint32_t beat[16];
    for (long long off = 0; off < snk_model_output_size(second); off += 64) {
      snk_model_expect_beat(second, 0, off, beat);
      snk_model_actual_beat(second, 0, off, beat);
    }
    double err = snk_model_decode_error(second, 0, 1);
    printf("%-44s max %.3e (2^%.1f)\n", "chain: square of a layer's output", err, log2(err));
    ok &= snk_model_compare(second, 0) == 0 && err >= 0 && err < 1e-6;
    check(ok, "chain: a MUL squares a layer's output at level 3");
    snk_model_free(second);
    snk_model_free(first);
  }
}

/* The capacity examples of MUL in the interface specification, section "Examples" */
static void check_mul_capacity(void) {
  snk_build_t full = {64, 64, 512};
  snk_build_t reduced = {8, 8, 4096};
  snk_ctx_t ctx;
  snk_plan_t p;
  int code;

  ctx = plan_ctx(14, 11, 4, 3);
  snk_call_t call = {11, 1, 1, 1, 1, 1, 0, 0, 1};
  code = snk_capacity_call(&full, &ctx, &call, 0, &p);
  check(code == SNK_OK && p.resident == 113 && p.slots == 128 &&
            p.placement == SNK_PLACE_RESIDENT && p.workspace == 0,
        "MUL capacity: l = 11 at 2^14 runs resident in 113 of 128 slots");

  ctx = plan_ctx(12, 31, 12, 3);
  call.level = 31;
  code = snk_capacity_call(&reduced, &ctx, &call, 3981312, &p);
  check(code == SNK_OK && p.resident > 64 && p.spilled > 64 && p.spilled_outputs > 64 &&
            p.streamed_first == 41 && p.j_max == 1 && p.groups == 1 && p.limbs == 216 &&
            p.workspace == 3981312,
        "MUL capacity: l = 31 on the reduced build streams in 41 slots and needs 216 limbs");
  code = snk_capacity_call(&reduced, &ctx, &call, 3981312 - 64, &p);
  check(code == SNK_ERR_CAPACITY, "MUL capacity: one beat less workspace is CAPACITY");
  {
    long long values_[] = {3, 12, 31, 12, 3, 1, 8, 8, 4096, 12};
    PREDICT_NEED("MUL capacity: the reduced streamed MUL needs 3,981,312 bytes", 3981312ll, "op",
                 "log_n", "top", "special", "dnum", "rescale", "lanes", "banks", "bank_rows",
                 "max_log_n");
    CASE("MUL streamed on the reduced build", 95, 1e-6, 0, "op", "log_n", "top", "special",
         "dnum", "rescale", "lanes", "banks", "bank_rows", "max_log_n");
  }
  {
    long long values_[] = {3, 12, 31, 12, 3, 1, 8, 8, 4096, 12, -2};
    CASE("MUL streamed with exactly the workspace", 95, 1e-6, 0, "op", "log_n", "top", "special",
         "dnum", "rescale", "lanes", "banks", "bank_rows", "max_log_n", "ws_size");
  }
  {
    long long values_[] = {3, 12, 31, 12, 3, 1, 8, 8, 4096, 12, -3};
    CASE("MUL streamed with a beat too little workspace", 95, 1, SNK_ERR_CAPACITY, "op",
         "log_n", "top", "special", "dnum", "rescale", "lanes", "banks", "bank_rows",
         "max_log_n", "ws_size");
  }

  /* The d1 slot keeps every MUL within the largest streamed placement at J = 1 */
  {
    static const int expect[6] = {49, 41, 27, 25, 24, 49};
    int ok = 1;
    for (int i = 0; i < 6; i++) {
      const snk_build_t *build = i < 5 ? &full : &reduced;
      int log_n = i < 5 ? 12 + i : 12;
      for (int limbs = 1; limbs <= 32; limbs++) {
        for (int dnum = 1; dnum <= 4; dnum++) {
          for (int special = 1; special <= 32 && limbs + special <= 64; special++) {
            snk_ctx_t c = plan_ctx(log_n, limbs - 1, special, dnum);
            for (int n = 1; n <= limbs; n++) {
              for (int rescale = 0; rescale <= 1; rescale++) {
                snk_call_t mul = {n - 1, 1, 1, 1, rescale, 1, 0, 0, 1};
                ok &= snk_streamed_slots(build, &c, &mul, 1) <= expect[i];
              }
            }
          }
        }
      }
    }
    check(ok, "MUL capacity: no MUL streams larger at J = 1 than the table's largest");
  }
  snk_ctx_free(&ctx);
}

/* The accuracy layer; the decoded output goes to a file for the NumPy check */
static int accuracy(const char *path) {
  int h = snk_model_new(2026);
  const char *names[] = {"op", "log_n", "top", "special", "dnum", "height", "width",
                         "channels_in", "channels_out", "gap", "kernel", "stride"};
  long long values[] = {1, 14, 11, 4, 4, 16, 16, 16, 32, 1, 3, 2};
  for (int i = 0; i < 12; i++) snk_model_set(h, names[i], values[i]);
  if (snk_model_build(h) || snk_model_expect_status(h)) {
    printf("FAIL accuracy layer build\n");
    return 1;
  }
  uint32_t beat[16];
  for (long long off = 0; off < snk_model_output_size(h); off += 64) {
    snk_model_expect_beat(h, 0, off, beat);
    snk_model_actual_beat(h, 0, off, beat);
  }
  double mean = snk_model_decode_error(h, 0, 0), worst = snk_model_decode_error(h, 0, 1);
  printf("accuracy layer: image %lld bytes, mean 2^%.2f, max 2^%.2f\n", snk_model_image_size(h),
         log2(mean), log2(worst));
  int rc = snk_model_dump(h, 0, path);
  snk_model_free(h);
  if (rc) {
    printf("FAIL cannot write %s\n", path);
    return 1;
  }
  int ok = mean <= exp2(-20) && worst <= exp2(-16);
  printf("%s accuracy target (mean <= 2^-20, max <= 2^-16)\n", ok ? "PASS" : "FAIL");
  return ok ? 0 : 1;
}

/* NTT of stdin values for the galois cross-check: "log_n q psi" then N values */
static int ntt_tool(int inverse) {
  int log_n;
  unsigned long long q, psi;
  if (scanf("%d %llu %llu", &log_n, &q, &psi) != 3 || log_n < 1 || log_n > 16) return 1;
  snk_ctx_t ctx;
  memset(&ctx, 0, sizeof(ctx));
  ctx.log_n = log_n;
  ctx.n = 1 << log_n;
  ctx.nprimes = 1;
  ctx.brev = (uint32_t*)malloc(sizeof(uint32_t) * ctx.n);
  for (int i = 0; i < ctx.n; i++) ctx.brev[i] = snk_brev(i, log_n);
  snk_prime_t *p = &ctx.pr[0];
  p->q = q;
  p->mu = (uint64_t)(((u128)1 << 72) / q);
  p->psi = psi;
  p->psi_inv = snk_invmod(psi, q);
  p->n_inv = snk_invmod(ctx.n % q, q);
  p->tw = (uint64_t*)malloc(8 * ctx.n);
  p->tw_inv = (uint64_t*)malloc(8 * ctx.n);
  uint64_t w = 1, wi = 1;
  for (int i = 0; i < ctx.n; i++) {
    p->tw[ctx.brev[i]] = w;
    p->tw_inv[ctx.brev[i]] = wi;
    w = (uint64_t)((u128)w * psi % q);
    wi = (uint64_t)((u128)wi * p->psi_inv % q);
  }
  uint64_t *a = (uint64_t*)malloc(8 * ctx.n);
  for (int i = 0; i < ctx.n; i++) {
    unsigned long long v;
    if (scanf("%llu", &v) != 1) return 1;
    a[i] = v;
  }
  if (inverse) {
    snk_ntt_inv(&ctx, 0, a);
  } else {
    snk_ntt_fwd(&ctx, 0, a);
  }
  for (int i = 0; i < ctx.n; i++) printf("%llu\n", (unsigned long long)a[i]);
  free(a);
  free(p->tw);
  free(p->tw_inv);
  free(ctx.brev);
  return 0;
}

/* Centred conversions of stdin cases: "cases", then per case "sources coefficients target",
   the source primes, their multipliers and each source's coefficients; one line out per case */
static int bconv_tool(void) {
  int cases;
  if (scanf("%d", &cases) != 1 || cases < 1) return 1;
  for (int c = 0; c < cases; c++) {
    int nsrc, n;
    unsigned long long value;
    if (scanf("%d %d", &nsrc, &n) != 2) return 1;
    if (nsrc < 1 || nsrc >= SNK_MAX_PRIMES || n < 1 || n > 65536) return 1;

    /* sources at 0 .. nsrc-1, target at nsrc */
    snk_ctx_t ctx;
    memset(&ctx, 0, sizeof(ctx));
    ctx.n = n;
    ctx.nprimes = nsrc + 1;
    int idx[SNK_MAX_PRIMES];
    for (int i = 0; i <= nsrc; i++) {
      int slot = i == 0 ? nsrc : i - 1;
      if (scanf("%llu", &value) != 1) return 1;
      if (value <= (1ull << 35) || value >= (1ull << 36) || !(value & 1)) return 1;
      ctx.pr[slot].q = value;
      ctx.pr[slot].mu = (uint64_t)(((u128)1 << 72) / value);
      idx[slot] = slot;
    }
    uint64_t mult[SNK_MAX_PRIMES];
    for (int i = 0; i < nsrc; i++) {
      if (scanf("%llu", &value) != 1 || value >= ctx.pr[i].q) return 1;
      mult[i] = value;
    }

    uint64_t *coeff = (uint64_t*)malloc(sizeof(uint64_t) * ((size_t)nsrc + 1) * n);
    const uint64_t *src[SNK_MAX_PRIMES];
    for (int i = 0; i < nsrc; i++) {
      uint64_t *limb = coeff + (size_t)i * n;
      src[i] = limb;
      for (int k = 0; k < n; k++) {
        if (scanf("%llu", &value) != 1 || value >= ctx.pr[i].q) {
          free(coeff);
          return 1;
        }
        limb[k] = value;
      }
    }
    uint64_t *out = coeff + (size_t)nsrc * n;
    snk_bconv(&ctx, nsrc, idx, src, mult, nsrc, out);
    for (int k = 0; k < n; k++) {
      printf("%llu%c", (unsigned long long)out[k], k + 1 < n ? ' ' : '\n');
    }
    free(coeff);
  }
  return 0;
}

/* Largest limb count that completes, per build, ring degree and job shape */
typedef struct {
  const char *name;
  int op;
  int rotations;
  int outputs;
  int rescale;
  int height;
  int ch_in;
  int ch_out;
  int stride;
} limit_shape_t;

typedef struct {
  const char *name;
  int lanes;
  int banks;
  int bank_rows;
  int max_log_n;
} limit_build_t;

typedef struct {
  int limbs;
  int dnum;
  int special;
  int hole;
  int best[4][2];
  int code[33][4][2];
} limit_cell_t;

/* The largest ws_size that the descriptor field holds */
#define LIMIT_WORKSPACE 0xFFFFFFC0ll
#define LIMIT_SHAPES 11
#define LIMIT_CONV_END 9

/* A CONV shape of height 0 is 32 x 32 with N/2048 channels in and out, so it fills the slots */
static const limit_shape_t limit_shapes[LIMIT_SHAPES] = {
    {"ROTSUM R=1 O=1", 2, 1, 1, 0, 0, 0, 0, 0},
    {"ROTSUM R=1 O=1 RESCALE", 2, 1, 1, 1, 0, 0, 0, 0},
    {"ROTSUM R=8 O=1", 2, 8, 1, 0, 0, 0, 0, 0},
    {"ROTSUM R=8 O=1 RESCALE", 2, 8, 1, 1, 0, 0, 0, 0},
    {"ROTSUM R=8 O=8", 2, 8, 8, 0, 0, 0, 0, 0},
    {"ROTSUM R=8 O=8 RESCALE", 2, 8, 8, 1, 0, 0, 0, 0},
    {"CONV 3x3/1 8x8x4", 1, 0, 0, 0, 8, 4, 4, 1},
    {"CONV 3x3/1 32x32xN/2048", 1, 0, 0, 0, 0, 0, 0, 1},
    {"CONV 3x3/2 16x16x16 to 8x8x32", 1, 0, 0, 0, 16, 16, 32, 2},
    {"MUL", 3, 1, 1, 0, 0, 0, 0, 0},
    {"MUL RESCALE", 3, 1, 1, 1, 0, 0, 0, 0},
};

static const limit_build_t limit_builds[2] = {
    {"full", 64, 64, 512, 16},
    {"reduced", 8, 8, 4096, 12},
};

static limit_cell_t limit_cells[2][5][LIMIT_SHAPES];

static snk_conv_t limit_conv(const limit_shape_t *shape, int slots) {
  snk_conv_t cv;
  memset(&cv, 0, sizeof(cv));
  cv.height = shape->height ? shape->height : 32;
  cv.width = cv.height;
  cv.ch_in = shape->height ? shape->ch_in : slots / 1024;
  cv.ch_out = shape->height ? shape->ch_out : slots / 1024;
  cv.gap = 1;
  cv.kernel = 3;
  cv.stride = shape->stride;
  return cv;
}

static int limit_keyed(const uint32_t *dir, int first, int count, int entries) {
  for (int i = first; i < first + count && i < entries; i++) {
    if (dir[i] != 1) return 1;
  }
  return 0;
}

static int limit_log2(int x) {
  int r = 0;
  while ((1 << r) < x) r++;
  return r;
}

static int limit_special(int limbs, int dnum, int plus) {
  int special = (limbs + dnum - 1) / dnum + plus;
  return special <= 32 && limbs + special <= 64 ? special : 0;
}

/*
 * Code of one job with the workspace at its largest, call by call as in the interface
 * specification. The ring degree is patched into a context made at N = 8, because the rule
 * reads only N, alpha, dnum and k, and twiddles at N = 2^16 would stretch the sweep to
 * minutes. limit_confirm checks each limit against the model's own job prediction.
 */
static int limit_job(const limit_build_t *target, snk_ctx_t *ctx, const limit_shape_t *shape) {
  snk_build_t build = {target->lanes, target->banks, target->bank_rows};
  snk_plan_t plan;
  int l = ctx->top;

  if (ctx->log_n > target->max_log_n) return SNK_ERR_DESC;
  if (shape->op != 1) {
    if (shape->rescale && l == 0) return SNK_ERR_LEVEL;
    int mul = shape->op == 3;
    snk_call_t call = {l, shape->rotations, shape->outputs, mul, shape->rescale, 1, 0, 0, mul};
    return snk_capacity_call(&build, ctx, &call, LIMIT_WORKSPACE, &plan);
  }

  snk_conv_t cv = limit_conv(shape, ctx->slots);
  if (snk_conv_derive(&cv, ctx->slots)) return SNK_ERR_DESC;
  if (l < 2) return SNK_ERR_LEVEL;
  long long own = (long long)(cv.groups + 4) * (64 + 2ll * (l + 1) * ctx->n * 9 / 2);
  if (cv.groups > 64 || cv.per_group > 64 || own > LIMIT_WORKSPACE) return SNK_ERR_CAPACITY;

  int entries = snk_conv_keydir(ctx, &cv, NULL, 0);
  uint32_t *dir = (uint32_t *)malloc(sizeof(uint32_t) * entries);
  snk_conv_keydir(ctx, &cv, dir, entries);
  long long left = LIMIT_WORKSPACE - own;
  int f2 = cv.kernel * cv.kernel;
  int sums = 2 * limit_log2(cv.gap) + limit_log2(cv.t_in);
  int replications = limit_log2(cv.copies_out);
  int next = f2;
  int failed = 0;

  /* kernel, then per group the channel sums or a rescale, and the placement */
  snk_call_t kernel = {l, f2, cv.groups, 0, 0, limit_keyed(dir, 0, f2, entries), 0, 0, 0};
  failed |= snk_capacity_call(&build, ctx, &kernel, left, &plan);
  for (int g = 0; g < cv.groups; g++) {
    for (int s = 0; s < sums; s++) {
      snk_call_t sum = {l, 2, 1, 1, s == sums - 1, 1, 0, 0, 0};
      failed |= snk_capacity_call(&build, ctx, &sum, left, &plan);
      next += 2;
    }
    if (sums == 0) {
      snk_call_t rescale = {l, 1, 1, 1, 1, 0, 0, 0, 0};
      failed |= snk_capacity_call(&build, ctx, &rescale, left, &plan);
    }
    snk_call_t place = {l - 1, cv.per_group, 1, 0, 0,
                        limit_keyed(dir, next, cv.per_group, entries), 0, 0, 0};
    failed |= snk_capacity_call(&build, ctx, &place, left, &plan);
    next += cv.per_group;
  }

  /* replication, or the final rescale */
  for (int e = 0; e < replications; e++) {
    snk_call_t copy = {l - 1, 2, 1, 1, e == replications - 1, 1, 0, 0, 0};
    failed |= snk_capacity_call(&build, ctx, &copy, left, &plan);
  }
  if (replications == 0) {
    snk_call_t rescale = {l - 1, 1, 1, 1, 1, 0, 0, 0, 0};
    failed |= snk_capacity_call(&build, ctx, &rescale, left, &plan);
  }
  free(dir);
  return failed ? SNK_ERR_CAPACITY : SNK_OK;
}

/* The same job as a test case, predicted by the model at its real ring degree */
static int limit_predict(const limit_build_t *target, int log_n, const limit_shape_t *shape,
                         int limbs, int dnum, int special) {
  int h = snk_model_new(1);
  const char *names[] = {"op",        "log_n",     "top",       "special",
                         "dnum",      "ws_size",   "lanes",     "banks",
                         "bank_rows", "max_log_n", "max_limbs"};
  long long values[] = {shape->op,      log_n,         limbs - 1,         special,
                        dnum,           LIMIT_WORKSPACE, target->lanes,   target->banks,
                        target->bank_rows, target->max_log_n, 32};
  for (int i = 0; i < 11; i++) snk_model_set(h, names[i], values[i]);
  if (shape->op == 3) {
    snk_model_set(h, "rescale", shape->rescale);
  } else if (shape->op == 2) {
    snk_model_set(h, "rotations", shape->rotations);
    snk_model_set(h, "outputs", shape->outputs);
    snk_model_set(h, "rescale", shape->rescale);
    if (shape->rotations == 1) snk_model_set(h, "rot0", 1);
  } else {
    snk_conv_t cv = limit_conv(shape, 1 << (log_n - 1));
    const char *geometry[] = {"height", "width",  "channels_in", "channels_out",
                              "gap",    "kernel", "stride",      "depthwise"};
    long long fields[] = {cv.height, cv.width, cv.ch_in, cv.ch_out, 1, 3, cv.stride, 0};
    for (int i = 0; i < 8; i++) snk_model_set(h, geometry[i], fields[i]);
  }
  int code = snk_model_predict(h);
  snk_model_free(h);
  return code;
}

static int limit_confirm(int b, int log_n, int s, int limbs, int dnum, int plus) {
  const limit_cell_t *cell = &limit_cells[b][log_n - 12][s];
  int special = limit_special(limbs, dnum, plus);
  if (limbs > 32 || !special) return 1;
  int swept = cell->code[limbs][dnum - 1][plus];
  int code = limit_predict(&limit_builds[b], log_n, &limit_shapes[s], limbs, dnum, special);
  if (code != swept) {
    printf("FAIL %s 2^%d %s n=%d dnum %d k %d: sweep %d, model prediction %d\n",
           limit_builds[b].name, log_n, limit_shapes[s].name, limbs, dnum, special, swept, code);
  }
  return code == swept;
}

static void limit_sweep(void) {
  memset(limit_cells, 0, sizeof(limit_cells));
  for (int limbs = 1; limbs <= 32; limbs++) {
    for (int dnum = 1; dnum <= 4; dnum++) {
      for (int plus = 0; plus < 2; plus++) {
        int special = limit_special(limbs, dnum, plus);
        snk_ctx_t ctx;
        if (!special || snk_ctx_init(&ctx, 3, limbs - 1, special, dnum)) continue;
        for (int b = 0; b < 2; b++) {
          for (int log_n = 12; log_n <= 16; log_n++) {
            ctx.log_n = log_n;
            ctx.n = 1 << log_n;
            ctx.slots = ctx.n / 2;
            for (int s = 0; s < LIMIT_SHAPES; s++) {
              limit_cell_t *cell = &limit_cells[b][log_n - 12][s];
              int code = limit_job(&limit_builds[b], &ctx, &limit_shapes[s]);
              cell->code[limbs][dnum - 1][plus] = code;
              if (code != SNK_OK) continue;
              cell->best[dnum - 1][plus] = limbs;
              if (limbs > cell->limbs) {
                if (cell->limbs && limbs > cell->limbs + 1 && !cell->hole) cell->hole = cell->limbs + 1;
                cell->limbs = limbs;
                cell->dnum = dnum;
                cell->special = special;
              }
            }
          }
        }
        snk_ctx_free(&ctx);
      }
    }
  }
}

/* One cell of the table: the limit, with the RESCALE shape's in parentheses when it differs */
static void limit_entry(char *row, int b, int log_n, int s, int rescaled) {
  const limit_cell_t *plain = &limit_cells[b][log_n - 12][s];
  const limit_cell_t *scaled = &limit_cells[b][log_n - 12][s + 1];
  char text[16];
  if (plain->code[3][0][0] == SNK_ERR_DESC) {
    snprintf(text, sizeof(text), "DESC");
  } else if (!plain->limbs) {
    snprintf(text, sizeof(text), "none");
  } else if (rescaled && scaled->limbs != plain->limbs) {
    snprintf(text, sizeof(text), "%d (%d)", plain->limbs, scaled->limbs);
  } else {
    snprintf(text, sizeof(text), "%d", plain->limbs);
  }
  sprintf(row + strlen(row), " %-9s", text);
}

static void limit_table(void) {
  const char *rule = "======= ===== ========= ========= ========= ========= ========= ========";
  printf("%s\n", rule);
  printf("Build   N     ROTSUM    ROTSUM    ROTSUM    CONV 3x3  CONV 3x3  CONV 3x3\n");
  printf("              R=1 O=1   R=8 O=1   R=8 O=8   8x8x4     32x32     accuracy\n");
  printf("%s\n", rule);
  for (int b = 0; b < 2; b++) {
    for (int log_n = 12; log_n <= limit_builds[b].max_log_n; log_n++) {
      char row[128];
      snprintf(row, sizeof(row), "%-7s 2^%-3d", limit_builds[b].name, log_n);
      limit_entry(row, b, log_n, 0, 1);
      limit_entry(row, b, log_n, 2, 1);
      limit_entry(row, b, log_n, 4, 1);
      for (int s = 6; s < LIMIT_CONV_END; s++) limit_entry(row, b, log_n, s, 0);
      for (size_t end = strlen(row); end > 0 && row[end - 1] == ' '; end--) row[end - 1] = '\0';
      printf("%s\n", row);
    }
  }
  printf("%s\n", rule);

  /* MUL, with the RESCALE limit in parentheses where it differs */
  const char *mul_rule = "======= ===== =========";
  printf("\n%s\nBuild   N     MUL\n%s\n", mul_rule, mul_rule);
  for (int b = 0; b < 2; b++) {
    for (int log_n = 12; log_n <= limit_builds[b].max_log_n; log_n++) {
      char row[64];
      snprintf(row, sizeof(row), "%-7s 2^%-3d", limit_builds[b].name, log_n);
      limit_entry(row, b, log_n, LIMIT_CONV_END, 1);
      for (size_t end = strlen(row); end > 0 && row[end - 1] == ' '; end--) row[end - 1] = '\0';
      printf("%s\n", row);
    }
  }
  printf("%s\n", mul_rule);
}

/*
 * The largest n = L + 1 that completes for each build, ring degree and job shape, over
 * dnum 1 to 4 and k = alpha or alpha + 1, with the workspace at its largest
 */
static int limits(void) {
  int ok = 1;
  limit_sweep();
  for (int b = 0; b < 2; b++) {
    for (int log_n = 12; log_n <= limit_builds[b].max_log_n; log_n++) {
      for (int s = 0; s < LIMIT_SHAPES; s++) {
        const limit_cell_t *cell = &limit_cells[b][log_n - 12][s];
        printf("%-7s 2^%d  %-30s", limit_builds[b].name, log_n, limit_shapes[s].name);
        if (cell->limbs) {
          printf(" n %2d (dnum %d, k %2d)", cell->limbs, cell->dnum, cell->special);
        } else {
          printf(" none             ");
        }
        for (int plus = 0; plus < 2; plus++) {
          printf("  k=alpha%s:", plus ? "+1" : "  ");
          for (int d = 0; d < 4; d++) printf(" %2d", cell->best[d][plus]);
        }
        if (cell->hole) printf("  first gap at n %d", cell->hole);
        printf("\n");

        /* the model's own prediction at the limit and, with every dnum and k, one above it */
        if (cell->limbs) {
          int plus = cell->special - limit_special(cell->limbs, cell->dnum, 0);
          ok &= limit_confirm(b, log_n, s, cell->limbs, cell->dnum, plus);
        }
        for (int d = 1; d <= 4; d++) {
          for (int plus = 0; plus < 2; plus++) {
            ok &= limit_confirm(b, log_n, s, cell->limbs ? cell->limbs + 1 : 3, d, plus);
          }
        }
      }
    }
  }
  printf("%s\n\n", ok ? "sweep agrees with the model's prediction" : "FAIL sweep");
  limit_table();
  return ok ? 0 : 1;
}

/* Placement and workspace of each call of a case given as NAME=VALUE words, with its code */
static int plan_tool(int argc, char **argv) {
  int h = snk_model_new(1);
  snk_model_set(h, "show_plan", 1);
  for (int i = 0; i < argc; i++) {
    char name[64];
    long long value;
    if (sscanf(argv[i], "%63[^=]=%lld", name, &value) != 2 || snk_model_set(h, name, value)) {
      fprintf(stderr, "plan: cannot read %s\n", argv[i]);
      snk_model_free(h);
      return 2;
    }
  }
  printf("code %d\n", snk_model_predict(h));
  snk_model_free(h);
  return 0;
}

/*
 * One case given as NAME=VALUE words, its expected output fed back as the engine's: the code,
 * level, scale and decryption error, and the dump for mul_accuracy.py when a path is given
 */
static int case_tool(const char *path, int argc, char **argv) {
  int seed = 1;
  for (int i = 0; i < argc; i++) {
    if (!strncmp(argv[i], "seed=", 5)) seed = atoi(argv[i] + 5);
  }
  int h = snk_model_new(seed);
  for (int i = 0; i < argc; i++) {
    char name[64];
    long long value;
    if (sscanf(argv[i], "%63[^=]=%lli", name, &value) != 2) {
      fprintf(stderr, "case: cannot read %s\n", argv[i]);
      snk_model_free(h);
      return 2;
    }
    if (!strcmp(name, "seed")) continue;
    if (snk_model_set(h, name, value)) {
      snk_model_free(h);
      return 2;
    }
  }
  if (snk_model_build(h)) {
    snk_model_free(h);
    return 2;
  }
  int status = snk_model_expect_status(h);
  printf("status %d level %d scale 0x%012llx outputs %d streamed %d keydir %d\n", status,
         snk_model_expect_level(h), (unsigned long long)snk_model_expect_scale(h),
         snk_model_outputs(h), snk_model_streamed_calls(h), snk_model_expect_keydir(h, 0));
  int rc = 0;
  if (status == SNK_OK) {
    uint32_t beat[16];
    for (long long off = 0; off < snk_model_output_size(h); off += 64) {
      snk_model_expect_beat(h, 0, off, beat);
      snk_model_actual_beat(h, 0, off, beat);
    }
    int bad = snk_model_compare(h, 0);
    double mean = snk_model_decode_error(h, 0, 0), worst = snk_model_decode_error(h, 0, 1);
    printf("compare %d mean %.6e (2^%.2f) max %.6e (2^%.2f)\n", bad, mean, log2(mean), worst,
           log2(worst));
    if (path && strcmp(path, "-") && snk_model_dump(h, 0, path)) {
      printf("FAIL cannot write %s\n", path);
      rc = 1;
    }
  }
  snk_model_free(h);
  return rc;
}

int main(int argc, char **argv) {
  if (argc >= 2 && !strcmp(argv[1], "ntt")) return ntt_tool(0);
  if (argc >= 2 && !strcmp(argv[1], "intt")) return ntt_tool(1);
  if (argc >= 2 && !strcmp(argv[1], "bconv")) return bconv_tool();
  if (argc >= 2 && !strcmp(argv[1], "primes")) {
    uint64_t q[64];
    int count = argc >= 3 ? atoi(argv[2]) : 16;
    if (count < 1 || count > 64) count = 16;
    snk_primes(count, q);
    for (int i = 0; i < count; i++) printf("%llu\n", (unsigned long long)q[i]);
    return 0;
  }
  if (argc >= 2 && !strcmp(argv[1], "accuracy")) {
    return accuracy(argc >= 3 ? argv[2] : "accuracy_case.txt");
  }
  if (argc >= 2 && !strcmp(argv[1], "plan")) return plan_tool(argc - 2, argv + 2);
  if (argc >= 2 && !strcmp(argv[1], "limits")) return limits();
  if (argc >= 3 && !strcmp(argv[1], "case")) return case_tool(argv[2], argc - 3, argv + 3);
  if (argc >= 2 && !strcmp(argv[1], "relin")) return relin_tool(argc - 2, argv + 2);
  if (argc >= 2 && strcmp(argv[1], "check")) {
    fprintf(stderr,
            "usage: %s [check | accuracy FILE | primes [COUNT] | ntt | intt | bconv | limits | "
            "plan NAME=VALUE... | case FILE|- NAME=VALUE... | relin LOG_N TOP SPECIAL DNUM "
            "SEED]\n",
            argv[0]);
    return 2;
  }
  check_primes();
  check_barrett();
  check_ntt();
  check_automorphism();
  check_bconv();
  check_encoding();
  check_context_image();
  check_hoisting();
  check_rotations();
  check_rotsums();
  check_convs();
  check_capacity();
  check_streamed();
  check_chain();
  check_keydir_order();
  check_relin_key();
  check_mul_split();
  check_muls();
  check_mul_capacity();
  printf("%d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
