=====================
maoming-nfc interface
=====================

This document specifies what is seen at the ports and registers of ``mnf_top``
and what passes between its units. It is written so that a testbench can be
built from it without opening the RTL. Field positions of every internal stream
are defined once, in ``rtl/include/mnf_defs.vh``, and the register addresses in
``rtl/include/mnf_regs.vh`` and ``sw/mnf_regs.h``. The tables here give the
meaning of each field.

Clock and reset
===============

The block has one clock, ``clk``, at 400 MHz, and one synchronous active-low
reset, ``rst_n``. Every flop that holds control state is reset. While ``rst_n``
is low:

* every AXI ``*valid`` output and every AXI ``*ready`` output is low,
* ``s_apb_pready`` is low, so no APB transfer completes.

From the first rising edge of ``clk`` with ``rst_n`` low, every channel holds
all ``ce_n`` high, ``we_n`` and ``re_n`` high, ``cle`` and ``ale`` low, and
``dq_oe`` and ``dqs_oe`` low, and ``irq`` is low. These outputs come from
flops, so in the first cycle of a reset they still show the state before it.

In the first cycle after ``rst_n`` rises the APB port accepts a transfer, and
the registers hold their reset values. No command is fetched until
``CTRL.ENABLE`` and a ring's ``SQ_CTRL.ENABLE`` are set.

The reset also forgets which LUNs a recovery read had left at a read
offset. Dies that are not power cycled with the block keep such an offset,
and firmware must send LUN_SET_FEAT of ``RR_FEAT_ADDR`` with ``RR_DEFAULT``
to every LUN before it reads from them.

A channel soft reset (``CH_CTRL.RESET``) is the second reset. It is described
under `Channel soft reset`_.

Top-level ports
===============

APB4 completer
--------------

================== ===== ========= ==========================================
Port               Width Direction Notes
================== ===== ========= ==========================================
``s_apb_psel``     1     in
``s_apb_penable``  1     in
``s_apb_pwrite``   1     in
``s_apb_paddr``    16    in        byte address, bits 1:0 ignored
``s_apb_pwdata``   32    in
``s_apb_pstrb``    4     in        byte strobes of a write
``s_apb_pprot``    3     in        ignored
``s_apb_prdata``   32    out
``s_apb_pready``   1     out       one wait state at most
``s_apb_pslverr``  1     out       high for an unmapped address
================== ===== ========= ==========================================

A write to a read-only register is ignored without an error. A read of a
write-only field returns zero.

AXI4 manager
------------

The manager has 256-bit data, 64-bit addresses and 5-bit IDs. Every burst is
INCR with ``awsize``/``arsize`` of 5 (32 bytes), at most 128 beats long, and
never crosses a 4 KiB boundary. ``*lock``, ``*cache`` (0011), ``*prot`` (000)
and ``*qos`` (0) are constant. IDs 0 and 1 of each direction serve descriptor
fetches and completion writes, and IDs 2 to 31 serve data. Read data of
different IDs may interleave and responses may return in any order. Write
data is issued in address-channel order, and a burst's ``W`` beats may precede
its ``AW`` handshake.

At most 32 read bursts and 32 write bursts are outstanding. A burst is
outstanding from its address handshake until its ``B`` response or its last
``R`` beat, whatever its ID. Reads keep to the limit because every read ID
carries one burst at a time. Writes need a count, because a write ID of 2 to
31 carries every burst of one DMA-out codeword (the data burst and the
metadata burst, each split at a 4 KiB boundary), so up to four bursts share
the ID and their B responses return in issue order. The manager counts a
write burst from the time it enters the AW output register, and while 32 are
counted it offers no new AW, takes no new completion write or DMA-out burst,
and sends no ``W`` beat of a burst it has not taken. Bursts already taken
finish normally and every ``B`` response frees one count.

Port names follow the AXI4 signal names with prefix ``m_axi_``:
``awid awaddr awlen awsize awburst awlock awcache awprot awqos awvalid awready
wdata wstrb wlast wvalid wready bid bresp bvalid bready arid araddr arlen
arsize arburst arlock arcache arprot arqos arvalid arready rid rdata rresp
rlast rvalid rready``.

An ``SLVERR`` or ``DECERR`` response on a data transfer ends the command with
host-bus status. On a descriptor fetch or completion write it stops the ring
(see `Errors`_).

Interrupt
---------

``irq`` is a level output, high while ``IRQ_STATUS & IRQ_ENABLE`` is nonzero.

PHY channels
------------

Each channel ``c`` (0 to 7) has the ports below. They are flattened into
vectors whose slice for channel ``c`` is ``[c*W +: W]``. A clock cycle carries
four beats of 625 ps. Beat 0 goes first on the pins and uses bit 0 of each
per-beat field and bits 7:0 of each DQ field.

======================= ===== ========= =====================================
Port                    W     Direction Meaning per channel
======================= ===== ========= =====================================
``phy_ce_n``            8     out       CE_n level of each target, per cycle
``phy_cle``             4     out       CLE level per beat
``phy_ale``             4     out       ALE level per beat
``phy_we_n``            4     out       WE_n level per beat
``phy_re_n``            4     out       RE_n level per beat
``phy_dq_oe``           1     out       controller drives DQ this cycle
``phy_dq_out``          32    out       DQ byte per beat
``phy_dqs_oe``          1     out       controller drives DQS this cycle
``phy_dqs``             4     out       DQS level per beat when driven
``phy_ddr``             1     out       0 SDR, 1 NV-DDR3 capture mode
``phy_dly_tap``         32    out       read delay tap of DQ bit i in [4i+3:4i]
``phy_rb_n``            8     in        R/B_n of each target, asynchronous
``phy_dq_in``           32    in        captured read bytes, lane k in [8k+7:8k]
``phy_dq_in_valid``     4     in        lane k holds a captured byte
======================= ===== ========= =====================================

The PHY is a serializer. It puts each output level on the pins for exactly one
beat, in order, and has no state of its own beyond a fixed pipeline delay that
is equal for every output. On the way in it captures one byte for each read
strobe edge and returns it in ``phy_dq_in``:

* In SDR mode the byte is captured at every rising edge of ``RE_n`` (the beat
  at which ``phy_re_n`` goes from 0 to 1).
* In NV-DDR3 mode the byte is captured at every edge of the die's DQS, and
  the die produces one DQS edge for every data transition of ``RE_n`` after
  the read preamble. An NV-DDR3 output burst of more than one byte has an even
  length, and the rise of ``RE_n`` after its last data transition is the
  postamble, which carries no byte.

Captured bytes come back in order. Within a cycle the valid lanes are filled
from lane 0 upward. The delay from the strobe edge to the byte's appearance is
not fixed and is at most 16 cycles, so the controller counts bytes rather than
cycles. The delay tap of each DQ bit shifts its sampling point. Taps outside a
bit's passing window return that bit wrong, which is what read training finds.

Bus cycles
~~~~~~~~~~

The controller builds every ONFI bus cycle from these rules, with each timing
parameter taken from the register set of the channel's current mode. A value
``n`` means ``n`` clock cycles.

* Command cycle: ``cle`` high, ``ale`` low, the opcode on DQ with ``dq_oe``
  high, ``we_n`` low for ``tWP`` cycles and then high for ``tWH`` cycles. CLE
  and DQ hold their values across the whole cycle. The die latches the byte at
  the rising edge of ``WE_n``.
* Address cycle: the same with ``ale`` high and ``cle`` low.
* SDR data input: ``cle`` and ``ale`` low, one byte per ``WE_n`` pulse of
  ``tWP`` low and ``tWH`` high.
* SDR data output: ``RE_n`` low for ``tRP`` cycles and high for ``tREH``
  cycles, one byte per pulse, captured by the PHY at the rising edge.
* NV-DDR3 data input: ``dqs_oe`` high, ``dqs`` low for ``tWPRE`` cycles, then
  one byte per beat with ``dqs`` toggling on every beat, then ``dqs`` low for
  ``tWPST`` cycles. The die latches a byte on every DQS transition. A write
  burst of odd length holds DQS high for at least one beat before the falling
  postamble edge, which latches nothing.
* NV-DDR3 data output: ``re_n`` driven low for ``tRPRE`` cycles, then toggling
  on every beat (one byte per transition), then held high for ``tRPST``
  cycles.

Between a target's last command or address cycle and its first data output the
controller waits ``tWHR``, between the last address cycle and the first data
input ``tADL``, after Change Read Column ``tCCS``, after R/B_n or status ready
``tRR``, after the confirm of an array operation ``tWB`` before the first
status poll, and between ``RE_n`` high and the next ``WE_n`` low ``tRHW``.
``ce_n`` of the target goes low ``tCS`` cycles before its first WE_n or RE_n
edge and stays high at least ``tCH`` cycles between two targets. At most one
``ce_n`` of a channel is low at any time, and while a target's ``ce_n`` is
high no other bus signal is read by it.

Set Features of ``MODE_FEAT_ADDR`` with P1[5:4] = 10b switches the target to
NV-DDR3 ``tITC`` after the latch of P4, and P1[5:4] = 00b back to SDR. Reset
(FFh) leaves a target in NV-DDR3 in NV-DDR3 (ONFI 4), so it is sent with the
timing of the target's current mode. ``tWB`` is waited between a confirm that makes a LUN busy
and the next status command to the target. ``tCH`` applies between CE_n of two
different targets. The delay taps act only in NV-DDR3 capture mode. LUN Get
and Set Features carry the LUN select in bit 0 of their first address cycle.
Suspend and resume take the three row cycles of the LUN. Read DQ training
(62h) takes four address cycles (LUN, invert mask, first and second pattern
byte), and output byte ``n`` is pattern byte ``n mod 2`` XOR the mask.

The die models check each of these parameters against the values the test
programs into the registers, and each parameter's minimum for the current mode
of the die.

Geometry, page and codeword
===========================

A channel has 8 targets of 2 LUNs, so the block serves 128 LUNs. A LUN is
numbered ``channel * 16 + target * 2 + lun_select``. A LUN has up to four
planes. A row address is 20 bits: page in bits 7:0 (256 pages a block) and
block in bits 19:8, whose two low bits select the plane. On the bus the row
address is three address cycles, least significant byte first, with the LUN
select in bit 20. The column address is two cycles.

A page is 18,432 bytes and holds four codewords of 4,608 bytes. Codeword
``k`` starts at column ``4608 * k``. In the buffer a codeword occupies 144
consecutive 256-bit words:

========== ====== ==============================================
Words      Bytes  Content
========== ====== ==============================================
0 to 127   4,096  data, sector ``s`` in words ``16s`` to ``16s+15``
128 to 131 128    metadata, one 16-byte slot per sector
132 to 143 384    LDPC parity, one circulant per word
========== ====== ==============================================

Byte ``b`` of a word is bits ``8b+7:8b``, and word byte order matches the
order on the NAND bus and in host memory. Metadata slot ``s`` is at codeword
byte ``4096 + 16s``. Its bytes 0 to 11 come from firmware and bytes 12 to 15
hold the sector CRC, least significant byte first. The CRC is zlib's CRC-32
(reflected polynomial 0xEDB88320, initial value 0xFFFFFFFF, final inversion)
over the 512 data bytes of the sector followed by the slot's 12 firmware
bytes.

On the host side the data of codeword ``k`` is the 4 KiB at scatter entry
``k`` of the descriptor, and its 128 metadata bytes are at the metadata
pointer plus ``128 * k``. A parity page carries the XOR of its members'
information words, so its CRC slots are not checked on read and not written
by the encoder.

LDPC code
=========

The code is a quasi-cyclic LDPC code with 256-bit circulants and a 12 by 144
base matrix. Columns 0 to 131 carry the information (the 132 words of data
and metadata) and columns 132 to 143 the parity, so codeword word ``j`` is
base column ``j`` and the rate is 132/144 = 0.917.

Each nonzero base entry is a single shifted identity. A shift ``s`` at block
row ``r`` and block column ``j`` contributes ``rotr(x_j, s)`` to the 256-bit
syndrome of row ``r``, where bit ``i`` of ``rotr(x, s)`` is bit ``(i+s) mod
256`` of ``x``. A codeword is valid when all twelve row syndromes are zero.

Information columns have weight four. Parity columns have weight three: a
square parity part whose columns all have even weight has rows summing to
zero and cannot be full rank, so "column weight four" is read as the weight of
the information columns. The parity part is in approximate lower-triangular
form with a gap of ``g`` (two or three, stated by the generated table):

* parity columns ``132`` to ``131+g`` are ``p1``, columns ``132+g`` to 143 are
  ``p2``,
* block rows 0 to ``11-g`` form ``[A B T]`` and rows ``12-g`` to 11 form
  ``[C D E]``,
* ``T`` is lower triangular with a nonzero entry on its diagonal (row ``i``,
  column ``132+g+i``) and none above it.

Encoding solves ``p1 = phi^-1 (E T^-1 A s + C s)`` and then
``p2 = T^-1 (A s + B p1)``, with ``phi = E T^-1 B + D``. ``phi^-1`` is a
``g`` by ``g`` block of dense circulants. A dense circulant with first row
``a`` maps ``x`` to the XOR of ``rotr(x, k)`` over every ``k`` with
``a[k] = 1``.

The matrix comes from ``scripts/ldpc_gen.py`` with a fixed seed. The script
checks girth of at least six, the column weights and a full-rank parity part,
and writes ``rtl/include/mnf_ldpc_tables.vh`` and ``dv/c/mnf_ldpc_tables.h``.
``make test`` reruns it and fails if the committed tables differ.

============================ =================================================
Table                        Content
============================ =================================================
``LDPC_GAP``                 ``g``
``LDPC_COL``                 per column ``j``, four entries of 13 bits at
                             ``[j*52 + e*13 +: 13]``: bit 12 valid, bits 11:8
                             block row, bits 7:0 shift; entries sorted by row
``LDPC_PHI_INV``             ``phi^-1``: entry ``(i, k)`` is the 256-bit first
                             row at ``[(i*g + k)*256 +: 256]``
============================ =================================================

Scrambler
=========

With ``CTRL.SCRAMBLE_EN`` set, every codeword byte on the NAND side is XORed
with a key stream. The stream of codeword ``k`` of row ``r`` starts from the
32-bit state ``s0 = ({r, k[1:0]}) ^ 32'h9E3779B9`` and advances once per four
bytes with xorshift32 (``x ^= x << 13; x ^= x >> 17; x ^= x << 5``). Codeword
bytes ``4i`` to ``4i+3`` are XORed with bytes 0 to 3 of state ``s_i``. The
seed is never zero. Parameter pages, features, status, IDs and training data
are not scrambled.

Registers
=========

Addresses are byte offsets. Every register is 32 bits. Unlisted bits read zero
and ignore writes. An address that is not listed answers with ``PSLVERR``.
Access codes: RW read-write, RO read-only, W1C write one to clear, W1S write
one to set.

Global
------

======== ================= ====== ============= =================================
Offset   Name              Access Reset         Fields
======== ================= ====== ============= =================================
0x0000   ID                RO     0x4D4E4643
0x0004   VERSION           RO     0x00010000
0x0008   CTRL              RW     0             [0] ENABLE, [1] SUSPEND_EN,
                                                [2] SCRAMBLE_EN, [3] ERR_IRQ_NOW
0x000C   STATUS            RO     1             [0] IDLE, no command in flight
0x0010   IRQ_STATUS        W1C    0             [0] CQ, [1] RING_ERR, [2] CH_RESET
0x0014   IRQ_ENABLE        RW     0             same bits
0x0018   ERR_STATUS        W1C    0             [3:0] fetch error of ring r,
                                                [4] completion write error
0x0020   COAL_COUNT        RW     1             [7:0] entries per interrupt
0x0024   COAL_TIMER        RW     0             [23:0] cycles, 0 disables
0x0028   TAGS_FREE         RO     512           [9:0]
0x002C   XOR_CTX_FREE      RO     0xFF          [7:0] context free for reuse
0x0030   CMD_DONE_COUNT    RO     0             [31:0] completions written
======== ================= ====== ============= =================================

Rings
-----

Submission ring ``r`` (0 host read, 1 host write, 2 relocation,
3 maintenance) has its registers at ``0x0100 + 0x20*r``. The completion ring
is at 0x0180.

========= ============= ====== ===== ========================================
Offset    Name          Access Reset Fields
========= ============= ====== ===== ========================================
+0x00     SQ_BASE_LO    RW     0     [31:6] base, 64-byte aligned
+0x04     SQ_BASE_HI    RW     0     [31:0]
+0x08     SQ_SIZE       RW     2     [3:0] log2 of entries, 2 to 12
+0x0C     SQ_WEIGHT     RW     1     [7:0] descriptors per round, 0 counts 1
+0x10     SQ_TAIL       RW     0     [11:0] doorbell, next slot firmware fills
+0x14     SQ_HEAD       RO     0     [11:0] next slot the block fetches
+0x18     SQ_CTRL       RW     0     [0] ENABLE, [1] STOPPED (W1C)
0x0180    CQ_BASE_LO    RW     0     [31:5] base, 32-byte aligned
0x0184    CQ_BASE_HI    RW     0     [31:0]
0x0188    CQ_SIZE       RW     2     [3:0] log2 of entries, 2 to 12
0x0190    CQ_HEAD       RW     0     [11:0] next slot firmware reads
0x0194    CQ_TAIL       RO     0     [11:0] next slot the block writes
0x0198    CQ_CTRL       RW     0     [0] ENABLE, [1] PHASE (RO), [2] STOPPED
                                     (W1C)
========= ============= ====== ===== ========================================

Scheduler
---------

======== ================= ====== ========= ====================================
Offset   Name              Access Reset     Fields
======== ================= ====== ========= ====================================
0x0200   SUSP_MIN_TIME     RW     4000      [23:0] cycles an operation runs
                                            before it may be suspended
0x0204   SUSP_MAX_COUNT    RW     4         [3:0] suspends per operation
0x0208   SUSP_READS        RW     4         [3:0] reads per suspend
0x020C   AGING_LIMIT       RW     400000    [31:0] cycles a write may wait
                                            before it goes ahead of the
                                            reads of its LUN fetched after
                                            it
0x0210   SCHED_CTRL        RW     7         [0] CACHE_READ, [1] CACHE_PROG,
                                            [2] MULTI_PLANE
0x0214   SUSPEND_OPCODE    RW     0x61      [7:0]
0x0218   RESUME_OPCODE     RW     0xD2      [7:0]
0x021C   CACHE_LEAD        RW     7000      [23:0] cycles before the running
                                            cache page's expected end from
                                            which the next page of its
                                            chain may be staged
======== ================= ====== ========= ====================================

Channels
--------

Channel ``c`` has its registers at ``0x0300 + 0x10*c``.

========= ============= ====== ===== ============================================
Offset    Name          Access Reset Fields
========= ============= ====== ===== ============================================
+0x00     CH_CTRL       RW     0     [0] RESET (W1S, reads 1 until done),
                                     [1] DDR (RO, channel in NV-DDR3 mode)
+0x04     CH_STATUS     RO     0     [15:0] LUN failed by timeout
+0x08     CH_DLY_TAP    RW     0     [4i+3:4i] read delay tap of DQ bit i in
                                     force (trained or written)
+0x0C     CH_TRAIN      RO     0     [7:0] bits whose window was found,
                                     [15:8] targets whose last TRAIN found a
                                     window on every bit (passed),
                                     [23:16] targets whose last TRAIN left a
                                     bit without one (failed)
========= ============= ====== ===== ============================================

Timing
------

Each mode has a set of sixteen registers, field ``i`` at ``base + 4*i``, with
the value in bits 7:0 in clock cycles. The SDR set is at 0x0400 and the
NV-DDR3 set at 0x0480. The reset values are SDR timing mode 0 and the NV-DDR3
values of the fastest mode the die models accept, rounded up to whole cycles.

=== ======== ========= ========= ================================================
i   Field    SDR reset DDR reset Use
=== ======== ========= ========= ================================================
0   tCS      28        8         CE_n low to first strobe
1   tWP      20        4         WE_n low
2   tWH      12        4         WE_n high
3   tRP      20        4         SDR RE_n low
4   tREH     12        4         SDR RE_n high
5   tWHR     48        32        WE_n high to RE_n low
6   tADL     80        60        last address to first data input
7   tCCS     200       120       change column to data
8   tRR      16        8         ready to RE_n low
9   tWB      80        40        confirm to first poll
10  tRHW     80        40        RE_n high to WE_n low
11  tCH      8         4         CE_n high between targets
12  tRPRE    0         6         read preamble
13  tRPST    0         4         read postamble
14  tWPRE    0         6         write preamble
15  tWPST    0         4         write postamble
=== ======== ========= ========= ================================================

The long timers are 32-bit cycle counts.

======== ============== ========= ==============================================
Offset   Name           Reset     Use
======== ============== ========= ==============================================
0x0500   LTIM_TR        20000     first status poll after a page read
0x0504   LTIM_TPROG     120000    first poll after a program
0x0508   LTIM_TBERS     800000    first poll after an erase
0x050C   LTIM_TFEAT     400       first poll after Set or Get Features
0x0510   LTIM_TRST      4000      first poll after Reset
0x0514   LTIM_TITC      400       mode switch settle time
0x0518   LTIM_POLL      400       interval between polls
0x051C   LTIM_TIMEOUT   4000000   LUN busy limit
0x0520   MODE_FEAT_ADDR 0x01      [7:0] timing-mode feature address
0x0524   MODE_FEAT_DATA 0x20      [31:0] P1 to P4 of the NV-DDR3 switch
======== ============== ========= ==============================================

Recovery and decoders
---------------------

======== ============== ====== ====== =============================================
Offset   Name           Access Reset  Fields
======== ============== ====== ====== =============================================
0x0600   RR_CTRL        RW     7      [0] RETRY, [1] SOFT, [2] REBUILD
0x0604   RR_FEAT_ADDR   RW     0x89   [7:0] read-offset feature address
0x0608   RR_LEVELS      RW     0      [3:0] retry levels in use, 0 to 15
0x060C   RR_DEFAULT     RW     0      [31:0] P1 to P4 of the default offset
0x0610   RR_LEVEL0..14  RW     0      [31:0] P1 to P4 of level n, at +4n
0x0650   RR_SOFT0..2    RW     0      [31:0] P1 to P4 of soft read n
0x0660   RR_LLR_TABLE   RW     0      [3i+2:3i] 3-bit LLR of read index i
0x0700   BF_MAX_ITER    RW     20     [7:0]
0x0704   MS_MAX_ITER    RW     20     [4:0]
0x0708   MS_NORM        RW     12     [3:0] normalization in sixteenths
======== ============== ====== ====== =============================================

Descriptor
==========

A descriptor is 64 bytes in a submission ring, read as sixteen
little-endian dwords.

======= ======== ===================================================
Dword   Bits     Field
======= ======== ===================================================
0       7:0      opcode
0       15:8     flags: [0] XOR, [1] NO_CRC, [2] IRQ_NOW, [3] NO_RCV,
                 [4] CACHE (reserved)
0       31:16    CID, returned in the completion
1       2:0      channel
1       5:3      target
1       6        LUN select
1       11:8     codeword mask
1       18:16    XOR context
1       31:24    feature address
2       19:0     row address
3       2:0      destination channel (move), parity channel (READ
                 with XOR)
3       5:3      destination target (move), parity target (READ with
                 XOR)
3       6        destination LUN select (move)
4       19:0     destination row address (move)
4       31:0     stripe dies 0 to 31 (READ with XOR, REGEN_PARITY)
5       31:0     feature data P1 to P4, P1 in bits 7:0; stripe dies
                 32 to 63 (READ with XOR, REGEN_PARITY)
5       5:0      die of the source stripe's parity page (MOVE with
                 XOR)
6, 7    63:0     metadata pointer, 32-byte aligned; source stripe dies
                 0 to 63 (MOVE with XOR)
8 to 15 4 x 64   scatter entries 0 to 3, 32-byte aligned
======= ======== ===================================================

================ ====== ========================================================
Opcode           Value  Meaning
================ ====== ========================================================
READ             0x01   read the codewords in the mask to their scatter entries
PROGRAM          0x02   program a full page (mask must be 0xF)
ERASE            0x03   erase the block of the row address
MOVE             0x04   read source, decode, re-encode, program destination
PROG_PARITY      0x05   program the XOR context as a parity page
REGEN_PARITY     0x06   rebuild a context from the stripe's members
RESET            0x10   Reset (FFh) to the target
SET_FEAT         0x11   Set Features, data from dword 5
GET_FEAT         0x12   Get Features, data in the completion
LUN_SET_FEAT     0x13   LUN Set Features
LUN_GET_FEAT     0x14   LUN Get Features
PARAM_PAGE       0x15   read 768 bytes of parameter page to scatter entry 0
READ_ID          0x16   Read ID at address 0x00, eight bytes in the completion
MODE_SWITCH      0x17   switch the channel to NV-DDR3
TRAIN            0x18   read DQ training of the channel
================ ====== ========================================================

A READ with the XOR flag names the stripe that can rebuild it. The stripe
holds the page at the read's row and LUN select on every die whose bit is
set in dwords 4 and 5, where die ``d`` is channel ``d / 8`` and target
``d mod 8``. Dword 3 names the die of the parity page, which must be in the
mask. The read's own die is skipped. For example, a read of channel 1,
target 0 whose stripe is channels 0 to 3 at target 0 with the parity page
on channel 3 carries dword 3 = 0x03, dword 4 = 0x01010101 and dword 5 = 0.
A MOVE keeps its destination in dwords 3 and 4 and moves no host data, so a
MOVE with the XOR flag names its source's stripe in dwords 6 and 7 (die
``d`` in bit ``d``) and the parity page's die (channel * 8 + target) in
dword 5. The flag changes nothing else for a move.

A descriptor is invalid, and completes with status INVALID without any NAND
or data activity, when the opcode is unknown, a READ has an empty mask, a
PROGRAM's mask is not 0xF, or a pointer is not 32-byte aligned. A scatter
entry that is not 4 KiB aligned is legal and is moved in two bursts split at
the 4 KiB boundary.

REGEN_PARITY rebuilds the parity of a stripe whose parity page failed to
program. Channel and target name the die of the failed parity page, and the
LUN select and row address the stripe's page. Dwords 4 and 5 hold the
stripe's dies as for a READ with XOR, and the XOR context field names the
context to fill, which must read free in ``XOR_CTX_FREE``. The block reads
codeword ``k`` of the page on every die of the mask except the command's own
die, decodes it with the sector CRC check, and XORs its information words
into codeword ``k`` of the context, for ``k`` from 0 to 3. The context reads
busy from the start of this walk. When the walk completes, the context is
open as if every member had been accumulated, and the command completes.
Firmware then posts a PROG_PARITY naming the context, after the
REGEN_PARITY's completion, to write the new parity page wherever it
chooses. For example, a stripe on dies 3, 8, 13, 18 and 23 whose parity page
on die 60 failed is regenerated with channel 7, target 4, dword 4 =
0x00842108 and dword 5 = 0, which costs 20 member reads.

============== ================================================================
Status         REGEN_PARITY outcome
============== ================================================================
OK             the context holds the stripe's parity
INV_CTX        the context did not read free when the walk started
INVALID        the mask names no die other than the command's own
UNCORR         a member codeword failed its decode, the context is free again
RBLD_ABORT     a member read was aborted by a channel reset, the context is
               free again
TIMEOUT,       a member read ended so, the context is free again
LUN_FAILED
============== ================================================================

The flags change how a READ is decoded. With ``NO_CRC`` its codewords are
decoded without the sector CRC check, so a codeword passes on a zero
syndrome alone. Firmware sets it to read a parity page, whose CRC slots hold
the XOR of the members' CRCs. With ``NO_RCV`` a codeword that fails its first
decode is not recovered and completes UNCORR at once, whatever ``RR_CTRL``
holds. For a PROGRAM, ``NO_CRC`` keeps the metadata as given instead of
filling in the CRCs.

Completion entry
================

An entry is 32 bytes, one AXI beat.

======= ======== ================================================
Dword   Bits     Field
======= ======== ================================================
0       15:0     CID
0       23:16    status
0       24       phase
0       25       IN_PARITY, the page's data is in its stripe parity
0       27:26    ring
0       31:28    uncorrectable codeword mask
1, 2    63:0     data: features P1 to P4, or the eight ID bytes
3       6:0      highest decoder iteration count of the command
3       24:16    tag
4 to 7           zero
======= ======== ================================================

====== ============== ==============================================
Value  Status         Meaning
====== ============== ==============================================
0x00   OK
0x01   PROG_FAIL      program status FAIL
0x02   ERASE_FAIL     erase status FAIL
0x03   UNCORR         a codeword failed every recovery step
0x04   TIMEOUT        LUN busy past LTIM_TIMEOUT, LUN marked failed
0x05   HOST_BUS       SLVERR or DECERR on a data transfer
0x06   ABORTED        channel soft reset
0x07   INVALID        illegal descriptor
0x08   INV_CTX        program named a closing XOR context
0x09   PARITY_FAIL    program status FAIL on a PROG_PARITY
0x0A   RBLD_ABORT     a rebuild lost a member read to a reset
0x0B   LUN_FAILED     LUN marked failed, nothing issued
====== ============== ==============================================

Where several parts of one command report, the first non-OK status is kept
and the uncorrectable mask collects every failed codeword.

Rings and interrupts
====================

A submission ring holds ``2^SQ_SIZE`` descriptors. Slots from ``SQ_HEAD`` up
to ``SQ_TAIL`` (modulo the size) are posted, so a ring holds at most one
fewer than its size. Firmware fills slots and then writes ``SQ_TAIL``. The
block fetches every posted descriptor it has tags for, as one burst of up to
16 descriptors that stops at the ring's end, and advances ``SQ_HEAD`` when the
descriptors have been taken into the command table.

Rings are served by strict priority (0 first) with weights. Each ring has a
credit of ``SQ_WEIGHT`` descriptors. The fetcher serves the highest-priority
ring that has posted descriptors and credit left, and reloads every credit
when no such ring remains. A ring with posted descriptors is therefore served
at least ``SQ_WEIGHT`` descriptors in every round.

The completion ring holds ``2^CQ_SIZE`` entries of 32 bytes. The block writes
at ``CQ_TAIL`` and firmware advances ``CQ_HEAD`` after reading. The ring is
full when ``CQ_TAIL + 1 == CQ_HEAD`` modulo the size, and then completions
wait inside the block without loss. Entries that are ready together are
written as one burst of consecutive slots, split at the ring's end and at
4 KiB, with at most two bursts in flight.

``CQ_TAIL`` moves over a burst's slots when the burst and every older burst
have an ``OKAY`` response. A command is complete at that moment and at no
other. Its tag is freed, ``CMD_DONE_COUNT`` counts it and the coalescing
count of ``IRQ_STATUS.CQ`` includes it. The phase bit of written entries is 1
after ``CQ_CTRL.ENABLE`` is set and inverts each time the write position
wraps to slot 0. Because an entry can reach memory before its burst is
answered, firmware takes the entries from its head up to ``CQ_TAIL``, and
the phase bit confirms that each of them is new. Firmware never writes
``CQ_HEAD`` past ``CQ_TAIL``.

``IRQ_STATUS.CQ`` is set when the number of entries completed since it was last
set reaches ``COAL_COUNT``, or when ``COAL_TIMER`` cycles have passed since
the first such entry, or at once for an entry with nonzero status when
``CTRL.ERR_IRQ_NOW`` is set, or for a descriptor with flag IRQ_NOW.

Completion write errors
-----------------------

An ``SLVERR`` or ``DECERR`` response to a completion burst stops the ring.
Two cycles after the ``B`` handshake the block sets ``CQ_CTRL.STOPPED``,
``ERR_STATUS[4]`` and ``IRQ_STATUS.RING_ERR`` together. It starts no further
completion burst, and ``CQ_TAIL`` moves over neither the failed burst nor any
burst issued after it, even one answered ``OKAY``. A burst issued before the
failed one still moves ``CQ_TAIL`` when it is answered ``OKAY``. The entries
past ``CQ_TAIL`` are not complete, so their tags stay in use and they raise
no ``IRQ_STATUS.CQ``.

The slots from ``CQ_TAIL`` on may hold any mix of old contents and entries of
the failed and later bursts, some with the new phase. Firmware handles the
stop as follows:

1. It sees ``IRQ_STATUS.RING_ERR`` and ``ERR_STATUS[4]``, and takes the
   entries up to ``CQ_TAIL`` as usual.
2. It removes the cause of the error.
3. It clears ``ERR_STATUS[4]`` and ``IRQ_STATUS.RING_ERR`` (both W1C).
4. It writes 0x5 to ``CQ_CTRL``, which clears ``STOPPED`` and keeps
   ``ENABLE`` set.

Once ``STOPPED`` is clear and every completion burst in flight at the stop
has been answered, the block writes the entries again, starting at
``CQ_TAIL`` with the phase that ``CQ_CTRL.PHASE`` shows. They keep their
order and contents, and completions that became ready while the ring was
stopped follow them. Those completions wait in the block meanwhile, one per
tag, so none is lost, and fetching stops when ``TAGS_FREE`` reaches zero.
Every command is still complete exactly once, when ``CQ_TAIL`` passes its
entry. An error response on a rewritten burst stops the ring again in the
same way, and when an error sets ``STOPPED`` in the cycle of a write that
clears it, ``STOPPED`` stays set.

For example, with ``CQ_TAIL`` at 10, burst A writes slots 10 to 13 and burst B
slots 14 and 15. A is answered ``SLVERR`` and B ``OKAY``. ``CQ_TAIL`` stays at
10 and firmware takes nothing past slot 9. After firmware clears ``STOPPED``,
the six entries are written again to slots 10 to 15, followed by any new
ones, and ``CQ_TAIL`` moves to 16 once they are answered ``OKAY``.

Ordering and shared resources
=============================

The block takes commands in fetch order. Between rings the fetch order is the
arbiter's, so firmware that needs one command to see another's effect posts
the second after the first's completion, or posts both in the same ring.

================================= ==============================================
Requests that meet                Outcome
================================= ==============================================
read after program, same page     the read waits for the program and returns
                                  the new data
read after erase, same block      the read waits for the erase
program before read, same page    either old or new data; the order is free
  (read fetched first)
program after erase, same block   the program waits for the erase
erase after program, same block   the erase waits for the program
programs of one block             issued to the die in fetch order, moves
                                  included; a move holds its place from fetch
erase or program after a MOVE,    waits until the move's source data is
  source LUN                      decided, that is until every codeword is
                                  decoded after the source read and any
                                  ladder, soft or rebuild step, or the move
                                  has been given up
two reads of one page             independent, any order
completions                       any order; an entry is written only after
                                  every data write of its command has its
                                  B response
program naming a context whose    completes with INV_CTX, until the
  PROG_PARITY was fetched         context's bit in XOR_CTX_FREE is 1 again
PROG_PARITY of a context          waits until every member fetched before it
                                  has been accumulated; its context reads
                                  free once the parity page's data has gone
                                  to the NAND, before the PROG_PARITY
                                  completes
REGEN_PARITY and a command        not supported: a program or PROG_PARITY
  naming its context before it    naming the context must be posted after
  completes                       the REGEN_PARITY completes
REGEN_PARITY and a program of a   each member read waits for the programs of
  member page                     its page fetched before it, so the
                                  REGEN_PARITY can be posted before they
                                  complete, as long as they are fetched first
page programmed twice without an   not supported; a read may return either
  erase of its block               data
two LUNs of one target            no other LUN of the target is addressed
                                  between the first 80h of a multi-plane group
                                  and its 10h or 15h
================================= ==============================================

Errors
======

===================================== =========================================
Case                                  Result
===================================== =========================================
program status FAIL                   PROG_FAIL with IN_PARITY as accumulated
erase status FAIL                     ERASE_FAIL
codeword uncorrectable                UNCORR, its host data is not written and
                                      its bit is set in the mask
LUN busy past LTIM_TIMEOUT            TIMEOUT, LUN failed until a RESET command
                                      to its target completes
SLVERR or DECERR on data              HOST_BUS; a program is not issued and not
                                      accumulated
AXI error on fetch                    ring stops (SQ_CTRL.STOPPED), ERR_STATUS
                                      and IRQ_STATUS.RING_ERR set
AXI error on completion write         completion ring stops (CQ_CTRL.STOPPED),
                                      ERR_STATUS[4] and IRQ_STATUS.RING_ERR
                                      set, entries from CQ_TAIL on written
                                      again once STOPPED is cleared
illegal descriptor                    INVALID
read of an erased page                not recognised as erased. UNCORR, after
                                      recovery where that is on. With NO_CRC
                                      the decoder can reach some codeword,
                                      so data and status are free
===================================== =========================================

Channel soft reset
==================

Writing 1 to ``CH_CTRL.RESET`` aborts every command of the channel that has
not finished its NAND phase. Commands past their NAND phase complete
normally. Commands still queued in sched when the reset starts complete
ABORTED at once, without ``IN_PARITY``, and each of them completes exactly
once. Units finish the current step of an aborted
command's parts and drop the rest, and the ABORTED completion is written
once, when the last part has been dropped. Outstanding AXI reads of the
channel are drained. The channel's buffer units are then freed, a Reset
(FFh) goes to each of its targets in the channel's current mode, and a
channel in NV-DDR3 then returns every target and itself to SDR timing mode 0
with the timing-mode Set Features. A LUN whose recovery read was stopped
after its offset Set Features then gets the restore of ``FDEF``, because
FFh leaves feature values as they are. ``CH_CTRL.RESET`` reads 1 until all of
this is done, and ``IRQ_STATUS.CH_RESET`` is set when it is. The other seven
channels keep running throughout.

While the reset runs the channel's LUN operations are not accepted, and
commands for it that are fetched meanwhile wait in their queues and run
after it. A MODE_SWITCH that has sent its first Set Features when the reset
arrives is not aborted. It finishes and completes OK first, so that every
target is in one mode for the FFh. A LUN operation that sched has sent but
seq has not yet taken waits as well and is issued after the reset. A program
whose data is staged in channel units but not yet taken by seq keeps those
units through the reset and is programmed after it, so it completes
normally. A program whose staging is still waiting for units, including one
that holds some of its four units, completes ABORTED without IN_PARITY.
Such a stripe member is cancelled from its context before any of its page
is accumulated. A program that seq aborts completes ABORTED with IN_PARITY
as accumulated. A PROG_PARITY completes ABORTED in both cases
as well. When seq had taken it, its context reads free in ``XOR_CTX_FREE``
again by the end of the reset. When it was still waiting for its members or
for units, the context reads free at the latest when every member fetched
before the PROG_PARITY has completed. Programs naming the context complete
with INV_CTX until then, and firmware regenerates the stripe's parity with
REGEN_PARITY. A move whose source read is a copy-back (35h) read is
programmed after the reset with 80h-10h, because the FFh ends the die's
copy-back state.

The queued commands include XOR members, parity pages and moves. A PROGRAM
with the XOR flag that is dropped this way is taken off its context's member
count, so the context's PROG_PARITY does not wait for it. A PROG_PARITY
dropped in sched is handled like one that waited in the stager: its context
reads free once every member fetched before it has been accumulated or
dropped. A MOVE belongs to the channel of its destination, where its
program is queued, and to the channel of its source while its source read
has not yet ended. A reset of either channel completes it ABORTED and frees
its relocation slot. A move still waiting for a slot at the reset is
completed ABORTED when it gets one, however many resets have passed. When the source read is already running on another
channel, the move completes after that read and its decode have ended. A
recovery read that rr has handed to sched and that is still queued there
when its channel is reset ends ABORTED, and rr completes its command with
the status of a lost recovery read (ABORTED). For example, with an erase,
an XOR member of context 2 and a plain program queued on one LUN in that
order, the reset completes all three ABORTED, and context 2 counts one
member less.

Units and internal streams
==========================

``mnf_top`` only instantiates and connects the units. Every transfer between
units is a valid/ready handshake, named ``<stream>_valid``, ``<stream>_ready``
and ``<stream>_data``. A transfer happens in a cycle where both are high.
Valid never waits for ready, and data holds while valid is high and ready
low. A unit never drops an accepted transfer.

================ ============= ============== =================================
Stream           From          To             Payload (``mnf_defs.vh`` prefix)
================ ============= ============== =================================
``tok``          q             sched          command token (``MNF_TOK_``)
``lop`` x8       sched         seq            LUN operation (``MNF_LOP_``)
``lev`` x8       seq           sched          LUN event (``MNF_LEV_``)
``stg``          sched         buf            staging job (``MNF_STG_``)
``std``          buf           sched          staging done (``MNF_STD_``)
``cwl`` x8       seq           rr             codeword landed (``MNF_CWL_``)
``rcl`` x8       seq           rr             recovery codeword landed (``MNF_CWL_``)
``dj`` x2        rr            bf             decode job (``MNF_DJ_``)
``dr`` x2        bf            rr             decode result (``MNF_DR_``)
``dmo``          rr            buf            DMA-out job (``MNF_DMO_``)
``ej``           buf           enc            encode job (``MNF_EJ_``)
``ejd``          enc           buf            encode done (``MNF_JD_``)
``xj``           buf           xor            XOR job (``MNF_XJ_``)
``xjd``          xor           buf            XOR done (``MNF_JD_``)
``prt_seq`` x8   seq           q              completion part (``MNF_PRT_``)
``prt_buf``      buf           q              completion part
``prt_rr``       rr            q              completion part
``prt_sched``    sched         q              ABORTED part of a command
                                              dropped at a channel reset
``rcv``          rr            sched          recovery operation (``MNF_RCV_``)
``rcv_end``      sched         rr             end of a recovery read, no ready
``msj``          rr            ms             decode job (``MNF_DJ_``)
``msr``          ms            rr             decode result (``MNF_DR_``)
``mvd``          rr            sched          relocation slot decoded, no ready
``mvx``          sched         rr             failed move dropped, no ready
``rgn``          sched         rr             REGEN_PARITY command
``xrg``          rr            xor            context taken and filled by a
                                              REGEN_PARITY, no ready
``xcn``          sched         xor            context of an XOR member dropped
                                              at a channel reset, no ready
================ ============= ============== =================================

Command token
-------------

q sends one token per valid descriptor, in fetch order, after writing the
descriptor into the command table at the token's tag. Fields: tag, opcode,
ring, channel, target, LUN select, row, codeword mask, XOR context, flags,
the move destination, feature address and feature data, copied from the
descriptor. Invalid descriptors produce no token; q completes them itself.

LUN operation
-------------

sched sends at most one LUN operation per cycle to each channel. A
multi-plane group is a run of operations for one LUN with ``LAST`` set on the
final plane. ``OP`` is one of the ``MNF_LOPC_`` codes. For a program,
``STAGED`` is set and ``CW0`` to ``CW3`` hold the buffer word address of each
codeword's staged data. For a read, ``CWMASK`` selects the codewords,
``PURPOSE`` says where they go, and ``LEVEL`` selects a read-offset level of
recovery (0 is the default offset). ``CACHE`` requests 31h or 15h instead of
30h or 10h. A read with ``LAST`` clear is confirmed with 32h, and its data is
read out after the last plane's tR.

A READ with ``LEVEL`` other than 0 is an offset read of recovery. It has
exactly one bit set in ``CWMASK`` and ``PURPOSE`` RCV, and seq runs it as one
LUN operation:

1. LUN Set Features (D5h) of feature address ``FADDR`` with P1 to P4 from
   ``FDATA``, polled to ready with 78h.
2. The page read and the output of the one codeword into the buffer at
   ``CW0``. No channel unit is taken.
3. LUN Set Features of ``FADDR`` with P1 to P4 from ``FDEF``, polled to ready.

The final event goes out after step 3, so no other operation reaches the LUN
while its offset differs from the default. When the read ends with
``TIMEOUT`` or ``ABORTED`` after step 1 has gone out, seq still sends step 3
with the same ``FADDR`` and ``FDEF`` before any later operation of that LUN.
It does so once the LUN is no longer failed, and within a channel reset after
the FFh and the return to SDR. ``FDEF`` shares bits with ``CW1``
to ``CW3``, which only programs use. seq sends no completion part for an
offset read, also when it ends with ``TIMEOUT`` or ``ABORTED``.

A READ with ``LEVEL`` 0 and ``PURPOSE`` MOVE is the source read of a move.
It has ``CWMASK`` 0xF and ``CW0`` to ``CW3`` set to the four codeword
addresses of its relocation slot (``9216 + 576 * slot + 144 * k``). seq lands
the codewords there, takes no channel unit and sends no completion part.
``cwl`` carries ``PURPOSE`` MOVE, and rr answers with ``mvd`` (``mvd_valid``,
``mvd_slot``, ``mvd_fail``) instead of ``dmo`` jobs. When all four pass their
first decode, one ``mvd`` with ``mvd_fail`` clear follows the last of them.
When one fails, rr sends a first ``mvd`` with ``mvd_fail`` set after the
last first decode, recovers the failed codewords into the slot, and sends
the final ``mvd`` when every recovery has ended (``mvd_fail`` set if one is
still uncorrectable or lost a read). With recovery off or NO_RCV set the
final ``mvd`` follows the first one at once. A move that fails is completed
by rr with one part after sched reports its drop on ``mvx``, as the
Relocation section of the units describes.

A move whose destination is the same LUN and plane as its source (row bits
9:8 equal) uses copy-back, provided its destination program is at the head
of the LUN's write list when the source read is dispatched and the other
relocation slot holds no older move of the same source LUN that is still
undecided. Such a move's program would wait for the older move, and the
copy-back hold would keep that move's ladder and soft reads off the LUN. Both LUN
operations then carry ``COPYBACK`` (bit 105, which is bit 0 of ``FADDR``,
a field that neither a move's read nor a program uses). The source read is
confirmed with 35h instead of 30h, and its data always comes out behind
06h-E0h with the source row, never behind a plain 00h. The destination
program starts with 85h instead of 80h and carries all four re-encoded
codewords, so it is the same length on the bus as any program. Every byte
of the page register is written again, which is needed anyway because the
scrambler seed depends on the row, and the die keeps nothing of what the
35h sensed. From the dispatch of the source read to the dispatch of the
program sched sends the LUN nothing else, recovery reads included, so on
the bus the LUN sees the 35h read, its data output, then the 85h program.
A first ``mvd`` with ``mvd_fail`` set ends this hold, because the recovery
reads of the source must reach the LUN, and the program then goes with 80h
instead of 85h and ``COPYBACK`` clear. A move to another LUN or plane uses
00h-30h and 80h-10h as before.

For example, a move of row 0x04a10 to row 0x04e05 on target 3, LUN 0 (both
in plane 2) sends 00h 00h 00h 10h 4Ah 00h 35h, polls with 78h until RDY,
sends 06h 00h 00h 10h 4Ah 00h E0h and reads the four codewords after tCCS.
Once rr has decoded them and buf has re-encoded the slot it sends 85h 00h
00h 05h 4Eh 00h, waits tADL, writes the four codewords scrambled for row
0x04e05, sends 10h and polls until RDY and ARDY. The move completes from
the program's status bit 0 (OK or PROG_FAIL) like any move.

A LUN has at most one operation in seq, except that the next cache read or
cache program may follow it, and SUSPEND and RESUME overlay a running program
or erase.

LUN event
---------

seq sends exactly one final event for each accepted LUN operation, when the
LUN is free for the next one: ``DONE``, ``FAIL`` (status FAIL), ``TIMEOUT`` or
``ABORTED``. For a read the final event goes out when the last selected
codeword has left the page register. ``SUSPENDED`` and ``RESUMED`` are the
only answer to a SUSPEND and RESUME, which get no final event. seq answers
every SUSPEND and RESUME, also when the operation has already finished or a
channel reset drops it. A READ with ``CACHE`` set that finds no read in
progress on its LUN is issued as a plain read, and a CACHE_END with no open
cache sequence is taken without bus activity. ``STATUS`` carries the last
status byte. With ``SUSPENDED`` it is the status read after the suspend
command, and a clear SUSP bit (bit 2) means that the program or erase had
already ended on the die. sched then sends no further SUSPEND for that
operation, and the RESUME that follows still gets ``RESUMED``. The final event of a cache program page (``CACHE`` set, 15h)
goes out when the page after it finds RDY, with that status byte's FAILC as
its result, or when its own array time has ended. ``CLOSE`` is set on the
final event of a CACHE_END, whose tag
names no command. The one non-final event seq sends is ``BUSY``, once per
program or erase when the confirm of its last plane has gone out, and
``SUSP_MIN_TIME`` counts from it.

Staging
-------

sched sends a staging job only when the LUN can take the page at once. buf
allocates four channel units one at a time (or, for a move, uses the
relocation slot),
fetches the four scatter entries and the page's metadata, and when every beat
has arrived without error runs the encode job and then, with ``XEN``, the XOR
job, which so accumulates the metadata with its CRCs. When both are done it
returns ``std`` with the four codeword addresses. On an
AXI error ``std`` has ``ERR`` set, the units are freed, the XOR context is not
touched, and buf sends the HOST_BUS part to q itself.

Codeword landed and decode
--------------------------

seq asks buf for one channel unit per codeword before it starts data output
and sends ``cwl`` when the codeword's last word is in the buffer. rr hands
the codeword to a free decoder with ``dj``. The decoder reads the 144 words,
decodes, writes the 132 corrected information words back in place, checks the
eight CRCs unless told not to, and answers with ``dr``. ``PASS`` is set only
with a zero syndrome and, where checked, eight good CRCs. rr then sends
``dmo``, and buf writes the codeword's 4 KiB and 128 metadata bytes under one
AXI ID, frees the unit when its last ``W`` beat is accepted, and sends a part
to q when both B responses are in. A codeword that ends uncorrectable goes to
buf with ``DROP`` set, so its unit is freed and nothing is written, and rr
reports its part with the codeword's bit in ``UNC``. ``dmo`` carries the
decoder's iteration count (``ITER``, capped at 127), which buf copies into
the part. A raw ``cwl`` (parameter page) carries its length in 32-byte words
in ``LEN``, which is 0 for codewords. For a RAW ``dmo`` job a ``LEN`` of 0 stands for 4,096
bytes. A ``dmo`` job with ``UNC`` and without ``DROP`` is written, and its part
carries status UNCORR and the codeword's bit in ``UNC``.

The LUN operation of a READ carries the descriptor's ``NO_CRC`` and
``NO_RCV`` as ``NOCRC`` and ``NORCV``, and seq copies both into the ``cwl``
of every codeword it lands. rr clears the decode job's ``CRC`` bit for
``NOCRC`` and starts no recovery for ``NORCV``. A recovery read carries
neither flag.

Recovery operation
------------------

rr asks sched for each offset read of a recovery with one ``rcv`` transfer.
sched keeps up to four of them, one per LUN, and dispatches each as the
highest class of its LUN. It goes out as soon as the LUN has no operation in
seq, no staging and no open group, and is not covered by a barrier, ahead of
any read, write or other command of that LUN. A LUN with a suspended program
or erase takes it only after the resume. Like a host read, it waits for every
program of its page and erase of its block on that LUN whose token sched
took before the ``rcv`` transfer, and for none taken after it. A token taken
within the few cycles before sched's next event on that LUN may count either
way. sched accepts a ``rcv`` in the cycle
after reset ends whenever it holds fewer than four, and rr never has more than
four outstanding, one per recovery context.

=========== ========= ===========================================================
Field       Bits      Meaning
=========== ========= ===========================================================
``TAG``     8:0       tag of the read command being recovered
``LUN``     15:9      LUN number, ``channel * 16 + target * 2 + lun_select``
``ROW``     35:16     row address of the page
``CWIDX``   37:36     codeword index in the page
``LEVEL``   41:38     1 + n for ladder level n, 15 for the three soft reads
``ADDR``    55:42     buffer word address the codeword lands at
``FADDR``   63:56     ``RR_FEAT_ADDR``
``FDATA``   95:64     P1 to P4 of the step (``RR_LEVELn`` or ``RR_SOFTn``)
``FDEF``    127:96    P1 to P4 restored after the read (``RR_DEFAULT``)
=========== ========= ===========================================================

sched turns it into a READ LUN operation with ``CWMASK`` holding only bit
``CWIDX``, ``PURPOSE`` RCV, ``LAST`` set, ``CW0`` from ``ADDR`` and the other
fields copied. seq's final event for it settles nothing in sched's lists. The
landed codeword comes back to rr on the channel's ``rcl`` port with
``PURPOSE`` RCV and ``ADDR``, in the ``cwl`` format and after the ``nwr_ack``
of its last word. Host, move and raw codewords never use ``rcl``, and a
recovery codeword never waits behind one of them on ``cwl``. seq holds up to
16 codewords on ``cwl`` per channel (one for each channel unit and each
relocation codeword), so the bus of a channel never stops because rr holds
back host codewords.

A recovery read of a LUN whose channel is reset is held by sched until the
reset has ended and is then issued. sched reports the final event of every
recovery read to rr on ``rcv_end`` (``rcv_end_valid``, the LUN number in
``rcv_end_lun`` and the ``MNF_EVT_`` code in ``rcv_end_evt``), which is
always accepted. A recovery read that ends with ``TIMEOUT``, ``ABORTED`` or
``FAIL`` before its codeword landed ends the recovery, and rr sends the
codeword's part with status TIMEOUT, ABORTED or LUN_FAILED, ``COUNT`` 1 and
no ``UNC`` bit.

Recovery slots and the soft decoder
-----------------------------------

Recovery context ``c`` (0 to 3) owns the recovery slot at
``MNF_REG_RCV_BASE + 144 * c``, and ladder reads land there. The three soft
reads land in one of two soft staging regions, read ``n`` at
``MNF_REG_SOFT_BASE + 144 * n`` or ``MNF_REG_SOFT1_BASE + 144 * n``, and a
region belongs to one context at a time. A codeword that passes a recovery
decode goes to buf with ``dmo`` from its slot (or from read 0 of its soft
staging region) like any other codeword, and buf pulses ``slot_free``
with the codeword's address when its last ``W`` beat has been accepted. rr
reuses the slot only after that pulse.

A rebuild reads each stripe member into its context's recovery slot with
``LEVEL`` 1 and ``FDATA`` equal to ``FDEF``, so the member is read at the
default offset without a channel unit. rr XORs the members' corrected
information words into the rebuild accumulator at ``MNF_REG_RBLD_BASE``
through its ``rr`` buffer port, checks the eight sector CRCs, and sends the
rebuilt codeword with ``dmo`` from there. buf pulses ``slot_free`` for the
accumulator as for a recovery slot. A codeword is uncorrectable only when
the ladder, the soft read and the rebuild have all failed or are switched
off.

A source codeword of a move that fails its first decode takes the same
steps, with the move's tag. Its ladder reads land at its own place in the
relocation slot (``CW0`` of the ``rcv``), a passing soft read is copied from
read 0 of its soft staging region into that place, and a rebuild
accumulates there instead of at ``MNF_REG_RBLD_BASE``. Nothing goes to buf
with ``dmo``. When every failed codeword has passed a step, the move programs
its destination as usual. When one fails every step, the move completes
with one part, status UNCORR and the failed codewords in ``UNC``, and
nothing is programmed. When a recovery read of the move ends without data,
the part has that read's status (TIMEOUT, ABORTED, LUN_FAILED, or
RBLD_ABORT for a member read) and no ``UNC`` bit.

``msj`` and ``msr`` connect rr to ``mnf_ms``, whose job address is the base
of the context's soft region. ``mnf_ms`` reads and writes the buffer through the
``ms`` client port of buf.

Completion parts
----------------

q sets each tag's part count when it fetches the descriptor: the number of
codewords in the mask for a READ and one for every other opcode. Each part
carries ``COUNT``, the number of parts it settles (0 to 4). A part with
``COUNT`` 0 only adds flags, such as ``INPAR`` after the XOR accumulation of a
program. When the count reaches zero q queues the completion entry.

============================= ==================================================
Source                        Parts
============================= ==================================================
buf                           one per read codeword after its B responses;
                              HOST_BUS for a staging error; ABORTED for a
                              program whose staging a channel reset ends
                              before it has units; INPAR (count 0)
rr                            one per codeword that ends uncorrectable,
                              after its last recovery step, or whose
                              recovery read ends without data (RBLD_ABORT
                              when a stripe member read was aborted); the
                              one part of a REGEN_PARITY
seq                           program, erase, reset, features, ID and mode
                              switch results; every remaining part of a read
                              that ends with TIMEOUT or ABORTED
============================= ==================================================

Buffer ports
============

The buffer is 16,384 words of 256 bits. Every client port has a request
handshake and, for reads, data that returns exactly ``MNF_BUF_RD_LAT`` (4)
cycles after the request was accepted, in request order and without
back-pressure.

===================== ============================================================
Signal                Meaning
===================== ============================================================
``<p>_req_valid``     request
``<p>_req_ready``     granted this cycle
``<p>_req_we``        write (ports that write)
``<p>_req_addr``      word address, 14 bits
``<p>_req_wdata``     256-bit write data
``<p>_rsp_valid``     read data valid (ports that read)
``<p>_rsp_data``      256-bit read data
===================== ============================================================

A write is visible to every read that is granted in a later cycle, so a
unit that has had its last write granted may hand the data on at once.

External client ports of ``mnf_buf`` are ``bf0_rd``, ``bf0_wr``, ``bf1_rd``,
``bf1_wr``, ``enc_rd``, ``enc_wr``, ``xor_rd``, ``xor_src`` (read only),
``xor_wr``, ``rr`` and ``ms``.

========================= ============== =======================================
Region                    Words          Base
========================= ============== =======================================
channel units             8 x 1,152      ``1152 * c``, unit ``u`` at ``+144u``
relocation slots          2 x 576        9,216
XOR contexts              8 x 528        10,368, context ``x`` at ``+528x``
recovery slots            4 x 144        14,592
soft staging              2 x 432        15,168, region ``r`` at ``+432r``
rebuild                   2 x 144        16,032
========================= ============== =======================================

An XOR context holds the 132 information words of each of the four codewords
of a page, codeword ``k`` at ``+132k``.

A channel unit is taken by seq for read data or by buf's stager for program
data and is freed when its codeword has gone to the NAND (seq signals it) or
its last AXI ``W`` beat was accepted, or it was dropped. Units are granted
one at a time. When a read and a staging job of one channel both wait for
units, the grants alternate between them. A staging job takes its four units
one at a time as they free and fetches each codeword as soon as its unit is
in. At most one staging job per channel holds some but not all of its four
units, and it gets the stager's units until it has all four, because two
such jobs could otherwise hold every unit of the channel between them.

Channel-buffer ports
--------------------

Each seq has these ports to buf:

=========================== ===================================================
Signals                     Meaning
=========================== ===================================================
``ualloc_valid/ready``,     unit request; ``ualloc_addr`` (14 bits) is the
``ualloc_addr``             unit's base address in the cycle of the handshake
``ufree_valid``,            unit free after program data went out, one per
``ufree_addr``              cycle, always accepted
``udrop_valid``,            the four units of a staged program that seq
``udrop_addr``              answered LUN_FAILED and will never send, as four
                            14-bit base addresses (CW0 in bits 13:0), always
                            accepted; an address that is not a channel unit
                            (a relocation slot) frees nothing
``nwr_valid/ready``,        NAND read data into the buffer, one 32-bit beat
``nwr_addr``, ``nwr_beat``, per transfer: word address, beat index 0 to 7
``nwr_data``, ``nwr_last``  within the word, bytes 4b to 4b+3 of the word, and
                            ``last`` on the final beat of a codeword or of a
                            raw transfer
``nwr_ack``                 one-cycle pulse when the word holding a ``last``
                            beat has been written; seq sends ``cwl`` after it
``nrd_req_valid/ready``,    request ``nrd_req_len`` words (1 to 144) from
``nrd_req_addr``,           ``nrd_req_addr`` for the NAND
``nrd_req_len``
``nrd_valid/ready``,        the requested words as 32-bit beats in order
``nrd_data``
=========================== ===================================================

q ports to buf
--------------

================================ ===============================================
Signals                          Meaning
================================ ===============================================
``fch_valid/ready``,             descriptor fetch: 64-bit address, beats minus
``fch_addr``, ``fch_len``,       one, ID 0 or 1
``fch_id``
``fdat_valid/ready``,            fetch data: 256-bit beat, last, response,
``fdat_data``, ``fdat_last``,    ID
``fdat_resp``, ``fdat_id``
``cwr_valid/ready``,             completion write: address, beats minus one,
``cwr_addr``, ``cwr_len``,       ID 0 or 1
``cwr_id``
``cwd_valid/ready``,             completion data beats, all strobes on
``cwd_data``, ``cwd_last``
``cwb_valid``, ``cwb_resp``,     write response, always accepted
``cwb_id``
``rlk_valid/ready``,             descriptor lookup by tag from rr, ahead of
``rlk_tag``                      buf's lookups and q's retire reads
``rlr_valid``, ``rlr_data``      its result one cycle after the handshake,
                                 always accepted
``lkp_valid/ready``,             descriptor lookup by tag (buf to q)
``lkp_tag``
``lkr_valid``, ``lkr_tag``,      lookup result, always accepted, in request
``lkr_data``                     order
================================ ===============================================

``fch_len`` and ``cwr_len`` are beats minus one. ``fch_id``, ``fdat_id``,
``cwr_id`` and ``cwb_id`` are 1 bit wide, and ``nrd_req_len`` is 8 bits wide. A fetch error stops the ring
at the first descriptor with an error beat. SQ_HEAD stays on it, later
descriptors already fetched from that ring are dropped, and fetching restarts
from SQ_HEAD once STOPPED is cleared. Completion write errors are handled
as described in `Completion write errors`_. Setting ``CQ_CTRL.ENABLE`` from 0 to 1
sets ``CQ_TAIL`` to 0 and the phase to 1. Credits are reloaded whenever no ring
has both posted descriptors and credit left.

Shared modules
==============

``rtl/common`` holds the modules every unit uses. Units use them rather than
their own copies.

========================== =====================================================
Module                     Use
========================== =====================================================
``mnf_ram_sp``             single-port RAM, ``DEPTH`` x ``WIDTH``, read data
                           one cycle after the request; arrays over 4,096 bits
                           map to ASAP7 macros, smaller ones to flops
``mnf_ram_1r1w``           one read and one write port, same mapping
``mnf_sync2``              two-flop synchronizer for asynchronous inputs
``mnf_fifo``               synchronous FIFO, valid/ready on both sides
``mnf_skid``               two-entry register slice, valid/ready
``mnf_rr_arb``             round-robin arbiter, one-hot grant
``mnf_crc32``              CRC-32 update over ``DATA_W`` bits, combinational
========================== =====================================================

Unit ports
==========

These are the ports of each unit as ``mnf_top`` connects them. Vectors marked
"x8" are flattened per channel as ``[c*W +: W]``. Every unit has ``clk`` and
``rst_n``. Stream ports are ``<name>_valid``, ``<name>_ready`` and
``<name>_data`` unless listed otherwise. ``ch_reset_req`` is high from the
write of ``CH_CTRL.RESET`` until q sees every unit's ``ch_reset_done`` bit of
that channel high. A unit raises its done bit when its share of the reset is
finished and holds it while the request stays high.

``mnf_q``
  APB ``s_apb_*`` and ``irq``; ``tok`` out; ``prt_seq`` in (x8), ``prt_buf``
  in, ``prt_rr`` in; ``fch`` out, ``fdat`` in, ``cwr`` and ``cwd`` out,
  ``cwb`` in, ``lkp`` in, ``lkr`` out, ``rlk`` in, ``rlr`` out (as listed
  under q ports to buf);
  configuration out: ``cfg_ctrl`` (32, the CTRL register), ``cfg_tim_sdr``
  and ``cfg_tim_ddr`` (``MNF_TIM_W``), ``cfg_ltim`` (``MNF_LTIM_W``),
  ``cfg_mode_faddr`` (8), ``cfg_mode_fdata`` (32), ``cfg_sched``
  (``MNF_SCFG_W``), ``cfg_rr`` (``MNF_RRCFG_W``), ``cfg_bf_max_iter`` (8),
  ``cfg_ms_max_iter`` (5), ``cfg_ms_norm`` (4), ``cfg_dly_tap`` (32 x8);
  ``ch_reset_req`` (8) out; ``ch_reset_done_seq``, ``ch_reset_done_sched``,
  ``ch_reset_done_buf``, ``ch_reset_done_rr`` (8 each) in; status in:
  ``ch_ddr`` (8), ``ch_lun_failed`` (16 x8), ``ch_train_result`` (24 x8),
  ``xor_ctx_free`` (8), ``xor_ctx_release`` (8); ``xmb_valid`` and
  ``xmb_ctx`` (3) out; ``xdrop_valid`` and ``xdrop_ctx`` (3) out, a
  PROG_PARITY that completed while its context was still closing.

``mnf_sched``
  ``tok`` in; ``lop`` out (x8, ``MNF_LOP_W``); ``lev`` in (x8,
  ``MNF_LEV_W``); ``stg`` out; ``std`` in; ``rcv`` in (``MNF_RCV_W``),
  ``rcv_end`` out; ``rgn_valid`` out, ``rgn_ready`` in, ``rgn_tag``,
  ``rgn_lun`` and ``rgn_row`` out, the tag, LUN and row of a REGEN_PARITY
  token, which sched passes on instead of queueing;
  ``cfg_ctrl``, ``cfg_sched`` in; ``ch_reset_req`` in, ``ch_reset_done`` (8)
  out.

``mnf_chan`` (x8, parameter ``CHANNEL``), which holds ``mnf_seq`` and ``mnf_if``
  ``lop`` in; ``lev`` out; ``cwl`` out; ``rcl`` out; ``prt`` out; ``ualloc_valid`` out,
  ``ualloc_ready`` in, ``ualloc_addr`` (14) in; ``ufree_valid`` and
  ``ufree_addr`` out; ``udrop_valid`` and ``udrop_addr`` (56) out;
  ``nwr_valid``, ``nwr_addr``, ``nwr_beat``, ``nwr_data``,
  ``nwr_last`` out, ``nwr_ready`` and ``nwr_ack`` in; ``nrd_req_valid``, ``nrd_req_addr``,
  ``nrd_req_len`` out, ``nrd_req_ready`` in; ``nrd_valid`` and ``nrd_data``
  in, ``nrd_ready`` out; the channel's ``phy_*`` ports; ``cfg_ctrl``,
  ``cfg_tim_sdr``, ``cfg_tim_ddr``, ``cfg_ltim``, ``cfg_mode_faddr``,
  ``cfg_mode_fdata``, ``cfg_sched``, ``cfg_dly_tap`` (32) in;
  ``ch_reset_req`` (1) in, ``ch_reset_done`` (1) out; ``ch_ddr`` (1),
  ``lun_failed`` (16), ``train_result`` (24) out.

``mnf_buf``
  ``m_axi_*``; ``fch`` in, ``fdat`` out, ``cwr`` and ``cwd`` in, ``cwb``
  out, ``lkp`` out, ``lkr`` in; ``stg`` in, ``std`` out; ``dmo`` in;
  ``prt`` out; per channel (x8) ``ualloc_*``, ``udrop_*``, ``ufree_*``, ``nwr_*``,
  ``nrd_req_*``, ``nrd_*`` with directions opposite to ``mnf_chan``; ``ej``
  out, ``ejd`` in; ``xj`` out, ``xjd`` in; buffer client ports ``bf0_rd``,
  ``bf0_wr``, ``bf1_rd``, ``bf1_wr``, ``enc_rd``, ``enc_wr``, ``xor_rd``,
  ``xor_src``, ``xor_wr``, ``rr``, ``ms`` (signals as under Buffer ports);
  ``xor_ctx_pending`` (8) in, ``unit_freed`` (64) out; ``slot_free_valid`` and
  ``slot_free_addr`` (14) out; ``ch_reset_req`` in
  (driven with ``ch_reset_req & ch_reset_done_seq & ch_reset_done_rr``),
  ``ch_reset_done`` (8) out; ``lop_valid``, ``lop_ready`` and ``lop_data``
  (x8) in, the LUN operation streams between sched and the channels, which
  buf only watches.

``mnf_enc``
  ``ej`` in, ``ejd`` out; ``enc_rd`` and ``enc_wr`` buffer ports.

``mnf_xor``
  ``xj`` in, ``xjd`` out; ``xor_rd``, ``xor_src`` and ``xor_wr`` buffer
  ports; ``xmb_valid``, ``xmb_ctx`` (3), ``xdrop_valid``, ``xdrop_ctx`` (3)
  and ``unit_freed`` (64) in;
  ``xor_ctx_free``, ``xor_ctx_pending`` and ``xor_ctx_release`` (8 each)
  out; ``xrg_take_valid``, ``xrg_take_ctx`` (3), ``xrg_end_valid``,
  ``xrg_end_fill`` and ``xrg_end_ctx`` (3) in.

``mnf_bf`` (x2)
  ``dj`` in, ``dr`` out; ``rd`` and ``wr`` buffer ports (``rd_req_valid``,
  ``rd_req_ready``, ``rd_req_addr``, ``rd_rsp_valid``, ``rd_rsp_data``,
  ``wr_req_valid``, ``wr_req_ready``, ``wr_req_addr``, ``wr_req_wdata``);
  ``cfg_max_iter`` (8) in.

``mnf_rr``
  ``cwl`` and ``rcl`` in (x8, ``MNF_CWL_W``); ``dj0`` and ``dj1`` out, ``dr0`` and
  ``dr1`` in; ``dmo`` out; ``prt`` out; ``rr`` buffer port (out side:
  ``rr_req_*``, in side: ``rr_rsp_*``); ``rlk`` out, ``rlr`` in;
  ``rcv`` out, ``rcv_end`` in; ``msj`` out, ``msr`` in; ``slot_free_valid`` and
  ``slot_free_addr`` in; ``cfg_ctrl``, ``cfg_rr`` in; ``ch_reset_req`` in,
  ``ch_reset_done`` (8) out; ``rgn`` in; ``xor_ctx_free`` (8) in; ``xrg``
  out.

``mnf_ms``
  ``dj`` in (from ``msj``), ``dr`` out (to ``msr``); the ``ms`` buffer port
  (``req_valid``, ``req_ready``, ``req_we``, ``req_addr``, ``req_wdata``,
  ``rsp_valid``, ``rsp_data``); ``cfg_max_iter`` (5), ``cfg_norm`` (4) and
  ``cfg_llr`` (24, ``RR_LLR_TABLE[23:0]``) in.
