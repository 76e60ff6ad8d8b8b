Microarchitecture
=================

Snooker-FHE runs one layer of a CNN on CKKS ciphertexts in residue form. The
host writes a descriptor into the command ring, and the command unit hands the
job to the sequencer. The sequencer's expander walks the layer and writes one
in-order stream of micro-ops. The dispatcher splits the stream into a pending
queue per execution unit, and a scoreboard over scratchpad regions decides
when the head of each queue may issue. The units (memory mover, NTT unit,
modular lanes with the automorphism unit, base converter) meet only in the
banked scratchpad. The power controller gates the four datapath clocks and
puts idle banks to sleep.

.. code-block:: text

    AXI4-Lite --> snk_cmd --job--> snk_seq (expander, dispatcher, scoreboard) --> snk_pwr --> Q-channel
                     |                |micro-ops        ^ retire                   | clock enables,
                     |   +------------+-----+-----------+----------+               | bank sleep
                     |   |            |     |           |          |               v
    AXI4 512 <--- snk_dma         snk_ntt  snk_lanes <- snk_auto  snk_bconv
                     |                |     |           |          |
                     +----------------+-----+---- snk_spad --------+

Units
-----

.. list-table::
   :header-rows: 1
   :widths: 20 15 65

   * - Unit
     - Module
     - Role
   * - Command unit
     - snk_cmd
     - AXI4-Lite registers, ring fetch, 16-entry job queue, descriptor checks,
       completion records, interrupt, abort, performance counters
   * - Sequencer
     - snk_seq
     - Expander (with the key-switch and rescale sub-expanders), dispatcher,
       pending queues, region scoreboard, prime table, bank liveness
   * - Memory mover
     - snk_dma
     - The only AXI4 manager. 36-bit pack and unpack gearboxes, 32 read and
       16 write bursts outstanding, control reads for the other units.
       Every manager output is driven from a register, and valid and ready
       are also gated by reset.
   * - Scratchpad
     - snk_spad
     - BANKS banks of BANK_ROWS rows, each bank two single-port half-banks,
       crossbar with three register stages in and two back, retention sleep
   * - NTT unit
     - snk_ntt
     - LANES/2 butterflies, forward and inverse negacyclic transforms, twiddles
       generated from per-prime seeds
   * - Modular lanes
     - snk_lanes
     - LANES multiply-add lanes running one row program per micro-op
   * - Automorphism unit
     - snk_auto
     - In the lanes' read path. Maps each destination row to its source row
       and permutes within the row
   * - Base converter
     - snk_bconv
     - Centred fast base conversion as a multiply-accumulate over up to 32
       source limbs
   * - Power controller
     - snk_pwr
     - Clock enables, bank sleep and wake, Q-channel

Micro-ops
---------

A micro-op (``uop_t`` in the package) names its unit and operation, a prime
index, the ring degree, a row range within the limb, up to four source and two
destination operands, a Galois element, a 36-bit immediate, a count and a
memory address. Each operand carries a scoreboard region, the first scratchpad
row of its limb and a last-read mark. When a micro-op issues, the dispatcher
attaches the constants of its prime (q, the Barrett constant, the root and its
inverse, and N^-1) and a tag, so the units hold no prime table of their own.

The unit field has room for eight values and names one of five units. The
sub-expanders set it from constants, so the expander never emits another
value, and its checker asserts that. Should such a micro-op still reach the
dispatcher (a hardware fault), it stays in the entry register, which stops
the stream, and the job ends with INTERNAL. The flush then clears it. The
dispatcher's checker asserts that such a micro-op is neither dropped nor
queued and that it raises the error.

Every unit takes one micro-op at a time through a valid/ready handshake and
retires micro-ops in issue order with a one-cycle pulse that carries the tag.
A unit keeps its busy flag high while anything in it would change at the next
clock edge, the retire pulse included, because the power controller may stop
its clock as soon as busy and queued work are both low.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Unit
     - Operations
   * - Mover load
     - Read packed coefficients from memory into a row range of a limb
   * - Mover store
     - Write a row range of a limb to memory, packed
   * - NTT
     - Forward or inverse transform of one limb, source to destination, using
       a scratch slot
   * - Lanes
     - Copy, add, subtract, multiply, multiply-accumulate, multiply by a
       constant, multiply-accumulate by a constant, subtract then multiply by
       a constant, add a constant, negate. The first operand is read through
       the automorphism
   * - Base converter
     - One target limb of a centred fast base conversion from up to 32 source
       limbs, with the constants read from a table region

Scoreboard
----------

The scoreboard keeps the accesses to each region in program order, counted
when a micro-op enters its pending queue. A reader may issue only after every
earlier writer of its source has retired. A writer, which includes an
in-place accumulator, may issue only after every earlier reader and writer of
its destination has retired.

Each region keeps four running counts: writers entered, writers retired,
readers entered and readers retired. A micro-op copies the entered counts of
its regions when it enters its queue. A reader issues once the retired writer
count of its source equals its copy, and a writer issues once both retired
counts of its destination equal its copies. The counts wrap, and the
comparison is exact because far fewer micro-ops are in flight than the count
range. The plan's two epochs with a stall on a third would have stalled the
expander on every chain of in-place accumulations, so the counts replace them
(see the design review). The only stall left is a full pending queue. Each
unit takes at most one micro-op every two cycles.

Every dependency points to an earlier micro-op and every issued micro-op
completes without waiting for the dispatcher, so the oldest pending micro-op
can always issue once its predecessors retire. The pipeline cannot deadlock.

The scoreboard also tracks liveness for the power controller. A region is
live from the issue of its producer until its last reader retires, and its
bank footprint is the union of the banks of every producer since the region
was last dead with the core drained, because the expander may put successive
values of one region in different slots. A bank is live while any live
region's footprint holds it, and wanted while a pending or issuing micro-op
names it.

Scratchpad
----------

A global row address splits into a bank (high bits) and a row within the bank.
The scratchpad decodes the low ``$clog2(BANKS*BANK_ROWS)`` bits of it. The row
fields of micro-ops and scratchpad ports are ``SpadRowW`` bits wide, sized in
the package for the largest scratchpad of the build: 18 bits in the full
build, so that its 2^21 words fit at every lane count from 8 to 64, and 15
bits in the reduced build. We keep one package width rather than
parameterized interfaces because the micro-op is a package type shared by
every unit, and the dispatcher clears the row bits above the scratchpad's own
as a micro-op enters, so its pending queues store only the bits that are
decoded. Elaboration stops with an error when BANKS x BANK_ROWS needs more
than ``SpadRowW`` bits.
A limb occupies N/LANES consecutive rows from a slot base placed by
power-of-two arithmetic. At 64 lanes a 2^14 limb is half a bank and a 2^16
limb spans two banks.

Each bank is two half-banks of LANES/2 coefficients. A row whose index within
the bank has odd parity stores its halves swapped. An NTT stage with a stride
of at least one row pairs rows that differ in one address bit and therefore in
parity, so the low halves of the two rows sit in different half-banks and one
paired access reads both in one cycle. Strides inside a row read one whole
row. For the automorphism every destination row takes all of its elements from
one source row when N is at least LANES^2, so it also moves one row a cycle.

Each half-bank grants one requester a cycle. A request passes three register
stages on its way in: the port queue, whose head the arbiter reads, the
launch register beside the arbiter, which holds the grant, both half-bank
targets, both row addresses and (on a write port) the row's data, and the
access register of each half-bank. The launch register is there because the
banks of the full build lie up to about 2.2 mm from the arbiter, so the
broadcast to them must start at a flop. The grant settles late in the
cycle, so it does not move row data. A write port's queue keeps each row in
the slot it was written to and a pop only moves the head pointer, and the
launch register's data follows the queue's head whenever the head is valid.
Read data comes back through the
half-bank's read-data register and the port's response register. A read
therefore returns five cycles after its grant, in request order per port.

.. list-table:: Read through the crossbar
   :header-rows: 1

   * - Cycle after the grant
     - Stage
   * - 0
     - Arbiter grants, the port queue pops
   * - 1
     - Launch register, slot select in the bank
   * - 2
     - Access register, array access
   * - 3
     - Array output, read-data register loads
   * - 4
     - Return multiplexer, response register loads
   * - 5
     - ``rsp_valid`` at the port

The arbiter visits the eight port heads in order, granting each whose
half-banks are awake and not yet taken that cycle. The first port of that
order advances by one every cycle and wraps at the port count, so an
eligible head is granted within eight cycles. The port proof also runs at
three ports, because a counter that wraps at the next power of two would skip
ports there.

Every grant reaches its arrays exactly two cycles later, whatever its port,
so the arrays see the accesses in grant order. Because a unit retires
when its last row is accepted, not when it reaches the array, a request waits
for every write already queued on another port that shares a half-bank with
it. A write accepted before a request on another port is therefore performed
first, whatever the bank's state. Requests accepted in the same cycle on
different ports have no defined order, and the scoreboard never lets that
happen between a producer and its consumer.

A bank in retention sleep keeps its contents. An access to it is held, the
bank is woken, and the access completes after the wake latency.

The arbiter takes each bank's ready from a register in the bank, so the wire
back from a corner bank also starts at a flop. That ready is a cycle old, and
a grant taken on it reaches the arrays two cycles later, so the bank holds
back the sleep that it passes to its arrays. The arrays go to sleep only
after ``bank_sleep`` has been high for three cycles, and they start to wake a
cycle after it falls. Ready drops in the cycle after ``bank_sleep`` rises.
For example, with ``bank_sleep`` rising in cycle t, a grant in cycle t still
sees ready high and reaches the arrays in cycle t+2, while the arrays sleep
from cycle t+3 at the earliest. A pulse of one or two cycles therefore never
puts the arrays to sleep. It only holds off grants for as long as it lasts.

When ``bank_sleep`` falls in cycle w, the arrays are awake from cycle
w+1+WakeCycles, ready is high a cycle later, and a held access is granted in
cycle w+2+WakeCycles. The interface document (section "Clock gating and
bank sleep") gives the latency that results.

Scratchpad plan and spilling
----------------------------

The plan gives each pool of a call a run of whole limb slots, and it keeps the
sources of the transforms, their destinations and their scratch slot in
different banks. It first places every pool resident. If that runs past the
scratchpad, it places them again with the c1 coefficient limbs and the
special-limb accumulators kept in the workspace, and, for a call that
rescales, once more with the outputs that wait for the rescale kept there as
well. The pool sizes, the order of the walks and the rule for CAPACITY are
specified in the interface document (section "Capacity"), and the plan
follows them exactly. The walk keeps its slot counts three bits wider than a
slot index, so even the largest pools (4,096 slots each) never wrap it.

.. list-table::
   :header-rows: 1

   * - Pool
     - Resident slots
     - Spilled slots
     - Workspace region
   * - c1 in coefficient form
     - ℓ+1
     - α, the sources of one conversion
     - 49
   * - Special accumulators
     - 2·O·k
     - the larger of 2·O and k
     - 50
   * - Q-limb accumulators
     - 4·O
     - 2·O
     - none
   * - Outputs before the rescale
     - 2·(ℓ+1) per output
     - 1
     - 51

Here ℓ is the level of the call and O its number of accumulators (the
outputs, or the rotations when the weights come after ModDown). A spilled limb leaves through a transform output slot: the inverse transform of
a c1 limb, or of one special limb of every accumulator once its rotations are
done, lands there and is stored. Before each conversion the mover loads the
limbs that it reads into the staging slots, and a spilled output limb is
loaded again just before its rescale step. The Q-limb accumulators stay
resident but lose their second buffer, so the rotations of a limb wait for
the finish of the previous one. Every store names its pool's
region as destination and every load names it as source, so a load waits
until every earlier store to that pool has retired, and the mover retires a
store only after its last write response (see the design review).

The table packing is judged on the word counts of the conversion directory
as they are read, not on the table rows, so no entry of an earlier job can
change the decision.

Flush
-----

A job stops on the first error, on an abort, or when the expander is done.
The mover tells the dispatcher of every error response as it arrives, on its
own two wires for loads and stores, rather than waiting for the retire of
the micro-op, which for a load comes only after its last row. In the same
way the expander takes a setup read's error from the cycle after its beat.
The first of an error and an abort to reach the expander gives the job's
code, so an abort written after a job has failed does not hide the failure.

When a job stops, the sequencer drops its pending micro-ops and raises flush
to the units. A unit may end its current micro-op early but retires it
exactly once. A micro-op that was already in a unit's issue slot when the
flush began counts as issued, so the unit must still take it while flush is
high and retire it. The mover stops issuing bursts, accepts and discards the
data of every outstanding read and waits for every write response. It takes
a load or store offered during the flush and retires it with no memory
traffic. After flush falls it refuses new micro-ops until its own flush has
ended, because those belong to the next job. The NTT unit
stops new reads, finishes those issued and forgets its twiddle table.

Budgets
-------

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Item
     - Figure
   * - NTT of a 2^16 limb at 64 lanes
     - 16 passes of 1,024 cycles plus at most 16 cycles between passes and the
       prime switch, against 17,000 cycles
   * - Reads in the key streaming run
     - 8 rotations x 16 limbs x 7 limbs of key and weight x 1,152 beats, plus
       27,648 beats of ciphertext
   * - Scratchpad in that run
     - About 57 limbs, 29 of 64 banks
   * - Modular multipliers, full build
     - 64 lanes, 32 butterflies, 32 twiddle, 64 base converter
   * - 450 MHz at the slow corner
     - 36-bit multiplies in two stages, Barrett in 7 to 8 stages, crossbar in
       three stages in and two back
