==================
Stripe parity unit
==================

``mnf_xor`` keeps the parity of up to eight open stripes. Each stripe has a
context in the buffer's XOR region that holds the 528 information words of
one page (context ``x`` at word 10,368 + 528x, codeword ``k`` at ``+132k``).
The stager sends an XOR job after a page has been encoded, so the page's
metadata with its CRCs is part of the parity. An accumulation reads the
page's four codewords on the source port and the context on the read port,
XORs them and writes the context back, one word per cycle.

The unit also keeps the bookkeeping that closes a stripe. It counts, per
context, the members that q has fetched and that are not yet accumulated, so
that a parity page is staged only once every earlier member is in the
context. When the parity page's channel units have been freed (its data has
gone to the NAND) the context is released and reads as free again.

Ports
=====

======================== ===== ========= =======================================
Port                     Width Direction Meaning
======================== ===== ========= =======================================
``xj_valid/ready``       1     in/out    XOR job
``xj_data``              80    in        ``MNF_XJ_`` fields: tag, context,
                                         mode, base word address of codewords
                                         0 to 3
``xjd_valid/ready``      1     out/in    XOR done
``xjd_data``             16    out       ``MNF_JD_`` fields: tag, and
                                         ``ERR`` set for a CANCEL
``xor_rd_req_valid``     1     out       buffer read request, context words
                                         (and page words of a first member)
``xor_rd_req_ready``     1     in        read request granted
``xor_rd_req_addr``      14    out       word address
``xor_rd_rsp_valid``     1     in        read data, 4 cycles after the grant
``xor_rd_rsp_data``      256   in
``xor_src_req_valid``    1     out       buffer read request, page words of an
                                         accumulation into an open context
``xor_src_req_ready``    1     in        granted
``xor_src_req_addr``     14    out
``xor_src_rsp_valid``    1     in        read data, 4 cycles after the grant
``xor_src_rsp_data``     256   in
``xor_wr_req_valid``     1     out       buffer write request
``xor_wr_req_ready``     1     in        write granted
``xor_wr_req_addr``      14    out
``xor_wr_req_wdata``     256   out
``xmb_valid``            1     in        from q, a PROGRAM with the XOR flag
                                         was fetched and not completed at once
``xmb_ctx``              3     in        its context
``unit_freed``           64    in        from the buffer's allocator, unit
                                         ``8c+u`` of channel ``c`` was freed
                                         this cycle
``xor_ctx_free``         8     out       context is empty and has no
                                         fetched members (register
                                         XOR_CTX_FREE)
``xor_ctx_pending``      8     out       context has fetched members that are
                                         not yet accumulated or cancelled
``xor_ctx_release``      8     out       one-cycle pulse, the context's parity
                                         page has left its units
``xrg_take_valid``       1     in        from rr, a REGEN_PARITY takes
                                         context ``xrg_take_ctx``
``xrg_take_ctx``         3     in
``xrg_end_valid``        1     in        from rr, the regeneration of context
                                         ``xrg_end_ctx`` has ended
``xrg_end_fill``         1     in        it ended with the context filled
``xrg_end_ctx``          3     in
``xdrop_valid``          1     in        from q, the PROG_PARITY of context
                                         ``xdrop_ctx`` completed before its
                                         COPY
``xdrop_ctx``            3     in
======================== ===== ========= =======================================

Modes
=====

All eight contexts are empty after reset, so ``xor_ctx_free`` reads 0xFF.

============= ================================================================
Mode          Action
============= ================================================================
ACC, empty    the page's 528 words are copied into the context (first
              member), which becomes open; the member count drops by one
ACC, open     each context word becomes the XOR of itself and the page word;
              the member count drops by one
COPY          the context's 528 words are copied to the job's four codewords
              (the parity page's units), or zeros when the context is
              empty, and the context is armed for release
DROP          the context becomes empty, nothing is read or written
CANCEL        the member count drops by one, nothing is read or written
============= ================================================================

sched can also lower a count without a job. When a channel reset drops a
member that is still queued in sched, it sends the member's context on
``xcn`` (no ready) and the count drops by one in the next cycle. A count can
take an ``xmb``, a CANCEL or ACC and an ``xcn`` in one cycle.

The context's state is taken when the job is accepted, so an ACC straight
after the first member of the same context already accumulates. For example,
a stripe of three data pages and one parity page runs ACC (fill), ACC, ACC,
and then COPY into the parity page's channel units, which the stager encodes
with NOCRC. The stager sends CANCEL for a member whose staging ended with an
AXI error or was cut short by a channel reset before it held all four units.
Such a member never reaches ACC, so its page is either wholly in the context
or not in it at all.

``xjd`` answers come back in job order. A job's answer goes out when its last
write has been granted, so the words are visible to any later read. DROP and
CANCEL wait until every earlier job has finished. The answer to a CANCEL has
``ERR`` set, so a member's ``xjd`` tells whether its page went into the
context. The stager does not look at ``ERR``.

A COPY of an empty context writes zeros, the parity of a stripe with no page
in it. This happens when a channel reset cancels every member of a stripe
before its accumulation, and firmware still posts the PROG_PARITY. An empty
context keeps the words of its last stripe, and the parity page's units keep
whatever they held before, so neither may reach the NAND. The context is
still read, only to keep the pipeline the same for every mode.

The unit has no channel reset input. A job that has started always runs to
its end, so a page is accumulated completely or not at all even when its
channel is reset meanwhile. The block reset empties every context and clears
every count.

Member counts and release
=========================

q sends ``xmb`` for every PROGRAM with the XOR flag when it retires the
descriptor, which is earlier than the token reaches sched, so the count of a
context always includes every member fetched before a PROG_PARITY. The
count is 10 bits wide because at most 512 commands are in flight. An ACC or
CANCEL job lowers it when the job is accepted. The stager holds a
PROG_PARITY job, before it takes any channel unit, until
``xor_ctx_pending`` of its context is low. Note that the LUN of the parity
page stays reserved for the staging while it waits.

q keeps a closing bit per context. It is set when a PROG_PARITY is fetched,
and a PROGRAM with the XOR flag that names a closing context completes with
INV_CTX at once, without a token and without ``xmb``. The bit clears on
``xor_ctx_release``.

When a COPY is accepted, its four codeword addresses are matched against the
64 unit bases in the next cycle, and the context waits for those units. Each
``unit_freed`` pulse of the page's channel clears its unit, and when all four
are clear the context is emptied and ``xor_ctx_release`` pulses. A unit is
freed when seq has sent its codeword to the NAND, so XOR_CTX_FREE shows the
context free before the parity page's tPROG ends.

A channel reset can end a parity page in four places. Once seq has taken
it, the reset frees its units, which releases the context as above. A parity
page that is staged but not yet taken by seq keeps its units through the
reset and is programmed after it. A parity page still queued in sched, or
still waiting in the stager for its members or for units, completes ABORTED
without a COPY, so no unit free will ever release its context. For that
case q keeps the tag of the PROG_PARITY that closed each context, and when
that tag completes while the context is still closing, q pulses ``xdrop``.
The context then waits until its count is zero and no job is running, and
is emptied and released like any other. Members fetched before the parity
page are still accumulated meanwhile and complete with IN_PARITY, apart
from those queued in sched on the reset channel, which are dropped and
cancelled. Waiting for running jobs keeps a late
ACC write from landing in a context that rr has meanwhile taken for a
regeneration. In every case firmware sees the ABORTED completion and
regenerates the parity with REGEN_PARITY.

The release needs no job. No ACC of the context can be in flight at that
point, because the count was zero when the parity page was staged and every
later member was completed with INV_CTX.

Regeneration
============

REGEN_PARITY refills a context from the stripe's pages when its parity
page has failed to program. rr does the reading and the XOR on its own
buffer port (see the recovery unit), and this unit only keeps the context's
state. ``xrg_take_valid`` marks the context busy, so ``xor_ctx_free`` reads
0 while rr writes it, and ``xrg_end_valid`` clears the mark. With
``xrg_end_fill`` the context opens, exactly as if its members had been
accumulated, and a later PROG_PARITY copies it out. Without it the context
is free again and its words are left as they are, which does no harm
because the next ACC into an empty context copies.

Reading a parity page
=====================

A parity page holds the XOR of its members' information words, CRC slots
included, so its sector CRCs generally do not match its sector data. Because
the code is linear the page is still a valid codeword, and we read it with
the descriptor flag ``NO_CRC``. sched copies the flag into the READ's LUN
operation (``NOCRC``), seq copies it into every landed codeword (``cwl``
``NOCRC``), and rr sends the decode job with ``CRC`` clear, so a parity
codeword passes on a zero syndrome alone. For example, ``xor_stripe`` reads
the parity page of an eight-member stripe this way, and all four codewords
must match the model's XOR of the members.

Recovery reads carry no ``NOCRC``, so a parity codeword that fails its first
decode is recovered with CRC checking on and ends uncorrectable. Firmware
should therefore set ``NO_RCV`` together with ``NO_CRC`` on a parity read.

Pipeline
========

The issue stage walks the job's words and puts one read request per cycle
into the request register of the read port and, for ACC into an open
context, of the source port. A word is issued only when both registers can
take it, so the two ports never drift more than a word apart. Every read on
the read port pushes its attributes (write address, whether a page word must
be XORed in, last word of the job, tag) into an eight-entry FIFO, and the
matching response pops them.

========== ===================================================================
Stage      Work
========== ===================================================================
issue      request registers, attributes pushed
capture    read-port response registered with its attributes
queue      a 12-entry write queue, and a 12-entry queue of source-port words
combine    the head of the write queue is XORed with the head of the source
           queue when its attributes ask for it, and loaded into the output
           register that holds the word until it is granted
========== ===================================================================

Read responses cannot be stalled, so the issue stage spends a credit on
every word and the credit returns when the word leaves the write queue.
Twelve credits cover the round trip of about ten cycles at one word per
cycle, bound both queues to 12 entries, and keep each under the 4,096-bit
limit for flop arrays.

A new ACC or COPY job is accepted as soon as the previous job's last read has
been issued, so jobs follow each other without a gap. Each context word is
read and written exactly once per job, and at most 13 words are between
their read and their write, so a job that reads words from the start of a
context can never meet a write still pending from the previous job near its
end. At most four jobs are held between ``xj`` and ``xjd``.

Throughput
==========

Every mode reads and writes one word per cycle, so a job takes 528 cycles of
issue plus the pipeline latency. The use case 2 figure in the specification
needs one job every 576 cycles (see Performance there). ``make
top-one-xor_reuse:1`` prints the mean time from the accept of an ACC job into
an open context to its done answer, measured in the top with the real
crossbar. It printed 719.2 cycles over 72 jobs. That time includes the
pipeline latency, and the next job is accepted once the previous one has
issued its last read, so jobs overlap.

Synthesis
=========

A trial synthesis of the unit with the ASAP7 flow before the source port and
the member counts were added, run by hand and not by a make target, gave
about 23,400 cells and met 400 MHz at the slow corner before placement with
788 ps of slack. The present unit has not been synthesized. The source queue
adds about 3,100 flops, and the release match is 256 comparisons of 14 bits
a cycle after a COPY, registered on both sides.

Checker
=======

``dv/checkers/mnf_xor_chk.sv`` is bound to ``mnf_xor``. It asserts the
handshake rules of ``xj``, ``xjd`` and the three buffer ports, no accept and
no request while ``rst_n`` is low, every context free and no count pending
after reset, a read response exactly 4 cycles after each grant on both read
ports, no overflow of the attribute, write, source and done queues, the
credit bound on both queues, the job bound, ACC opening and DROP and release
freeing the named context, no release of a context with pending members,
every ACC, CANCEL or ``xcn`` owed by a fetched member, and ``xor_ctx_pending``
matching a count kept by the checker. It also counts the writes owed by
granted reads per address and asserts that no read on either port is
granted while a write to its address is owed, and that every write was owed.

Tests
=====

The top-level tests ``xor_stripe`` and ``xor_reuse`` are in
``dv/tb/tests_xor.svh`` and are described in the testbench document. Both
run in NV-DDR3 and read their parity pages with ``NO_CRC``.

The tests of cancelled members and of regeneration are in
``dv/tb/tests_data.svh``.

============================= ==================================================
Test                          What it shows
============================= ==================================================
``xor_member_failed``         a member of a LUN marked failed is staged,
                              accumulated and completes LUN_FAILED with
                              IN_PARITY, and the context's PROG_PARITY goes
``xor_member_reset``          a member whose staging waits for units at a
                              channel reset is cancelled and completes ABORTED
                              without IN_PARITY, and the context's PROG_PARITY
                              goes (passes on seed 1)
``chan_reset_empty_parity``   the same for the only member of a stripe, after
                              which the PROG_PARITY must write a page of zeros
                              (in ``dv/tb/tests_chan.svh``)
``xor_parity_fail``           a parity page whose program fails completes
                              PARITY_FAIL (passes on seed 1)
``xor_regen``                 see the recovery unit
============================= ==================================================

The tests of a parity page ended by a channel reset are in
``dv/tb/tests_xor.svh``. ``xor_parity_wait_reset`` resets the channel while
the parity page waits in the stager for a member held behind an erase, and
shows the context released once that member is in. It passes on seed 1.
``xor_parity_reset_regen`` resets the channel after seq has taken the parity
page, then regenerates the parity into context 6 and rebuilds a dead member
through the new parity page. It passes on seed 1, with 4 of 4 codewords
rebuilt.

============== ================= ==============
Test           Result (seed 1)   Cycles
============== ================= ==============
``xor_stripe`` PASS              51,252
``xor_reuse``  PASS              207,975
============== ================= ==============
