Design review
=============

The architecture was reviewed before any RTL was written, by reviewers who
worked concrete cases through it: operations meeting on the same state, full
queues, errors and resets in mid-operation, and the budgets. A second reading
of the plan later added DR-12 to DR-15, DR-16 records a change made while
the scoreboard was built, DR-17 a change made after the full scratchpad
was timed in parts, and DR-18 one made after the reduced scratchpad's layout. Each row below is a fault that was
shown with a failing case, the fix now in the design, and what runs it today.
Where the covering test does not exist yet, the row says so.

The change of DR-17 was reviewed after it was built, from the documents
alone. The reviewer worked sleep requests of one to four cycles, a write to a
sleeping bank with a dependent read on another port, grants in adjacent
cycles, reset and flush with grants in flight, and the budgets, and found no
fault in the logic. The placement of the write crossbar, the cycle in which a
wrapper enters retention, and some gaps in the documents came out of it.
They are in the implementation document and the known issues.

DR-19 to DR-24 come from the review of the streamed placement, a third way
to place a call for large rings, which the *Microarchitecture* document
(section "Streamed placement") and the interface document (section
"Capacity") describe as it is built. DR-25 to DR-29 come from a second review
of the same documents, whose faults are all of low severity. That review
also swept the slot formula over every legal combination, worked the cases
and the budget of the documents again, and checked the accumulated
conversion, the order of stores and loads by pool region, and abort, bus
errors and reset, and found them to hold.

DR-30 and DR-31 come from a third review, of the documents as built. It
worked the 32-limb rotation sum and the few-limbs case at 2^16, the layer
whose kernel call has more weight groups than kernel rotations, in-place
rotation sums in two groups, streamed calls without keys, the workspace
formula per opcode and a workspace one unit too small through the text. It
checked the accumulated conversion against the centred one bit for bit and
compared an independent reading of the slot rule with the reference model
on 183 random streamed calls, and found these to hold.

DR-32 to DR-35 are the faults that the plan's review found in the MUL job
before its design was written, and DR-36 to DR-40 come from a review of the
MUL documents before its RTL. That review recomputed the slot and workspace
examples, the largest MUL call per build, the transform and traffic budget
and the cycle aim at 2^14, and worked the square and the in-place tensor
micro-op through the scoreboard, and found them to hold.

DR-41 to DR-47 come from a review of the interface document's changes for
the Q-channel and the register port across an engine reset, before their
RTL. The reviewer worked resets of 8, 31 and 32 cycles and back to back in
every phase of a register read and write, a reset in each Q-channel state,
the drain window and the open write burst after a reset into Q_STOPPED,
and the ring and CTRL writes after a reset. It found the cold-reset rule, a
response taken in the last cycle before a reset, an address offered or
accepted next to a reset, and write data taken only from the cycle after
its address to hold.

.. list-table::
   :header-rows: 1
   :widths: 6 34 7 30 23

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-1
     - A key ring slot is filled (F0), read by a lane micro-op (L0) and
       refilled (F2) in program order. F0 retires while L0 still waits in the
       lanes queue. A scoreboard that counts only issued readers lets F2
       issue, and L0 multiplies the next rotation's key. The next limb's digit
       NTT overwriting the current digits fails the same way.
     - high
     - Accesses to a region are ordered in program order and counted when a
       micro-op enters its pending queue. A writer waits for every earlier
       reader and writer. Each region has a write epoch and reader counts for
       two epochs, and the expander stalls rather than open a third.
     - Sequencer unit test (unit-seq, random streams against a
       program-order reference), the scoreboard proof (``make formal``) and
       top-backpressure, a rotation sum and a layer under heavy memory
       backpressure, bit-exact. The ports cannot stall the lanes themselves,
       so no run does that.
   * - DR-2
     - During each limb's key stream the NTT's next micro-op has its producer
       issued but its destination still being read. Enabling the clock for
       any queued micro-op kept the NTT clock on about 98% of the key
       streaming run against the 60% target.
     - high
     - A unit's clock enable is on only while it is busy, its issue slot holds
       a micro-op, or the head of its pending queue can issue now. Only ready
       micro-ops reach a unit.
     - Power controller unit test (unit-pwr), the sequencer checker's rule
       that no unit is gated with work in its issue slot, and top-keystream,
       which measures the NTT enable off on 73.0% of cycles and the base
       converter off on 95.0%.
   * - DR-3
     - Banks stayed awake for every region of the plan, so the six banks of the
       c1 coefficient pool held dead data awake through the last limb's
       64,512-cycle key stream.
     - medium
     - The expander marks the last reader of every value. A region is live
       from its producer's issue to its last reader's retire, and a bank with
       no live region and no pending access sleeps.
     - top-keystream counts bank-cycles awake with no live data beyond
       sleep entry, and measures zero.
   * - DR-4
     - With only the current limb's digits resident and one ModDown after the
       last limb, every limb boundary left 4,000 to 8,000 cycles without read
       data and the tail about 62,500. Read-data valid came to about 87%
       against 90%.
     - high
     - Digit limbs are double-buffered. Special-limb accumulators are
       converted as soon as the special limbs are done and each Q limb is
       finished when its accumulator completes, so there is no ModDown tail.
     - top-keystream reports the figure. It is 85.1% against 90%, so the
       target is not met yet (see the known issues).
   * - DR-5
     - In a hoisted weighted sum the centre tap (rotation by 0) took no key, so
       nothing entered the c1 accumulator and every 3x3 layer lost w*c1.
     - high
     - Rotation by 0 adds (P mod q_j)*W*c0[j] to the c0 accumulator and
       (P mod q_j)*W*c1[j] to the c1 accumulator of each Q limb, and nothing
       to the special limbs. The model follows the same rule.
     - top-rotsum (rotation by 0, by slots minus 1 and conjugation,
       bit-exact), the model's self-checks and the expander unit test.
   * - DR-6
     - The accuracy layer has 16 weight groups and 8 keyed offsets. One
       hoisted ModDown per group needs 128 special-limb accumulators, the
       whole scratchpad, and twice the transforms.
     - high
     - One key-switch call has O outputs. O is the number of groups when that
       is at most the number of rotations, with the weights applied before
       ModDown, and otherwise the number of rotations, with the weights
       applied after ModDown.
     - top-rotsum runs O <= R and O > R bit-exact. The accuracy layer
       (top-accuracy) does not pass yet.
   * - DR-7
     - With as many special primes as digit limbs and every prime near 2^36,
       key-switch noise is about 2^-21 per rotation at scale 2^36, and the
       layer's mean error reaches about 2^-19 against 2^-20.
     - high
     - The accuracy layer uses one more special prime than digit limbs (12
       ciphertext limbs, dnum 4, 4 special limbs), and the base conversion
       works on centred residues, defined exactly in the arithmetic
       specification.
     - The model's accuracy check against a NumPy float64 convolution
       (``make test-model``) gives 2^-24.1 mean and 2^-21.5 maximum. The
       engine's run, top-accuracy, does not pass yet.
   * - DR-8
     - The plan counted 36 limbs of scratchpad at 2^14 where the key streaming
       run needs about 57, and its cells total 9 MiB against the 8 MiB of the
       requirement.
     - medium
     - Budget corrected to 29 of 64 banks. The 9 MiB stays because a bank keeps
       the requirement's 32 Ki words and each word holds 36 bits.
     - top-keystream reports a peak of 40 live banks, more than the budget
       of 29, within the 64 banks.
   * - DR-9
     - The 2^16 transform had 132 cycles of margin and left out the twiddle
       multipliers and the N^-1 scaling, which as a separate pass costs 2,048
       cycles (18,916 against 17,000).
     - medium
     - N^-1 is folded into one inverse stage. The twiddle multipliers are in
       the budget, and the target is 16 cycles between passes.
     - NTT unit test (unit-ntt-2p16): 16,696 cycles forward and 16,713
       inverse at 64 lanes, against 17,000.
   * - DR-10
     - The Q-channel could accept between two queued jobs, and a doorbell
       written while the clock is stopped can never complete, so the engine
       hangs.
     - high
     - The engine denies while a job is queued or running, the ring holds
       unfetched descriptors, an interrupt is pending or a transaction is
       outstanding. QACTIVE also follows AWVALID and ARVALID of the register
       port combinationally, and the register port accepts nothing while
       quiescent.
     - Power controller unit test, top-qchannel and top-qchannel_busy.
   * - DR-11
     - The engine alone is reset during key streaming with 32 reads and 16
       writes outstanding. Their responses arrive after reset on the same ID
       and are taken as the ring fetch's data, and the write response count
       underflows.
     - high
     - After reset the mover holds RREADY and BREADY high, discards responses
       and issues no request until a drain window has passed with no response.
       No port accepts a transfer while in reset.
     - Mover unit test with the memory model not reset, top-reset and
       top-reset_job (a job reset in mid-run, then run again bit-exact).
   * - DR-12
     - At 2^16 with 20 limbs the special-limb accumulators spill to the
       workspace. A mover store to workspace address X and a later mover load
       of X name different scratchpad regions, so nothing orders them, and AXI
       does not order a read after a write. The load can return stale
       residues that are all below their primes.
     - high
     - Each workspace extent is a scoreboard region, named as destination by
       the store and as source by the load, and a store retires only after its
       last write response.
     - The layer walker passes its intermediates through workspace extents
       under this rule, and a rotation sum that does not fit spills its c1
       coefficient limbs, special accumulators and rescale inputs the same
       way. Checked by the expander's checker, the expander unit test (spilled
       cases at 2^14), top-conv, top-red-rotsum and top-ntt_speed (a 2^16
       rotation sum that spills).
   * - DR-13
     - The engine alone is reset after a 16-beat write burst was accepted and
       5 of its W beats were sent. The interconnect takes the first 11 beats of
       the next burst as the rest of the old one, and every later write is
       shifted.
     - high
     - The mover never leaves an accepted write address with beats owed. The
       specification's reset section gives the rule the mover is built to.
     - Mover unit test (unit-dma), reset in mid-write with the memory model
       not reset.
   * - DR-14
     - Gated units whose busy flag starts at 0 with random state elsewhere
       receive no clock during a synchronous reset, so nothing in them is
       cleared, and they start from random state.
     - high
     - Every clock enable is forced on while rst_n is low, and the
       specification gives a minimum reset length that covers the clock gate
       and reset pipeline.
     - Power controller unit test (unit-pwr, enables forced on in reset) and
       top-reset-random and top-reset_job-random, which start from random
       state.
   * - DR-15
     - Two jobs are queued and the second reads the first's output. The first
       stops with an AXI read error after writing some limbs. Whether the
       second then runs, waits or is dropped was left open.
     - medium
     - An error stops dispatch as well as fetch. Jobs already queued are
       dropped, each with a completion record carrying CANCELLED, before the
       error is posted, and nothing runs until software clears the error.
     - Command unit unit test (unit-cmd) and top-ring.
   * - DR-16
     - A chain of in-place multiply-accumulates into one accumulator makes
       every micro-op both a reader and a writer of the region, so each opens
       a new epoch. With two epochs and a stall on the third, the expander
       stops after two micro-ops of the chain until the first retires, and the
       lanes run one micro-op at a time.
     - medium
     - Each region keeps running counts of writers and readers entered and
       retired, and a micro-op records the entered counts. Issue compares
       retired counts with the record. Nothing stalls but a full pending
       queue. The ordering rules are unchanged.
     - Sequencer unit test against a program-order reference, and the
       scoreboard proof (unbounded at 2 regions, bounded to 9 cycles at 4
       regions).
   * - DR-17
     - The full scratchpad's grant path runs combinationally from a port
       queue's head through the arbiter and about 900 ps of wire to a corner
       half-bank's access register: about 2,236 ps against the 2,222 ps
       period at WC, and about 3,143 ps when a corner bank's ready feeds the
       same grant (``make synth-spad-join`` with the wire estimate of the
       implementation document).
     - high
     - A launch register beside the arbiter holds each grant, and each bank
       gives the arbiter a registered ready. The longest segment becomes
       about 1,630 ps. Reads return five cycles after the grant instead of
       four. The bank passes sleep to its arrays only after three cycles of
       ``bank_sleep``, so a grant taken on the stale ready still finds them
       awake. After a wake a held access is granted a cycle later than
       before.
     - Scratchpad unit tests (unit-spad rows, with short sleep pulses under
       traffic, the wake latency of a held read and a read just after a
       write on another port), whose checker asserts the five-cycle latency,
       grant order at the arrays, awake arrays two cycles after every grant
       and write ordering across ports. The top-level rows of the rotation
       sum, the layer, key streaming, the NTT speed, sleep_write and reset
       from random state. The segment budgets are estimates until
       ``make synth-spad-join`` is run again.
   * - DR-18
     - In the reduced build's routed scratchpad, a bank's registered ready
       feeds the arbiter, whose grant pops a write port's two-entry queue by
       shifting its 2,304-bit entries and loads the launch register's data.
       The grant then selects the next value of 6,912 data flops per write
       port, and the path missed setup at WC by 661.2 ps (``make pnr``).
     - high
     - Each row stays in the queue slot it was written to, and head and tail
       pointers move instead. The launch register's data loads whenever the
       port's head is valid, not on the grant. The grant now reaches only
       the pointers, the small fields and the launch register's valid,
       targets and addresses. Cycle behaviour is unchanged.
     - Scratchpad unit tests (unit-spad rows), the scratchpad proof in
       ``make formal`` (head order and data, pops of a valid head), and the
       top-level rows, whose records and cycle counts are the same as before
       the change. The reduced scratchpad's layout closes on this RTL
       (``make pnr``).
   * - DR-19
     - The resident and spilled placements keep c0, c1 and a key ring of
       whole limbs in the scratchpad. At N = 2^16 the full build has 32
       slots, and a ROTSUM with n = 3, dnum 1, k = 3 and R = 1 needs 34 of
       them spilled, so a call at 2^16 completes only with 2 limbs and at
       2^15 with at most 12. A ciphertext of 32 limbs at 2^16 alone takes
       twice the scratchpad.
     - high
     - A third placement, streamed, tried after the spilled one. It keeps
       whole slots only for what the current limb needs and loads the rest
       from device memory through rings of fixed size. The base converter
       accumulates a conversion one source limb at a time, and a call with
       many accumulators runs them in groups. CAPACITY then comes only from
       the workspace size, or from G or m above 64 in a CONV.
     - The plan test (unit-plan) against an independent plan and every
       case of the documents, the expander test on streamed calls at 2^12
       and 2^14 (unit-expand-stream, unit-expand-stream-2p14), the 32-limb
       ROTSUM and CONV on the reduced build (top-red-all_limbs), and a
       ROTSUM at 2^16 on three limbs, which fits only streamed
       (top-stream_2p16), all bit-exact. A ROTSUM at 2^16 with 32 limbs,
       which measures read data valid against the 80% aim, and a CONV at
       2^16 run outside ``make test``.
   * - DR-20
     - A standard CONV at N = 2^16 from 32x32x32 to 32x32x32, kernel 3, level
       31, k = 12 and dnum 3 has one copy, so the placement of group 0 is a
       rotation by 0 with no key. Its resident placement needs 153 of 32
       slots, and the rule that ends a call without keys with CAPACITY when
       it does not fit resident stops the job before any streamed try.
       Depthwise rescale calls, 1x1 kernels, the final rescale and N = 2^12
       with 32 limbs on the reduced build fail the same way.
     - high
     - Every call has a streamed form, with or without keys, and the streamed
       try takes the place of that rule in the order of the tries.
     - Calls without keys streamed on 32 limbs (top-red-stream_unkeyed),
       the placement of group 0 and the final rescale of the 32-limb CONV on
       the reduced build (top-red-all_limbs), and the plan test's cases of
       that layer at 2^16. A CONV at 2^16 runs outside ``make test``.
   * - DR-21
     - With the weights after ModDown the accumulators of a call are its
       rotations, 9 in a kernel call against G = 32 outputs. Run in groups of
       rotations, a group holds only its rotations' share of every output,
       and writing the outputs per group keeps only the last group's share.
     - high
     - The outputs are partial sums in a workspace pool with a region of its
       own. Each group after the first loads them, adds its share and stores
       them back, and the last group writes the outputs. The workspace
       formula counts the pool.
     - A CONV whose kernel call runs streamed in two groups of rotations
       (top-red-stream_layer), and the expander test's calls with the
       weights after ModDown in two and three groups, bit-exact.
   * - DR-22
     - A ROTSUM at 2^16 with n = 32, k = 12, dnum 3, R = 8, O = 8 and ct_out
       equal to ct_in runs in three groups of outputs. Group 0 writes output
       0 over the input, and groups 1 and 2 load c0 and c1 from it.
     - high
     - A call that would read an overwritten input copies c0 and c1 to a
       workspace pool in its prep and reads only the copy (see DR-27 for when
       it copies).
     - In-place ROTSUMs in two groups on the reduced build
       (top-red-stream_in_place) and in the expander test, bit-exact.
   * - DR-23
     - The first budget of the streamed placement fed four targets from each
       ModUp pass and counted about 2 M beats of conversion sources. Each
       target prime needs one conversion per digit with its own partial sum,
       and the conversion table takes a slot, so one target a ModUp pass fits
       and the sources come to about 6 M beats, about 18 M reads in all. With
       those corrections the first pool list needed 33 of 32 slots in the
       worst legal case (dnum 4 with RESCALE).
     - medium
     - Budget recomputed with one target a ModUp pass and as many ModDown
       targets as slots allow. A ROTSUM at 2^16 with 32 limbs and R = 8 reads
       17.48 M beats at dnum 3 and 21.86 M at dnum 4 with RESCALE. The worst
       legal case takes 24 slots, and 32 with the second digit buffer and
       three ModDown targets. The 80% aim stays, because every unit's work is
       well under the mover's time.
     - The plan test checks the worst legal case (24 slots, 32 with the
       extras). The ROTSUM at 2^16 with 32 limbs outside ``make test``
       reports its read-valid figure and each unit's busy cycles.
   * - DR-24
     - A ring orders a load against its readers but not a store against the
       load that reads the same limb back, because the two use different
       slots. The last special accumulator's store and the first ModDown load
       of that limb can overlap on the bus and return the stale limb.
     - medium
     - Every workspace pool of a streamed call has a region of its own, named
       as destination by its stores and as source by its loads, as for the
       spilled limbs of DR-12.
     - The expander's checker asserts that every store to the workspace
       names a workspace region as destination and every load from it as
       source. The streamed rows compare every pool bit-exact, and
       top-red-stream_ws_size uses every pool. No streamed row draws a long
       write latency.
   * - DR-25
     - The cost of 128 regions was counted with 6-bit counts, about 5,700
       flops. The counts are 8 bits wide, because the five units hold up to
       180 micro-ops, and the wider region field of each pending and
       in-flight entry was left out. The cost is about 7,300 flops.
     - low
     - The *Microarchitecture* document (section "Streamed placement",
       Regions) gives 6,208 flops for the new regions and about 1,080 for the
       wider field. The counts stay exact at 8 bits, since 180 is below 256.
     - Synthesis of the sequencer with 128 regions (``make synth``), whose
       flop count and dispatcher timing are compared with these figures. The
       estimate now also counts the ``block`` bit of each pending operand.
   * - DR-26
     - The interface gave the weight products of a streamed call as 2 unless
       A or U, 4 at N = 2^12, which also reads as 4 at 2^12 with the weights
       after ModDown, where the microarchitecture counts none. A ROTSUM on
       the reduced build at N = 2^12 with level 31, k = 20, dnum 4, R = 8 and
       O = 9 then runs in two groups of 4 with 944 workspace limbs under one
       reading and in three groups of 3 with 904 under the other. A ws_size
       of at least 16,662,528 bytes and below 17,399,808 runs under one
       reading and ends with CAPACITY under the other.
     - low
     - The interface reads 2 unless A or U, and 4 instead of 2 at N = 2^12,
       and works that ROTSUM as an example.
     - That ROTSUM in the plan test (944 limbs), and a ROTSUM with exactly
       its workspace and one beat less (top-red-stream_ws_size).
   * - DR-27
     - A ROTSUM at 2^16 with n = 32, k = 12, dnum 3, R = 8, O = 8, RESCALE
       and ct_out equal to ct_in runs in three groups, and the rule copied
       its input at a cost of 32 loads, 64 stores and 64 limbs (18.9 MB) of
       workspace. Its groups store only to the outputs pool, and the rescale
       step writes the outputs after all of the input is read, so no copy is
       needed. With the weights after ModDown only the last group writes
       outputs, and an output at the input's address needs no copy either. No
       result was wrong.
     - low
     - A call with RESCALE never copies. With the weights after ModDown or
       H = 1 a call copies only when an output meets the input and starts at
       another address. Any other call copies when an output meets the input.
     - The plan test's cases of that ROTSUM with and without RESCALE, the
       copy decision against an independent plan on random calls, the
       expander test's outputs at, across and beside the input, and
       top-red-stream_in_place (with the weights after ModDown and ct_out at
       ct_in, no copy), bit-exact.
   * - DR-28
     - A keyed ROTSUM at 2^16 with n = 32, k = 12, dnum 3, R = 9 and O = 32,
       whose directory entries 0 to 2 have g = 1, runs in three groups, and
       group 0 holds only rotations by 0. The group walked the Q limbs as a
       call without keys does, which loads c1[j] into a c1 slot, but a keyed
       call has none.
     - low
     - In a keyed call such a group loads c1[j] into the slot of the digit
       that owns j. It makes no digits, so the slot is free.
     - The expander test's calls with the weights after ModDown whose first
       group holds only rotations by 0, at 2^12 and 2^14, bit-exact.
   * - DR-29
     - Every channel sum of a CONV group but the first runs in place in the
       sum extent, and at 2^16 with n = 32, k = 12 and dnum 3 it runs
       streamed. Its loads of c0[j+1] and c1[j+1] named the region of its
       store of output limb j, so they waited for that store's last write
       response, and the loads queued behind them waited too. By estimate the
       read channel idles for about 23,000 cycles at each Q limb, about 0.7 M
       cycles a call. Only time is lost.
     - low
     - The sum extent gets a second region. A channel sum that runs streamed
       in place loads under the region of the extent's current value and
       stores under the other, so its loads wait only for the stores of the
       call before it.
     - The expander test's 3x3 layer on 16 limbs (unit-expand-stream),
       whose second channel sum runs streamed in place, bit-exact. The
       expander's checker does not assert the region rule, no directed
       top-level row runs a streamed channel sum in place, and no row
       reports the idle read cycles that the rule saves.
   * - DR-30
     - A keyed ROTSUM at 2^16 with n = 32, k = 12, dnum 3, R = 2, O = 3 and
       directory entries g = 1 and g = 5 runs with the weights after
       ModDown, and its rotation by 0 has no special part. The ModDown pass
       named only accumulators with a special part, but the ends of a
       special and of a Q limb named every accumulator, which gives
       ``(acc − NTT(stale slot))·P^-1`` for the rotation by 0 in place of
       ``acc·P^-1``. The RTL already skipped that accumulator.
     - low
     - The micro-op order names accumulators with a special part at both
       ends of a limb, and says that the accumulator of a rotation by 0
       with the weights after ModDown is only scaled by ``P^-1``.
     - The expander test's calls with the weights after ModDown whose first
       group holds only rotations by 0, at 2^12 and 2^14 (unit-expand-stream,
       unit-expand-stream-2p14), bit-exact.
   * - DR-31
     - The Capacity section said that every call fits streamed, with no
       condition on the build. A build of 8 lanes, 64 banks of 512 rows and
       MAX_LOG_N 16 is within the build parameters' ranges, but has 4 slots
       at 2^16, where the smallest streamed call needs 10, so every call at
       2^16 ends with CAPACITY there.
     - low
     - The claim is made for the two builds of this release, and a build
       with other parameters needs at each N at least the slots of the
       largest streamed placement at J = 1, which the section tabulates.
     - The model's limits sweep (``make test-model``) on both builds. No
       other build is tested.
   * - DR-32
     - MUL: d2 in evaluation form is the digit that owns Q limb j and is read
       again when limb j comes up. A plan that keeps only d0, d1 and d2's
       coefficient form can reuse d2's slot after its inverse transform, and
       every Q limb then gets a wrong relinearization. Keeping all four
       resident instead needs at least 67 of 64 slots at N = 2^12 with 32
       limbs on the reduced build.
     - high
     - d0 and d2 take the places of c0 and c1 of the call, so d2 stays as long
       as c1 would, and d1 has a pool of its own. All are counted by the
       Capacity rule. A MUL that does not fit resident or spilled runs
       streamed, with d0, d2 and d1 in the workspace.
     - MUL bit-exact at 2^14 resident (top-mul_perf, top-mul_accuracy), at
       2^12 with 32 limbs streamed on the reduced build
       (top-red-mul_all_limbs), and at 2^16 with 32 limbs on the full build
       (``make stream-mul``, outside CI).
   * - DR-33
     - MUL: the Capacity rule called a call keyed only when a Galois element
       differs from 1, and relinearization uses the identity, so a MUL that
       does not fit resident would end with CAPACITY before its spilled try.
     - medium
     - The call of a MUL is keyed because its term has a key. Its directory
       entry and key header carry the RELIN mark, and a ROTSUM or CONV that
       names a marked entry or key ends with KEYDIR.
     - A MUL that fits only spilled completes (top-mul_capacity,
       top-red-mul_capacity), and the KEYDIR cases for a missing mark and
       for a marked key in a ROTSUM (top-mul_errors, top-red-mul_errors).
   * - DR-34
     - MUL: a micro-op has at most two destinations, but the tensor step
       writes three values. A naive split writes d1 over an input that the
       micro-op for d2 then reads.
     - medium
     - The step is two lane micro-ops, LOP_TENSOR1 first (d1 into its own
       pool) and LOP_TENSOR0 second, which alone may write in place. A square
       names the same operands for both inputs.
     - MUL and square bit-exact on both builds (top-mul, top-red-mul), the
       lanes' unit test with the tensor micro-ops in place and as squares
       (unit-lanes), and the proof lanes_tensor_progress.
   * - DR-35
     - MUL with inputs at levels 3 and 5: each input's c1 starts after its
       own l+1 limbs, so loading B at the job's level reads B's c0 limb 4 as
       c1 limb 0, and the product is silently wrong.
     - medium
     - Each input is addressed by the level in its own header.
     - MUL with inputs at different levels, both ways, bit-exact
       (top-mul_levels, top-red-mul_levels).
   * - DR-36
     - A streamed MUL at 2^12 with 32 limbs on the reduced build. The
       tensor object was described as a ciphertext that the call takes as
       its input, but every ciphertext has a 64-byte header, so either every
       load is 64 bytes off or the object needs 64 bytes more than the
       workspace formula gives, and with ws_size at the formula the last d1
       limb is written past the workspace.
     - medium
     - The interface document gives the address of every limb of d0, d2 and
       d1 after the call's own limbs, with no header.
     - A streamed MUL with a workspace of exactly its need and one unit less
       (top-mul_capacity, top-red-mul_capacity), and the 32-limb MUL with
       exactly the 3,981,312 bytes of the example (top-red-mul_all_limbs).
   * - DR-37
     - A MUL at 2^14 with dnum 1 (F = 2, a ring of four slots in two sets).
       The tensor loads were said to use the first four slots of the ring,
       but slots 2 and 3 are set 1, whose key loads name other regions. If
       the tensor loads name the region of their slot index, the first key
       load of set 1 does not wait for the last tensor step and can
       overwrite b0 and b1 before they are read.
     - medium
     - The tensor loads use the first two entries of both sets and name the
       regions that the key loads into those entries name.
     - MUL at level 0, where D = 1 and the ring is four slots in two sets,
       resident on both builds (top-mul_levels, top-red-mul_levels), and the
       expander's unit test with dnum 1 (unit-expand).
   * - DR-38
     - The directory entry's flags were said to be 0 in their other bits in
       one place and ignored in another, and the key header's byte 7 had no
       rule, although it used to be ignored on read.
     - low
     - Bit 0 of each is RELIN and the other bits are ignored. The interface
       document notes that a rotation key with bit 0 of byte 7 set now stops
       a ROTSUM or CONV with KEYDIR.
     - The KEYDIR cases and the flag bits without a meaning
       (top-mul_errors, top-red-mul_errors).
   * - DR-39
     - A streamed MUL whose B overlaps the workspace: the pre-pass stores d0
       over B's limbs before it reads them. The document only said that the
       output must not meet the workspace and gave no outcome.
     - low
     - The meeting table states that an object over the workspace is not
       checked and gives undefined outputs, and that an overwritten entry,
       header or key can change the code.
     - None. The outcome is undefined and no test places objects there.
   * - DR-40
     - A MUL whose A has a bad log_n and whose B header read fails, a MUL
       at level 0 with RESCALE and a failing read of B's header, a MUL entry
       with key address 0, and a ws_size between W and W + 3n limbs for a
       streamed MUL had no stated outcome.
     - low
     - B's header is read only if A's passes DESC, LEVEL is judged after
       both, the key address is not checked, and the streamed MUL's
       capacity check uses W + 3n.
     - A read error on B's c1 and one on B's header ahead of LEVEL
       (top-mul_rd_error, top-red-mul_rd_error), the DESC and LEVEL cases of
       top-mul_errors, and the workspace rows of DR-36.
   * - DR-41
     - The power manager lowers QREQn while a job runs with a write burst
       open and the engine is reset alone before it answers. The engine
       leaves reset in Q_STOPPED, and a manager that stops the clock or
       power there freezes an open burst and an owed register response.
     - high
     - The engine may be reset alone only in Q_RUN or Q_STOPPED, with the
       clock running through the reset. In Q_STOPPED the engine was idle
       when it accepted, so it owes the interconnect nothing. A reset in
       Q_REQUEST, Q_DENIED or Q_CONTINUE is stated as not supported.
     - Resets in Q_RUN and Q_STOPPED (top-port_reset,
       top-red-port_reset). No test resets the engine in the unsupported
       states.
   * - DR-42
     - An engine reset from Q_RUN makes ``qaccept_n`` fall while QREQn is
       high, and one from Q_DENIED or Q_CONTINUE changes two outputs at
       once, which the Low Power Interface's moves forbid outside a reset.
     - low
     - None. The block follows the interface's rule for a device in reset,
       outputs low in reset, as its requirements ask, and the unsupported
       states are those of DR-41.
     - Both outputs low in every reset cycle and the exit after it
       (top-port_reset, top-red-port_reset, unit-pwr).
   * - DR-43
     - A write response is owed with ``bready`` low and the engine is reset.
       ``bvalid`` falls for the reset and rises again after it, although
       the interconnect was not reset.
     - low
     - None. No port offers a transfer while its logic is in reset, as the
       requirements ask. The interface document says that a protocol
       checker on the interconnect side must be told of an engine reset, as
       for the memory port.
     - The owed read and write responses across a reset (top-port_reset,
       top-red-port_reset, unit-cmd).
   * - DR-44
     - A read address is accepted in the last cycle before a reset. Whether
       the read happens during the reset, on the old registers, or after it
       was not stated, and the same for a held write.
     - medium
     - Nothing in the record changes during a reset, so the record that the
       reset found decides. The read and write latencies outside reset are
       stated.
     - The held read across a reset (top-port_reset, unit-cmd).
   * - DR-45
     - The document said that ``qaccept_n`` rises in the third cycle after
       the release. The synchronizer resets low and ``qaccept_n`` is a
       register, so the fourth is the earliest.
     - medium
     - The fourth cycle, and an access offered in the first cycle after the
       release is accepted three cycles later.
     - The access in the first cycle after a reset (top-port_reset,
       top-red-port_reset, top-reset).
   * - DR-46
     - A CTRL write with ENABLE set has its address held across an engine
       reset. Carried out after the reset, it enables the engine with ring
       and completion bases of zero, and the next doorbell fetches from
       address 0. A held ABORT would halt the fresh engine.
     - medium
     - A write whose address is held across a reset is answered with SLVERR
       and changes nothing.
     - The held write across a reset (top-port_reset, top-red-port_reset,
       unit-cmd).
   * - DR-47
     - A held STATUS read carried out in the first cycle after a reset
       returns QUIESCENT set, while the register map gave STATUS a reset
       value of zero. The document also named four Q-channel states, said
       that WREADY depends on no input, and listed too few outputs as gated
       with ``rst_n``.
     - low
     - STATUS reads 0x8 after reset until the Q-channel reaches run, and the
       wording is corrected.
     - None beyond the rows above.
