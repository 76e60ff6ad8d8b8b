// Micro-op interpreter for the expander testbench, with the reference model's cases as stimulus
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "snk_model_dpi.h"
#include "svdpi.h"

#ifdef __cplusplus
extern "C" {
#endif

typedef uint64_t u64;
typedef unsigned __int128 u128_t;

// Testbench build of the expander
// Build of the expander under test, set by exp_init
static int LANES = 32;
static int BANKS = 16;
static int BANK_ROWS = 4096;
static int SPAD_ROWS = 16 * 4096;
#define MAX_LANES 64
#define MAX_PRIMES 64
#define MAX_N 16384
#define IMAGE_BASE 0x10000000ull

static u64 (*spad)[MAX_LANES];
static uint8_t *mem;
static uint8_t *pristine;
static u64 mem_size;
static int failures;
static int model = -1;

#define FAIL(...)                              \
  do {                                         \
    if (failures < 20) {                       \
      printf("expand_model: " __VA_ARGS__);    \
      printf("\n");                            \
    }                                          \
    failures++;                                \
  } while (0)

// Modular arithmetic. Operands below the modulus take a Barrett reduction or a
// conditional subtraction, which give the remainder of the division exactly; any
// other operand still takes the division, so a word at or above its prime gives
// the same result as before. The 128-bit division took a fifth of the test's time.
static u64 barrett_q, barrett_mu;
static int barrett_bits;

static u64 mulmod(u64 a, u64 b, u64 q) {
  if (a >= q || b >= q || q >> 62) return (u64)(((u128_t)a * b) % q);
  if (q != barrett_q) {
    barrett_q = q;
    barrett_bits = 64 - __builtin_clzll(q);
    barrett_mu = (u64)(((u128_t)1 << (2 * barrett_bits)) / q);
  }

  // With q of n bits and x below 2^2n the estimate leaves less than 3q
  u128_t x = (u128_t)a * b;
  u64 t = (u64)(((x >> (barrett_bits - 1)) * barrett_mu) >> (barrett_bits + 1));
  u64 r = (u64)(x - (u128_t)t * q);
  while (r >= q) r -= q;
  return r;
}
static u64 addmod(u64 a, u64 b, u64 q) {
  if (a >= q || b >= q || q >> 63) return (a + b) % q;
  u64 s = a + b;
  return s >= q ? s - q : s;
}
static u64 submod(u64 a, u64 b, u64 q) {
  if (a >= q || b >= q || q >> 63) return (a + q - b) % q;
  return a >= b ? a - b : a + q - b;
}
static u64 powmod(u64 a, u64 e, u64 q) {
  u64 r = 1;
  a %= q;
  while (e) {
    if (e & 1) r = mulmod(r, a, q);
    a = mulmod(a, a, q);
    e >>= 1;
  }
  return r;
}
static u64 invmod(u64 a, u64 q) { return powmod(a, q - 2, q); }

static unsigned brev(unsigned x, int bits) {
  x = ((x >> 1) & 0x55555555u) | ((x & 0x55555555u) << 1);
  x = ((x >> 2) & 0x33333333u) | ((x & 0x33333333u) << 2);
  x = ((x >> 4) & 0x0f0f0f0fu) | ((x & 0x0f0f0f0fu) << 4);
  x = ((x >> 8) & 0x00ff00ffu) | ((x & 0x00ff00ffu) << 8);
  x = (x >> 16) | (x << 16);
  return bits > 0 ? x >> (32 - bits) : 0;
}

// Twiddle table psi^brev(k) of one transform size. We keep every table we have
// built, because a power per butterfly group took most of the test's run time.
#define MAX_TWIDDLE_TABLES 256
typedef struct {
  u64 q, psi;
  int log_n;
  u64 *w;
} twiddle_t;
static twiddle_t twiddle_tables[MAX_TWIDDLE_TABLES];
static int num_twiddle_tables;

static const u64 *twiddles(u64 q, u64 psi, int log_n) {
  for (int i = 0; i < num_twiddle_tables; i++) {
    const twiddle_t *t = &twiddle_tables[i];
    if (t->q == q && t->psi == psi && t->log_n == log_n) return t->w;
  }
  if (num_twiddle_tables == MAX_TWIDDLE_TABLES) {
    for (int i = 0; i < num_twiddle_tables; i++) free(twiddle_tables[i].w);
    num_twiddle_tables = 0;
  }

  int n = 1 << log_n;
  u64 *power = (u64 *)malloc(sizeof(u64) * (size_t)n);
  u64 *w = (u64 *)malloc(sizeof(u64) * (size_t)n);
  if (!power || !w) {
    fprintf(stderr, "expand_model: out of memory for twiddles\n");
    exit(1);
  }
  power[0] = powmod(psi, 0, q);
  for (int k = 1; k < n; k++) power[k] = mulmod(power[k - 1], psi % q, q);
  for (int k = 0; k < n; k++) w[k] = power[brev((unsigned)k, log_n)];
  free(power);

  twiddle_t *t = &twiddle_tables[num_twiddle_tables++];
  t->q = q;
  t->psi = psi;
  t->log_n = log_n;
  t->w = w;
  return w;
}

// Prime table as filled by the expander
typedef struct {
  u64 q, mu, psi, psi_inv, n_inv;
} prime_t;
static prime_t filled[MAX_PRIMES];
static int filled_valid[MAX_PRIMES];

// Negacyclic NTT, output in bit-reversed order: A[j] = a(psi^(2 brev(j) + 1))
static void ntt_forward(u64 *a, int log_n, u64 q, u64 psi) {
  int n = 1 << log_n;
  const u64 *table = twiddles(q, psi, log_n);
  for (int m = 1, t = n; m < n; m <<= 1) {
    t >>= 1;
    for (int i = 0; i < m; i++) {
      u64 w = table[m + i];
      for (int j = 2 * i * t; j < 2 * i * t + t; j++) {
        u64 u = a[j], v = mulmod(a[j + t], w, q);
        a[j] = addmod(u, v, q);
        a[j + t] = submod(u, v, q);
      }
    }
  }
}

static void ntt_inverse(u64 *a, int log_n, u64 q, u64 psi) {
  int n = 1 << log_n;
  u64 psi_inv = invmod(psi, q);
  const u64 *table = twiddles(q, psi_inv, log_n);
  for (int m = n >> 1, t = 1; m >= 1; m >>= 1, t <<= 1) {
    for (int i = 0; i < m; i++) {
      u64 w = table[m + i];
      for (int j = 2 * i * t; j < 2 * i * t + t; j++) {
        u64 u = a[j], v = a[j + t];
        a[j] = addmod(u, v, q);
        a[j + t] = mulmod(submod(u, v, q), w, q);
      }
    }
  }
  u64 n_inv = invmod((u64)n, q);
  for (int j = 0; j < n; j++) a[j] = mulmod(a[j], n_inv, q);
}

// The transform above against its definition on a small ring
static void ntt_self_check(void) {
  const int log_n = 4, n = 16;
  u64 q = 97, psi = 0;
  for (u64 g = 2;; g++) {
    psi = powmod(g, (q - 1) / 32, q);
    if (powmod(psi, 16, q) == q - 1) break;
  }
  u64 a[16], b[16];
  for (int i = 0; i < n; i++) a[i] = b[i] = (u64)(i * 7 + 3) % q;
  ntt_forward(b, log_n, q, psi);
  for (int j = 0; j < n; j++) {
    u64 x = powmod(psi, 2 * brev(j, log_n) + 1, q), sum = 0;
    for (int i = n - 1; i >= 0; i--) sum = addmod(mulmod(sum, x, q), a[i], q);
    if (sum != b[j]) FAIL("NTT self-check differs at %d", j);
  }
  ntt_inverse(b, log_n, q, psi);
  for (int i = 0; i < n; i++)
    if (a[i] != b[i]) FAIL("inverse NTT self-check differs at %d", i);
}

// Automorphism in evaluation form, on the words [first, end) of b
static void automorphism(const u64 *a, u64 *b, int log_n, u64 g, int first, int end) {
  u64 two_n_mask = 2 * ((u64)1 << log_n) - 1;
  if (end > 1 << log_n) end = 1 << log_n;
  for (int j = first; j < end; j++) {
    u64 e = ((2 * (u64)brev(j, log_n) + 1) * g) & two_n_mask;
    b[j] = a[brev((unsigned)((e - 1) / 2), log_n)];
  }
}

// Packed 36-bit coefficients in the device image
static int in_image(u64 addr, u64 bytes) {
  return addr >= IMAGE_BASE && addr + bytes <= IMAGE_BASE + mem_size;
}
#define WORD_MASK ((1ull << 36) - 1)

// A word spans the five or six bytes that hold its 36 bits, and no others
static u64 mem_get(u64 base, u64 k) {
  u64 bit = (base - IMAGE_BASE) * 8 + k * 36;
  const uint8_t *p = mem + bit / 8;
  int shift = (int)(bit % 8);
  u64 v = 0;
  for (int i = 0; 8 * i < shift + 36; i++) v |= (u64)p[i] << (8 * i);
  return (v >> shift) & WORD_MASK;
}
static void mem_put(u64 base, u64 k, u64 v) {
  u64 bit = (base - IMAGE_BASE) * 8 + k * 36;
  uint8_t *p = mem + bit / 8;
  int shift = (int)(bit % 8);
  u64 mask = WORD_MASK << shift;
  u64 bits = (v << shift) & mask;
  for (int i = 0; 8 * i < shift + 36; i++) {
    uint8_t byte_mask = (uint8_t)(mask >> (8 * i));
    p[i] = (uint8_t)((p[i] & ~byte_mask) | ((bits >> (8 * i)) & byte_mask));
  }
}

static int uops_seen, uops_after_flush, flushed;
static int cur_unit, cur_op, cur_prime;



// Micro-op interpreter
enum { UNIT_DMA_RD, UNIT_DMA_WR, UNIT_NTT, UNIT_LANES, UNIT_BCONV };

typedef struct {
  int valid, last, block, region, row;
} operand_t;

static operand_t unpack_operand(int word) {
  operand_t o = {(word >> 31) & 1, (word >> 30) & 1, (word >> 29) & 1, (word >> 22) & 0x7f,
                 word & 0x3fffff};
  return o;
}

static u64 limb_buf[3][MAX_N];

// Whole limb into out; words of rows [check_first, check_end) are checked against q
static int check_first, check_end = 1 << 30;

static void read_limb(int row, int log_n, u64 *out, u64 q) {
  int rows = (1 << log_n) / LANES;
  if (row + rows > SPAD_ROWS) {
    FAIL("limb at row %d runs past the scratchpad", row);
    return;
  }
  for (int r = 0; r < rows; r++)
    for (int l = 0; l < LANES; l++) {
      u64 v = spad[row + r][l];
                  if (q && v >= q && r >= check_first && r < check_end)
        FAIL("micro-op %d (unit %d, op %d, prime %d) reads word %llx at row %d, not below its prime",
             uops_seen, cur_unit, cur_op, cur_prime, (unsigned long long)v, row + r);
      out[r * LANES + l] = v;
    }
}

static void write_rows(int row, int first, int count, const u64 *in) {
  for (int r = first; r < first + count; r++) {
    if (row + r >= SPAD_ROWS) {
      FAIL("write past the scratchpad at row %d", row + r);
      return;
    }
    for (int l = 0; l < LANES; l++) spad[row + r][l] = in[r * LANES + l];
  }
}

// Region liveness as the scoreboard keeps it: a write makes a region live, a
// read marked last kills it unless the same micro-op rewrites it unmarked
#define NUM_REGIONS 128
static int live[NUM_REGIONS];

static void track_liveness(const operand_t *src, const operand_t *dst) {
  for (int k = 0; k < 4; k++)
    if (src[k].valid && !live[src[k].region])
      FAIL("micro-op %d reads region %d after its last reader", uops_seen, src[k].region);
  for (int k = 0; k < 6; k++) {
    const operand_t *o = k < 4 ? &src[k] : &dst[k - 4];
    if (!o->valid || !o->last) continue;
    int keep = 0;
    for (int j = 0; j < 2; j++) keep |= dst[j].valid && !dst[j].last && dst[j].region == o->region;
    if (!keep) live[o->region] = 0;
  }
  for (int j = 0; j < 2; j++)
    if (dst[j].valid && !dst[j].last) live[dst[j].region] = 1;
}

static int bank_of(int row) { return row / BANK_ROWS; }

int exp_uop(int unit, int op, int prime, int log_n, int first_row, int num_rows, int s0, int s1,
            int s2, int s3, int d0, int d1, int galois_el, long long imm, int count,
            long long mem_addr) {
  operand_t src[4] = {unpack_operand(s0), unpack_operand(s1), unpack_operand(s2), unpack_operand(s3)};
  operand_t dst[2] = {unpack_operand(d0), unpack_operand(d1)};
  int n = 1 << log_n, rows = n / LANES;
  int before = failures;
      uops_seen++;
  if (getenv("EXP_TRACE"))
    printf("uop %d u%d op%d p%d fr%d nr%d s0 %d/%d s1 %d/%d s2 %d/%d d0 %d/%d d1 %d g%d imm%lld addr %llx\n",
           uops_seen, unit, op, prime, first_row, num_rows, src[0].region, src[0].row, src[1].region,
           src[1].row, src[2].region, src[2].row, dst[0].region, dst[0].row, dst[1].row, galois_el, imm,
           (unsigned long long)mem_addr);
  cur_unit = unit;
  cur_op = op;
  cur_prime = prime;
  if (flushed) uops_after_flush++;
  track_liveness(src, dst);
  // A block operand is a ring entry: the destination of a load, or src[1] of a lane micro-op
  for (int k = 0; k < 6; k++) {
    const operand_t *o = k < 4 ? &src[k] : &dst[k - 4];
    int allowed = (unit == UNIT_DMA_RD && k == 4) || (unit == UNIT_LANES && k == 1);
    if (o->valid && o->block && !allowed)
      FAIL("micro-op %d (unit %d) names a block operand at operand %d", uops_seen, unit, k);
  }
  if (unit == UNIT_DMA_RD && dst[0].valid && dst[0].block && first_row != 0)
    FAIL("micro-op %d loads a block with first row %d", uops_seen, first_row);
  if (!filled_valid[prime]) FAIL("micro-op %d (unit %d, op %d) names prime %d before the table holds it", uops_seen, unit, op, prime);
  u64 q = filled[prime].q;
  if (first_row + num_rows > rows || num_rows <= 0) FAIL("row range %d+%d outside the limb", first_row, num_rows);

  switch (unit) {
    case UNIT_DMA_RD: {
      if (!dst[0].valid) FAIL("load without destination");
      if (mem_addr % 64 || (num_rows * LANES) % 128) FAIL("load misaligned");
      for (int r = 0; r < num_rows; r++)
        for (int l = 0; l < LANES; l++) {
          u64 row = dst[0].row + first_row + r;
          if (row >= SPAD_ROWS || !in_image((u64)mem_addr, (u64)(r + 1) * LANES * 36 / 8)) {
            FAIL("load out of range");
            return 1;
          }
          spad[row][l] = mem_get((u64)mem_addr, (u64)r * LANES + l);
        }
      break;
    }
    case UNIT_DMA_WR: {
      if (!src[0].valid) FAIL("store without source");
      if (mem_addr % 64 || (num_rows * LANES) % 128) FAIL("store misaligned");
      if (!in_image((u64)mem_addr, (u64)num_rows * LANES * 36 / 8)) {
        FAIL("store out of range");
        return 1;
      }
      for (int r = 0; r < num_rows; r++)
        for (int l = 0; l < LANES; l++) {
          u64 v = spad[src[0].row + first_row + r][l];
          if (v >= q) FAIL("stored word not below its prime");
          mem_put((u64)mem_addr, (u64)r * LANES + l, v);
        }
      break;
    }
    case UNIT_NTT: {
      if (!src[0].valid || !dst[0].valid || !dst[1].valid) FAIL("NTT operand missing");
      if (bank_of(src[0].row) == bank_of(dst[0].row) || bank_of(src[0].row) == bank_of(dst[1].row) ||
          bank_of(dst[0].row) == bank_of(dst[1].row))
        FAIL("NTT source %d, destination %d and scratch %d share a bank", src[0].row, dst[0].row,
             dst[1].row);
      read_limb(src[0].row, log_n, limb_buf[0], q);
      if (op == 0)
        ntt_forward(limb_buf[0], log_n, q, filled[prime].psi);
      else
        ntt_inverse(limb_buf[0], log_n, q, filled[prime].psi);
      write_rows(dst[0].row, 0, rows, limb_buf[0]);
      break;
    }
        case UNIT_LANES: {
      check_first = first_row;
      check_end = first_row + num_rows;
            static u64 a[MAX_N], b[MAX_N], c[MAX_N], d[MAX_N];
      if (op == 10 || op == 11) {
        // Tensor step of a MUL: a0, b0, a1 and b1 in src[0] to src[3], read directly
        static u64 in[4][MAX_N], d2[MAX_N];
        int missing = !dst[0].valid || (op == 10 && !dst[1].valid);
        for (int k = 0; k < 4; k++) missing |= !src[k].valid || src[k].block;
        if (missing) {
          FAIL("tensor micro-op %d lacks an operand", uops_seen);
          check_first = 0;
          check_end = 1 << 30;
          break;
        }
        if (galois_el != 1) FAIL("tensor micro-op %d with Galois element %d", uops_seen, galois_el);
        for (int k = 0; k < 4; k++) read_limb(src[k].row, log_n, in[k], q);
        read_limb(dst[0].row, log_n, d, 0);
        if (op == 10) read_limb(dst[1].row, log_n, d2, 0);
        for (int x = first_row * LANES; x < (first_row + num_rows) * LANES; x++) {
          if (op == 11) {
            d[x] = addmod(mulmod(in[0][x], in[3][x], q), mulmod(in[2][x], in[1][x], q), q);
          } else {
            d[x] = mulmod(in[0][x], in[1][x], q);
            d2[x] = mulmod(in[2][x], in[3][x], q);
          }
        }
        write_rows(dst[0].row, first_row, num_rows, d);
        if (op == 10) write_rows(dst[1].row, first_row, num_rows, d2);
        check_first = 0;
        check_end = 1 << 30;
        break;
      }
      if ((u64)imm >= q && op >= 5 && op <= 8) FAIL("immediate not below its prime");
      read_limb(src[0].row, log_n, limb_buf[0], q);
      automorphism(limb_buf[0], a, log_n, (u64)galois_el, first_row * LANES, (first_row + num_rows) * LANES);
      if (src[1].valid && src[1].block) {
        // One block at its own row, read for the micro-op's rows
        for (int r = 0; r < num_rows; r++)
          for (int l = 0; l < LANES; l++) {
            u64 v = spad[src[1].row + r][l];
            if (v >= q) FAIL("micro-op %d reads block word %llx at row %d, not below its prime", uops_seen,
                             (unsigned long long)v, src[1].row + r);
            b[(first_row + r) * LANES + l] = v;
          }
      } else if (src[1].valid) {
        read_limb(src[1].row, log_n, b, q);
      }
      if (src[2].valid) read_limb(src[2].row, log_n, c, q);
      if (((op == 1 || op == 2 || op == 3 || op == 4 || op == 7) && !src[1].valid) ||
          ((op == 4 || op == 6) && !src[2].valid))
        FAIL("lane op %d operand missing", op);
      read_limb(dst[0].row, log_n, d, 0);
      for (int x = first_row * LANES; x < (first_row + num_rows) * LANES; x++) {
        u64 k = (u64)imm;
        switch (op) {
          case 0: d[x] = a[x]; break;
          case 1: d[x] = addmod(a[x], b[x], q); break;
          case 2: d[x] = submod(a[x], b[x], q); break;
          case 3: d[x] = mulmod(a[x], b[x], q); break;
          case 4: d[x] = addmod(c[x], mulmod(a[x], b[x], q), q); break;
          case 5: d[x] = mulmod(a[x], k, q); break;
          case 6: d[x] = addmod(c[x], mulmod(a[x], k, q), q); break;
          case 7: d[x] = mulmod(submod(a[x], b[x], q), k, q); break;
          case 8: d[x] = addmod(a[x], k, q); break;
          case 9: d[x] = submod(0, a[x], q); break;
          default: FAIL("unknown lane op %d", op);
        }
      }
            write_rows(dst[0].row, first_row, num_rows, d);
      check_first = 0;
      check_end = 1 << 30;
      break;
    }
    case UNIT_BCONV: {
            static u64 y[MAX_N], table[MAX_N];
      int tw = 0;
            for (int r = 0; r < rows && tw < MAX_N; r++)
        for (int l = 0; l < LANES; l++) table[tw++] = spad[src[1].row + r][l];
      if (count < 1 || (op == 0 && imm + count + 1 > tw)) {
        FAIL("conversion table index %lld out of range", imm);
        break;
      }
      if (op == 1) {
        // One source limb i into the partial sum of the target: e_i = v*[M/s_i] - c_i*[M]
        int offset = (int)(imm & 0xffff), i = (int)((imm >> 16) & 0x1f);
        if (i >= count || offset + count + 1 > tw) {
          FAIL("accumulating conversion with source %d of %d at offset %d", i, count, offset);
          break;
        }
        if (src[2].valid && src[2].row != dst[0].row) FAIL("partial sum read and written at different rows");
        u64 s_i = table[i], m_t = table[offset], w = table[offset + 1 + i];
        for (int x = first_row * LANES; x < (first_row + num_rows) * LANES; x++) {
          u64 v = spad[src[0].row + x / LANES][x % LANES];
          if (v >= s_i) FAIL("conversion source word not below its modulus");
          u64 e = submod(mulmod(v % q, w, q), v > (s_i - 1) / 2 ? m_t : 0, q);
          u64 p = 0;
          if (src[2].valid) {
            p = spad[src[2].row + x / LANES][x % LANES];
            if (p >= q) FAIL("partial sum word not below its prime");
          }
          y[x] = addmod(p, e, q);
        }
        write_rows(dst[0].row, first_row, num_rows, y);
        break;
      }
      u64 m = table[imm];
      for (int x = 0; x < n; x++) {
        u64 sum = 0, big = 0;
        for (int i = 0; i < count; i++) {
          u64 s = table[i], v = spad[src[0].row + i * rows + x / LANES][x % LANES];
          if (v >= s) FAIL("conversion source word not below its modulus");
          sum = addmod(sum, mulmod(v % q, table[imm + 1 + i], q), q);
          if (v > (s - 1) / 2) big++;
        }
        y[x] = submod(sum, mulmod(big, m, q), q);
      }
      write_rows(dst[0].row, first_row, num_rows, y);
      break;
    }
    default: FAIL("unknown unit %d", unit);
  }
  return failures != before;
}

void exp_prime(int idx, long long q, long long mu, long long psi, long long psi_inv, long long n_inv) {
  filled[idx].q = (u64)q;
  filled[idx].mu = (u64)mu;
  filled[idx].psi = (u64)psi;
  filled[idx].psi_inv = (u64)psi_inv;
  filled[idx].n_inv = (u64)n_inv;
  filled_valid[idx] = 1;
}

void exp_flush(void) { flushed = 1; }

void exp_mem_read(long long addr, svBitVecVal *data) {
  for (int w = 0; w < 16; w++) {
    u64 a = (u64)addr + 4 * w;
    if (!in_image(a, 4)) {
      data[w] = 0;
      continue;
    }
    const uint8_t *p = mem + (a - IMAGE_BASE);
    data[w] = (svBitVecVal)(p[0] | p[1] << 8 | p[2] << 16 | (uint32_t)p[3] << 24);
  }
}

// Cases of the rotation sum, built by the reference model
typedef struct {
  int log_n, top, special, dnum, level, rotations, outputs, rescale, unit_weights, bad_keydir;
    long long rot[16];
  int conj[16];
  int capacity;
  int patch;
  // Layer geometry; height 0 makes the case a rotation sum
  int height, width, channels_in, channels_out, gap, kernel, stride, depthwise;
  // Workspace bytes that PATCH_WS_SIZE writes into the descriptor
  long long ws_size;
  // Output 0 placed out_shift bytes past the input, when over_input is set
  int over_input;
  long long out_shift;
  // A MUL of A at level and B at level_b, or a square; RELIN marks flipped on an entry or key
  int mul, level_b, square, mark_entry, mark_key;
} case_t;

// Image faults the model does not make; each names the status it must end with
enum { PATCH_NONE, PATCH_EVEN_KEYDIR, PATCH_NO_ROTATIONS, PATCH_TOO_MANY_OUTPUTS, PATCH_CTX_ALPHA,
       PATCH_CT_LOG_N, PATCH_WEIGHT_SPECIAL, PATCH_SMALL_WORKSPACE, PATCH_KEY_HEADER,
       PATCH_WS_SIZE, PATCH_WEIGHT_LOG_N, PATCH_GROUP_MASK_LIMBS };
static const int patch_status[] = {0, 5, 1, 1, 1, 1, 1, 3, 5, 0, 1, 1};

static const case_t cases[] = {
    // Two outputs; rotation by 1, by 0, by slots-1 and conjugation; short final digit; rescale
    {12, 2, 2, 2, 2, 4, 2, 1, 0, -1, {1, 0, 2047, 0}, {0, 0, 0, 1}, 0},
    // Unit weights, one digit, no rescale
    {12, 2, 3, 1, 2, 2, 1, 0, 1, -1, {3, 5}, {0, 0}, 0},
    // Input below the key level, three digits with a short last one, rescale
    {12, 4, 2, 3, 2, 3, 1, 1, 0, -1, {7, 0, 1}, {0, 0, 0}, 0},
    // Corrupted Galois element in the key directory
    {12, 2, 2, 2, 2, 2, 1, 0, 0, 1, {1, 2}, {0, 0}, 0},
    // Rescale at level 0
    {12, 2, 2, 2, 0, 1, 1, 1, 0, -1, {1}, {0}, 0},
    // Twelve Q and four special limbs of 2^14 with two outputs fit the testbench scratchpad only
    // with the c1 coefficient limbs and the special accumulators spilled
    {14, 11, 4, 3, 11, 1, 2, 1, 0, -1, {1}, {0}, 0},
    // Only a rotation by 0
    {12, 2, 2, 2, 1, 1, 1, 1, 0, -1, {0}, {0}, 0},
        // Three outputs of three rotations, dnum 2 at the top level, no rescale
    {12, 3, 2, 2, 3, 3, 3, 0, 0, -1, {1, 2, 3}, {0, 0, 0}, 0},
    // More outputs than rotations: weights after ModDown, with a rotation by 0, rescale
    {12, 2, 2, 2, 2, 2, 3, 1, 0, -1, {1, 0}, {0, 0}, 0},
    // Weights after ModDown with conjugation and no rescale
    {12, 3, 2, 3, 3, 2, 4, 0, 0, -1, {0, 5}, {1, 0}, 0},
    // Two blocks a limb: rotation by 1, by 0 and conjugation, two outputs, rescale
    {13, 2, 2, 2, 2, 3, 2, 1, 0, -1, {1, 0, 0}, {0, 0, 1}, 0},
    // Four blocks a limb with rotation by slots-1
    {14, 1, 1, 1, 1, 2, 1, 1, 0, -1, {1, 8191}, {0, 0}, 0},
        // Two blocks a limb with weights after ModDown
    {13, 2, 2, 2, 2, 2, 3, 0, 0, -1, {0, 3}, {0, 0}, 0},
        // Four blocks a limb, eight Q and four special limbs, two digits
    {14, 7, 4, 2, 7, 1, 1, 1, 0, -1, {1}, {0}, 0},
    // Level 0 without rescale; all limbs but the special ones sit in one digit
    {12, 2, 2, 2, 0, 2, 1, 0, 0, -1, {1, 0}, {0, 0}, 0},
    // Level 0 with weights after ModDown and a rotation by 0 last
    {12, 2, 2, 2, 0, 2, 3, 0, 0, -1, {3, 0}, {0, 0}, 0},
        // Ten outputs of ten rotations, weights before ModDown fill a whole ring set
    {12, 1, 1, 1, 1, 10, 10, 0, 0, -1, {0, 1, 2, 3, 4, 5, 6, 7, 8, 9}, {0}, 0},
    // Twelve outputs of two rotations, weights after ModDown, rescale
    {12, 2, 2, 2, 2, 2, 12, 1, 0, -1, {1, 0}, {0, 0}, 0},
    // Nine weights before ModDown with four digits do not fit one ring set, so the call runs
    // streamed in groups of outputs
    {12, 3, 1, 4, 3, 9, 9, 0, 0, -1, {1, 2, 3, 4, 5, 6, 7, 8, 9}, {0}, 0},
    // Faults in the descriptor, context, input header, key directory and weight header
    {12, 2, 2, 2, 2, 2, 1, 0, 0, -1, {1, 2}, {0, 0}, 0, PATCH_EVEN_KEYDIR},
    {12, 2, 2, 2, 2, 2, 1, 0, 0, -1, {1, 2}, {0, 0}, 0, PATCH_NO_ROTATIONS},
    {12, 2, 2, 2, 2, 2, 1, 0, 0, -1, {1, 2}, {0, 0}, 0, PATCH_TOO_MANY_OUTPUTS},
    {12, 2, 2, 2, 2, 2, 1, 0, 0, -1, {1, 2}, {0, 0}, 0, PATCH_CTX_ALPHA},
    {12, 2, 2, 2, 2, 2, 1, 0, 0, -1, {1, 2}, {0, 0}, 0, PATCH_CT_LOG_N},
    {12, 2, 2, 2, 2, 2, 1, 0, 0, -1, {1, 2}, {0, 0}, 0, PATCH_WEIGHT_SPECIAL},
    // Layers: 3x3 stride 2, stride 1 with gap 2, two groups, depthwise, and 5x5 depthwise stride 2
    {12, 3, 2, 2, 3, 0, 0, 0, 0, -1, {0}, {0}, 0, 0, 8, 8, 4, 8, 1, 3, 2, 0},
    {12, 3, 2, 2, 3, 0, 0, 0, 0, -1, {0}, {0}, 0, 0, 4, 4, 8, 8, 2, 3, 1, 0},
    {12, 3, 2, 2, 3, 0, 0, 0, 0, -1, {0}, {0}, 0, 0, 4, 4, 16, 16, 1, 3, 1, 0},
    {12, 3, 2, 2, 3, 0, 0, 0, 0, -1, {0}, {0}, 0, 0, 8, 8, 8, 8, 1, 3, 1, 1},
    {12, 4, 2, 3, 3, 0, 0, 0, 0, -1, {0}, {0}, 0, 0, 8, 8, 4, 4, 2, 5, 2, 1},
    // Pointwise layer with more groups than taps, so the kernel weights come after ModDown
    {12, 3, 2, 2, 3, 0, 0, 0, 0, -1, {0}, {0}, 0, 0, 4, 4, 16, 32, 1, 1, 1, 0},
    // A layer one level short, and one whose placement key is wrong in the directory
    {12, 3, 2, 2, 1, 0, 0, 0, 0, -1, {0}, {0}, 0, 0, 8, 8, 4, 8, 1, 3, 2, 0},
    {12, 3, 2, 2, 3, 0, 0, 0, 0, 16, {0}, {0}, 0, 0, 8, 8, 4, 8, 1, 3, 2, 0},
    // Three outputs of twelve limbs at 2^14 fit only with the outputs before the rescale spilled too
    {14, 11, 4, 3, 11, 1, 3, 1, 0, -1, {1}, {0}, 0},
    // Weights before ModDown with the outputs before the rescale spilled
    {14, 11, 4, 3, 11, 3, 3, 1, 0, -1, {1, 0, 7}, {0, 0, 1}, 0},
    // The spilled limbs do not fit a workspace of one beat
    {14, 11, 4, 3, 11, 1, 2, 1, 0, -1, {1}, {0}, 0, PATCH_SMALL_WORKSPACE},
    // Spilled, weights before ModDown, below the key level with a short final digit
    {14, 11, 4, 3, 10, 2, 2, 1, 0, -1, {1, 0}, {0, 0}, 0},
    // Spilled, weights after ModDown with a rotation by 0 and conjugation
    {14, 11, 4, 3, 8, 2, 3, 1, 0, -1, {0, 5}, {0, 1}, 0},
    // The second key's header names another Galois element than its directory entry
    {12, 2, 2, 2, 2, 2, 1, 0, 0, -1, {1, 2}, {0, 0}, 0, PATCH_KEY_HEADER},
    // Capacity rule with 128 slots of 8 a bank at 2^14, as both lane counts of this test have.
    // Nine Q limbs, one special, two digits, three outputs of three rotations: 137 slots resident
    // and 127 spilled, so 9 + 2*3*1 = 15 limbs spill, which a workspace of exactly 15 limbs holds
    // and one beat less does not
    {14, 8, 1, 2, 8, 3, 3, 1, 0, -1, {1, 0, 7}, {0, 0, 1}, 0, PATCH_WS_SIZE, 0, 0, 0, 0, 0, 0, 0, 0,
     15 * 73728},
    {14, 8, 1, 2, 8, 3, 3, 1, 0, -1, {1, 0, 7}, {0, 0, 1}, 1, PATCH_WS_SIZE, 0, 0, 0, 0, 0, 0, 0, 0,
     15 * 73728 - 64},
    // The same with three digits takes 129 slots spilled, so the outputs spill too
    {14, 8, 1, 3, 8, 3, 3, 1, 0, -1, {1, 0, 7}, {0, 0, 1}, 0},
    // Only rotations by 0: no key switch, so no spilling, and 137 slots resident, so it runs
    // streamed
    {14, 8, 1, 2, 8, 3, 3, 1, 0, -1, {0, 0, 0}, {0, 0, 0}, 0},
    // Plaintext headers: a weight at another ring degree in a rotation sum and in a layer's
    // kernel call, and a wrong Q limb count in the first mask of the second group
    {12, 2, 2, 2, 2, 2, 1, 0, 0, -1, {1, 2}, {0, 0}, 0, PATCH_WEIGHT_LOG_N},
    {12, 3, 2, 2, 3, 0, 0, 0, 0, -1, {0}, {0}, 0, PATCH_WEIGHT_LOG_N, 4, 4, 16, 16, 1, 3, 1, 0},
    {12, 3, 2, 2, 3, 0, 0, 0, 0, -1, {0}, {0}, 0, PATCH_GROUP_MASK_LIMBS, 4, 4, 16, 16, 1, 3, 1, 0},
};

// Random draws keep the numbers they had with 43 fixed cases, so a new fixed case leaves them
enum { RANDOM_BASE = 43 };

int exp_num_cases(void) { return (int)(sizeof cases / sizeof cases[0]); }

// The accuracy layer of the full build, too long for the regular loops
static const case_t accuracy_case = {14, 11, 4, 4, 11, 0, 0, 0, 0, -1, {0}, {0}, 0, 0, 16, 16, 16, 32, 1, 3, 2, 0};

int exp_accuracy_case(void) { return 1000; }

// Streamed placements on the reduced build at N = 2^12 (64 slots), where neither the resident
// nor the spilled placement fits; run under +stream with the reduced build's parameters
static const case_t stream_cases[] = {
    // Six outputs of six rotations, a rotation by 0 and conjugation: J_max 4, two groups of three
    {12, 5, 2, 2, 5, 6, 6, 0, 0, -1, {1, 2, 3, 0, 5, 2047}, {0, 0, 0, 0, 0, 1}, 0},
    // Only a rotation by 0 on sixteen limbs
    {12, 15, 2, 2, 15, 1, 1, 0, 0, -1, {0}, {0}, 0},
    // The six rotations with RESCALE: outputs wait in the workspace for the rescale
    {12, 5, 2, 2, 5, 6, 6, 1, 0, -1, {1, 2, 3, 0, 5, 2047}, {0, 0, 0, 0, 0, 1}, 0},
    // Weights after ModDown: nine outputs of four rotations, one by 0, below the top level
    {12, 11, 3, 3, 10, 4, 9, 0, 0, -1, {1, 0, 7, 2047}, {0, 0, 0, 1}, 0},
    // The same with RESCALE
    {12, 11, 3, 3, 10, 4, 9, 1, 0, -1, {1, 0, 7, 2047}, {0, 0, 0, 1}, 0},
    // Unit weights with RESCALE on sixteen limbs, rotations by 0 and 3
    {12, 15, 2, 2, 15, 2, 1, 1, 1, -1, {0, 3}, {0, 0}, 0},
    // The interface's reduced-build example: 32 limbs, k = 12, dnum 3, R = 3, O = 2, RESCALE
    {12, 31, 12, 3, 31, 3, 2, 1, 0, -1, {1, 0, 7}, {0, 0, 1}, 0},
    // Weights after ModDown with six rotations in one group, three of them by 0 first
    {12, 11, 3, 3, 10, 6, 9, 0, 0, -1, {0, 0, 0, 1, 2047, 5}, {0, 0, 0, 0, 1, 0}, 0},
    // The same rotations in another order, with RESCALE
    {12, 11, 3, 3, 10, 6, 9, 1, 0, -1, {1, 0, 7, 2047, 3, 0}, {0, 0, 0, 1, 0, 0}, 0},
    // Weights after ModDown in two groups, the first all rotations by 0, so the outputs are
    // partial sums in the workspace between the groups
    {12, 5, 2, 3, 5, 7, 8, 0, 0, -1, {0, 0, 0, 0, 1, 2047, 3}, {0, 0, 0, 0, 0, 1, 0}, 0},
    // Two keyed groups of rotations with RESCALE
    {12, 5, 2, 3, 5, 7, 8, 1, 0, -1, {1, 0, 2, 5, 0, 2047, 3}, {0, 0, 0, 0, 0, 1, 0}, 0},
    // Only a rotation by 0 on sixteen limbs, with RESCALE
    {12, 15, 2, 2, 15, 1, 1, 1, 0, -1, {0}, {0}, 0},
    // Outputs over the input in two groups of outputs: output 0 on ct_in, so the call copies
    {12, 5, 2, 2, 5, 6, 6, 0, 0, -1, {1, 2, 3, 0, 5, 2047}, {0, 0, 0, 0, 0, 1}, 0, 0, 0, 0, 0, 0, 0, 0,
     0, 0, 0, 1, 0},
    // One group with output 0 a limb past ct_in: it meets the input elsewhere, so the call copies
    {12, 15, 2, 2, 15, 2, 1, 0, 0, -1, {3, 5}, {0, 0}, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 1, 18432},
    // One group with output 0 on ct_in: each input limb is read before it is overwritten
    {12, 15, 2, 2, 15, 2, 1, 0, 0, -1, {3, 5}, {0, 0}, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 1, 0},
    // The copy through the c0 and c1 slots of a call without keys
    {12, 15, 2, 2, 15, 1, 1, 0, 0, -1, {0}, {0}, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 1, 18432},
    // Layers on sixteen limbs: 3x3 stride 2 with two copies, and a depthwise 3x3
    {12, 15, 2, 2, 15, 0, 0, 0, 0, -1, {0}, {0}, 0, 0, 8, 8, 4, 8, 1, 3, 2, 0},
    {12, 15, 2, 2, 15, 0, 0, 0, 0, -1, {0}, {0}, 0, 0, 8, 8, 8, 8, 1, 3, 1, 1},
};

// Streamed placements at N = 2^14 (four blocks a limb) on 16 banks of 4096 rows at 8 lanes
// (32 slots), run under +stream_large
static const case_t large_stream_cases[] = {
    // Two groups of three outputs, rotation by 0, by slots minus 1 and conjugation
    {14, 5, 2, 2, 5, 6, 6, 0, 0, -1, {1, 0, 8191, 2, 3, 0}, {0, 0, 0, 1, 0, 0}, 0},
    // Weights after ModDown in three groups, the first all by 0
    {14, 5, 2, 3, 5, 7, 8, 0, 0, -1, {0, 0, 0, 1, 8191, 2, 3}, {0, 0, 0, 0, 0, 1, 0}, 0},
    // Only a rotation by 0, with RESCALE
    {14, 7, 2, 2, 7, 1, 1, 1, 0, -1, {0}, {0}, 0},
    // One digit, two rotations into one output, RESCALE
    {14, 3, 2, 1, 3, 2, 1, 1, 0, -1, {1, 5}, {0, 0}, 0},
};

// Jobs that follow a job stopped in its placement: they fit resident on every testbench build
// and get a workspace of 0 bytes, so a streamed placement would end them with CAPACITY
static const case_t next_cases[] = {
    // Level 0, one rotation by 0 into one output, output 0 one limb past ct_in
    {12, 2, 2, 2, 0, 1, 1, 0, 0, -1, {0}, {0}, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 1, 18432},
    // Rotation by 1, by 0 and conjugation into one output, one digit
    {12, 1, 1, 1, 1, 3, 1, 0, 0, -1, {1, 0, 0}, {0, 0, 1}, 0},
    // Rotation by 0 with RESCALE
    {12, 2, 2, 2, 1, 1, 1, 1, 0, -1, {0}, {0}, 0},
};

enum { STREAM_BASE = 2000, LARGE_STREAM_BASE = 3000, MUL_BASE = 4000, NEXT_BASE = 5000 };

int exp_num_next_cases(void) { return (int)(sizeof next_cases / sizeof next_cases[0]); }
int exp_next_case(int i) { return NEXT_BASE + i; }

// Multiplications that run resident or spilled on the testbench builds
typedef struct {
  int log_n, top, special, dnum, level, level_b, square, rescale, bad_keydir, mark_entry, mark_key;
} mul_case_t;

static const mul_case_t mul_cases[] = {
    // A deeper than B, RESCALE, and a short final digit
    {12, 3, 2, 2, 3, 2, 0, 1, -1, -1, -1},
    // B deeper than A at level 1: one digit, so the ring is the four tensor slots
    {12, 3, 2, 2, 1, 3, 0, 0, -1, -1, -1},
    // A square with dnum 1 and RESCALE
    {12, 2, 3, 1, 2, 2, 1, 1, -1, -1, -1},
    // Level 0 without RESCALE
    {12, 2, 2, 2, 0, 2, 0, 0, -1, -1, -1},
    // Two blocks a limb, three digits with a short last one
    {13, 4, 2, 3, 4, 4, 0, 1, -1, -1, -1},
    // A square with four blocks a limb
    {14, 5, 3, 2, 5, 5, 1, 0, -1, -1, -1},
    // Fourteen Q and four special limbs of 2^14 with RESCALE fit the testbench scratchpad only
    // spilled, and so does their square
    {14, 13, 4, 3, 13, 13, 0, 1, -1, -1, -1},
    {14, 13, 4, 3, 13, 13, 1, 1, -1, -1, -1},
    // LEVEL, and KEYDIR at the entry and at the key header
    {12, 2, 2, 2, 0, 1, 0, 1, -1, -1, -1},
    {12, 2, 2, 2, 2, 2, 0, 0, -1, 0, -1},
    {12, 2, 2, 2, 2, 2, 0, 0, 0, -1, -1},
    {12, 2, 2, 2, 2, 2, 1, 1, -1, -1, 0},
};

int exp_num_mul_cases(void) { return (int)(sizeof mul_cases / sizeof mul_cases[0]); }
int exp_mul_case(int i) { return MUL_BASE + i; }

int exp_num_stream_cases(int large) {
  return large ? (int)(sizeof large_stream_cases / sizeof large_stream_cases[0])
               : (int)(sizeof stream_cases / sizeof stream_cases[0]);
}
int exp_stream_case(int large, int i) { return (large ? LARGE_STREAM_BASE : STREAM_BASE) + i; }

// Random shapes small enough for the testbench scratchpad
static case_t random_case(u64 *state) {
    case_t c;
  memset(&c, 0, sizeof c);
  c.log_n = 12;
#define PICK(lo, hi) ((int)((lo) + (*state = *state * 6364136223846793005ull + 1442695040888963407ull) % \
                            (u64)((hi) - (lo) + 1)))
  c.top = PICK(1, 5);
  c.special = PICK(1, 3);
  c.dnum = PICK(1, c.top + 1 < 4 ? c.top + 1 : 4);
  c.level = PICK(0, c.top);
  c.rotations = PICK(1, 6);
    c.outputs = PICK(1, 3);
  c.rescale = PICK(0, 1);
  c.unit_weights = PICK(0, 3) == 0;
    for (int r = 0; r < c.rotations; r++) {
    int kind = PICK(0, 5);
    c.rot[r] = kind == 0 ? 0 : kind == 1 ? 2047 : PICK(1, 2046);
    c.conj[r] = kind == 2;
  }

  // A corrupted entry must be one that names a key
  int bad = PICK(0, 9) == 0 ? PICK(0, c.rotations - 1) : -1;
  c.bad_keydir = (bad >= 0 && (c.rot[bad] != 0 || c.conj[bad])) ? bad : -1;
#undef PICK
  return c;
}


static int expect_status;

static void apply_patch(const case_t *c) {
  uint8_t *desc = mem + ((u64)snk_model_addr(model, "desc") - IMAGE_BASE);
  switch (c->patch) {
    case PATCH_EVEN_KEYDIR:
      mem[(u64)snk_model_addr(model, "keydir") - IMAGE_BASE] = 2;
      break;
    case PATCH_NO_ROTATIONS:
      desc[8] = desc[9] = 0;
      break;
        case PATCH_TOO_MANY_OUTPUTS:
      desc[10] = 65;
      break;
    case PATCH_CTX_ALPHA:
      mem[(u64)snk_model_addr(model, "ctx") - IMAGE_BASE + 4] += 1;
      break;
    case PATCH_CT_LOG_N:
      mem[(u64)snk_model_addr(model, "ct_in") - IMAGE_BASE] += 1;
      break;
    case PATCH_WEIGHT_SPECIAL:
      mem[(u64)snk_model_addr(model, "weight") - IMAGE_BASE + 2] += 1;
      break;
    case PATCH_WEIGHT_LOG_N:
      mem[(u64)snk_model_addr(model, "weight") - IMAGE_BASE] += 1;
      break;
    case PATCH_GROUP_MASK_LIMBS: {
      // Mask m opens group 1; masks have l + k limbs of the layer's input level l
      u64 copies = ((u64)1 << (c->log_n - 1)) / ((u64)c->channels_in * c->height * c->width);
      u64 per_group = copies < (u64)c->channels_out ? copies : (u64)c->channels_out;
      u64 mask_bytes = 64 + (u64)(c->level + c->special) * ((u64)9 << (c->log_n - 1));
      mem[(u64)snk_model_addr(model, "mask") - IMAGE_BASE + per_group * mask_bytes + 1] += 1;
      break;
    }
    case PATCH_KEY_HEADER: {
      const uint8_t *entry = mem + ((u64)snk_model_addr(model, "keydir") - IMAGE_BASE) + 16 + 8;
      u64 key = 0;
      for (int b = 0; b < 8; b++) key |= (u64)entry[b] << (8 * b);
      mem[key - IMAGE_BASE] += 2;
      break;
    }
    case PATCH_WS_SIZE:
      for (int b = 0; b < 4; b++) desc[24 + b] = (uint8_t)((u64)c->ws_size >> (8 * b));
      break;
    case PATCH_SMALL_WORKSPACE:
      desc[24] = 64;
      desc[25] = desc[26] = desc[27] = 0;
      break;
    default:
      break;
  }
}
static int case_log_n;
static int case_conv;
static int case_patch;

// Workspace size as the descriptor gives it
static u64 ws_bytes(void) {
  const uint8_t *desc = pristine + ((u64)snk_model_addr(model, "desc") - IMAGE_BASE);
  return desc[24] | desc[25] << 8 | desc[26] << 16 | (u64)desc[27] << 24;
}

void exp_setup(int case_id, int seed, svBitVecVal *desc) {
  static case_t drawn;
  const case_t *c;
  int streamed = case_id >= STREAM_BASE && case_id < MUL_BASE;
  int next = case_id >= NEXT_BASE;
  if (next) {
    c = &next_cases[case_id - NEXT_BASE];
  } else if (case_id >= MUL_BASE) {
    const mul_case_t *m = &mul_cases[case_id - MUL_BASE];
    memset(&drawn, 0, sizeof drawn);
    drawn.log_n = m->log_n;
    drawn.top = m->top;
    drawn.special = m->special;
    drawn.dnum = m->dnum;
    drawn.level = m->level;
    drawn.rotations = 1;
    drawn.outputs = 1;
    drawn.rescale = m->rescale;
    drawn.bad_keydir = m->bad_keydir;
    drawn.mul = 1;
    drawn.level_b = m->level_b;
    drawn.square = m->square;
    drawn.mark_entry = m->mark_entry;
    drawn.mark_key = m->mark_key;
    c = &drawn;
  } else if (case_id >= LARGE_STREAM_BASE) {
    c = &large_stream_cases[case_id - LARGE_STREAM_BASE];
  } else if (streamed) {
    c = &stream_cases[case_id - STREAM_BASE];
  } else if (case_id == exp_accuracy_case()) {
    c = &accuracy_case;
  } else if (case_id >= exp_num_cases()) {
    u64 state = (u64)seed * 1000003u + (u64)(case_id - exp_num_cases() + RANDOM_BASE);
    drawn = random_case(&state);
    c = &drawn;
  } else {
    c = &cases[case_id];
  }
  if (model >= 0) snk_model_free(model);
  model = snk_model_new(seed * 16 + case_id);
  case_conv = c->height != 0;
  case_patch = c->patch;
  snk_model_set(model, "op", c->mul ? 3 : case_conv ? 1 : 2);
  if (case_conv) {
    snk_model_set(model, "height", c->height);
    snk_model_set(model, "width", c->width);
    snk_model_set(model, "channels_in", c->channels_in);
    snk_model_set(model, "channels_out", c->channels_out);
    snk_model_set(model, "gap", c->gap);
    snk_model_set(model, "kernel", c->kernel);
    snk_model_set(model, "stride", c->stride);
    snk_model_set(model, "depthwise", c->depthwise);
  }
    snk_model_set(model, "log_n", c->log_n);
  snk_model_set(model, "base", (long long)IMAGE_BASE);
  snk_model_set(model, "top", c->top);
  snk_model_set(model, "special", c->special);
  snk_model_set(model, "dnum", c->dnum);
  snk_model_set(model, "level", c->level);
  if (c->mul) {
    snk_model_set(model, "level_b", c->level_b);
    snk_model_set(model, "square", c->square);
    snk_model_set(model, "mark_entry", c->mark_entry);
    snk_model_set(model, "mark_key", c->mark_key);
  } else if (!case_conv) {
    snk_model_set(model, "rotations", c->rotations);
    snk_model_set(model, "outputs", c->outputs);
  }
  snk_model_set(model, "rescale", c->rescale);
  // The model predicts CAPACITY for this build
  snk_model_set(model, "lanes", LANES);
  snk_model_set(model, "banks", BANKS);
  snk_model_set(model, "bank_rows", BANK_ROWS);
  if (streamed || c->mul) {
    snk_model_set(model, "show_plan", 1);
    if (c->over_input) snk_model_set(model, "out_shift", c->out_shift);
  }
  if (next) {
    snk_model_set(model, "ws_size", 0);
    if (c->over_input) snk_model_set(model, "out_shift", c->out_shift);
  }
  snk_model_set(model, "unit_weights", c->unit_weights);
  snk_model_set(model, "bad_keydir", c->bad_keydir);
  for (int r = 0; r < c->rotations && !case_conv && !c->mul; r++) {
    char name[16];
    snprintf(name, sizeof name, "rot%d", r);
    snk_model_set(model, name, c->rot[r]);
    snprintf(name, sizeof name, "conj%d", r);
    snk_model_set(model, name, c->conj[r]);
  }
  if (snk_model_build(model)) {
    FAIL("model cannot build case %d", case_id);
    return;
  }

  // Working copy of the image, and a copy to find stray writes
  mem_size = (u64)snk_model_image_size(model);
  free(mem);
  free(pristine);
  mem = (uint8_t *)malloc(mem_size);
  pristine = (uint8_t *)malloc(mem_size);
  for (u64 off = 0; off < mem_size; off += 64) snk_model_image_beat(model, (long long)off, (uint32_t *)(mem + off));
    apply_patch(c);
  memcpy(pristine, mem, mem_size);
    memset(spad, 0, sizeof(*spad) * SPAD_ROWS);
    memset(filled_valid, 0, sizeof filled_valid);
  memset(live, 0, sizeof live);
  uops_seen = uops_after_flush = flushed = 0;

  u64 d = (u64)snk_model_addr(model, "desc") - IMAGE_BASE;
  for (int w = 0; w < 16; w++)
    desc[w] = mem[d + 4 * w] | mem[d + 4 * w + 1] << 8 | mem[d + 4 * w + 2] << 16 |
              (uint32_t)mem[d + 4 * w + 3] << 24;
      expect_status = c->capacity ? 3 : c->patch ? patch_status[c->patch] : snk_model_expect_status(model);
  case_log_n = c->log_n;
  if (case_conv) {
    printf("expand_model: case %d, log N %d, top %d, k %d, dnum %d, level %d, layer %dx%dx%d to %d, gap %d, "
           "kernel %d, stride %d, depthwise %d, expecting status %d\n",
           case_id, c->log_n, c->top, c->special, c->dnum, c->level, c->height, c->width, c->channels_in,
           c->channels_out, c->gap, c->kernel, c->stride, c->depthwise, expect_status);
    return;
  }
  if (c->mul) {
    printf("expand_model: case %d, log N %d, top %d, k %d, dnum %d, MUL of levels %d and %d%s, rescale %d, "
           "expecting status %d\n",
           case_id, c->log_n, c->top, c->special, c->dnum, c->level, c->level_b, c->square ? " (square)" : "",
           c->rescale, expect_status);
    return;
  }
      printf("expand_model: case %d, log N %d, top %d, k %d, dnum %d, level %d, %d rotations, %d outputs, "
         "rescale %d, expecting status %d\n",
                  case_id, c->log_n, c->top, c->special, c->dnum, c->level, c->rotations, c->outputs, c->rescale,
         expect_status);
}

// Completion against the model; every output beat through the model's compare
int exp_check(int err, int level, long long log_scale, int injected_err) {
  int before = failures;
  if (injected_err) {
    if (err != injected_err) FAIL("completed with %d, expected the injected %d", err, injected_err);
    if (uops_after_flush) FAIL("%d micro-ops after the flush", uops_after_flush);
    return failures != before;
  }
  if (err != expect_status) FAIL("completed with %d, expected %d", err, expect_status);
  if (uops_after_flush) FAIL("%d micro-ops after the flush", uops_after_flush);

  // A layer checks the directory slice of each call as it comes to it, so the
  // calls before a bad entry have run
  if (expect_status == 5 && case_conv) return failures != before;

  // A bad mask of a later group stops the layer after the calls before it,
  // which write to the workspace alone
  if (case_patch == PATCH_GROUP_MASK_LIMBS) {
    if (!uops_seen) FAIL("no micro-ops before the second group's placement");
    u64 ws_lo = (u64)snk_model_addr(model, "ws") - IMAGE_BASE;
    u64 ws_hi = ws_lo + ws_bytes();
    for (u64 i = 0; i < mem_size; i++) {
      if ((i < ws_lo || i >= ws_hi) && mem[i] != pristine[i]) {
        FAIL("write outside the workspace at image offset %llu", (unsigned long long)i);
        break;
      }
    }
    return failures != before;
  }
  if (expect_status) {
    if (uops_seen) FAIL("%d micro-ops for a job that should not start", uops_seen);
    if (memcmp(mem, pristine, mem_size)) FAIL("a failed job wrote to memory");
    return failures != before;
  }
  if (level != snk_model_expect_level(model)) FAIL("level %d, expected %d", level, snk_model_expect_level(model));
  if ((u64)log_scale != (u64)snk_model_expect_scale(model)) FAIL("log scale differs from the model");

  // The expander writes limbs only; the header beat comes from the completion
  u64 out = (u64)snk_model_addr(model, "ct_out");
  u64 size = (u64)snk_model_output_size(model);
  int outputs = snk_model_outputs(model);
  for (int o = 0; o < outputs; o++) {
    for (u64 off = 0; off < size; off += 64) {
      uint8_t beat[64];
      memcpy(beat, mem + (out - IMAGE_BASE) + o * size + off, 64);
      if (off == 0) {
        memset(beat, 0, 64);
                beat[0] = (uint8_t)case_log_n;
        beat[1] = (uint8_t)level;
        for (int b = 0; b < 6; b++) beat[8 + b] = (uint8_t)((u64)log_scale >> (8 * b));
      }
      snk_model_actual_beat(model, o, (long long)off, (const uint32_t *)beat);
    }
    int wrong = snk_model_compare(model, o);
    if (wrong) FAIL("output %d: %d fields differ from the model", o, wrong);
  }

  // Nothing outside the outputs and the workspace changes
  u64 lo = out - IMAGE_BASE, hi = lo + (u64)outputs * size;
  u64 ws_lo = (u64)snk_model_addr(model, "ws") - IMAGE_BASE;
  u64 ws_hi = ws_lo + (u64)ws_bytes();
  for (u64 i = 0; i < mem_size; i++) {
    if ((i < lo || i >= hi) && (i < ws_lo || i >= ws_hi) && mem[i] != pristine[i]) {
      FAIL("stray write at image offset %llu", (unsigned long long)i);
      break;
    }
  }
    for (int r = 0; r < NUM_REGIONS; r++)
    if (live[r]) FAIL("region %d still live at the end of the job", r);
  printf("expand_model: %d micro-ops, %d outputs compared\n", uops_seen, outputs);
  return failures != before;
}

void exp_init(int lanes, int banks, int bank_rows) {
  LANES = lanes;
  BANKS = banks;
  BANK_ROWS = bank_rows;
  SPAD_ROWS = banks * bank_rows;
  spad = (u64(*)[MAX_LANES])calloc((size_t)SPAD_ROWS, sizeof(*spad));
  ntt_self_check();
}

int exp_failures(void) { return failures; }

// Status and streamed calls that the model gives the case of the last exp_setup
int exp_expect_status(void) { return expect_status; }
int exp_streamed_calls(void) { return snk_model_streamed_calls(model); }

#ifdef __cplusplus
}
#endif
