/* The reference model's centred conversion of one case, for the base converter test */
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "snk_model.h"

#ifdef __cplusplus
extern "C" {
#endif

#define MAX_COEFFS 16384

static snk_ctx_t model_ctx;
static int model_count;
static uint64_t model_source[SNK_MAX_PRIMES][MAX_COEFFS];
static uint64_t model_out[MAX_COEFFS];

/* Sources at prime indices 0 .. count-1 and the target at count, as the model's bconv tool */
void model_bconv_begin(uint64_t t, int count, int coeffs) {
  if (coeffs > MAX_COEFFS || count >= SNK_MAX_PRIMES) {
    fprintf(stderr, "ERROR: bconv model: %d coefficients of %d sources exceed its arrays\n", coeffs, count);
    exit(1);
  }
  memset(&model_ctx, 0, sizeof(model_ctx));
  model_count = count;
  model_ctx.n = coeffs;
  model_ctx.nprimes = count + 1;
  model_ctx.pr[count].q = t;
  model_ctx.pr[count].mu = (uint64_t)(((u128)1 << 72) / t);
}

void model_bconv_modulus(int index, uint64_t s) {
  model_ctx.pr[index].q = s;
  model_ctx.pr[index].mu = (uint64_t)(((u128)1 << 72) / s);
}

void model_bconv_word(int index, int coeff, uint64_t v) { model_source[index][coeff] = v; }

/* The source words are the lanes' v_i, so every multiplier of step 1 is 1 */
void model_bconv_run(void) {
  int idx[SNK_MAX_PRIMES];
  uint64_t mult[SNK_MAX_PRIMES];
  const uint64_t *src[SNK_MAX_PRIMES];
  for (int i = 0; i < model_count; i++) {
    idx[i] = i;
    mult[i] = 1;
    src[i] = model_source[i];
  }
  snk_bconv(&model_ctx, model_count, idx, src, mult, model_count, model_out);
}

uint64_t model_bconv_result(int coeff) { return model_out[coeff]; }

#ifdef __cplusplus
}
#endif
