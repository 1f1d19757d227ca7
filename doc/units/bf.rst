=====================
Bit-flipping decoder
=====================

``mnf_bf`` is the hard-decision LDPC decoder. Two instances run side by side,
each taking decode jobs from ``mnf_rr``. A decoder works on three codewords at
once: it loads one from the buffer, decodes a second and writes the third back.
Decoding walks the 144 circulant columns four at a time, flips bits whose
checks disagree with them, keeps the syndrome current as it goes, and stops as
soon as an iteration leaves the syndrome at zero.

The decoding rule below is the contract with the C reference model. A model
that follows it produces the same decisions, iteration counts and flip counts
as the RTL for every codeword.

Ports
=====

===================== ===== ========= ==========================================
Port                  Width Direction Meaning
===================== ===== ========= ==========================================
``dj_valid/ready``    1     in/out    decode job
``dj_data``           24    in        ``MNF_DJ_`` fields: address, CRC, ID
``dr_valid/ready``    1     out/in    decode result
``dr_data``           48    out       ``MNF_DR_`` fields, see `Results`_
``rd_req_valid``      1     out       buffer read request
``rd_req_ready``      1     in        read request granted
``rd_req_addr``       14    out       word address
``rd_rsp_valid``      1     in        read data, 4 cycles after the grant
``rd_rsp_data``       256   in
``wr_req_valid``      1     out       buffer write request
``wr_req_ready``      1     in        write granted
``wr_req_addr``       14    out
``wr_req_wdata``      256   out
``cfg_max_iter``      8     in        ``BF_MAX_ITER``, sampled when a
                                      codeword starts decoding
===================== ===== ========= ==========================================

A job names the first of the codeword's 144 words. The decoder reads all 144,
writes words 0 to 131 back to the same addresses, and then answers with
``dr``. Results come back in job order and carry the job's ID.
``dj_ready`` is high when the load engine is idle, no loaded codeword is
waiting and a memory is free. A decoder therefore holds at most four jobs:
one loading, one decoding, one waiting for the write-back engine and one
being written back.

Structure
=========

The decoder has three engines that share a pool of five codeword memories.
Each memory holds 144 columns as 36 words of four columns, built as four
``mnf_ram_sp`` lanes of 36 x 256 bits (one ``fakeram7_64x256`` each), so one
decoder has 20 macros. Column ``j`` is lane ``j mod 4`` at word ``j / 4``.

================ ==============================================================
Engine           Job
================ ==============================================================
load             reads the 144 words, writes them to a free memory and builds
                 the codeword's syndrome as the words arrive
decode           runs the iterations on its own syndrome register
write-back       reads the final decisions, writes words 0 to 131 to the
                 buffer, checks the sector CRCs and sends ``dr``
================ ==============================================================

While a codeword decodes it uses three memories. One holds the received word
``y`` and is only read. The other two hold the current decisions ``x`` and
swap roles every iteration: one is read and the other written. This is why a
single-port macro is enough. The received bits are needed because the flip
rule compares each decision with the bit that was read from the NAND. The
fourth and fifth memories hold the codeword being loaded and the one being
written back. A codeword whose decoding has ended keeps only the memory with
its final decisions, and the other two go back to the pool.

The load and decode engines look up the column table ``LDPC_COL`` every
cycle, the load engine one column (52 bits) by word count and the decode
engine one group of four columns (208 bits) by group. Both go through
``mnf_bf_table``, which builds each output bit as an OR over the decoded
index. An indexed array of the table would be inferred as a ROM of 64 x 194
or 256 x 49 bits after constant trimming, and the synthesis flow refuses a
memory over 4,096 bits. The table costs no cycle, since the lookup is
registered in the same stage as before.

Decoding rule
=============

Notation
--------

Column ``j`` (0 to 143) has ``w_j`` entries ``(r_e, s_e)`` from ``LDPC_COL``,
four for information columns and three for parity columns. ``x_j`` is the
current 256-bit decision of column ``j`` and ``y_j`` the received word. The
syndrome is twelve 256-bit rows, ``S_r = XOR over j and e with r_e = r of
rotr(x_j, s_e)``, with ``rotr`` as in the LDPC code section of the interface
specification.

Bit ``k`` of column ``j`` takes part in check ``(r_e, (k - s_e) mod 256)`` of
each of its entries. Its unsatisfied count is

::

    u = sum over e of S[r_e][(k - s_e) mod 256]      (0 to w_j)

and its disagreement bit is ``d = x_j[k] xor y_j[k]``.

Flip rule
---------

Every iteration ``t`` runs at a level ``L(t)`` of 0, 1 or 2. The bit flips
when both hold::

    u >= 2
    u + d >= max(w_j - L(t), 2)

which gives these thresholds:

===== ========================================== ========================================
Level Information column (weight 4)              Parity column (weight 3)
===== ========================================== ========================================
0     ``u = 4``, or ``u = 3`` with ``d = 1``     ``u = 3``, or ``u = 2`` with ``d = 1``
1     ``u >= 3``, or ``u = 2`` with ``d = 1``    ``u >= 2``
2     ``u >= 2``                                 ``u >= 2``
===== ========================================== ========================================

The level starts at 0 for every codeword. ``L(1) = 0`` and ``L(2) = 1``.
From iteration 3 on, ``L(t) = min(L(t-1) + 1, 2)`` if iteration ``t-1``
flipped no bit, and ``L(t) = L(t-1)`` otherwise. The level never falls within
a codeword.

The strict first iteration removes the bits that every check condemns. Level
1 is the working level. Level 2 is reached only when an iteration at level 1
stalls, and it frees trapping patterns whose bits see two unsatisfied checks
each. The rule ``u >= 2`` keeps a single unsatisfied check from ever flipping a
bit, which stops two parity bits sharing a check from swapping an error back
and forth.

Schedule
--------

An iteration visits the groups ``g = 0, 1, ..., 35`` in order, one group per
cycle. Group ``g`` holds columns ``4g`` to ``4g+3``. All four columns of a
group decide from the same syndrome snapshot, and their flips are applied to
``x`` and to the syndrome together.

The syndrome update of a group reaches the snapshot four groups later,
because of the pipeline. The snapshot used by group ``g`` of iteration ``t``
contains

* every flip of iterations 1 to ``t-1``,
* the flips of groups 0 to ``g-4`` of iteration ``t``,

and none of groups ``g-3`` to ``g-1``. For example, group 10 of iteration 3
decides on the syndrome left by iteration 2 plus the flips of groups 0 to 6 of
iteration 3. Groups 0 to 3 see exactly the syndrome left by the previous
iteration. A flip of column ``j`` updates every
row ``r_e`` by ``rotr(f_j, s_e)``, where ``f_j`` is the flip mask.

Start and stop
--------------

The load engine computes the syndrome of the received word. If it is zero the
codeword ends with ``ITER = 0`` and nothing is flipped. So does every codeword
when ``cfg_max_iter`` is 0.

Otherwise iterations ``t = 1, 2, ...`` run, and after every complete iteration
the decoder checks, in this order:

1. The syndrome is zero. Decoding ends with ``SYNZ = 1`` and ``ITER = t``.
2. Iteration ``t`` ran at level 2 and flipped no bit. Decoding ends as a
   failure with ``ITER = t``. Nothing would change in later iterations, so
   running them would only cost time.
3. ``t`` equals ``cfg_max_iter``. Decoding ends as a failure with
   ``ITER = t``.

The syndrome is tested only at iteration boundaries, never in the middle of
an iteration. The decisions are split between the two ``x`` memories in the
middle of an iteration, so an earlier stop would need a copy pass anyway.

Reference pseudocode
--------------------

::

    x = y; S = syndrome(y); iter = 0; flips = 0
    if S == 0 or max_iter == 0: return
    L = 0
    for t in 1 .. max_iter:
        if t == 2 or (t > 2 and not flipped): L = min(L + 1, 2)
        flipped = false
        for g in 0 .. 35:
            if g >= 4: apply update[g - 4] to S
            for p in 0 .. 3:                      # all from the same S
                j = 4g + p
                f[p] = bits k with u >= 2 and u + d >= max(w_j - L, 2)
            for p in 0 .. 3:
                x[4g + p] ^= f[p]; flips += popcount(f[p])
                update[g] += rotr(f[p], s_e) into row r_e, for each entry e
            flipped |= any f[p] nonzero
        apply update[32 .. 35] to S
        iter = t
        if S == 0: break
        if not flipped and L == 2: break

Here ``update[g]`` collects the row updates of group ``g``, which are
XORed into ``S`` when group ``g + 4`` starts or at the end of the iteration.

Write-back and CRC
==================

When decoding ends, the write-back engine reads the final decisions column by
column and writes words 0 to 131 to the job's address plus the word index, in
order. Every codeword is written back, including one that failed, so the
buffer always holds the decoder's last decision.

With the job's CRC bit set, the engine checks the eight sectors as the words
pass. The CRC of sector ``s`` runs over words ``16s`` to ``16s+15`` and then
over bytes 0 to 11 of metadata slot ``s`` (word ``128 + s/2``, bytes
``16(s mod 2)`` onward), with ``mnf_crc32`` and zlib's initial value and final
inversion. The result is compared with slot bytes 12 to 15, least significant
byte first. With the CRC bit clear no comparison is made.

Results
=======

``dr`` goes out after the last write of the codeword has been granted.

========= ===== =============================================================
Field     Bits  Value
========= ===== =============================================================
``ID``    4     the job's ID
``PASS``  1     ``SYNZ`` and, with the CRC bit set, all eight CRCs good
``SYNZ``  1     the final syndrome is zero
``ITER``  8     iterations run, as defined under `Start and stop`_
``FLIPS`` 12    bit flips over the whole decode, a bit flipped twice counted
                twice, saturating at 4,095
``CRCOK`` 8     bit ``s`` set when sector ``s`` matched its CRC; all ones when
                the CRC bit is clear
========= ===== =============================================================

A zero syndrome with a bad CRC is a miscorrection and gives ``PASS = 0``.

Reset
=====

While ``rst_n`` is low, ``dj_ready``, ``dr_valid`` and both buffer request
valids are held low, and every job inside the decoder is lost. A job offered
in the first cycle after ``rst_n`` rises is accepted at once, because all
five memories are then free. The memories themselves are not cleared, and
nothing reads a memory before the load engine has written it.

Timing
======

========================= ====================================================
Step                      Cycles
========================= ====================================================
load                      144 read grants, one word per cycle when granted
iteration                 39, that is 36 group cycles and 3 cycles for the
                          last writes of one ``x`` memory to finish before the
                          next iteration reads it
write-back                132 write grants
========================= ====================================================

A group passes five pipeline stages: memory read, syndrome select and rotate,
count and flip, rotate back and memory write, and syndrome update. The next
iteration is started speculatively before the zero test of the previous one
is known. When the test finds zero, the two groups already issued are
dropped. They cannot flip anything, because every ``u`` is 0, and the memory
they write is the one being freed.

Load, decode and write-back of neighbouring codewords overlap, so the time per
codeword is roughly the largest of the three. At RBER 2e-3 decoding takes
about 3.4 iterations on average, so the 144-cycle load is usually the limit.
A codeword that fails costs far more, because it normally runs to
``cfg_max_iter`` (780 cycles at the default of 20).

Measured results
================

``make unit-tb_bf`` drives one ``mnf_bf`` with random valid codewords and
independent random bit errors, answers the buffer ports at once, and checks
every result and written-back word against the C model. Cycles per codeword
are counted from the first job to the last result and divided by the number
of codewords. The run fails if the figure at RBER 2e-3 exceeds 288. Because
the buffer answers at once here, the use case 1 run must still show the
figure with the real buffer behind the decoder.

=============== ========= ============ ========= ===================
RBER            Codewords Frame errors Mean ITER Cycles per codeword
=============== ========= ============ ========= ===================
1e-3            1,000     0            2.17      154.4
2e-3            1,000     5            3.42      167.2
=============== ========= ============ ========= ===================

One decoder was synthesized alone by an earlier form of the synthesis
target, which took any module as its top, before the column table moved into
the shared ``mnf_const_table``. It had 479,084 cells including its 20 macros
and met 400 MHz at the slow corner before placement with 1,097 ps of slack.
That figure has no wire load and no buffering of the wide select and shift
nets, so it says little about timing after placement. Today
``make syn-mnf_bf`` gives the decoder's figure, and ``make synth`` runs it
last of the blocks. It has not yet been run on the current tree (see the
README).
