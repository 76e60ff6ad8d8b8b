External interface
==================

Snooker-FHE is driven through a command ring in device memory. The host writes
64-byte layer descriptors into the ring and moves the ring tail through a
register. The engine fetches descriptors into a 16-entry job queue, checks
each one, runs the jobs one after another and writes one 64-byte completion
record per job into a completion ring. The operands (ciphertexts, plaintexts,
rotation keys, key directory and context) are objects in device memory that
the host prepares and the engine reads and writes through its AXI4 manager.

All multi-byte values in memory are little-endian. Addresses are byte
addresses of 40 bits. Every object base must be 64-byte aligned, and one
64-byte unit of memory is called a beat, because it is exactly one beat of the
512-bit manager port.

Ports
-----

The top level (``snk_top``) has one clock and one reset. Every port but
``qreq_n`` is synchronous to the rising edge of ``clk``.

============== === ===== ==============================================================
Port           Dir Width Meaning
============== === ===== ==============================================================
clk            in  1     Core clock, 450 MHz target
rst_n          in  1     Synchronous reset, active low (see Reset)
s_axil_awvalid in  1     Write address valid
s_axil_awready out 1     Write address ready
s_axil_awaddr  in  12    Write byte address
s_axil_awprot  in  3     Protection type (register port ignores it)
s_axil_wvalid  in  1     Write data valid
s_axil_wready  out 1     Write data ready
s_axil_wdata   in  32    Write data
s_axil_wstrb   in  4     Byte strobes
s_axil_bvalid  out 1     Write response valid
s_axil_bready  in  1     Write response ready
s_axil_bresp   out 2     Write response
s_axil_arvalid in  1     Read address valid
s_axil_arready out 1     Read address ready
s_axil_araddr  in  12    Read byte address
s_axil_arprot  in  3     Protection type (register port ignores it)
s_axil_rvalid  out 1     Read data valid
s_axil_rready  in  1     Read data ready
s_axil_rdata   out 32    Read data
s_axil_rresp   out 2     Read response
m_axi_awvalid  out 1     Write address valid
m_axi_awready  in  1     Write address ready
m_axi_awid     out 4     Write ID, always 0
m_axi_awaddr   out 40    Write byte address
m_axi_awlen    out 8     Beats minus one, 0 to 15
m_axi_awsize   out 3     Always 6 (64 bytes)
m_axi_awburst  out 2     Always 1 (INCR)
m_axi_awcache  out 4     Always 0
m_axi_awprot   out 3     Always 0
m_axi_wvalid   out 1     Write data valid
m_axi_wready   in  1     Write data ready
m_axi_wdata    out 512   Write data
m_axi_wstrb    out 64    Byte strobes
m_axi_wlast    out 1     Last beat of a burst
m_axi_bvalid   in  1     Write response valid
m_axi_bready   out 1     Write response ready
m_axi_bid      in  4     Write response ID
m_axi_bresp    in  2     Write response
m_axi_arvalid  out 1     Read address valid
m_axi_arready  in  1     Read address ready
m_axi_arid     out 4     Read ID, always 0
m_axi_araddr   out 40    Read byte address
m_axi_arlen    out 8     Beats minus one, 0 to 15
m_axi_arsize   out 3     Always 6 (64 bytes)
m_axi_arburst  out 2     Always 1 (INCR)
m_axi_arcache  out 4     Always 0
m_axi_arprot   out 3     Always 0
m_axi_rvalid   in  1     Read data valid
m_axi_rready   out 1     Read data ready
m_axi_rid      in  4     Read data ID
m_axi_rdata    in  512   Read data
m_axi_rresp    in  2     Read response
m_axi_rlast    in  1     Last beat of a burst
irq            out 1     Interrupt, level, high while an enabled interrupt is pending
qreq_n         in  1     QREQn, quiescence request from the power manager, asynchronous
qaccept_n      out 1     QACCEPTn, low while quiescence is accepted
qdeny          out 1     QDENY, high while a request is denied
qactive        out 1     QACTIVE, the engine has work or a register access is waiting
============== === ===== ==============================================================

Register port
~~~~~~~~~~~~~

The register port is an AXI4-Lite subordinate with 32-bit data and a 12-bit
address. It handles one write and one read at a time. The write address and
write data may arrive in either order, but write data is accepted only from
the cycle after the write address is accepted, so a write data beat offered
with or before its address waits at least one cycle. ``s_axil_wready``
therefore depends on no input but ``rst_n``. ``awprot`` and ``arprot`` are ignored, and
address bits [1:0] are ignored.

A register is written whole. A write with ``wstrb`` other than ``4'hF`` changes
nothing and is answered with SLVERR. A write to an unmapped address, a
read-only register, a locked register, or with a value that the register
refuses also changes nothing and is answered with SLVERR. A read of an unmapped
address returns zero with SLVERR. Every other access is answered with OKAY.

Memory port
~~~~~~~~~~~

The memory port is an AXI4 manager. Its rules are these.

============================ ==============================================
Property                     Value
============================ ==============================================
ARID, AWID                   always 0, so read data returns in order
Burst type                   INCR (``axburst`` = 1)
Burst size                   64 bytes (``axsize`` = 6), ``wstrb`` full except where stated
Burst length                 1 to 16 beats (``axlen`` 0 to 15)
4 KiB boundary               never crossed by a burst
Outstanding reads            up to 32 bursts
Outstanding writes           up to 16 bursts
``axcache``, ``axprot``      0 and 0
Response handling            OKAY and EXOKAY are success, SLVERR and DECERR are errors
============================ ==============================================

A read error fails the job with AXI_RD and a write error with AXI_WR (see
Errors). The engine may hold ``rready`` low while its unpack gearbox is full,
so the memory must accept backpressure on the R channel. It holds ``bready``
high while writes are outstanding, and after a reset it holds both ready
signals high for the drain window (see Reset).

Register map
------------

Offsets are byte offsets on the register port. Access types: RO read-only,
RW read and write, W1 write one to act (reads zero), W1C write one to clear.
Reserved bits read as zero and ignore writes, and setting them does not change
the response to a write. In the writable registers they are the bits that no
field names in CTRL, IRQ_ENABLE and IRQ_STATUS, bits [5:0] of RING_BASE_LO
and CPL_BASE_LO, and bits [31:8] of RING_BASE_HI and CPL_BASE_HI.

=========== ================== ====== ============ ===========================================
Offset      Name               Access Reset        Description
=========== ================== ====== ============ ===========================================
0x000       ID                 RO     0x534E4B46   Block identifier ("SNKF" read as bytes 46 4B 4E 53)
0x004       VERSION            RO     0x00010000   Major [31:16], minor [15:0]
0x008       BUILD0             RO     build        Build parameters, see below
0x00C       BUILD1             RO     build        Build parameters, see below
0x010       CTRL               RW     0            Control
0x014       STATUS             RO     0x8          Status (QUIESCENT set until the Q-channel
                                                   first reaches run, see Q-channel)
0x020       RING_BASE_LO       RW     0            Command ring base, address bits [31:6]
0x024       RING_BASE_HI       RW     0            Command ring base, address bits [39:32]
0x028       RING_SIZE          RW     16           Ring entries, a power of two from 2 to 32768
0x02C       RING_HEAD          RO     0            Index of the next entry the engine fetches
0x030       RING_TAIL          RW     0            Index of the next entry the host fills (doorbell)
0x034       CPL_INDEX          RO     0            Ring index of the next completion record
0x038       CPL_BASE_LO        RW     0            Completion ring base, address bits [31:6]
0x03C       CPL_BASE_HI        RW     0            Completion ring base, address bits [39:32]
0x040       IRQ_ENABLE         RW     0            Interrupt enable
0x044       IRQ_STATUS         W1C    0            Interrupt status
0x100       PERF_CYCLES        RO     0            Cycles with a job running (low, high word at 0x104)
0x108       PERF_RD_BEATS      RO     0            Read data beats accepted on the memory port
0x110       PERF_NTT_OFF       RO     0            Cycles with the NTT clock enable off
0x118       PERF_BCONV_OFF     RO     0            Cycles with the base converter clock enable off
0x120       PERF_LANES_OFF     RO     0            Cycles with the lanes clock enable off
0x128       PERF_DMA_OFF       RO     0            Cycles with the mover datapath clock enable off
0x130       PERF_DEAD_BANKS    RO     0            Bank-cycles awake with no live data and no access waiting
0x138       PERF_AWAKE_BANKS   RO     0            Bank-cycles awake
=========== ================== ====== ============ ===========================================

BUILD0 and BUILD1 report the parameters of the build.

=========== ======= =========================================
Register    Bits    Field
=========== ======= =========================================
BUILD0      7:0     LANES (64 in the full build, 8 reduced)
BUILD0      15:8    BANKS
BUILD0      23:16   MAX_LOG_N
BUILD0      31:24   MAX_LIMBS
BUILD1      15:0    BANK_ROWS
BUILD1      23:16   JOB_QUEUE_DEPTH (16)
=========== ======= =========================================

CTRL bits:

====== ============= ====== ==================================================
Bit    Field         Access Meaning
====== ============= ====== ==================================================
0      ENABLE        RW     Fetch and start jobs while set
1      ABORT         W1     Abort the running job and drop the queue
2      CLEAR_ERROR   W1     Leave the halted state after an error
3      PERF_CLEAR    W1     Set every performance counter to zero
====== ============= ====== ==================================================

STATUS bits:

====== ============= ===========================================================
Bits   Field         Meaning
====== ============= ===========================================================
0      BUSY          A job runs or is queued, a ring fetch, an output header write
                     or a record write is in flight, or an error is being handled
1      RUNNING       A job has been handed to the sequencer and has not completed
2      HALTED        An error has been posted and not yet cleared
3      QUIESCENT     ``qaccept_n`` is low: a quiescence request was accepted, or
                     the engine has not yet left Q_STOPPED or Q_EXIT after a
                     reset
12:8   QUEUE_LEVEL   Jobs in the queue, 0 to 16, the running job not counted
19:16  ERROR         Code of the posted error (see Errors), 0 when not halted
====== ============= ===========================================================

IRQ_ENABLE and IRQ_STATUS bits:

====== ======= ================================================================
Bit    Field   Set when
====== ======= ================================================================
0      DONE    The write response of the completion record of a job whose
               descriptor has the IRQ flag arrives, whatever the job's code and
               whether the response is OKAY or an error
1      ERROR   An error has been posted (HALTED rises)
====== ======= ================================================================

A record write that fails therefore sets DONE, if the job has the IRQ flag,
as well as the ERROR of the AXI_WR that it posts.

``irq`` is high while ``IRQ_STATUS & IRQ_ENABLE`` is nonzero. It is driven from
a register, so it follows a change of either register one cycle later.

Locked registers
~~~~~~~~~~~~~~~~

RING_BASE_LO, RING_BASE_HI, RING_SIZE, CPL_BASE_LO and CPL_BASE_HI are locked
while CTRL.ENABLE is set or STATUS.BUSY is set. A write to a locked register
is answered with SLVERR and changes nothing. A write of a value to RING_SIZE
that is not a power of two from 2 to 32768 is refused in the same way. An
accepted write to RING_SIZE also sets RING_HEAD, RING_TAIL and CPL_INDEX to
zero. A write to RING_TAIL of a value not below RING_SIZE is refused.

Performance counters
~~~~~~~~~~~~~~~~~~~~

Each counter is 64 bits wide and is read as two words, low at the offset in
the table and high at the offset plus 4. Every counter counts only in cycles
in which STATUS.RUNNING is set, and PERF_CYCLES counts exactly those cycles,
so it equals the sum of the cycles fields of the records of the jobs that ran
since the last PERF_CLEAR. A counter shows an event two cycles after it. The bank
counters add the number of banks in the stated condition every cycle, so a
layer that keeps 29 banks awake for 1,000 cycles adds 29,000 to
PERF_AWAKE_BANKS.

To read a consistent value, read the low word first and then the high word. A
read of any low word copies the high word of the same counter, as it stands in
that cycle, into one shared holding register, and a read of any high word
returns that holding register. Two low-word reads with no high-word read
between them therefore lose the first high word.

Command ring
------------

The command ring is RING_SIZE entries of 64 bytes at RING_BASE, one descriptor
an entry, so entry ``i`` lies at ``RING_BASE + 64*i``. RING_HEAD and RING_TAIL
are entry indices below RING_SIZE. The ring is empty when they are equal. The
host may fill at most RING_SIZE - 1 entries, so it must not move the tail onto
the head. While the engine is enabled and not halted, the host moves RING_TAIL
only forward. While it is halted, or disabled and idle, RING_TAIL may be
written with any index below RING_SIZE.

To submit jobs, the host writes descriptors at entries ``TAIL`` onward, wrapping
from RING_SIZE - 1 to 0, and then writes the new tail to RING_TAIL. That write
is the doorbell. While CTRL.ENABLE is set and the engine is not halted, the
engine fetches entries from RING_HEAD up to RING_TAIL while the job queue has
room. It reads up to 16 consecutive entries in one burst and never wraps
within a burst. RING_HEAD advances past an entry when its descriptor has
entered the job queue, so the host may reuse every entry before RING_HEAD.
Besides the 16 queued jobs the engine holds one job in hand (being handed to
the sequencer, running, or waiting for its record), so RING_HEAD runs at most
17 entries ahead of CPL_INDEX.

For example, with RING_SIZE 8, RING_HEAD 6 and the host writing 3 to RING_TAIL,
entries 6, 7, 0, 1 and 2 are fetched (as at least two bursts, 6..7 and 0..2),
and RING_HEAD ends at 3.

Completion ring
~~~~~~~~~~~~~~~

The completion ring has one 64-byte record slot per command ring entry, at
CPL_BASE, so the record of the job fetched from entry ``i`` is written at
``CPL_BASE + 64*i``. Records are written in ring order, one per fetched
descriptor, whether the job ran, failed its checks or was cancelled.
CPL_INDEX is the ring index of the next record to be written. It advances
when the write response of a record arrives, so every slot before CPL_INDEX
holds its record in memory unless AXI_WR has been posted. When CPL_INDEX
equals RING_HEAD, every fetched job has its record.

========= ======== ====== ====================================================
Offset    Field    Type   Meaning
========= ======== ====== ====================================================
0         tag      u32    Job tag copied from the descriptor
4         status   u8     Completion code (see Errors), 0 for success
5         level    u8     Level of the output ciphertext, 0 unless status is 0
6         valid    u8     Always 1, so the host can clear a slot and poll it
7         reserved u8     0
8         scale    u64    log2 scale of the output as unsigned Q16.32 in bits
                          [47:0], 0 unless status is 0
16        cycles   u32    Cycles in which the job ran (STATUS.RUNNING set),
                          saturating. It is 0 exactly for a job failed at
                          the queue head (DESC, ALIGN) or CANCELLED
20        index    u16    Ring index of the descriptor
22        reserved        0 to the end of the record
========= ======== ====== ====================================================

The record is written as one full beat (``wstrb`` all ones). The next job
starts only after the write response of the record of the previous job has
arrived.

When a job ends with status NONE, the command unit first writes the header of
every output ciphertext (see Ciphertext) and only then the record. The header
writes start after every data write of the job has its response. For
ROTSUM they go to ``ct_out + o*out_stride`` for ``o`` from 0 to O - 1 in that
order, and for CONV and MUL to ``ct_out`` alone. Several of them may be outstanding at
once, and the record is written only after every header write has its
response. A job with any other status writes no header.

A header write that fails ends the job with AXI_WR. No further header is
offered after the failed response arrives, although one already offered is
still written. Once every header write in flight has its response, the record
is written with status AXI_WR, and the command unit stops and posts AXI_WR as
for a failed record write (see Errors). For example, a ROTSUM job with O = 3
whose second header write fails writes the header of output 0, the header of
output 1 (which fails) and possibly that of output 2, and then an AXI_WR
record. An abort written while the headers are being written does not change
the job's own result. Its headers and its NONE record are written, and the
queued jobs are then cancelled.

Descriptors
-----------

A descriptor is 64 bytes. The first eight bytes and the address block from
byte 24 are common to every opcode. Addresses are 40-bit values packed into
five bytes each, least significant byte first.
The RTL package and the register header name each field of the descriptor
and of the memory headers after the tables of this document, for example
``DescCtIn`` (bit position) and ``SNK_DESC_CT_IN`` (byte offset) for ct_in.

========= ========== ====== ===============================================
Offset    Field      Size   Meaning
========= ========== ====== ===============================================
0         opcode     1      0x01 CONV, 0x02 ROTSUM, 0x03 MUL
1         flags      1      bit 0 IRQ, bit 1 DEPTHWISE (CONV), bit 2 RESCALE (ROTSUM, MUL)
2         reserved   2      0
4         tag        4      Job tag, copied into the completion record
8         geometry   16     Opcode-specific, see below
24        ws_size    4      Workspace size in bytes, a multiple of 64
28        ctx        5      Context address
33        keydir     5      Key directory address
38        ct_in      5      Input ciphertext address (MUL: input A)
43        ct_out     5      Output ciphertext address (ROTSUM: output 0)
48        weight     5      Weight plaintext base (MUL: input B, named ct_b)
53        ws_addr    5      Workspace address
58        mask       5      Mask plaintext base (CONV), 0 for ROTSUM and MUL
63        reserved   1      0
========= ========== ====== ===============================================

Geometry of CONV (opcode 0x01):

========= ============= ====== ==============================================
Offset    Field         Size   Range
========= ============= ====== ==============================================
8         height        2      power of two, 1 to 2^(MAX_LOG_N-1)
10        width         2      power of two, 1 to 2^(MAX_LOG_N-1)
12        channels_in   2      power of two, 1 to 2^(MAX_LOG_N-1)
14        channels_out  2      power of two, 1 to 2^(MAX_LOG_N-1)
16        gap           2      input packing gap, power of two, 1 to 2^7
18        kernel        1      kernel size, 1, 3, 5 or 7
19        stride        1      1 or 2
20        reserved      4      0
========= ============= ====== ==============================================

In addition, height × width × channels_in and (height/stride) × (width/stride)
× channels_out must each be at most 2^(MAX_LOG_N-1) (the slot count of the
largest ring), stride must not exceed height or width, gap² must not exceed
channels_in, and a DEPTHWISE layer must have channels_in equal to
channels_out. The layer uses "same" padding, so the output is
height/stride by width/stride by channels_out. The meaning of every field
and the order of the rotations are given in the arithmetic specification
(section "Convolution layer").

Geometry of ROTSUM (opcode 0x02), the hoisted weighted rotation sum
``acc_o = sum_r W[o][r] * Rot_r(ct)`` for ``o < O`` and ``r < R``:

========= ============= ====== ==============================================
Offset    Field         Size   Range
========= ============= ====== ==============================================
8         rotations     2      R, 1 to 64
10        outputs       2      O, 1 to 64
12        out_stride    4      bytes between output ciphertexts, multiple of 64
16        w_stride      4      bytes between weight plaintexts, multiple of 64
20        reserved      4      0
========= ============= ====== ==============================================

Output ``o`` is written at ``ct_out + o*out_stride`` and weight ``W[o][r]`` is
read at ``weight + (o*R + r)*w_stride``. Rotation ``r`` is the automorphism
named by entry ``r`` of the key directory. With RESCALE set, every output is
rescaled once at the end.

MUL (opcode 0x03) multiplies the ciphertexts A at ct_in and B at ct_b and
relinearizes the product with the relinearization key named by its one key
directory entry (see the arithmetic specification, section "Multiplication").
Its geometry bytes 8 to 23 are reserved and must be 0. With RESCALE set the
product is rescaled once at the end. When ct_b equals ct_in the job is a
square, and the engine reads that header and every input limb once.

Each input is read at the level in its own header, so limb ``j`` of its
``c_1`` lies after its own ``l + 1`` limbs of ``c_0`` (see Ciphertext). The
job works at level ``ℓ = min(l_A, l_B)`` and reads neither input's limbs above
ℓ. The output is at level ℓ, or ℓ - 1 with RESCALE. Its log2 scale is the sum
of the two input scales, less ``log2 q_ℓ`` with RESCALE, taken modulo 2^48 as
every scale sum of the engine (see the arithmetic specification, section
"Rescale"). A sum that does not fit the 48-bit field therefore wraps, and the
job completes with NONE. For example, inputs at levels 3 and 5 give a job at
level 3 that reads limbs 0 to 3 of each polynomial of both inputs, and
B's ``c_1`` limb 0 at ``ct_b + 64 + 6*LB``.

The output may overlap either input, because every input limb is read before
the first output limb is written.

Checks before a job starts
~~~~~~~~~~~~~~~~~~~~~~~~~~

The command unit checks each descriptor when it reaches the head of the queue
and fails the job without starting it as follows. DESC is checked first.

* DESC: the opcode is not 0x01, 0x02 or 0x03, a flag bit other than those of
  the opcode is set, a reserved field is nonzero (for MUL every geometry byte
  is reserved), the mask field of a ROTSUM or MUL descriptor is nonzero, a
  geometry field is outside its range above, or the layer breaks a size rule
  of Descriptors. The low six bits of out_stride and w_stride are judged by
  ALIGN, not DESC.
* ALIGN: any of the seven addresses, ws_size, or (for ROTSUM) out_stride or
  w_stride has one of its low six bits set. Every address field is checked,
  including those the opcode does not use.

The sequencer checks the context header when it loads it and fails the job
with DESC if log N is below 12 or above MAX_LOG_N, L + 1 is above MAX_LIMBS,
k is 0 or above 32, L + 1 + k is above 64, dnum is 0 or above 4, or alpha is
not ⌈(L+1)/dnum⌉. It then reads the header of the input ciphertext, and for a
MUL that is not a square the header of B after that of A, and fails the job
with DESC if the log_n of a header differs from log N of the context or its
level is above L. Otherwise it fails the job with LEVEL if the job is a ROTSUM
with RESCALE and the input is at level 0, a MUL with RESCALE and ℓ = 0, or a
CONV and the input is below level 2. These checks are made when the input
headers are read, before the key directory is read, so such a job never reads
a directory entry or a key header and cannot end with KEYDIR. A MUL without
RESCALE runs at level 0. A MUL checks A's header for DESC when it arrives,
and B's header is read only if A's passes. LEVEL is judged once both have
arrived, so a read error on B's header ends the job with AXI_RD even when A is
at level 0 and RESCALE is set. A CONV job then fails with DESC if the layer does not
fit the slot count N/2 of the context. CAPACITY (see Capacity) also comes
from the sequencer. In each of these cases no output is written.

Key directory
~~~~~~~~~~~~~

The key directory is a flat list of 16-byte entries with no header, in the
order in which the engine uses the keys, one entry per rotation.

========= ========= ====== ==============================================
Offset    Field     Type   Meaning
========= ========= ====== ==============================================
0         galois    u32    Galois element g, odd, below 2N
4         flags     u32    bit 0 RELIN: the entry names a relinearization
                           key; other bits ignored
8         key       u64    Key object address, bits [39:0]; 0 when g is 1
                           in a ROTSUM or CONV
========= ========= ====== ==============================================

Rotation by ``r`` slots uses ``g = 5^r mod 2N``, conjugation uses
``g = 2N-1``, and rotation by 0 uses ``g = 1`` with no key. The engine reads
the entries in order and compares each Galois element with the one it
expects, and it never searches the directory. For ROTSUM, entry ``r`` is
rotation ``r`` and the expected element is the entry itself, so an entry
fails only if its element is even or not below 2N. For CONV, the list of
expected elements is derived from the geometry in the arithmetic
specification (section "Convolution layer"). The Galois element in the header
of every key object read must equal its directory entry. Any mismatch stops
the job with KEYDIR.

The RELIN bit marks the relinearization key of a MUL, and the key header
carries the same mark (see Rotation key). A MUL reads one entry, which must
have g = 1 and RELIN set, and then the header of the key it names, which must
have galois 1 and RELIN set. A ROTSUM or CONV stops with KEYDIR at an entry
with RELIN set, and at a key header with RELIN set. The cases, each found when
its entry or header is read:

====================================== ==================
Case                                   Outcome
====================================== ==================
MUL entry with RELIN clear             KEYDIR at the entry
MUL entry with g other than 1          KEYDIR at the entry
MUL key header with galois other than  KEYDIR at the header
1, or with RELIN clear
ROTSUM or CONV entry with RELIN set    KEYDIR at the entry
ROTSUM or CONV key header with RELIN   KEYDIR at the header
set
====================================== ==================

A ROTSUM or CONV reads no key header for an entry with g = 1, so an entry with
RELIN clear and g = 1 there never reads the key it names. The key address of
a MUL entry is not checked, and the header is read from whatever it names.
Only bit 0 of the entry's flags and of the key header's flags has a meaning,
and the other bits are ignored.

Memory objects
--------------

Every object starts at a 64-byte aligned base with one 64-byte header, and
its data starts at ``base + 64``. Coefficients are 36-bit values packed with
no padding: coefficient ``k`` of the data occupies stream bits ``36k`` to
``36k + 35``, where stream bit ``b`` is bit ``b mod 8`` of byte ``b/8`` from
the data start. A limb of N coefficients is ``N*4.5`` bytes, a whole number of
beats for N of 2^12 and above, so every limb starts on a beat. Unused header
bytes are zero and are ignored on read. Limbs of ciphertexts, plaintexts and
keys are in evaluation form with canonical residues below their prime.

Below, ``LB = N*9/2`` is the size of one limb in bytes.

Ciphertext
~~~~~~~~~~

========= ========= ====== =============================================
Offset    Field     Type   Meaning
========= ========= ====== =============================================
0         log_n     u8     log2 N
1         level     u8     level l, the ciphertext has l + 1 limbs
2         flags     u16    0 (written as 0, ignored on read)
8         scale     u64    log2 scale, unsigned Q16.32 in bits [47:0]
========= ========= ====== =============================================

Limb ``j`` of polynomial ``c_p`` (p = 0 or 1) lies at
``base + 64 + (p*(l+1) + j)*LB``.

The engine writes the header of an output ciphertext as one full beat
(``wstrb`` all ones) after the job's limbs and before its completion record,
and only when the job succeeds (see Completion ring). It holds the ring
degree of the job and the level and scale of the output, which are the same
as in the record. Every other byte is zero.

Plaintext
~~~~~~~~~

========= ========= ====== =============================================
Offset    Field     Type   Meaning
========= ========= ====== =============================================
0         log_n     u8     log2 N
1         q_limbs   u8     number of Q limbs, l + 1
2         p_limbs   u8     number of special limbs, 0 or k
8         scale     u64    log2 scale, unsigned Q16.32 in bits [47:0]
========= ========= ====== =============================================

The Q limbs 0 to q_limbs - 1 follow the header, then the special limbs. Limb
``j`` lies at ``base + 64 + j*LB``. Weight plaintexts that are applied before
ModDown carry the special limbs.

Each call that has weights reads the header of its first weight plaintext.
For a ROTSUM that is ``W[0][0]``. For the kernel call of a CONV job it is
``U_(0,0)``, the first weight of the layer, and for the placement call of
group g it is the first mask of the group, ``M_(g*m)`` (see the arithmetic
specification, section "Weights and masks"). The unit-weight calls read no plaintext. The
job ends with DESC when that header is read if any of these differs from
what the call needs:

======= ===================================================================
Field   Required value
======= ===================================================================
log_n   log N of the context
q_limbs n = ℓ + 1, where ℓ is the level of the call (see Capacity)
p_limbs k when the weights are applied before ModDown (O ≤ R), 0 when they
        are applied after it (O > R)
======= ===================================================================

A ROTSUM's output scale uses the scale of ``W[0][0]``. A CONV job's output
scale uses the scales of ``U_(0,0)`` and ``M_0``, and the scales of later
headers are ignored. The rest of each header is ignored. The check is part of
the call's setup. It comes after the key directory entries and the key
headers of the call and before the capacity tries (see Capacity).
The engine reads no other plaintext header, so software must write every
other weight and mask at the job's ring degree with the limbs that the
arithmetic specification gives.

In a CONV job a bad weight header is found in the setup of the kernel call,
the first call of the job, before any work is issued, so nothing has been
written. A bad mask header of
group g is found in the setup of that group's placement call. By then the
kernel call, the channel sums (or the rescale) of groups 0 to g, and the
placements and adds of groups 0 to g - 1 have run, and they have written
only to the workspace. The output ciphertext is written by the last call of
the layer alone, so neither case writes any of its limbs, and the job writes
no output header. For example, a standard layer with G = 2 and a bad header
at mask ``M_m`` (the first mask of group 1) stops after the kernel call,
the channel sums of both groups and the placement of group 0.

Rotation key
~~~~~~~~~~~~

One key object holds the key of one Galois element, generated at the top
level L.

========= ========= ====== =============================================
Offset    Field     Type   Meaning
========= ========= ====== =============================================
0         galois    u32    Galois element
4         dnum      u8     number of digits
5         top       u8     L
6         special   u8     k
7         flags     u8     bit 0 RELIN: a relinearization key; other bits ignored
========= ========= ====== =============================================

The data holds, for digit ``d`` from 0 to dnum - 1, polynomial ``b`` and then
polynomial ``a``, each as the Q limbs 0 to L followed by the special limbs 0
to k - 1. Limb ``j`` (Q limbs first, then special) of polynomial ``p`` (0 for
b, 1 for a) of digit ``d`` lies at
``base + 64 + ((2*d + p)*(L+1+k) + j)*LB``. At a level below L the engine reads
the digits and limbs it needs and skips the rest.

A relinearization key has the same layout with galois 1 and RELIN set. It
switches ``s^2`` to s (see the arithmetic specification, section "Keys").
Byte 7 was ignored on read before the MUL job existed, so a rotation key
written with bit 0 of that byte set now stops a ROTSUM or CONV with KEYDIR.

Context
~~~~~~~

The context holds the parameters and constant tables of one ring degree, all
computed by the host. Write ``P = L + 1 + k`` for the number of primes. The
prime index ``j`` runs over the Q primes 0 to L and then the special primes
(index L + 1 + i for special prime i).

========= ========= ====== =============================================
Offset    Field     Type   Meaning
========= ========= ====== =============================================
0         log_n     u8     log2 N
1         top       u8     L, the top level
2         special   u8     k
3         dnum      u8     number of key-switch digits
4         alpha     u8     ⌈(L+1)/dnum⌉, Q primes a digit
========= ========= ====== =============================================

The header is followed by four sections, each starting at the next 64-byte
boundary after the previous one.

1. The prime table at ``base + 64``: P entries of 64 bytes, eight u64 words
   each: q, mu = floor(2^72/q), psi (a primitive 2N-th root of unity), psi^-1,
   N^-1 mod q, log2 q as unsigned Q16.32, and two zero words.
2. The level constants: for level l from 0 to L, for prime index j below P,
   four u64 words (32 bytes), at ``levels + (l*P + j)*32``:

   ====== ============================================================
   Word   Value
   ====== ============================================================
   0      For a Q prime j ≤ l, ``[(Q_d/q_j)^-1] mod q_j`` where Q_d is the
          product of the primes of j's digit at level l (the last digit may
          be short). For a special prime, ``[(P/p_j)^-1] mod p_j``. For a Q
          prime j > l, 0.
   1      P mod prime j (0 for a special prime)
   2      P^-1 mod q_j (0 for a special prime)
   3      q_l^-1 mod q_j for j < l, else 0
   ====== ============================================================

3. The conversion directory: for level l from 0 to L, dnum + 2 entries of
   16 bytes (a u64 table address and a u32 word count, then a zero u32), for
   ModUp digit 0 to dnum - 1, then ModDown, then rescale. An entry that does
   not apply at the level (a digit beyond the level's last digit, or rescale
   at level 0) has address and count zero.
4. The conversion tables themselves, anywhere in memory, each 64-byte aligned
   and named only by the directory.

A conversion table has no header. It is a flat list of 36-bit words packed as
coefficients are: first the S source moduli ``s_0`` to ``s_{S-1}``, then one
group per target prime t, in increasing prime index, of S + 1 words
``[M mod t, (M/s_0) mod t, ..., (M/s_{S-1}) mod t]`` where M is the product
of the sources. The list is padded with zero words to a multiple of 128
words, and the directory's word count includes the padding.

============================== ================================ ==============================================
Conversion                     Sources                          Targets
============================== ================================ ==============================================
ModUp digit d at level l       the Q primes of digit d          every other Q prime of level l, then every special prime
ModDown at level l             the special primes               q_0 to q_l
Rescale at level l             q_l                              q_0 to q_(l-1)
============================== ================================ ==============================================

For example, with L = 11, dnum = 3 (alpha = 4) and k = 4, ModUp of digit 1 at
level 11 has sources q_4..q_7 and targets q_0..q_3, q_8..q_11, p_0..p_3, so
its table holds 4 + 12 × 5 = 64 words, padded to 128.

Workspace
~~~~~~~~~

The workspace is a scratch area of device memory named by ws_addr and
ws_size. The engine may write and read anywhere in it during a job, for
example to spill special-limb accumulators that do not fit the scratchpad.
Its content is undefined after the job. A job that needs more workspace than
it has fails with CAPACITY, by the rule of the next section. A ws_size of 0
is legal.

Capacity
--------

The sequencer runs a job as one or more calls, each a hoisted rotation sum.
Before a call emits any work, it places the call's buffers in the
scratchpad in whole limb slots. It first tries to keep every buffer
resident. If they do not fit, a keyed call tries again with some of them
kept in the workspace (spilled), and the last try is the streamed placement,
which keeps only what the current limb needs and loads the rest from device
memory as its limb comes up. On both builds of this release every call within
the ranges of the descriptor and the context fits streamed, so a job ends
with CAPACITY only when its workspace is too small, or when a CONV has G or
m above 64. A build with other parameters has the same property when its
scratchpad holds, at each N it supports, at least the slots of the largest
streamed placement at J = 1 (table below). The outcome
depends only on the descriptor, the context header, the input header, the
key directory and the build parameters, as below, where ⌈x⌉ rounds up and
⌊x⌋ rounds down.

Slots
~~~~~

A limb takes ``N/LANES`` rows, which is one slot. The scratchpad has
``S = BANKS*BANK_ROWS / (N/LANES)`` slots, and a bank holds
``b = BANK_ROWS / (N/LANES)`` of them, or b = 1 when a slot is larger than a
bank. To round a slot count up to a bank is to round it up to a multiple of
b.

============ ======= ============== ========== ========= =============
Build        LANES   BANKS x ROWS   N          S         b
============ ======= ============== ========== ========= =============
full         64      64 x 512       2^12       512       8
full         64      64 x 512       2^14       128       2
full         64      64 x 512       2^16       32        1
reduced      8       8 x 4096       2^12       64        8
============ ======= ============== ========== ========= =============

Call parameters
~~~~~~~~~~~~~~~

A call has a level ℓ, R rotations and O outputs. The context gives k, dnum
and alpha. From these:

* ``n = ℓ + 1`` Q limbs and ``D = ⌈n/alpha⌉`` digits;
* A is true when ``O > R`` (the weights are applied after ModDown), and
  ``I = min(O, R)``;
* U is true for a unit-weight call, and Z for a call that rescales;
* the call is keyed when at least one of its directory entries has a Galois
  element other than 1, so a conjugation (2N - 1) makes a call keyed, and a
  call whose entries are all 1 is not. The call of a MUL is keyed, because
  its one term has a key, although its Galois element is 1;
* M is true for the call of a MUL;
* the key ring needs ``F = 2*D`` entries, plus O when neither A nor U holds;
* T is 1 when each of the dnum + 2 word counts of the conversion directory
  at level ℓ is at most N/8, and 6 otherwise. For a context laid out as in
  Context, the count of a table with s sources and t targets is
  ``s + t*(s+1)`` rounded up to a multiple of 128, an entry that does not
  apply counts 0, and ModUp digit d at level ℓ has
  ``s = min((d+1)*alpha, n) - d*alpha`` sources.

Pools
~~~~~

============================= ============== ====================
Pool                          Resident       Spilled
============================= ============== ====================
Temporaries                   2              2
Outputs before the rescale    2*O*n if Z     same, or 1 once the
                                             outputs spill
c0 and c1, each               n              n
d1 if M                       n              n
Conversion tables             T              T
Key ring                      2*F            2*F
Weight products               4 unless A     4 unless A or U
                              or U
Q-limb accumulators           4*I            2*I
Store staging                 2              2
ModDown results               2*I if A       2*I if A
c1 in coefficient form        n              alpha
Digits                        2*D            2*D
Special accumulators          2*I*k          max(2*I, k)
Transform outputs             2              2
Rescale staging               1 if Z         1 if Z
NTT scratch                   1              1
============================= ============== ====================

A resident placement adds up, in order: temporaries, c0, c1, d1, tables, key
ring, weight products, Q-limb accumulators, outputs, store staging and
ModDown results. It rounds up to a bank, adds c1 in coefficient form, digits,
special accumulators, transform outputs and rescale staging, rounds up to a
bank again and adds the NTT scratch.

A spilled placement adds up temporaries and outputs, and calls the result
minus one the last source slot e. It adds c0, c1, d1, tables, key ring, weight
products, Q-limb accumulators, store staging, ModDown results, c1 in
coefficient form and special accumulators, which gives the running total s.
If ``⌊s/b⌋ = ⌊e/b⌋``, s is rounded up to ``b*⌈s/b⌉``, and otherwise it is
kept. It then adds the NTT scratch, rounds up to a bank, and adds digits,
transform outputs and rescale staging. For example, with b = 8, e = 129 and
s = 134 both lie in bank 16, so s becomes 136 and the NTT scratch takes slot
136.

A placement fits when its total is at most S.

Streamed placement
~~~~~~~~~~~~~~~~~~

The streamed placement keeps in the scratchpad only what the current limb of
the extended basis needs and loads the rest from device memory when its limb
comes up (see the *Microarchitecture* document, section "Streamed
placement"). It runs the I accumulators of a call in H groups of at most J
accumulators, and each group walks every limb again. With the weights
before ModDown a group is a set of outputs, and with the weights after
ModDown a set of rotations. Keys and weights pass through a ring of blocks
of 4096 coefficients, which holds two sets of F_J blocks. F_J is 2*D for a
keyed call and 0 otherwise, plus J when neither A nor U holds, or plus 1 when
A holds.

=========================== ===============================================
Pool                        Streamed
=========================== ===============================================
Temporaries                 1
Outputs before the rescale  1 if Z
c0                          1
c1                          1 unless keyed
d1                          1 if M
Conversion tables           T if keyed or Z
Source ring                 2 if keyed
ModUp partial sum           1 if keyed
ModDown partial sums        2*J if keyed
Block ring                  ``⌈2*F_J*4096/N⌉``
Weight products             2 unless A or U, and 4 instead of 2 at N = 2^12
Accumulators                2*J
Store staging               2
Digits                      D if keyed
Transform outputs           1
Rescale staging             1 if Z
NTT scratch                 1
=========================== ===============================================

A streamed placement adds up, in order: temporaries, outputs, c0, c1, d1,
tables, source ring, ModUp and ModDown partial sums, block ring, weight
products, accumulators and store staging. It rounds up to a bank, adds
digits, transform outputs and rescale staging, rounds up to a bank again and
adds the NTT scratch. It fits when its total is at most S and F_J is at most
12. Once J is chosen, the engine may spend the slots that are left on more
ModDown targets and a second digit buffer (see the *Microarchitecture*
document, section "Streamed placement"). These change neither the result,
the workspace nor the outcome.

J_max is the largest J from 1 to I with which the streamed placement fits.
The call runs in ``H = ⌈I/J_max⌉`` groups of ``J = ⌈I/H⌉`` accumulators,
and the last group takes those that are left. For example, I = 8 and
J_max = 3 give H = 3 groups of 3, 3 and 2.

With J = 1 every call within the ranges of the descriptor and the context
fits, as the largest streamed placement at J = 1 shows:

======== ===== ===== ====================
Build    N     S     Largest at J = 1
======== ===== ===== ====================
full     2^12  512   49
full     2^13  256   41
full     2^14  128   27
full     2^15  64    25
full     2^16  32    24
reduced  2^12  64    49
======== ===== ===== ====================

The call of a MUL, with its d1 slot, is never larger than these.

Order of the tries
~~~~~~~~~~~~~~~~~~

1. If ``F <= 12``, the resident placement is tried. If it fits, the call
   runs with no workspace.
2. Otherwise, if the call is keyed and ``F <= 12``, the spilled placement is
   tried, and again with the outputs spilled when Z holds. If one fits, the
   call runs with it.
3. Otherwise the streamed placement is tried. If it does not fit with J = 1,
   which cannot happen on the full build or on the reduced build at
   N = 2^12, the call ends with CAPACITY.
4. The call ends with CAPACITY when its workspace limbs (next section), at
   N*9/2 bytes a limb, take more than the workspace left to it. Otherwise it
   runs.

These checks come after every other check of the call's setup (the context,
the input header, the key directory, the key headers and the weight header),
so a DESC, LEVEL, KEYDIR or AXI_RD found there ends the call first. A ROTSUM
with RESCALE whose input is at level 0 therefore ends with LEVEL, never with
CAPACITY.

Workspace of a call
~~~~~~~~~~~~~~~~~~~

A call that runs resident needs no workspace. A spilled call needs
``n + 2*I*k`` limbs, plus ``2*O*n`` when the outputs spilled. A streamed
call needs these:

=================================== ============================================
Limbs                               When
=================================== ============================================
``n + 2*J*k``                       the call is keyed
``2*O*n``                           Z holds, or A holds and H > 1
``D*k + (D-1)*n``                   the call is keyed and H > 1
``2*n``                             the call copies its input
=================================== ============================================

A streamed call with Z never copies its input. Without Z, a call with A or
with H = 1 copies it when an output meets the input (their bytes overlap)
and starts at another address than ct_in, and any other call copies it when
any output meets the input. Output o spans the size of a ciphertext at the
output level from ``ct_out + o*out_stride``, and the input spans its own
size from ct_in. The calls of a CONV job read their inputs from ct_in or
the workspace and write to the workspace or ct_out, so they copy only when
software places those objects so that they meet.

Rotation sum jobs
~~~~~~~~~~~~~~~~~

A ROTSUM job is one call at the level of the input, with the R and O of the
descriptor, U false and Z the RESCALE flag. The whole workspace (ws_size) is
left to it.

Convolution jobs
~~~~~~~~~~~~~~~~

A CONV job first checks its geometry (see the arithmetic specification,
section "Convolution layer", for G, m and the copies p and p_o). With the
input at level ℓ, the layer's own workspace is ``(G + 4) * E`` bytes, where
``E = 64 + 2*(ℓ+1)*N*9/2`` is the size of a ciphertext at level ℓ. The job
ends with CAPACITY before its first call if G or m is above 64, and
otherwise if ``(G + 4) * E`` is above ws_size. These come after the DESC and
LEVEL checks of the context, the input header and the geometry.

The calls then run in this order, and the first that fails ends the job.
Each call leaves ``ws_size - (G + 4) * E`` bytes of workspace to its own
limbs.

======================== ========= ======= ======= ====== ======= ====================
Call                     Level     R       O       U      Z       Keyed
======================== ========= ======= ======= ====== ======= ====================
Kernel                   ℓ         f²      G       no     no      when a kernel
                                                                  rotation is not 0
For each group: channel  ℓ         2       1       yes    last    yes
sums, 2·log2(gap) +                                       one
log2(t_i) of them
For each group with no   ℓ         1       1       yes    yes     no
channel sum: rescale
For each group:          ℓ - 1     m       1       no     no      when a placement
placement                                                         rotation is not 0
Replication, log2(p_o)   ℓ - 1     2       1       yes    last    yes
calls                                                     one
With no replication:     ℓ - 1     1       1       yes    yes     no
final rescale
======================== ========= ======= ======= ====== ======= ====================

A depthwise layer has no channel sum, so every group takes the rescale call.
The add of a placement into z takes no placement of its own and never ends
with CAPACITY.

Multiplication jobs
~~~~~~~~~~~~~~~~~~~

A MUL job is one call at level ℓ = min(l_A, l_B) with R = 1, O = 1, U true,
Z the RESCALE flag and M, so it is keyed, I = 1 and A is false. The whole
workspace is left to it. When the call runs streamed, the engine first
writes d0, d2 and d1 of every Q limb to the workspace (see the arithmetic
specification, section "Multiplication"), and the call reads them from
there. With W the call's own workspace limbs (section "Workspace of a
call"), limb j of d0 is at ``ws_addr + (W + j)*LB``, of d2 at
``ws_addr + (W + n + j)*LB`` and of d1 at ``ws_addr + (W + 2*n + j)*LB``, so
the call needs W + 3n limbs, and step 4 of the order of the tries compares
that figure with ws_size. The call's input is in the workspace, which no
output may meet (see the table of meeting requests), so it never copies
its input.

Workspace of a job
~~~~~~~~~~~~~~~~~~

Write W for the workspace limbs of a call (section "Workspace of a call").
A ROTSUM job needs ``W * N*9/2`` bytes for its one call. A MUL job needs
``W * N*9/2`` bytes when its call runs resident or spilled, and
``(W + 3*n) * N*9/2`` when it runs streamed. A CONV job needs
``(G + 4) * E`` bytes for the layer and, beyond that, the largest
``W * N*9/2`` of its calls, because the calls run one after another.
CAPACITY comes only from a ws_size below this figure, or from G or m above
64 in a CONV job. No job within the ranges needs more than about 2.8 GB (a
CONV at N = 2^16 with G = 64 at level 31), so a large enough ws_size always
exists.

Examples
~~~~~~~~

A ROTSUM at N = 2^12 with ℓ = 31 (n = 32), k = 12, dnum = 3 (alpha = 11),
R = 3, O = 2 and RESCALE has D = 3, I = 2, F = 8 and T = 1 (its largest
table count is 512 = N/8). The resident placement is
2 + 32 + 32 + 1 + 16 + 4 + 8 + 128 + 2 + 0 = 225, rounded up to 232, then
+ 32 + 6 + 48 + 2 + 1 = 321, rounded up to 328, then + 1 = 329 slots.

* On the full build S = 512 and b = 8, so the call runs resident and needs no
  workspace.
* On the reduced build S = 64 and b = 8. The spilled placement takes 257
  slots and the one with the outputs spilled 2 + 1 + 32 + 32 + 1 + 16 + 4 +
  4 + 2 + 0 + 11 + 12 = 117 (bank 14, not that of slot 2), then + 1 = 118,
  rounded up to 120, then + 6 + 2 + 1 = 129 slots. That does not fit
  either, so the call is placed streamed, with F_J = 6 + J. The streamed
  placement takes 41 slots with J = 1 and 49 with J = 2, so J_max = 2,
  H = 1 and J = 2. The call needs ``32 + 2*2*12 + 2*2*32 = 208`` limbs,
  3,833,856 bytes, of workspace, and ends with CAPACITY with less.

On the reduced build a ROTSUM at N = 2^12 with ℓ = 4, k = 3, dnum = 2
(alpha = 3), R = 4, O = 2 and no rescale takes 65 slots resident and 54
spilled, so it runs spilled and needs ``5 + 2*2*3 = 17`` limbs, 313,344
bytes, of workspace. With a smaller ws_size it ends with CAPACITY.

On the full build at N = 2^16, a ROTSUM with ℓ = 31, k = 12, dnum 3, R = 8
keyed rotations, O = 8, out_stride equal to the ciphertext size and ct_out
equal to ct_in has I = 8, D = 3 and T = 1. The streamed placement takes 29
slots with J = 3 and 33 with J = 4, so J_max = 3 and the call runs in H = 3
groups of 3, 3 and 2 outputs. Output 0 meets the input and H > 1, so the call
copies its input. It needs ``32 + 72 + (36 + 64) + 64 = 268`` limbs,
79,036,416 bytes. With O = 2 instead, J_max = 2 and H = 1, and the only
output that meets the input starts at its address, so the call makes no copy
and needs ``32 + 2*2*12 = 80`` limbs. With O = 8 and RESCALE, the call runs
in the same three groups (J = 3 takes 31 slots and J = 4 takes 35) and makes
no copy, so it needs ``32 + 72 + 512 + 100 = 716`` limbs, 211,156,992 bytes.

A MUL on the full build at N = 2^14 with ℓ = 11 (n = 12), k = 4, dnum 3
(alpha = 4) and RESCALE has D = 3, F = 6 and T = 1. Its resident placement is
2 + 12 + 12 + 12 + 1 + 12 + 0 + 4 + 24 + 2 + 0 = 81, rounded up to 82 (b = 2),
then + 12 + 6 + 8 + 2 + 1 = 111, rounded up to 112, then + 1 = 113 of 128
slots, so it runs resident and needs no workspace. The same MUL at ℓ = 31
with k = 12 and dnum 3 on the reduced build at N = 2^12 fits neither
resident nor spilled. Streamed at J = 1 (F_J = 6, T = 1) it takes
1 + 1 + 1 + 0 + 1 + 1 + 2 + 1 + 2 + 12 + 0 + 2 + 2 = 26, rounded up to 32,
then + 3 + 1 + 1 = 37, rounded up to 40, then + 1 = 41 of 64 slots. It needs
``32 + 2*12 + 2*32 + 3*32 = 216`` limbs, 3,981,312 bytes, of workspace.

A call with its weights after ModDown takes no weight products at any N.
For example, a ROTSUM on the reduced build at N = 2^12 with ℓ = 31, k = 20,
dnum = 4 (alpha = 8), R = 8 keyed rotations and O = 9, whose outputs do not
meet its input, has A, I = 8, D = 4, F_J = 9 and T = 6 (its ModDown table
has 768 words). The streamed placement takes 49, 49, 57 and 57 slots with
J = 1 to 4 and 65 with J = 5, so J_max = 4, H = 2 and J = 4. The call needs
``32 + 2*4*20 + 2*9*32 + (4*20 + 3*32) = 944`` limbs, 17,399,808 bytes, of
workspace.

A standard CONV on the full build at N = 2^16 from 32x32x32 to 32x32x32
with kernel 3, stride 1, gap 1, input level 31, k = 12 and dnum 3 has
p = 1, G = 32 and m = 1. Its largest call is the kernel call (R = 9,
O = 32, so A holds and I = 9), with J_max = 4, H = 3 and J = 3, which needs
``32 + 72 + 2048 + 100 = 2252`` limbs. The job needs
``36 * 18,874,432 + 2252 * 294,912 = 1,343,621,376`` bytes of workspace.

Errors
------

A job ends with one of the following codes, which appear in its completion
record and, for every code but 0, in STATUS.ERROR once posted.

===== ========== ================================================ ====================================================
Code  Name       Cause                                            Outcome
===== ========== ================================================ ====================================================
0     NONE       success                                          output written
1     DESC       descriptor, context or header field out of range job not started (queue head), no work issued
                                                                  (sequencer), or stopped at a plaintext header
2     ALIGN      address or size not a multiple of 64             job not started
3     CAPACITY   the plan cannot fit, even with the workspace     no work issued, or stopped before a call
4     LEVEL      the layer needs more levels than the input has   no work issued
5     KEYDIR     a key directory or key header mismatch           job stopped
6     AXI_RD     SLVERR or DECERR on a read                       job stopped after draining
7     AXI_WR     SLVERR or DECERR on a write                      job stopped after draining
8     ABORT      CTRL.ABORT written                               running job stopped
9     CANCELLED  a job in the queue behind an error or abort      job not started
10    INTERNAL   a micro-op that names no execution unit          job stopped after draining
===== ========== ================================================ ====================================================

INTERNAL marks a fault inside the engine. The sequencer builds every
micro-op with one of its five units, so no job ends with INTERNAL unless the
hardware is faulty. The dispatcher holds such a micro-op, takes no further
micro-ops and ends the job, so it is never lost without a code.

A stopped job leaves its output undefined. The engine reaches a stopped
state only after every transaction it issued has completed, so no response
of a stopped job arrives after its record.

When a job ends with a code other than NONE, the command unit stops fetching
and starting jobs. It writes that job's record, then writes a CANCELLED
record for every job still in the queue in queue order, waits for any ring
fetch in flight and discards its data (RING_HEAD does not advance for it), and
only then posts the error: STATUS.HALTED is set, STATUS.ERROR takes the code
and IRQ_STATUS.ERROR is set. Nothing is fetched or started until software
writes CTRL.CLEAR_ERROR, which clears HALTED and ERROR. Entries from RING_HEAD
to RING_TAIL are left in the ring and are fetched after the clear. To drop
them, software writes the value of RING_HEAD to RING_TAIL before clearing.

A record write that fails is lost, CPL_INDEX still advances past it, and the
command unit stops and posts AXI_WR in the same way, in place of any code it
was about to post, because software never sees the lost record. A ring fetch that fails
also stops the unit: the running job, if any, completes with its own code, the
queued jobs are cancelled, and AXI_RD is posted. RING_HEAD stays at the entry
whose beat failed, so that entry and the rest of the burst are fetched again
after the clear. When several causes meet, the first one to stop the unit is
posted, and in the same cycle a job's own failure goes ahead of a record write
error, a fetch error and an abort, in that order.

Abort
~~~~~

Writing one to CTRL.ABORT while the engine is not halted aborts. The running
job, if any, receives an abort request and ends with the code that the
sequencer returns: its own code if it had already finished or failed, else
ABORT. A job has failed from the cycle after the manager port accepts an
error response to one of its reads or writes, or after the job meets any
other error, even though it still drains before its record is written.
Every job in the queue then gets a CANCELLED record. The failed job's own
code is posted if it had failed, and ABORT otherwise, even when no job was
running. An abort written while halted has no effect.

Reset
-----

``rst_n`` is synchronous and active low. It must be held low for at least 8
cycles. While it is low, the clock enables of every gated domain are forced
on, so every unit sees the reset edges, no port accepts a transfer
(``s_axil_awready``, ``wready`` and ``arready`` are low, ``bvalid`` and
``rvalid`` are low), the manager drives no ``awvalid``, ``wvalid`` or
``arvalid``, and ``qaccept_n`` and ``qdeny`` are low. Each of these is low
from the first cycle of the reset. Reset clears every register of the map to
its reset value and empties the job queue and the completion state. The
Q-channel leaves reset as the Low Power Interface requires (see Q-channel).

The engine can be reset while the interconnect still holds transactions that
it issued. After reset the manager therefore holds ``rready`` and ``bready``
high, discards every read beat and write response that arrives, and issues no
new request until ``snk_pkg::DrainCycles`` (1024) consecutive cycles have
passed with no response. The SoC must bound its response latency below that
window.

A write burst whose address was accepted before reset but whose data was not
all sent is owed its remaining beats, and the interconnect would take the next
burst's beats as those. The mover keeps at most one write burst open on AW and
W at a time. It raises AWVALID together with the first beat only when every
beat of the burst is buffered, and starts the next burst only after the
previous WLAST. The record of the open burst (address pending, beats left,
address and length) is not cleared by an engine reset. After such a reset the
mover first finishes that burst, issuing its address if it was still pending
and then the remaining beats with ``wstrb`` zero and ``wlast`` on the last one,
before any other request. The drain window ends only once that burst is
closed. The mover may raise ``awvalid`` of that burst in the first cycle after
``rst_n`` rises, and ``wvalid`` of its next beat from the second cycle, because
the interconnect was not reset and still waits for them. The AXI rule for a
reset that the interconnect shares (valid only after a rising edge with the
reset high) therefore does not apply.

A reset held low for ``snk_pkg::ColdResetCycles`` (32) or more consecutive
cycles with the clock running is a cold reset and clears the record. The mover
detects it from ``rst_n`` and a 31-stage shift register of its earlier values,
which needs no initial value, and clears the record at the clock edge that ends
the 32nd cycle, so no stale request follows the reset. A power-on reset must therefore last at least 32 cycles, and an engine
reset in mid-traffic, which keeps the interconnect consistent, must last from
``snk_pkg::MinResetCycles`` (8) to 31 cycles. A cold reset may be given in
mid-traffic only together with a reset of the interconnect.

The register port keeps a record of the access it has begun in the same
way: a held write address with its write data if that has arrived, a held
read address, and an owed response with its code and read data. An engine
reset does not clear the record, and a cold reset does. Nothing in the
record changes while ``rst_n`` is low, so the record as the reset found it
decides the outcome. While ``rst_n`` is low the port offers no response.

Outside reset the port reads a register in the cycle after it accepts the
read address and offers the response in the cycle after that. It writes a
register in the cycle after it accepts the write data and offers the
response in the cycle after that. After an engine reset the port finishes
what the record holds, so every access whose address was accepted before the
reset gets exactly one response:

* A response owed before the reset is offered again from the first cycle
  after the release, with the code and data it had. The write it answers
  took effect before the reset, which then cleared it like every register.
* A held read address is read in the first cycle after the release, on the
  registers as the reset left them, and answered in the second.
* A held write address is not carried out. Its write data, if still to
  come, is accepted once the engine has left Q_EXIT or Q_STOPPED (below),
  and the write is then answered with SLVERR and changes nothing. No write
  that software issued before the reset acts on the registers after it,
  because the reset has cleared the ring bases and sizes that it may
  depend on.

Note that an owed ``bvalid`` or ``rvalid`` falls during an engine reset and
rises again after it, although the interconnect is not reset. A protocol
checker on the interconnect side must therefore be told of the engine
reset, as it must for the memory port's valids.

After the release the register port accepts no new address or write data
until ``qaccept_n`` rises. With QREQn high at the release (Q_EXIT) that is
the fourth cycle after it, so a register access offered in the first cycle
after the reset is accepted three cycles later. With QREQn low at the release
(Q_STOPPED) the access waits until QREQn rises and the engine returns to run.

Power
-----

Q-channel
~~~~~~~~~

QREQn passes through a two-stage synchronizer. The Q-channel follows the
states and moves of the AMBA Low Power Interface. When the synchronized QREQn
falls in the run state, the
engine accepts (``qaccept_n`` falls) if it is idle and denies (``qdeny``
rises) otherwise. It is idle when none of the following holds:

* a job is running or queued, or a ring fetch or record write is in flight;
* RING_HEAD differs from RING_TAIL while CTRL.ENABLE is set and the engine is
  not halted;
* an enabled interrupt is pending (``irq`` high);
* a register access is in progress, or ``s_axil_awvalid`` or
  ``s_axil_arvalid`` is high;
* any memory transaction is outstanding, the drain window after a reset has
  not yet passed, or any unit is busy or has work.

While accepted, STATUS.QUIESCENT is set, the register port accepts nothing,
and no fetch or job starts. When QREQn rises again the engine raises
``qaccept_n`` and returns to run. After a denial the engine lowers ``qdeny``
when QREQn rises.

The engine drives ``qaccept_n`` and ``qdeny`` low during reset, as the Low
Power Interface asks of a device in reset. The synchronizer resets to low,
so the engine takes QREQn as low until the pin's own value has passed both
stages. At the release the interface is therefore in Q_EXIT if QREQn is
high, and the engine raises ``qaccept_n`` in the fourth cycle after the
release, or in Q_STOPPED if QREQn is low, and the engine stays quiescent
until QREQn rises and then raises ``qaccept_n`` as after an accept.
``qdeny`` can rise only in Q_REQUEST, which the engine reaches only from
run.

The power manager may reset the engine alone only in Q_RUN or Q_STOPPED,
with the clock running through every cycle of the reset. From Q_RUN it sees
``qaccept_n`` fall in the first reset cycle (Q_EXIT) and rise again after the
release (Q_RUN), and it must not change QREQn meanwhile. From Q_STOPPED it
sees no change, and the engine stays in Q_STOPPED after the release until
QREQn rises. The engine was idle when it accepted, so it owes the
interconnect nothing then. A reset in Q_REQUEST, Q_DENIED or Q_CONTINUE is
not supported, because it would show Q_STOPPED while the engine may still
owe the interconnect the rest of an open write burst or a register
response. ``qactive`` is high during the drain window after every reset, in
Q_STOPPED too, because the mover counts it as memory activity.

``qactive`` is high while any of the conditions above holds. It is also driven
combinationally from ``s_axil_awvalid`` and ``s_axil_arvalid``, because the
SoC may stop the clock while quiescent, and a register access must still
wake it. Besides it, only ``rst_n`` reaches an output through logic. The
manager's valid and ready outputs, the register port's ready and response
valid outputs, ``qaccept_n`` and ``qdeny`` are registers gated with
``rst_n``, so that they are low from the first cycle of a reset, which a
synchronous clear cannot give. Every other output of the memory port comes
straight from a register.

Clock gating and bank sleep
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The NTT unit, the base converter, the lanes with the automorphism unit, and
the mover datapath each run on a gated clock. A domain's clock enable is on
while the domain has work or is busy, and for one cycle after, and is forced
on during reset. A gated domain holds its state while its clock is off.

A scratchpad bank sleeps while it holds no live data and no access to it is
waiting. An access is waiting from the cycle its micro-op reaches the
sequencer's dispatcher until its unit takes it, and the regions the micro-op
names keep the bank live after that. A request that a scratchpad port has
taken also counts as waiting until it is granted, from the cycle after the
port takes it. This covers the rows that a unit had handed over before a stop,
which wait for a waking bank after the flush has cleared every region.
The sleep request (``bank_sleep`` of the power controller, which no port
shows) is asserted in the third consecutive cycle with
neither, and released in the cycle in which either returns, so a bank that is
needed again soon does not go to sleep for one idle cycle. An access to a
sleeping bank is held and the bank wakes. Counted from the cycle in which the
sleep request is released, a held write reaches its array
``snk_pkg::WakeCycles`` + 4 (20) cycles later, and a held read returns its
data ``snk_pkg::WakeCycles`` + 7 (23) cycles later. A sleep request of one or
two cycles does not put the bank to sleep, and only holds its accesses for
as long as it lasts. A request of three cycles or more that comes while the
bank is still waking puts it back to sleep, and the wake starts again from
the next release. A memory write that meets a sleeping bank is delayed and
never lost. None of this is visible at
the ports except as latency and in the performance counters.
PERF_AWAKE_BANKS counts a bank as awake while both of its arrays are awake,
so the wake latency counts as asleep and the three cycles before the arrays
sleep count as awake.

Meeting cases
-------------

These are the cases in which two requests meet on one register or resource.

================================================== ================================================================
Case                                               Outcome
================================================== ================================================================
Doorbell while a ring fetch is in flight           The fetch covers the entries up to the old tail. The new entries
                                                   are fetched by a later burst. Nothing is lost or fetched twice.
Abort in the cycle the running job completes       The job's record carries the code the sequencer returned (NONE if
                                                   it finished first). The queue is still cancelled and ABORT posted.
Abort while a job has already failed               The failed job's code is in its record and is posted, not ABORT,
                                                   also while the job still drains after an error response.
Register write while a job runs                    CTRL, RING_TAIL, IRQ_ENABLE and IRQ_STATUS take effect. The
                                                   locked registers refuse the write with SLVERR.
CLEAR_ERROR while not halted                       No effect. It is not remembered.
CLEAR_ERROR while a job runs                       No effect, because a job never runs while halted.
Clearing ENABLE while a job runs                   The job completes and its record is written. Queued jobs stay
                                                   queued and start when ENABLE is set again.
IRQ_STATUS write-1-to-clear and a new event of the The event wins and the bit stays set.
same bit in one cycle
Memory write to a sleeping bank                    Held until the bank wakes, then written.
RING_BASE or CPL_BASE write while enabled or busy  Refused with SLVERR. The ring is unchanged.
RING_TAIL write of an index at or above RING_SIZE  Refused with SLVERR.
Q-channel request and a register access together   Denied (``s_axil_awvalid`` or ``s_axil_arvalid`` high).
Register access while quiescent                    Held (no ready) until QREQn rises and the engine returns to run.
Write data before or with its write address        Write data waits until the cycle after its address is accepted.
Engine reset with a register access begun          The access gets exactly one response after the reset (see Reset).
Engine reset while QREQn is low                    The engine leaves reset in Q_STOPPED and stays quiescent until
                                                   QREQn rises.
Reads and writes of the register port together     Independent. A read of a register written in the same cycle
                                                   returns either value (order is free).
ROTSUM output over its input (ct_in)               Every output is computed from the input as it was when the job
                                                   started. Each input limb is read before it is overwritten, or the
                                                   input is first copied to the workspace (see Capacity).
MUL output over A or B                             The product of the inputs as they were when the job started. Every
                                                   input limb is read before the first output limb is written.
MUL with ct_b equal to ct_in                       A square. The header and every limb of the input are read once.
Any object of a job over its workspace             Not checked. The outputs are undefined, and a directory entry,
                                                   header or key that the job overwrites can also change its code.
ROTSUM outputs over each other                     The job runs as usual. Each beat that two outputs share holds that
                                                   beat of one of them (order is free), except that the headers are
                                                   written after every data write of the job, so a header wins over
                                                   the data of another output.
ABORT or ENABLE cleared while the drain window     The fetch counts as in flight and is issued when the window
after a reset holds a ring fetch                   ends. After ABORT its data is discarded and ABORT is posted only
                                                   then. With ENABLE clear its entries are queued.
A ring beat arriving in the cycle in which the     The entry is queued and then cancelled, or discarded and fetched
unit stops                                         again after the clear (order is free).
A stop while the queue head is handed to the       The job runs and ends as a running job does at that stop (with
sequencer                                          its own code, or ABORT after an abort), or it is cancelled
                                                   (order is free).
================================================== ================================================================
