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

The rows hold for the current RTL (commit 503310e). snk_dma, snk_spad_bank
and snk_spad_xbar were synthesized from it. The other rows were synthesized
from the RTL of commit 85c30ef (snk_spad_port and snk_spad_arb from ee6722a),
and synthesis at commit 503310e gives the same netlists, byte for byte.
The crossbar part's timing step had not finished when these figures were
written. It reads the bank's timing model, whose writing took over half an
hour for the bank that now holds the write-data select.

.. list-table:: Full build, pre-layout (ps)
   :header-rows: 1

   * - Unit
     - Commit
     - Cells
     - Macros
     - Setup WC, estimate
     - Setup WC, STA
     - Hold WC, STA
     - Setup BC, STA
     - Hold BC, STA
     - CPU time (s)
     - Peak memory (MB)
   * - snk_cmd
     - 85c30ef
     - 40,985
     - 0
     - 2
     - 211.9
     - -34.7
     - 663.8
     - -33.6
     - 10
     - 277
   * - snk_seq
     - 85c30ef
     - 329,928
     - 16
     - 20
     - 135.9
     - -80.0
     - 832.9
     - -80.0
     - 170
     - 1,756
   * - snk_dma
     - 503310e
     - 142,832
     - 0
     - 26
     - 234.8
     - -19.3
     - 693.4
     - -27.7
     - 67
     - 762
   * - snk_spad_bank
     - 503310e
     - 21,202
     - 20
     - 220
     - 347.6
     - -27.1
     - 926.1
     - -39.6
     - 9.7
     - 270
   * - snk_spad_port
     - ee6722a
     - 14,525
     - 0
     - 159
     - 346.8
     - -27.0
     - 828.2
     - -30.7
     - 2.7
     - 138
   * - snk_spad_arb
     - ee6722a
     - 2,459
     - 0
     - 8
     - 163.4
     - -26.7
     - 512.5
     - -30.5
     - 3.8
     - 83
   * - snk_spad_xbar
     - 503310e
     - 672,831
     - 0
     - 43
     - not run
     - not run
     - not run
     - not run
     - 709
     - 7,014
   * - snk_ntt
     - 85c30ef
     - 657,136
     - 168
     - 79
     - -2,578.2
     - -19.8
     - 64.4
     - -42.4
     - 368
     - 3,402
   * - snk_lanes
     - 85c30ef
     - 592,837
     - 168
     - 31
     - -2,772.0
     - -19.3
     - 177.2
     - -39.6
     - 316
     - 2,965
   * - snk_auto
     - 85c30ef
     - 77,129
     - 0
     - 534
     - 815.1
     - -46.0
     - 827.2
     - -39.2
     - 39
     - 521
   * - snk_bconv
     - 85c30ef
     - 568,811
     - 168
     - 17
     - -2,818.2
     - -19.3
     - 149.4
     - -47.0
     - 320
     - 2,695
   * - snk_pwr
     - 85c30ef
     - 490
     - 0
     - 504
     - 635.1
     - -38.2
     - 732.3
     - -35.2
     - 0.4
     - 80

Every unit and part that finished synthesis meets 450 MHz at the slow corner
by the estimate. The crossbar part has no figures on this RTL, as the next
section explains. The NTT unit, the lanes and the converter came out cell for
cell as at their last RTL changes (commits 7f1ee2b and a526101), with the same
figures. The sequencer has grown from 139,145 cells at commit e65341b to
329,928, because the dispatcher's queues are now 32 deep. The margins of the
datapath units are small because synthesis trades any spare time for area, and
it reports that a build for speed would leave some 600 ps in each of them.
Earlier, at commit e65341b, the NTT unit missed by 163 ps, the lanes by 245 ps
and the converter by 186 ps. The multiplier's final subtractions and the
converter's p - t sum have since been split at bit 18, so that no carry chain
after the quotient estimate is longer than about 20 bits, and the NTT unit
registers its decoded pass and rebalances the butterfly stages.

The latest paths of the three large datapath units start at a register whose
value every lane shares (a mode bit of the butterflies, mu, or the converter's
table coefficient). Synthesis merges the per-lane copies of such a register
into one, so the path crosses a buffer tree to all 64 lanes (32 butterflies in
the NTT unit) before it enters a multiplier.

.. list-table::
   :header-rows: 1

   * - Unit
     - Latest path
     - Estimate (ps)
   * - snk_ntt
     - ``g_butterfly[0].u_butterfly.u_lane_mul.side_pipe[7][1]`` to
       ``g_butterfly[11].u_butterfly.u_base_mul.s1_lo[53]``
     - 79
   * - snk_lanes
     - ``u_datapath.g_lane[0].g_lead.u_modmul.s2_mu[3]`` to
       ``u_datapath.g_lane[36].g_follow.u_modmul.s3_lo[55]``
     - 31
   * - snk_bconv
     - ``x2_coeff[2]`` to ``g_lane[23].g_follow.u_modmul.s1_lo[53]``
     - 17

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
register. In the first, the arbiter picks the requests that go this cycle, and
the launch registers beside it take each granted request's targets, addresses
and write data. In the second, the launch registers drive the 64 banks, and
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
     - Launch register to a corner half-bank's access register
   * - Clock to output and the logic before the first part's port
       (head valid, ready register, launch register)
     - 171
     - 83
     - 90
   * - Wire
     - 0
     - 900
     - 900
   * - Arbiter, worst input to ``grant`` (speed build)
     - 530
     - 511
     -
   * - Buffers from ``grant`` to the launch registers' enables
     - 120
     - 120
     -
   * - Slot select, worst input to an access register, write data
       included (speed build)
     -
     -
     - 462
   * - Setup and clock uncertainty
     - 80
     - 80
     - 80
   * - Total, against a period of 2,222
     - 901
     - 1,694
     - 1,532

All figures but three are measured. The wires are the estimate above.
Each write port's grant enables about 2,340 launch flops (2,304 bits of data
and 32 of targets and addresses), which synthesis leaves to the layout's
buffering. Four levels of buffers at about 30 ps each give the 120 ps. The
launch register's 90 ps is a DFFHQNx1 driving the first repeater.

All three segments fit. The longest, a corner bank's ready, leaves about 530
ps for placement and for the branches of the broadcast to 128 half-banks. The
bank's sleep input still comes from the power controller in the same cycle,
but it ends at the bank's ready and sleep registers, so it takes one wire and
no arbiter.

The table has no segment for the pop of a port queue, which the grant also
drives, into the 2,304-bit entries of a write port's two-entry queue. On the
reduced layout of the current RTL that path, from a bank's ready register,
misses the period by 661.2 ps (see Layout of the reduced build), so at the
full size it needs a register stage or a placement of its own as well.

The write data takes the third segment too. The launch registers of the four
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
short of hold at BC once the detailed routes were extracted.

Every row but the first snk_spad row holds for the current RTL (commit
503310e). The snk_ntt and
snk_bconv rows were laid out from the RTL of commit 85c30ef, the snk_cmd,
snk_lanes, snk_auto and snk_pwr rows from that of commit ee6722a, and the
sequencer's two halves from 85c30ef. None of these units' sources changed
after those commits, and synthesis of each at commit 503310e gives a
netlist identical to the one laid out, byte for byte. The snk_dma row was
laid out from commit 0bb1213, after the mover's flush fix. The first snk_spad
row is the scratchpad of commit ee6722a, with the write data ORed in the
middle of the crossbar, and the second is the current RTL of commit 503310e,
with the write-data select in each bank. The second misses, as below.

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
     - 40,998
     - 139,216
     - 111.4
     - 102.9
     - 695.8
     - 33.8
     - 0
     - 0
     - proved
   * - snk_seq_expand
     - 50,261
     - 155,030
     - 46.8
     - 82.4
     - 690.8
     - 28.8
     - 0
     - 0
     - proved from reset
   * - snk_seq_dispatch
     - 258,827
     - 887,992
     - 314.6
     - 91.5
     - 594.7
     - 24.4
     - 0
     - 0
     - proved from reset
   * - snk_dma
     - 87,510
     - 295,952
     - 201.7
     - 93.0
     - 591.3
     - 30.5
     - 0
     - 0
     - proved, two clocks
   * - snk_spad
     - 77,131
     - 2,261,067
     - 56.9
     - 57.9
     - 343.8
     - 6.8
     - 0
     - 0
     - proved
   * - snk_spad (current RTL)
     - not recorded
     - 2,257,538
     - -661.2
     - 26.6
     - 111.9
     - -1.1
     - 0
     - 0
     - proved
   * - snk_ntt
     - 112,335
     - 349,576
     - 128.7
     - 59.6
     - 715.9
     - 27.7
     - 0
     - 0
     - proved
   * - snk_lanes
     - 78,375
     - 251,814
     - 131.6
     - 94.6
     - 755.9
     - 27.6
     - 0
     - 0
     - proved
   * - snk_auto
     - 4,449
     - 16,628
     - 675.0
     - 101.7
     - 761.3
     - 38.6
     - 0
     - 0
     - proved
   * - snk_bconv
     - 92,330
     - 292,841
     - 49.2
     - 71.5
     - 703.1
     - 24.0
     - 0
     - 0
     - proved
   * - snk_pwr
     - 98
     - 416
     - 548.8
     - 96.0
     - 709.8
     - 40.8
     - 0
     - 0
     - proved

The instance count holds the hold buffers, the clock tree and the fill and tap
cells. Every unit reached GDS with every net routed and no
violation in the router's DRC report.

The runs below were made on the shared 8-core build machine beside other
jobs, one layout at a time with three cores (``PNR_CORES=3``) and a proof with
three threads. The power controller and the automorphism unit had one core
each and ran beside the converter's proof. The Makefile writes these figures
to ``time.txt`` and ``eq_time.txt`` in the unit's layout folder. CPU time is
user and system time together, and memory is the peak resident size of the
largest single process.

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
     - ee6722a
     - 197
     - 310
     - 1.0
     - 53
     - 40
     - 0.9
   * - snk_dma
     - 0bb1213
     - 990
     - not recorded
     - not recorded
     - 51
     - not recorded
     - not recorded
   * - snk_spad
     - ee6722a
     - 2,931
     - 3,018
     - 6.3
     - 106
     - 245
     - 2.3
   * - snk_lanes
     - ee6722a
     - 670
     - 737
     - 1.8
     - 63
     - 118
     - 1.7
   * - snk_ntt
     - 85c30ef
     - 1,389
     - 900
     - 2.3
     - 549
     - 291
     - 2.4
   * - snk_bconv
     - 85c30ef
     - 1,074
     - 834
     - 2.0
     - 328
     - 142
     - 1.8
   * - snk_auto
     - ee6722a
     - 219
     - 77
     - 0.4
     - 8
     - 6
     - 0.2
   * - snk_pwr
     - ee6722a
     - 204
     - 54
     - 0.4
     - 10
     - 3
     - 0.1

The scratchpad is the largest layout. Its core is about 1.1 mm2 around 128
macros, and its netlist has 77,131 cells (50,897 on the RTL of commit
5cd47ae). Hold repair inserts 22,560 buffers at clock tree synthesis and 1,493
more after global routing. The worst setup path at WC runs from the launch
register (``launch_target[54]``) into ``g_bank[5].u_bank.g_half[1].data_q[128]``,
and the worst hold path at BC from ``g_bank[3].u_bank.g_half[1].data_q[19]``
into a macro of the same half-bank. Hold at BC closes with 6.8 ps, the
smallest margin of the units laid out on the frozen RTL.

On the current RTL the scratchpad misses setup at WC by 661.2 ps and hold
at BC by 1.1 ps, with every net routed, no DRC violation and its routed
netlist proved equal to the RTL. The setup path runs from a bank's ready
register (``g_bank[6].u_bank.ready_q``) through the arbiter to the pop of a
write port's queue (``g_port[6].u_port.entry_data[254]``), 2,692 ps from the
register's clock to the data pin. The pop enables the 2,304-bit entries of
the port's two-entry queue. The same path closed with 56.9 ps to spare on
the RTL of commit ee6722a, where the four write ports' rows were ORed in the
middle and did not have to reach every bank, so the miss comes from where the
placer now puts the port queues against the banks. The hold path runs from a
half-bank's data register to a macro's write-data pin in the same bank. The
layout took about 62 minutes of wall time beside other jobs, and the proof 8
minutes. The fix, a register between the grant and the queue's pop or a
placement that keeps the port queues beside the arbiter, has not been made.

On the RTL of commit 693b3c3 the NTT unit missed setup at WC by 5.5 ps, on
the path from ``op_log_n[2]`` to the output ``spad_rd.req_row_b[15]``. On the
frozen RTL it closes with 128.7 ps and no change to the request port. Its
worst setup path now lies inside a butterfly's multiplier, from
``g_butterfly[0].u_butterfly.u_lane_mul.s1_hi[0]`` to ``s2_x[71]``.

The sequencer is laid out and proved as its two halves, snk_seq_expand and
snk_seq_dispatch, each as a unit of its own from the same ``syn/config.mk``
and SDC, because the proof of the whole sequencer gave no answer within
budgets of 24, 45 and 19 minutes, the last two while it was still reading the
two designs. The expander synthesizes to 50,261 cells with 8,966 registers and
the dispatcher to 258,827 cells with 67,109 registers. snk_seq adds no logic
between them. Its RTL instantiates the two and joins them through
``snk_seq_if``, which holds signals and modports alone. ``make pnr``
checks this on a netlist too. It synthesizes snk_seq with both halves as black
boxes and fails unless the netlist holds the two instances and nothing else,
with no cell and no assignment (``$(BUILD)/syn/reduced/snk_seq_wiring``). At
commit 85c30ef it holds the two instances and the 487 nets between them.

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
   * - ``prime_we``, expander to dispatcher (worst)
     - 585.3
     -
     - 439.8
     - 186.3
   * - ``flush`` to ``uop_ready``, expander to dispatcher and back
     - 585.3
     - 494.2
     - 1,118.0
     - 519.9

The worst path to the expander's ``prime_we`` starts at the context read
port (``rd.rsp_valid``), an input of snk_seq, so its sum keeps the SDC's budget
at that port, as a layout of the whole unit would. The join covers the
457 bits with a timed path and the path back through the dispatcher, 458 sums
in all. The other 30 bits are bits of ``uop`` tied to constants.

The sequencer's two rows were laid out on the RTL and constraints of commit
85c30ef with ``PNR_CORES=2``. The sequencer's sources are unchanged at the
freeze commit (``rtl-freeze``), which changed only the scratchpad. The run
times below were taken on the shared build machine under a load of up to 46,
so they say little about the tools' speed. The proof times are the
equivalence check alone.

.. list-table:: Run times of the sequencer's halves
   :header-rows: 1

   * - Step
     - Wall time
     - CPU time
     - Peak memory
   * - Layout and checks of snk_seq_dispatch
     - 53 min
     - 2,129 s
     - 5.4 GB
   * - Proof of snk_seq_dispatch after routing
     - 33 min
     - 1,751 s
     - 7.2 GB
   * - Layout and checks of snk_seq_expand
     - 6.5 min
     - 389 s
     - 1.1 GB
   * - Proof of snk_seq_expand after routing
     - 3.0 min
     - 168 s
     - 1.6 GB

The dispatcher grows from 258,827 cells to 887,992 instances. The resizer
inserted 222,684 hold buffers, nearly all in the repairs after clock tree
synthesis, and the clock tree and the fill and tap cells make up the rest.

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
in the RTL row. Its timing moves by a few cycles, because the ring holds
fewer entries behind it. On the RTL of the freeze commit its record counts
580,797 cycles alone and 580,789 with the other two behind it.

In the two top-level runs the top level, its clock gates and the QREQn
synchronizer stay RTL, and the macros take the models in
``dv/gate/fakeram7_models.sv``, which give read data only in the cycle after
a read, as the RAM wrapper's own model does. ``dv/gate/wrap_netlist.py`` puts
each netlist behind its unit's RTL header, so the interfaces of the top level
connect unchanged. The wrapper fails the run if a control output is unknown
at any clock edge after the unit's first edge out of reset. A control output
is one whose name ends in valid, ready, flush, busy, abort, running, irq,
qaccept_n, qdeny, qactive, clk_en, sleep, awake, work, live, wanted, active
or quiescent. Payload such as addresses, data, tags and error codes is not
checked, because it is only read with its valid.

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
lists them for the runs at the freeze commit. Note that ``qaccept_n`` is
active low.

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
     - qdeny, pwr.clk_en, pwr.quiescent
     - pwr.quiescent
     - qdeny, pwr.quiescent

Results
~~~~~~~

The runs below took the nine netlists synthesized from the current RTL, at
commit 503310e, where ``make gate`` ran whole beside the scratchpad's layout.
CPU time is user and system time together, and memory is the simulator's
peak resident size. The figures of ``make gate-xstart`` are sums over its
nine runs, and its peak is the largest of them (the sequencer).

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
     - 58 s
     - 45 s
     - 0.56 GB
   * - ``make gate-top-regs``
     - passed
     - 15 s
     - 17 s
     - 1.13 GB
   * - ``make gate-top-rotsum``
     - passed, both outputs equal to the model, record after 580,797 cycles
       at 1,163,995 ns as in the RTL run of the same job
     - 28 min
     - 29 min
     - 1.74 GB

The same target passed at commit 2d9a8e4 on the RTL of commit ee6722a (30
minutes), before the mover's flush fix and the scratchpad's write-data
select. On the RTL of commit 85c30ef the one-job rotation sum passed in 59
minutes of wall time on a loaded machine, with its record after 577,334
cycles as in the RTL row.

Continuous integration
----------------------

CI runs ``.ci/run`` on a fresh clone: ``make lint``, ``make test`` with the
simulator's rows, ``make elab``, ``make coverage`` with every Verilator row
of ``dv/tests.txt``, ``make formal`` and ``make mutants``. It must pass within
120 minutes on a machine with two cores, and the script prints the wall and
CPU time of each step, so every CI log shows where the time went.

On two cores the wall time is about half the CPU time, because the test
runner, the coverage run, the proofs and the mutants each keep every core
busy. We therefore cut the CPU time, in this order:

* Each simulator run gets one thread. The simulator starts a thread per
  core in every run, and with one run per core those threads only contend
  (104 CPU-seconds on one thread and 140 on eight for the reduced build's
  strided layer).
* The test runner counts the cores of its own CPU set, so a run pinned to
  two cores starts two jobs and not one per core of the machine.
* The model's self-checks run once in ``make test-model`` instead of twice.
* The unit builds whose rows run for a second are compiled at -O0 for
  coverage, which halves them (unit-cmd from 242 to 119 CPU-seconds).
* 27 rows that repeat a CI row's test on another seed or in the other
  simulator moved to ``make test-release``. Without them the coverage data
  has the same totals and cover points. The test documentation lists them.

The runner's limit for one run is 900 CPU-seconds, not wall-clock seconds,
with a wall-clock limit of four times that behind it. A loaded machine
stretched unit-expand to 737 s of wall time for 241 CPU-seconds, which the
old 900 s wall-clock limit nearly cut off.

The table compares the last CI run before these changes (commit 85a686d,
eight cores, loaded by synthesis, layout and gate-level runs) with the
measurements on two cores.

.. list-table::
   :header-rows: 1
   :widths: 20 30 30 20

   * - Step
     - CPU-seconds before (8 cores)
     - CPU-seconds after (2 cores)
     - Wall time on 2 cores
   * - ``make lint``
     - 23 (Verilator's own report)
     - 25
     - 26 s
   * - ``make test``
     - 7,902 in the runner's builds and rows, and the model checks
     - 5,064, of which 4,866 in the runner's builds and rows
     - 2,951 s
   * - ``make elab``
     - not recorded
     - 3
     - 4 s
   * - ``make coverage``
     - 5,328
     - 2,596
     - 1,495 s
   * - ``make formal``
     - not recorded (about 3 minutes of wall time at -j8)
     - not finished when this was written
     - not finished
   * - ``make mutants``
     - not recorded (465 s of wall time at 8 jobs)
     - not finished when this was written
     - not finished
   * - Whole run
     - 3,331 s of wall time on eight cores
     - not finished when this was written
     - not finished

All runs on two cores were pinned to two cores of the 8-core build machine
while other jobs loaded it with 8 to 30 runnable processes, so their wall
times are longer than on a quiet 2-core machine. ``make coverage`` ran on
its own on commit a89618f, and the other steps in one run of ``.ci/run``
on a fresh clone of the same commit, where all 90 simulator rows of ``make
test`` passed while the machine's load stood at 12 to 42. Formal, mutants
and the whole run had not finished when this was written.
