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
macros.

Synthesis of the full build
---------------------------

``make synth`` synthesizes every unit of the full build (64 lanes, 64 banks,
2^16, 32 limbs) with the macros and times the netlist in OpenSTA at WC and BC.
The slacks are taken with an ideal clock and no wires. Hold is negative at
that stage on paths from the inputs, whose minimum delay of 20 ps is below the
flops' hold time plus the 50 ps uncertainty, and the layout repairs it.

Each unit is measured by its own target in ``make synth``
(``$(BUILD)/syn/full/<unit>/timing.txt``) with the macro branch of the RAM
wrapper, and the table names the commit whose RTL was measured. The estimate
is the synthesis tool's own figure for the slow corner after layout, with
wires, a clock tree and buffers on wide nets. The STA columns take the netlist
as written, so a wide RAM enable that still waits for its buffers (in the
lanes, the converter and the NTT unit) shows a miss of several nanoseconds
there that is not a logic depth.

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
   * - snk_cmd
     - e65341b
     - 40,651
     - 0
     - 1
     - 229.7
     - -34.7
     - 642.1
     - -33.6
   * - snk_seq
     - e65341b
     - 139,145
     - 16
     - 12
     - 86.7
     - -80.0
     - 819.5
     - -80.0
   * - snk_dma
     - e65341b
     - 143,618
     - 0
     - 11
     - 163.0
     - -19.3
     - 661.7
     - -27.7
   * - snk_spad_bank
     - 35b8c00
     - 21,194
     - 20
     - 173
     - 364.3
     - -27.1
     - 836.0
     - -39.6
   * - snk_spad_port
     - 35b8c00
     - 14,524
     - 0
     - 163
     - 348.7
     - -27.0
     - 828.2
     - -30.7
   * - snk_spad_arb
     - 35b8c00
     - 2,459
     - 0
     - 8
     - 163.4
     - -26.7
     - 512.5
     - -30.5
   * - snk_spad_xbar
     - 35b8c00
     - 646,512
     - 0
     - 10
     - not run
     - not run
     - not run
     - not run
   * - snk_ntt
     - 7f1ee2b
     - 657,136
     - 168
     - 79
     - -2,578.2
     - -19.8
     - 64.4
     - -42.4
   * - snk_lanes
     - a526101
     - 592,837
     - 168
     - 31
     - -2,772.0
     - -19.3
     - 177.2
     - -39.6
   * - snk_auto
     - e65341b
     - 77,129
     - 0
     - 534
     - 815.1
     - -46.0
     - 827.2
     - -39.2
   * - snk_bconv
     - a526101
     - 568,811
     - 168
     - 17
     - -2,818.2
     - -19.3
     - 149.4
     - -47.0
   * - snk_pwr
     - e65341b
     - 490
     - 0
     - 504
     - 635.1
     - -38.2
     - 732.3
     - -35.2

Every unit that was synthesized meets 450 MHz at the slow corner by the
estimate. At commit e65341b the NTT unit missed by 163 ps, the lanes by 245 ps
and the converter by 186 ps. Since then the multiplier's final subtractions
and the converter's p - t sum are split at bit 18, so that no carry chain after
the quotient estimate is longer than about 20 bits, and the NTT unit registers
its decoded pass and rebalances the butterfly stages. The margins are small
because synthesis trades any spare time for area, and it reports that a build
for speed would leave some 600 ps in each of these units.

The latest paths now start at a register whose value every lane shares (a
mode bit of the butterflies, mu, or the converter's table coefficient).
Synthesis merges the per-lane copies of such a register into one, so the path
crosses a buffer tree to all 64 lanes (32 butterflies in the NTT unit) before
it enters a multiplier.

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
     - CPU time
     - Peak memory
   * - snk_spad_bank
     - ``snk_spad_bank``
     - Bank 63 with its two half-bank arrays of 10 macros each, its slot
       select and its access and read-data registers
     - 7 s
     - 307 MB
   * - snk_spad_port
     - ``snk_spad_port``
     - The queue of one write port (port 4), the widest of the eight
     - 4 s
     - 138 MB
   * - snk_spad_arb
     - ``snk_spad_arb``
     - The arbiter
     - 4 s
     - 85 MB
   * - snk_spad_xbar
     - ``snk_spad``
     - The eight port queues, the arbiter and the return path, with every
       bank a black box
     - 563 s
     - 7,179 MB

The 64 banks differ only in their index, so one bank stands for all of them.
The CPU times and peak memory are synthesis alone, as the synthesis log gives
them. Nearly all of the crossbar row is the return multiplexer. Its first run
was ended by the machine running out of memory, and the second wrote its
netlist after about 38 minutes on the shared machine. Before any repair, with
wires by fan-out alone, synthesis's own timer gives it a worst setup slack of
-352.6 ps. Its STA columns were not run for lack of time. Note that synthesis
writes the 64 banks as black boxes with their parameters, which a timer may
refuse.

The bank row's STA figures were written by its timing step, which then
stopped with an error because its script was edited while it ran. The figures
come before that point in the script, and the step has not been run again.

Two kinds of path crossed between the banks and the rest in the RTL that
these parts were built from.

* The grant path starts at the head registers of a port queue
  (``entry_valid``, ``entry_wait`` and ``entry_target`` in ``snk_spad_port``),
  runs through the arbiter to ``grant``, and ends at the access registers of
  every half-bank (``access_q``, ``write_q``, ``addr_q`` and ``data_q`` in
  ``snk_spad_bank``) through the bank's slot select. The arbiter also takes
  ``bank_ready`` from every bank. It is combinational from the bank's
  ``sleep_q`` and from the ``asleep`` register of the RAM wrapper, so a bank's
  ready travels to the arbiter and the grant travels back in the same cycle.
* The return path starts at a half-bank's read-data register and ends at the
  port response register ``rsp_data`` in ``snk_spad``, through the 128-way
  return multiplexer.

Each part alone gets the SDC's budget, 30% of the period outside every port.
The arbiter alone therefore has 40% between its inputs and ``grant``, and the
bank has 70% from ``grant`` to its access registers. In the crossbar row
synthesis takes a black box's inputs as due at 60% of the period and its
outputs as valid from 40%, so there the crossbar has 60% to bring the grant to
the bank pins. None of these splits adds up for the grant path, which is
combinational through both sides. The default builds also trade any time
beyond their share for area, so to judge the joined path we take the least
delay of each end from builds for speed (``make synth-spad-join``), and add
the wire between them.

The wire is estimated on a full-size floorplan. A fakeram7_256x256 macro is
33.25 um by 84.0 um, or 37.25 um by 88.0 um with its 2 um halo. The
scratchpad has 64 banks of two half-banks of 10 macros each, 1,280 macros
that take 4.20 mm2 with their halos. With the macros at 70% of the core and
the rest left for the bank logic, the crossbar and their routes, the core is
about 6.0 mm2, a square of 2.45 mm. With the port queues and the arbiter in
the middle, the access registers of a corner half-bank are about 2.2 mm away
(Manhattan distance to the macros' pin edge).

For the wire delay we take M6 and M7, the upper routing layers of the
reference flow, at 12.2 ohm/um and 0.162 fF/um (the mean of the two layers in
the platform's RC settings), with BUFx12f repeaters at the slow corner. From
its NLDM table the repeater has about 21 ps of intrinsic delay, 0.556 kohm of
drive resistance and 2.18 fF of input capacitance. The best spacing is then
sqrt(2 x (21 + 0.556 x 2.18) / (0.0122 x 0.162)) = 150 um, and the delay per
length is 2 x 22.3 / 150 + 0.556 x 0.162 + 0.0122 x 2.18 = 0.41 ps/um. The
2.2 mm to a corner cost about 900 ps each way, before the branches of a
broadcast to 128 half-banks.

.. list-table:: Grant path of the full scratchpad at WC (ps)
   :header-rows: 1

   * - Segment
     - From the port queue
     - With a corner bank's ready
   * - Register clock to output (DFFHQNx1, about 3 fF)
     - 90
     - 90
   * - Head valid from the wait counts, or the bank's ready
     - 40
     - 47
   * - Wire from a corner bank to the arbiter
     - 0
     - 900
   * - Arbiter, worst input to ``grant`` (speed build)
     - 576
     - 576
   * - Wire from the arbiter to a corner half-bank
     - 900
     - 900
   * - Slot select, worst input to an access register (speed build)
     - 569
     - 569
   * - Setup and clock uncertainty
     - 61
     - 61
   * - Total, against a period of 2,222
     - 2,236
     - 3,143

The crossbar row points the same way. Its latest path by the synthesis
estimate runs from ``g_bank[60].u_bank/ready`` to ``g_bank[0].u_bank/grant[5]``,
the round trip of ready, and meets the clock by 10 ps with the black boxes'
guessed times alone, which leave the arbiter 20% of the period and no wire.

So the grant path, combinational from the port queue to the access register,
could not meet 450 MHz at the full size. From a port queue to the farthest
half-bank it came out 14 ps over the period with no margin for placement, and
with a corner bank's ready in the same cycle it was about 920 ps over.

The RTL now registers both ends near the arbiter and the banks. A launch
register beside the arbiter holds each grant with its targets, addresses and
write data, and each bank gives the arbiter a registered ready. The grant
path is then split into three segments, each from a flop to a flop. The
figures below are the segments of the table above, added up again. They are
estimates from the earlier speed builds, and stand until
``make synth-spad-join`` is run again on the current RTL.

.. list-table:: Grant path in segments at WC (ps)
   :header-rows: 1

   * - Segment
     - Made of
     - Total
   * - Port queue to launch register
     - 90 clock to output, 40 head valid, 576 arbiter, 61 setup
     - 767
   * - Launch register to a corner half-bank's access register
     - 90 clock to output, 900 wire, 569 slot select, 61 setup
     - 1,620
   * - A corner bank's ready to the launch register
     - 90 clock to output, 900 wire, 576 arbiter, 61 setup
     - 1,627

The longest leaves about 600 ps of the 2,222 ps period for placement and for
the branches of the broadcast. The write data leaves the launch register
through the write crossbar, an OR of at most four writers per half-bank,
before the same 900 ps of wire, so it is shorter than the slot select path.
The bank's sleep input still comes from the power controller in the same
cycle, but it now ends at the bank's ready and sleep registers, as the old
``sleep_q`` did.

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

The snk_ntt and snk_bconv rows were laid out from the RTL of commit 85c30ef,
and the snk_cmd, snk_dma, snk_spad, snk_lanes, snk_auto and snk_pwr rows from
that of commit ee6722a, the RTL freeze. Only the scratchpad's sources differ
between the two commits, so each of these rows holds for the frozen RTL. The
snk_seq row was recorded in commit c3e6666 from the RTL of that time, with the
port delays counted from the clock port and a hold margin of 10 ps.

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
   * - snk_seq
     - 114,014
     - 359,491
     - 52.7
     - 11.3
     - 829.6
     - 5.8
     - 0
     - 0
     - no answer in 24 minutes
   * - snk_dma
     - 87,367
     - 293,041
     - 183.1
     - 95.9
     - 593.7
     - 33.7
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
     - ee6722a
     - 392
     - 711
     - 2.0
     - 58
     - 106
     - 1.8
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

On the RTL of commit 693b3c3 the NTT unit missed setup at WC by 5.5 ps, on
the path from ``op_log_n[2]`` to the output ``spad_rd.req_row_b[15]``. On the
frozen RTL it closes with 128.7 ps and no change to the request port. Its
worst setup path now lies inside a butterfly's multiplier, from
``g_butterfly[0].u_butterfly.u_lane_mul.s1_hi[0]`` to ``s2_x[71]``.

The equivalence check of the sequencer gave no answer within its 24-minute
budget. It found no partner for 4,356 registers and asked for the reset to be
named in the job (``rst_n`` at 0), which synthesis took as the reset when it
chose new state codes. The job for the sequencer now starts both designs from
two cycles of reset (``UNIT_RESET_snk_seq`` in the Makefile), so the claim is
equivalence from reset for that unit alone. The other units keep the claim
without a reset.

The method is tried first on the netlist before layout
(``$(BUILD)/syn/reduced/<unit>/equivalent``), which takes the same job. On
the RTL of commit 35b8c00 the reduced sequencer is 277,494 cells with 69,449
registers, since the dispatcher's queues are now 32 deep. With the reset
named, its check still gave no answer within 45 minutes. On the loaded build
machine it got 422 s of CPU time in that while, peaked at 5.5 GB, and ran out
of time while still reading the two designs, so it compared no point and
found no difference. Whether naming the reset is enough is therefore still
open. The sequencer's halves can also be checked as tops of their own
(``make equivalent-seq-parts``), but the dispatcher alone holds 258,726 of
the cells and 67,109 of the registers, so the split along the expander and
the dispatcher does not make the job much smaller. The expander alone
(49,883 cells, 8,896 registers) is proved equal to its RTL from reset in 9
minutes (126 s of CPU time, 2.2 GB). The dispatcher alone is proved equal
to its RTL from reset in 25 minutes (884 s of CPU time, 2.1 GB). Its first
attempt ran out of its share of time and memory while reading the designs,
and the check then started again in a leaner way of its own, which is what
decided. These two proofs cover the halves synthesized as tops of their own,
not the sequencer's netlist. The same job on the whole sequencer was started
again after them with a 19-minute budget and again gave no answer. It used
1,681 s of CPU time and 6.4 GB while still reading the designs.

The mover has a second clock port, ``clk_dp``, its gated datapath clock. The
SDC defines it as a clock of the same period when the port exists, and the
equivalence job then lists both clocks with the pulse rule off, so glitches
and crossings between the two are not checked there.

Gate level
----------

``make gate`` runs the reduced build's synthesized netlists in the simulator
with the PDK's cell models and timing checks off. It is a release target and
runs outside CI. It has two parts.

* ``make gate-xstart`` runs the power controller's netlist alone from unknown
  values, with random known inputs, and fails if any output is unknown in
  the 2,000 cycles after a 32-cycle reset.
* ``make gate-top-regs`` runs the top-level register test (row top-red-regs)
  with all nine units' netlists in place of their RTL. The top level, its
  clock gates and the QREQn synchronizer stay RTL, and the macros take the
  models in ``dv/gate/fakeram7_models.sv``, which give read data only in the
  cycle after a read, as the RAM wrapper's own model does.

The rotation sum (row top-red-rotsum) runs the same way as
``make gate-top-rotsum``, outside ``make gate``, because it did not finish in
the time it was given (see the table below).

``dv/gate/wrap_netlist.py`` puts each netlist behind its unit's RTL header, so
the interfaces of the top level connect unchanged. Every netlist starts from
unknown values, and the wrapper fails the run if a control output (a valid,
ready, flush, busy, clock enable, bank sleep or power-state bit) is unknown
at any clock edge after the unit's first edge out of reset. Payload such as
addresses, data and error codes is not checked, because it is only read with
its valid.

The cell models have no delays, and the clock gates are RTL, so a gated clock
rises a delta cycle after ``clk``. To keep a unit on a gated clock from
sampling a value that a unit on ``clk`` changed at the same edge, the wrapper
delays every output by 1 ps. The top level's own timescale is set to 1 ns
with 1 ps precision for this run.

The wrapper's check was tried on a copy of the scratchpad's wrapper whose
reset input was tied off. The run then failed with 8,313 unknown control
outputs (the scratchpad's own, and the mover's that follow them), while the
testbench alone still printed its pass line.

.. list-table::
   :header-rows: 1

   * - Target
     - Result on the RTL of commit 35b8c00
     - Wall time, peak memory
   * - ``make gate-xstart``
     - passed
     - about 1 s
   * - ``make gate-top-regs``
     - passed, every control output of the nine units known after reset
     - 38 s, 1.2 GB
   * - ``make gate-top-rotsum``
     - stopped unfinished: the first of its three jobs completed with both
       outputs equal to the model at 1,157 us of simulated time
     - over 41 min (26 min of CPU time on the loaded machine), 1.4 GB
