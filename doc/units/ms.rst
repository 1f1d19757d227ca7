======================
Min-sum soft decoder
======================

``mnf_ms`` decodes the codewords that the bit-flipping decoders gave up on,
using the soft information of three reads. It runs layered normalized min-sum
over 256 lanes, one lane per bit of a circulant, so one base-matrix entry is
processed per cycle. A job loads the three reads from the soft staging region,
maps each bit's 3-bit read index through the LLR table, iterates until the
twelve layers check or ``MS_MAX_ITER`` is reached, and writes the 132
corrected information words back over read 0 while checking the sector CRCs.

The decoder holds one job at a time. It serves only the soft-read step of
recovery, at most one codeword per recovery context, and a 20-iteration decode
takes far longer than its load and write-back, so overlapping jobs would buy
little. rr keeps it busy instead by landing the next codeword's soft reads in
a second staging region while it decodes. Within a job we overlap instead: decoding starts behind the load, and
when the last iteration is known in advance the write-back trails it.

The rules below are the contract with the C reference model
(``dv/c/mnf_ms_model.c``). A model that follows them gives the same pass or
fail, iteration count, corrected-bit count and written words as the RTL.

Ports
=====

The interface specification does not list this unit yet, so its ports are
fixed here. The job and result streams are those of ``mnf_bf``. The buffer
port has one request channel for reads and writes, with the signals of the
Buffer ports section of the interface specification, so ``mnf_top`` connects
it as the ``ms`` client of ``mnf_buf`` (``ms_req_*``, ``ms_rsp_*``).

===================== ===== ========= ==========================================
Port                  Width Direction Meaning
===================== ===== ========= ==========================================
``dj_valid/ready``    1     in/out    decode job
``dj_data``           24    in        ``MNF_DJ_`` fields: address, CRC, ID
``dr_valid/ready``    1     out/in    decode result
``dr_data``           48    out       ``MNF_DR_`` fields, see `Results`_
``req_valid``         1     out       buffer request
``req_ready``         1     in        request granted
``req_we``            1     out       write
``req_addr``          14    out       word address
``req_wdata``         256   out       write data
``rsp_valid``         1     in        read data, 4 cycles after the grant
``rsp_data``          256   in
``cfg_max_iter``      5     in        ``MS_MAX_ITER``
``cfg_norm``          4     in        ``MS_NORM``, in sixteenths
``cfg_llr``           24    in        ``RR_LLR_TABLE[23:0]``
===================== ===== ========= ==========================================

The three registers are sampled when a job is accepted. ``cfg_max_iter``
values above 20 are taken as 20. ``dj_ready`` is high only when the decoder is
empty, which includes a result still waiting on ``dr``.

Soft input
==========

The job address names the first word of three copies of the codeword, one per
read, 144 words apart. rr gives the base of one of its two soft staging
regions (``MNF_REG_SOFT_BASE`` or ``MNF_REG_SOFT1_BASE``), and read ``n`` of
word ``w`` is at ``base + 144n + w``.
Read 0 is the read at the default offset, reads 1 and 2 are at the lower and
the upper soft offset. Bit ``k`` of word ``w`` has the read index

::

    i = {read2[w][k], read1[w][k], read0[w][k]}

and LLR table entry ``e = RR_LLR_TABLE[3i+2:3i]``. Bit 2 of the entry is the
hard decision (1 means the bit is more likely a 1) and bits 1 to 0 are a
confidence ``m`` from 0 to 3. With thresholds ordered as above, index 0 is a
confident 0, index 4 a weak 0, index 5 a weak 1 and index 7 a confident 1, and
the other four indices only occur on a noisy read. The table is free, so
firmware decides every mapping. For example, ``0xE29003`` makes index 0 a
confident 0 (entry 3), index 4 a weak 0 (1), index 5 a weak 1 (5) and index 7
a confident 1 (7).

The decoder turns the entry into the starting posterior

::

    P = (e[2] ? -1 : 1) * (8m + 4)

so the values are ±4, ±12, ±20 and ±28 and never zero. The natural scale of
the table would be ±(4m + 2). We use twice that to give the messages one
fraction bit, because the floor of the normalization otherwise takes a
quarter or more off the small minima (2 × 12/16 = 1.5 becomes 1). `Use
case 4`_ gives the effect on the frame error rate. The hard decision of a
posterior is its sign bit, so a bit decides 1 exactly when ``P < 0``.

Arithmetic
==========

Every lane of every column keeps a posterior ``P``, 8 bits two's complement in
-127 to 127. Each base-matrix entry (layer ``r``, position ``pos`` in the
layer) keeps the sign of its last variable-to-check message, and each layer
keeps, per lane, the normalized magnitudes ``n1`` and ``n2`` (5 bits each), the
position ``idx`` of the smallest message (6 bits) and the sign product
``prod``. These are all the check-node messages, because every message of a
layer is ``n1`` or ``n2`` with a sign.

Layer ``r`` is processed in two phases. Lane ``k`` of entry ``(j, s)`` sees
posterior lane ``(k + s) mod 256`` of column ``j``, that is ``rotr(P_j, s)``.

Read phase, for ``pos = 0`` to 46:

::

    R_old = 0 in iteration 1, otherwise
            (pos == idx ? n2 : n1), negated when sign[r][pos] ^ prod
    Q[pos] = sat127(P - R_old)
    mag    = min(|Q[pos]|, 31)
    if mag < min1:      min2 = min1, min1 = mag, index = pos
    else if mag < min2: min2 = mag
    prod'  ^= Q[pos] < 0
    sign[r][pos] = Q[pos] < 0

with ``min1 = min2 = 31``, ``index = 0`` and ``prod' = 0`` at the start of the
layer. Then the layer's state becomes

::

    n1 = (min1 * MS_NORM) >> 4,  n2 = (min2 * MS_NORM) >> 4,  idx = index,  prod = prod'

The product is a sum of up to four shifted copies of the 5-bit minimum, so
there is no multiplier and no divide. ``MS_NORM`` of 12 gives 0.75, 16 would be
1 but the field stops at 15, and 0 turns every check message off.

Write phase, for ``pos = 0`` to 46:

::

    R_new = (pos == idx ? n2 : n1), negated when (Q[pos] < 0) ^ prod
    P     = sat127(Q[pos] + R_new)

and the new ``P`` goes back to its lane of column ``j``.

Saturation clips to ±127, so -128 never occurs. The magnitude clip at 31 is
the only place where precision is lost apart from the floor of the
normalization.

Schedule
========

An iteration runs the layers 0 to 11 in order. The decoder's results equal
those of running the two phases above layer by layer, one after the other,
even though the hardware overlaps them. The C model takes the entries of a
layer in ascending column order. The order inside a layer does not change any
result, because the minima, the sign product and the syndrome do not depend
on it, and a tie for the smallest magnitude gives ``n1 = n2``. The hardware
therefore uses its own order, which the C model does not share, so the unit
testbench also checks that the order is free.

The hardware has a read engine and a write engine.

* The read engine issues one entry per cycle: it reads ``P_j`` and the entry's
  stored sign, rotates ``P_j`` by ``s``, forms ``Q`` and updates the running
  minima. It writes ``Q`` with the old decision bit into a Q memory with three
  layer slots.
* When the last entry of a layer has passed, the minima are normalized and the
  layer is handed to the write engine, which reads ``Q`` back, adds ``R_new``,
  rotates back and writes ``P_j``. The hand-off can fall in the cycle of the
  last issue of the layer before, so the write engine never idles between
  layers.
* While the write engine works on layer ``r``, the read engine is already on
  layer ``r + 1``. A 144-bit scoreboard marks every column that has been read
  and not yet written back, and the read engine waits before a marked column.
  So a layer never reads a posterior that an earlier layer still owes.
* The last entry of a layer is not issued until the layer before has been
  handed off, so at most one finished layer waits for the write engine.

The entry orders come from ``scripts/ms_order.py``, which writes
``rtl/include/mnf_ms_order.vh``. Each layer reads first the columns that the
layer before does not have, and last the shared ones, in the order in which
the layer before writes them. The write engine writes the columns of the next
layer first, then those of the layer after it. With these orders the read
engine never waits at the scoreboard once the load has finished.

Decoding starts with the load. The load fetches the columns in the order in
which iteration 1 first reads them, three words a column, and puts the 3-bit
read indices into a channel memory. The read engine waits for a column that
has not arrived yet, and reads a column from the channel memory, mapped
through the LLR table, until the write engine has written it for the first
time. The channel memory has one port, so a channel read waits in a cycle in
which the load writes.

Read pipeline (one entry per cycle):

===== =================================================================
Stage Work
===== =================================================================
R0    read ``P_j`` or the channel memory, and the sign memory; scoreboard
R1    LLR mapping of a channel read, rotation of ``P_j`` by ``s``
R2    ``R_old`` and ``Q = sat(P - R_old)``
R3    ``|Q|``, minima, sign product, layer syndrome, Q and sign writes
N     normalization of the finished layer
===== =================================================================

Write pipeline:

===== =================================================================
Stage Work
===== =================================================================
W0    read ``Q`` from its layer slot, choose ``n1`` or ``n2`` per lane
W1    ``R_new`` and ``P = sat(Q + R_new)``
W2    decision change test and rotation back by ``s``
W3    write ``P_j``, clear the scoreboard bit and the layer flags
===== =================================================================

``mnf_ms_dec`` holds the issue logic, the pipeline control, the memories and
the scoreboard of both engines. The per-lane arithmetic sits in three
modules below it: ``mnf_ms_check`` for R2 and R3, ``mnf_ms_norm`` for the
normalization and ``mnf_ms_update`` for W0 and W1. The finished layer, its
normalization, the hand-off to the write engine and the layer state memory
sit in ``mnf_ms_layer``, and the layer flags, the stop test and the final
columns in ``mnf_ms_stop``.

Early stop
==========

Each layer has a flag that says its 256 checks were satisfied when last seen.

* At the end of a layer's read phase its flag is set when the XOR of the hard
  decisions of all 47 rotated posteriors it read is zero in every lane, and
  cleared otherwise.
* When the write phase of any layer changes the hard decision of any lane of
  column ``j``, the flags of all layers that contain ``j`` are cleared.

After the write phase of layer 11, decoding stops when all twelve flags are
set, with ``ITER`` equal to the iterations run. Otherwise it stops when
``ITER`` has reached ``MS_MAX_ITER``. A set flag can only stand for a
satisfied layer, so this test never stops on a nonzero syndrome. It can run
one iteration longer than a full syndrome test, because a layer whose checks
become satisfied by later flips is not seen until its next read phase. An
error-free codeword therefore ends after one iteration. With ``MS_MAX_ITER``
of 0 no iteration runs and the decisions are those of the LLR table.

The read engine may run into the next iteration before the stop test is
made. Layer 0 of that iteration can then finish its read phase first, so its
new flag is held aside and written after the test, which sees flag 0 as it
was. No write in between can clear it, because every column of layer 0 was
written before layer 0 read it. A stop drops every entry of the next
iteration, including writes already in the write pipeline. The read engine
never starts an iteration past ``MS_MAX_ITER``.

Write-back and result
=====================

The write-back engine reads the 144 final decisions one column a cycle, in
the order ``MS_WB_ORDER`` from ``scripts/ms_order.py``, which is the order in
which the last iteration writes each column for the last time. It writes the
decisions of words 0 to 131 to ``base + w``, over read 0, in that order, and
leaves reads 1 and 2 as they were. On the same stream it

* computes the full syndrome of all 144 columns, which gives ``SYNZ``,
* checks the eight sector CRCs as ``mnf_bf`` does, when the job's CRC bit is
  set,
* counts the bits whose final decision differs from the table's hard decision
  (entry bit 2), which gives ``FLIPS``.

The write-back reads a column only once it is final. When ``MS_MAX_ITER`` is
at least 2 and ``ITER`` has reached it, the running iteration is known to be
the last, and the decoder marks each column final after its write in the
last layer that holds it. The write-back starts with that iteration and waits
at a column that is not final yet. In every other case all columns become
final when decoding stops, and the write-back starts then. With
``MS_MAX_ITER`` of 1 we do not start early, because the load and the channel
reads of iteration 1 still use the channel memory, which the write-back needs
for ``FLIPS``.

The decisions come from a decision memory that takes the sign bits of every
posterior write, because the read engine still owns the posterior memory
during the last iteration.

The words of a sector do not arrive in address order, so each data word's
share of its sector CRC is computed alone and then advanced over the zero
bits of the words that follow it in the sector and of the 12 metadata bytes.
The share of a sector's word 0 starts from the initial value, the others from
zero. CRC-32 is linear, so the register after the metadata is the XOR of the
16 shares and the metadata's own share, in whatever order they come. For
example, the share of word 3 is advanced over 12 words and 96 bits. The
stored CRCs are compared once all 144 columns have passed.

``dr`` goes out after the last write has been granted. With ``MS_MAX_ITER``
of 0 the decisions and the syndrome come from the channel memory.

========= ===== =============================================================
Field     Bits  Value
========= ===== =============================================================
``ID``    4     the job's ID
``PASS``  1     ``SYNZ`` and, with the CRC bit set, all eight CRCs good
``SYNZ``  1     the syndrome of the written decisions is zero
``ITER``  8     iterations run, 0 to 20
``FLIPS`` 12    corrected bits over all 144 words, saturating at 4,095
``CRCOK`` 8     bit ``s`` set when sector ``s`` matched; all ones when the CRC
                bit is clear
========= ===== =============================================================

A zero syndrome with a bad CRC is a miscorrection and gives ``PASS = 0``.

Memories
========

============== ======================== ================ =====================
Memory         Size                     Wrapper          Macros
============== ======================== ================ =====================
posterior      144 x 2,048              ``mnf_ram_1r1w`` 64 fakeregfile_128x64
Q              192 x 2,304 (3 slots)    ``mnf_ram_1r1w`` 72 fakeregfile_128x64
entry sign     564 x 256                ``mnf_ram_1r1w`` 20 fakeregfile_128x64
layer state    12 x 4,352               ``mnf_ram_sp``   17 fakeram7_256x256
channel        144 x 768                ``mnf_ram_sp``   3 fakeram7_256x256
decision       144 x 256                ``mnf_ram_1r1w`` 8 fakeregfile_128x64
============== ======================== ================ =====================

That is 164 fakeregfile_128x64 and 20 fakeram7_256x256, 184 macros. The
architecture leaves the macro count of the decoder to this design. The
channel memory replaces the 144 x 256 memory of channel decisions (one
fakeram7_256x256) that the decoder had before it decoded behind the load.

The posterior memory is written by the write engine and read by the read
engine only. The decision memory is written with it and read by the
write-back. The channel memory is written by the load and read by the read
engine and the write-back, never by two of them in one cycle. The layer state
is written when a layer is handed to the write engine and read one layer
ahead into a register. The running minima, the finished layer, the write
engine's layer and the two old-state registers are flops. The entry orders,
the load and write-back orders and the code's column table are decoded logic
(``mnf_const_table``), because the flow refuses a constant table over 4,096
bits as a ROM.

Reset
=====

While ``rst_n`` is low, ``dj_ready``, ``dr_valid`` and ``req_valid`` are low
and a job inside is lost. A job offered in the first cycle after reset is
accepted at once. No memory is cleared, and nothing reads a memory word before
the current job has written it, except the sign and layer state in iteration
1, whose values are then ignored. A column bitmap tells which channel words
have arrived, another which posteriors have been written and a third which
decisions are final.

Timing
======

The load is 432 read grants, three for each column, in the order of first
use. Decoding runs behind it, so iteration 1 is paced by the load until about
layer 4 and loses about 185 cycles to it. After that an iteration takes
exactly 564 cycles, because the read engine no longer waits at the
scoreboard.

When decoding runs to ``MS_MAX_ITER``, the write-back trails the write
engine through the last iteration. 64 of the 144 columns are final before
the write phase of layer 10 begins, and the write-back keeps up with
the rest at one column a cycle, so it ends about 10 cycles after the last
write of layer 11. A 20-iteration job takes 11,534 cycles from acceptance to
result (28.8 us at 400 MHz), against the budget of 11,600 cycles (29 us) that
``tb_ms`` checks as ``ms_budget``. That is 11,280 entry cycles, about 185
cycles of load that iteration 1 cannot hide, and about 70 cycles from the
last read to the result.

A job that stops early does not know its last iteration in advance. Its
write-back starts at the stop and adds about 150 cycles, which is within the
budget because such a job runs at most 19 iterations.

Measured results
================

The figures below come from ``make test-units`` (target ``unit-tb_ms``,
seed 1), which checks every result and written word against the C model.
The codewords use the testbench's Gaussian soft reads with fitted LLR tables,
``MS_NORM`` of 12 and ``MS_MAX_ITER`` of 20, with the buffer port always
granted. Cycles run from the job's acceptance to the accepted result, so they
include the load and the write-back.

============== ========= ================ ========= ============ ==================
RBER           Codewords Mean bit errors  Mean ITER Frame errors Cycles per decode
============== ========= ================ ========= ============ ==================
6e-3           40        228.2            3.95      0            2,631
9e-3           40        331.0            6.33      0            3,970
1.1e-2         40        403.4            11.80     12           7,014
3e-2           2         1,131.5          20.00     2            11,534
============== ========= ================ ========= ============ ==================

All 172 checks of the run passed, including ``ms_budget``. The Gaussian
reads are another channel than the die model of use case 4, so their frame
error rate at 1.1e-2 does not compare with the figures below.

Synthesis
=========

``make syn-mnf_ms`` synthesizes the unit alone with the ASAP7 flow and times
it at the slow corner before placement, and ``make synth`` runs it for every
block. The unit has 434,169 cells including the 184 macros listed under
`Memories`_, and its worst slack at 400 MHz is +647 ps, register to register
as well. Yosys took 18 minutes and 2.3 GB.

The posterior memory has 64 macros. Its read enable used to be the issue test
of the read engine, whose cone runs through the scoreboard bit selects on the
column register, and one gate after that cone drove the ``ren_in`` pins of 32
macros, so the unit missed by 82 ps. The posterior and sign memories now read
in every cycle of a decode, which is a superset of the issued reads, and
their wrappers are built with ``EARLY_READ``, which takes the enable and
address a cycle ahead and registers them once per macro column. A read that
was not issued is never used, so results and cycle counts are unchanged, and
little power is lost because the read engine issues in nearly every cycle
after the load.

The worst path now starts at the posterior write address, which drives the
``waddr_in`` pins of all 64 macros and reaches the final-column flags through
the column's layer table. Its slew of 1.3 ns is left for placement to buffer.

Reduced sizes
=============

The lane count is the parameter ``LANES`` of ``mnf_ms`` (256 by default), and
since a lane is a bit of a circulant it is also the circulant width. The
read and write engines, the rotations, the posterior, Q, sign, layer state,
channel and decision memories and the write-back syndrome follow it. A build
with ``LANES = 32`` is meant for layout. Its buffer port stays 256 bits wide.
The load takes the low ``LANES`` bits of each read word, and the write-back
fills the bits above with zeros before the FIFO and the sector CRCs. The
entry orders and the column table stay those of the 256-bit code with the
shifts taken modulo ``LANES``, so a reduced build does not decode the
product's code and no test runs it. The message widths (8-bit posteriors,
5-bit magnitudes), the 12 layers of 47 entries and the write-back's CRC and
flip count over the 256-bit word are fixed.

``yosys -q syn/reduced.ys`` elaborates ``mnf_ms`` with ``LANES = 32`` and
applies the checks of ``make elab``, and it passes. It keeps 25
fakeregfile_128x64 and 4 fakeram7_256x256 of the 184 macros. ``make
syn-mnf_ms BUILD=build/reduced MNF_TOP_PARAMS="LANES 32"`` synthesizes it
with the same config and SDC.

Use case 4
==========

``make uc4`` compares the frame error rate of ``mnf_ms`` with that of a
floating-point min-sum on the same codewords. ``scripts/uc4.py generate``
writes three codeword sets of 2,000 codewords each into ``dv/tests/cases/uc4``
from a fixed seed. ``tb_ms +uc4=SET`` runs every codeword of a set through the
RTL with ``MS_NORM`` of 12, ``MS_MAX_ITER`` of 20 and the CRC check on,
checks each result and written word against the C model, and counts a frame
error when the syndrome is not zero or the written information differs from
what was sent. ``scripts/uc4.py reference`` decodes the same sets in NumPy and
``scripts/uc4.py compare`` prints both rates. The target is an RTL frame
error rate of at most twice NumPy's at every point.

The soft reads are those of the die model. A bit is weak with probability
0.02 and has a weakness uniform in [0, 0.02), and a read whose error rate is
``p`` flips the weak bits below ``p``. Read 0 is at the default offset, with
``p`` equal to the RBER, and reads 1 and 2 are at P1 = FEh and 02h, where the
die model's default curve gives 0.5 and 2.5 times the RBER, clipped at 0.02.
Because the flipped sets are nested, a bit whose reads disagree always has a
correct read 1, and only indices 0 and 7 can hide an error, when all three
reads fail (half the RBER). The sets therefore use the LLR table ``0xb1bfc1``:

===== ==================== =====
Index Meaning              Entry
===== ==================== =====
0, 7  all reads agree      hard decision of the reads, confidence 1
2, 3  read 1 alone says 1  1, confidence 3
4, 5  read 1 alone says 0  0, confidence 3
1, 6  never seen           0 and 1, confidence 0
===== ==================== =====

A set stores 16 encoded codewords with good sector CRCs and, per codeword,
the pool entry and the weak bits with the reads they flip. The frame error
rate does not depend on which codeword was sent, because the code is linear
and both decoders treat 0 and 1 alike, so the small pool costs nothing.

The NumPy decoder runs the same layers in the same order on the same entry
values as floats, normalizes by 0.75 with no floor, saturation or magnitude
clip, and stops when the full syndrome is zero, after at most 20 iterations.

The RBER points were chosen where the frame error rate moves from rare to
most frames, so that every figure says something. Probes of 150 to 200
codewords in NumPy gave no frame error at 1.0e-2, 18 % at 1.2e-2, 50 % at
1.3e-2 and 99.5 % at 1.5e-2, so the sets are at 1.1e-2, 1.2e-2 and 1.3e-2.

The RTL figures come from ``tb_ms +uc4=SET`` (seed 4), in which all 6,000
results and written words matched the C model, and the NumPy figures from
``scripts/uc4.py reference``, both as run by ``make uc4``.

======== =============== ========= ======== ========== ====== ============
RBER     Mean bit errors RTL ITER  RTL FER  NumPy FER  Ratio  Target 2
======== =============== ========= ======== ========== ====== ============
1.1e-2   404.9           8.22      0.0145   0.0135     1.07   met
1.2e-2   442.8           12.33     0.1990   0.1760     1.13   met
1.3e-2   479.4           16.88     0.5820   0.5505     1.06   met
======== =============== ========= ======== ========== ====== ============

With the table's natural scale of ±(4m + 2) the RTL rates were 0.0420,
0.3335 and 0.7425, that is 3.11, 1.89 and 1.35 times NumPy's, and the target
was missed at 1.1e-2. The channel values 6 and 14 of this table leave most
minima small, where the floor of the normalization costs the most, so we
doubled the scale (see `Soft input`_). The posterior and magnitude widths
were kept, because the clip at 31 and the saturation at 127 still leave room
for four messages of at most 23 on a channel value of 28.
