=================================
Min-sum decoder unit testbench
=================================

``tb_ms`` drives one ``mnf_ms`` through its job, result and buffer ports and
compares everything the decoder produces with the C reference model. The model
follows the arithmetic, schedule and stop rule of the min-sum unit document,
not the RTL, and decodes layer after layer without any of the hardware's
overlap. Every result field and every written word must match it exactly. The
bound checker ``mnf_ms_chk`` runs in the same simulation.

Files
=====

============================ ===================================================
File                         Content
============================ ===================================================
``dv/unit/ms/tb_ms.sv``      clock, reset, buffer model, job driver, monitors,
                             scoreboard and the test sequence
``dv/unit/ms/ms.f``          file list, paths from the repository root
``dv/c/mnf_ms_model.c``      soft codeword source and decoder model, over DPI
``dv/c/mnf_ms_model.h``      the DPI functions
``dv/c/mnf_dv.c``            encoder and zlib CRCs, shared with the top level
============================ ===================================================

``make test-units`` builds and runs it (target ``unit-tb_ms``) like the other
unit testbenches. ``+seed=N`` reseeds the codeword source and ``+codewords=N``
sets the number of codewords at each RBER point (40 by default).

Codewords
=========

The model fills 4,224 random information bytes, writes the eight sector CRCs
with zlib and encodes the codeword with the testbench encoder. Each bit is
sent as +1 or -1 with Gaussian noise, whose sigma makes the hard read's error
rate equal to the requested RBER. Read 0 thresholds at 0, reads 1 and 2 at
minus and plus half a sigma. The LLR table is drawn per codeword in one of
three ways:

* fitted: indices 0 and 7 confident (magnitude 2 or 3), indices 4 and 5 weak
  (0 or 1), the four indices that never occur random,
* random: all 24 bits random, which mostly fails and tests the arithmetic far
  from normal values,
* hard: every used index at magnitude 3.

A CRC fault flips one bit of a sector after its CRC was written and before
encoding, so the codeword is valid and the sector's CRC is wrong.

Buffer model and checks
=======================

The buffer is a 16,384-word array. A granted read returns the word as it
stood at the grant, exactly four cycles later. ``req_ready`` and ``dr_ready``
are random with a per-phase percentage. The testbench checks, as they happen,
that each of the 432 soft words is read exactly once, that each of the 132
information words is written exactly once with the model's word and only
after the last read, and that ``dr`` comes only after the last write. The
order of reads and writes is left to the design, because the write-back
sends the words in the order in which they become final. After the result it checks all 432 words of the job in
the buffer and every result field against the model, plus rules that hold
whatever the model says (``PASS`` only with ``SYNZ`` and good CRCs, ``ITER``
at most the limit and 20, reserved bits zero). While ``rst_n`` is low no port
may be active, and a job offered in the first cycle after reset must be taken.

Sequence
========

================== =============================================================
Phase              Content
================== =============================================================
directed           error-free with CRC on and off, hard table, one and eight
                   CRC faults, CRC faults with decodable errors and CRC off,
                   the last possible buffer address, ``MS_NORM`` 0, 8, 12, 15,
                   random tables, ``MS_MAX_ITER`` 31 (taken as 20)
iteration limits   ``MS_MAX_ITER`` 0 to 3 at error-free, 9e-3 and 1.4e-2, and
                   7 at 1.6e-2
back-pressure      eight jobs with grants at 20 to 90 % and ``dr_ready`` at 10
                   to 100 %
reset              ``rst_n`` pulsed while loading, decoding and writing back,
                   each followed by a job in the first cycle after reset
RBER points        40 codewords each at 6e-3, 9e-3 and 1.1e-2, fitted tables
budget             two 20-iteration failures, timed from acceptance to result
================== =============================================================

The testbench also counts its cover points (early stop, iteration-limit
failure, ``MS_MAX_ITER`` 0 with errors, a limit above 20, miscorrection, bad
CRC with checking off, reset in each step) and fails when one is not hit.

Result lines
============

A failed check prints ``MISMATCH`` with the job and its parameters, and at the
end ``FAIL ms_model``. The mean time of the two 20-iteration jobs, from
acceptance to the accepted result, is checked against the budget of 11,600
cycles and reported as ``FAIL ms_budget`` when it is over.
The last line is ``N passed, N failed``.
