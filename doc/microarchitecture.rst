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
memory address. Each operand carries a 7-bit scoreboard region, the first
scratchpad row of its limb, a last-read mark and a block mark. Only the
streamed placement sets the block mark (section "Block ring"). When a micro-op issues, the dispatcher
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

Expander
--------

The expander turns one job into the micro-op stream. Its top module holds
the job control. It takes the job from the command unit, runs the setup and
the plan of each call, hands out the calls of a layer one at a time and
completes the job. The call control then runs the sub-expanders of a planned
call one after the other and passes their micro-ops through the constant
lookup and a four-entry FIFO to the dispatcher. A streamed MUL, for example,
runs the tensor pre-pass, the streamed key switch and the rescale in that
order. A stop flushes the lookup and the FIFO.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Module
     - Role
   * - snk_seq_expand
     - Job control, layer call sequencing, workspace addresses of the plan,
       key directory, completion
   * - snk_seq_expand_setup
     - Walk of the control reads (context and input headers, prime table,
       key directory, key and weight headers, conversion directory, level
       constants)
   * - snk_seq_expand_check
     - Checks of the headers and directory entries, as one code of fixed
       priority
   * - snk_seq_expand_sizes
     - Digit count, byte sizes and weight output stride, after the walk
   * - snk_seq_layer
     - Layer walker, which hands out the calls of a convolution
   * - snk_seq_plan, snk_seq_overlap
     - Scratchpad plan of a call, and the scan of its outputs against its
       input
   * - snk_seq_expand_call
     - Call control, micro-op mux of the sub-expanders, constant lookup,
       emit FIFO
   * - snk_ks, snk_ks_stream, snk_seq_mul, snk_rescale, snk_seq_layer_add
     - Sub-expanders: resident and streamed key switch, MUL tensor pre-pass,
       rescale, layer add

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
names it. The scratchpad adds the banks named by a request in one of its port
queues (``bank_queued``, a cycle late), because a unit retires once its port
takes its last row. After a flush clears every region, such a row can still
wait for a bank that is waking, and without this term the bank would go back
to sleep and the row would block its port into the next job.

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

Streamed placement
------------------

The streamed placement is a third way to place a call. The plan walks it
after the other two, and a streamed call runs in a sub-expander of its own
(``snk_ks_stream``), so the resident and spilled calls keep their micro-ops.

The resident and spilled placements keep c0, c1 and a key ring of whole limbs
in the scratchpad. At N = 2^16 the full build has 32 slots, so a call fits
only with two limbs, and a ciphertext of 32 limbs alone would take twice the
scratchpad. The streamed placement keeps whole slots only for what one limb
of the extended basis needs at one time: the operands, result and scratch of
a transform, what the lanes read through the automorphism (the digits of the
current limb and c0 of the current Q limb), and the accumulators of the
current limb. Everything else stays in device memory. It is loaded when its
limb comes up, or stored as soon as it is made. The plan tries the streamed
placement last, after the resident one and, for a keyed call, the spilled
one, so a call that fits either of those keeps the plan, micro-ops and
cycle counts it had before the streamed placement was added. A call
without keys gets a streamed form as well.

The limb loop itself is that of release 1.0, with the special limbs first
and the same lane micro-ops. Three things change. The base converter takes
the sources of a conversion one limb at a time, keys and weights arrive
through a ring of blocks instead of limb slots, and a call with many
accumulators runs them in groups, each of which walks every limb again.

.. list-table:: Changes by unit
   :header-rows: 1
   :widths: 25 75

   * - Unit
     - Change
   * - Expander
     - The streamed limb loop, groups, the input copy and the workspace
       pools in the key-switch and rescale sub-expanders. The setup compares
       the output addresses with the input. The plan walks the streamed
       placement. The layer walker gives the channel sums a second region.
   * - Dispatcher and scoreboard
     - 128 regions instead of 64. The bank footprint of a block operand and
       of an accumulating conversion's source.
   * - Modular lanes
     - A block operand is read at its row.
   * - Base converter
     - The accumulating operation.
   * - Mover, NTT unit, scratchpad, automorphism unit, power controller
     - None.

The streamed sub-expander is built from four modules. The loop control
(``snk_ks_stream_loop``) holds the state machine of the limb loop and the
rotation and block counters, and it reads the key directory. The group
control (``snk_ks_stream_group``) keeps the group, the limb position, the
digit being made and the ModDown run, and it moves them on events from the
loop control. From these counters the decode (``snk_ks_stream_decode``)
works out the predicates of the loop and the operands and workspace
addresses of every step, and the builder (``snk_ks_stream_uop``) picks the
micro-op of the current step. The steps that finish a limb are the same in
the resident builder (``snk_ks_uop``) and the streamed one: the multiply by
a constant of the prime, the transform and the store. Both take them from
the functions of ``snk_ks_pkg``, so the two builders emit them alike.

Pools
~~~~~

Here J is the number of accumulators of a group, T_d the number of ModDown
targets of a pass and F_J the number of blocks in one set of the ring (2·D
keys for a keyed call, plus J weights before ModDown unless the weights are
units, or 1 weight after ModDown).
The interface document gives the exact sizes and the walk that places them.

.. list-table:: Scratchpad pools of a streamed call
   :header-rows: 1
   :widths: 24 18 22 36

   * - Pool
     - Slots
     - Region
     - Contents
   * - Temporaries
     - 1
     - RegTmp
     - c1 or an accumulator times its hat inverse, before its inverse
       transform
   * - Outputs before the rescale
     - 1 with RESCALE
     - RegOut
     - One output limb loaded back for the rescale
   * - c0
     - 1
     - RegC0
     - c0 of the current Q limb
   * - c1
     - 1 without keys
     - RegC1
     - c1 of the current Q limb
   * - Conversion tables
     - T
     - RegTable, RegRescaleTable
     - As in release 1.0
   * - Source ring
     - 2
     - RegSource, RegSource + 1
     - One source limb of a conversion each
   * - ModUp partial sum
     - 1
     - RegPartialUp
     - The digit limb being converted
   * - ModDown partial sums
     - 2·J·T_d
     - RegPartialDown
     - Special part of each accumulator, converted to the next T_d Q primes
   * - Block ring
     - ⌈2·F_J·4096/N⌉
     - RegRing + set·12 + entry
     - Key and weight blocks, two sets
   * - Weight products
     - 2, or 4 at 2^12, with weights before ModDown that are not units
     - RegTemp + {set, poly}
     - Chain result of a block before its weight
   * - Accumulators
     - 2·J
     - RegAccQ + poly
     - The group's accumulators of the current limb, special or Q
   * - Store staging
     - 2
     - RegStore + poly
     - A finished limb on its way out, or an output being weighted
   * - Digits
     - D, or 2·D with the second buffer
     - RegDigit + {buffer, digit}
     - Digit limbs of the current position, and of the next
   * - Transform outputs
     - 1
     - RegNttOut
     - An inverse transform's result, or a ModDown partial sum transformed
   * - Rescale staging
     - 1 with RESCALE
     - RegRcoef
     - Last limb of an output in coefficient form
   * - NTT scratch
     - 1
     - RegScratch
     -

The walk keeps the three bank groups of the resident plan. The first group
holds the NTT sources (temporaries and both partial-sum pools) together with
the pools that no transform touches. The second holds the NTT destinations
(digits, transform outputs and rescale staging), and the NTT scratch comes
last in a group of its own. Pools never share slots, even when their
lifetimes do not overlap, because the scoreboard orders regions and not rows.

The weight products keep the four regions of release 1.0 in two slots, one
a polynomial. The two sets of the ring alternate by block, and a limb of two
or more blocks has an even number of them, so set 0 always works on even
blocks and set 1 on odd ones, in different rows of the same slot. At 2^12 a
limb is one block, both sets would use the same rows, and the weight products
keep four slots as in release 1.0.

The special and Q accumulators are one pool with one pair of regions,
because only one limb is rotated at a time. A special limb's accumulators
leave for the workspace as soon as its rotations are done, and a Q limb's are
finished in place.

Block ring
~~~~~~~~~~

The key ring of release 1.0 gives each entry a whole slot and loads block b
of a key into the rows of block b of that slot. Two sets of 9 entries (dnum
4 and one weight) would take 18 of the 32 slots at 2^16. The streamed
placement packs the ring by block instead. An entry is one block of 4096
coefficients (4096/LANES rows), so at 2^16 a slot holds 16 entries and the
two sets take 2 slots. At 2^12 a block is a whole slot, and the block ring is
the limb ring of release 1.0.

A lane micro-op still covers one block. It reads the digit and c0 through the
automorphism, which maps rows across the whole limb, and reads and writes
its accumulator at the block's rows (``first_row``). Only the key or
weight must be read at the ring entry's row. We add one bit to
``operand_t``, ``block``, which marks an operand as one block at its row.

* The lanes add no first row to a block operand. Only src[1] of a lane
  micro-op (the key of the chain, the weight elsewhere) is ever one.
* The dispatcher takes the bank footprint of a block operand as
  ``num_rows`` rows from its row, not as a limb, so a ring entry does not
  keep the banks of the next pool awake.
* The mover is unchanged. Its ring loads name the entry's row with a first
  row of 0 and ``num_rows`` of one block, and mark the destination as a block
  operand for the footprint.

Regions
~~~~~~~

The other placements use all 64 region ids, so the region field of
``operand_t`` grows from six to seven bits and the scoreboard keeps 128
regions. Each region costs four 8-bit counts, a live bit and a footprint of
BANKS bits, 97 flops at 64 banks, so the 64 new regions take 6,208 flops.
The wider field adds a bit to each of the six operands of the scoreboard's
160 pending entries and 20 in-flight entries, about 1,080 flops more, so the
scoreboard and its footprints grow by about 7,300 flops. The micro-ops held
in the pending queues carry the wider field as well (960 bits) and the
``block`` bit of each operand (another 960 bits), about 1,900 flops more,
for about 9,200 in all. No unit reads the region field, and only the lanes
read ``block``, on src[1], so synthesis can remove all of these bits but the
32 of the lanes' queue, which leaves about 7,300. The counts keep their 8
bits, because the five units hold at most 5 x (32 + 4) = 180 micro-ops,
fewer than 256. The issue check then selects counts among 128 regions
instead of 64, and the dispatcher's timing must be checked again. The
streamed placement takes seven new ids and uses the others with their
release-1.0 meaning.

========== ================= ==========================================
Id         Name              Pool
========== ================= ==========================================
64, 65     RegSource         Source ring, one id a slot
66         RegPartialUp      ModUp partial sum
67         RegPartialDown    ModDown partial sums
68         RegWsDigit        Parked digits in the workspace
69         RegWsCopy         Input copy in the workspace
70         RegWsSumNext      Channel sums in place, second region
========== ================= ==========================================

The pool index of the plan grows to five bits for the three new scratchpad
pools.

Accumulating conversion
~~~~~~~~~~~~~~~~~~~~~~~

The converting operation of release 1.0 reads all S sources of a target row
by row from consecutive slots, which would need up to 32 source slots. The
base converter gains a second operation, ``BconvOpAccumulate``, that adds one
source limb into a partial sum of the target held in the scratchpad.

.. list-table:: Fields of an accumulating conversion
   :header-rows: 1
   :widths: 20 80

   * - Field
     - Use
   * - op
     - ``BconvOpAccumulate`` (1)
   * - prime
     - Target prime t
   * - count
     - S, the sources of the table, so the moduli and the target's group
       load as in a conversion
   * - imm[15:0]
     - Word offset of the target's group in the table, ``S + target*(S+1)``
   * - imm[20:16]
     - Source index i
   * - src[0]
     - The source limb, one limb in a source ring slot
   * - src[1]
     - The conversion table
   * - src[2]
     - The partial sum. Not valid for the first source of a conversion
   * - dst[0]
     - The partial sum, the same slot as src[2]
   * - first_row, num_rows
     - The rows converted, a whole limb in every use

The group offset is at most 1,055, so the converter takes it from imm[15:0]
in both operations. For each output row the converter reads the partial-sum
row and then the source row. The partial sum enters the pipeline as a term
with multiplier 1 and no centring addend, so the modular accumulator adds
the two rows as it adds two sources of a converting operation, and the row
is written back over the partial sum. The source's term uses the constants
of source i (its half-modulus and ``[M/s_i]_t``) and folds its centring term
``-c_i·[M]_t`` into its product, as in the converting operation. The partial
sum therefore carries the centring term's partial sum inside it, and no
count of centred sources is kept. The arithmetic specification (section
"Accumulated conversion") shows that the last partial sum holds the bits of
the centred conversion. Without a valid src[2] the micro-op converts source
i alone.

An accumulating conversion makes two row reads for each row, so a 2^16 limb
takes the converter about 2,048 cycles for each source and target, while the
mover needs 4,608 cycles to load the source. The dispatcher widens src[0] of
a converting micro-op to ``count`` limbs for its footprint. It must not do so
for an accumulating one.

Targets per pass
~~~~~~~~~~~~~~~~

A pass is one walk over the sources of a conversion, each loaded once into
the source ring. A pass can feed several targets, with one accumulating
micro-op for each source and target, and each target has a partial sum and
a group of the table.

ModDown passes take T_d targets. Their sources are the k special limbs of
one accumulator polynomial, which sit in coefficient form in the workspace
once the special limbs are done. At the first Q limb of each run of T_d Q
limbs, a pass converts the special part of each accumulator and polynomial
to the T_d primes of the run. The finish of each Q limb then transforms its
own partial sum. A run of T_d Q limbs thus loads the k sources of each
accumulator polynomial once rather than T_d times.

ModUp passes always take one target, so a digit limb is made just
before its position, as in release 1.0. A pass over digit d's sources for T
positions would have to hold digit d of each until its rotations, which
takes T buffers of D digit slots, and the digit regions provide two buffers.

The plan first finds J (next section). It then spends the slots that are
left in a fixed order: a second ModDown target (2·J slots), the digits'
second buffer (D slots), and then further ModDown targets of 2·J slots each,
up to n. The walk stops at the first extra that does not fit and keeps the
ones before it, even when a later extra would fit. Only a second target at
n = 1, which has no second Q limb to serve, is skipped rather than tried.
For example, on the full build at N = 2^15 a ROTSUM with n = 2, k = 1,
dnum 1 and R = O = 9 runs in one group of 9 in 52 of the 64 slots. A second
target would take 70, so the call keeps one target and one digit buffer,
although the second buffer alone would take 53. A call without keys has no
extras.

The second buffer lets the converter and the NTT unit make the digits of the
next position while the current one streams its keys. None of the extras
changes a bit of the result or the workspace, only the cycle count. The plan
walks once for each J and each extra it tries, under 2,000 cycles in all.

Groups
~~~~~~

The accumulators of the current limb take 2·J slots and the ModDown partial
sums 2·J·T_d, and with the weights before ModDown one ring set holds J
weight blocks besides the 2·D keys. A call with many accumulators may
therefore not fit at once. The plan walks the streamed placement with J = 1,
2 and so on up to I, with one digit buffer and one ModDown target, and keeps
the largest J_max that fits. The call then runs in ``H = ⌈I/J_max⌉`` groups
of ``J = ⌈I/H⌉`` accumulators, the last group taking what is left. Balanced
groups leave slots for the extras above. For example, I = 9 with J_max = 4
gives three groups of 3 rather than 4, 4 and 1.

Each group runs the whole limb loop for its accumulators. With the weights
before ModDown the accumulators are outputs, so each group streams the keys
of all rotations and finishes its outputs. With the weights after
ModDown they are rotations, so a group streams only its rotations' keys and
adds their share to each output (next section). Sums modulo a prime do not
depend on how the terms are split, so groups change no bit of the result.

A group with a keyed rotation needs the digits of all positions. The
first such group makes them and, when a later group has a keyed rotation
too, stores each digit to a workspace pool once its transform is done.
Later groups load the parked digits instead of converting again. A
recomputed digit limb costs a transform and, with one target per pass, a
load of each source of its digit, while a parked one costs one load, so we
always park when a later group needs the digits. Each group loads c0 and c1
of each Q limb again, from the input or from its copy.

With the weights before ModDown every group holds every rotation, so a
keyed call in more than one group always parks. With the weights after
ModDown the setup notes the groups that hold the first and the last keyed
rotation, and only the first of these makes digits. It parks them only when
the two differ. For example, a ROTSUM with R = 7, O = 8 and rotations
{0, 0, 0, 0, 1, 2047, 3} runs in groups of rotations 0 to 3 and 4 to 6.
Group 0 is all rotations by 0, so group 1 makes the digits and, being the
last keyed group, parks none. The workspace formula still counts the parked
digits for every keyed call with H > 1, so the workspace depends on the
shape of the call alone and not on its Galois elements.

With the weights after ModDown a group's rotations can all be by 0, and such
a group walks the Q limbs only, as a call without keys does. A keyed call
has no c1 slot, though, so at Q limb j the group loads c1[j] into the slot
of the digit that owns j, as the keyed groups do. The group makes no
digits, so that slot is free. For example, a ROTSUM at 2^16 with n = 32,
k = 12, dnum 3 and O = 32, whose directory entries 0 to 2 have g = 1 and 3
to 8 are keyed, runs in three groups of three, and group 0 is all rotations
by 0.

The digit buffers alternate with a count of positions that runs on from one
group to the next. Release 1.0 picks the buffer from the parity of the
position, and with k + n odd the first position of a group would then take
the buffer of the last position of the group before it, whose rotations
follow the new digits in program order and would read them.

Weights after ModDown
~~~~~~~~~~~~~~~~~~~~~

With O > R the accumulators are the R rotations, and output o sums the
weighted results of all of them, ``acc_o = sum_r W_(o,r)·C_r``. A group
holds only its rotations, so it can add only their share to each output,
and an output written per group would keep only the last group's share.
The outputs are therefore partial sums in the outputs pool of the workspace.

At each Q limb the group first finishes its rotations, and the lanes write
each ModDown result C_r in place over its accumulator, so the streamed
placement needs no ModDown results pool. The group then walks the O outputs.
For each output and polynomial, a group after the first loads the partial
sum into a store staging slot. The lanes add ``W_(o,r)·C_r`` for each of the
group's rotations, block by block with the weight blocks in the ring, and
the mover stores the limb back to the pool. The last group stores it to the
output instead, or to the pool again when the call rescales, where the
rescale step finds it. The outputs that wait for the rescale take the limbs
and the region (RegWsOut) of the partial sums, so the region orders the last
group's store of each limb after its load of the partial sum.

Input copy
~~~~~~~~~~

The resident and spilled placements load all of c0 and c1 before they write
any output limb, so an output may overlap the input (the interface document,
section "Meeting cases", gives the outcome). A streamed call loads c0[j] and
c1[j] only at Q limb j, and each group loads them again. An output written
over the input could then feed a later group, or a later limb of the same
group, the output in place of the input. Whether it can depends on which
groups write the outputs:

* With RESCALE every group stores only to the outputs pool, and the rescale
  step writes the outputs after the last group has read all of the input.
  The call never copies.
* Without RESCALE, with the weights after ModDown or with H = 1, only the
  last group writes outputs. It stores limb j of each output after its
  rotations of limb j have read c0[j] and c1[j], and the stored data depends
  on those reads. An output that starts at the input's address puts its limb
  j where limb j of the input lies, so each input limb is read before it is
  overwritten. The call copies only when an output meets the input and
  starts at another address.
* With the weights before ModDown, H > 1 and no RESCALE, each group writes
  its own outputs, and a later group would read them as its input. The call
  copies when any output meets the input.

A call that copies stores c0 and c1 to a workspace pool during the prep and
reads only the copy afterwards. The setup compares the byte range of each
output with that of the input, one output a cycle, and notes whether any
output meets the input and whether any meets it at another address. The
channel sums of a layer run in place with H = 1 and make no copy. A ROTSUM
with R = 9, O = 32 and output 0 on its input (out_stride at least the
ciphertext size) makes none either, whatever its H. The copy costs 2·n
stores and 2·n limbs of workspace. A keyed call copies through its source
ring and loads only c0 for it, because the prep loads c1 anyway. A call
without keys has no source ring, so it copies through its c0 and c1 slots
and loads both.

Channel sums in place
~~~~~~~~~~~~~~~~~~~~~

Every channel sum of a group but the first reads and writes the same
workspace extent. Resident and spilled sums name RegWsSum in both their
loads and their stores, which costs nothing while all loads come before the
first store. A streamed sum loads c0[j+1] and c1[j+1] after it stores output
limb j, so the loads would wait for that store's last write response, and
the ModDown sources, digit sources and key blocks behind them in the mover's
queue would wait as well. At N = 2^16 with 32 limbs we estimate the read
channel would then idle for roughly 23,000 cycles at each Q limb, about
0.7 M cycles a call.

The extent therefore gets a second region, RegWsSumNext, and the layer
walker keeps a bit that names the region of its current value. Every call
that reads the extent loads under that region. A channel sum that runs
streamed in place stores under the other region and flips the bit. Any other
call that writes the extent stores under the region the bit names. The loads
of limb j + 1 then wait only for the earlier call's stores, which wrote that
limb. The loads must keep a region, because without one they would not wait
for those stores. No order is lost within the call, because the store of
limb j depends through its data on the call's own load of limb j, and no
store of the call writes a limb that a later load of the call reads.
Resident and spilled calls never flip the bit, so their micro-ops and cycle
counts stay as they are.

Workspace pools
~~~~~~~~~~~~~~~

.. list-table:: Workspace pools of a streamed call
   :header-rows: 1
   :widths: 22 18 14 23 23

   * - Pool
     - Limbs
     - Region
     - Stored
     - Loaded
   * - c1 in coefficient form
     - n
     - RegWsCoef
     - Prep
     - ModUp passes of the first keyed group
   * - Special accumulators
     - 2·J·k
     - RegWsAccP
     - After each special limb
     - ModDown passes of the same group
   * - Outputs
     - 2·O·n
     - RegWsOut
     - Finish with RESCALE, or weighting with H > 1
     - Weighting of the next group, rescale
   * - Parked digits
     - D·k + (D−1)·n
     - RegWsDigit
     - First keyed group, after each digit transform
     - Later groups
   * - Input copy
     - 2·n
     - RegWsCopy
     - Prep
     - Every Q limb of every group

The pools lie back to back in the order of the table from the address that
release 1.0 uses for spilled limbs. A call's pools reach about 8,500 limbs
(2·O·n and 2·J·k are each at most 4,096), so the expander forms the limb
index within them at 14 bits, not at the 11 bits of a slot index. Each pool is a scoreboard region of its
own, named as destination by its stores and as source by its loads, and the
mover retires a store only after its last write response. A load from a pool
therefore waits for all earlier stores to it, and a store for all earlier
loads, which is the rule of the design review for spilled limbs. The
rings cannot give this order, because a limb is loaded back into another
slot than the one it was stored from. Groups reuse the special accumulator
pool, and its region makes the stores of group g + 1 wait for the last
ModDown loads of group g. As with the other workspace extents, each of these
operands carries the row of the c0 slot, which the call keeps awake anyway.

Because the coefficient pool is one region, the first ModUp pass waits for
the whole prep, about 32 inverse transforms at 32 limbs, even though its
first digit needs only some of them.

Micro-op order
~~~~~~~~~~~~~~

A keyed call first loads its conversion tables and runs the prep, for each Q
limb i:

1. The mover loads c1[i] into a source ring slot and, with a copy, stores
   that slot to the input copy.
2. The lanes multiply it by its digit hat inverse into the temporary.
3. The NTT unit takes the temporary to coefficient form in the transform
   output.
4. The mover stores the transform output to the c1 coefficient pool.

With a copy the prep then loads each c0[i] into the source ring and stores
it to the copy. Each group then walks the positions of the extended basis,
special limbs first, and does this for position p:

1. Digits. For each digit d that does not own p, the first keyed group loads
   the coefficient limbs of d one after another into the source ring and runs
   an accumulating conversion on each into the ModUp partial sum. The NTT unit
   transforms the partial sum into digit d of p's buffer and, when a later
   group has a keyed rotation, the mover stores the digit to the parked pool. A later group loads the parked
   digit instead. With a second digit buffer the expander emits this step
   before the rotations of position p − 1, as release 1.0 does, so the
   digits are made while p − 1 streams. With one buffer it emits the step
   after those rotations, because the new digits overwrite theirs.
2. Inputs of a Q limb. The mover loads c0[p] into the c0 slot and c1[p] into
   the slot of the digit that owns p, from the input or from the copy.
3. ModDown pass. At the first Q limb of each run of T_d, for each
   accumulator with a special part and each polynomial, the mover loads its
   k special coefficient limbs into the source ring, and the converter adds
   each into the T_d partial sums of the run.
4. Rotations. For each rotation of the group and each block, the mover loads
   the 2·D key blocks and the weight blocks of the group into one set of the
   block ring, and the lanes form the chain, the c0 term and the
   accumulation as in release 1.0. At a special limb a rotation by 0 adds
   nothing.
5. End of a special limb. For each polynomial of an accumulator with a
   special part the lanes multiply
   by the special hat inverse into the temporary, the NTT unit takes it to
   coefficient form, and the mover stores it to the special accumulator
   pool.
6. End of a Q limb. For each polynomial of an accumulator with a special
   part the NTT unit transforms its ModDown partial sum into the transform
   output, and the lanes form ``(acc − out)·P^-1`` into store staging, or in
   place with the weights after ModDown. An accumulator without one gets
   ``acc·P^-1``. With the weights before ModDown the mover stores the limb
   to the output, or to the outputs pool when the call rescales. With the
   weights after ModDown the group then weights its rotations into all
   outputs.

With the weights after ModDown the accumulator of a rotation by 0 has no
special part, because the rotation needs no key. The ModDown pass and step 5
skip it, and step 6 only scales it by ``P^-1``, which gives the input limb
back exactly. With the weights before ModDown every accumulator of a keyed
call has a special part.

With RESCALE the rescale step of release 1.0 with spilled outputs follows
the last group.

A call whose rotations are all by 0 (the placement of a layer with one copy,
a group's rescale call, a 1x1 kernel, the final rescale) has no special
limbs, digits, keys, conversions or special accumulators. Each group walks
the Q limbs only. At limb j the mover loads c0[j] and c1[j] into their slots,
from the input or the copy, and for each rotation and block it loads the
group's weight blocks into the ring. The lanes scale by the weights and
``[P]_(q_j)`` into the accumulators as in release 1.0. The finish multiplies
by ``P^-1`` and stores, or weights the result into the outputs when the
weights come after ModDown, and the rescale step follows as above.

A flush needs nothing new, because a streamed call is made of the same kinds
of micro-op. The converter runs an accumulating conversion to its end, as it
does a converting one.

Budget
~~~~~~

The most slots at J = 1 are needed on the full build at N = 2^16 by a keyed
call with dnum 4 (D = 4), weights before ModDown and RESCALE. Its streamed
placement is below, first with one digit buffer and one ModDown target, and
then with the extras that fit.

============================= ========= ==============
Pool                          Slots     With extras
============================= ========= ==============
Temporaries                   1         1
Outputs before the rescale    1         1
c0                            1         1
Conversion tables             1         1
Source ring                   2         2
ModUp partial sum             1         1
ModDown partial sums          2         6 (T_d = 3)
Block ring (2 × 9 blocks)     2         2
Weight products               2         2
Accumulators                  2         2
Store staging                 2         2
Digits                        4         8
Transform outputs             1         1
Rescale staging               1         1
NTT scratch                   1         1
Total                         24        32
============================= ========= ==============

The extras come in their order: a second ModDown target (26), the digits'
second buffer (30) and a third target (32). The digits therefore keep their
second buffer in the worst legal case.

The table below counts a rotation sum at N = 2^16 with n = 32, k = 12, R = 8
keyed rotations and O = 1, weights before ModDown, in two forms: dnum 3
without RESCALE (J = 1, H = 1, two digit buffers, T_d = 5, 31 slots), and
dnum 4 with RESCALE (T_d = 3, 32 slots). A 2^16 limb is 4,608 beats. The
ModUp passes load ``k·n + n² − sum_d |d|²`` source limbs, because a special
limb converts all digits and Q limb j all but the digit that owns it.

======================================= ================ ================
Item                                    dnum 3           dnum 4, RESCALE
======================================= ================ ================
Key limbs, ``R·(k+n)·2·D``              2,112            2,816
Weight limbs, ``R·(k+n)``               352              352
ModUp source limbs                      1,066            1,152
ModDown source limbs, ``2·⌈n/T_d⌉·k``   168              264
c1 for the prep, c0 and c1 of Q limbs   96               96
Outputs loaded for the rescale          0                64
Limbs read                              3,794            4,744
Beats read                              17.48 M          21.86 M
Limbs written                           120              182
Transforms of about 16,700 cycles       220, 3.67 M      328, 5.48 M
Converter row reads                     3.59 M           3.78 M
Lanes row reads                         about 8.6 M      about 10.9 M
======================================= ================ ================

The limbs written are the c1 coefficient limbs, the special accumulators and
the outputs (and, with RESCALE, the rescaled outputs). The transforms are 32
for the prep, ``k·D + n·(D−1)`` digits, 24 special accumulators, 64 ModDown
terms and, with RESCALE, 64 for the rescale. The lanes read each operand row
of a micro-op once for each output row, about 24 reads a row for each
rotation and Q limb at dnum 3 and 30 at dnum 4. The work of each unit is well
under the mover's time, so both runs are bound by memory. The aim of read
data on at least 80% of cycles allows about 21.9 M and 27.3 M cycles.

Worked cases
~~~~~~~~~~~~

Each case below is worked through the design above, on the full build at
N = 2^16 (S = 32, b = 1, 16 blocks a slot).

**Few limbs.** A ROTSUM with n = 3, dnum 1, k = 3, R = 1 keyed rotation and
O = 1 needs 39 slots resident and 34 spilled, so only the streamed
placement fits it. Streamed, with D = 1 and F_J = 3, the first group takes
1 + 1 + 1 + 2 + 1 + 2 + 1 + 2 + 2 + 2 = 15 slots (temporaries, c0, tables,
source ring, both partial sums, block ring, weight products, accumulators,
store staging), the second 2 and the scratch 1, 18 in all. The extras add a
second and a third ModDown target and the second digit buffer, so the call
takes 23 slots with T_d = n = 3, and needs ``3 + 2·1·3 = 9`` limbs (2,654,208
bytes) of workspace. At 32 limbs (k = 12, dnum 3, R = 8) the same call is the
31-slot run of the budget and needs 56 limbs.

**Calls without keys.** A standard CONV from 32x32x32 to 32x32x32 with
kernel 3, stride 1, gap 1, level 31, k = 12 and dnum 3 has one copy (p = 1),
so G = 32 and m = 1. The placement of group 0 is a rotation by 0, and the
layer ends with a rescale call, also a rotation by 0. No call of the layer
fits resident or spilled, and a streamed form for keyed calls alone would
still stop the job at the placement of group 0, which has no key and so no
spilled form. Streamed, all calls fit:

.. list-table:: Calls of the layer
   :header-rows: 1
   :widths: 34 12 12 12 14 16

   * - Call
     - Resident
     - Spilled
     - Streamed
     - J, H
     - Workspace limbs
   * - Kernel (R = 9, O = 32, weights after ModDown)
     - 392
     - 155
     - 32
     - 3, 3
     - 2,252
   * - Channel sum (R = 2, unit weights), four a group
     - 150
     - 115
     - 31
     - 1, 1
     - 56
   * - Last channel sum of a group, with RESCALE
     - 215
     - 180, 117
     - 31
     - 1, 1
     - 120
   * - Placement of group 0 (rotation by 0)
     - 153
     - not tried
     - 12
     - 1, 1
     - 0
   * - Placement of groups 1 to 31 (n = 31)
     - 153
     - 119
     - 31
     - 1, 1
     - 55
   * - Final rescale (rotation by 0, n = 31)
     - 210
     - not tried
     - 12
     - 1, 1
     - 62

The placement of group 0 takes c0, c1, one ring slot for the mask blocks,
the weight products, the accumulators and the store staging, with the
temporaries, one transform output and the scratch, 12 slots. The job needs
``36·18,874,432 + 2,252·294,912 = 1,343,621,376`` bytes of workspace.

**Weights after ModDown in groups.** The kernel call of that layer has
I = 9 rotations against 32 outputs. J = 4 fits and J = 5 does not, so the
call runs in three groups of rotations (0 to 2, 3 to 5 and 6 to 8), and the
26 slots of J = 3 leave room for a second ModDown target but not for the
second digit buffer. At each Q limb group 0 finishes rotations 0 to 2 and
stores, for each of the 32 outputs and both polynomials, the sum of their
three weighted terms to the outputs pool. Group 1 loads each of these 2,048
limbs, adds the terms of rotations 3 to 5 and stores it back, and group 2
loads it, adds rotations 6 to 8 and stores it to the output, the layer's
kernel extent of that group. Writing the outputs per group would have kept
only rotations 6 to 8. The partial sums move 8,192 limbs (37.7 M beats)
beyond the final store, against 9,216 limbs (42.5 M beats) of weights, and
the pool is 2,048 limbs of the call's 2,252.

**An output over the input.** A ROTSUM with n = 32, k = 12, dnum 3, R = 8,
O = 8 and ct_out equal to ct_in fits with J = 3 (29 slots) but not J = 4
(33), so it runs in groups of outputs 0 to 2, 3 to 5 and 6 to 7. Without a
copy, group 0 would store output 0's Q limb j over c0[j] and c1[j], and
group 1 would load output 0 as its input at limb j. Output 0 meets the input
and H = 3, so the prep copies c0 and c1 (32 more loads and 64 stores) and
all groups read the copy. The call needs 268 limbs of workspace. With
O = 2 the call fits in one group (J = 2, 31 slots with T_d = 2). Only output
0 meets the input, at the input's address, so it makes no copy, and each of its
limbs is stored after the rotations of that limb have read the input. With
RESCALE and O = 8 the call runs in the same three groups (J = 3, 31 slots)
and makes no copy, because its groups store only to the outputs pool and the
rescale step writes the outputs after the last group has read the input.
A copy there would cost 32 loads, 64 stores and 64 limbs (18.9 MB) of
workspace for nothing.

**Worst legal case.** The budget above works it. Its base placement takes 24
of the 32 slots, and the extras bring it to 32 with both digit buffers.

**A store and the load that reads it back.** With k = 12 and J = 1, the
special limbs store 24 accumulator limbs to the special accumulator pool,
the last two just before Q limb 0. The first ModDown pass at Q limb 0 then
loads the 12 limbs of polynomial 0, the last of which special limb 11 has
just stored. The loads go into source ring slots, whose regions order them
only against the converter, and AXI does not order a read after a write, so
the load could be issued while the store's bursts are still in flight and
return the stale limb. The loads name RegWsAccP as source and the stores
name it as destination, so the first load issues only when all 24 stores
have their last write response. The same rule holds for the coefficient pool, the
parked digits, the outputs pool and the input copy.

Multiplication
--------------

A MUL job is one call of the key-switch expander with a tensor step in front
of it. The setup makes the one call of the job (level ℓ = min(l_A, l_B), R = 1,
O = 1, unit weight, the RESCALE flag, and the two input addresses with the
offset of each input's c1 from its own level), and the plan places that call
as it places any other, with the d1 pool added (interface document, section
"Capacity"). The rescale sub-expander then runs unchanged. We reuse the
call rather than give MUL a limb loop of its own, so the scoreboard, the
placements and the stores are those of every rotation sum.

Tensor micro-ops
~~~~~~~~~~~~~~~~

A micro-op writes at most two destinations, so the tensor step of a Q limb
is two lane micro-ops over the four input limbs a0, a1, b0 and b1 in src[0]
to src[3]:

============= ==================================== =======================
Operation     Result                               Passes of the row
                                                   program
============= ==================================== =======================
LOP_TENSOR1   dst[0] = a0*b1 + a1*b0 (d1)          dst[0] = a0*b1, then
                                                   dst[0] += a1*b0
LOP_TENSOR0   dst[0] = a0*b0 (d0), dst[1] = a1*b1  dst[0] = a0*b0, then
              (d2)                                 dst[1] = a1*b1
============= ==================================== =======================

The lanes run each of them as two passes of the existing multiply and
multiply-accumulate over the rows of the limb. The second pass of
LOP_TENSOR1 reads the rows that the first pass wrote, so it starts reading
only after the scratchpad has accepted the last row of the first pass, which
the write-before-read order of the crossbar then makes safe (section
"Scratchpad"). LOP_TENSOR1 is emitted first, so LOP_TENSOR0 may write d0
over a0 and d2 over a1 in place, a row at a time as an accumulator is
written. No result of the step overwrites an input that a later micro-op of
the step reads. A square names a0 and a1 again for b0 and b1 and runs the same
passes, so its d1 is formed as a0*a1 + a1*a0. Both micro-ops use Galois
element 1, and the lanes read all four operands directly. When LOP_TENSOR0
works in place it writes regions that LOP_TENSOR1 reads, so the scoreboard
issues it only after LOP_TENSOR1 retires.

Resident and spilled
~~~~~~~~~~~~~~~~~~~~

In these placements the key-switch expander's load phase makes the tensor
step. For each Q limb j it loads a0[j] and a1[j] from A at A's own offsets,
and b0[j] and b1[j] from B (none for a square), into the first two entries of
both sets of the key ring (a0 and b0 in set 0, a1 and b1 in set 1), which the
call does not use before its first key block. Each load names the ring region
that a key load into the same entry names, so the first key blocks wait for
the last tensor step's reads, also when F = 2 and the two sets are the only
four slots of the ring. It
then emits LOP_TENSOR1 into d1[j] and LOP_TENSOR0 into c0[j] and c1[j], so
d0 and d2 take the places of c0 and c1, and then the prep of limb j: d2
times its digit hat inverse and the inverse transform into the coefficient
pool, or out through a transform output slot when spilled. The prep of limb
j waits only for the tensor steps up to j, because the scoreboard counts a
region's writers as micro-ops enter. The NTT unit therefore starts after the
first limb's loads and not after all of them. The loads of limb j + 1 wait
for the lanes to retire the tensor step of limb j, which reuses the ring
slots. With R = N/LANES rows a limb, LOP_TENSOR0 takes about 4R + 31 cycles
and LOP_TENSOR1 about 5R + 62, because each pass reads two or three rows for
every row it writes (1,055 and 1,342 cycles at 2^14 on 64 lanes, in the
lanes' unit test). At 64 lanes that is short against the four loads of 4.5R
beats each.

The limb loop then runs the call's one term. The term is keyed with Galois
element 1, so every limb streams the relinearization key's 2D blocks through
the key ring as a rotation does, and the lanes read the digits through the
identity path of the read port. On each Q limb the term adds [P]·d0[j] into
the first accumulator, as it adds c0 for a rotation, and [P]·d1[j] into the
second with one more multiply-accumulate by a constant from the d1 pool.
That micro-op is the only one that a MUL adds to the loop. ModDown of the
two accumulators then gives the relinearized product directly.

Streamed
~~~~~~~~

The streamed placement reads c0 and c1 from memory as their limbs come up,
so the MUL expander first writes the tensor product to the workspace. For
each Q limb j it loads the four input limbs into the two accumulator slots
and the two store staging slots, emits LOP_TENSOR1 into the d1 slot and
LOP_TENSOR0 in place, and stores d0[j], d2[j] and d1[j]. The three pools form
one object of 3n limbs after the call's own workspace limbs, d0 and d2 laid
out as the limbs of c0 and c1 of a ciphertext at level ℓ (with no header) and
d1 after them, at the addresses that the interface document gives (section
"Multiplication jobs"). The streamed
call then takes that object as its input, loads d1[j] into its d1 slot on
each Q limb, and otherwise runs as described above. The stores name the
workspace region of the object as their destination and the call's loads
name it as their source, so every load waits for the stores before it.

Regions
~~~~~~~

============ ====================================================
Region       Holds
============ ====================================================
71           d1, its pool in every placement
72           The tensor product in the workspace, streamed MUL
============ ====================================================

Budget
~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Item
     - Figure
   * - Transforms of a MUL at N = 2^14, 12 limbs, 4 special, dnum 3, with
       RESCALE
     - 12 inverse for d2, 36 forward for ModUp, 8 inverse and 24 forward for
       ModDown, 2 inverse and 22 forward for the rescale: 104 transforms of
       about 4,000 cycles, about 420,000 cycles
   * - Memory traffic of that MUL
     - 48 input limbs (55,296 beats), the key's 2 x 3 x 16 limbs (110,592
       beats), 22 output limbs (25,344 beats written), under 40% of the cycles
   * - Cycle aim of that MUL
     - At most 500,000 cycles from the doorbell to the completion record
   * - Scratchpad of that MUL
     - 113 of 128 slots, resident

Flush
-----

A job stops on the first error, on an abort, or when the expander is done.
The mover tells the dispatcher of every error response as it arrives, on its
own two wires for loads and stores, rather than waiting for the retire of
the micro-op, which for a load comes only after its last row. In the same
way the expander takes a setup read's error from the cycle after its beat.
The first of an error and an abort to reach the expander gives the job's
code, so an abort written after a job has failed does not hide the failure.

The expander's own walks end with the job. A stop returns the plan walk, the
overlap scan and the layer geometry to idle in the cycle in which the
expander leaves the state that waits for them, and the overlap scan also
ends at the plan's done. The setup is never cut short within a read: it ends
at the next read boundary, and the expander waits for it. When a completion
is reported, no walk of the expander is left running, and the next job's
start or the next call's start always finds each walk idle. A job that
drains to idle ends only with no unit error raised. An error that comes with
the last retire turns the drain into a stop, because only a flush clears the
dispatcher's error notice, which would otherwise stop the next job.

When a job stops, the sequencer drops its pending micro-ops and raises flush
to the units. A unit may end its current micro-op early but retires it
exactly once. A micro-op that was already in a unit's issue slot when the
flush began counts as issued, so the unit must still take it while flush is
high and retire it. The mover stops issuing bursts, accepts and discards the
data of every outstanding read and waits for every write response. It takes
a load or store offered during the flush and retires it with no memory
traffic. After flush falls it refuses new micro-ops until its own flush has
ended, because those belong to the next job. The NTT unit
stops new reads, finishes those issued and forgets its twiddle table. The
lanes and the base converter run a flushed micro-op to its end.

A unit reports idle and retires a flushed micro-op only when none of its
values is left in a pipeline, because its clock enable may fall as soon as it
is idle, and a value frozen there would come out in the next micro-op. Each
unit therefore counts what it holds: the NTT unit the reads whose writes have
not settled and the operations inside both twiddle multipliers (the chain
ring has gaps when fewer than eight chains run, so its output valid alone can
be low while values are still inside), the lanes and the converter each row
from its first read to its write, and the mover its bursts, beats and packed
words. The twiddle generator also injects no seed in the first cycle of a
micro-op, because seeds that a stopped micro-op left ready are cleared only
then. Rows that a unit has handed to a scratchpad port before the stop keep
their bank awake until they land (section "Scoreboard").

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
