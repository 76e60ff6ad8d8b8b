/* DPI-C entry points of the reference model */
#ifndef SNK_MODEL_DPI_H
#define SNK_MODEL_DPI_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

/*
 * A 512-bit beat is passed as 16 uint32_t words, word 0 holding bits [31:0],
 * which is how "bit [511:0]" arrives through DPI (svBitVecVal). Byte b of the
 * beat is bits [8b+7:8b]. Offsets are byte offsets and must be 64-byte aligned.
 *
 * SystemVerilog side:
 *   import "DPI-C" function int      snk_model_new(input int seed);
 *   import "DPI-C" function void     snk_model_free(input int h);
 *   import "DPI-C" function void     snk_model_drop_keys(input int h);
 *   import "DPI-C" function void     snk_model_drop_image(input int h);
 *   import "DPI-C" function int      snk_model_set(input int h, input string name, input longint value);
 *   import "DPI-C" function int      snk_model_build(input int h);
 *   import "DPI-C" function int      snk_model_predict(input int h);
 *   import "DPI-C" function longint  snk_model_image_size(input int h);
 *   import "DPI-C" function longint  snk_model_addr(input int h, input string name);
 *   import "DPI-C" function void     snk_model_image_beat(input int h, input longint offset, output bit [511:0] beat);
 *   import "DPI-C" function int      snk_model_expect_status(input int h);
 *   import "DPI-C" function int      snk_model_streamed_calls(input int h);
 *   import "DPI-C" function int      snk_model_keydir_entries(input int h);
 *   import "DPI-C" function int      snk_model_expect_keydir(input int h, input int entry);
 *   import "DPI-C" function int      snk_model_expect_level(input int h);
 *   import "DPI-C" function longint  snk_model_expect_scale(input int h);
 *   import "DPI-C" function int      snk_model_outputs(input int h);
 *   import "DPI-C" function longint  snk_model_output_size(input int h);
 *   import "DPI-C" function void     snk_model_expect_beat(input int h, input int out, input longint offset, output bit [511:0] beat);
 *   import "DPI-C" function void     snk_model_actual_beat(input int h, input int out, input longint offset, input bit [511:0] beat);
 *   import "DPI-C" function int      snk_model_compare(input int h, input int out);
 *   import "DPI-C" function int      snk_model_mismatch(input int h, input int field);
 *   import "DPI-C" function real     snk_model_decode_error(input int h, input int out, input int max);
 *   import "DPI-C" function int      snk_model_dump(input int h, input int out, input string path);
 */

/* New empty case with its own PRNG seed; returns a handle (>= 0) or -1. */
int snk_model_new(int seed);

/* Release a case and all its memory. */
void snk_model_free(int h);

/*
 * Release the keys, weights and masks of a built case, whose image already holds them,
 * and later its image, once that is in device memory. Its codes, addresses and
 * expected outputs stay, and image beats read after the image is dropped are zero. A
 * case at N = 2^16 on 32 limbs holds about 2 GB in these.
 */
void snk_model_drop_keys(int h);
void snk_model_drop_image(int h);

/*
 * Set one case parameter before snk_model_build; returns 0, or -1 for an
 * unknown name. Names and defaults:
 *   op            1 CONV (default), 2 ROTSUM, 3 MUL
 *   log_n         log2 N (12)
 *   top           L, top level (3)
 *   special       k, special primes (2)
 *   dnum          key-switch digits (2)
 *   level         level of the input ciphertext (top)
 *   base          device address of image byte 0 (0x1000_0000), 64-byte aligned
 *   ws_size       workspace bytes, or -1 (default) for room for every spill, -2 for
 *                 exactly what the job needs, -3 for one beat less than that (a streamed
 *                 MUL counts its 3n limbs of d0, d2 and d1)
 *   irq           descriptor IRQ flag (1)
 *   tag           descriptor tag (0x5A5A0001)
 *   CONV:   height width channels_in channels_out gap kernel stride depthwise
 *           (defaults 4 4 4 8 1 3 2 0)
 *   ROTSUM: rotations (R, 2) outputs (O, 1) rescale (0)
 *           rot0..rot63   rotation of entry r in slots (default r),
 *           conj0..conj63 1 makes entry r a conjugation instead
 *           unit_weights  1 encodes every W[o][r] as the constant 1
 *   MUL:    level is that of A, level_b that of B (default level), square (0) 1 makes
 *           ct_b equal ct_in, and rescale (0). Both inputs hold random slots with real and
 *           imaginary parts in [-1, 1] at scale 2^36.
 *           header_scale_a, header_scale_b  when >= 0, the raw Q16.32 scale written into the
 *                         header of A or B (bits [47:0]); the data stays at 2^36 and the
 *                         expected output scale follows the headers (-1); a square has
 *                         only A's
 *   Faults: bad_keydir    entry index whose Galois element is corrupted (-1); for MUL entry 0
 *                         gets an element other than 1
 *           mark_entry    entry index whose RELIN flag is flipped (-1): a MUL entry 0 loses
 *                         it, a ROTSUM or CONV entry gains it
 *           mark_key      entry index whose key header RELIN flag is flipped (-1): the MUL
 *                         relinearization key loses it, the rotation key of a keyed ROTSUM or
 *                         CONV entry gains it
 *           bad_header    1 log_n, 2 q_limbs or 3 p_limbs made wrong in a weight header (0);
 *                         for MUL 1 log_n plus one or 2 level L + 1 in an input header
 *           bad_header_call  0 the first weight (ROTSUM, or a layer's kernel call), g + 1
 *                         the first mask of group g's placement (0); for MUL 0 A, 1 B
 *           bad_desc      descriptor field spoilt for DESC (0): 1 a reserved geometry byte
 *                         (byte 8 of a MUL, 20 otherwise), 2 the mask field of a ROTSUM or MUL
 *                         set to ct_in, 3 a flag of another opcode (RESCALE for CONV,
 *                         DEPTHWISE otherwise)
 *   after         handle of an earlier built case (-1). Its first output is this case's
 *                 input (A of a MUL, whose B is then fresh at level_b unless square), and
 *                 its ring, secret and context object are shared; log_n, top, special,
 *                 dnum and level follow it.
 *   Build of the engine, for the DESC and CAPACITY predictions: lanes banks bank_rows
 *   max_log_n max_limbs (defaults 64 64 512 16 32, the full build)
 *   show_plan     1 prints the placement, groups and workspace of every call when the case
 *                 is built or predicted
 *   out_shift     ROTSUM or MUL: bytes from ct_in to ct_out, a multiple of 64, so the
 *                 outputs meet the input (and B of a MUL, which lies after A); -1 (default)
 *                 places them apart
 *   out_stride    ROTSUM: bytes between outputs, a multiple of 64 (0, default: an output's size)
 */
int snk_model_set(int h, const char *name, long long value);

/*
 * Generate the secret, keys, input, weights, masks and context, run the
 * model and lay out the memory image. Returns 0, or -1 if the parameters are
 * outside what the model supports (a message is printed).
 */
int snk_model_build(int h);

/*
 * Completion code of the case from its parameters alone (DESC, LEVEL, CAPACITY or NONE), with
 * a drawn workspace (-1, -2, -3) taken as enough and "after" ignored, so set the level. The case
 * stays unbuilt. Tests use it to weight their draws toward jobs that complete.
 */
int snk_model_predict(int h);

/* Bytes in the image, a multiple of 64, starting at the "base" address. */
long long snk_model_image_size(int h);

/*
 * Device address of a named item: "desc" (the 64-byte descriptor, to be
 * copied into a ring entry), "ctx", "keydir", "ct_in", "ct_out", "weight",
 * "ct_b" (B of a MUL, the same as weight), "mask", "ws", "end". ct_out and ws
 * lie inside the image and hold zeros.
 * Returns -1 for an unknown name.
 */
long long snk_model_addr(int h, const char *name);

/* One beat of the image at a byte offset from "base". */
void snk_model_image_beat(int h, long long offset, uint32_t *beat);

/*
 * Completion code the engine must report (0 NONE, 1 DESC, 3 CAPACITY, 4 LEVEL, 5 KEYDIR).
 * A case chained to one that fails is never started, and its code here is not used.
 */
int snk_model_expect_status(int h);

/* Calls of the built case that take the streamed placement, over every call of the job */
int snk_model_streamed_calls(int h);

/* Entries of the case's key directory. */
int snk_model_keydir_entries(int h);

/*
 * Completion code the engine must report when directory entry "entry" no longer matches
 * (its Galois element, or that of the key object it names, when this is the first entry to
 * name that key). A DESC or LEVEL of the case comes first, and so does a CAPACITY of an
 * earlier call, or a fault that the case itself sets at an earlier entry; otherwise KEYDIR.
 * A MUL has the one entry 0, whose relinearization key is checked in the same call's setup
 * ahead of its CAPACITY. Returns -1 for an entry outside the directory.
 */
int snk_model_expect_keydir(int h, int entry);

/* Level and log2 scale (Q16.32) of the output, as in the completion record. */
int snk_model_expect_level(int h);
long long snk_model_expect_scale(int h);

/* Number of output ciphertexts and bytes of one, header included. */
int snk_model_outputs(int h);
long long snk_model_output_size(int h);

/* One beat of expected output ciphertext "out", offset from its base. */
void snk_model_expect_beat(int h, int out, long long offset, uint32_t *beat);

/* Hand one beat of the engine's output ciphertext "out" to the model. */
void snk_model_actual_beat(int h, int out, long long offset, const uint32_t *beat);

/*
 * Compare the whole actual output "out" with the expected one, header fields
 * (log_n, level, scale) and every coefficient. Returns the number of
 * mismatching fields and coefficients, prints the first, and records it for
 * snk_model_mismatch.
 */
int snk_model_compare(int h, int out);

/* First mismatch of the last compare: field 0 poly (-1 header), 1 limb, 2 coefficient. */
int snk_model_mismatch(int h, int field);

/*
 * Decrypt and decode the actual output "out" and compare it with the
 * model's float64 reference of the layer, rotation sum or MUL (the slot-wise
 * complex product of the input messages; a chained A is taken as its
 * decryption). Returns the mean absolute error over the valid slots, or the
 * maximum when max is 1.
 */
double snk_model_decode_error(int h, int out, int max);

/*
 * Write the inputs, weights and decoded actual output "out" of a CONV case
 * as text for accuracy.py, or the input messages and decoded output of a MUL
 * for mul_accuracy.py. Returns 0, or -1 if the file cannot be written.
 */
int snk_model_dump(int h, int out, const char *path);

#ifdef __cplusplus
}
#endif

#endif
