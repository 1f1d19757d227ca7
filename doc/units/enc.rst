=======
Encoder
=======

``mnf_enc`` fills in the sector CRCs and computes the LDPC parity of every
programmed page. One instance serves all eight channels. An encode job names
the four codewords of a staged page, and the encoder streams their 132
information words out of the buffer at one word per cycle. As the words pass
it writes the completed metadata words back and folds every word into twelve
row sums. At the end of a codeword the sums go to a solver that produces the
twelve parity words while the next codeword is already streaming in.

Ports
=====

======================== ===== ========= =======================================
Port                     Width Direction Meaning
======================== ===== ========= =======================================
``ej_valid/ready``       1     in/out    encode job
``ej_data``              72    in        ``MNF_EJ_`` fields: tag, NOCRC, the
                                         base word address of codewords 0 to 3
``ejd_valid/ready``      1     out/in    encode done
``ejd_data``             16    out       ``MNF_JD_`` fields, tag of the job,
                                         ``ERR`` always 0
``enc_rd_req_valid``     1     out       buffer read request
``enc_rd_req_ready``     1     in        read request granted
``enc_rd_req_addr``      14    out       word address
``enc_rd_rsp_valid``     1     in        read data, 4 cycles after the grant
``enc_rd_rsp_data``      256   in
``enc_wr_req_valid``     1     out       buffer write request
``enc_wr_req_ready``     1     in        write granted
``enc_wr_req_addr``      14    out
``enc_wr_req_wdata``     256   out
======================== ===== ========= =======================================

``ej_ready`` is high while the reader is idle, so a second job is taken as
soon as the first one's last read has been issued and the two overlap in the
solver and the writes. ``ejd`` goes out when the last parity word of the job
has been granted. Because metadata writes have priority over parity writes
and each codeword's parity is written before the next codeword's solve
starts, every word of the job is visible to later reads at that point.
Answers come back in job order.

With NOCRC set (a parity page) the metadata words pass through unchanged and
are not written back. The parity is computed over the words as read.

Data flow
=========

For each codeword ``k`` the reader requests words 0 to 131 from the job's
base address ``CWk``. The attributes of each request (address, word index,
NOCRC, last codeword of the job, tag) go into an eight-entry FIFO and are
popped by the matching response, so the data path needs no counters of its
own. Each word then passes three stages.

======= ======================================================================
Stage   Work
======= ======================================================================
S0      the response is registered with its attributes
S1      CRC. A data word updates the running CRC of its sector and the raw
        register of a finished sector is kept. A metadata word gets the CRCs
        of its two slots (over the slot's 12 firmware bytes on top of the
        sector register, then inverted) in bytes 12 to 15 and 28 to 31. The
        base column of the word is looked up in ``LDPC_COL``
S2      rotate and accumulate. The word is rotated by its column's four
        shifts and XORed into the four row sums. Word 0 overwrites the sums.
        On word 131 the new sums go straight to the solver
======= ======================================================================

Completed metadata words leave S1 for a four-entry write queue. The reader
issues a metadata read only when it holds a credit for that queue, so the
queue can never overflow even though read responses cannot be stalled.

Solver
======

The parity part of the matrix is ``[B T; D E]`` with gap ``g`` (two in the
generated table), and ``T`` is lower triangular. The solver keeps twelve work
rows, loaded with ``A s`` and ``C s``, and twelve parity words, and runs one
step per cycle from a small sequencer.

A triangular step ``k`` reads work row ``k``. Its value rotated left by the
diagonal shift is ``T``'s back-substitution result for parity word ``g+k``,
and it is XORed into that parity word. At the same time the row is rotated by
every shift of parity column ``g+k`` less the diagonal shift and XORed into
the rows of that column, which clears row ``k`` and updates the rows below it.
A column step does the same for ``p1`` word ``i`` with no diagonal.

============= ============= ==================================================
Phase         Cycles        Result
============= ============= ==================================================
pass 1        ``12-g``      parity words ``g`` to 11 hold ``T^-1 A s``, the
                            bottom rows hold ``E T^-1 A s + C s``
dense block   ``8g``        ``p1`` in parity words 0 to ``g-1``
column steps  ``g``         ``B p1`` and ``D p1`` folded into the work rows
pass 2        ``12-g``      ``T^-1 B p1`` added, so words ``g`` to 11 hold
                            ``p2``. Word ``g+k`` is ready after step ``k``
============= ============= ==================================================

Note that pass 2 also carries ``D p1 + E p2`` into the bottom rows, where
pass 1 left ``E T^-1 A s + C s``. For a correct solve the two cancel and
every work row ends at zero, which the checker asserts after each codeword.

The dense block multiplies by ``phi^-1`` 32 input bits at a time. For input
block ``k`` and chunk ``c`` the first row of each block ``(i, k)`` is rotated
right by ``32c`` (a constant for each chunk) and every output bit ``n`` of
``p1`` word ``i`` XORs in ``z[32c+b] & a_ik[(32c+b-n) mod 256]`` for the 32
bits ``b`` of the chunk. This costs one AND and a 32-input XOR tree per
output bit and cycle instead of a 256-input tree. The solve takes
``26 + 7g`` cycles with 32-bit chunks. With 16-bit chunks it would take
``26 + 15g``, which is 71 cycles at ``g = 3`` against a budget of about 60,
and 64-bit chunks would double the tree to save ``4g`` cycles.

Every register stage holds at most one 256-bit barrel shift. Timing
results are given under `Synthesis and timing`_.

Write path
==========

One output register drives the write port and holds its word until granted.
The metadata queue has priority over parity. The parity writer walks words
132 to 143 of the codeword and loads a word as soon as the solver marks it
ready, so the writes overlap pass 2.

The solver is free for a new codeword once its writer has loaded all twelve
words. The reader issues word 131 of a codeword only while the solver is
free. The solver can only become busy by taking a codeword, so it is still
free when that word reaches S2. Under heavy write backpressure this stalls
the reader rather than losing a codeword.

Cycle budget
============

A codeword takes 132 read cycles and a page 528. The solve and the parity
writes of a codeword run during the next codeword's reads, so only the last
codeword of a page adds its solve to the page latency.

The figures below were measured with a standalone Verilator harness that is
not part of the repository (a buffer model with the 4-cycle read latency and
no backpressure), not with a make target. The unit testbench will measure
them again.

==================================== ============ ===========
Figure                               ``g = 2``    ``g = 3``
==================================== ============ ===========
codeword to codeword, back to back   132 cycles   132 cycles
codeword handoff to last parity word 40 cycles    47 cycles
ej accept to ejd, one page alone     577 cycles   584 cycles
page to page, jobs back to back      529 cycles   529 cycles
==================================== ============ ===========

The ``g = 3`` column used a table from a modified copy of the generator,
with gap three and nonzero diagonal shifts, to exercise the parts of the
solver that the committed table leaves idle.

At 529 cycles a page the encoder handles 16,384 user bytes every 1.32 us,
about 12.4 GB/s, above the 11.02 GB/s write bus bound.

Synthesis and timing
====================

``make syn-mnf_enc`` synthesizes the unit alone with the ASAP7 flow and
times it at the slow corner before placement, with ideal clocks and the port
delays of the shared constraints, and ``make synth`` runs it for every block. It gives
218,642 cells (26,500 square microns), and the accumulator, the solver and
the dense block hold most of the logic. Every path meets the 2,500 ps period.
The worst one runs from the solver's source index register through source
select, rotation and XOR into a work row in 1,195 ps, which leaves 1,296 ps
of slack. There is no wire load before placement, so the margin is what we
keep for the wide select nets.

Checker
=======

``dv/checkers/mnf_enc_chk.sv`` is bound to ``mnf_enc``. It asserts the
handshake rules of ``ej``, ``ejd`` and both buffer ports, no accept and no
request while ``rst_n`` is low, a read response exactly 4 cycles after each
grant and never without a request, no overflow of the attribute and metadata
queues, the metadata credit bound, a handoff only to a free solver, all work
rows zero after each solve, and at most two jobs between ``ej`` and ``ejd``.

Limits
======

``ERR`` in ``ejd`` is always 0 because the encoder has no failure of its own.
The unit has no channel reset input, so a job that has started always runs
to its end. The block reset aborts the job in progress without an answer.
