/* Transaction-level RNS CKKS model of the Snooker-FHE engine */
#ifndef SNK_MODEL_H
#define SNK_MODEL_H

#include <stdint.h>
#include <stddef.h>

#define SNK_MAX_PRIMES 64
#define SNK_MAX_DNUM 4
#define SNK_COEFF_BITS 36

typedef unsigned __int128 u128;

#ifdef __cplusplus
extern "C" {
#endif

typedef struct {
  double re;
  double im;
} snk_cplx_t;

static inline snk_cplx_t snk_cplx(double re, double im) {
  snk_cplx_t z;
  z.re = re;
  z.im = im;
  return z;
}
static inline snk_cplx_t snk_cadd(snk_cplx_t a, snk_cplx_t b) {
  return snk_cplx(a.re + b.re, a.im + b.im);
}
static inline snk_cplx_t snk_csub(snk_cplx_t a, snk_cplx_t b) {
  return snk_cplx(a.re - b.re, a.im - b.im);
}
static inline snk_cplx_t snk_cmul(snk_cplx_t a, snk_cplx_t b) {
  return snk_cplx(a.re * b.re - a.im * b.im, a.re * b.im + a.im * b.re);
}
static inline snk_cplx_t snk_cscale(snk_cplx_t a, double s) {
  return snk_cplx(a.re * s, a.im * s);
}
static inline snk_cplx_t snk_cconj(snk_cplx_t a) {
  return snk_cplx(a.re, -a.im);
}

/* Completion codes */
enum {
  SNK_OK = 0,
  SNK_ERR_DESC = 1,
  SNK_ERR_ALIGN = 2,
  SNK_ERR_CAPACITY = 3,
  SNK_ERR_LEVEL = 4,
  SNK_ERR_KEYDIR = 5
};

typedef struct {
  uint64_t q;
  uint64_t mu;
  uint64_t psi;
  uint64_t psi_inv;
  uint64_t n_inv;
  uint64_t log2q;
  uint64_t *tw;
  uint64_t *tw_inv;
} snk_prime_t;

typedef struct {
  int log_n;
  int n;
  int slots;
  int top;
  int special;
  int dnum;
  int alpha;
  int nprimes;
  snk_prime_t pr[SNK_MAX_PRIMES];
  uint32_t *brev;
  /* level constants, (level * nprimes + prime) * 4 words */
  uint64_t *lconst;
} snk_ctx_t;

/* Polynomial over a list of primes; limb i is c[i*n .. i*n+n-1] */
typedef struct {
  int nlimbs;
  int idx[SNK_MAX_PRIMES];
  uint64_t *c;
} snk_poly_t;

typedef struct {
  int level;
  uint64_t scale;
  snk_poly_t c[2];
} snk_ct_t;

typedef struct {
  int level;
  int special;
  uint64_t scale;
  snk_poly_t m;
} snk_pt_t;

typedef struct {
  uint32_t galois;
  int relin;
  snk_poly_t b[SNK_MAX_DNUM];
  snk_poly_t a[SNK_MAX_DNUM];
} snk_key_t;

typedef const snk_key_t *(*snk_key_lookup_fn)(void *user, uint32_t galois);

/* Convolution geometry and its derived quantities */
typedef struct {
  int height;
  int width;
  int ch_in;
  int ch_out;
  int gap;
  int kernel;
  int stride;
  int depthwise;
  int pitch;
  int block;
  int t_in;
  int copies;
  int gap_out;
  int t_out;
  int copies_out;
  int groups;
  int per_group;
} snk_conv_t;

/* Modular arithmetic */
uint64_t snk_mulmod(uint64_t a, uint64_t b, const snk_prime_t *p);
uint64_t snk_barrett(u128 x, const snk_prime_t *p);
uint64_t snk_powmod(uint64_t a, uint64_t e, uint64_t q);
uint64_t snk_invmod(uint64_t a, uint64_t q);
static inline uint64_t snk_addmod(uint64_t a, uint64_t b, uint64_t q) {
  uint64_t s = a + b;
  return s >= q ? s - q : s;
}
static inline uint64_t snk_submod(uint64_t a, uint64_t b, uint64_t q) {
  return a >= b ? a - b : a + q - b;
}
int snk_is_prime(uint64_t n);
int snk_primes(int count, uint64_t *out);
uint64_t snk_find_psi(uint64_t q, int log_n);
uint32_t snk_brev(uint32_t x, int bits);

/* Context */
int snk_ctx_init(snk_ctx_t *ctx, int log_n, int top, int special, int dnum);
void snk_ctx_free(snk_ctx_t *ctx);
int snk_special_index(const snk_ctx_t *ctx, int i);
uint64_t snk_lconst(const snk_ctx_t *ctx, int level, int prime, int word);
uint32_t snk_galois_rot(const snk_ctx_t *ctx, long long rot);
uint32_t snk_galois_conj(const snk_ctx_t *ctx);

/* Polynomials */
void snk_poly_alloc(const snk_ctx_t *ctx, snk_poly_t *p, int nlimbs, const int *idx);
void snk_poly_q(const snk_ctx_t *ctx, snk_poly_t *p, int level);
void snk_poly_ext(const snk_ctx_t *ctx, snk_poly_t *p, int level);
void snk_poly_free(snk_poly_t *p);
void snk_poly_copy(const snk_ctx_t *ctx, snk_poly_t *dst, const snk_poly_t *src);
uint64_t *snk_limb(const snk_ctx_t *ctx, const snk_poly_t *p, int i);
int snk_limb_of(const snk_poly_t *p, int prime);
void snk_ct_alloc(const snk_ctx_t *ctx, snk_ct_t *ct, int level);
void snk_ct_free(snk_ct_t *ct);
void snk_ct_copy(const snk_ctx_t *ctx, snk_ct_t *dst, const snk_ct_t *src);
void snk_pt_free(snk_pt_t *pt);
void snk_key_free(const snk_ctx_t *ctx, snk_key_t *key);

/* Transforms */
void snk_ntt_fwd(const snk_ctx_t *ctx, int prime, uint64_t *a);
void snk_ntt_inv(const snk_ctx_t *ctx, int prime, uint64_t *a);
void snk_auto_eval(const snk_ctx_t *ctx, uint32_t g, const uint64_t *src, uint64_t *dst);
void snk_auto_coeff(const snk_ctx_t *ctx, uint32_t g, uint64_t q, const uint64_t *src,
                    uint64_t *dst);

/* Base conversion (coefficient form), centred, both steps */
void snk_bconv(const snk_ctx_t *ctx, int nsrc, const int *src_prime, const uint64_t *const *src,
               const uint64_t *mult, int dst_prime, uint64_t *dst);

/* Key switching and the operations built on it */
void snk_modup(const snk_ctx_t *ctx, const snk_poly_t *c1, int level, snk_poly_t *digits);
void snk_moddown(const snk_ctx_t *ctx, const snk_poly_t *x, int level, snk_poly_t *out);
void snk_rescale(const snk_ctx_t *ctx, snk_ct_t *ct);
void snk_ct_add(const snk_ctx_t *ctx, snk_ct_t *acc, const snk_ct_t *b);
int snk_rotsum(const snk_ctx_t *ctx, const snk_ct_t *ct, int nrot, const uint32_t *galois,
               snk_key_lookup_fn lookup, void *user, int nout, const snk_pt_t *const *weights,
               int rescale, snk_ct_t *out);

/* Tensor product, relinearization and optional rescale of MUL */
void snk_tensor(const snk_ctx_t *ctx, const snk_ct_t *a, const snk_ct_t *b, int level,
                snk_poly_t *d);
int snk_mul(const snk_ctx_t *ctx, const snk_ct_t *a, const snk_ct_t *b, const snk_key_t *relin,
            int rescale, snk_ct_t *out);

/* Convolution layer */
int snk_conv_derive(snk_conv_t *cv, int slots);
int snk_conv_slot(int gap, int pitch, int block, int y, int x, int c);
int snk_conv_keydir(const snk_ctx_t *ctx, const snk_conv_t *cv, uint32_t *galois, int max);
int snk_conv_run(const snk_ctx_t *ctx, const snk_conv_t *cv, const snk_ct_t *in,
                 const snk_pt_t *const *weights, const snk_pt_t *const *masks,
                 snk_key_lookup_fn lookup, void *user, snk_ct_t *out);

/* Build parameters of the engine that the CAPACITY rule reads */
typedef struct {
  int lanes;
  int banks;
  int bank_rows;
} snk_build_t;

/* One hoisted rotation sum of a job, as the CAPACITY rule sees it */
typedef struct {
  int level;
  int rotations;
  int outputs;
  int unit;
  int rescale;
  int keyed;
  /* an output meets the input, and one that meets it starts at another address than ct_in */
  int meets;
  int meets_elsewhere;
  /* the call of a MUL, with its d1 pool */
  int mul;
} snk_call_t;

enum {
  SNK_PLACE_NONE = 0,
  SNK_PLACE_RESIDENT = 1,
  SNK_PLACE_SPILLED = 2,
  SNK_PLACE_SPILLED_OUTPUTS = 3,
  SNK_PLACE_STREAMED = 4
};

/*
 * Slots of each placement tried (0 when not tried), the placement taken and the workspace of
 * the call. For a streamed call: the slots at J = 1, at the group size J, and at J with its
 * extras, J_max, the H groups of J, the ModDown targets and digit buffers of the extras, and
 * whether the call copies its input.
 */
typedef struct {
  int slots;
  int bank_slots;
  int resident;
  int spilled;
  int spilled_outputs;
  int placement;
  int streamed_first;
  int streamed_base;
  int streamed;
  int j_max;
  int groups;
  int group_size;
  int moddown_targets;
  int digit_buffers;
  int copies;
  long long limbs;
  long long workspace;
} snk_plan_t;

int snk_capacity_call(const snk_build_t *build, const snk_ctx_t *ctx, const snk_call_t *call,
                      long long ws_left, snk_plan_t *plan);

/* Slots of the streamed placement with j accumulators, one ModDown target and one digit buffer */
int snk_streamed_slots(const snk_build_t *build, const snk_ctx_t *ctx, const snk_call_t *call,
                       int j);

/* CKKS host side: PRNG, encoding, keys, encryption */
typedef struct {
  uint64_t s[4];
} snk_rng_t;

typedef struct {
  int8_t *coeff;
  snk_poly_t eval;
} snk_secret_t;

void snk_rng_seed(snk_rng_t *rng, uint64_t seed);
uint64_t snk_rng_next(snk_rng_t *rng);
double snk_rng_uniform(snk_rng_t *rng, double lo, double hi);
void snk_encode(const snk_ctx_t *ctx, const snk_cplx_t *z, double scale, int64_t *coeff);
void snk_decode(const snk_ctx_t *ctx, const double *coeff, double scale, snk_cplx_t *z);
void snk_pt_make(const snk_ctx_t *ctx, const int64_t *coeff, int level, int special,
                 uint64_t scale_q16, snk_pt_t *pt);
void snk_pt_encode(const snk_ctx_t *ctx, const snk_cplx_t *z, double scale,
                   uint64_t scale_q16, int level, int special, snk_pt_t *pt);
void snk_secret_gen(const snk_ctx_t *ctx, snk_rng_t *rng, snk_secret_t *sk);
void snk_secret_free(snk_secret_t *sk);
void snk_keygen(const snk_ctx_t *ctx, snk_rng_t *rng, const snk_secret_t *sk, uint32_t galois,
                snk_key_t *key);
void snk_keygen_relin(const snk_ctx_t *ctx, snk_rng_t *rng, const snk_secret_t *sk,
                      snk_key_t *key);
void snk_encrypt(const snk_ctx_t *ctx, snk_rng_t *rng, const snk_secret_t *sk, const snk_pt_t *pt,
                 snk_ct_t *ct);
void snk_decrypt_coeff(const snk_ctx_t *ctx, const snk_secret_t *sk, const snk_ct_t *ct,
                       double *coeff);
void snk_decrypt(const snk_ctx_t *ctx, const snk_secret_t *sk, const snk_ct_t *ct,
                 snk_cplx_t *z);
void snk_decrypt_wide(const snk_ctx_t *ctx, const snk_secret_t *sk, const snk_ct_t *ct,
                      snk_cplx_t *z);
double snk_scale_value(uint64_t scale_q16);
uint64_t snk_scale_q16(double log2_scale);

/* Device memory images */
typedef struct {
  uint8_t *data;
  size_t size;
  size_t cap;
  uint64_t base;
} snk_image_t;

size_t snk_limb_bytes(const snk_ctx_t *ctx);
void snk_image_init(snk_image_t *im, uint64_t base);
void snk_image_free(snk_image_t *im);
uint64_t snk_image_reserve(snk_image_t *im, size_t bytes);
void snk_image_put_u8(snk_image_t *im, uint64_t addr, unsigned v);
void snk_image_put_u16(snk_image_t *im, uint64_t addr, unsigned v);
void snk_image_put_u32(snk_image_t *im, uint64_t addr, uint32_t v);
void snk_image_put_u64(snk_image_t *im, uint64_t addr, uint64_t v);
void snk_image_put_addr(snk_image_t *im, uint64_t addr, uint64_t v);
void snk_pack_coeffs(uint8_t *dst, const uint64_t *coeff, size_t count);
void snk_unpack_coeffs(const uint8_t *src, uint64_t *coeff, size_t count);
uint64_t snk_image_context(snk_image_t *im, const snk_ctx_t *ctx);
uint64_t snk_image_ct(snk_image_t *im, const snk_ctx_t *ctx, const snk_ct_t *ct);
size_t snk_ct_bytes(const snk_ctx_t *ctx, int level);
void snk_ct_write(const snk_ctx_t *ctx, const snk_ct_t *ct, uint8_t *dst);
int snk_ct_read(const snk_ctx_t *ctx, const uint8_t *src, snk_ct_t *ct);
uint64_t snk_image_pt(snk_image_t *im, const snk_ctx_t *ctx, const snk_pt_t *pt);
size_t snk_pt_bytes(const snk_ctx_t *ctx, int level, int special);
uint64_t snk_image_key(snk_image_t *im, const snk_ctx_t *ctx, const snk_key_t *key);
uint64_t snk_image_keydir(snk_image_t *im, int count, const uint32_t *galois,
                          const uint64_t *key_addr);

#ifdef __cplusplus
}
#endif

#endif
