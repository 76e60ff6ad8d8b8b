Known issues
============

This is the one list of what does not work yet: failing tests, targets that
are missed or not yet measured, features not yet built, and weaknesses found
by tests, probes or reasoning. Each failing test is also named in
``dv/known_failures.txt``, so ``make test`` runs it and reports it without
failing the run.

Failing tests
-------------

Two rows of ``dv/tests.txt`` fail today, and ``dv/known_failures.txt`` lists
them. Each aims at a case that no row reaches, and each job in them
matches the model bit for bit.

* top-red-sleep_compute expects an NTT or lanes access to wait on a
  sleeping bank. It never sees one (see Weaknesses).
* top-red-context_refill expects a read of context constants while
  micro-ops of the job are pending. It never sees one (see Weaknesses).

The row top-red-abort_failed found that an abort written while a job
drained after a read error ended the job with ABORT, although the interface
document gives such a job its own code. The mover now tells the sequencer of
each error response as it arrives, and the command unit posts the failed
job's code. The row passes, as does the same case on the full build
(top-abort_failed) and with the abort written 0, 2
and 300 cycles after the error beat.

The hang that top-random-fault-s111 found (a read error on a
layer's input limb other than the last) is fixed in the mover's load and
store units, and the rows top-red-layer_axi_error (in CI) and
top-layer_axi_error (in ``make test-release``) run that case directly.

Targets
-------

.. list-table::
   :header-rows: 1
   :widths: 25 20 55

   * - Target
     - Requirement
     - State
   * - NTT of a 2^16 limb
     - 17,000 cycles
     - Met. The NTT unit test (``make test``, row unit-ntt-2p16) gives 16,696
       cycles forward and 16,713 inverse at 64 lanes, issue to retire. At the
       top level (row top-ntt_speed) the worst of 12 transforms in a 2^16
       rotation sum takes 16,724 cycles.
   * - Key streaming, read data valid
     - at least 90%
     - Met, with little margin: 90.2% in ``make test``, row top-keystream.
   * - Power proxy
     - NTT and base converter enables off at least 60%, no awake bank
       without live data
     - Met in ``make test``, row top-keystream: NTT enable off 71.2%, base
       converter off 94.7%, and no bank awake without live data beyond
       sleep entry (the engine's own counter, which also counts sleep
       entry, gives 496 bank-cycles out of 41.9 million awake).
   * - Accuracy
     - 2^-20 mean, 2^-16 maximum
     - Met by ``make accuracy`` at commit d2ab361, whose RTL is the
       current one: 2^-24.17 mean and 2^-21.72 maximum against NumPy, in a
       run of 45,008,826 cycles (the same as in release 1.0) with read data
       on 48.4% of them, which took 46 minutes of wall time in the
       simulator on the loaded build machine.
   * - Streamed rotation sum at N = 2^16 on 32 limbs, read data valid
     - at least 80% (an aim of the microarchitecture document, not a
       requirement)
     - Met: 90.1% in ``make stream-rotsum`` at commit d2ab361, whose RTL is
       the current one (19,409,516 cycles, the same as at commits 049a273
       and 9442b97, NTT enable
       off 81.1%, converter off 81.3%, no bank awake without live data
       past sleep entry). On the same commit the
       layer with one keyed call read on 82.2% of its 23,390,929
       cycles (``make stream-conv``) and the layer with a keyed call of every
       kind on 80.5% of its 49,661,961 cycles (``make stream-layer``), the
       same cycles as at commit 049a273, both bit-exact. These targets run
       outside CI.
   * - MUL at N = 2^14 on 12 limbs, 4 special, dnum 3, with RESCALE
     - at most 500,000 cycles from the doorbell to the completion record (an
       aim of the microarchitecture document, not a requirement)
     - Met, with little margin: 494,388 cycles in ``make test``, row
       top-mul_perf (493,092 in the record), 104 transforms. The NTT enable
       is off on 10.7% of the cycles and the converter's on 85.8%, and the
       counters give 288 dead bank-cycles, all within sleep entry (none by
       the probe). These figures have no target.
   * - Accuracy of one MUL with RESCALE at N = 2^14, scale 2^36, dnum 4
     - 2^-20 mean, 2^-16 maximum against a NumPy float64 product (an aim)
     - Met: 2^-24.41 mean and 2^-21.84 maximum in ``make test``, row
       top-mul_accuracy, checked by ``dv/model/mul_accuracy.py``.
   * - Core clock, 450 MHz on ASAP7
     - no negative slack
     - Met by the synthesis estimate of every unit and scratchpad part
       under a setup margin of 111 ps (5% of the period), so each keeps 111
       ps or more against the clock (``make synth``, summary in the
       implementation document, section "Synthesis of the full build"). The
       sequencer's row is from commit d2ab361, the NTT unit's and the power
       controller's from commit 7dfb9f5 and 28dc66e, and the other rows from
       commit 2816bc1, whose RTL of those units is the same. The thinnest
       rows under the margin are the scratchpad's arbiter part (3 ps), the
       NTT unit (17 ps), the converter (19 ps) and the command unit
       (38 ps). The sequencer now has 114 ps under the margin. It fell 122
       ps short after the stop of the expander's walks, which changed no
       path of its own, because synthesis built one address sum as a ripple
       chain, and it had missed by 110 ps once before. Its address sums move
       by tens of picoseconds from one edit to the next, so a later change
       can take it under the margin again. The full build is
       not laid out. With the grant and the bank's ready
       registered, the write data picked in each bank and the port queues
       popped by pointer, the grant path's four
       segments fit on a full-size floorplan by the wire estimate (``make
       synth-spad-join``): 841 ps from a port queue to a launch register,
       1,634 ps from a corner bank's ready to a launch register, 2,094 ps
       from it to the pop of a port queue, and 1,532 ps from a launch
       register to a corner half-bank's access and data registers, against
       2,222 ps. The crossbar part's STA gives 151.4 ps of setup at WC on
       commit 2816bc1.
   * - Layout of the reduced build
     - every net routed, no DRC violation, no negative slack, routed netlist
       equal to the RTL
     - Met on the current RTL by every unit: every net routed, no DRC
       violation, no negative slack at WC and BC, and every routed netlist
       proved equal to its RTL (``make pnr``). The units that the streamed
       placement changed were laid out again at commit 56967b8, the
       expander once more at commit ad250c0, and the command unit, the
       expander and the lanes, which the MUL job changed, at commit 25b80d9,
       the lanes and the converter with their registered operands at commit
       61c0023, the expander, which the module split and the sequencer's timing
       changes touched, at commit f3d17c3, and the NTT unit, the scratchpad
       and the power controller, which the flush rules changed, at commits
       7dfb9f5 and 28dc66e, and the expander, which the stop of its walks
       changed, at commit d2ab361, whose RTL is the current one.
       The sequencer is laid out and proved as its expander and dispatcher,
       from reset, and the two join at WC with 62.1 ps to spare without the
       wire between them. snk_spad, on its own macro placement, closes with
       24.1 ps of setup at WC and 28.7 ps of hold at BC, the least setup
       slack at WC of the reduced build. The least hold slack at BC is
       16.7 ps (snk_seq_dispatch).
   * - Coverage
     - 90% of lines and branches
     - Met. ``make coverage`` on commit d2ab361, whose RTL is the current
       one, gives 99.5% of lines (5,805 of 5,832) and 98.7% of branches
       (1,930 of 1,956) over every RTL file, merged from the Verilator rows
       of ``dv/tests.txt`` (unit tests and top-level tests on both builds),
       and hits all 77 cover points. The lowest file
       is snk_seq_layer.sv at 90.9% of branches.

Limits
------

Every feature of the interface document is built. A call that fits neither
resident nor spilled runs streamed, so on both builds every ring degree runs
with every limb count up to 32 (the reduced build at N = 2^12 only), and a
job ends with CAPACITY only when its workspace is too small or a CONV has G
or m above 64. ``dv/model/test_limits.py`` (``make test-model``) checks the
model's limits table, 32 limbs for every job shape and N on both builds,
with DESC where a layer does not fit N/2 slots. The claim holds for the two
builds of this release. A build with other parameters needs, at each N, at
least the slots of the largest streamed placement at J = 1 (interface
document, section "Capacity"), and no such build is tested.

The full build is synthesized and timed in units and parts but not laid
out, because even the reduced build is past the 40,000 cells of a
whole-block layout.

An engine reset on its own is supported only while the Q-channel is in
Q_RUN or Q_STOPPED (interface document, section "Q-channel"). A reset in
Q_REQUEST, Q_DENIED or Q_CONTINUE leaves the engine in Q_STOPPED while it
may still owe the interconnect the rest of an open write burst or a register
response, and no test resets the engine there. After every reset ``qactive``
is high for the mover's drain window, in Q_STOPPED too, so a power manager
that follows it wakes an engine that was reset while stopped, although that
engine owes the interconnect nothing.

Weaknesses
----------

* CI fits the 90 minutes that the project allows on two cores only on a
  fast machine. The run of ``.ci/run`` on commit d2ab361, pinned to two
  cores while other pinned jobs used the machine's other cores, passed in
  68 minutes (``make test`` 58 minutes and 6,952 CPU-seconds, ``make
  mutants`` 8 minutes), within the 90 minutes but not the 70 aimed at. On
  the earlier build machine the same rows took more than twice the CPU time
  (top-spill_special 576 CPU-seconds against 256), and the run of commit
  873b8d9 took 107 minutes there, over the 90 minutes allowed and 13
  minutes inside the 120-minute limit. No row was moved out of CI, because
  no cheaper CI row runs the same test for the large ones
  (top-spill_special, top-spill_outputs, top-red-all_limbs and the aim
  rows). A two-core machine as slow as the earlier one could pass the limit
  with the next rows.

* ``make coverage`` no longer runs in CI, which took 62 minutes on two
  cores on commit f3d17c3 (implementation document, section "Continuous
  integration"). CI still builds and runs every Verilator row, but a change
  that lowers line, branch or cover-point coverage is found only when the
  change is closed and the coverage target is run.
* The streamed placement's largest cases run only outside CI. The rotation
  sum, the layer with one keyed call and the layer with a keyed call of every
  kind at N = 2^16 on 32 limbs are make targets (``make stream-rotsum``,
  ``make stream-conv``, ``make stream-layer``) of half an hour to an hour of
  CPU time each. All three passed bit-exact on commit 049a273, in 19.4 M,
  23.4 M and 49.7 M cycles, and all three again, in the same cycles, on
  commit d2ab361, whose RTL is the current one. The MUL at N = 2^16 on 32
  limbs (``make stream-mul``, 11.7 M cycles, bit-exact on the same commit)
  also runs only outside CI. In CI the full build streams one call at 2^16 on
  3 limbs (top-stream_2p16), and the reduced build streams at 2^12 on up to
  32 limbs. The Verilator run of top-red-all_limbs is in ``make
  test-release`` only, because its streamed 32-limb rotation sum takes too
  long in the coverage build.
* The 3x3 layer on 32 limbs of the reduced build runs only in ``make
  test-release`` (row top-red-all_limbs-layer, 678 CPU-seconds on commit
  408143a, bit-exact). top-red-all_limbs runs a 1x1 layer on every limb in
  CI.
* The random test's streamed chains on the reduced build start at level 12 or
  below, so that a seed stays within a few hundred CPU-seconds. Seed 27 runs
  in CI, and seeds 7 and 17 in ``make test-release``.
* No streamed row runs with a long write latency, and no checker assertion or
  top-level row covers the rule that a channel sum streamed in place loads
  under one region of the sum extent and stores under the other (design
  review, DR-29). The expander's unit test runs that case bit-exact.
* No streamed job runs at the gate level. The netlists simulate about 385
  cycles a CPU-second, and the shortest first streamed job of the tests
  (stream_unkeyed, 920,171 cycles) would take about 40 minutes.
* The lanes' progress proof issues no block operands, so the lanes' block
  read is checked only in simulation (unit-lanes and the streamed top-level
  rows). The scoreboard proof stays at 4 regions, so the dispatcher's 128
  regions are checked in simulation only.
* The expander's unit test checks the micro-op stream against its model in
  program order, so it cannot see two regions that share rows at the same
  time. Mutant M61 (a second temporary slot in a streamed rescale) passed it
  and was killed only by the top-level row top-red-stream_unkeyed.
* The MUL aim at N = 2^14 is met with 5,612 cycles to spare (494,388 of
  500,000, top-mul_perf), so a slower memory or a later change to the
  transforms can miss it. The run is bound by the NTT unit, whose enable is
  off on only 10.7% of its cycles.
* The lanes' tensor proof (lanes_tensor_progress) is bounded to 48 cycles,
  so its retire bound of 44 holds only for the first micro-ops after reset,
  and it issues tensor micro-ops alone. Mixes of tensor and other micro-ops
  are checked in simulation only (unit-lanes and the MUL rows).
* A square runs the same two tensor passes as a product, so its d1 takes
  four products where three would do. The lanes' time is small against the
  loads, so the aim is not affected.
* The streamed MUL's pre-pass stores its three pools under one workspace
  region, so each store of the tensor object waits for the one before it to
  retire. A 12-limb pre-pass at 2^12 emits its micro-ops in about 27,800 of
  its job's 1.10 M cycles.
* The random test's fault seeds draw MUL jobs. In CI they put a KEYDIR (the
  RELIN mark cleared in the relinearization key's header), a read error on
  B and an abort on a MUL, and ``make test-release`` adds a read error on a
  key limb, a directory entry with g = 2, a write error and a lost record.
  No seed draws the DESC of a MUL's mask field, which the directed row
  mul_errors covers.
* The engine does not check whether an object of a job lies over its
  workspace. The interface document states that the outputs are then
  undefined, and no test places objects there.
* The reference model's decryption of a product before its rescale
  (three limbs) repeats the two-limb decryption's loop, and the rotation
  loop's states for [P]·c0 and [P]·d1 differ only in their operand. Each
  could be one piece of code, which would be a change with its own tests.
* The streamed key switch's micro-op builder (``snk_ks_stream_uop``) copies
  every field of its decode and loop structures into a local name of its
  own, which repeats the structures' field lists, and its loop control
  (``snk_ks_stream_loop``) repeats the resident rotation loop's key, weight
  and table steps for its own states. Reading the fields in place, and one
  shared step for both loops, would serve. Each is an RTL change with its own
  closure.
* Some repetition is left in the sequencer after the module split. In the
  plan's PlanLimbs step, ``out_offset``, ``digit_offset`` and ``own_limbs``
  each restate the same leading terms, where each could add one term to the
  one before. The job shape's ``ws_mul_addr`` always equals
  ``ws_copy_addr``, so the field could go. The tensor object's d2 and d1
  addresses of a MUL are registered both in ``snk_seq_mul`` and, as the
  input's c1 and d1 bases, in ``snk_ks_stream``. The streamed input base is
  formed in both ``snk_ks_stream_decode`` and ``snk_ks_stream_loop``. None
  changes behaviour, and each is an RTL change with its own closure.
* The simulator printed a note that it hit an internal fault and started
  anew in one earlier run of the 2^16 layer with one keyed call (commit
  687f10a). That run still matched the model, but took about twice the CPU
  time of the later run on commit 049a273, which had no such note.
* Rows that repeat a CI row's test on another seed or in the other
  simulator run only in ``make test-release`` (test documentation, section
  Rows outside CI). In CI the full build's key streaming, backpressure,
  standard and depthwise layers and rotation sums, and the reduced build's
  backpressure,
  layers, rotation sum, full queue and busy Q-channel run in the simulator
  only.
* A simulator run that reaches the runner's time limit while it compiles
  its C files leaves the compiler's temporary files in the top folder of the
  clone.
* Synthesis lint (``make elab``) warns 42 times that registers behind a
  unit's clock gate read registers clocked on the same edge. The lint takes
  the clock gate as a black box. The wrapper's simulation model makes the
  gated edge in the same scheduling region as the core clock, so simulation
  and hardware sample the same values, but the warning stays.
* Verilator has no unknown values, so the testbench's check that control
  outputs are known after reset cannot fail there.
* The simulator twice hit an internal fault on earlier multi-hour runs of
  the accuracy layer and restarted the simulation. The run of commit a81dba8
  had none.
* The scoreboard orders regions, not rows, so a read of a part of a region
  that was never written passes once the region's writers have retired. Such
  a read (an extra micro-op from the key-switch expander) was found and
  fixed only because the RAM model returns unknown data for it.
* The expander's unit test checks results, not the exact micro-op stream, so
  it did not see that extra micro-op.
* The testbench's memory model hands write data to C as two-state values, so
  unknown bits written to memory become 0 before the scoreboard compares
  them. The bound checkers' below-the-prime assertions catch unknown data in
  the engine.
* The NTT's prime switch takes about 136 cycles against an aim of about 100,
  because the root table needs 15 squarings in a row through an 8-cycle
  multiplier. The 2^16 transform still meets its budget.
* The lanes and the base converter finish their current micro-op on a flush
  instead of ending it early. This is allowed, but it lengthens an abort.
* A region's bank footprint is the union of its producers' banks and is
  cleared only when the region is drained and dead, so a bank can stay awake
  a little longer than its data lives.
* The scoreboard's proof in ``make formal`` is unbounded at 4 regions with
  2 sources, 1 destination, pending queues of 2 and 1 micro-op in flight per
  unit. The same proof with 2 destinations and 2 in flight also passed, in
  about 5 minutes on a loaded machine, so it is left out of the target.
* The command unit's proof is bounded to 22 cycles on a queue of 2. Its
  descriptor check is replaced by a stand-in with the same timing and a free
  code, because the proofs' front end does not read ``$onehot``. It assumes
  that the register port's record starts empty, because the cold reset that
  clears it (32 cycles) is longer than the proof.
* The lanes' progress proof is bounded to 27 cycles, so its bound of 23
  cycles is checked for the first micro-ops after reset only. It uses a
  stand-in for the datapath with the same latency, a read port that answers
  after 2 cycles and a write port that is always ready. The cycle bound has no
  assertion in the lanes' checker, because in the engine it depends on the
  scratchpad's read latency.
* The plan proof covers the plan walk and the overlap scan alone. The
  expander's side of their handshake (a start only from idle and never with
  a stop, and the shape held during the walk) is checked by assertions in
  the expander's checker, in simulation only.
* The lanes' row queue proof is bounded to 16 cycles on a 4-bit, 8-entry
  instance.
* The scratchpad proof's ready task is bounded to 28 cycles at 4 ports,
  because PDR gave no answer on it in 8 minutes. Its other properties are
  unbounded. It leaves out the banks, the launch register and the return
  path, and the launch data is checked in simulation only.
* A prime table fill while micro-ops are pending is not tested. The row
  top-red-context_refill aims at it and fails (``dv/known_failures.txt``).
  On its ports the prime table is read once a job and the level constants at
  the start of each call, always with nothing of the job outstanding and
  every clock enable off, and the interface document does not say whether
  calls may overlap, so the case cannot be forced from the ports.
* PERF_DEAD_BANKS counts every bank-cycle awake with no live data and no
  access waiting, sleep entry included, so the dead-bank target is judged on
  the testbench's probe. The probe allows each idle spell of a bank 5 awake
  cycles, the two idle cycles before the sleep request and the three before
  the arrays sleep (interface document, section "Clock gating and bank
  sleep"), and counts every cycle beyond them.
* At 8 lanes the mover's unpack writes one 288-bit row a cycle, so it takes
  read data on at most about 56% of cycles. This limits only the reduced
  build.
* The full scratchpad (64 banks of 512 rows) does not synthesize whole on
  the build machine, which runs out of memory, so it is synthesized in parts
  (bank, port, arbiter, and the crossbar with the banks as black boxes).
* The timing step of ``make synth`` for the scratchpad's crossbar part needs
  11.6 GB and about 16 minutes (937 s) of CPU time, because the timer's
  time grows much faster than the number of input ports that carry an input
  delay, and the part has 18,854 port bits. For the same reason the bank's timing model
  takes about 4.6 minutes of wall time for each corner.
* The full-build margins under the 111 ps setup margin are thin in the
  scratchpad's arbiter part (3 ps), the converter (19 ps), the NTT unit
  (25 ps) and the sequencer (33 ps) by the synthesis estimate. The full
  build is not laid out, so these are not confirmed by a layout.
* The random test (rows top-random-s* and top-red-random-s*) draws jobs at
  N = 2^12 only, to keep each row to a few minutes. Its draw is weighted by
  the model's own CAPACITY prediction, so four in five jobs that the model
  says do not fit are drawn again. A job that reads another job's output is checked bit for
  bit but not decoded.
* The fault rows of the random test (top-random-fault-s* and
  top-red-random-fault-s*) draw ALIGN, KEYDIR, bus errors and aborts, one
  fault on about one job in four. They draw no fault on a ring fetch, the
  context or its conversion tables, a layer's weights or masks, or the
  workspace (a streamed MUL's pools included), and no DESC from a context header. A read error goes only on a
  beat that the job must read. An abort is aimed at a drawn cycle, not at a
  drawn micro-op. The row top-red-abort_complete aims aborts at every cycle
  from 11 before to 8 after a job's header write, which covers the cycle in
  which the job completes.
* ``make mutants`` in the CI run of commit d2ab361 killed 84 of the 94
  mutants, found 8 proved equivalent and 2 waived (M12, a lost overlap that
  no specified figure covers, and M92). M04 has left the equivalent list,
  because the expander's checker now kills it. The proofs of M07 and M59,
  whose units (the plan and the layer walker) the stop of the expander's
  walks changed, passed again on commit 5881810, whose RTL of both units is
  the current one. The other proofs last passed on commit 0b0e4d6, and
  their units have not changed since. M47's and M79's proofs cover the
  converter at 8 lanes and M78's the lanes' datapath at 8 lanes.
* Mutant M07's equivalence proof holds for the three parameter sets proved.
  A larger scratchpad would need the proof again.
* The scratchpad's row fields are 18 bits in the full build, enough for the
  full build's 2^21 words at 8 lanes, and 15 bits in the reduced build. The
  scratchpad and the dispatcher use only the low bits that BANKS x BANK_ROWS
  needs, but the other units compute rows at the package width, so
  synthesis of the full build keeps three row bits in them that the
  scratchpad ignores. No test runs a scratchpad above 2^17 rows. The 8-lane
  scratchpad of 2^21 words (2^18 rows) is only elaborated.
* The 16-lane rows take 2.4% (top-l16-rotsum) and 3.4% (top-l16-conv) more
  cycles with 2,048 rows a bank, which holds the full 2^21 words, than they
  did with 1,024. Their memory traffic is the same and their transforms take
  longer (3,721 cycles on average against 3,687), which points to more bank
  sharing. The cause has not been investigated.
* Only the rows top-red-rotsum-strict, top-red-conv-strict and
  top-conv-strict set ``SNK_RAM_STRICT_READ``, all three in the simulator.
  In every other row, and in the coverage run, the flop arrays other than the key
  directory still return their last word after its valid cycle.
* Only the scratchpad's testbench meets a sleeping bank on a port other than
  the mover's write port. The row top-red-sleep_compute aims at an NTT or
  lanes access that meets a sleeping bank at the top level and fails
  (``dv/known_failures.txt``). The banks of a call are woken together at its
  start while the mover loads its inputs and stay wanted until the call
  ends, so every wait on a sleeping bank with all units idle ends with the
  mover starting.
* The feature table of the top-level tests (``dv/tests/README.rst``) leaves
  L + 1 + k above 64 with no test aimed at it. It cannot be made on its own
  because L + 1 and k are each at most 32, so its DESC check is not reached
  from the ports. A packing gap above 32 needs N = 2^15 or more and is not
  tested (top-red-gap_max runs gap 32 at 2^12). The performance counters'
  high-word holding register has no top-level test either, because no test
  counts past 2^32. Only the register file's unit test (unit-cmd-regs), which
  drives the counters itself, checks it.
* The meeting-case rows aim at events that the ports show and sweep their
  register write over a window of cycles around them (dv/tests/README.rst).
  The interface document does not say how many cycles after the register
  port accepts a CTRL write it takes effect, so the rows check only the
  order of outcomes across the sweep. For example, an abort accepted one or
  two cycles before a read error beat still loses to it.
* top-red-abort_calls aborts between the calls of a 1x1 layer, whose kernel
  call is not keyed. An abort after a keyed kernel call is not run, because
  a 3x3 kernel call alone took 292,000 cycles.
* The plaintext header checks are tested at the top level on a ROTSUM's
  first weight and a CONV job's first mask (top-red-weight_headers). A bad
  header on the first weight of a CONV job's kernel call is tested only in
  the expander's unit test.
* The top-level bus-error rows (axi_rd_cancel, axi_wr_job) and the full-queue
  row run on the reduced build only. Their header-write checks cover a
  ROTSUM job, and top-red-abort_calls fails the header write of a CONV job.
  The fault rows of the random test also make the DR-15 case and an AXI_WR
  record at the top level on the full build (seeds 106 and 135), in the
  simulator only.
* 27 lines and 27 branches are hit by no test in ``make coverage``, and the
  test documentation (section Unreached lines and branches) gives each with
  its reason. Most are in the sequencer's handling of layer errors and
  stops: the layer walker's shape and workspace checks, its field check,
  which the command unit's check always meets first from the ports, its
  WkFinal step, and the expander's stop checks in the states between a
  layer's calls. The layer_errors, layer_limits and layer_axi_error rows
  are written for several of these but run only in the simulator, which
  counts no coverage. For the check of a conversion table too large for its
  packed slot it is not known whether a supported context reaches it.
  The expander's rule that a setup read's error wins over an abort that
  reaches it before the setup is done is reached only in the expander's unit
  test (rows unit-expand, unit-expand-vl and unit-expand-64), which aborts
  one and three cycles after an error on the first beat of the prime table.
  No top-level test makes that race. Two runs of top-red-abort_failed with
  the error on the first beat of the context read and of the key directory
  read (not kept as rows) ended the setup before the abort, written 6 cycles
  after the error beat, reached the sequencer.
* The scratchpad's 128-way read return fits the period on a full-size
  floorplan only if its multiplexer is placed as a tree along the banks. In
  the same way the write crossbar's OR for each half-bank must be placed at
  its bank, so that the four write ports' launch registers (9,216 bits) are
  broadcast from the middle rather than 128 half-bank rows of 1,152 bits.
* ``make gate`` simulates the synthesized netlists, not the routed ones, with
  cell models that have no delays. It checks no unknown payload except the
  bytes written to device memory. Its
  rotation sum is one job of the top-red-rotsum row on one seed. A unit's
  netlist alone takes random inputs that follow no protocol beyond replies
  to its own requests, so it reaches only shallow states (the sequencer
  issues no micro-op there).
* The abort sweeps over the NTT's transforms (rows top-abort_ntt,
  top-red-abort_ntt and top-abort_ntt_grow) meet the twiddle chains in
  flight only in windows a few cycles wide, and their points are fixed
  offsets into a transform. A change of a few cycles in the NTT's timing can
  move those windows off the points, and the rows would then pass without
  reaching the case. The reduced build's row reaches it only through its
  last-pass window, and no pass-0 or pass-2 point hung on the RTL before the
  twiddle generator's fix. top-red-stop_sweep does not reach that fault
  either, so on the reduced build it guards only against the same kind of
  fault in other units. The NTT unit's own row unit-ntt-flush sweeps the
  flush over passes 0 to 3, 5 and 9 to 11 of 2^12 transforms and reaches
  both faults.
* The Q-channel accepts quiescence while rows that a unit handed to a
  scratchpad port before a stop still wait for a waking bank, because the
  engine's activity term does not count the port queues. The rows land once
  the clock runs again, so no failing case is known, but no test makes the
  race.
* The dispatcher clears a unit's error notice with the scoreboard at the end
  of a flush, which relies on the mover's busy covering every response still
  owed. This was shown for loads and stores by reading the RTL (a store
  stays busy while a slot is not retired and, during a flush, while a write
  response is owed) and for loads in the mover's flush sweep. For stores the
  write-error points of top-stop_sweep are the only test.
* The expander ends a drain only with no unit error raised, so that an
  error that comes with the last retire stops the job through a flush. No
  test makes that race at the top level, because the mover reports its
  errors ahead of the retire. The expander's checker asserts that no job
  completes with a unit error raised.
* Before the stop of the expander's walks, the abort sweeps failed only at
  points within about 70 cycles of the end of the aborted call's setup
  reads: 5 of the 28 points of top-abort_place, 10 of 28 of
  top-red-abort_place, 2 and 4 points of top-abort_place_calls and
  top-red-abort_place_calls, and none of the parts of the latter with a
  1x1 layer or a streamed MUL, whose placements end first. The unit rows
  unit-plan and unit-expand reach the fault directly.
* The testbench's power monitor counts a bank that is awake only for rows
  queued in a scratchpad port after a stop as awake without live data. The
  engine's own counter (PERF_DEAD_BANKS) does not, as the interface document
  defines it. The difference arises only after a stop, and no target run
  stops a job.
* Mutant M92 is waived (``dv/mutants/waivers.txt``): it runs the
  scratchpad's queued-bank loop one target past the end of each port queue
  entry. Both simulators drop the write that the undefined read indexes, so
  no test sees it, and eqy cannot prove it because synthesis may give that
  read any value, which would keep a bank awake that no request names. This
  is the second of the two waivers that the mutant rules allow.
* The scratchpad's mask of the banks named in its port queues (in snk_spad
  itself, 32 targets decoded to the banks and registered) is timed only in
  the reduced build's layout. The full build's synthesis takes the
  scratchpad in its parts, which hold none of snk_spad's own logic, so the
  mask at 64 banks has no timing figure.
