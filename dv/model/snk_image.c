/* Device-memory images of contexts, ciphertexts, plaintexts and keys */
#include "snk_model.h"

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

size_t snk_limb_bytes(const snk_ctx_t *ctx) {
  return (size_t)ctx->n * 9 / 2;
}

void snk_image_init(snk_image_t *im, uint64_t base) {
  im->data = NULL;
  im->size = 0;
  im->cap = 0;
  im->base = base;
}

void snk_image_free(snk_image_t *im) {
  free(im->data);
  im->data = NULL;
  im->size = 0;
  im->cap = 0;
}

/* Append a zeroed, 64-byte aligned region and return its device address */
uint64_t snk_image_reserve(snk_image_t *im, size_t bytes) {
  size_t start = (im->size + 63) & ~(size_t)63;
  size_t end = (start + bytes + 63) & ~(size_t)63;
  if (end > im->cap) {
    size_t cap = im->cap ? im->cap : (1u << 20);
    while (cap < end) cap *= 2;
    uint8_t *data = (uint8_t *)realloc(im->data, cap);
    if (!data) {
      fprintf(stderr, "snk_model: image of %zu bytes does not fit in memory\n", cap);
      exit(2);
    }
    memset(data + im->cap, 0, cap - im->cap);
    im->data = data;
    im->cap = cap;
  }
  im->size = end;
  return im->base + start;
}

static uint8_t *at(snk_image_t *im, uint64_t addr, size_t bytes) {
  size_t off = (size_t)(addr - im->base);
  if (addr < im->base || off + bytes > im->size) {
    fprintf(stderr, "snk_model: image write outside the image at 0x%llx\n",
            (unsigned long long)addr);
    exit(2);
  }
  return im->data + off;
}

static void put_le(snk_image_t *im, uint64_t addr, uint64_t v, int bytes) {
  uint8_t *p = at(im, addr, bytes);
  for (int i = 0; i < bytes; i++) p[i] = (uint8_t)(v >> (8 * i));
}

void snk_image_put_u8(snk_image_t *im, uint64_t addr, unsigned v) {
  put_le(im, addr, v, 1);
}

void snk_image_put_u16(snk_image_t *im, uint64_t addr, unsigned v) {
  put_le(im, addr, v, 2);
}

void snk_image_put_u32(snk_image_t *im, uint64_t addr, uint32_t v) {
  put_le(im, addr, v, 4);
}

void snk_image_put_u64(snk_image_t *im, uint64_t addr, uint64_t v) {
  put_le(im, addr, v, 8);
}

void snk_image_put_addr(snk_image_t *im, uint64_t addr, uint64_t v) {
  put_le(im, addr, v, 5);
}

/* 36-bit packing: coefficient k at stream bits [36k, 36k+35] */
void snk_pack_coeffs(uint8_t *dst, const uint64_t *coeff, size_t count) {
  for (size_t k = 0; k < count; k += 2) {
    uint64_t a = coeff[k] & 0xFFFFFFFFFull;
    uint64_t b = k + 1 < count ? coeff[k + 1] & 0xFFFFFFFFFull : 0;
    uint8_t *p = dst + k / 2 * 9;
    for (int i = 0; i < 4; i++) p[i] = (uint8_t)(a >> (8 * i));
    p[4] = (uint8_t)((a >> 32) | ((b & 0xF) << 4));
    for (int i = 0; i < 4; i++) p[5 + i] = (uint8_t)(b >> (4 + 8 * i));
  }
}

void snk_unpack_coeffs(const uint8_t *src, uint64_t *coeff, size_t count) {
  for (size_t k = 0; k < count; k += 2) {
    const uint8_t *p = src + k / 2 * 9;
    uint64_t a = 0, b = 0;
    for (int i = 0; i < 4; i++) a |= (uint64_t)p[i] << (8 * i);
    a |= (uint64_t)(p[4] & 0xF) << 32;
    b = p[4] >> 4;
    for (int i = 0; i < 4; i++) b |= (uint64_t)p[5 + i] << (4 + 8 * i);
    coeff[k] = a;
    if (k + 1 < count) coeff[k + 1] = b;
  }
}

static void put_limb(snk_image_t *im, const snk_ctx_t *ctx, uint64_t addr, const uint64_t *limb) {
  snk_pack_coeffs(at(im, addr, snk_limb_bytes(ctx)), limb, ctx->n);
}

/* Context */

static size_t align64(size_t x) {
  return (x + 63) & ~(size_t)63;
}

static int ctx_digits(const snk_ctx_t *ctx, int level) {
  return (level + ctx->alpha) / ctx->alpha;
}

/* Sources and targets of conversion "kind" (digit index, dnum for ModDown, dnum+1 for rescale) */
static int conv_lists(const snk_ctx_t *ctx, int level, int kind, int *src, int *nsrc, int *dst) {
  int ns = 0, nd = 0;
  if (kind < ctx->dnum) {
    if (kind >= ctx_digits(ctx, level)) return -1;
    int first = kind * ctx->alpha;
    int last = first + ctx->alpha - 1;
    if (last > level) last = level;
    for (int j = first; j <= last; j++) src[ns++] = j;
    for (int j = 0; j <= level; j++) {
      if (j < first || j > last) dst[nd++] = j;
    }
    for (int i = 0; i < ctx->special; i++) dst[nd++] = snk_special_index(ctx, i);
  } else if (kind == ctx->dnum) {
    for (int i = 0; i < ctx->special; i++) src[ns++] = snk_special_index(ctx, i);
    for (int j = 0; j <= level; j++) dst[nd++] = j;
  } else {
    if (level == 0) return -1;
    src[ns++] = level;
    for (int j = 0; j < level; j++) dst[nd++] = j;
  }
  *nsrc = ns;
  return nd;
}

uint64_t snk_image_context(snk_image_t *im, const snk_ctx_t *ctx) {
  int np = ctx->nprimes;
  int levels = ctx->top + 1;
  int per_level = ctx->dnum + 2;
  size_t prime_bytes = (size_t)np * 64;
  size_t level_bytes = align64((size_t)levels * np * 32);
  size_t dir_bytes = align64((size_t)levels * per_level * 16);
  uint64_t base = snk_image_reserve(im, 64 + prime_bytes + level_bytes + dir_bytes);
  uint64_t primes = base + 64;
  uint64_t lconst = primes + prime_bytes;
  uint64_t dir = lconst + level_bytes;

  snk_image_put_u8(im, base + 0, ctx->log_n);
  snk_image_put_u8(im, base + 1, ctx->top);
  snk_image_put_u8(im, base + 2, ctx->special);
  snk_image_put_u8(im, base + 3, ctx->dnum);
  snk_image_put_u8(im, base + 4, ctx->alpha);

  for (int j = 0; j < np; j++) {
    const snk_prime_t *p = &ctx->pr[j];
    uint64_t e = primes + (uint64_t)j * 64;
    snk_image_put_u64(im, e + 0, p->q);
    snk_image_put_u64(im, e + 8, p->mu);
    snk_image_put_u64(im, e + 16, p->psi);
    snk_image_put_u64(im, e + 24, p->psi_inv);
    snk_image_put_u64(im, e + 32, p->n_inv);
    snk_image_put_u64(im, e + 40, p->log2q);
  }

  for (int l = 0; l < levels; l++) {
    for (int j = 0; j < np; j++) {
      uint64_t e = lconst + ((uint64_t)l * np + j) * 32;
      for (int w = 0; w < 4; w++) snk_image_put_u64(im, e + 8 * w, snk_lconst(ctx, l, j, w));
    }
  }

  /* Conversion tables, each [s_0..s_(S-1)] then per target [M mod t, (M/s_i) mod t ...] */
  for (int l = 0; l < levels; l++) {
    for (int kind = 0; kind < per_level; kind++) {
      int src[SNK_MAX_PRIMES], dst[SNK_MAX_PRIMES], ns;
      int nd = conv_lists(ctx, l, kind, src, &ns, dst);
      if (nd < 0) continue;
      size_t words = (size_t)ns + (size_t)nd * (ns + 1);
      words = (words + 127) / 128 * 128;
      uint64_t *w = (uint64_t *)calloc(words, sizeof(uint64_t));
      size_t pos = 0;
      for (int i = 0; i < ns; i++) w[pos++] = ctx->pr[src[i]].q;
      for (int t = 0; t < nd; t++) {
        uint64_t tq = ctx->pr[dst[t]].q;
        u128 m = 1;
        for (int i = 0; i < ns; i++) m = m * (ctx->pr[src[i]].q % tq) % tq;
        w[pos++] = (uint64_t)m;
        for (int i = 0; i < ns; i++) {
          u128 h = 1;
          for (int s = 0; s < ns; s++) {
            if (s != i) h = h * (ctx->pr[src[s]].q % tq) % tq;
          }
          w[pos++] = (uint64_t)h;
        }
      }
      uint64_t table = snk_image_reserve(im, words * 9 / 2);
      snk_pack_coeffs(at(im, table, words * 9 / 2), w, words);
      free(w);
      uint64_t e = dir + ((uint64_t)l * per_level + kind) * 16;
      snk_image_put_u64(im, e, table);
      snk_image_put_u32(im, e + 8, (uint32_t)words);
    }
  }
  return base;
}

/* Ciphertexts */

size_t snk_ct_bytes(const snk_ctx_t *ctx, int level) {
  return 64 + 2 * (size_t)(level + 1) * snk_limb_bytes(ctx);
}

void snk_ct_write(const snk_ctx_t *ctx, const snk_ct_t *ct, uint8_t *dst) {
  size_t lb = snk_limb_bytes(ctx);
  memset(dst, 0, 64);
  dst[0] = (uint8_t)ctx->log_n;
  dst[1] = (uint8_t)ct->level;
  for (int i = 0; i < 8; i++) dst[8 + i] = (uint8_t)(ct->scale >> (8 * i));
  for (int p = 0; p < 2; p++) {
    for (int j = 0; j <= ct->level; j++) {
      snk_pack_coeffs(dst + 64 + ((size_t)p * (ct->level + 1) + j) * lb,
                      snk_limb(ctx, &ct->c[p], j), ctx->n);
    }
  }
}

/* Parse a ciphertext at the level its header gives; -1 if the header is unusable */
int snk_ct_read(const snk_ctx_t *ctx, const uint8_t *src, snk_ct_t *ct) {
  size_t lb = snk_limb_bytes(ctx);
  int level = src[1];
  if (src[0] != ctx->log_n || level > ctx->top) return -1;
  snk_ct_alloc(ctx, ct, level);
  ct->scale = 0;
  for (int i = 0; i < 8; i++) ct->scale |= (uint64_t)src[8 + i] << (8 * i);
  ct->scale &= (1ull << 48) - 1;
  for (int p = 0; p < 2; p++) {
    for (int j = 0; j <= level; j++) {
      snk_unpack_coeffs(src + 64 + ((size_t)p * (level + 1) + j) * lb,
                        snk_limb(ctx, &ct->c[p], j), ctx->n);
    }
  }
  return 0;
}

uint64_t snk_image_ct(snk_image_t *im, const snk_ctx_t *ctx, const snk_ct_t *ct) {
  size_t bytes = snk_ct_bytes(ctx, ct->level);
  uint64_t base = snk_image_reserve(im, bytes);
  snk_ct_write(ctx, ct, at(im, base, bytes));
  return base;
}

/* Plaintexts */

size_t snk_pt_bytes(const snk_ctx_t *ctx, int level, int special) {
  return 64 + (size_t)(level + 1 + (special ? ctx->special : 0)) * snk_limb_bytes(ctx);
}

uint64_t snk_image_pt(snk_image_t *im, const snk_ctx_t *ctx, const snk_pt_t *pt) {
  size_t lb = snk_limb_bytes(ctx);
  uint64_t base = snk_image_reserve(im, snk_pt_bytes(ctx, pt->level, pt->special));
  snk_image_put_u8(im, base + 0, ctx->log_n);
  snk_image_put_u8(im, base + 1, pt->level + 1);
  snk_image_put_u8(im, base + 2, pt->special ? ctx->special : 0);
  snk_image_put_u64(im, base + 8, pt->scale);
  for (int li = 0; li < pt->m.nlimbs; li++) {
    put_limb(im, ctx, base + 64 + li * lb, snk_limb(ctx, &pt->m, li));
  }
  return base;
}

/* Keys: digit d, polynomial b then a, each on Q limbs 0..L then the special limbs */
uint64_t snk_image_key(snk_image_t *im, const snk_ctx_t *ctx, const snk_key_t *key) {
  size_t lb = snk_limb_bytes(ctx);
  int np = ctx->nprimes;
  uint64_t base = snk_image_reserve(im, 64 + (size_t)ctx->dnum * 2 * np * lb);
  snk_image_put_u32(im, base + 0, key->galois);
  snk_image_put_u8(im, base + 4, ctx->dnum);
  snk_image_put_u8(im, base + 5, ctx->top);
  snk_image_put_u8(im, base + 6, ctx->special);
  snk_image_put_u8(im, base + 7, key->relin ? 1 : 0);
  for (int d = 0; d < ctx->dnum; d++) {
    for (int p = 0; p < 2; p++) {
      const snk_poly_t *poly = p ? &key->a[d] : &key->b[d];
      for (int j = 0; j < np; j++) {
        uint64_t addr = base + 64 + ((uint64_t)(2 * d + p) * np + j) * lb;
        put_limb(im, ctx, addr, snk_limb(ctx, poly, j));
      }
    }
  }
  return base;
}

uint64_t snk_image_keydir(snk_image_t *im, int count, const uint32_t *galois,
                          const uint64_t *key_addr) {
  uint64_t base = snk_image_reserve(im, (size_t)count * 16);
  for (int i = 0; i < count; i++) {
    snk_image_put_u32(im, base + 16 * i, galois[i]);
    snk_image_put_u64(im, base + 16 * i + 8, galois[i] == 1 ? 0 : key_addr[i]);
  }
  return base;
}
