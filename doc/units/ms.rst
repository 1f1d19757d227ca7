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
nothing.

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
read, 144 words apart. In the soft staging region this is
``MNF_REG_SOFT_BASE``, and read ``n`` of word ``w`` is at ``base + 144n + w``.
Read 0 is the read at the default offset, reads 1 and 2 are at the lower and
the upper soft offset. Bit ``k`` of word ``w`` has the read index

::

    i = {read2[w][k], read1[w][k], read0[w][k]}

and LLR table entry ``e = RR_LLR_TABLE[3i+2:3i]``. Bit 2 of the entry is the
hard decision (1 means the bit is more likely a 1) and bits 1 to 0 are a
confidence ``m`` from 0 to 3. With thresholds ordered as above, index 0 is a
confident 0, index 4 a weak 0, index 5 a weak 1 and index 7 a confident 1, and
the other four indices only occur on a noisy read. The table is free, so
firmware decides every mapping. For example, ``0x7c8503`` gives indices 0 and
7 confidence 3 and indices 4 and 5 confidence 1.

The decoder turns the entry into the starting posterior

::

    P = (e[2] ? -1 : 1) * (4m + 2)

so the values are ±2, ±6, ±10 and ±14 and never zero. The hard decision of a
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

An iteration runs the layers 0 to 11 in order. Within a layer the entries are
taken in ascending column order, 47 per layer, 564 per iteration. The
decoder's results equal those of running the two phases above layer by layer,
one after the other, even though the hardware overlaps them.

The hardware has a read engine and a write engine.

* The read engine issues one entry per cycle: it reads ``P_j`` and the entry's
  stored sign, rotates ``P_j`` by ``s``, forms ``Q`` and updates the running
  minima. It writes ``Q`` with the old decision bit into a Q memory with three
  layer slots.
* When the last entry of a layer has passed, the minima are normalized and the
  layer is handed to the write engine, which reads ``Q`` back, adds ``R_new``,
  rotates back and writes ``P_j``.
* While the write engine works on layer ``r``, the read engine is already on
  layer ``r + 1``. A 144-bit scoreboard marks every column that has been read
  and not yet written back, and the read engine waits before a marked column.
  So a layer never reads a posterior that an earlier layer still owes.
* The last entry of a layer is not issued until the layer before has been
  handed off, so at most one finished layer waits for the write engine.

Read pipeline (one entry per cycle):

===== =================================================================
Stage Work
===== =================================================================
R0    read ``P_j`` and the sign memory, scoreboard check
R1    rotate ``P_j`` by ``s`` (one 256-lane barrel shift)
R2    ``R_old`` and ``Q = sat(P - R_old)``
R3    ``|Q|``, minima, sign product, layer syndrome, Q and sign writes
N     normalization of the finished layer
===== =================================================================

Write pipeline:

===== =================================================================
Stage Work
===== =================================================================
W0    read ``Q`` from its layer slot
W1    ``R_new`` and ``P = sat(Q + R_new)``
W2    decision change test and rotation back by ``s``
W3    write ``P_j``, clear the scoreboard bit and the layer flags
===== =================================================================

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

The read engine may start the next iteration's layer 0 before the stop test
is made, but it holds that layer's last entry, which sets flag 0, until the
test has been made. If decoding stops, the started entries are dropped. They
have written only the Q and sign memories, which the next job does not read
before writing.

Write-back and result
=====================

The write-back engine reads the 144 final posteriors in column order. It
writes the hard decisions of words 0 to 131 to ``base + w``, over read 0, and
leaves reads 1 and 2 as they were. On the same stream it

* computes the full syndrome of all 144 columns, which gives ``SYNZ``,
* checks the eight sector CRCs exactly as ``mnf_bf`` does, when the job's CRC
  bit is set,
* counts the bits whose final decision differs from the table's hard decision
  (entry bit 2), which gives ``FLIPS``.

``dr`` goes out after the last write has been granted.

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

============== ======================== ============== =======================
Memory         Size                     Wrapper        Macros
============== ======================== ============== =======================
posterior      144 x 2,048              ``mnf_ram_1r1w`` 64 fakeregfile_128x64
Q              192 x 2,304 (3 slots)    ``mnf_ram_1r1w`` 72 fakeregfile_128x64
entry sign     564 x 256                ``mnf_ram_1r1w`` 20 fakeregfile_128x64
layer state    12 x 4,352               ``mnf_ram_sp``   17 fakeram7_256x256
channel hard   144 x 256                ``mnf_ram_sp``   1 fakeram7_256x256
============== ======================== ============== =======================

The posterior memory is written by the load and by the write engine and read
by the read engine and the write-back, never two of them at once. The layer
state is written when a layer is handed to the write engine and read one layer
ahead into a register. The running minima, the finished layer, the write
engine's layer and the two old-state registers are flops (about 22,000).

Reset
=====

While ``rst_n`` is low, ``dj_ready``, ``dr_valid`` and ``req_valid`` are low
and a job inside is lost. A job offered in the first cycle after reset is
accepted at once. No memory is cleared, and nothing reads a memory word before
the current job has written it, except the sign and layer state in iteration
1, whose values are then ignored.

Timing
======

========================= ====================================================
Step                      Cycles
========================= ====================================================
load                      432 read grants, then 2 cycles
iteration                 564 entries plus scoreboard waits, see below
write-back                144 column reads, 132 write grants, then 3 cycles
========================= ====================================================

The architecture budgets about 29 us for a 20-iteration decode, 11,600
cycles. The measured figures are under `Measured results`_.

Measured results
================

The figures below come from ``make test-units`` (target ``unit-tb_ms``, seed
1), which checks every result and written word against the C model. Codewords
at the three RBER points use fitted LLR tables (see the testbench document),
``MS_NORM`` of 12 and ``MS_MAX_ITER`` of 20, with the buffer port always
granted. Cycles run from the job's acceptance to the accepted result, so they
include the load and the write-back.

============== ========= ================ ========= ============ ==================
RBER           Codewords Mean bit errors  Mean ITER Frame errors Cycles per decode
============== ========= ================ ========= ============ ==================
6e-3           40        216.8            3.75      0            3,186
9e-3           40        330.6            6.47      0            5,037
1.1e-2         40        401.8            10.07     7            7,481
3e-2           2         1,165.5          20.00     2            14,220
============== ========= ================ ========= ============ ==================

All 171 checks of the run matched the model, and so did runs with seeds 2 to 4 (``+seed=N +verilator+seed+N``). With 40 codewords a point the
frame error rates are coarse. The comparison with a floating-point min-sum on
the same codewords, which use case 4 asks for at 2,000 codewords a point, has
not been run.

A 20-iteration job takes 14,220 cycles (35.6 us), against the budget of
11,600 cycles (29 us), so the budget is missed and ``tb_ms:ms_budget`` is on
the known-failures list. An iteration takes about 680 cycles instead of 564
because the read engine waits at the scoreboard for columns that the previous
layer has not yet written back, and because every layer costs one hand-off
cycle. Ordering each layer's columns so that those shared with the next layer
are written first and read last would remove part of the waits. We estimate
about 10 % from a schedule simulation, which is not enough on its own, so the
budget needs a second read port or a deeper overlap of the two engines.

``mnf_ms`` alone passes the elaboration checks of ``syn/elab.ys`` (no latch,
no combinational loop, ``check -assert``). It has not been synthesized or
timed on ASAP7 yet. An ORFS synthesis of the unit with ``syn/config.mk``
stops at the memory check, because Yosys turns the constant entry, row and
column tables into ROMs of up to 16,384 bits, above ``SYNTH_MEMORY_MAX_BITS``.
The tables must be rebuilt as logic the flow accepts (for example registered
per-layer lookups) before the unit can be timed.
