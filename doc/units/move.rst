==========
Relocation
==========

A MOVE reads a page into one of the two relocation slots of the buffer,
decodes its four codewords in place, re-encodes the slot and programs it to
the destination page. The data never leaves the buffer, so a move issues no
AXI data beat. The path runs through sched, seq, rr and buf, and this section
follows one move through them.

Normal operation
================

When the token arrives, sched puts the move into two places. Its
destination program joins the write list and the hazard row of the
destination LUN, exactly as a PROGRAM fetched at that moment would. The move
itself joins a queue of moves waiting for a relocation slot
(``mnf_sched_move``). The queue is in fetch order and the slots are granted
from its head, so slots are reserved in fetch order before any source read is
sent.

A move with a slot asks for its source read. The read goes out like a
recovery read, as the highest class of the source LUN, once that LUN has no
operation in seq, no staging job and no open group. It is a READ LUN
operation with ``PURPOSE`` MOVE, ``LEVEL`` 0, ``CWMASK`` 0xF, and ``CW0`` to
``CW3`` set to the four codeword addresses of the slot. seq lands the
codewords there without taking channel units and sends no completion part
for it.

rr decodes each landed codeword like a host codeword, but sends no ``dmo``.
It counts the four results of each slot, and when the last one is in and
all four have passed it pulses ``mvd`` to sched with the slot and the fail
bit clear. A codeword that fails is recovered into the slot, as described
in `Source recovery`_ below.

The destination program waits at the head of its write list until both the
source read has ended and the verdict is in, and the move has given back its
count on the source LUN (see `Ordering`_). A good move is then sent to buf
as a staging job with source ``SRC_RELOC`` and ``RSLOT``, buf encodes the
slot in place, and the program reaches seq with the slot addresses like any
staged program. Its completion part is the ordinary program part from seq.
The slot is freed at the program's final event.

A move whose source has an uncorrectable codeword, or whose source read ends
with TIMEOUT, ABORTED or FAIL, is dropped from the write list and the hazard
row when it reaches the head, and its slot is freed at once. Two cycles
later, when the program is out of the list, sched pulses ``mvx`` to rr with
the tag and the status (UNCORR, TIMEOUT, ABORTED or LUN_FAILED), and rr sends
the move's only part (``COUNT`` 1, with every failed codeword in ``UNC`` for
UNCORR). The part must wait for the drop, because q frees the tag at the
completion and could hand it to a new command while sched still listed it.

For example, take moves A (LUN 4 to LUN 13), B (LUN 13 to LUN 4) and C
(LUN 20 to LUN 4), fetched in that order. A and B take the two slots, C
waits. Both source reads go at once, because the move programs at the heads
of LUN 4 and LUN 13 do not occupy those LUNs. When A's program finishes,
slot 0 goes to C, whose program already sits behind B's in the write list
of LUN 4.

Source recovery
===============

A source codeword that fails its first decode goes to the pending table of
``mnf_rr_rcv`` like a host codeword, marked as a move and carrying its
address in the slot. Its context runs the ladder, the soft read and the
rebuild as for a host read, with three differences:

* ladder reads land straight in the codeword's place in the slot, so a
  passing ladder decode has already corrected it there;
* a passing soft read is copied from read 0 of the soft region into the
  slot by the rebuild accumulator, which the context claims like a rebuild
  (the copy is 132 words, about 400 cycles on the ``rr`` port);
* a rebuild accumulates into the slot, and a MOVE names its source stripe
  in dwords 5 to 7 of its descriptor, because dwords 3 and 4 hold the
  destination.

The context never sends ``dmo`` or a part. Its outcome (OK, UNCORR, or the
status of a recovery read that landed nothing) leaves through the lost-read
path of the context and is counted against the slot. rr sends sched two
verdicts for such a slot. The first, with the fail bit set, goes out as
soon as all four first decodes are in. The final one goes out when every
recovery of the slot has ended, with the fail bit set if any codeword is
still uncorrectable. With recovery off, or NO_RCV set on the move, the final
verdict follows the first one a cycle later. sched marks the entry as
recovering at the first verdict and waits for the final one, so the
destination program goes only when the whole slot is corrected.

For example, a move whose codeword 2 is fixed at ladder level 1 costs the
source read, four BF decodes, then two offset reads with their decodes.
The program follows the final verdict, and the completion is the program's
part from seq. A move whose codeword 2 fails every step completes UNCORR
with ``UNC`` 0x4 and leaves the destination erased.

Copy-back
=========

A move whose destination is on its source LUN and in the same plane (row
bits 9:8 equal) uses the die's copy-back commands. The source is read with
00h-35h, the four codewords come out through 06h-E0h into the slot and are
decoded and re-encoded as for any move, and the destination is programmed
with 85h, the four codewords and 10h. We write every codeword back, not
only the corrected ones, because the scrambler seed depends on the row and
the page register still holds the source's scrambled bytes.

``mnf_sched_move`` decides when the source read enters sched's recovery
entries. The move uses copy-back when the LUN and plane match and its
program is already at the head of that LUN's write list, which it then keeps
until it is taken. From the source read's dispatch until the program is
taken, the LUN is held. sched gives it no read, recovery read, erase, other
command or suspend, so the die sees nothing between the copy-back read and
the copy-back program. A barrier of another LUN in the held LUN's scope is
the exception (see MOVE gaps in the specification's known issues). The
program itself and a drop are still picked, the program even while the LUN
owns an active barrier. Between the decision and the dispatch the LUN is not
held, so that an open cache read, read group or suspend can end and free the
LUN for the read. A first verdict with the fail bit set ends the hold and
clears the copy-back mark, so the recovery reads can reach the LUN and the
program goes as 80h-10h. The die forgets a 35h read at the next read, so an
85h after a recovery read would be refused. A move whose program is behind
another write of the LUN uses the ordinary read and program, because holding
the LUN would keep that write from going. So does a move while the other
slot holds an older move of the same source LUN that is not yet decided.
The program waits for that move, and the hold would keep out the older
move's ladder and soft reads of the LUN. ``COPYBACK`` is set on both LUN
operations in ``mnf_sched``, from a lookup of the move's tag in
``mnf_sched_move``.

A channel reset ends the copy-back, because the reset's FFh ends the die's
copy-back state, and the die would refuse an 85h that follows it.
While the request of the source LUN's channel is high the slot's copy-back
mark is cleared, so the program goes as 80h-10h with the whole slot, which
its staging job fetches in both cases. The LUN operations that wait in
sched's output queue of that channel when the reset runs leave it without
``COPYBACK``, so a copy-back read that seq had not yet taken goes as 00h-30h
and a copy-back program that had been pushed goes as 80h-10h. A move whose
program has been staged is kept, because its slot is already decoded and,
like any staged program, it is programmed after the reset.

A move whose program is still queued in sched when a reset of its source or
destination channel starts is aborted instead. We mark its slot entry
doomed, and a move granted a slot later finds itself doomed when it was
placed in the slot queue before the latest reset of either channel. Each
queued move carries its push number, and a reset start keeps the push
number it cuts at, so a move stays doomed through any number of resets.
For example, a move that waits for a slot through two resets of its source
channel is still aborted, although a one-bit epoch would be back at its
fetch value. A doomed source read
that has not left for seq ends at once as ABORTED, without touching the
die, and one already with seq ends as seq reports it. Once the read and its
verdict are in, the program is dropped like a failed move, with status
ABORTED on ``mvx``, so rr completes the move and its slot is free again. For
example, a move from LUN 3 of channel 1 to LUN 7 of channel 5, with its
source read still waiting in sched's recovery entries, ends ABORTED a few
cycles into a reset of either channel and never reads or programs a page.
A move fetched while its source channel is in reset waits for the end of
the reset before its source read is loaded.

Ordering
========

A move's program holds its place in the destination write list from fetch,
so programs and moves to one block reach the die in fetch order, and reads
of the destination page wait for the move through the hazard row like reads
behind any program. Move programs never join a multi-plane group, neither as
the first member nor as a later one, because a group member is sent without
the check for a decoded slot.

A program or erase of the source LUN fetched after the MOVE waits until the
move's source data is decided. Garbage collection relies on this when it
posts the moves of a block's valid pages and then the ERASE of the block on
one ring. The move is decided once its source read has ended and rr's final
``mvd`` for the slot is in, so every ladder, soft and rebuild step of the
source codewords is over. A move that is given up (source read ended
without data, doomed or dropped at a channel reset) is decided as well.
The erase waits at the head of its write list until every move of the LUN
fetched before it is decided, and a source read takes its hazard marks at
the fetch of its MOVE, so it never waits for that erase. The recovery reads
of a move in a slot are never held by the hazard row. The scheduler
document gives the counts, the bound and the rules that keep this wait from
closing a loop (Writes after a move). For example, a MOVE of row 0x02202 of
LUN 84 to LUN 13 whose codeword 1 needs ladder level 2, followed by an
ERASE of block 0x022 of LUN 84, sends the erase only after the two offset
reads of row 0x02202 and rr's final ``mvd``, and the move completes OK
(``ord2_recovery_erase``).

Crossed moves cannot deadlock. A slot is held only by a move whose source
read can always go (its LUN is held only by operations in seq, which
finish, and it waits only for writes fetched before its MOVE), whose
recovery reads are never held, and a waiting destination program does not
reserve its LUN. Moves that wait for a
slot are younger than every move holding one, so a write that waits for a
move never waits for one behind the slot holders' own programs.

Interfaces
==========

============================ ====== ===========================================
Signal                       From   Meaning
============================ ====== ===========================================
``mvd_valid``                rr     the four codewords of a slot are decoded,
                                    one cycle, always taken
``mvd_slot``                 rr     relocation slot 0 or 1
``mvd_fail``                 rr     at least one codeword is uncorrectable
``mvx_valid``                sched  a failed move left its write list, one
                                    cycle, always taken
``mvx_slot``                 sched  its relocation slot
``mvx_tag``                  sched  its tag
``mvx_status``               sched  UNCORR, TIMEOUT, ABORTED or LUN_FAILED
============================ ====== ===========================================

Inside sched, ``mnf_sched_move`` holds one entry per slot with the tag,
source LUN and row, destination LUN and the progress flags, and a 32-entry
queue of moves waiting for a slot. A MOVE token waits in front of the event
pipeline while that queue is full. The pipeline keeps one more bit in the
LUN row and in the link word, which marks a write list head (or next
command) that is a move.

Not built yet
=============

========================================= =====================================
Item                                      State
========================================= =====================================
rebuild of a source codeword              built as described above, and the
                                          reference model reads the stripe
                                          from the MOVE descriptor, but no
                                          top-level test covers it
final event of a source recovery read     sched counts it as a write leaving
                                          the source LUN, because the move's
                                          tag names the destination program,
                                          and ``a_flight_leave`` stops the run
                                          (see the rr unit, Moves)
source read aborted during its data      codewords that land after the drop,
output                                    and recoveries still running for
                                          them, can leave a wrong count in rr
                                          for the slot's next move, whose
                                          early verdict would also end the
                                          wait of later writes of its source
                                          LUN early. A source read that times
                                          out is tested
read-after-program hold of the source     sched holds the source read in its
                                          recovery entries behind earlier
                                          programs of its page; not yet run
                                          at the top together with source
                                          recovery, and
                                          ``move_src_after_program`` passes
                                          without the hold, so it does not
                                          show the hazard
copy-back program with a program behind   sched sends the copy-back program as
it                                        a cache page, and the next page waits
                                          in seq for one tPROG with four
                                          channel units
channel reset during a copy-back hold     the reset clears the copy-back mark
                                          and the program goes as 80h-10h
                                          (``ver_reset_copyback``, seed 806,
                                          passes)
channel reset during a move               dropped as described above; run in
                                          the tb_sched unit bench only for
                                          writes, not for moves, and not yet
                                          at the top level
========================================= =====================================

Tests
=====

The top-level tests are in ``dv/tb/tests_move.svh`` and run in NV-DDR3. The
reference model predicts the destination page from what the source decodes
to, checks the programmed page on the die (information bytes, CRCs and the C
encoder's parity), and each test reads every destination back. Every test
also counts the AXI beats of its move window, which must be two read beats
per descriptor and one write beat per completion entry and nothing more.

========================== =====================================================
Test                       Case
========================== =====================================================
``move_channels``          moves to a LUN of another channel
``move_within_channel``    moves within one channel, one to the other LUN of
                           the target
``move_crossed_luns``      three moves each way between two LUNs of a channel
``move_crossed_channels``  three moves each way between two channels
``move_host_writes``       moves and host programs into one block, fetched
                           alternately, order checked on the die trace
``move_uncorrectable``     a source beyond recovery completes UNCORR and
                           programs nothing, then a good move to the same page
``move_copyback``          two moves on one LUN at RBER 1e-3, one within its
                           plane (copy-back, with the 35h and 85h counted on
                           the pins and nothing else on the LUN between them)
                           and one to another plane (00h-30h and 80h-10h)
``move_rcv_ladder``        weak sources fixed at ladder level 1, one of them a
                           same-plane move that must fall back from copy-back
                           to 80h-10h
``move_rcv_soft``          noisy sources fixed only by the soft read
``move_src_timeout``       a source read past LTIM_TIMEOUT completes TIMEOUT
                           and programs nothing, then a move from the LUN after
                           a RESET works
``move_src_after_program`` a move of a page fetched after a program of that
                           page must move the programmed data
========================== =====================================================

``make uc5`` moves two pages of every LUN to LUNs of other channels at RBER
1e-3 (256 moves), reads every destination back, and prints the relocated
throughput, the number of moves that did not complete OK and the AXI data
beats of the move window. It passes when all moves complete OK, no data beat
was seen and no check failed.
