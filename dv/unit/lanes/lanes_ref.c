/* Reference arithmetic for the lanes, automorphism and base converter tests. */
#include <stdint.h>
#include <stdlib.h>
#include <string.h>

#ifdef __cplusplus
extern "C" {
#endif

typedef unsigned __int128 u128;

#define MAX_LOG_N 16
#define MAX_LIMBS 8
#define MAX_SOURCES 32

static uint64_t mul_mod(uint64_t x, uint64_t y, uint64_t m) { return (uint64_t)(((u128)x * y) % m); }

static uint64_t pow_mod(uint64_t base, uint64_t exponent, uint64_t m) {
  uint64_t result = 1 % m;
  base %= m;
  while (exponent) {
    if (exponent & 1) result = mul_mod(result, base, m);
    base = mul_mod(base, base, m);
    exponent >>= 1;
  }
  return result;
}

static int is_prime(uint64_t n) {
  if (n < 2) return 0;
  if (n % 2 == 0) return n == 2;
  for (uint64_t d = 3; d * d <= n; d += 2)
    if (n % d == 0) return 0;
  return 1;
}

/* Primes of the engine: q = 1 mod 2^17 in (2^35, 2^36), counted from either end */
uint64_t ref_prime(int index, int from_top) {
  const uint64_t step = 1ull << 17;
  uint64_t candidate = from_top ? (1ull << 36) - step + 1 : (1ull << 35) + 1;
  int found = -1;
  for (;;) {
    if (is_prime(candidate) && ++found == index) return candidate;
    candidate = from_top ? candidate - step : candidate + step;
  }
}

uint64_t ref_mu(uint64_t q) { return (uint64_t)(((u128)1 << 72) / q); }

/* Limbs in coefficient and evaluation form */
static uint64_t coeffs[MAX_LIMBS][1 << MAX_LOG_N];
static uint64_t evals[MAX_LIMBS][1 << MAX_LOG_N];
static int limb_log_n[MAX_LIMBS];
static uint64_t limb_q[MAX_LIMBS];
static uint64_t rng_state = 1;

static uint64_t next_random(void) {
  rng_state ^= rng_state << 13;
  rng_state ^= rng_state >> 7;
  rng_state ^= rng_state << 17;
  return rng_state;
}

static uint32_t reverse_bits(uint32_t value, int width) {
  uint32_t result = 0;
  for (int b = 0; b < width; b++) result |= ((value >> b) & 1u) << (width - 1 - b);
  return result;
}

/* A primitive 2N-th root of unity */
static uint64_t find_psi(uint64_t q, int log_n) {
  uint64_t n = 1ull << log_n;
  for (uint64_t x = 2;; x++) {
    uint64_t psi = pow_mod(x, (q - 1) / (2 * n), q);
    if (pow_mod(psi, n, q) == q - 1) return psi;
  }
}

/* A[j] = sum_i a_i psi^((2 brev(j) + 1) i): twist by psi^i, cyclic FFT, bit-reversed output */
static void forward_ntt(const uint64_t *a, uint64_t *out, int log_n, uint64_t q) {
  uint32_t n = 1u << log_n;
  uint64_t psi = find_psi(q, log_n);
  uint64_t omega = mul_mod(psi, psi, q);
  uint64_t *x = (uint64_t *)malloc(sizeof(uint64_t) * n);
  uint64_t twist = 1;
  for (uint32_t i = 0; i < n; i++) {
    x[reverse_bits(i, log_n)] = mul_mod(a[i], twist, q);
    twist = mul_mod(twist, psi, q);
  }
  for (uint32_t len = 2; len <= n; len <<= 1) {
    uint64_t w_len = pow_mod(omega, n / len, q);
    for (uint32_t start = 0; start < n; start += len) {
      uint64_t w = 1;
      for (uint32_t k = 0; k < len / 2; k++) {
        uint64_t u = x[start + k];
        uint64_t v = mul_mod(x[start + k + len / 2], w, q);
        x[start + k] = (u + v) % q;
        x[start + k + len / 2] = (u + q - v) % q;
        w = mul_mod(w, w_len, q);
      }
    }
  }
  for (uint32_t j = 0; j < n; j++) out[j] = x[reverse_bits(j, log_n)];
  free(x);
}

void ref_limb_random(int id, int log_n, uint64_t q, int seed) {
  uint32_t n = 1u << log_n;
  rng_state = 0x9e3779b97f4a7c15ull ^ ((uint64_t)(uint32_t)seed * 0x100000001b3ull) ^ (uint64_t)id;
  if (rng_state == 0) rng_state = 1;
  limb_log_n[id] = log_n;
  limb_q[id] = q;
  for (uint32_t i = 0; i < n; i++) coeffs[id][i] = next_random() % q;
  forward_ntt(coeffs[id], evals[id], log_n, q);
}

uint64_t ref_limb_eval(int id, int index) { return evals[id][index]; }

/* sigma_g in coefficient form: a_i X^i -> a_i X^(i g mod 2N), negated past N */
void ref_limb_automorph(int dst_id, int src_id, int galois) {
  int log_n = limb_log_n[src_id];
  uint64_t n = 1ull << log_n;
  uint64_t q = limb_q[src_id];
  limb_log_n[dst_id] = log_n;
  limb_q[dst_id] = q;
  for (uint64_t i = 0; i < n; i++) {
    uint64_t power = (i * (uint64_t)galois) % (2 * n);
    uint64_t value = coeffs[src_id][i];
    if (power >= n) {
      coeffs[dst_id][power - n] = value ? q - value : 0;
    } else {
      coeffs[dst_id][power] = value;
    }
  }
  forward_ntt(coeffs[dst_id], evals[dst_id], log_n, q);
}

/* Lane operations, numbered as in the package */
uint64_t ref_lane_op(int op, uint64_t a, uint64_t b, uint64_t c, uint64_t k, uint64_t q) {
  switch (op) {
    case 0: return a % q;
    case 1: return (a + b) % q;
    case 2: return (a + q - b) % q;
    case 3: return mul_mod(a, b, q);
    case 4: return (mul_mod(a, b, q) + c) % q;
    case 5: return mul_mod(a, k, q);
    case 6: return (mul_mod(a, k, q) + c) % q;
    case 7: return mul_mod((a + q - b) % q, k, q);
    case 8: return (a + k) % q;
    case 9: return (q - a % q) % q;
    default: return ~0ull;
  }
}

/* Tensor product of one coefficient: result 0 and 1 of op 10 are a0 b0 and a1 b1, result 0 of
   op 11 is a0 b1 + a1 b0 */
uint64_t ref_tensor(int op, int result, uint64_t a0, uint64_t b0, uint64_t a1, uint64_t b1,
                    uint64_t q) {
  if (op == 10) return result ? (uint64_t)(((u128)a1 * b1) % q) : (uint64_t)(((u128)a0 * b0) % q);
  if (op == 11 && result == 0) return (uint64_t)(((u128)a0 * b1 + (u128)a1 * b0) % q);
  return ~0ull;
}

/* Base conversion: the host's table and the centred sum computed directly */
static uint64_t conv_t;
static uint64_t conv_moduli[MAX_SOURCES];
static int conv_count;
static uint64_t conv_values[MAX_SOURCES];

void ref_bconv_begin(uint64_t t, int count) {
  conv_t = t;
  conv_count = count;
}

void ref_bconv_modulus(int index, uint64_t s) { conv_moduli[index] = s; }

/* Word 0 is M mod t, word 1 + i is (M / s_i) mod t */
uint64_t ref_bconv_table(int word) {
  uint64_t product = 1 % conv_t;
  for (int i = 0; i < conv_count; i++)
    if (i != word - 1) product = mul_mod(product, conv_moduli[i] % conv_t, conv_t);
  return product;
}

void ref_bconv_value(int index, uint64_t v) { conv_values[index] = v; }

uint64_t ref_bconv_result(void) {
  u128 sum = 0;
  for (int i = 0; i < conv_count; i++) {
    uint64_t s = conv_moduli[i];
    int64_t centred = (int64_t)conv_values[i];
    if (2 * conv_values[i] > s) centred -= (int64_t)s;
    uint64_t other = 1 % conv_t;
    for (int j = 0; j < conv_count; j++)
      if (j != i) other = mul_mod(other, conv_moduli[j] % conv_t, conv_t);
    int64_t reduced = centred % (int64_t)conv_t;
    if (reduced < 0) reduced += (int64_t)conv_t;
    sum += (u128)mul_mod((uint64_t)reduced, other, conv_t);
  }
  return (uint64_t)(sum % conv_t);
}

#ifdef __cplusplus
}
#endif
