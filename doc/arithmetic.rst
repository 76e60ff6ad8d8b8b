Arithmetic specification
========================

Snooker-FHE computes RNS CKKS exactly. Every value that the engine writes is a
residue modulo a 36-bit prime, and every limb is fixed bit for bit by the
inputs and the rules below. The reference model and the expanders of the
sequencer are both written from this page, so wherever the engine has a
choice that changes a bit (where a weight is applied relative to ModDown,
how a residue is centred, which rotation comes next), the choice is made
here. Byte layouts of descriptors, objects and tables are in the *External
interface* specification and are not repeated.

Notation: ``[x]_q`` is x reduced into [0, q). ``n = N/2`` is the slot count.
A ciphertext at level l has the limbs of ``Q_l = q_0 q_1 ... q_l``. The special
primes are ``p_0 ... p_(k-1)`` with product ``P``. ``brev(j)`` reverses the
log2 N bits of j.

Parameters and primes
---------------------

=========== ================================================================
Parameter   Range
=========== ================================================================
N           2^12 to 2^16
L           top level, L + 1 ciphertext primes, at most 32
k           special primes, 1 to 32, with L + 1 + k at most 64
dnum        key-switch digits, 1 to 4
alpha       ``ceil((L+1)/dnum)`` Q primes a digit
=========== ================================================================

Every prime q lies in (2^35, 2^36) and satisfies ``q = 1 mod 2^17``, so one
prime table serves every N up to 2^16. Stored words are canonical residues in
[0, q) and are never in Montgomery form.

The host (and the model) pick the primes deterministically. The candidates are
``q = 2^36 + 1 - m*2^17`` for m = 1, 2, 3 and so on. A candidate is kept if it
passes Miller-Rabin with the twelve bases 2, 3, 5, ..., 37, which is exact
below 3.3 * 10^24. The first L + 1 primes found are ``q_0`` to ``q_L`` and the
next k are ``p_0`` to ``p_(k-1)``. The first three are 68718428161,
68712923137 and 68712005633, and the prime table does not depend on N.

For each prime and the job's N the root ``psi`` is found by trying x = 2, 3,
4 and so on. With ``w = x^((q-1)/2N) mod q``, the first w with
``w^N = q - 1 mod q`` is psi. Such a w always has order exactly 2N.

Barrett reduction uses ``mu = floor(2^72 / q)``, 37 bits. For a product
``x < q^2`` the estimate ``t = floor(floor(x / 2^35) * mu / 2^37)`` leaves
``r = x - t*q`` in [0, 3q), and at most two subtractions of q give the
canonical result. Because the result is unique, any correct reduction is
bit-exact with the model.

Encoding
--------

Only the host encodes and decodes. The engine never converts between slots and
coefficients, so this section fixes what the model and the test inputs mean,
not what the hardware does.

A message is a vector z of n complex slots. Slot i belongs to the root
``zeta_i = zeta^(5^i mod 2N)`` with ``zeta = exp(i*pi/N)``, and its conjugate
root carries ``conj(z_i)``. The plaintext polynomial ``m(X) = sum m_t X^t``
is the real polynomial with ``m(zeta_i) = Delta * z_i``, that is

``m_t = round((2*Delta/N) * sum_i Re(z_i * zeta_i^(-t)))``

rounded half away from zero. Delta is the scale. Its base-2 logarithm travels
with the object as an unsigned Q16.32 number. The model computes the sum with
a complex FFT of length N in double precision. Each ``m_t`` is then reduced
modulo every prime of the object and transformed to evaluation form.

Decoding takes the centred integer of each coefficient modulo ``Q_l``,
evaluates ``m(zeta_i)`` and divides by Delta. A decrypted coefficient is far
below ``q_0*q_1/2``, so the model forms it from the residues of ``q_0`` and
``q_1`` alone.

Weight and mask plaintexts of a layer use as their scale the prime that the
following rescale drops (``Delta_w = q_l`` for weights applied at level l),
so the ciphertext scale is unchanged across a multiply and rescale. Their
header carries ``log2 q_l`` as it appears in the prime table.

Number-theoretic transform
--------------------------

The forward transform of a limb ``a_0 ... a_(N-1)`` modulo q is negacyclic and
written in bit-reversed order:

``A[j] = sum_i a_i * psi^((2*brev(j)+1)*i) mod q``

so ``A[j] = a(psi^(2*brev(j)+1))``. The inverse returns the coefficients
exactly. Evaluation form is this output. Every ciphertext, plaintext and key
limb in memory is in evaluation form, and coefficient form exists only inside
ModUp, ModDown and rescale.

As an example, with N = 4 the four outputs are the evaluations at psi^1,
psi^5, psi^3 and psi^7, in that order.

Automorphism
------------

``sigma_g`` for odd g in [1, 2N) maps ``a(X)`` to ``a(X^g)``. In coefficient
form, ``a_i`` moves to position ``i*g mod 2N`` and is negated when that
position is at least N (it then lands at position ``i*g mod 2N - N``). In
evaluation form it is a pure permutation:

``B[j] = A[j']`` where ``2*brev(j')+1 = (2*brev(j)+1)*g mod 2N``.

Rotation by r slots uses ``g = 5^(r mod n) mod 2N`` and moves slot ``i + r``
to slot i (indices modulo n), so a positive r rotates left. Conjugation uses
``g = 2N - 1``. Rotation by 0 is ``g = 1``.

Base conversion
---------------

The fast base conversion takes a value x given by its residues ``x_i`` on S
source primes ``s_i`` (product M) to a target prime t. It works on centred
residues, and it is defined in two steps so that the lanes and the base
converter split it the same way as the model.

1. ``v_i = [x_i * [(M/s_i)^-1]_(s_i)]_(s_i)`` (a lanes multiply by a constant)
2. ``y = [ sum_i [v_i]_t * [M/s_i]_t - c * [M]_t ]_t``, where c counts the i
   with ``v_i > (s_i - 1)/2``

Step 2 equals ``sum_i v'_i * (M/s_i) mod t`` with ``v'_i`` the centred
representative of ``v_i`` in ``[-(s_i-1)/2, (s_i-1)/2]``. Both steps work in
coefficient form, one coefficient at a time. The constants come from the
context: the multipliers of step 1 are word 0 of the level constants, and the
table of step 2 holds the source moduli and, per target, ``[M]_t`` followed by
the ``[M/s_i]_t``.

Centring commutes with negation because every prime is odd, so the
conversion commutes with every automorphism.

Accumulated conversion
~~~~~~~~~~~~~~~~~~~~~~

The resident and spilled placements convert all sources of a target in one
micro-op. The streamed placement (see the *Microarchitecture* document,
section "Streamed placement") converts one source limb at a time and keeps a
partial sum of each target in the scratchpad between micro-ops. The last
partial sum is the y of step 2, bit for bit, as follows.

Write ``c_i`` for 1 when ``v_i > (s_i - 1)/2`` and 0 otherwise, so that
``c = c_0 + ... + c_(S-1)``. The term of source i is

``e_i = [ [v_i]_t * [M/s_i]_t - c_i * [M]_t ]_t``

and the partial sums are ``y_0 = 0`` and ``y_(m+1) = [y_m + e_m]_t``.
Reduction modulo t maps sums and products of integers to sums and products
modulo t, so

``y_S = [ sum_i ([v_i]_t * [M/s_i]_t - c_i * [M]_t) ]_t = [ sum_i [v_i]_t * [M/s_i]_t - c * [M]_t ]_t = y``.

Each ``y_m`` is a canonical residue in [0, t), as every stored word is, so
the final reduction of step 2 has nothing left to do and the bits of
``y_S`` are those of y. The centring term's partial sum after m sources,
``-(c_0 + ... + c_(m-1)) * [M]_t``, is carried inside ``y_m``, because each
term folds in its own ``-c_i * [M]_t``, and no count of centred sources is
kept beside it. The argument holds for any order of the sources and for any
split of them into micro-ops. A pass that feeds several targets keeps one
partial sum per target, with that target's constants.

For example, take the toy sources ``s_0 = 7`` and ``s_1 = 11`` (M = 77), the
target t = 13 and x = 67, the residue of -10. Then ``x_0 = 4``,
``x_1 = 1``, ``v_0 = 1`` and ``v_1 = 8``, and only ``v_1`` is centred
(``c_1 = 1``). With ``[M]_t = 12``, ``[M/s_0]_t = 11`` and
``[M/s_1]_t = 7``, step 2 gives ``[11 + 56 - 12]_13 = 3``. One source at a
time, ``e_0 = 11``, ``e_1 = [56 - 12]_13 = 5``, ``y_1 = 11`` and
``y_2 = [11 + 5]_13 = 3``. Both equal -10 modulo 13.

Key switching
-------------

Key switching is hybrid. At level l there are ``D = ceil((l+1)/alpha)``
digits. Digit d holds the Q primes ``d*alpha`` up to
``min((d+1)*alpha, l+1) - 1``, so the last digit holds
``l + 1 - alpha*(D-1)`` primes and can be shorter than the others. ``Q_d`` is
the product of the primes of digit d at level l. The extended basis is
``Q_l`` followed by the k special primes.

Keys
~~~~

Keys are generated at the top level L. The key of Galois element g has, for
each digit d < dnum, two polynomials on all L + 1 + k primes:

``b_d = -a_d * s + e_d + P * G_d * sigma_g(s)``, with ``a_d`` uniform.

The gadget ``G_d`` is ``(Q_L/Q_d) * [(Q_L/Q_d)^-1]_(Q_d)`` with ``Q_d`` taken
at level L. Modulo a Q prime it is 1 inside digit d and 0 outside, and the
factor P makes the term 0 on every special prime, so no large integers are
needed. A digit that holds no prime at level L has the term 0. At a lower
level the engine reads the limbs of ``Q_l`` and the special limbs and skips
the rest, which is exact because ``G_d`` is still 1 or 0 on every prime of
``Q_l``.

The relinearization key switches ``s^2`` to s. It has the same form with
``s^2`` (the product of the secret with itself, limb by limb in evaluation
form) in place of ``sigma_g(s)``:

``b_d = -a_d * s + e_d + P * G_d * s^2``.

ModUp
~~~~~

ModUp is done once per ciphertext, on ``c1``. Each limb of ``c1`` is taken to
coefficient form. Digit d is extended to every prime of the extended basis:
on its own primes ``U_d[j] = c1[j]``, and on every other prime of ``Q_l`` and
every special prime ``U_d[j]`` is the centred conversion of the digit's
coefficient residues (sources ``Q_d``, multipliers
``[(Q_d/q_i)^-1]_(q_i)``), transformed back to evaluation form.

Inner product
~~~~~~~~~~~~~

For a rotation by ``g != 1`` and each prime j of the extended basis:

=============================== ===================================================================
Term                            Value on prime j
=============================== ===================================================================
``T_1[j]``                      ``sum_(d<D) sigma_g(U_d[j]) * a_(g,d)[j]``
``T_0[j]``, j in ``Q_l``        ``sum_(d<D) sigma_g(U_d[j]) * b_(g,d)[j] + [P]_(q_j) * sigma_g(c0[j])``
``T_0[j]``, j special           ``sum_(d<D) sigma_g(U_d[j]) * b_(g,d)[j]``
=============================== ===================================================================

The automorphism is applied to the extended digits in evaluation form, which
is what lets one ModUp serve every rotation (hoisting).

For a rotation by 0 (g = 1) no key is read: ``T_0[j] = [P]_(q_j) * c0[j]``
and ``T_1[j] = [P]_(q_j) * c1[j]`` on the Q primes, and both are 0 on the
special primes.

ModDown
~~~~~~~

ModDown of an extended pair ``x`` gives, on every ``q_j`` of ``Q_l``,

``[ (x[j] - NTT_j(y_j)) * [P^-1]_(q_j) ]_(q_j)``

where ``y_j`` is the centred conversion from the special primes (sources
``p_i``, multipliers ``[(P/p_i)^-1]_(p_i)``) of the coefficient form of the
special limbs of x. It is applied to each polynomial of the pair. For an
x whose special limbs are 0, ModDown is an exact division by P, so a rotation
by 0 returns its input exactly.

Rotation by a single element g is therefore ``Rot_g(ct) = ModDown(T_0,
T_1)``, and decrypts under the original secret to ``sigma_g`` of the message
with a small added error.

Rescale
-------

Rescale takes a ciphertext from level l to l - 1 and fails with LEVEL at
l = 0. For each polynomial c:

1. ``r`` is the coefficient form of ``c[l]`` (inverse NTT modulo ``q_l``).
2. ``r_j`` is the centred conversion of r to ``q_j`` for j < l (the base
   converter with S = 1, where step 1 is the identity).
3. ``c'[j] = [ (c[j] - NTT_j(r_j)) * [q_l^-1]_(q_j) ]_(q_j)`` for j < l.

This divides by ``q_l`` with rounding to nearest. The log2 scale loses the
``log2 q`` of ``q_l`` from the prime table, and a plaintext multiply adds the
plaintext's log2 scale. Scales are added and subtracted as 48-bit Q16.32
integers, modulo 2^48.

Hoisted rotation sum
--------------------

The hoisted rotation sum is the one operation that every rotation of the
engine goes through. Given a ciphertext ``ct`` at level l, R Galois elements
``g_0 ... g_(R-1)`` (taken in order from the key directory) and O x R weight
plaintexts ``W_(o,r)``, it produces O ciphertexts

``acc_o = sum_(r<R) W_(o,r) * Rot_(g_r)(ct)``

with one ModUp for all R rotations. Where the weights are applied depends on
O and R.

Weights before ModDown (O <= R)
  The weights carry the Q limbs of level l and the special limbs. For each
  output, ``E_(o,p)[j] = sum_r W_(o,r)[j] * T_(p,r)[j]`` on every prime of the
  extended basis, and ``acc_o = ModDown(E_(o,0), E_(o,1))``. O ModDowns are
  done in all.

Weights after ModDown (O > R)
  The weights carry only the Q limbs. Each rotation is finished on its own,
  ``C_r = ModDown(T_(0,r), T_(1,r))``, and then
  ``acc_o = sum_r W_(o,r) * C_r`` on the primes of ``Q_l``. R ModDowns are
  done in all.

A call with unit weights (used inside the layer below) takes ``W_(o,r) = 1``
on every prime and O = 1, so it is the before-ModDown case. When the
RESCALE flag is set, every ``acc_o`` is rescaled once at the end and the
output level is l - 1. The output log2 scale is the input scale plus that of
the weights (of ``W_(0,0)``), less ``log2 q_l`` when rescaled.

Sums modulo a prime do not depend on order, so the engine may accumulate the
terms in any order. The choice between the two cases does change bits, and
it must follow the rule above.

Multiplication
--------------

MUL multiplies ciphertexts A = (a0, a1) and B = (b0, b1) at level
``l = min(l_A, l_B)``. Each input is taken on the limbs of ``Q_l`` alone, so the
deeper input loses its limbs above l. For every Q prime ``q_j`` of ``Q_l``, in
evaluation form, the tensor product is

=========== ====================================================
Value       Limb j
=========== ====================================================
``d0``      ``[a0[j] * b0[j]]_(q_j)``
``d1``      ``[a0[j] * b1[j] + a1[j] * b0[j]]_(q_j)``
``d2``      ``[a1[j] * b1[j]]_(q_j)``
=========== ====================================================

and ``(d0, d1, d2)`` decrypts under ``(1, s, s^2)``. A square (B equal to A)
has the same values, so ``d1[j] = [2 * a0[j] * a1[j]]_(q_j)``.

Relinearization is one key switch of ``(0, d2)`` with the relinearization key,
with ``(d0, d1)`` added as the terms of a rotation by 0. It is the hoisted
rotation sum above with one term, unit weight and O = 1, in which ``d2``
takes the place of c1 for ModUp (each digit's limbs in coefficient form, and
``U_d[j] = d2[j]`` on the digit's own primes), the automorphism is the
identity, and on every prime j of the extended basis

=============================== ===================================================================
Term                            Value on prime j
=============================== ===================================================================
``T_1[j]``, j in ``Q_l``        ``sum_(d<D) U_d[j] * a_d[j] + [P]_(q_j) * d1[j]``
``T_0[j]``, j in ``Q_l``        ``sum_(d<D) U_d[j] * b_d[j] + [P]_(q_j) * d0[j]``
``T_p[j]``, j special           ``sum_(d<D) U_d[j] * (b_d[j] or a_d[j])``
=============================== ===================================================================

with ``a_d`` and ``b_d`` of the relinearization key. The product is
``ModDown(T_0, T_1)``, which equals ``(d0 + t0, d1 + t1)`` for the key switch
``(t0, t1)`` of ``(0, d2)``, with no pass of its own for d0 and d1. The final
digit may be shorter than the others, as in every key switch. With RESCALE
the product is rescaled once (section "Rescale"). Its log2 scale is the sum
of the inputs' log2 scales, less ``log2 q_l`` when rescaled, modulo 2^48.

Convolution layer
-----------------

The layer is the multiplexed parallel convolution of Lee et al. (*Low-Complexity
Deep Convolutional Neural Networks on Fully Homomorphic Encryption Using
Multiplexed Parallel Convolutions*, section 4), fixed here into a short
sequence of hoisted rotation sums, rescales and additions. It computes, for
output channel o and output position (y, x),

``out[o][y][x] = sum_(c, a, b) w[o][c][a][b] * in[c][s*y + a - h][s*x + b - h]``

with kernel size f, ``h = (f-1)/2``, stride s and zero padding outside the
input (the usual "same" cross-correlation). A depthwise layer has
``c_o = c_i`` and ``out[c][y][x] = sum_(a,b) w[c][a][b] * in[c][s*y+a-h][s*x+b-h]``.

Geometry
~~~~~~~~

Let the descriptor give height ``H_i``, width ``W_i``, channels ``c_i`` and
``c_o``, gap ``k``, kernel f and stride s. Then:

=================== ==================================================================
Quantity            Value
=================== ==================================================================
row pitch           ``V = k * W_i`` slots (the width of the multiplexed image)
block               ``B = k^2 * H_i * W_i`` slots
input blocks        ``t_i = c_i / k^2``
copies              ``p = n / (c_i * H_i * W_i)``, the input is held p times
output size         ``H_o = H_i/s``, ``W_o = W_i/s``
output gap          ``k_o = s * k``, so the row pitch and block stay V and B
output blocks       ``t_o = max(1, c_o / k_o^2)``
output copies       ``p_o = n / (t_o * B)``
groups              ``G = max(1, c_o / p)`` (1 for depthwise)
channels a group    ``m = min(p, c_o)`` (``c_o`` for depthwise)
=================== ==================================================================

All of these are powers of two.

Packing
~~~~~~~

A tensor with gap k (the multiplexed packing) puts element (y, x, c) at slot

``S_k(y, x, c) = (c div k^2)*B + (k*y + (c mod k^2) div k)*V + k*x + (c mod k)``

and repeats the whole image every ``t * B`` slots, where t is its number of
blocks, so every slot of the ciphertext is used. The input is packed with gap
k and p copies, the output with gap ``k_o`` and ``p_o`` copies. For example,
the 16x16x16 input of the accuracy layer (k = 1) at N = 2^14 puts channel c in
block c of 256 slots and holds two copies. Its 8x8x32 output (``k_o = 2``)
puts channel o in block ``o div 4`` at row offset ``(o mod 4) div 2`` and
column offset ``o mod 2`` within each 2x2 cell, and holds four copies.

Steps
~~~~~

The input is at level l, which must be at least 2 (LEVEL otherwise). The
layer is this fixed sequence.

1. **Kernel.** One hoisted rotation sum of the input with ``R = f^2`` and
   ``O = G``, rotation r being kernel offset ``(a, b) = (r div f, r mod f)``
   by ``rho_r = k*((a-h)*V + (b-h))`` slots, with weights ``U_(g,r)`` and no
   rescale. Its outputs ``y_g`` stay at level l. The centre offset is a
   rotation by 0.
2. Then for each group g in order:

   a. **Channel sum** (not for depthwise). ``y_g`` is replaced by a run of
      unit-weight rotation sums, each with R = 2, the first rotation by 0 and
      the second by ``delta``, that is ``y_g + Rot(y_g)``, for ``delta`` in
      this order: ``2^e`` for ``e < log2 k``, then ``2^e * V`` for
      ``e < log2 k``, then ``2^e * B`` for ``e < log2 t_i``. Afterwards the
      slot ``pi*t_i*B + k*y*V + k*x`` holds the full sum over input channels
      for position (y, x) of copy pi.
   b. **Rescale** ``y_g`` to level l - 1.
   c. **Placement.** A hoisted rotation sum of ``y_g`` with ``R = m`` and
      O = 1, rotation pi (``pi < m``) by ``r_(g,pi)`` with weight ``M_o``,
      ``o = g*m + pi``, and no rescale. The results of all groups are added
      into one ciphertext z (the first result is z) at level l - 1.

3. **Replication.** For ``e < log2 p_o`` in order, z is replaced by a
   unit-weight rotation sum with R = 2, rotations by 0 and by
   ``2^e * t_o * B``.
4. **Rescale** z to level l - 2. This is the output.

The channel sum and the replication run before the rescale that follows
them, while the scale still holds the extra factor of the weight or mask. The
rounding of their ModDowns is then divided by that factor, and the error of
the layer is dominated by the two rescales. Running them after the rescale
instead raised the mean error of the accuracy layer in the model from
2^-24.1 to 2^-21.7.

The channel sum and the replication are ordinary rotation sums with weights
1, so their rotation by 0 follows the rule of the key-switching section and
their result is exactly ``z + Rot(z)``.

The placement rotation moves the finished sum of output channel o from where
step 2 left it to where the output packing wants it. For a standard layer,
channel ``o = g*m + pi`` was computed in copy pi, at ``src = pi*t_i*B``; for a
depthwise layer, channel ``o = pi`` was computed at
``src = S_k(0, 0, o)``. The destination is ``dst = S_(k_o)(0, 0, o)`` and

``r_(g,pi) = (src - dst) mod n``.

Weights and masks
~~~~~~~~~~~~~~~~~

Weight ``U_(g,r)`` for kernel offset (a, b) puts, for every input position
(y, x) with y and x multiples of s and with ``0 <= y+a-h < H_i`` and
``0 <= x+b-h < W_i``, and for every channel c, the value below at slot
``pi*t_i*B + S_k(y, x, c)``. Every other slot is 0.

=========== ===================== =====================================
Layer       Copies pi written     Value
=========== ===================== =====================================
standard    ``pi < m``            ``w[g*m + pi][c][a][b]``
depthwise   ``pi = 0``            ``w[c][a][b]``
=========== ===================== =====================================

Mask ``M_o`` is 1 at ``S_(k_o)(y, x, o)`` for every output position (y, x)
in the first output copy, and 0 elsewhere.

Weights are encoded at scale ``q_l`` and masks at scale ``q_(l-1)``, so the
output scale equals the input scale. Weights carry the special limbs when
``G <= f^2`` (applied before ModDown), and masks always do, because the
placement has O = 1.

In memory the plaintexts of a layer lie back to back, each one a header and
its limbs, so plaintext i starts ``i * (64 + limbs * N * 9/2)`` bytes after
its base. Weight ``U_(g,r)`` is plaintext ``g*f^2 + r`` of the weight base,
with ``l + 1`` limbs, plus k when it carries the special limbs. Mask ``M_o`` is
plaintext o of the mask base with ``l + k`` limbs. The engine takes the log2
scale of the weights from weight 0 and that of the masks from mask 0.

Key directory order
~~~~~~~~~~~~~~~~~~~

Every rotation sum of the layer takes the next R entries of the key
directory, one entry per rotation and a rotation by 0 included, in the order
in which the steps above run. The expected Galois element of an entry is
``5^(rotation mod n) mod 2N``, which is 1 for a rotation by 0. The directory
therefore holds, in order:

1. ``f^2`` entries for the kernel offsets ``r = 0 ... f^2 - 1``;
2. for each group g: ``2 * (2*log2 k + log2 t_i)`` entries for its channel
   sum (standard layers only), in pairs (1, element of ``delta``), then m
   entries for its placement;
3. ``2 * log2 p_o`` entries for the replication, in pairs (1, element).

The engine compares every entry with this list and stops with KEYDIR at the
first difference. Rotation-by-0 entries have a key address of 0.

Accuracy layer
~~~~~~~~~~~~~~

The accuracy target layer (16x16x16 to 8x8x32, 3x3, stride 2, gap 1, at
N = 2^14 with 12 ciphertext limbs, dnum 4 and 4 special primes) works out as
follows.

=================================== ======================================
Quantity                            Value
=================================== ======================================
V, B, t_i, p                        16, 256, 16, 2
k_o, t_o, p_o                       2, 8, 4
G, m                                16, 2
kernel call                         R = 9, O = 16, weights after ModDown
weight plaintexts                   144, 12 limbs each at level 11
mask plaintexts                     32, 11 + 4 limbs each
channel-sum rotations per group     256, 512, 1024, 2048
placement rotation for o = 2g + pi  ``(4096*pi - 256*(o div 4) - 16*((o mod 4) div 2) - (o mod 2)) mod 8192``
replication rotations               2048, 4096
key directory entries               9 + 16 * (8 + 2) + 4 = 173
levels                              input 11, output 9
image size (model's layout)         619,078,784 bytes
model result                        mean error 2^-24.1, maximum 2^-21.5
=================================== ======================================

The inputs are drawn uniformly from [-1, 1] and the kernel weights from
[-1/12, 1/12], from seed 2026 of the model's generator, and the decrypted
output is compared with a float64 convolution.
