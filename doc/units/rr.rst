==================================
Read recovery and codeword jobs
==================================

``mnf_rr`` turns every landed codeword into a decode job and every decode
result into a DMA-out job. It is the only unit that talks to both
bit-flipping decoders, so it also balances the load between them. At full
read rate a codeword lands every 144 cycles and each decoder needs about 160
cycles for one, so both decoders are busy most of the time and the unit keeps
a queue and several jobs in flight.

The recovery steps that give the unit its name (retry ladder, soft read,
rebuild and parity regeneration) are not built yet. Their planned structure
is described at the end. Until then a codeword that fails its first decode is
reported uncorrectable at once.

Ports
=====

============================ ===== ========= ======================================
Port                         Width Direction Meaning
============================ ===== ========= ======================================
``cwl_valid/ready``          8     in/out    codeword landed, one per channel
``cwl_data``                 8x64  in        ``MNF_CWL_`` fields
``dj0_*``, ``dj1_*``         24    out       decode job to BF0 and BF1
``dr0_*``, ``dr1_*``         48    in        decode result from BF0 and BF1
``dmo_*``                    48    out       DMA-out job to buf
``prt_*``                    96    out       completion part to q
``rr_req_*``, ``rr_rsp_*``   256   out/in    buffer port, idle for now
``cfg_ctrl``                 32    in        unused for now
``cfg_rr``                   672   in        unused for now
``ch_reset_req``             8     in        channel soft reset request
``ch_reset_done``            8     out       this unit's share of the reset is done
============================ ===== ========= ======================================

Job flow
========

The eight ``cwl`` ports are served round-robin, one codeword per cycle, into
a 16-entry queue that keeps arrival order. The unit records the channel with
each entry.

Each decoder has a one-job slot in front of it. When the head of the queue is
an ordinary codeword, a decode ID is free and a slot is empty, the head moves
into a slot. If both slots are empty it goes to the decoder with fewer jobs
assigned (in its slot, inside the decoder or waiting on ``dr``), and ties
alternate. A slot offers its job on ``dj`` until the decoder takes it, so a
decoder always finds its next job waiting. The job carries the codeword
address, ``CRC = !NOCRC`` and the decode ID.

The decode ID indexes a table of 16 job contexts (tag, address, codeword
index and channel). A context is taken when a job enters a slot and freed when
its result has been handled, so at most 16 codewords are between the queue and
the DMA-out job.

Results from the two decoders and raw transfers at the head of the queue
compete for one result stage, round-robin, and one is handled per cycle when
both output FIFOs (four entries each) have room.

=============================== =========================================
Case                            Output
=============================== =========================================
``PASS`` set                    ``dmo`` with tag, address, codeword index
                                and ``ITER``
``PASS`` clear                  ``dmo`` with ``DROP`` and ``UNC``, and a part
                                with status ``UNCORR``, ``COUNT`` 1, the
                                codeword's bit in ``UNC`` and ``ITER``
raw transfer (``RAW`` set)      ``dmo`` with ``RAW`` and ``LEN``, no decode
=============================== =========================================

A part's ``ITER`` is the codeword's iteration count, capped at 127. For a
codeword that passes, buf sends the part and copies ``ITER`` from ``dmo``.

seq puts the length of a raw transfer, in 32-byte words, into bits 63 to 56 of
``cwl``. The unit multiplies it by 32 for ``LEN``, and a full 128 words wraps
to 0, which buf reads as 4,096 bytes. A parameter page of 768 bytes is 24
words and gives ``LEN`` 768.

Channel soft reset
==================

The unit drops nothing on a channel reset. A codeword that has landed has
finished its NAND phase, so it is decoded and sent on as usual. The unit
counts the jobs it holds for each channel, and ``ch_reset_done`` of a channel
rises one cycle after its count is zero and both output FIFOs are empty. The
FIFOs do not record the channel, so a reset also waits for other channels'
outputs to drain, which takes a few cycles.

Reset
=====

While ``rst_n`` is low every ready and valid output of the unit is low, and
the queue, the slots and the job contexts are emptied, so every job held by
the unit is lost. The unit accepts a ``cwl`` in the first cycle after reset.

Measured results
================

These figures come from a development harness that joins ``mnf_rr`` to two
``mnf_bf`` instances, a buffer model with the 4-cycle read latency, and eight
``cwl`` sources that land codewords as fast as the unit accepts them. Each
codeword is a random valid codeword with correct sector CRCs, one in sixteen
with a deliberately wrong CRC, and random bit errors. The harness compares
every ``dmo`` and part with the C reference model of the decoder. The first
three runs also reset channel 3 in mid-traffic. Every run had the bound
checkers of both units on and started from random initial state. The
harness is not part of the repository's test suite.

================================================ ==========================
Run                                              Result
================================================ ==========================
RBER 2e-3, 1,000 codewords, 2 % raw              0 mismatches, 161.3 cycles per codeword per decoder
RBER 1e-3, 1,000 codewords, 2 % raw              0 mismatches, 152.1 cycles per codeword per decoder
RBER 2e-3, 600 codewords, ports ready 70 %       0 mismatches, 211.5 cycles per codeword per decoder
RBER 2e-3, ``rst_n`` pulsed every 1,500 cycles   0 mismatches among the 184 codewords not lost to a reset
================================================ ==========================

The formal figure of use case 1 must come from the top-level run.

Recovery (not built yet)
========================

The plan below is how the recovery steps will fit into the unit. None of it
exists in the RTL yet.

A codeword that fails its first decode, on a command without ``NO_RCV``,
will take one of four recovery contexts instead of being reported
uncorrectable. A context holds the tag, LUN, row, codeword index and the
address of its recovery slot (``MNF_REG_RCV_BASE + 144 * context``). It walks
these steps, each one started only when the previous one has ended:

1. Retry ladder. For each level from 0 to ``RR_LEVELS - 1`` the context asks
   sched for one recovery read with ``LEVEL`` set. seq sets the read offset
   with LUN Set Features, reads the codeword into the recovery slot and
   restores the default offset. The codeword comes back on ``cwl`` with
   purpose ``RCV`` and is decoded by BF like any other job. The first pass
   ends the recovery.
2. Soft read. Three reads at the ``RR_SOFT`` offsets land in the soft staging
   region. The unit combines them word by word through its buffer port into
   3-bit read indices, maps them through ``RR_LLR_TABLE`` and hands the
   result to the min-sum decoder.
3. Rebuild. If the command names a closed stripe, the context fetches the
   member list through q, reads the same codeword of every other member and
   of the parity page into the rebuild slot, decodes each of them with steps
   1 and 2 but never a nested rebuild, and has mnf_xor accumulate their
   information words. The result is CRC-checked and then sent to buf.

Only when every step has failed is the codeword reported ``UNCORR``, with the
highest iteration count seen. Regenerating a parity page uses the same member
walk with a free XOR context as the accumulator. Recovery reads need a
request stream from rr to sched, which the interface does not define yet.

Open interface points
=====================

* The raw length in ``cwl`` bits 63 to 56 is used by seq and by this unit but
  is not named in ``mnf_defs.vh``.
* Codewords landed for a move (purpose ``MOVE``) are treated like host reads
  for now. The interface names no stream that tells buf or sched that a
  relocation codeword has been decoded.
