Implementation
==============

The engine is implemented on ASAP7 at one core clock of 450 MHz (2,222 ps).
Synthesis runs at the slow corner (WC, RVT cells) and the layout is timed and
repaired at the slow and the fast corner (WC and BC) together. The constraints
in ``syn/snk_top.sdc`` serve the top level and every unit laid out alone. They
give every data input a maximum delay of 30% of the period and a minimum of 20
ps, and every output the same pair. These delays count from the clock at the
first of the unit's own registers, not from the clock port, because in the
engine the registers on the other side of a port hang on the same balanced
clock tree. Before clock tree synthesis the two are the same. Two exceptions
are kept: QREQn enters through a synchronizer and is a false path, and the
combinational path from the register port's AWVALID and ARVALID to QACTIVE is
held to one period because it wakes a stopped clock. The tools behind each step
are listed in ``tools/README.rst``.

The whole design is far past 40,000 cells even in the reduced build (about
580,000 cells), so both synthesis and layout run unit by unit. Every unit is
synthesized as its own top from the same file list, defines and SDC, and every
layout uses the same ``syn/config.mk``. The top level adds only the four clock
gates, the QREQn synchronizer and the wiring between units, and is not laid
out on its own.

Memories
--------

``snk_ram_1rw`` keeps arrays of up to 4,096 bits as flops. Under
``SNK_ASAP7_MACROS`` a larger array is tiled from the PDK's single-port fakeram7
macros by depth and width. The wrapper picks the macro whose tiles, with the
layout's 2 um halo, take the least area, so a 512-row bank goes to 256-row
macros rather than to a quarter-filled 2048-row one. The unused upper bits of
the last column are written as 0 and never read.

.. list-table::
   :header-rows: 1

   * - Array
     - Reduced build
     - Full build
   * - Scratchpad half-bank
     - 4096 x 144, 8 x fakeram7_2048x39 (2 deep, 4 wide), 16 arrays
     - 512 x 1152, 10 x fakeram7_256x256 (2 deep, 5 wide), 128 arrays
   * - Lanes and converter output rows
     - 16 x 315, 15 x fakeram7_64x21, 4 arrays
     - 16 x 2331, 84 x fakeram7_64x28, 4 arrays
   * - NTT write buffer
     - 16 x 322, 13 x fakeram7_64x25, 2 arrays
     - 16 x 2338, 84 x fakeram7_64x28, 2 arrays
   * - Sequencer constants and prime table
     - 64 x 144 and 64 x 181, 7 and 9 x fakeram7_64x21
     - the same

The macros have no write mask and no retention pin. A macro's read data is
valid only in the cycle after a read, so a requester must register the data in
that cycle. The simulation model of the wrapper does the same for every array
over 4,096 bits, also in builds without the macros, and drives unknown read
data from the second cycle after a read. Synthesis without the macros keeps
the flops' held word. Retention sleep stays a matter of power intent. The
wrapper's sleep state and wake counter are ordinary flops in the netlist, and
the power intent maps a sleeping wrapper onto the retention supply of its
macros. The wrapper enters retention at the clock edge after its sleep
input rises, when that flop sets, so the read data of an access in the cycle
before is still captured. A reset clears the flop, so the wake of a sleeping
macro starts at the first edge of reset, and the wrapper takes the array as
awake once reset ends, after at least eight cycles rather than the 16 of
``snk_pkg::WakeCycles``. No scratchpad access can follow a reset that
closely, because the first access of a job waits for the doorbell, the ring
fetch and a memory read.

Synthesis of the full build
---------------------------

``make synth`` synthesizes every unit of the full build (64 lanes, 64 banks,
2^16, 32 limbs) with the macros and times the netlist in OpenSTA at WC and BC.
The slacks are taken with an ideal clock and no wires. Hold is negative at
that stage on paths from the inputs, whose minimum delay of 20 ps is below the
flops' hold time plus the 50 ps uncertainty, and the layout repairs it.

The full build is synthesized under a setup margin of 111 ps (5% of the
period), for what layout adds beyond the synthesis estimate. The SDC adds the
margin to the setup uncertainty when ``SNK_SETUP_MARGIN`` is set, and the
Makefile sets it from ``SYNTH_SETUP_MARGIN`` (111 by default) for the
synthesis of every full-build unit and scratchpad part, the speed builds of
the grant path included. Nothing else sees it. The reduced build, whose
netlists ``make pnr`` lays out, is synthesized with no margin, and the layout
flow reads the same SDC with the variable unset, so the layout is timed and
repaired against the real clock. The OpenSTA steps (``syn/report_timing.tcl``,
the bank's timing models and ``syn/spad_join.tcl``) read the SDC without the
margin as well, so their columns are against the real clock. Every unit must
show an estimate of 0 ps or more under the margin, that is 111 ps or more
against the clock. The summary gives each row's margin, the estimate under
it and the sum of the two (``vs_clock``), and ``make synth`` fails after
printing it if a row has less than 111 ps against the clock.

Each unit is measured by its own target
(``$(BUILD)/syn/full/<unit>/timing.txt``) with the macro branch of the RAM
wrapper, and ``make synth`` prints one row per unit into
``$(BUILD)/syn/full/summary.txt``. The estimate is the synthesis
tool's own figure for the slow corner after layout, with wires, a clock tree
and buffers on wide nets. The STA columns take the netlist as written, so a
wide RAM enable that still waits for its buffers (in the lanes, the converter
and the NTT unit) shows a miss of several nanoseconds there that is not a
logic depth. CPU time and peak memory are those of synthesis alone, as its log
gives them, with two threads on the shared build machine.

The NTT unit and the power controller were synthesized again after the flush
rules changed their RTL, by their own targets at commits 7dfb9f5 and
28dc66e, whose RTL of each unit is the final one, and their rows are taken
from those runs. The scratchpad's change lies in snk_spad itself, which the
full build times only through its parts, and no part's RTL changed. The
command unit's row is from its own target at commit f2f7682, after the
register port's reset change. The sequencer's row is from its own target
at commit d2ab361, after the stop of the expander's walks. The rest of the
summary below is the one ``make synth`` printed for the final RTL of
the module split. The
RTL of every other unit and part is the same there as at commit 2816bc1, so
their rows are the ones that ``make -j2 synth`` gave at that commit on the
shared build machine, and the summary took them as they were. Every row meets
the margin.

.. list-table:: ``make synth`` at 111 ps of setup margin
   :header-rows: 1

   * - Unit
     - Cells
     - Estimate (ps)
     - Against the clock (ps)
     - STA setup WC (ps)
     - STA hold BC (ps)
   * - snk_cmd
     - 41,183
     - 38
     - 149
     - 402.3
     - -33.6
   * - snk_seq
     - 424,004
     - 114
     - 225
     - 217.8
     - -80.0
   * - snk_dma
     - 148,350
     - 55
     - 166
     - 344.5
     - -29.9
   * - snk_ntt
     - 657,292
     - 17
     - 128
     - -2786.8
     - -40.6
   * - snk_lanes
     - 598,184
     - 52
     - 163
     - -2840.1
     - -39.5
   * - snk_auto
     - 78,106
     - 500
     - 611
     - 812.8
     - -39.2
   * - snk_bconv
     - 594,544
     - 19
     - 130
     - -2819.1
     - -41.1
   * - snk_pwr
     - 489
     - 339
     - 450
     - 567.3
     - -27.8
   * - snk_spad_bank
     - 21,208
     - 70
     - 181
     - 324.7
     - -39.6
   * - snk_spad_port
     - 16,833
     - 303
     - 414
     - 643.0
     - -29.8
   * - snk_spad_arb
     - 2,661
     - 3
     - 114
     - 255.7
     - -30.5
   * - snk_spad_xbar
     - 677,096
     - 73
     - 184
     - 151.4
     - -27.7

The rows of snk_cmd, snk_dma, snk_auto, snk_pwr and the four scratchpad parts
were synthesized under the margin from commit 4d946bb, whose RTL and SDC are
those of commit 0638213, by their own targets, two at a time. The crossbar
part was synthesized alone, at commit 0638213 with ``SNK_SETUP_MARGIN=111``
in the environment and the same inputs, and took 313 s of wall time. All of
them meet the margin by synthesis alone, so their RTL is unchanged. The rows
of the sequencer and the datapath units are at margin 0 and were not
synthesized again, nor were the speed builds of the grant path, so the
figures of ``make synth-spad-join`` below are still those at margin 0.

The rows of snk_seq and snk_lanes (and of snk_cmd before the margin) were
synthesized from commit
25b80d9, which adds the MUL job, by their own targets
(``$(BUILD)/syn/full/<unit>/timing.txt``) on two to four cores of the shared
build machine, beside test runs and the layouts of the same commit. The MUL
job changes the RTL of the command unit's descriptor check, of the expander
and of the lanes' control. It also adds a lane operation, a descriptor opcode
and key flags to the common package, which every unit reads, and a pool and
two regions to the expander's package. We therefore synthesized the other
units of the full build at commit 25b80d9 and at commit b11432d, the last
before the MUL job. snk_dma, snk_ntt, snk_auto, snk_pwr, snk_spad_bank,
snk_spad_port and snk_spad_arb gave the same netlists byte for byte at both
commits, so they keep their rows. The converter and the crossbar part were not
synthesized again at full size, to leave the build machine's cores and memory
to the layouts and the gate-level runs. Their RTL did not change, and in the
reduced build the converter and the whole scratchpad gave the same netlists at
both commits, so they keep their rows too.

Before the margin, the rows of snk_dma, snk_ntt, snk_auto and snk_bconv were synthesized from
the RTL of commit d93cdf8, which adds the streamed placement, by the targets
of ``make synth`` on two cores of the shared build machine that test runs and
other builds shared. The streamed placement widens every operand of a
micro-op by a block bit and a region bit, so every unit that takes micro-ops
was built again. The converter was timed on its netlist of commit 56967b8 and
the mover on that of commit 1eb1b74. Synthesis at commit d93cdf8, whose
changes lie in the sequencer, gave the same netlists byte for byte, and for
the automorphism unit the one that was timed. The other rows come from commit
7202818, the RTL of the last release, with that commit's constraints and
scripts, where the targets ran two at a time and took 52 minutes of wall time
in all. At commit d93cdf8 snk_pwr still synthesizes to the cells and estimate
of its row. The scratchpad parts were not synthesized again then.

The crossbar part's timing step reads the netlist and both of the bank's
timing models. It ran twice on the netlist of commit 7202818, with the same
figures. Each run took 11.6 GB and 14 to 16 minutes of wall time, and the
second, timed on its own, 937 s of CPU time. On the netlist of commit
4d946bb it took 12.5 GB, 859 s of wall time and 590 s of CPU time. The
timer's time grows much faster than the number of input ports that carry an
input delay, and the part has 18,854 port bits.

.. list-table:: Full build, pre-layout (ps)
   :header-rows: 1

   * - Unit
     - Commit
     - Cells
     - Macros
     - Margin
     - Setup WC, estimate under the margin
     - Setup WC, STA
     - Hold WC, STA
     - Setup BC, STA
     - Hold BC, STA
     - CPU time (s)
     - Peak memory (MB)
   * - snk_cmd
     - f2f7682
     - 41,183
     - 0
     - 111
     - 38
     - 402.3
     - -34.7
     - 664.9
     - -33.6
     - 14.0
     - 289
   * - snk_seq
     - d2ab361
     - 424,004
     - 16
     - 111
     - 114
     - 217.8
     - -80.0
     - 871.9
     - -80.0
     - 134
     - 2,310
   * - snk_dma
     - 4d946bb
     - 148,350
     - 0
     - 111
     - 55
     - 344.5
     - -25.8
     - 756.7
     - -29.9
     - 23
     - 853
   * - snk_spad_bank
     - 4d946bb
     - 21,208
     - 20
     - 111
     - 70
     - 324.7
     - -27.1
     - 918.0
     - -39.6
     - 3.2
     - 266
   * - snk_spad_port
     - 4d946bb
     - 16,833
     - 0
     - 111
     - 303
     - 643.0
     - -25.0
     - 828.2
     - -29.8
     - 1.6
     - 140
   * - snk_spad_arb
     - 4d946bb
     - 2,661
     - 0
     - 111
     - 3
     - 255.7
     - -26.7
     - 555.8
     - -30.5
     - 1.6
     - 86
   * - snk_spad_xbar
     - 4d946bb
     - 677,096
     - 0
     - 111
     - 73
     - 151.4
     - -19.3
     - 676.4
     - -27.7
     - 235
     - 6,935
   * - snk_ntt
     - d93cdf8
     - 655,977
     - 168
     - 0
     - 0
     - -2,799.6
     - -19.8
     - 96.5
     - -42.4
     - 334
     - 3,381
   * - snk_lanes
     - 25b80d9
     - 595,290
     - 168
     - 0
     - 10
     - -2,817.3
     - -27.0
     - 154.6
     - -39.6
     - 301
     - 3,095
   * - snk_auto
     - 4d946bb
     - 78,106
     - 0
     - 111
     - 500
     - 812.8
     - -46.0
     - 827.2
     - -39.2
     - 15
     - 488
   * - snk_bconv
     - d93cdf8
     - 567,456
     - 168
     - 0
     - 2
     - -2,820.2
     - -19.3
     - 144.5
     - -46.7
     - 296
     - 2,866
   * - snk_pwr
     - b6699a1
     - 489
     - 0
     - 111
     - 342
     - 572.3
     - -20.4
     - 702.4
     - -27.8
     - 0.3
     - 80

Every unit and part meets 450 MHz at the slow corner by the estimate, and the
crossbar part by its STA too, with 151.4 ps at WC at commit 4d946bb (117.7 ps
at commit 7202818, synthesized at margin 0). The converter meets it with
2 ps to spare, against 6 ps at commit 987588e, before the accumulating
conversion. At commit 7202818 it missed by 2 ps (571,804 cells), on a path
from the table coefficient ``x2_coeff[20]`` to
``g_lane[15].g_follow.u_modmul.s1_hi[53]``. That path was of the same kind as
at commit 85c30ef, where it had 17 ps to spare. The converter's own RTL had not
changed in between, but synthesis draws the cells anew after any change of its
input text, here the wider row fields, and a latest path can then move by tens
of picoseconds either way. The NTT unit fell from 79 to 12 ps and the lanes
from 31 to 2 ps in the same way. At commit d93cdf8 the lanes have 11 ps to
spare and the NTT unit 0 ps. The NTT unit's RTL has not changed since, but its
micro-op port is wider. At commit 25b80d9, whose lanes decode the two tensor
operations of the MUL job, the lanes have 10 ps to spare on a path of the same
kind. The margins of the datapath units are small because synthesis trades any
spare time for area.

Under the margin every control unit and scratchpad part meets the clock with
111 ps or more, as the table below shows. Synthesis works harder against the
tighter target, so the command unit has 38 ps under the margin (149 ps against
the clock, at commit f2f7682 with the register port's reset change) where it
had 18 ps at margin 0 on commit 25b80d9, and its latest path has moved from
the held descriptor (``job_desc[97]`` to ``header_addr[39]``) to the record
writer's address. The arbiter has the
least room, 3 ps under the margin. It is combinational from its inputs to
``grant`` and is timed alone between the SDC's 30% port budgets, so its
figure measures those budgets rather than the grant path, whose segments are
budgeted in the Grant path section below. The crossbar part, which holds the
arbiter between the port queues and the launch registers, has 73 ps under
the margin.

.. list-table:: Latest paths under the margin, ``make synth`` at commit 4d946bb (ps)
   :header-rows: 1

   * - Unit
     - Latest path
     - Under the margin
     - Against the clock
   * - snk_cmd
     - ``job_index[0]`` to ``rec_wr.req_addr[39]``
     - 38
     - 149
   * - snk_dma
     - ``u_pack.fill[8]`` to ``pwr.mem_active``
     - 55
     - 166
   * - snk_auto
     - ``r2_select[0][5]`` to ``r3_data[134]``
     - 500
     - 611
   * - snk_pwr
     - ``rst_n`` to ``pwr.bank_sleep[34]``
     - 342
     - 453
   * - snk_spad_bank
     - ``launch_valid[6]`` to ``g_half[1].data_q[986]``
     - 70
     - 181
   * - snk_spad_port
     - ``head_slot`` to ``head_data[2017]``
     - 303
     - 414
   * - snk_spad_arb
     - ``port_target[32]`` to ``grant[7]``
     - 3
     - 114
   * - snk_spad_xbar
     - ``g_port[7].u_port.entry_target[3]`` to ``g_port[2].u_port.entry_wait[10]``
     - 73
     - 184

At commit 7202818 a build of the converter for speed (``SYNTH_GOAL=speed`` on
its target) met the clock easily, at a period of 1,377 ps, but took 858,574
cells and 27% more area (128,114 against 100,893). Synthesis at a higher
effort kept its default netlist, byte for byte, and the best of four builds
from other seeds still missed by under 1 ps. Neither was kept, and the RTL was
changed instead, as described below.

At commit d2ab361 the sequencer comes to 424,004 cells with 114 ps to spare
under the margin, on a path in the streamed key switch from its loop's state
(``u_expand.u_call.u_ks_stream.u_loop.state[3]``) to the output offset
(``u_expand.u_call.u_ks_stream.out_offset[38]``). The stop of the expander's
walks (commit 5881810) had left it at 421,852 cells, 122 ps short of the
margin, where commit ab8f9c0 had 33 ps to spare. Synthesis then built a
40-bit sum of three rows as a ripple chain, from the call's configuration
(``u_expand.u_setup.cfg[513]``) to the streamed key switch's weight address
(``u_expand.u_call.u_ks_stream.u_loop.weight_addr[39]``). The weight
addresses of the weights after ModDown (the group's first, the next
output's and the next rotation's) are now registered a cycle ahead, as the
rotation's was already, so each step that loads one takes a register.

With the MUL job (commit 25b80d9) the sequencer came to 409,329 cells with 5
ps to spare at margin 0. Its latest path runs from the layer walker's group count
(``u_expand.u_layer.log_groups[3]``) to the top bit of the emitted memory
address (``u_expand.s1_emit_uop[39]``).

At commit d93cdf8 the sequencer came to 381,621 cells with 36 ps to spare, on
a path in the streamed key-switch expander from the group's first rotation
(``u_expand.u_ks_stream.group_first[0]``) through its product with the weight
stride to ``u_expand.u_ks_stream.group_weight_base[39]``. As merged, at commit
56967b8 (380,912 cells), the streamed placement missed by 186 ps, on a path
from ``group_first`` through the limb product of a workspace address and a
40-bit add into the emit register (``u_expand.s1_emit_uop[39]``, the top bit of
``mem_addr``). Three changes brought it in, and none of them moves a micro-op
or a cycle. The stream builder gives a workspace or output address as a base
and a limb offset, which the emit stage adds on its way into the FIFO (commit
a64be6c). The rotation's weight address and the next position's limb offsets
are registered a cycle ahead of the states that read them (commits f73bc72
and 1eb1b74), which left a miss of 23 ps from the rotation through its
product with the weight stride. The rotation's weight offset now steps with
the rotation instead (commit d93cdf8). At commit 7202818 the sequencer had 25
ps to spare, on a path from the layer setup to
``u_expand.u_ks.weight_limb_offset[36]``.

The mover drives its write data, strobes, last and read ready from registers
now, so the path to ``m_axi_wdata`` that left it 3 ps at commit 496593c is
gone. At margin 0 on commit d93cdf8 its latest path ran from ``rst_n`` to the
output ``pwr.mem_active``, with 150 ps to spare. At commit 7202818 it started at the unpacker's fill count
(``u_unpack.fill[11]``) and had 12 ps to spare.

Earlier, at commit e65341b, the NTT unit missed by 163 ps, the lanes by 245 ps
and the converter by 186 ps. The multiplier's final subtractions and the
converter's p - t sum have since been split at bit 18, so that no carry chain
after the quotient estimate is longer than about 20 bits, and the NTT unit
registers its decoded pass and rebalances the butterfly stages.

The latest paths of the NTT unit and the lanes start at a register whose
value every lane shares (mu in both, where at commit 7202818 the lanes' path
started at the prime q).
Synthesis merges the per-lane copies of such a register into one, because they
always hold equal values, so the path crosses a buffer tree to all 64 lanes (32
butterflies in the NTT unit) before it enters a multiplier. The converter's
latest path at commit 7202818 was of this kind too, from its table
coefficient.

The converter therefore registers the coefficient, the prime and mu once per
group of eight lanes (``x2_coeff``, ``x2_modulus`` and ``x2_mu`` in
``snk_bconv``), and each group's multipliers read only their own copies. Plain
copies would be merged again, so while the stage holds no valid row each copy
loads bits of its own group's source row instead. The copies then differ in
those cycles, whose products are never accumulated, and synthesis keeps them
apart. The register record of synthesis lists all 872 bits of the 24 copies as
kept, and the netlist holds a flip-flop for each. The pipeline registers of q
and mu inside the multipliers now merge only within a group. The change costs
no cycle. The rows unit-bconv, unit-bconv-l64, top-rotsum, top-red-rotsum and
top-keystream print the same logs, cycle counts included, at commit 987588e as
at commit 07fe616, whose RTL is that of 7202818.

The lanes now keep the same kind of copy. ``s3_q`` and ``s3_mu`` in
``snk_lanes_datapath`` are registered once per group of eight lanes, and while
``s2_valid`` is low each copy loads the operand of its group's first lane
(commit 6c31804). The multipliers' own pipeline registers of q and mu then
merge only within a group. A copy in every multiplier was tried first, as an
idle load inside ``snk_modmul``. It added some 19,000 registers to the lanes,
and the lanes then missed the clock by 194 ps on a first product
(``s3_y[26]`` to ``g_lane[26].g_follow.u_modmul.s1_lo[52]``), so it was
dropped. The NTT unit keeps a single ``q_local`` and ``mu_local`` per
butterfly, which synthesis merges across all 32 butterflies. A butterfly
reads them as its operands arrive and again in each of its two multipliers,
8 cycles apart, so a group copy could load its idle bits only where none of
these reads is valid, and that must be known a cycle ahead. With the margin
below the NTT unit meets the clock without such a copy.

With its copies, the converter's latest path lay inside one group of eight
lanes. At commit 987588e it ran from a multiplier's ``s2_mu`` into its
quotient product, and at commit d93cdf8 from the coefficient copy of group 7
(``x2_coeff[7]``) into the first product of lane 59. The converter's modular
accumulator chose between a + p and a + p - t by the sign of the second sum,
and synthesis then built the two sums as one carry network after another in
the one-cycle accumulate loop. Both sums are now registered
(``accum_sum`` and ``accum_reduced``), and the choice is made as the next
cycle reads the accumulator (commit 023d82a). This costs 38 flip-flops a lane
and no cycle.

Setup margin of the datapath units
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A layout adds wire delay that the estimate does not fully see, so the datapath
units are synthesized with the constraints' setup margin of 111 ps (5% of the
period, ``SNK_SETUP_MARGIN=111``). The estimate must then still meet the clock.
Each unit was synthesized by its own target with 4 threads. The NTT unit was
synthesized at commit 0638213 only, because the later commits do not change
its RTL. The two changes add no cycle. The rows unit-modmul, unit-ntt-l8,
unit-ntt-l16, unit-ntt-l32, unit-ntt-l64, unit-ntt-2p16, unit-lanes,
unit-lanes-l16, unit-lanes-l32, unit-lanes-l64, unit-bconv, unit-bconv-l64,
top-keystream, top-mul_perf, top-ntt_speed, top-rotsum and top-red-rotsum
print the same logs, cycle counts included, at commit 023d82a as at commit
0638213 (the 2^16 NTT in 16,696 cycles forward and 16,713 inverse, and the
MUL job in 494,388 cycles).

.. list-table:: Full build with 111 ps of setup margin, estimate at WC
   :header-rows: 1

   * - Unit
     - Commit
     - Cells
     - Area
     - Estimate (ps)
     - Latest path
   * - snk_ntt
     - 0638213
     - 656,939
     - 113,190.5
     - 25
     - ``g_butterfly[11].u_butterfly.pre_factor[20]`` to
       ``g_butterfly[11].u_butterfly.u_lane_mul.s1_hi[53]``
   * - snk_ntt
     - 7dfb9f5
     - 657,292
     - 113,340.7
     - 17
     - ``g_butterfly[0].u_butterfly.u_base_mul.s2_mu[3]`` to
       ``g_butterfly[31].u_butterfly.u_base_mul.s3_lo[55]``
   * - snk_lanes
     - 0638213
     - 601,228
     - 105,619.9
     - 2
     - ``u_datapath.g_lane[0].g_lead.u_modmul.s4_q[2]`` to
       ``u_datapath.g_lane[51].g_follow.u_modmul.s5_lo[37]``
   * - snk_lanes
     - 6c31804
     - 598,184
     - 105,181.6
     - 52
     - ``u_datapath.g_lane[40].g_follow.u_modmul.s4_q[2]`` to
       ``u_datapath.g_lane[45].g_follow.u_modmul.s5_lo[37]``
   * - snk_bconv
     - 0638213
     - 570,619
     - 100,725.0
     - -23
     - ``accum[19][0]`` to ``accum[19][35]``
   * - snk_bconv
     - 023d82a
     - 594,544
     - 103,206.6
     - 19
     - ``g_lane[21].g_follow.u_modmul.s1_lo[0]`` to
       ``g_lane[21].g_follow.u_modmul.s2_x[33]``
   * - snk_seq
     - 2816bc1
     - 409,688
     - 60,558.9
     - -110
     - ``u_expand.u_ks_stream.u_group.group_first[0]`` to
       ``u_expand.u_ks_stream.u_group.group_weight_base[39]``
   * - snk_seq
     - 3a67bc7
     - 413,134
     - 60,804.1
     - 11
     - ``u_expand.u_setup.cfg[161]`` to ``u_expand.s1_emit_uop[39]``
   * - snk_seq
     - cdda5f3
     - 413,819
     - 60,798.9
     - -2
     - ``u_expand.u_setup.u_sizes.out_poly_bytes[0]`` to
       ``u_expand.u_call.s1_emit_uop[39]``
   * - snk_seq
     - 22ed767
     - 423,145
     - 62,491.5
     - 33
     - ``u_expand.u_setup.u_sizes.limb_bytes[0]`` to
       ``u_expand.u_call.u_ks_stream.u_group.key_limb_next[39]``

The latest paths that remain lie inside one multiplier or one group of eight
lanes. The table below gives the figures without the margin.

.. list-table:: Latest paths by the estimate, ``make synth``
   :header-rows: 1

   * - Unit
     - Commit
     - Latest path
     - Estimate (ps)
   * - snk_ntt
     - d93cdf8
     - ``g_butterfly[0].u_butterfly.u_base_mul.s2_mu[1]`` to
       ``g_butterfly[9].u_butterfly.u_lane_mul.s3_lo[55]``
     - 0
   * - snk_lanes
     - 25b80d9
     - ``u_datapath.g_lane[0].g_lead.u_modmul.s2_mu[1]`` to
       ``u_datapath.g_lane[12].g_follow.u_modmul.s3_lo[55]``
     - 10
   * - snk_bconv
     - d93cdf8
     - ``x2_coeff[7][2]`` to
       ``g_lane[59].g_follow.u_modmul.s1_lo[53]``
     - 2
   * - snk_seq
     - 25b80d9
     - ``u_expand.u_layer.log_groups[3]`` to
       ``u_expand.s1_emit_uop[39]``
     - 5

The sequencer missed the margin by 110 ps at commit 2816bc1 (409,688 cells).
Its latest path ran from the first rotation of a streamed group
(``u_expand.u_ks_stream.u_group.group_first[0]``) through its product with
the weight stride, and the add of the weight address, into
``group_weight_base[39]``. ``group_rot_offset`` took the same kind of product.
We now step the weight and rotation offsets of ``group_first`` whenever it
steps, by the stride times the group size (``group_first_weight`` and
``group_first_rot`` in ``snk_ks_stream_group``, commit 3a67bc7). The two steps
are registered from the call shape (``group_weight_step`` and
``group_rot_step``), which has settled at least three cycles before the call
starts, so no micro-op or cycle moves. At commit 3a67bc7 the sequencer meets
the clock under the margin with 11 ps to spare (122 ps against the clock,
413,134 cells). Its latest path runs from the setup's call shape
(``u_expand.u_setup.cfg[161]``) to ``u_expand.s1_emit_uop[39]``. Before the
change, the path report of the estimate gave the next paths into
``u_expand.u_ks.u_rot.key_addr[38]`` (104 ps short) and
``u_expand.s1_mem_offset[39]`` (99 ps short). Synthesis built them anew with
the rest of the unit, and they now have at least 33 ps to spare with no
change of their own. The rows unit-expand, unit-expand-64,
unit-expand-stream, unit-expand-stream-2p14, unit-plan, top-red-rotsum,
top-red-stream_layer, top-red-stream_in_place, top-red-mul_capacity,
top-red-conv, top-mul_perf and top-keystream print the same logs, byte for
byte, at commit 3a67bc7 as at commit 2816bc1, and the rows unit-expand-vl,
unit-expand-stream-vl and unit-plan-vl differ only in their run times.

The split of the expander into its call control, setup, sizes and checks
drew the cells anew, and at commit cdda5f3 the sequencer missed the margin by
2 ps (413,819 cells). Its latest path ran from the job sizes
(``u_expand.u_setup.u_sizes.out_poly_bytes[0]``) into the emit stage's
micro-op register (``u_expand.u_call.s1_emit_uop[39]``). We synthesized the
unit again after each change, read the path report of the estimate, and
fixed the paths that had under 30 ps to spare, until the estimate itself had
more than that. A smaller margin would not last, because any edit moves the
paths by tens of picoseconds. Each fix registers a constant of the call or
takes a sum off an emitter's path, and no micro-op or cycle moves. The table
gives the paths, which lie inside ``u_expand``, in the order in which the
report showed them, with their slack under the margin at that point.

.. list-table:: Sequencer paths under the margin after the split
   :header-rows: 1

   * - Path
     - Slack (ps)
     - Fix
     - Commit
   * - ``u_setup.u_sizes.out_poly_bytes[0]`` to ``u_call.s1_emit_uop[39]``
     - -2
     - The tensor pre-pass added one or two polynomial sizes to its bases for
       the addresses of a1, b1, d2 and d1. Registers of these four addresses
       (``a1_addr``, ``b1_addr``, ``d2_addr`` and ``d1_addr`` in
       ``snk_seq_mul``) now follow the call fields a cycle behind.
     - 242529b
   * - ``u_plan.group_size[0]`` to
       ``u_call.u_ks_stream.u_group.group_weight_step[38]`` and
       ``group_rot_step[39]``
     - -1 and 3
     - Each step was one product of a stride and the group size J. It now
       takes two cycles, the products of the low three and the high four bits
       of J and then their sum.
     - df67b38
   * - ``u_setup.cfg[673]`` to ``u_call.u_ks_stream.u_group.group_weight_base[39]``
     - 6
     - ``group_weight_base`` added the weight address to
       ``group_first_weight``, which now starts at the weight address instead
       of 0, so ``group_weight_base`` takes a copy of it.
     - 1557c81
   * - ``u_setup.u_sizes.out_poly_bytes[0]`` to ``u_call.u_ks.store_addr[39]``
     - 0
     - The resident key switch stepped ``store_addr`` by the out stride less
       the polynomial size, a sum of three. ``next_output_step`` now holds that
       difference.
     - c338990
   * - ``u_setup.cfg[1384]`` to ``u_call.s1_emit_uop[39]``, through the resident
       key switch's spilled output
     - 17
     - The spilled limbs' addresses were the workspace base plus the product
       of the limb's index and size. ``snk_ks_uop`` now gives the base as the
       micro-op's address and the product as its offset, which the emit stage
       adds for every micro-op.
     - 73614b5
   * - ``u_setup.cfg[161]`` to ``u_call.s1_emit_uop[39]``, through the streamed
       input loads
     - 6
     - The streamed key switch added one or two polynomial sizes to the input
       base. ``input_c1_addr`` and ``input_d1_addr`` in ``snk_ks_stream`` now
       hold these sums a cycle behind the call fields.
     - 1ff34fd
   * - ``u_call.u_ks_stream.u_loop.acc[0]`` to ``u_call.s1_mem_offset[39]``
     - 17
     - A streamed output's offset was the out stride times the output index,
       formed in the cycle of its store. ``out_offset`` in ``snk_ks_stream``
       now takes that product a cycle behind the index.
     - 0cea815
   * - ``u_layer.walk[1]`` to ``u_call.s1_emit_uop[39]``
     - 19
     - The layer adder added its limb offset to bases that the layer walker
       forms from its own state. The offset now goes to the emit stage apart.
     - 22ed767

Every new register follows its inputs in every cycle, and each is read only
once its inputs have held for a cycle. The tensor object's address settles
when the plan is taken, which is when the pre-pass starts. The pre-pass loads
a1 two cycles after its start at the earliest and stores d2 and d1 later
still. Its key switch starts after the pre-pass, and no streamed input
load comes before the third cycle after the start. The group size settles
three cycles before the start, so both group steps hold their value from the
cycle before it, and ``StGroupFind`` reads them one cycle after it. The
output index of a streamed store moves at least two cycles before the store,
in ``StFinish`` as in ``StWeight``. The other fields (sizes, strides and
addresses of the call) settle in the setup, before the plan starts.

Some paths on the way were plain steps of an address by a stride, which
synthesis builds just fast enough. They went above 30 ps when the rest was
built again, with no change of their own. Those were the overlap scan's
``address[38]`` (12 ps), the resident rotation loop's ``weight_rot_addr[39]``
(11 ps), the key switch's ``weight_obj_addr[39]`` (13 ps) and the streamed
loop's ``key_addr[39]`` (13 ps). At commit 22ed767 the sequencer meets the
clock under the margin with 33 ps to spare (144 ps against the clock,
423,145 cells), by its own target with 4 threads in 166 s of CPU time and
2,534 MB. The latest path is such a step too. It runs from the limb size
(``u_expand.u_setup.u_sizes.limb_bytes[0]``) into the next limb offset of
the streamed key (``u_expand.u_call.u_ks_stream.u_group.key_limb_next[39]``).
The rows unit-expand, unit-expand-64, unit-expand-stream,
unit-expand-stream-2p14, unit-plan, top-red-rotsum, top-red-stream_layer,
top-red-stream_in_place, top-red-mul_capacity, top-red-conv, top-mul_perf and
top-keystream print the same logs, byte for byte, at commit 22ed767 as at
commit cdda5f3, cycle counts included. The rows unit-expand-vl,
unit-expand-stream-vl and unit-plan-vl differ only in their run times.

Full-build scratchpad in parts
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The full scratchpad does not synthesize flat on the 24 GB build machine, so
``make synth`` takes it in parts from the same file list and SDC. The parts
are rows of the table above.

.. list-table::
   :header-rows: 1

   * - Row
     - Top
     - Contents
   * - snk_spad_bank
     - ``snk_spad_bank``
     - Bank 63 with its two half-bank arrays of 10 macros each, its slot
       select, its ready and sleep registers, and its access and read-data
       registers
   * - snk_spad_port
     - ``snk_spad_port``
     - The queue of one write port (port 4), the widest of the eight
   * - snk_spad_arb
     - ``snk_spad_arb``
     - The arbiter
   * - snk_spad_xbar
     - ``snk_spad``
     - The eight port queues, the arbiter, the launch registers, the write
       crossbar and the return path, with every bank as the bank row's
       timing model

The 64 banks differ only in their index, which sets the constant that their
slot select compares with, so one bank stands for all of them. The timer reads
each of the crossbar row's banks as a library cell. We write that cell from
the bank row's netlist with OpenSTA's ``write_timing_model`` at WC and at BC
(``syn/timing_model.tcl``), with an ideal clock and no wires. The model
gives every input pin its setup and hold time against the clock and every
output its clock-to-output delay, and the SDC's port delays do not enter it.
Synthesis still writes each bank as a black box with its parameters, which
the timer refuses as a syntax error, so the timing step drops them in a copy
of the netlist. Synthesis itself times a black box's inputs as due at 60% of
the period and its outputs as valid from 40%. The timing steps also fail on
any instance that they cannot link, rather than taking it as an empty box.
Every bank output now comes from a register, so the model has no path through
a bank.

Each corner's model is written by a timer run of its own, with only that
corner's libraries loaded. With both corners loaded, the BC model came out
late by a constant on every arc (42 ps on the bank's ``ready``, 197 ps on an
arbiter path), which would hide a hold miss at BC. A model of the bank took
about 4.6 minutes of wall time at each corner on commit 7202818. The timer's
time grows much faster than the number of input ports that carry an input
delay. In a test netlist of flops, 4,000 such ports took 5 s and 8,000 took 31
to 41 s, against 0.6 s with no input delay. The bank has 18,699 input ports,
nearly all of them the write data of the eight launch rows, and the crossbar
part has 18,854 port bits.

On the RTL of commit ee6722a the crossbar part held the write crossbar,
which ORed the four writers into an array indexed by target, one writer and
slot after another. Synthesis built that as a chain of eight read-modify-writes
(about 40 gates), which made half of the part's 3.6 million cells, took 16.7
GB and missed the period by 583 ps by the estimate. Each bank's slot select now
picks its write data as one AND-OR of the launched rows, and the crossbar part
came down to 672,831 cells in 7.0 GB with the estimate met by 43 ps.

Grant path
~~~~~~~~~~

A granted request takes two cycles from its port queue to a half-bank's access
register. In the first, the arbiter picks the requests that go this cycle, the
launch registers beside it take each granted request's targets and addresses,
and the granted queues pop. The write data does not wait for the grant. A
write port's queue keeps each row in the slot it was written to and pops by
moving a head pointer, and the port's launch data register loads the head row
in every cycle that the head is valid. In the second, the launch registers drive the 64 banks, and
each half-bank's slot select loads its access register from the one launched
request that names it. The arbiter also reads every bank's ready, which the
bank registers (``ready_q`` in ``snk_spad_bank``). Joined combinationally from
the port queue to the access register, as before this stage was added, the
path came to about 2,236 ps, and to 3,143 ps with a corner bank's ready in the
same cycle.

The wire is estimated on a full-size floorplan. A fakeram7_256x256 macro is
33.25 um by 84.0 um, or 37.25 um by 88.0 um with its 2 um halo. The
scratchpad has 64 banks of two half-banks of 10 macros each, 1,280 macros
that take 4.20 mm2 with their halos. With the macros at 70% of the core and
the rest left for the bank logic, the crossbar and their routes, the core is
about 6.0 mm2, a square of 2.45 mm. With the port queues, the arbiter and the
launch registers in the middle, the access registers of a corner half-bank
are about 2.2 mm away (Manhattan distance to the macros' pin edge).

For the wire delay we take M6 and M7, the upper routing layers of the
reference flow, at 12.2 ohm/um and 0.162 fF/um (the mean of the two layers in
the platform's RC settings), with BUFx12f repeaters at the slow corner. From
its NLDM table the repeater has about 21 ps of intrinsic delay, 0.556 kohm of
drive resistance and 2.18 fF of input capacitance. The best spacing is then
sqrt(2 x (21 + 0.556 x 2.18) / (0.0122 x 0.162)) = 150 um, and the delay per
length is 2 x 22.3 / 150 + 0.556 x 0.162 + 0.0122 x 2.18 = 0.41 ps/um. The
2.2 mm to a corner cost about 900 ps each way, before the branches of a
broadcast to 128 half-banks.

The logic of each segment is measured by ``make synth-spad-join`` in the part
that holds it (``syn/spad_join.tcl``). The arbiter and the slot select are
taken from builds for speed, because the default builds trade any spare time
for area, and the port queue's head from its default build. A path from a
register counts from the clock edge, so it includes the clock-to-output time.

.. list-table:: Grant path in segments at WC (ps)
   :header-rows: 1

   * - Step
     - Port queue to launch register
     - A corner bank's ready to launch register
     - A corner bank's ready to the pop of a port queue
     - Launch register to a corner half-bank's access register
   * - Clock to output and the logic before the first part's port
       (head valid, ready register, ready register, launch register)
     - 171
     - 83
     - 83
     - 90
   * - Wire
     - 0
     - 900
     - 900
     - 900
   * - Arbiter, worst input to ``grant`` (speed build)
     - 530
     - 511
     - 511
     -
   * - Buffers on ``grant``
     - 60
     - 60
     - 60
     -
   * - Pop, ``head_pop`` or ``all_pop`` to a queue register (default build)
     -
     -
     - 460
     -
   * - Slot select, worst input to an access register, write data
       included (speed build)
     -
     -
     -
     - 462
   * - Setup and clock uncertainty
     - 80
     - 80
     - 80
     - 80
   * - Total, against a period of 2,222
     - 841
     - 1,634
     - 2,094
     - 1,532

The wires, the buffers on ``grant`` and the launch register's 90 ps are
estimates, and every other figure is measured. The port's figures are from
commit b4464fc, and the arbiter's and the slot select's from netlists that
are the same, byte for byte, at commits 503310e and b4464fc. A grant now
loads 33 launch flops (the valid bit, 14 bits of targets and 18 of addresses),
the head of its own queue and the wait counters that the other seven ports
keep on it, about 130 loads in all. We take two levels of buffers at about 30
ps each for them, which synthesis leaves to the layout. The launch register's
90 ps is a DFFHQNx1 driving the first repeater.

All four segments fit. The pop is the longest, with 128 ps left for placement,
because a corner bank's ready crosses the die before it reaches the arbiter.
Its worst end is a wait counter (``all_pop[6]`` to ``entry_wait[12]``), and
``head_pop`` alone takes 453 ps to ``entry_addr[10]``. At commit 503310e the
pop shifted the 2,304-bit entries of the queue and the grant enabled about
2,340 launch flops, so the pop took 1,042 ps in the port part and the same
column came to about 2,740 ps. The reduced layout of that RTL missed by 661.2
ps on this path (see Layout of the reduced build). The bank's sleep input
still comes from the power controller in the same cycle, but it ends at the
bank's ready and sleep registers, so it takes one wire and no arbiter.

The write data takes the last segment too. The launch registers of the four
write ports (9,216 bits) are broadcast to every bank, and each half-bank's
slot select ORs in the half of the one launched row whose target names it.
Its latest input in the speed build is ``launch_target`` into a ``data_q``
bit, 462 ps. Written before as an indexed OR in the middle of the crossbar, the
same select was a chain of about 40 gates (1,827 ps in the timer on the
reduced build, without wires), which could not also take the wire.

The return path has a register at both ends. It takes the clock-to-output
time, the same 900 ps of wire and the return multiplexer, which has 7 levels
of two-way selection. It fits the period if the multiplexer is built as a
tree along the banks. Gathered in the middle, its 147,456 inputs would need
a bundle of wires about 2 mm wide on four layers.

Layout of the reduced build
---------------------------

``make pnr`` synthesizes each unit of the reduced build (8 lanes, 8 banks of
4096 rows, 2^12), takes it through OpenROAD-flow-scripts to GDS and then
checks it. The check reads the routed database with its extracted parasitics
and fails on any negative setup or hold slack at WC or BC, on a signal net
without wires, or on a violation in the router's DRC report. The routed netlist
is then proved equal to the unit's RTL.

An input arrives 20 ps after the clock at the reference register, which is
less than a flop's hold time plus the 50 ps uncertainty, so most input bits
still need a hold buffer. The resizer stops at 20% more instances by default,
so ``syn/post_cts.tcl`` repeats the hold repair after clock tree synthesis
without that cap. Every hold repair keeps a margin of 40 ps
(``HOLD_SLACK_MARGIN``). The last repair runs after global routing on
estimated wires, and with a margin of 10 ps the scratchpad came out 15.6 ps
short of hold at BC once the detailed routes were extracted. With 40 ps it
still lost up to 56 ps on a macro's write-data pin, so the scratchpad alone
keeps 80 ps.

The rows hold for the current RTL. After release 1.0 the reduced build's row
fields narrowed from 16 to 15 bits, which changed every unit that carries a
scratchpad row. The mover also came to drive its write data, strobes, last and
read ready from registers, and the scratchpad's arbiter to rotate modulo its
port count. Every unit but snk_cmd and snk_pwr was therefore laid out again
from commit 6b9973c. The snk_pwr row was laid out from the RTL of commit
ee6722a, and synthesis at commit 6b9973c gives the same netlist, byte for
byte, as at release 1.0 (commit ecdf796), whose row it is. The command unit
kept its row of commit 496593c in the same way until the MUL job.

The streamed placement (commit 56967b8) widened the scoreboard's regions from
6 to 7 bits and gave every micro-op operand a block bit, so the issue port of
each execution unit grew by 12 bits. It also added the streamed key-switch
modules to the expander, the accumulating conversion to the converter and
block reads to the lanes. The sequencer's two halves, the mover, the NTT unit,
the lanes and the converter were therefore laid out again from commit 56967b8.
At that commit snk_cmd, snk_spad, snk_auto and snk_pwr synthesize to the same
netlists, byte for byte, as at commit c4f653f, so they keep their rows. The
automorphism unit takes no micro-op port.

The expander was laid out once more from commit ad250c0. Its streamed key
switch now registers the rotation's weight address and the next limb offsets
a cycle ahead, and leaves the last add of a workspace or output address to
the emit stage. At that commit every other unit, the dispatcher and snk_seq
with both halves as black boxes synthesize to the same netlists, byte for
byte, as at commit 56967b8. The netlist of the whole sequencer, which
``make gate`` simulates, changes with its expander.

The MUL job (commit 25b80d9) changed the RTL of the command unit, the expander
and the lanes, so those three were laid out again from that commit, with the
targets of ``make pnr`` for ``PNR_UNITS="snk_cmd snk_seq_expand snk_lanes"``
and their proofs. At that commit the reduced build's dispatcher, mover,
scratchpad, NTT unit, automorphism unit, converter and power controller, and
snk_seq with both halves as black boxes, synthesize to the same netlists, byte
for byte, as at commit b11432d, the last before the MUL job. They keep their
rows.

The lanes' operands registered per group of eight lanes and the converter's
registered accumulator sums (commits 6c31804 and 023d82a) changed those two
units, so both were laid out again and proved from the RTL of commit 61c0023
with ``PNR_UNITS="snk_lanes snk_bconv"``. That build folder is gone, so their
rows give the slacks, the unrouted nets, the DRC count and the proofs as the
run printed them, and the cell counts of the same RTL from the synthesis of
``make gate`` at commit 0b0e4d6, but no instance counts.

The split of the expander into smaller modules and the timing changes of the
sequencer (the last RTL change at commit 22ed767) changed only the expander's
RTL, so it was laid out again from the RTL of commit f3d17c3, with the
targets of ``make pnr`` for ``PNR_UNITS="snk_seq_expand snk_seq_dispatch"``
and their proofs (349 s of wall time for the layout and 82 s for the proof).
The dispatcher's reduced netlist there is the same, byte for byte, as at
commit 2816bc1, from which it was laid out and proved again (543 s of wall
time and 6.3 GB) because the build folder had no earlier layout. The other
units keep their rows.

The register port's record across an engine reset and the Q-channel's reset
rule changed the RTL of the command unit's register file and of the power
controller and nothing else, so those two were laid out again with the
targets of ``make pnr`` for ``PNR_UNITS=snk_pwr`` at commit b6699a1 and
``PNR_UNITS=snk_cmd`` at commit f2f7682, whose RTL of each unit is the final
one, each with ``PNR_CORES=2`` beside test runs and the other closure jobs.
Both met every check at the first attempt, and both routed netlists were
proved equal to their RTL. No ECO or metal change was made to either layout.

The flush rules (a unit idle only with nothing of its micro-op left in a
pipeline, and a bank kept awake for rows queued in a scratchpad port)
changed the RTL of the NTT unit's twiddle generator, the scratchpad and the
power controller. The three were laid out again and proved with the targets
of ``make pnr``: ``PNR_UNITS="snk_pwr snk_spad"`` at commit 28dc66e and
``PNR_UNITS=snk_ntt`` at commit 7dfb9f5, whose RTL of each unit is the final
one, each with ``PNR_CORES=2``. Each met every check at the first attempt,
with no ECO or metal change, and no unit had ECO scripts to keep. The
scratchpad's setup slack at WC fell from 59.6 to 24.1 ps. Its new logic,
the mask of the banks named in its port queues, ends in a register. The
worst path at WC runs from a queue
entry's target in one port (``g_port[1].u_port.entry_target[3]``) to the
wait count of an entry in another (``g_port[3].u_port.entry_wait[12]``), and
those targets now also drive the mask.

The stop of the expander's walks (a stop returns the plan walk, the overlap
scan and the layer walker's geometry to idle, and a drain ends only with no
unit error raised) and the weight addresses that the streamed key switch
registers a cycle ahead for the full build's clock changed the expander's
RTL and nothing else. The expander was therefore laid out again and proved
with the targets of ``make pnr`` for ``PNR_UNITS=snk_seq_expand`` at commit
d2ab361, whose RTL is the final one, with ``PNR_CORES=3``. It met every
check at the first attempt, with no ECO or metal change, and the expander had
no ECO scripts to keep. Its worst setup path at WC runs, as at commit
25b80d9, from the context read data (``rd.rsp_data[84]``) to the input scale
(``u_setup.in_log_scale[46]``). A layout of commit 5881810, before the weight
addresses moved, had met with 23.3 ps at WC on the same path. The join reads
the port slacks of a routed dispatcher, and the build folder had none, so the
dispatcher was laid out and proved again from its netlist of commit ab8f9c0
(602 s of wall time for the layout and 915 s for the proof), with the figures
of its row. Its netlist at commit d2ab361 is the same, byte for byte.

.. list-table:: Reduced build after routing (ps)
   :header-rows: 1

   * - Unit
     - Cells before layout
     - Instances after routing
     - Setup WC
     - Hold WC
     - Setup BC
     - Hold BC
     - Unrouted nets
     - DRC
     - Equivalence
   * - snk_cmd
     - 41,155
     - 138,371
     - 181.9
     - 104.7
     - 699.4
     - 35.2
     - 0
     - 0
     - proved
   * - snk_seq_expand
     - 71,862
     - 214,707
     - 47.6
     - 81.6
     - 687.1
     - 31.6
     - 0
     - 0
     - proved from reset
   * - snk_seq_dispatch
     - 290,471
     - 979,223
     - 278.1
     - 53.4
     - 600.9
     - 16.7
     - 0
     - 0
     - proved from reset
   * - snk_dma
     - 93,385
     - 314,292
     - 97.3
     - 67.9
     - 625.2
     - 29.8
     - 0
     - 0
     - proved, two clocks
   * - snk_spad
     - 55,238
     - 2,317,903
     - 24.1
     - 68.1
     - 583.1
     - 28.7
     - 0
     - 0
     - proved
   * - snk_ntt
     - 110,939
     - 344,242
     - 147.5
     - 56.8
     - 715.2
     - 24.9
     - 0
     - 0
     - proved
   * - snk_lanes
     - 78,899
     - not kept
     - 95.9
     - 97.1
     - 737.2
     - 25.0
     - 0
     - 0
     - proved
   * - snk_auto
     - 4,384
     - 16,362
     - 688.5
     - 92.1
     - 767.5
     - 38.1
     - 0
     - 0
     - proved
   * - snk_bconv
     - 93,929
     - not kept
     - 106.7
     - 87.5
     - 741.2
     - 30.2
     - 0
     - 0
     - proved
   * - snk_pwr
     - 97
     - 409
     - 557.1
     - 87.4
     - 713.9
     - 39.4
     - 0
     - 0
     - proved

The instance count holds the hold buffers, the clock tree and the fill and tap
cells. Every unit reached GDS with every net routed and no
violation in the router's DRC report, each at its first attempt with the
settings of ``syn/config.mk``.

The Makefile writes these figures to ``time.txt`` (the flow up to GDS) and
``eq_time.txt`` (the proof alone) in the unit's layout folder. CPU time is
user and system time together, and memory is the peak resident size of the
largest single process. The layouts of commit 56967b8 shared two cores of the
8-core build machine with each other, with the gate-level runs and with other
jobs, under a load of about 18 to 50. Up to four layouts ran at a time, each
with ``PNR_CORES=2``, and each proof had two threads. Their wall times are
therefore several times their CPU times, and the CPU times are the better
guide to the cost of a layout. The three layouts of commit 25b80d9 ran side
by side, each with ``PNR_CORES=2`` and a proof with two threads, on two cores
of the build machine for their first 20 minutes and on four after that, beside
the synthesis of the full build, the gate-level runs and other jobs' test runs
under a load of about 10 to 20.

The snk_auto row keeps the figures of its layout of commit 6b9973c, which
ran on four cores of the build machine under a load of about 10 to 17, two
layouts at a time, each with two cores and a proof with four threads. The
snk_cmd row is that of its layout after the register port's reset change.
The snk_spad, snk_ntt and snk_pwr rows are those of their layouts after the
flush rules, which ran beside the accuracy layer and test runs under a load
of about 5 to 14.

.. list-table:: Run time and memory of each layout and proof
   :header-rows: 1

   * - Unit
     - RTL commit
     - Layout wall (s)
     - Layout CPU (s)
     - Layout memory (GB)
     - Proof wall (s)
     - Proof CPU (s)
     - Proof memory (GB)
   * - snk_cmd
     - f2f7682
     - 213
     - 304
     - 1.0
     - 22
     - 53
     - 0.9
   * - snk_seq_expand
     - d2ab361
     - 1,120
     - 315
     - 1.5
     - 97
     - 113
     - 2.0
   * - snk_seq_dispatch
     - 56967b8
     - 5,920
     - 2,278
     - 6.2
     - 2,119
     - 2,427
     - 7.2
   * - snk_dma
     - 56967b8
     - 1,322
     - 612
     - 2.1
     - 189
     - 109
     - 1.9
   * - snk_spad
     - 28dc66e
     - 1,039
     - 1,630
     - 6.0
     - 39
     - 83
     - 1.4
   * - snk_ntt
     - 7dfb9f5
     - 530
     - 767
     - 2.3
     - 113
     - 252
     - 2.4
   * - snk_lanes
     - 25b80d9
     - 1,763
     - 688
     - 1.8
     - 167
     - 101
     - 1.6
   * - snk_auto
     - 6b9973c
     - 71
     - 84
     - 0.4
     - 4
     - 8
     - 0.2
   * - snk_bconv
     - 56967b8
     - 2,910
     - 722
     - 2.0
     - 304
     - 116
     - 1.7
   * - snk_pwr
     - 28dc66e
     - 54
     - 46
     - 0.4
     - 1
     - 3
     - 0.1

The scratchpad is the largest layout. Its core is about 1.1 mm2 around 128
macros, which ``syn/spad_macros.tcl`` places itself. Each half-bank is a
strip of four columns whose two row macros face each other across an 8 um
pin channel. The strips sit two deep on each side of a free middle corridor,
which takes the ports, the arbiter and the return path, with 2 um between
stacked strips. The scratchpad keeps a hold margin of 80 ps. Its worst setup
path at WC runs between two write ports' queues, from
``g_port[1].u_port.entry_target[7]`` to ``g_port[3].u_port.entry_wait[30]``.

It took three layouts to get there. On the RTL of commit 503310e the grant
popped a write port's queue by shifting its 2,304-bit entries, and the path
from a bank's ready register through the arbiter to those entries missed
setup at WC by 661.2 ps. With the queue popping by pointer (b4464fc) that
path met, but the flow's own macro placer spread the eight macros of each
half-bank over the whole core, and the layout missed setup at WC by
169.7 ps (``read_done_q`` to the 144 ``read_data`` enables of one half-bank)
and hold at BC by 15.7 ps (a half-bank's ``data_q`` into a macro's
write-data pin, whose clock arrives 82 ps after the register's). The hold
repair there had stopped at its 40 ps margin on global-route estimates,
with at least 193 ps of setup slack on the same pins, so the margin and not
setup limited it. The second layout, with the scratchpad's own macro
placement, left 330 router violations where the strips of two banks
touched. The third, with the strips spaced, is the placement still in use.

The NTT unit's worst setup path at WC now runs from its micro-op input
(``uop.issue[281]``) to the read row register ``rd_row_b[14]``. At commit
6b9973c it lay inside a butterfly's multiplier, from
``g_butterfly[1].u_butterfly.pre_factor[18]`` to
``g_butterfly[1].u_butterfly.u_lane_mul.s1_hi[53]``.

The sequencer is laid out and proved as its two halves, snk_seq_expand and
snk_seq_dispatch, each as a unit of its own from the same ``syn/config.mk``
and SDC, because the proof of the whole sequencer gave no answer within
budgets of 24, 45 and 19 minutes, the last two while it was still reading the
two designs. At commit 25b80d9 the expander synthesizes to 70,877 cells with
10,637 registers and the dispatcher to 290,471 cells with 70,849 registers.
snk_seq adds no logic between them. Its RTL instantiates the two and joins
them through ``snk_seq_if``, which holds signals and modports alone.
``make pnr`` checks this on a netlist too. It synthesizes snk_seq with both
halves as black boxes and fails unless the netlist holds the two instances and
nothing else, with no cell and no assignment
(``$(BUILD)/syn/reduced/snk_seq_wiring``). At commit ad250c0 it holds the two
instances and the 493 nets between them, in the same netlist as at commit
56967b8. The check passes at commit 25b80d9 too, on the same netlist as at
commit b11432d.

Synthesis re-encodes the halves' state machines, so both proofs start the two
designs from two cycles of reset (``UNIT_RESET_snk_seq_expand`` and
``UNIT_RESET_snk_seq_dispatch``), and the claim for the sequencer is
equivalence from reset. The other units keep the claim without a reset.
``make equivalent-seq-parts`` runs the same two proofs on the netlists before
layout.

Each half is timed against the SDC's 30% of the period outside every port, so
a path from a register in one half to a register in the other is allowed 140%
of the period in all. Several of these paths are combinational on both sides.
For example, the dispatcher drives ``uop_ready`` from its scoreboard's
``enter_ready`` and the expander pops its FIFO on it. ``make pnr`` therefore
joins the halves at WC (``syn/port_slack.tcl`` and ``syn/seq_join.awk``). For
every bit of ``snk_seq_if`` it adds the setup slack of the output in one half
to that of the input in the other, and takes back the 838.8 ps that the two
budgets held in reserve (40% of the period less the 50 ps uncertainty). One
path crosses twice. The expander's ``flush`` runs through the dispatcher to
``uop_ready`` and back into the expander, so that sum takes the reserve twice
and, to stay safe, the expander's worst output slack in place of that of
``flush``. The join fails on a negative sum, and also if both halves pass an
input on to an output, which it does not cover. The wire between the halves is
not counted. Hold needs no join, because an output whose hold is met changes
no earlier than 30 ps after the clock, later than the 20 ps that the other
half assumes at its input.

.. list-table:: Paths between the sequencer's halves at WC (ps)
   :header-rows: 1

   * - Path
     - Output slack
     - Through slack
     - Input slack
     - Joined slack
   * - ``idle``, dispatcher to expander
     - 340.5
     -
     - 702.1
     - 203.8
   * - ``prime_we``, expander to dispatcher (worst)
     - 626.0
     -
     - 387.8
     - 175.0
   * - ``flush`` to ``uop_ready``, expander to dispatcher and back
     - 567.4
     - 461.5
     - 1,104.0
     - 455.3

The figures are those of commit ad250c0. The dispatcher's side comes from
its layout of commit 56967b8, whose netlist is the same. The worst path
now runs to the dispatcher's ``prime_we`` input. It starts at the context
read port (``rd.rsp_valid``), an input of snk_seq, and ends in the
scoreboard (``u_scoreboard.queue_count``). Its sum keeps the SDC's budget at
that port, as a layout of the whole unit would. The dispatcher's ``idle``
comes from its units' busy flags (``lanes_uop.busy`` on the worst path), and
the expander takes it into its layer walker (``u_layer.group``). That path
joined with 157.2 ps at commit 56967b8, through the walker's
``group_mask_addr``, and with 88.0 ps at commit 7202818, through its
``kernel_out_addr``. The expander's worst output is a bit of ``prime_data``,
which it passes on from the context read data (``rd.rsp_data``). At commit
56967b8 it was a bit of ``uop`` from its FIFO's read pointer. The join covers
458 crossings with a timed path, the path back through the dispatcher
included. The other 36 bits are bits of ``uop`` tied to constants.

At commit f3d17c3, after the split, the two halves join at WC with 77.1 ps
to spare at ``idle``, over 486 crossings, where the expander's side gives
575.4 ps to its layer walker's ``group`` register. At commit 25b80d9, with
the MUL job, the two halves joined at WC with
166.3 ps to spare at ``prime_we``, over 486 crossings with a timed path
(``make $(BUILD)/syn/reduced/snk_seq_wiring/join.txt``). The dispatcher's
netlist is the same as at commit 56967b8, but the join reads the port slacks
of a routed dispatcher, so it was laid out again from that netlist (2,143 s
of wall time and 6.2 GB). The expander's side gives 774.8 ps at ``idle``,
617.3 ps at ``prime_we``, 1,175.6 ps at ``uop_ready`` and 504.7 ps at its
worst output, again a bit of ``prime_data``.

At commit d2ab361, with the stop of the expander's walks, the halves join at
WC with 62.1 ps to spare at ``idle``, over 486 crossings with a timed path.
The expander's side gives 560.4 ps at ``idle`` (into the layer walker's
``kernel_out_addr``), 590.9 ps at ``prime_we``, 1,149.6 ps at ``uop_ready``
and 511.1 ps at its worst output, a bit of ``uop`` from its FIFO's read
pointer.

The dispatcher grows from 290,471 cells to 979,223 instances. The resizer
inserted 243,138 hold buffers, all but 1,118 of them in the two repairs after
clock tree synthesis, and the clock tree and the fill and tap cells make up
the rest. At commit 25b80d9 the expander's synthesis estimate misses the
clock by 34 ps, on a path from the setup's configuration register
(``u_setup.cfg``) to the emit register (``s1_emit_uop[39]``). Its layout
meets setup at WC with 16.3 ps to spare, from the context read data
(``rd.rsp_data``) to the input scale (``u_setup.in_log_scale``), which the
setup of a MUL job sums from the headers of its two inputs. At commit ad250c0
the estimate missed the clock by 20 ps, on a path from the setup's configuration register
(``u_setup.cfg``) to the streamed key switch's key address
(``u_ks_stream.key_addr``), and the layout met setup at WC with 24.3 ps to
spare, from the context read data to the setup's ``levels_addr``. At commit 56967b8 the estimate missed by 110 ps, into the
output address of the overlap scan (``u_overlap.address``), and the layout
met setup at WC with 24.0 ps to spare.

The mover has a second clock port, ``clk_dp``, its gated datapath clock. The
SDC defines it as a clock of the same period when the port exists, and the
equivalence job then lists both clocks with the pulse rule off, so glitches
and crossings between the two are not checked there.

Gate level
----------

``make gate`` runs the reduced build's synthesized netlists in the simulator
with the PDK's cell models and timing checks off. It is a release target and
runs outside CI. Every netlist starts from unknown values. The target has
three parts.

* ``make gate-xstart`` runs each of the nine units' netlists alone, with
  random known inputs (see below).
* ``make gate-top-regs`` runs the top-level register test (row top-red-regs)
  with all nine units' netlists in place of their RTL.
* ``make gate-top-rotsum`` runs the first job of the rotation sum test (row
  top-red-rotsum) the same way. The job is a rotation sum at N = 2^12 on 5
  limbs with dnum 2, so digits of 3 and 2 limbs, and four hoisted rotations
  (by 0, by slots minus 1, a conjugation and one drawn from the seed) into
  two outputs. Both outputs are compared with the model bit for bit, as in
  the RTL row.

The plusarg ``+ROTSUM_JOBS=1`` leaves out the row's other two jobs, which
would take hours more on the netlists. They draw their random values after
the first job, so the first job has the same inputs and expected outputs as
in the RTL row. Its timing moves a little, because the ring holds fewer
entries behind it. On commit 6b9973c its record counts 581,756 cycles alone
and 581,431 with the other two behind it.

In the two top-level runs the top level, its clock gates and the QREQn
synchronizer stay RTL, and the macros take the models in
``dv/gate/fakeram7_models.sv``, which give read data only in the cycle after
a read, as the RAM wrapper's own model does. A write with an unknown chip
enable, write enable or address spoils every word that it may have reached
(all of them for an unknown address), because a skipped write would hide
the fault. ``dv/gate/wrap_netlist.py`` puts
each netlist behind its unit's RTL header, so the interfaces of the top level
connect unchanged. The wrapper fails the run if a control output is unknown
at any clock edge after the unit's first edge out of reset. A control output
is one whose name ends in valid, ready, flush, busy, abort, running, irq,
qaccept_n, qdeny, qactive, clk_en, sleep, awake, work, live, wanted, active
or quiescent. Payload such as addresses, data, tags and error codes is not
checked, because it is only read with its valid.

Data written to device memory is the exception. The testbench's memory
stores an unknown bit as 0, which could match an expected zero, so
``make gate`` passes ``+WRITE_X_CHECK`` and the memory then fails the run on
an unknown write strobe or an unknown byte under the strobe. The RTL run of
the one-job rotation sum with this plusarg and one data byte forced unknown
for 50 cycles failed at the first such beat, and it passes without the
force.

The cell models have no delays, and the clock gates are RTL, so a gated clock
rises a delta cycle after ``clk``. To keep a unit on a gated clock from
sampling a value that a unit on ``clk`` changed at the same edge, the wrapper
delays every output by 1 ps. The top level's own timescale is set to 1 ns
with 1 ps precision for these runs.

The wrapper's check was tried on a copy of the scratchpad's wrapper whose
reset input was tied off. The run then failed with 8,313 unknown control
outputs (the scratchpad's own, and the mover's that follow them), while the
testbench alone still printed its pass line.

Units alone
~~~~~~~~~~~

The register test leaves most of the engine idle. The power controller
keeps every clock enable low after reset, so the NTT unit, the lanes, the
automorphism unit, the converter and the mover's datapath get no clock edge
after reset, and their control outputs are checked only at their reset
values. The rotation sum moves nearly every unit, but only along the one
path that its job takes. We therefore also run each unit's netlist alone.

The wrapper script writes a testbench for each unit from its netlist's
ports. It draws every input but the clocks and ``rst_n`` at random on every
cycle, holds reset for 32 cycles, and then checks the same control outputs
as the wrapper half a cycle after each of 2,000 clock edges. Before the first
edge at least one output must be unknown, or the netlist did not start from
X and the run fails. The mover's ``clk_dp`` runs ungated, on ``clk``. A
copy of the command unit's testbench in which reset was never asserted
failed in every cycle.

A reply (a ``rsp_valid``, or ``retire_valid`` on a micro-op port) is drawn
only while the unit has a request that has not been answered. Without that
rule the lanes and the converter went unknown about 28 cycles after reset,
because a reply to nothing reads the head of an empty request queue, whose
storage has no reset. No unit of the engine sends such a reply. All other
inputs follow no protocol, so a unit alone only reaches the states that
random traffic can reach. The sequencer, for example, never issues a
micro-op there.

Every run prints the checked outputs that it never drove high. The table
lists them for the run on commit f2f7682. The runs on commits 25b80d9,
ad250c0, 56967b8, 7202818, 6b9973c, b4464fc and 9429f6b gave the same lists
but for the power controller, whose ``pwr.quiescent`` was never high there,
because the engine left reset in run. Note that
``qaccept_n`` is active low.

.. list-table:: Checked control outputs never driven high
   :header-rows: 1
   :widths: 10 8 28 28 26

   * - Unit
     - Checked
     - ``gate-top-regs``
     - ``gate-xstart``
     - ``gate-top-rotsum``
   * - snk_cmd
     - 12
     - irq, ring_rd.req_valid, rec_wr.req_valid, job.valid, job.abort
     - irq, ring_rd.req_valid, rec_wr.req_valid, job.valid, job.abort
     - job.abort
   * - snk_seq
     - 18
     - all but job.ready
     - the five uop valids and flushes, pwr.unit_work, pwr.bank_live,
       pwr.bank_wanted
     - the five uop flushes
   * - snk_dma
     - 20
     - m_axi_awvalid, m_axi_wvalid, m_axi_arvalid, the replies on ring_rd,
       ctx_rd, rec_wr, load_uop and store_uop, load_uop.busy,
       store_uop.busy, spad_wr.req_valid, spad_rd.req_valid
     - m_axi_awvalid, m_axi_wvalid, m_axi_arvalid, ring_rd.rsp_valid,
       ctx_rd.req_ready, ctx_rd.rsp_valid, rec_wr.req_ready,
       rec_wr.rsp_valid, spad_wr.req_valid
     - none
   * - snk_spad
     - 13
     - the four rsp_valid
     - none
     - none
   * - snk_ntt
     - 5
     - all
     - spad_rd.req_valid, spad_wr.req_valid
     - none
   * - snk_lanes
     - 5
     - all
     - uop.retire_valid
     - none
   * - snk_auto
     - 3
     - all
     - none
     - none
   * - snk_bconv
     - 5
     - all
     - uop.retire_valid
     - none
   * - snk_pwr
     - 6
     - qdeny, pwr.clk_en
     - none
     - qdeny

Results
~~~~~~~

``make gate`` passes on commit d2ab361, whose RTL is the current one, run as
one target on six cores beside the long streamed runs, the accuracy layer,
the mutant proofs and a CI run. Only the sequencer's RTL changed there, with
the stop of the expander's walks. The nine unit runs took 13 s of wall time
and 29 CPU-seconds (0.70 GB at most), the register test 6 s and 11
CPU-seconds (1.24 GB), and the rotation sum 877 s and 974 CPU-seconds (1.73
GB). Its record came after 581,756 cycles at 1,165,917 ns, as before.

Before that, ``make gate`` passed on commit 36dfeb7, run as
one target on six cores beside the long streamed runs, the coverage run and
a CI run. Its netlists of the NTT unit, the scratchpad and the power
controller are new, with the flush rules. The nine unit runs took 146 s of
wall time and 53 CPU-seconds (0.72 GB at most), the register test 43 s and
15 CPU-seconds (1.31 GB), and the rotation sum 2,565 s and 1,865
CPU-seconds (1.72 GB). Its record came after 581,756 cycles at 1,165,917
ns, as before.

Before that, ``make gate`` passed on commit f2f7682, run as
one target with ``make -j3 gate`` beside the layouts of the command unit,
the long streamed runs, the accuracy layer, the coverage run and a CI run.
Its netlists of the command unit and the power controller are new, with the
register port's record across an engine reset and the Q-channel's reset
rule. The nine unit runs took 31 s of wall time and 52 CPU-seconds (0.73 GB
at most), the register test 14 s and 19 CPU-seconds (1.24 GB), and the
rotation sum 2,392 s and 1,944 CPU-seconds (1.72 GB). Its record came after
581,756 cycles at 1,165,917 ns, as before.

Before that, ``make gate`` passed on commit ebce36b, the final RTL of the module split and
the sequencer's timing changes, run as one target with ``make -j2 gate`` on
six cores of the build machine beside the layouts, the long streamed runs and
the accuracy layer. Only the sequencer's netlist is new there. The nine unit
runs took 29 s of wall time and 25 CPU-seconds (0.71 GB at most), the
register test 11 s and 9 CPU-seconds (1.32 GB), and the rotation sum 1,709 s
and 1,205 CPU-seconds (1.68 GB). Its record came after 581,756 cycles at
1,165,917 ns, and the RTL run of the same job on that RTL gave the same
record.

Before that, ``make gate`` passed on commit 25b80d9, which adds the MUL job. Its netlists
of the command unit, the sequencer and the lanes are new, and the other six
are the same, byte for byte, as at commit b11432d. The three parts ran as
their own targets on two cores of the shared build machine, and for about 25
minutes on four, beside the layouts of the same commit and other jobs' test
runs, under a load of about 10 to 20, so the rotation sum's wall time is
about twice its CPU time. The synthesis of the nine units for it took 406 s
of CPU time with a peak of 1.9 GB (the sequencer). The earlier runs at
commits ad250c0, 56967b8, 7202818, 6b9973c, b4464fc and 9429f6b also passed.

CPU time in the table is user and system time together, and memory is the
simulator's peak resident size. The figures of ``make gate-xstart`` are sums
over its nine runs, and its peak is the largest of them (the sequencer). The
table gives the run on commit d2ab361.

.. list-table::
   :header-rows: 1
   :widths: 22 42 12 12 12

   * - Target
     - Result
     - Wall time
     - CPU time
     - Peak memory
   * - ``make gate-xstart``
     - passed, all nine units
     - 13 s
     - 29 s
     - 0.70 GB
   * - ``make gate-top-regs``
     - passed
     - 6 s
     - 11 s
     - 1.24 GB
   * - ``make gate-top-rotsum``
     - passed, both outputs equal to the model, record after 581,756 cycles
       at 1,165,917 ns as in the RTL run of the same job
     - 15 min
     - 16 min
     - 1.73 GB

The RTL run of the same job is row top-red-rotsum with ``+ROTSUM_JOBS=1``
added to its line. On commit 25b80d9 it passed with the same record,
581,756 cycles at 1,165,917 ns, in 67 s of wall time and 50 s of CPU time. It
gave the same record on commits d2ab361 (the current RTL, 24 s of CPU
time), 3d526f6, f2f7682, ad250c0, 56967b8, 7202818 and 6b9973c,
so neither the wider workspace limb indices, the streamed placement, the
expander's new address registers nor the MUL job move this job. The earlier
runs at commits 9429f6b and b4464fc recorded 580,797 cycles, the count that
the RTL run gave on their RTL.

No streamed job and no MUL job runs at gate level yet. The netlists of commit
25b80d9 simulate about 350 cycles per CPU second, from the rotation sum above
(385 at commit ad250c0). The shortest first job of a streamed rotation sum at
N = 2^12 beyond the spilled placement's limb count, in test stream_unkeyed (32
limbs, two rotations by 0 and a rescale), takes 920,171 cycles in the RTL, so
it would need about 45 minutes of CPU time alone. The first job of test
all_limbs with the streamed rule takes about 7.6 M cycles, or about six hours.
The second job of stream_unkeyed (510,342 cycles, about 25 minutes) is the one
that comes closest, but the test has no plusarg to run it alone.

Scratchpad proof
----------------

The scratchpad's port queues and arbiter have a proof of their own in ``make
formal`` (job ``spad_port``). Its harness wires four ports, two read and two
write, to the arbiter the way ``snk_spad`` does, with two banks of four rows
and 8-bit row data, and nothing behind the grants. Requests are free, except
that a pair must name two different half-banks, and the bank ready inputs are
free too. We pick one accepted request freely and follow it through its queue,
so the head can be compared with it when it gets there. A second request,
accepted later on another port and sharing a half-bank with the first, checks
the order between ports when the first one is a write.

.. list-table:: Properties of the scratchpad proof
   :header-rows: 1
   :widths: 50 12 18 20

   * - Property
     - Task
     - Result
     - Assertion in simulation
   * - A request is accepted only into a free slot, and the queue holds
       exactly the requests accepted and not yet popped
     - order
     - unbounded
     - a_queue_room, a_queue_level
   * - The head has the targets, row addresses and data of the oldest request
       not yet popped
     - order
     - unbounded
     - a_head_row
   * - A pop happens only to a valid head whose banks are ready
     - order
     - unbounded
     - a_grant_ready
   * - At most one grant per half-bank in a cycle
     - order
     - unbounded
     - a_one_grant
   * - A write is granted before every request accepted later on another port
       that shares a half-bank with it
     - order
     - unbounded
     - a_write_order
   * - An entry waits only for writes queued on other ports, for no more of
       them than are queued, and never for an entry that waits for it
     - order
     - unbounded
     - a_wait_queued
   * - A valid head whose banks are ready is granted within 4 cycles (the
       number of ports)
     - order
     - unbounded
     - a_head_granted
   * - A port is ready in the cycle after a pop
     - order
     - unbounded
     - a_ready_after_pop
   * - While every bank is ready, a port is not ready for at most 10 cycles in
       a row
     - ready
     - bounded, 28 cycles
     - a_ready_returns

The order task is proved by PDR. The ready task runs at 1-bit data and two
rows a bank to keep it short, and is a bounded check because PDR gave no
answer on it in 8 minutes. Its bound is the longest wait found: a bound of 10
cycles fails at step 18, and 11 holds to 34 cycles.

In simulation the same properties are concurrent assertions in
``snk_spad_chk`` at the full port count. There the ready bound is the general
one. A full port waits for its own head and for the writes queued ahead of it
on other ports, at most two on each, and each of them is granted within one
turn of the arbiter (8 cycles) once it is eligible. That gives (2 x 4 + 1) x 8
= 72 cycles at most with the 4 write ports. The checker also asserts that the
launch register holds the granted head's row in the cycle after the grant
(``a_launch_data``). The proof leaves this out, because its harness has no
launch register.

On commit f730b41, ``make formal-spad_port`` took 20 s of CPU time for the
order task and 66 s for the ready task, which run side by side, and 2 minutes
of wall time on a loaded 8-core machine.

Each fault below was planted in a copy of the RTL, never in the product, to
show that the properties can fail. Each was run against the proof and against
``unit-spad`` in the simulator, and every one failed both, at the property and
step given.

.. list-table:: Planted faults
   :header-rows: 1
   :widths: 22 30 28 20

   * - Line
     - Fault
     - Proof
     - unit-spad
   * - snk_spad_port, tail pointer
     - A pop also moves the tail pointer
     - head data, step 5
     - a_head_row
   * - snk_spad_port, head pointer
     - A pop does not move the head pointer
     - head data, step 5
     - a_head_row
   * - snk_spad_port, ready_q
     - Readiness ignores this cycle's push, so a full queue takes a request
     - free slot, step 4
     - a_queue_room, a_head_row
   * - snk_spad_port, left_valid
     - A new request ignores the other ports' pops in the same cycle
     - wait count, step 4
     - a_wait_queued, a_ready_returns
   * - snk_spad_port, new_wait
     - A request waits for one write fewer than it should
     - write order, step 8
     - a_write_order
   * - snk_spad_arb, grant
     - The conflict check is dropped
     - one grant per half-bank, step 3
     - a_one_grant
   * - snk_spad_arb, first
     - The first port does not rotate
     - head progress, step 7; ready bound, step 15
     - a_head_granted
   * - snk_spad_arb, eligible
     - A port is eligible without a valid head
     - pop of a valid head, step 1
     - a_grant_ready and others
   * - snk_spad_port, ready_q
     - Readiness ignores the pop when one entry leaves and another enters
     - ready after a pop, step 4
     - a_ready_after_pop
   * - snk_spad_port, ready_q
     - Readiness stays low in the cycle of every pop
     - ready bound, step 17
     - a_ready_after_pop

Plan proof
----------

The plan walk and the overlap scan of one call have a proof in ``make
formal`` (job ``seq_plan``), on the reduced build. The harness wires both to
one start and one stop, as the expander does, and keeps its own record of
the call. A start marks the call pending, and a stop or the plan's done ends
it. The call's shape is free within its field widths. We assume only what
the expander guarantees: a start comes when no call is pending (the cycle of
the plan's done included) and never with a stop, and the shape holds from
the start until the plan and the scan have both answered or the call is
stopped. That the plan is idle at a start is asserted, not assumed, because
a stop that leaves the walk running breaks exactly that.

.. list-table:: Properties of the plan proof
   :header-rows: 1
   :widths: 75 25

   * - Property
     - Result
   * - In the cycle after a stop the plan is idle with done low, and the scan
       is not busy
     - unbounded
   * - The plan's done comes only while a call is pending, so only for a call
       started since the last stop, and once per start
     - unbounded
   * - A start finds the plan idle, and the plan walks in the next cycle
     - unbounded
   * - Done comes at most 4,809 cycles after the start
     - unbounded
   * - The scan's done is low from its start to its end, and the end comes
       within the call's output count (128 cycles for a count of 0)
     - unbounded
   * - Covers: a resident plan, a plan that does not fit, a done for a call
       started after a stop, and a streamed plan through the products
     - reached at steps 19, 19, 21 and 42

The cycle bound is the longest walk that 7-bit counts allow. It is the
resident, spilled and spilled-output trials (17 cycles each, 16 walk steps
and the check), 128 search trials, two divisions of up to 128 rounds, 128
extra trials of 18 cycles, the final trial, the products, the limbs and the
done cycle. A real streamed call takes about 180 to 260 cycles. To close the
induction, the harness works out an upper bound on the cycles left from the
plan's state, walk step, trial kind, trial size, extra count and the
divisions' running sum, and takes the larger of that and the scan's
remaining outputs while the products wait for the scan. Every cycle lowers
it by at least one, so the cycles since the start plus the cycles left never
pass 4,809. The other invariants tie the plan's state to the record (a
pending call is walking or has just raised done, and with none pending the
plan is idle with done low), keep the walk step below 16, and hold the
search and division counters where none can wrap.

On commit 301a3ad, ``make formal-seq_plan`` took 2 s for the proof and 46 s
for the covers, one after the other on one core of a loaded 8-core machine.

Each fault below was planted in a copy of the RTL. The faults that end the
walk too early give counterexamples in a bounded run of 25 cycles. The
faults that lengthen the walk have none that short, and the proof fails
its induction step on them, which ``make formal`` counts as a failure.

.. list-table:: Planted faults
   :header-rows: 1
   :widths: 50 50

   * - Fault
     - Result
   * - The plan and the scan without their stop input, as before the stop
       was added
     - done only while pending, step 19 (with only that check kept); idle
       after a stop, step 3
   * - A stop returns the plan to idle but leaves done as it was
     - done low after a stop and done only while pending, step 19
   * - A stop leaves the scan busy
     - scan idle after a stop, step 3
   * - The products never see the scan's done
     - induction fails on the cycle bound
   * - A division does not add to its running sum
     - induction fails on the division invariant
   * - An extra trial that fits does not move to the next extra
     - induction fails on the cycle bound

Checks of the streamed placement
--------------------------------

The streamed placement added the streamed key switch (``snk_ks_stream`` and
``snk_ks_stream_uop``) and the overlap scan (``snk_seq_overlap``), and it
changed the plan, the expander, the layer walker, the rescale, the
dispatcher, the lanes and the base converter. We ran the static checks,
the proofs, coverage and mutants on it as follows, on two cores of the
shared build machine at a load of 20 to 50. The design's RTL is the same at
every commit named, and only the expander checker gained a check (commit
65291ba). ``make test`` was not run as a whole.

.. list-table::
   :header-rows: 1
   :widths: 18 14 68

   * - Target
     - Commit
     - Result
   * - ``make lint``
     - 56967b8
     - Clean on both builds, again on commit 2961474. The nine new waivers
       in ``rtl/lint/waivers.vlt`` are the regions and pools of the streamed
       placement that the expander names but does not emit yet, under one
       comment that says so.
   * - ``make elab``
     - 56967b8
     - Both builds pass. The warnings and notes are the same, by file and
       kind, as on the last commit before the streamed placement (c4f653f).
       None is in a new module.
   * - ``make formal``
     - 56967b8
     - Every task passes, in 520 s of wall time. Of the proofs, lanes_progress
       and lanes_row_queue take units that changed. The lanes harness issues
       micro-ops without block operands, so the block read of operand b,
       which changes only the row index, is checked by unit-lanes alone. The
       scoreboard proof covers the scoreboard, which did not change, at 4
       regions, and the dispatcher's 128 regions are only simulated.
   * - ``make coverage``
     - 8883714
     - 5,520 of 5,549 lines (99.5%), 1,798 of 1,828 branches (98.4%) and
       63 of 63 cover points, over every Verilator row but
       top-red-vl-all_limbs, in 5,730 s of wall time and 2,116 CPU-seconds
       on two cores. The new files reach 98.8% to 100% of their lines. The
       rows unit-expand-stream-vl and unit-bconv-vl were added to CI for it
       (53 and 1 CPU-seconds, with builds of 64 and 60), and the unreached
       points are listed with their reasons in the test documentation.
   * - Mutants
     - 729edca
     - M44 to M63, drawn from the changed lines: 17 killed, M55 proved
       equivalent with eqy, and M47 and M59 open survivors that we expect
       to be equivalent but could not prove, so ``make mutants`` fails on
       them. One kill needed a new check in the expander checker (M57) and
       one a top-level row (M61). The older rows of the changed units were run
       again on commit 10d72d9, all killed or proved as before, except M04,
       M07 and M12, which were not run.

Continuous integration
----------------------

CI runs ``.ci/run`` on a fresh clone: ``make lint``, ``make test`` with
every row of ``dv/tests.txt`` in both simulators, ``make elab``, ``make
formal`` and ``make mutants``. It must pass within 120 minutes on a machine
with two cores, and we aim at 70, so that the next features still fit. The
script prints the wall and CPU time of each step, so every CI log shows
where the time went.

On two cores the wall time is about half the CPU time, because the test
runner, the proofs and the mutants each keep both cores busy. We therefore
cut CPU time and kept every check. A row leaves CI for ``make
test-release`` only while a cheaper CI row runs the same test, and the test
documentation names that row (section "Rows outside CI"). These cuts are in
place, each measured on the row or build named:

* Each simulator run gets one simulation thread and one compiler thread. The
  simulator starts a thread per core otherwise, and with one run per core
  those threads only contend (the reduced build's strided layer took 104
  CPU-seconds on one thread and 140 on eight).
* The test runner counts the cores of its own CPU set, so a run pinned to
  two cores starts two jobs.
* The model's self-checks run once, inside ``make test-model``, which runs
  beside the simulator's rows.
* The C files of a build are compiled once into a library that each of its
  runs loads, which saves about 2 of the 4 CPU-seconds of a short top-level run.
* Verilator compiles the code that runs once at -O0 (409 CPU-seconds of the
  full top's build at -O1, 44 at -O0). A build whose rows take under a tenth
  of its compile time is compiled at -O0 throughout (the coverage build of
  unit-cmd from 242 to 119 CPU-seconds).
* The testbenches run their register accesses in class methods, which
  Verilator does not copy into every call site (the coverage build of
  unit-cmd took 58 CPU-seconds instead of 109).
* The expander test model reduces without dividing (unit-expand from 136 to
  94 CPU-seconds).
* The fault seeds in CI are the cheapest that draw each fault kind. The full
  build's seeds 100, 111 and 134 (483 CPU-seconds) went to ``make
  test-release`` and the reduced build's seeds 103 and 123 (156) came in.
* The scratchpad checker compares whole rows outside its properties, which no
  longer sample rows of every port on every cycle (the full build's depthwise
  layer from 68 to 41 CPU-seconds).
* The sequencer checker works out its hazard flags only after its model
  changes (the reduced build's depthwise layer from 42 to 38 CPU-seconds).
* ``make mutants`` takes the pass of each catching test in ``make test`` on
  the same tree instead of running it once more, which saves unit-expand's
  79 CPU-seconds.
* The runner's record of CPU time per row (``dv/test_times.txt``) holds
  every row, so the longest start first and no long row is left to the end.
* ``make coverage`` is run when a change is closed, and its figures are
  recorded with that commit. CI runs the same Verilator rows in ``make
  test`` without the coverage counters: the ten builds and 38 rows took
  895 CPU-seconds that way in the run below (top-vl-all_limbs 97 instead of
  299), where the coverage step had taken about 2,000.
* The streamed rows top-red-stream_in_place, top-red-stream_abort,
  top-red-stream_rd_error and top-red-stream_ws_size run their plans on three
  to five limbs with one special prime, from 530, 157, 150 and 105
  CPU-seconds in the runner's record to 62, 42, 39 and 37.
* The rows top-rotsum, top-red-rotsum, top-conv, top-red-conv,
  top-layer_axi_error, top-mul and top-mul_levels (952 CPU-seconds in the
  record) run in ``make test-release``, because top-rotsum-random, the strict
  rows and the reduced build's rows run their tests in CI.

The runner's limit for one run is 1,500 CPU-seconds, not wall-clock
seconds, with a wall-clock limit of four times that behind it. A loaded
machine stretched unit-expand to 737 s of wall time for 241 CPU-seconds,
which a 900 s wall-clock limit nearly cut off. The longest row is now
``top-spill_special``, which took 573 CPU-seconds in a CI run of commit
054cebb and 809 in an earlier run of the same commit on a busier machine. The limit was 900
CPU-seconds until then, and it was raised so that a slower or busier
machine does not end that row.

The run of commit d2ab361, whose RTL and tests are those of the stop of the
expander's walks, passed in 68 minutes on a fresh clone with an empty home
folder, pinned to two cores (``taskset -c 0,1``), while the layouts, the
long streamed runs, the accuracy layer and ``make gate`` of the same RTL were
pinned to other cores. Its ``make test`` ran 208 rows from 48 builds, 2 of
them known failures, in 619 CPU-seconds of builds and 6,196 of runs, and
``make mutants`` the 94 rows (84 killed, 8 proved equivalent, 2 waived).
M04 was still listed as equivalent there and was counted as killed. The
later commits change the plan's unit test (with the same logs), the list of
equivalent mutants and the documents. A second run, on commit 1384b1b with
those changes, passed in 61 minutes on the same two cores with the machine
otherwise idle (``make test`` 3,148 s, ``make mutants`` 421 s with M04 run
and killed, 84 killed, 8 equivalent and 2 waived). That is within the 90
minutes that the project allows, and the second run within the 70-minute
aim. The machine was not the one of
the earlier runs, and the same rows took less than half the CPU time there
(top-spill_special 256 CPU-seconds against 576 in the runner's record,
unit-expand 70 against 168). The run of commit 873b8d9, the final tree of
the flush rules, took 107 minutes on the earlier machine, with 9,924
CPU-seconds of runs in ``make test``. An earlier run of commit c2a868f took
114 minutes, 16 of them in ``make mutants``, where the mutant M52 ran the
streamed expander test for 517 CPU-seconds until its hang bound. That bound
is now 4,000,000 cycles instead of 200,000,000, and M52 is killed in 23.

.. list-table:: ``.ci/run`` on commit d2ab361, two cores
   :header-rows: 1

   * - Step
     - Wall time
     - CPU-seconds
   * - ``make lint``
     - 13 s
     - 17
   * - ``make test``
     - 3,488 s
     - 6,952
   * - ``make elab``
     - 2 s
     - 2
   * - ``make formal``
     - 89 s
     - 168
   * - ``make mutants``
     - 470 s
     - 937
   * - Whole run
     - 4,078 s
     - 8,076 in the steps

The register port's reset change was closed without a complete run on two
cores. Its run of commit 7dc7f58 shared the machine with the closure's
other long jobs, which were not pinned away from its two cores. ``make
lint`` took 22 s, and ``make test`` 6,030 s of wall time and 11,974
CPU-seconds for 196 rows from 46 builds, 2 of them known failures, with one
failure (top-red-stop_pairs, whose sweep was then widened). The run stopped
there. The known issues give what this leaves open.

The last complete run before that is that of commit f3d17c3, whose RTL and tests
are those of the final change. It passed in 62 minutes on a fresh clone with
an empty home folder, pinned to two cores (``taskset -c 0,1``) while the
accuracy layer, the long streamed runs, the layouts, the gate-level runs and
the mutant proofs of the same RTL kept the other six cores busy. Its ``make
test`` ran 191 rows from 44 builds, 2 of them known failures, and ``make
mutants`` the 80 rows (70 killed, 9 proved equivalent, 1 waived). Against
the run of commit 6e66f77 below, ``make test`` took 6,052 CPU-seconds where
that run took 5,094. The random test's fault seeds now draw MUL jobs, and the
streamed abort row waits for a read burst in flight. The other six cores
were busier this time, and how much of the difference that load makes was
not measured.

.. list-table:: ``.ci/run`` on commit f3d17c3, two cores
   :header-rows: 1

   * - Step
     - Wall time
     - CPU-seconds
   * - ``make lint``
     - 13 s
     - 18
   * - ``make test``
     - 3,031 s
     - 6,052
   * - ``make elab``
     - 2 s
     - 2
   * - ``make formal``
     - 70 s
     - 125
   * - ``make mutants``
     - 592 s
     - 1,181
   * - Whole run
     - 3,724 s
     - 7,393

.. list-table:: ``.ci/run`` on commit 6e66f77, two cores
   :header-rows: 1

   * - Step
     - Wall time
     - CPU-seconds
   * - ``make lint``
     - 22 s
     - 15
   * - ``make test``
     - 2,590 s
     - 5,094
   * - ``make elab``
     - 1 s
     - 1
   * - ``make formal``
     - 45 s
     - 87
   * - ``make mutants``
     - 501 s
     - 969
   * - Whole run
     - 3,180 s
     - 6,166 in the five steps

The run passed in 53 minutes on a fresh clone with an empty home folder,
pinned to two cores of the 8-core build machine (``taskset -c 0,1``) while
other jobs ran on the other cores. Its ``make test`` ran 191 rows from 44
builds, 2 of them known failures. The same run of commit 3ab0664, before
these cuts, took 104 minutes and 12,310 CPU-seconds, of which ``make
coverage`` took 17 minutes. Part of that difference is the machine's load,
which was not the same in the two runs (``make mutants`` ran the same
mutants in 15 minutes then and 8 now).
