=============
Command queue
=============

``mnf_q`` is where firmware meets the block. It holds the APB register file,
fetches descriptors from the four submission rings into the command table,
hands a token for each valid one to ``mnf_sched``, collects the completion
parts that the other units send back, and writes completion entries to the
completion ring. A tag is taken for every fetched descriptor and freed only
when its completion entry has its B response, so the 512 tags bound every
table and queue inside the unit.

The ports are listed under "Unit ports" in the interface document. The
widths that it leaves open are given here:

================================== ===== =====================================
Signal                             Width Note
================================== ===== =====================================
``fch_len``, ``cwr_len``           8     beats minus one, as AXI ``*len``
``fch_id``, ``fdat_id``,           1     AXI ID 0 or 1
``cwr_id``, ``cwb_id``
``fdat_resp``, ``cwb_resp``        2     AXI response
``lkr_data``                       512   the command table entry
================================== ===== =====================================

Submodules
==========

=================== ==========================================================
Module              Job
=================== ==========================================================
``mnf_q_regs``      APB completer, every register, interrupt coalescing,
                    channel reset handshake
``mnf_q_fetch``     ring choice, fetch bursts, landing, retire, descriptor
                    check, token and initial record
``mnf_q_ctab``      command table and its port arbitration, lookups
``mnf_q_tags``      tag free list
``mnf_q_parts``     part arbitration and the per-tag read-modify-write
``mnf_q_cpl``       completion queue, burst writer, commit and tag release
``mnf_q_rfifo``     RAM FIFO with a prefetched head, used by the three above
=================== ==========================================================

Fetch
=====

Ring choice
-----------

A ring is a candidate when ``CTRL.ENABLE`` and its ``SQ_CTRL.ENABLE`` are set,
it is not stopped, and it has posted descriptors (``SQ_TAIL`` minus the
fetch pointer, modulo the size). Among the candidates with credit left we
take the lowest ring number. Whenever no candidate has credit left, and
that includes the case where nothing is posted at all, every ring's credit
is reloaded from ``SQ_WEIGHT`` (0 counts as 1). A ring that used up its
credit before an idle spell therefore starts the next busy spell with full
credit. A fetch of ``n`` descriptors takes ``n`` from the ring's credit,
stopping at zero. A fetch is never cut short by the credit, so a ring with
weight 1 and 16 posted descriptors still gets all 16 in one burst.

Burst size
----------

The burst is the smallest of:

* the posted descriptors,
* the slots left before the ring end,
* the slots left before the next 4 KiB boundary (64 descriptors a page),
* 16,
* the free tags.

The per-ring part of this is registered every cycle, so the choice uses
values one cycle old. That is safe because the fetch pointer of a ring only
moves when the fetcher issues (or rewinds a stopped ring, which is not a
candidate), and the fetcher needs at least three cycles before it looks
again. An out-of-range ``SQ_SIZE`` is used as 2 or 12 and
reads back as written.

A fetch then takes its ``n`` tags from the free list, one per cycle, into a
list kept for its AXI ID, and issues ``fch`` for ``2n`` beats (``fch_len`` is
``2n - 1``). Two fetches can be out at once, one per ID.

Landing and retire
------------------

Read data of the two IDs may interleave. Each ID pairs its own beats: the
even beat waits in a 256-bit register and the odd beat writes the whole
512-bit descriptor into the command table at the tag the list gives for it.
Table writes always win the port, so ``fdat_ready`` is high from the cycle
after reset on.

The retire pipeline walks the descriptors in fetch order, oldest ID first.
It reads a landed descriptor back from the table, registers it, and then
checks it, builds its token and initial record, and advances the ring's
``SQ_HEAD``. The record and token wait together in a four-entry FIFO, and
the token is released only when the record enters the part pipeline, so
no part of a command can reach ``mnf_q`` before its count is set. Retire
reads are issued only while that FIFO has room for everything in flight, so
nothing behind the table read stalls.

A descriptor is invalid when its opcode is not in the opcode table, a READ
has an empty mask, a PROGRAM's mask is not 0xF, or any of the five pointers
(metadata and the four scatter entries) has a nonzero bit in 4:0. The
pointers are checked whatever the opcode, except the metadata pointer of a
MOVE with the XOR flag, whose dwords 6 and 7 hold the source stripe. An
invalid descriptor gets a tag and its record, with count 0 and status
INVALID, so it completes at once and sends no token.

Fetch errors
------------

A descriptor counts as bad when either of its beats came back with a
nonzero ``fdat_resp``. When the retire pipeline reaches a bad descriptor it
stops the ring: ``SQ_CTRL.STOPPED``, ``ERR_STATUS[r]`` and
``IRQ_STATUS.RING_ERR`` are set, the ring's fetch pointer goes back to
``SQ_HEAD`` (which points at the bad descriptor), and that descriptor and
every later one already fetched from the ring are dropped and their tags
returned. Descriptors of the same burst before the bad one are kept. Once
firmware clears ``STOPPED`` and the dropped fetches have drained, fetching
resumes at ``SQ_HEAD``, so the bad descriptor is read again.

For example, a burst of five descriptors from slot 8 whose fourth beat returns
SLVERR keeps slot 8, drops slots 9 to 12, leaves ``SQ_HEAD`` at 9, and
refetches from slot 9 after the restart.

Command table and lookups
=========================

The table is one ``mnf_ram_sp`` of 512 x 512 bits (four ``fakeram7_256x256``).
Landing writes have the port first. Retire reads and ``lkp`` lookups share
the rest and take turns when both wait. A lookup is answered on ``lkr`` in
the cycle after ``lkp`` is accepted, so results come in request order.

Completion parts
================

Parts from the eight ``prt_seq`` ports, ``prt_buf``, ``prt_rr`` and the
initial records from retire are arbitrated round-robin (``mnf_rr_arb``) and
one enters the pipeline per cycle. Every input is taken within eleven cycles.

===== ==========================================================================
Stage Work
===== ==========================================================================
S0    arbitration and payload mux
S1    read of the tag's record from the state RAM
S2    merge, write back, and hand the record to the completion queue when the
      count reaches zero
===== ==========================================================================

The RAM read in S1 misses the write made by S2 in the same cycle, so S2 uses
the record it wrote last whenever the tags match. A write two cycles back is
already in the RAM.

The record of each tag:

=========== ===== ============================================================
Field       Bits  Update by a part
=========== ===== ============================================================
count       3     minus the part's ``COUNT``
status      8     the part's status if the record still holds OK
UNC         4     OR
INPAR       1     OR
data        64    OR, so only one part of a command should carry data
iteration   7     maximum
CID         16    set at fetch
ring        2     set at fetch
IRQ_NOW     1     set at fetch
=========== ===== ============================================================

The part that takes a nonzero count to zero finishes the command. A part with
``COUNT`` 0 only adds flags. A part that arrives for a tag whose count is
already zero changes the stored record but finishes nothing, and the checker
flags it.

Completion writer
=================

Finished records go into a 512-entry FIFO (``mnf_ram_1r1w``), which cannot
overflow because each entry holds a tag. When a write ID is free, the writer
sends one burst of every waiting entry that fits. The burst stops at the ring
end, at the last free slot (the ring is full when ``CQ_TAIL + 1`` would equal
``CQ_HEAD``), and at the 4 KiB boundary, so it is never longer than 128
beats. All entries of a burst carry the phase of their slots, which is 1 after
``CQ_CTRL.ENABLE`` is set and flips each time the write slot wraps to 0.

The address goes out on ``cwr`` and the beats on ``cwd`` from the same
cycle, and beats may be accepted before the address. One burst is sent at a
time, while the other ID can still wait for its B response.

Bursts commit in the order they were sent. When the oldest one has an OKAY B
response, ``CQ_TAIL`` moves over it, ``CMD_DONE_COUNT`` grows by its length,
the coalescing logic sees it, and its tags are read out of a second FIFO and
returned to the free list one per cycle. A younger burst that finishes first
waits for the older one.

A completion write error sets ``CQ_CTRL.STOPPED``, ``ERR_STATUS[4]`` and
``IRQ_STATUS.RING_ERR``. No burst is issued from the cycle the error response
reaches the writer, and the failed burst and any burst behind it are not
committed. When both IDs are quiet, the write slot goes back to ``CQ_TAIL`` and
the FIFO read point to the first uncommitted entry, so after firmware clears
``STOPPED`` the same entries are written again to the same slots. No entry is
lost and none is committed twice. A command counts as complete at the commit,
never at the ``cwd`` beat, which a rewritten entry crosses more than once.
``mnf_q_chk`` checks that no burst starts while the ring is stopped and that
the first burst after a stop is written at ``CQ_TAIL``.

Setting ``CQ_CTRL.ENABLE`` from 0 to 1 restarts the ring. Once nothing is
outstanding, ``CQ_TAIL`` and the write slot go to 0 and the phase to 1, so
firmware that reprograms the ring also writes ``CQ_HEAD`` to 0.

Tags
====

Tags are handed out from a counter until every one of the 512 has been used
once, and after that from a FIFO of freed tags, so there is no fill phase
after reset. Tags dropped by a fetch error go to the list ahead of tags
released by the completion writer, which waits a cycle when both come at
once. ``TAGS_FREE`` counts both sources. ``STATUS.IDLE`` is high when all 512
tags are free and no fetch is out.

Registers and interrupts
========================

Every APB access has one wait state. The first access cycle decodes the
address and registers the read data and ``PSLVERR``, and a write takes effect
in the second, when ``PREADY`` is high. ``PREADY`` is low during reset, and an
access whose setup phase is the first cycle after reset completes normally.
Byte strobes apply to every writable field. Addresses that the interface
document does not list (for example 0x001C, the gap at +0x1C of each ring,
0x018C, 0x064C and 0x065C) answer with ``PSLVERR`` and change nothing.

``IRQ_STATUS.CQ`` is set when the entries committed since it was last set
reach ``COAL_COUNT`` (0 is taken as 1), when ``COAL_TIMER`` cycles have passed
since the first of them, or at once when a committed burst holds an entry
with the IRQ_NOW flag, or with a nonzero status while ``CTRL.ERR_IRQ_NOW`` is
set. Setting the bit empties the count and stops the timer. ``irq`` is
``IRQ_STATUS & IRQ_ENABLE`` reduced by OR.

Channel reset
=============

Writing 1 to ``CH_CTRL.RESET`` raises ``ch_reset_req`` for that channel. It
stays high until all four ``ch_reset_done`` bits of the channel are high, and
then drops and sets ``IRQ_STATUS.CH_RESET``. ``CH_CTRL.RESET`` reads 1 from
the write until then. A request written while some unit still holds its done
bit from the previous reset waits until every done bit is low, so a stale
done bit cannot end the new reset at once.

Closing contexts
================

Retire keeps a closing bit for each of the eight XOR contexts. A PROG_PARITY
sets the bit of its context, a PROGRAM with the XOR flag that names a
closing context completes with INV_CTX without a token, and every other
member is announced to ``mnf_xor`` on ``xmb``. The bit clears on
``xor_ctx_release``.

Retire also keeps the tag of the PROG_PARITY that set each bit. When that tag
completes while the bit is still set, the parity page never had its data
copied out of the context (a channel reset aborted it before it had
units), so no release would ever come. q then pulses ``xdrop`` with the
context, and ``mnf_xor`` releases it once its last member is in. The tag is
compared because a released context may already be closing again for the
next stripe when an older parity page completes.

Internal state
==============

============================== ======================= =======================
State                          Size                    Where
============================== ======================= =======================
command table                  512 x 512 bits          ``mnf_ram_sp``, 4 macros
per-tag records                512 x 106 bits          ``mnf_ram_1r1w``
completion FIFO                512 x 112 bits          ``mnf_ram_1r1w``
tags of queued entries         512 x 9 bits            ``mnf_ram_1r1w``
tag free list                  512 x 9 bits            ``mnf_ram_1r1w``
fetch pointer, head, credit    4 x (12 + 12 + 8) bits  flops
tag lists of the two fetches   2 x 16 x 9 bits         flops
closing bits and their tags    8 x (1 + 9) bits        flops
even-beat holders              2 x 256 bits            flops
retire FIFOs                   4 x 168 and 4 x 128     flops
burst records                  2 x (length, flags)     flops
============================== ======================= =======================

Assertions
==========

``dv/checkers/mnf_q_chk.sv`` is bound into every instance of ``mnf_q``.

======================= ======================================================
Assertion               Property
======================= ======================================================
``a_quiet_in_reset``    from the second reset cycle on, no valid, ``PREADY``,
                        ``irq`` or ``lkr_valid`` is high
``a_*_hold``            ``tok``, ``fch``, ``cwr`` and ``cwd`` hold valid and
                        payload until accepted
``a_fch_shape``         a fetch is whole descriptors, at most 32 beats, and
                        stays inside one 4 KiB page
``a_cwr_shape``         a completion burst is at most 128 beats, 32-byte
                        aligned, and stays inside one 4 KiB page
``a_cwd_last``          ``cwd_last`` marks exactly the burst's last beat
``a_fdat_id``           fetch data arrives only for an ID with a fetch out
``a_lkr``               ``lkr_valid`` follows each accepted ``lkp`` by one
                        cycle and never comes otherwise
``a_tags_bound``        ``TAGS_FREE`` never exceeds 512
``a_entry_bound``       the completion FIFO never holds more than 512 entries
``a_part_count``        a counted part never settles more than its tag waits
                        for
``a_irq``               ``irq`` equals ``IRQ_STATUS & IRQ_ENABLE`` reduced by
                        OR
``a_slverr``            ``PSLVERR`` only with ``PREADY``
======================= ======================================================

Limits
======

* Part data is combined by OR, so a command whose parts both carry data
  reports the OR of them.
* A part for a tag whose command has already finished is not rejected. The
  other units must not send one (a ``COUNT`` 0 part after its command's last
  counted part would land on a freed or reused tag).
* ``SQ_SIZE``, ``SQ_TAIL`` or ``CQ_SIZE`` changed while a ring is enabled and
  busy give undefined pointer values.
