Known issues
============

This is the one list of what does not work yet: failing tests, targets that
are missed or not yet measured, features not yet built, and weaknesses found
by tests, probes or reasoning. Each failing test is also named in
``dv/known_failures.txt``, so ``make test`` runs it and reports it without
failing the run.

Failing tests
-------------

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Test
     - Reason
   * - top-accuracy
     - The accuracy layer (3x3, stride 2, 16x16x16 to 8x8x32 at N = 2^14)
       takes about 20 million cycles, mostly key streaming in its 64
       channel-sum calls. That is several hours in the simulator, far past
       the test runner's limit of 900 s, so the run ends without a figure.
       Every plan of the layer fits the scratchpad with spilling (the kernel
       call spills 84 limbs), and the expander's testbench run of the layer
       alone (``+accuracy``, not in the test list, about 30 minutes) completes
       with its micro-op results matching the model. That run does not
       exercise the mover, the NTT, the lanes or the scoreboard.
   * - top-red-all_limbs
     - 32 limbs at N = 2^12 do not fit the reduced build's scratchpad even
       with spilling, so the job ends with CAPACITY where the model expects
       success. The full build runs the same case (top-all_limbs).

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
       rotation sum takes 16,719 cycles.
   * - Key streaming, read data valid
     - at least 90%
     - Met, with little margin: 90.2% in ``make test``, row top-keystream.
   * - Power proxy
     - NTT and base converter enables off at least 60%, no awake bank
       without live data
     - Met in ``make test``, row top-keystream: NTT enable off 71.2%, base
       converter off 94.7%, and no bank awake without live data beyond its
       wake window (the engine's own counter, which includes the wake
       window, gives 298 bank-cycles out of 41.8 million awake).
   * - Accuracy
     - 2^-20 mean, 2^-16 maximum
     - Not measured on the engine, because top-accuracy does not finish
       within the test runner's limit.
       The reference model alone gives 2^-24.1 mean and 2^-21.5 maximum
       (``make test-model``).
   * - Core clock, 450 MHz on ASAP7
     - no negative slack
     - Met by the synthesis tool's post-layout estimate for every unit of the
       full build that synthesizes (``make synth``, figures and commits in
       the implementation document). The full build is not laid out. The
       full scratchpad is synthesized in parts, and its grant path does not
       fit the period once the parts are joined on a full-size floorplan:
       about 2,236 ps from a port queue to a corner half-bank, and about
       3,143 ps when a corner bank's ready feeds the same grant
       (``make synth-spad-join`` with the wire estimate in the implementation
       document). ``make synth`` has not completed on the current RTL. The
       timing step of the ports, arbiter and return path (snk_spad_xbar) was
       not run, and the bank's timing step stopped after its figures.
   * - Layout of the reduced build
     - every net routed, no DRC violation, no negative slack, routed netlist
       equal to the RTL
     - ``make pnr`` routed every unit with no DRC violation. snk_cmd,
       snk_auto, snk_bconv and snk_pwr were laid out again on the RTL of
       commit 35b8c00, and snk_spad on unchanged scratchpad RTL, all on the
       current constraints, and close at WC and BC with their routed netlists
       proved. snk_ntt's row predates the NTT's last RTL change, and the
       rows of snk_seq, snk_dma and snk_lanes predate the latest RTL and
       constraint changes. The sequencer's routed netlist is unproved. Its
       halves, synthesized apart, are proved from reset.
   * - Coverage
     - 90% of lines and branches
     - Not met as a check. The unit tests alone give 99.2% of lines and
       98.4% of branches of the files they reach, but the top-level tests
       have not finished a coverage build, so snk_seq.sv and snk_top.sv
       have no figure and ``make coverage`` fails.

Not built yet
-------------

* The rotation sum on the units' netlists (``make gate-top-rotsum``) has not
  run to its end. It was stopped after 41 minutes on the loaded build machine,
  with the first of its three jobs complete and equal to the model, so
  ``make gate`` runs the register test alone.
* ``make coverage`` and ``make formal`` run outside CI.

Weaknesses
----------

* A Verilator build of the top-level testbench takes about 30 minutes of
  wall time for the full build and 17 for the reduced one on a loaded 8-core
  machine, and the test runner rebuilds it for every row. CI therefore runs
  the top-level tests in the simulator only, and their Verilator rows are
  kept in ``dv/tests_verilator.txt``. Every one of them was run once against
  a single build, before the dispatcher's queues were deepened: all passed
  except those that fail in the simulator too, key streaming (then missing
  its target in both) and the accuracy run, which was stopped unfinished.
  The key-streaming row passed again in Verilator on the current RTL, with
  the simulator's figures.
* A CI run (``.ci/run``) took 31 minutes on an 8-core machine, against an
  aim of ten. Its long poles are top-accuracy, which runs to the test
  runner's limit of 900 s, and ``make mutants``, which took 394 s.
* Synthesis lint (``make elab``) warns 42 times that registers behind a
  unit's clock gate read registers clocked on the same edge. The lint takes
  the clock gate as a black box. The wrapper's simulation model makes the
  gated edge in the same scheduling region as the core clock, so simulation
  and hardware sample the same values, but the warning stays.
* Verilator has no unknown values, so the testbench's check that control
  outputs are known after reset cannot fail there.
* The simulator twice hit an internal fault on multi-hour runs of the
  accuracy layer and restarted the simulation.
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
* The expander's setup compares key-directory read data several cycles after
  the read. This is safe only while that array (64 x 57 bits) stays in
  flops. Under the macro limit of 4,096 bits it would break.
* The NTT's prime switch takes about 136 cycles against an aim of about 100,
  because the root table needs 15 squarings in a row through an 8-cycle
  multiplier. The 2^16 transform still meets its budget.
* The lanes and the base converter finish their current micro-op on a flush
  instead of ending it early. This is allowed, but it lengthens an abort.
* A region's bank footprint is the union of its producers' banks and is
  cleared only when the region is drained and dead, so a bank can stay awake
  a little longer than its data lives.
* The scoreboard's unbounded proof covers 2 regions only. At 4 regions the
  proof is bounded to 9 cycles from reset. The lanes' row queue proof is
  bounded to 16 cycles on a 4-bit, 8-entry instance.
* A prime table fill while micro-ops are pending is not tested, and a
  micro-op whose unit field is none of the five is dropped with only a
  checker message.
* PERF_DEAD_BANKS counts bank-cycles awake with no live data, including the
  wake window, so the dead-bank target is judged on the testbench's probe,
  which allows each bank its wake latency.
* At 8 lanes the mover's unpack writes one 288-bit row a cycle, so it takes
  read data on at most about 56% of cycles. This limits only the reduced
  build.
* The full scratchpad (64 banks of 512 rows) does not synthesize on the
  build machine, which runs out of memory, so its timing is taken from the
  reduced build's layout only.
* Mutant M07's equivalence proof holds for the three parameter sets proved.
  A larger scratchpad would need the proof again.
