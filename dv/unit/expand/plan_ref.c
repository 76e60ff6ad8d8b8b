// Scratchpad plan of one call as the interface specification gives it (section "Capacity")
#include <string.h>

#ifdef __cplusplus
extern "C" {
#endif

enum { POOL_TMP, POOL_SCRATCH, POOL_C0, POOL_C1, POOL_COEF, POOL_TABLE, POOL_DIGIT, POOL_RING,
       POOL_TEMP, POOL_ACC_Q, POOL_ACC_P, POOL_OUT, POOL_NTT_OUT, POOL_STORE, POOL_RCOEF,
       POOL_MODDOWN, POOL_SOURCE, POOL_PARTIAL_UP, POOL_PARTIAL_DOWN, POOL_D1, NUM_POOLS };

enum { TRY_RESIDENT, TRY_SPILL, TRY_SPILL_OUT, TRY_SEARCH, TRY_EXTRA, TRY_FINAL };

#define MAX_TRIALS 256
#define RING_SET_MAX 12
#define NUM_TABLES 6

typedef struct {
  int kind, size, targets, buffer, slots, fits;
} trial_t;

// Call shape
static int slots_total, slots_per_bank, log_n, n, k, alpha, digits, outputs, rotations;
static int unit_weight, rescale, keyed, packed, allow_spill, meets, meets_elsewhere, mul;

// Result
static trial_t trials[MAX_TRIALS];
static int num_trials;
static int base[NUM_POOLS], size[NUM_POOLS];
static int result_fits, result_kind, result_size, result_groups, result_targets, result_buffer;
static int result_copy, result_limbs, result_mul_offset;

static int after(void) { return outputs > rotations; }
static int inner(void) { return outputs > rotations ? rotations : outputs; }
static int ring_set(void) { return 2 * digits + ((after() || unit_weight) ? 0 : outputs); }
static int tables(void) { return packed ? 1 : NUM_TABLES; }
static int round_bank(int s) { return (s + slots_per_bank - 1) / slots_per_bank * slots_per_bank; }

static int cursor;
static void place(int pool, int slots) {
  base[pool] = cursor;
  size[pool] = slots;
  cursor += slots;
}

static int resident(void) {
  int I = inner(), A = after();
  cursor = 0;
  place(POOL_TMP, 2);
  place(POOL_C0, n);
  place(POOL_C1, n);
  place(POOL_D1, mul ? n : 0);
  place(POOL_TABLE, tables());
  place(POOL_RING, 2 * ring_set());
  place(POOL_TEMP, (A || unit_weight) ? 0 : 4);
  place(POOL_ACC_Q, 4 * I);
  place(POOL_OUT, rescale ? 2 * outputs * n : 0);
  place(POOL_STORE, 2);
  place(POOL_MODDOWN, A ? 2 * I : 0);
  cursor = round_bank(cursor);
  place(POOL_COEF, n);
  place(POOL_DIGIT, 2 * digits);
  place(POOL_ACC_P, 2 * I * k);
  place(POOL_NTT_OUT, 2);
  place(POOL_RCOEF, rescale);
  cursor = round_bank(cursor);
  place(POOL_SCRATCH, 1);
  return cursor;
}

static int spilled(int out) {
  int I = inner(), A = after();
  cursor = 0;
  place(POOL_TMP, 2);
  place(POOL_OUT, !rescale ? 0 : out ? 1 : 2 * outputs * n);
  int e = cursor - 1;
  place(POOL_C0, n);
  place(POOL_C1, n);
  place(POOL_D1, mul ? n : 0);
  place(POOL_TABLE, tables());
  place(POOL_RING, 2 * ring_set());
  place(POOL_TEMP, (A || unit_weight) ? 0 : 4);
  place(POOL_ACC_Q, 2 * I);
  place(POOL_STORE, 2);
  place(POOL_MODDOWN, A ? 2 * I : 0);
  place(POOL_COEF, alpha);
  place(POOL_ACC_P, 2 * I > k ? 2 * I : k);
  if (cursor / slots_per_bank == e / slots_per_bank) cursor = round_bank(cursor);
  place(POOL_SCRATCH, 1);
  cursor = round_bank(cursor);
  place(POOL_DIGIT, 2 * digits);
  place(POOL_NTT_OUT, 2);
  place(POOL_RCOEF, rescale);
  return cursor;
}

static int block_set(int J) { return (keyed ? 2 * digits : 0) + (after() ? 1 : unit_weight ? 0 : J); }

static int streamed(int J, int targets, int buffer) {
  int blocks = 1 << (log_n - 12);
  cursor = 0;
  place(POOL_TMP, 1);
  place(POOL_OUT, rescale);
  place(POOL_C0, 1);
  place(POOL_C1, !keyed);
  place(POOL_D1, mul);
  place(POOL_TABLE, (keyed || rescale) ? tables() : 0);
  place(POOL_SOURCE, keyed ? 2 : 0);
  place(POOL_PARTIAL_UP, keyed);
  place(POOL_PARTIAL_DOWN, keyed ? 2 * J * targets : 0);
  place(POOL_RING, (2 * block_set(J) + blocks - 1) / blocks);
  place(POOL_TEMP, (after() || unit_weight) ? 0 : log_n == 12 ? 4 : 2);
  place(POOL_ACC_Q, 2 * J);
  place(POOL_STORE, 2);
  cursor = round_bank(cursor);
  place(POOL_DIGIT, keyed ? digits * (buffer ? 2 : 1) : 0);
  place(POOL_NTT_OUT, 1);
  place(POOL_RCOEF, rescale);
  cursor = round_bank(cursor);
  place(POOL_SCRATCH, 1);
  return cursor;
}

static int trial(int kind, int J, int targets, int buffer) {
  int slots;
  memset(size, 0, sizeof size);
  if (kind == TRY_RESIDENT)
    slots = resident();
  else if (kind == TRY_SPILL || kind == TRY_SPILL_OUT)
    slots = spilled(kind == TRY_SPILL_OUT);
  else
    slots = streamed(J, targets, buffer);
  int fits = slots <= slots_total && (kind < TRY_SEARCH || block_set(J) <= RING_SET_MAX);
  if (num_trials < MAX_TRIALS) {
    trial_t *t = &trials[num_trials++];
    t->kind = kind;
    t->size = J;
    t->targets = targets;
    t->buffer = buffer;
    t->slots = slots;
    t->fits = fits;
  }
  return fits;
}

static void run(void) {
  int F = ring_set(), I = inner();
  num_trials = 0;
  result_fits = 0;
  result_kind = -1;
  result_size = result_groups = result_targets = result_buffer = result_copy = result_limbs = 0;
  result_mul_offset = 0;

  // Resident, then spilled for a keyed call, both only with one ring set of at most 12 entries
  if (F <= RING_SET_MAX) {
    if (trial(TRY_RESIDENT, 0, 0, 0)) {
      result_fits = 1;
      result_kind = TRY_RESIDENT;
      return;
    }
    if (allow_spill) {
      if (trial(TRY_SPILL, 0, 0, 0)) {
        result_fits = 1;
        result_kind = TRY_SPILL;
        return;
      }
      if (rescale && trial(TRY_SPILL_OUT, 0, 0, 0)) {
        result_fits = 1;
        result_kind = TRY_SPILL_OUT;
        return;
      }
    }
  }

  // Largest J that fits with one buffer and one target
  int J_max = 0;
  for (int J = 1; J <= I; J++) {
    if (!trial(TRY_SEARCH, J, 1, 0)) break;
    J_max = J;
  }
  if (J_max == 0) return;
  int H = (I + J_max - 1) / J_max;
  int J = (I + H - 1) / H;

  // Extras in their order until one does not fit
  int targets = 1, buffer = 0;
  if (keyed) {
    if (n >= 2 && !trial(TRY_EXTRA, J, 2, 0)) goto final;
    if (n >= 2) targets = 2;
    if (!trial(TRY_EXTRA, J, targets, 1)) goto final;
    buffer = 1;
    for (int t = 3; t <= n; t++) {
      if (!trial(TRY_EXTRA, J, t, 1)) goto final;
      targets = t;
    }
  }
final:
  trial(TRY_FINAL, J, targets, buffer);
  result_fits = 1;
  result_kind = TRY_SEARCH;
  result_size = J;
  result_groups = H;
  result_targets = targets;
  result_buffer = buffer;

  // Workspace limbs of a streamed call
  // A MUL reads the tensor product from the workspace, never the inputs
  result_copy = !mul && !rescale && ((after() || H == 1) ? meets_elsewhere : meets);
  result_limbs = 0;
  if (keyed) result_limbs += n + 2 * J * k;
  if (rescale || (after() && H > 1)) result_limbs += 2 * outputs * n;
  if (keyed && H > 1) result_limbs += digits * k + (digits - 1) * n;
  if (result_copy) result_limbs += 2 * n;
  result_mul_offset = result_limbs;
  if (mul) result_limbs += 3 * n;
}

// Build: lanes, banks, rows a bank. Call: N, n, k, alpha, digits, O, R, flags, MUL.
void plan_ref_run(int lanes, int banks, int bank_rows, int call_log_n, int q_limbs, int special,
                  int call_alpha, int call_digits, int call_outputs, int call_rotations,
                  int call_unit_weight, int call_rescale, int call_keyed, int call_packed,
                  int call_meets, int call_meets_elsewhere, int call_mul) {
  int slot_rows = (1 << call_log_n) / lanes;
  slots_total = banks * bank_rows / slot_rows;
  slots_per_bank = bank_rows >= slot_rows ? bank_rows / slot_rows : 1;
  log_n = call_log_n;
  n = q_limbs;
  k = special;
  alpha = call_alpha;
  digits = call_digits;
  outputs = call_outputs;
  rotations = call_rotations;
  unit_weight = call_unit_weight;
  rescale = call_rescale;
  keyed = call_keyed;
  packed = call_packed;
  allow_spill = call_keyed && special != 0;
  meets = call_meets;
  meets_elsewhere = call_meets_elsewhere;
  mul = call_mul;
  memset(base, 0, sizeof base);
  memset(size, 0, sizeof size);
  run();
}

int plan_ref_num_trials(void) { return num_trials; }

void plan_ref_trial(int i, int *kind, int *J, int *targets, int *buffer, int *slots, int *fits) {
  const trial_t *t = &trials[i];
  *kind = t->kind;
  *J = t->size;
  *targets = t->targets;
  *buffer = t->buffer;
  *slots = t->slots;
  *fits = t->fits;
}

void plan_ref_result(int *fits, int *kind, int *J, int *H, int *targets, int *buffer, int *copy,
                     int *limbs) {
  *fits = result_fits;
  *kind = result_kind;
  *J = result_size;
  *H = result_groups;
  *targets = result_targets;
  *buffer = result_buffer;
  *copy = result_copy;
  *limbs = result_limbs;
}

// First workspace limb of a MUL's tensor product, after the call's own limbs
int plan_ref_mul_offset(void) { return result_mul_offset; }

// Base slot and size of a pool in the last walk
void plan_ref_pool(int pool, int *first, int *slots) {
  *first = base[pool];
  *slots = size[pool];
}

#ifdef __cplusplus
}
#endif
