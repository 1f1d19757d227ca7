=========
Scheduler
=========

``mnf_sched`` decides which command goes to which LUN next. Every command
token from ``mnf_q`` joins a list of its LUN, and each channel's LUNs are
served round-robin, one LUN operation per cycle at most, with reads ahead of
writes on each LUN. A
program first goes to ``mnf_buf`` as a staging job and reaches ``mnf_seq``
only when its data is in the buffer. Reads wait while their LUN has an
earlier program of the same page or an earlier erase of the same block.

The unit handles one event per cycle in a three-stage pipeline. An event is a
new token, a LUN event from a channel, a staging result, a flush of a staged
program, a dispatch or a hazard-row claim (see `Ordering`_). All per-LUN
lists and hazard rows live in RAM, and the pipeline forwards rows between
events on the same LUN, so a burst of tokens for one LUN is taken at one per
cycle.

The ports are listed under "Unit ports" in the interface document.
``cfg_ctrl`` bit ``SUSPEND_EN`` and the ``SUSP_*`` fields of ``cfg_sched``
control suspend, ``MULTI_PLANE`` enables grouping, ``CACHE_READ`` enables
cache read chains, ``CACHE_PROG`` enables cache program chains and ``AGING``
sets the write aging limit. Both inputs are registered at the block edge,
so a register write takes effect one cycle later than it reaches the port.

Submodules
==========

========================= ===========================================================
Module                    Job
========================= ===========================================================
``mnf_sched``             input slices, output queues, dispatch pick, barriers,
                          channel reset share
``mnf_sched_pipe``        event pipeline, the LUN, operation and link tables,
                          per-LUN flags
``mnf_sched_pick``        round-robin pick over the 16 LUNs of one channel
``mnf_sched_map``         token opcode to list class and LUN operation
``mnf_sched_slots``       outstanding staging jobs and staged group members
``mnf_sched_susp``        per-LUN suspend state
``mnf_sched_hz``          hazard row update (enter a write, book a completion)
``mnf_sched_look``        hazard row lookup (read hold, room for a write)
``mnf_sched_look_ahead``  the same lookup on the row as the event's update
                          leaves it
========================= ===========================================================

Commands
========

Each token is mapped to a class and a LUN operation code. Programs and
erases share the write list, so their order on a LUN is always fetch order.

================== ======== ================ ==================================
Opcode             List     LUN operation    Note
================== ======== ================ ==================================
READ               read     ``READ``         ``CWMASK`` from the token,
                                             ``NOCRC`` and ``NORCV`` from
                                             the flags
PROGRAM            write    ``PROGRAM``      staged from the host, ``XEN`` and
                                             ``NOCRC`` from the flags
PROG_PARITY        write    ``PROGRAM``      staged from the XOR context,
                                             ``NOCRC`` set
ERASE              write    ``ERASE``
RESET              other    ``RESET``
SET_FEAT           other    ``SET_FEAT``     target barrier
GET_FEAT           other    ``GET_FEAT``
LUN_SET_FEAT       other    ``LSET_FEAT``
LUN_GET_FEAT       other    ``LGET_FEAT``
PARAM_PAGE         other    ``PARAM``
READ_ID            other    ``READ_ID``
MODE_SWITCH        other    ``MODE_SW``      channel barrier
TRAIN              other    ``TRAIN``
MOVE               write    ``PROGRAM``      in the destination LUN's lists,
                                             staged from its relocation slot
                                             (see the Relocation section)
REGEN_PARITY       none     none             handed to rr on ``rgn``
================== ======== ================ ==================================

The LUN of a token is ``{CH, TGT, LUNSEL}``, which is the LUN number of the
interface document. A LUN operation of a token carries ``PURPOSE`` host and
``LEVEL`` 0, and recovery and move source reads carry their own (see
`Recovery reads`_). ``CACHE`` is set only on a read that continues a cache read
chain (see `Cache read`_).

Pipeline
========

=========== ===================================================================
Stage       Work
=========== ===================================================================
0           pick the event, read the LUN's row from the LUN table, write the
            operation word of a new token
1           take the row (forwarded from the write-back register if it holds
            the same LUN), find the list head of a dispatch, read the
            operation and link words of the event's tag
2           take the row again through the same forward, update lists and
            hazard row, push a LUN operation or staging job, set the per-LUN
            flags, write the row back and load the write-back register
=========== ===================================================================

Stage 0 takes, in this order: a LUN event (round-robin over the channels), a
staging result, a flush, then a dispatch or a token, alternating when both
wait. Non-final LUN events (``ACCEPTED``, ``BUSY``, ``FREE``, ``SUSPENDED``,
``RESUMED``) need no table work. ``SUSPENDED`` and ``RESUMED`` go to the
suspend module, and so does ``BUSY``, which starts the minimum suspend time.
Only ``DONE``, ``FAIL``, ``TIMEOUT`` and ``ABORTED`` count as the final event
of an operation. A final event with ``CLOSE`` set belongs to a CACHE_END,
which has no command behind its tag, so it only lowers the LUN's count of
operations in seq.

Three forwards are needed, and the pipeline model found each of them (see
`Model checking`_). The tables are ``mnf_ram_1r1w`` wrappers, which return the old
word when a read meets a write, so a row read in the cycle its LUN is written
back is stale. Stage 1 therefore takes the row from the write-back register
when it holds the same LUN, and stage 2 does the same for the event that
wrote back one cycle earlier. The link word of a dispatch is forwarded the
same way from the link written one cycle earlier, which happens when a token
is appended behind the head that is being dispatched.

A LUN picked for a dispatch or claim is marked in stage 0 and cleared in
stage 2, so it is never picked twice while its first pick is in flight. A
LUN operation or staging job is pushed only if stage 0 saw room for it in the
output queue, counting the events still in the pipeline, so the queues
(four LUN operations per channel, two staging jobs) never overflow. After
reset the LUN table is cleared in 128 cycles, during which no event is taken.

Per-LUN state
=============

LUN table row (128 rows of 626 bits). The field names are the ``LS_``
localparams of ``mnf_sched_pipe``, and the link fields are its ``LK_``
localparams.

=================== ===== =====================================================
Field               Bits  Meaning
=================== ===== =====================================================
head, tail x3       54    first and last tag of the read, write and other lists
not empty x3        3     list holds a tag
read head row       20    row of the read at the head
write head row      20    row of the write at the head
write head erase    1     head of the write list is an erase
write head no entry 1     head of the write list has no hazard entry yet
other head barrier  2     head of the other list is a barrier, channel scope
overflow in         11    writes fetched without a hazard entry, counted
                          modulo 2,048
overflow out        11    of those, the writes that have claimed an entry
read head marks     22    overflow in and writes fetched, both taken when the
                          read at the head was fetched
writes fetched      11    every write token, modulo 2,048
writes dispatched   11    every write sent to seq or buf
write base          11    number of the first write in flight
writes in flight    4     dispatched and not yet finished or dropped
group planes        4     planes already sent in the open group
group count         2     members already sent in the open group
hazard row          384   eight entries, below
write head time     16    fetch time of the write at the head, in units of
                          256 cycles
write head aged     1     the write at the head has waited past the limit
write head move     1     the write at the head is a move
head epochs x3      3     channel epoch at the fetch of each list head
reads queued        10    length of the read list
read rotations      10    held read heads moved to the tail since the last
                          other event of the LUN
read list turned    1     a rotation has taken the read list out of fetch
                          order since it was last empty
write head moves    12    MOVEs fetched from this LUN before the write at
                          the head (see `Writes after a move`_)
=================== ===== =====================================================

Hazard entry (48 bits):

=============== ===== =========================================================
Field           Bits  Meaning
=============== ===== =========================================================
valid           1
whole block     1     a program was fetched behind an erase of this block
block           12    row bits 19:8
lowest page     8     lowest uncompleted program page
highest page    8     highest fetched program page
programs        9     fetched, uncompleted programs of the block
erases          9     fetched, uncompleted erases of the block
=============== ===== =========================================================

Link word (512 x 74 bits): next tag, and the next command's row, erase bit,
no-entry bit, barrier bits, fetch time, overflow mark, move bit, epoch and
moves mark,
so that popping a
head also yields the new head's fields without a second RAM read. In the
read lists the fetch time field holds the read's writes-fetched mark
instead. Operation word (512 x 83 bits): the
LUN operation code, row, codeword mask, feature address and data, staging
source, ``XEN``, ``NOCRC``, ``NORCV``, XOR context, class and barrier bits.

Per-LUN flags in flops (128 each): operations outstanding in seq (0 to 8),
group being formed and its class, group open at seq (last operation sent had
``LAST`` clear), staging outstanding, picked, ready per class, list not
empty, write head is a program, write head aged, other head is a barrier and
its scope, claim wanted, pair wait, last operation sent was a plain host read (chain),
cache read sequence open, last operation sent was a cache page, members sent
of the open group and planes of the last page or group sent, writes queued
(up to seven), write list holds two or more, and read head may rotate. Three 12-bit counts per LUN serve the move wait: MOVEs
fetched with the LUN as source, those of them decided, and the moves mark
of the write head. The suspend module keeps, per LUN, the suspend
state, the suspend count of the running operation, its tag, a write running
flag, a flag that the running write is a cache page, a flag that the final
event of the page before it is still to come, the minimum-time state (waiting for the confirm, deadline armed, the
deadline itself, ripe), the lead point of the next cache page (armed, due,
stopped by a suspend, and the point itself), the reads taken while suspended
and a read in flight.

Sixteen staging slots hold the tag, LUN and row of each program sent to buf,
because ``std`` carries only the tag. After ``std`` a group member keeps its
slot with the four codeword addresses until it is sent (see `Multi-plane
groups`_).

Dispatch
========

A LUN can take a new operation when it has none outstanding, no staging slot,
no group being formed and no cache read sequence open. Each channel's pick goes round-robin over its 16
LUNs, claims first. Within a LUN the order is read, write, other. Reads are
not preferred across LUNs, because a LUN takes one operation at a time and
a channel-wide read preference would hold back the writes of every other LUN
while reads arrive. Among channels the pick is round-robin again, and the
pipeline takes at most one dispatch per cycle, so no channel gets more than
one LUN operation per cycle.

A write at the head of its list that has waited longer than ``AGING_LIMIT``
goes ahead of the reads of its LUN that were fetched after it. A read fetched
before it still goes first, so a write fetched after a read never passes
that read (see `Wait bound`_ and the marks under `Ordering`_). The wait is
counted from the write's
fetch in units of 256 cycles, so a write is aged after between
``AGING_LIMIT`` minus 256 and ``AGING_LIMIT`` cycles. The aged flag is
refreshed by every event on the LUN, which includes each read dispatch and
its final event. For example, with ``AGING_LIMIT`` 1,024 (four units), a
program fetched at cycle 8,126 (unit 31) is aged from cycle 8,960 (unit 35)
on, and goes as soon as its LUN finishes the read it is running and any
read queued before the program was fetched.

A read or erase is sent to seq at once. A program is sent to buf as a
staging job only when its LUN is free and a staging slot and queue entry are
available. The LUN stays reserved until ``std`` returns. Then the LUN
operation goes out with ``STAGED`` set and the four codeword addresses from
``std``. A ``std`` with ``ERR`` drops the command (buf completes it with
HOST_BUS) and releases its hazard entry.

Multi-plane groups
------------------

When a read is dispatched and the next read of the same LUN has the same page,
the same row bits 19:10, a plane that the group has not used and is not
held, the read goes with ``LAST`` clear and the LUN stays open for its read
list only. A read group starts only on a LUN with nothing in seq, because a
read behind a running read goes as a cache read instead, and once started
its members follow while the first ones are still in seq. seq takes a read
member off its queue as soon as the die has its 32h and reports the members
only once the whole group's data is out, so the members go without waiting
for a final event. Erases group the same way on row bits 19:10 alone. A group has at
most four members, and ``LAST`` is set on the final one. Once a group is open
its next member is sent even if a later program now holds its block, because
the die is waiting for the rest of the group. For example, reads of rows
0x55422, 0x55522, 0x55622 and 0x55722 queued behind an erase of the same LUN
wait for the erase's final event and then go out with ``LAST`` 0, 0, 0, 1.

Reads that queue behind a running program or erase therefore wait for it and
then form a group, because a multi-plane read costs the die one tR for all
planes. If the write is suspended instead, the reads taken during the
suspension go one at a time as plain page reads, because a suspended die
takes only 00h-30h page reads (`Suspend and resume`_).

Programs group on the same rule, but each member is staged on its own and
only after the previous member's ``std`` is back, so that a group never holds
more than two pages of channel units. A member whose ``std`` is back waits in
its slot until the next member's ``std`` arrives. If that one is good, the
waiting member goes with ``LAST`` clear. If it failed, the waiting member goes
with ``LAST`` set and closes the group at the die, and the rest of the queued
programs start a new group. The last member goes alone when nothing waits
before it, or otherwise on a flush event right after the member before it.
For example, with four programs of rows 0x55406 to 0x55706 where the second
one's staging fails, the die sees 0x55406 with ``LAST`` set, and then
0x55606 and 0x55706 as a group of two.

Only one LUN of a channel forms a program group at a time. A forming group
can hold two pages of buffer units (the waiting member and the one being
staged), which is all eight units of the channel, so two forming groups on one
channel would wait for each other's units forever. A program of another LUN
of that channel that would open a group is left at the head of its list
meanwhile, and the LUN's form-wait flag is set, in the same way as the pair
wait below. The program is picked again once no other LUN of the channel is
forming, that is once the forming LUN's last member has gone to seq, and then
forms its own group. Sending it alone would cost one array time per plane,
against a few page transfers for the wait. The next write dispatch of the
LUN clears the flag.

A program group also needs the other LUN of its target to stay out of the
way. From the first member's data to the last member's confirm, seq gives the
other LUN no bus phase, because the die must see the planes of a group
without another LUN addressed in between. If that LUN holds a unit during the
group, for a read whose data it cannot send or a staged program it cannot
write, the group never gets the four units for its next member and the
channel stops. So we start a program group only when the other LUN has
nothing in seq except a running program or erase, and no staging job, staged
program, group or suspend. From the first member until the last one has gone
to seq, the other LUN gets no new operation, not even a read. The picks of
the two LUNs of a target never overlap in the pipeline, so stage 2 of the
first member sees every operation of the other LUN.

When the other LUN is busy, stage 2 leaves the program at the head of its
list instead of sending it alone, and sets the LUN's pair-wait flag. While
the flag is set the other LUN takes no new operation (its open groups, its
reads while suspended and its RESUME still go), and the waiting program is
picked again only once the other LUN is quiet. The next write dispatch of
the LUN clears the flag. A barrier over the target lifts the hold, because
the waiting program cannot go before the barrier ends anyway. For example,
with a read of LUN 1 of target 2 in seq, four programs of one page of LUN 0
wait until that read's final event and then go as one group with ``LAST``
0, 0, 0, 1, and a read of LUN 1 fetched meanwhile goes after the last
member.

Cache read
----------

With ``CACHE_READ`` set, consecutive reads queued for one LUN form a cache
read chain. While exactly one operation is in seq for the LUN and it is a
plain host read (not a group member, not a recovery read, not a read during a
suspend), the next read at the head of the LUN's read list may go at once
with ``CACHE`` set, so seq can sense it while the first one is read out. The
LUN then has two operations in seq, and when the first one's final event is
in, the chained read is again the only one, so the chain goes on for as long
as reads are ready. A read behind a running read never joins a multi-plane
group.

Once a chained read has been sent, the LUN's cache sequence is open and the
LUN takes nothing but the next chained read or a CACHE_END. The CACHE_END is
a control operation like SUSPEND, with no tag behind it, picked when the
sequence is open, at most one operation is in seq and no chained read can go.
That is the case when no read is ready, when the next read is held, when a
barrier covers the LUN, or when the LUN's write head has aged. seq holds the
last chained read until it sees what follows, because the die needs 31h or
3Fh before that page can be read out, so the CACHE_END must not wait for
anything else. It ignores barriers for that reason, and a barrier waits for
it like for any other operation.

A chained read whose predecessor has already left seq (its final event
overtook the dispatch) is run by seq as a plain read, and a CACHE_END with no
open sequence at seq is a no-op (counterexamples P1 and P4 below). For
example, with reads of rows 0x26000 to 0x26005 queued on an idle LUN, seq
gets 0x26000 plain, 0x26001 with ``CACHE`` at once, 0x26002 with ``CACHE``
when 0x26000 is done, and so on, and a CACHE_END when 0x26005 is the only
read left. A program queued behind the chain waits for the CACHE_END and the
last read's final event, because the sequence must be closed with 3Fh first.

Cache program
-------------

With ``CACHE_PROG`` set, a lone program, or the last plane of a multi-plane
group, goes to seq with 15h when another program of its LUN is queued
behind it and no read waits. A cache page and a cache group follow the same
rules, so "page" below stands for either. The next page of the chain is
staged behind it when all of these hold:

* the cache page is the LUN's only operation in seq, and more programs are
  queued than the cache page has planes,
* the running page is within ``CACHE_LEAD`` of its expected end,
* no issuable read of the LUN is queued, unless the next page is aged,
* the LUN is not suspended and has no SUSPEND or RESUME outstanding.

A read held by the ordering rules or a barrier is not issuable. A held head
that may still rotate (see `Held read head`_) counts as issuable, because an
issuable read may sit behind it. An aged page ignores only the reads fetched
after it, because ``lun_aged`` is the aged flag that the pick uses, so it
passes no read fetched before it. It still waits for its lead point, but for
the fixed one described below, and once that is due the LUN gets no new
SUSPEND, so a stream of reads cannot keep it out by suspending the running
page again and again.

The next page may open a multi-plane group by the usual group rule, which
seq loads into the cache registers of its planes while the page before it
is in the array. When the other LUN of its target is busy, it waits with the
pair wait like a program on an idle LUN, because going alone would cost one
array time per plane. The choice between staging and holding is made once,
before the first plane. After that the members follow one by one as in any
group and ahead of reads, so a group whose first plane has been staged is
always completed, and no read or SUSPEND of the LUN or the other LUN of
its target goes in the middle of it. A page staged behind a cache page that
is still in seq goes with 15h even when a read has arrived meanwhile,
because with 10h it would end together with the page before it and could
not be suspended. A cache page goes with 10h instead when the program behind
it is another plane of the same page, because those planes would rather
wait for it and go as one group.

The planes of the next group are not known when it is staged, because only
the head of the write list is read. We take the next group to have as many
planes as the running one, which is why the first condition counts the
queued programs against the planes of the running page. With single pages
that is the old rule of two queued programs. For example, with three
four-plane groups queued on an idle LUN, the first goes with 15h, the
second is staged at the lead point because eight programs are queued, and
the third, with four programs queued behind a four-plane group, waits for
the second one's final events and goes with 10h. A chain of groups of
different sizes can therefore end with a group loaded behind a 15h, which
then ends with a final poll like any cache page with nothing behind it, or
leave one that could have followed at the lead point to go with 10h.

A LUN can hold two groups in seq, the one in the array and the one in the
cache registers, so it counts up to eight operations in seq and eight
writes in flight. The suspend module counts the writes in seq and the
members sent of the group being sent. When the last member of a group goes
behind a cache page, the final events still owed by the writes before it
are stored, and the LUN is not suspended until the last of them. The first
final event of a group ends it, and the other members' events only count
down.

The expected end is the confirm of the running page (its ``BUSY`` event) plus
``LTIM_TPROG``. ``mnf_sched_susp`` takes the confirm cycle for the minimum
time anyway, and it stores the cycle ``LTIM_TPROG - CACHE_LEAD`` later as the
LUN's lead point, compared for equality like the suspend deadline. A
``CACHE_LEAD`` larger than ``LTIM_TPROG`` puts the lead point at the confirm.
For example, with ``LTIM_TPROG`` at 200,000 and ``CACHE_LEAD`` at its reset
value of 7,000 cycles, the next page may start staging 193,000 cycles after
the running page's ``BUSY`` event. A read that arrives before then finds the
running page with an empty cache register and suspends it.

The lead point is kept twice, in two 25-bit registers per LUN. The fixed one
serves an aged next page. A SUSPEND pushed for the LUN stops the moved one,
whose register then holds the cycles left to it, negative once it has
passed, and the ``RESUMED`` answer adds the present cycle back. The moved
point therefore shifts by the time from the SUSPEND to the ``RESUMED``
answer, which is a little more than the die spent suspended, so the next
page may start a poll late. The
reads taken while suspended do not end the chain, and the next page is
staged behind the resumed page at the moved lead point. seq then holds it
until the resumed page has left the array, because the die takes no 80h for
the next page before then (see the channel document).

The last page or group of a chain waits for the final events of the cache
page before it and then goes with 10h on an idle LUN. Behind a 15h it
would be confirmed early, but seq reports the page before it only when both
have left the array, so it could never be suspended. For example, programs
of rows 0x07c00 to 0x07c02 queued together give 0x07c00 and 0x07c01 with
15h, and 0x07c02 with 10h after 0x07c01 has left the array. The cost is the
page transfer of the last page, which no longer overlaps the array time of
the page before it.

Held read head
--------------

Only the head of a read list is checked against the hazard row, so a held
head would hold every read queued behind it. We avoid that by moving a held
head to the tail of its list. The pick offers such a rotation as a read of
the LUN whenever the head is held and another read is queued, whatever the
LUN is doing, and stage 2 takes the head off the list and links it behind
the tail like a new token. Nothing goes to seq. The read behind it becomes
the head and is checked as usual, so an issuable read behind a held one can
suspend the running write or go at once.

To keep rotations from taking the pipeline, the LUN row counts its reads and
the rotations since the last other event of the LUN. A LUN rotates at most
once per queued read between two other events, which visits every read of
the list once. Holds change only in events of the LUN, so a read that turns
issuable reaches the head before any write of the LUN is picked. A head that
waits for an overflowed write to claim an entry is not rotated while the
list is in fetch order, because every read behind it waits for the same
claim.

A rotation takes the list out of fetch order, and the row keeps a flag of
that until the list is next empty. While it is set, an aged write goes ahead
of no read, because the head is no longer the oldest read and the mark
compare at the head would let the write pass an older read further back.

For example, with page 0x08100 in its array as a cache page and programs of
0x08101 and 0x08102 queued, a read of 0x08102 is held by its program. A read
of another block posted later goes behind it. The next event of the LUN
finds the head held and the second read queued, so the held read moves
behind it, the other read suspends 0x08100, and the read of 0x08102 stays
held until its program has left the array (``bound_chain_held``).

Barriers
--------

A MODE_SWITCH (channel scope) or SET_FEAT (target scope) at the head of a
LUN's other list starts a barrier on its channel, one at a time. While it is
active no LUN in its scope gets a new operation, except that open groups
finish. When every LUN in scope is idle the barrier operation goes out, and
the barrier ends when its final event has been taken. Queued commands stay
queued.

Suspend and resume
------------------

With ``SUSPEND_EN`` set, a LUN whose program or erase is running (its last
plane has gone to seq) gets a SUSPEND when all of these hold: a read of that
LUN could go at once (not held), the operation has run at least
``SUSP_MIN_TIME`` on the die, it has been suspended fewer than ``SUSP_MAX_COUNT``
times, the LUN has no staging slot, and no barrier covers it. A write that
went out aged is suspended like any other, so its delay is bounded by the
maximum count and the reads per suspend. A cache page
(15h) is suspended like any other program while its cache register is empty.
A page or group handed to seq behind a running cache page fills those
registers, so the LUN is not suspended from that push until the last final
event of the page or group before, which seq sends once the new one is in
the array. The new page then
keeps the minimum time counted from its own confirm. A 10h page behind a
cache page ends with the page before it and is never suspended, which is
why the last page of a chain waits for the page before it (see `Cache
program`_). SUSPEND and
RESUME are LUN operations with the running operation's tag. They take a
dispatch slot like any other operation but are not counted as outstanding,
because seq answers them with ``SUSPENDED`` and ``RESUMED`` rather than a
final event.

After ``SUSPENDED`` the LUN takes up to ``SUSP_READS`` plain reads, one at a
time and never grouped. It gets a RESUME when no read is in flight and it has
taken them all, or no read can go, or a barrier covers it. After
``RESUMED`` it is back to normal. A second suspend can follow a resume at
once, because the minimum time counts from the start of the operation. The
state only moves on ``SUSPENDED`` and ``RESUMED``, which
is why seq must answer every SUSPEND and RESUME, also when the program has
finished before the SUSPEND reached it (counterexample P2 below).

A SUSPEND can reach the die after its write has ended, because seq learns of
the end only at its next poll. The status that comes with ``SUSPENDED`` then
has the SUSP bit clear. We take the write as ended, so no further SUSPEND
goes out for it, but the reads taken meanwhile and the RESUME still go,
because seq holds its operation until the RESUME. Without this rule every
read queued behind the write sent another SUSPEND after each RESUME
(counterexample P6 below), and one of them could reach seq after it had
reported the write's final event.

The minimum time is counted from the operation's start on the die, which is
the confirm of its last plane (10h or 15h for a program, D0h for an erase).
seq sends a ``BUSY`` event when that confirm has gone out on the bus, and
sched starts the time when it takes the event, a few cycles later. The page
transfer of a program therefore does not count, and the SUSPEND reaches the
die no earlier than ``SUSP_MIN_TIME`` cycles after the confirm.

``SUSP_MIN_TIME`` is counted exactly in cycles. When the ``BUSY`` event of a
running write is taken, its LUN stores the cycle at which the operation may
first be suspended (confirm plus ``SUSP_MIN_TIME``, from a 25-bit cycle
counter) and arms it. Each LUN compares its deadline with the counter for
equality, and the LUN turns ripe in the cycle after the match if the write is
still running. The deadline is less than half the counter's range ahead, so
the match comes exactly once. A minimum of 0 or 1 has already passed when the
deadline is stored, so the LUN turns ripe at once. A new write of the LUN
disarms the old deadline, and a write that has gone to seq but whose confirm
has not been reported is never ripe. Every running program or erase can
therefore be suspended, however many writes start at the same time. The cost
is a 25-bit register and an equality compare per LUN.

A SUSPEND goes out no earlier than ``SUSP_MIN_TIME`` cycles after sched took
the ``BUSY`` event. When a read has waited since before then and the unit has
no other events, it goes no later than ``SUSP_MIN_TIME`` plus 8 cycles. A
change of ``SUSP_MIN_TIME`` applies to the writes whose ``BUSY`` event is
taken afterwards.

For example, with ``SUSP_MIN_TIME`` 512, ``SUSP_MAX_COUNT`` 2 and
``SUSP_READS`` 2, a program with a 3,000-cycle tPROG and six reads of the same
LUN posted 700 cycles after it gives SUSPEND, two reads, RESUME, SUSPEND, two
reads, RESUME. The other two reads go after the program's final event,
including a read of the program's own page, which is held and never triggers
a suspend.

Why reads waited behind writes
------------------------------

The perf monitor in ``mnf_tb_perf.svh`` follows every host read from its
token to its LUN operation. In each cycle that a read waits in sched while
its LUN runs a program or erase, the monitor samples the suspend module and
counts every condition of the suspend rule that is false. At the end of the
run it prints, for the slowest 1 % of reads, the time each condition was
false (``UC3 suspend blocked:`` lines). A read can see several causes in one
cycle, so the causes add up to more than the wait.

The table gives the causes of the slowest 1 % of reads in the single runs
of ``make uc3`` at 1:64:256 (seed 332, 6 reads, taken at its watchdog) and
1:64:512 (seed 333, 9 reads) on the design before aged writes became
suspendable, with the reset values of ``SUSP_MIN_TIME`` (4,000),
``SUSP_MAX_COUNT`` (4) and ``SUSP_READS`` (4). Each entry is the mean time per
read that the condition was false, and how many of the reads saw it. Those
reads waited 216 and 882 us on average in sched behind a write. The 1:64:64
run was stopped before its end, so it has no column.

=================================== ==================== ====================
Condition false                     1:64:256             1:64:512
=================================== ==================== ====================
suspend off                         0.0 us, 0 of 6       0.0 us, 0 of 9
minimum time not reached            0.0 us, 0 of 6       37.1 us, 9 of 9
maximum count reached               0.0 us, 0 of 6       500.6 us, 3 of 9
running write aged                  181.3 us, 5 of 6     331.4 us, 9 of 9
cache page                          0.0 us, 0 of 6       0.0 us, 0 of 9
page behind a cache page            0.0 us, 0 of 6       0.0 us, 0 of 9
staged data in a unit               0.0 us, 0 of 6       0.0 us, 0 of 9
barrier                             0.0 us, 0 of 6       0.0 us, 0 of 9
held read                           0.0 us, 3 of 6       0.0 us, 1 of 9
reads-per-suspend limit             9.5 us, 1 of 6       0.0 us, 0 of 9
aged write queued ahead             0.0 us, 0 of 6       14.0 us, 4 of 9
suspend or resume in flight         2.4 us, 1 of 6       0.0 us, 0 of 9
all true, not picked                23.1 us, 1 of 6      0.0 us, 0 of 9
write in seq, not yet on the die    0.0 us, 5 of 6       35.8 us, 9 of 9
=================================== ==================== ====================

Two causes dominate. At 1:64:512 every slow read (and five of six at
1:64:256) waited behind a write that had gone out
aged, which was never suspended, and three of them waited behind an erase
that had used its four suspends (a 2 ms erase sees about a dozen reads at
this mix). Cache program played no part, because use case 3 keeps at most
one program group in flight per LUN, so no chain forms. Aged writes are now
suspendable, and the use case 3 firmware sets ``SUSP_MAX_COUNT`` to 15.

Channel soft reset
------------------

While ``ch_reset_req`` is high no LUN operation or staging job of the channel
is dispatched. Instead, the commands that were queued in sched when the
reset started are dropped. Each channel has an epoch bit that flips in the
first cycle of its request, and every token takes its channel's bit in stage
0. The bit is kept with each list head in the LUN table and in the link
word, and per LUN in flops. A list head whose bit differs from its channel's
bit was fetched before the reset. The pick treats such a head as a dispatch
of its class, without the usual conditions (LUN free, room in the queues),
and the pipeline pops it like a dispatch but pushes nothing to seq or buf.
A dropped program or erase leaves its hazard entry at once, as a dropped move
does, and a write head without an entry claims one first. The drop sends a
completion part on ``prt`` with ``ABORTED``, no ``IN_PARITY`` and the count
that q waits for (one per codeword of a read's ``CWMASK``, one for any other
command), so the part ends the tag's record. The parts wait in a queue of
four, whose room is reserved in stage 0.

For example, with a program running on LUN 48 and a read of its page, a
second program, an erase and a read of the second page queued behind it,
a reset of channel 3 drops the two reads from the read list and the program
and the erase from the write list, four drop events in all, while seq
aborts the running program. Commands fetched after the first cycle of the
request carry the new bit and wait for the end of the reset.

Every kind of write is dropped, including XOR members, parity pages and
moves, so nothing of the old epoch stays behind a kept head. A dropped XOR
member also sends its context on ``xcn`` a cycle later, and mnf_xor takes it
off the member count, because the member will never reach the stager. A
dropped PROG_PARITY needs nothing more. Its ABORTED completion makes q send
``xdrop`` for its closing context, as for a parity page that waited in the
stager.

A move leaves through its own path. mnf_sched_move marks a slot entry doomed
when a reset of its source or destination channel starts, or, for a move
that waited in the slot queue, when a reset of either channel started
after it was queued (each queued move carries its push number, and each
channel keeps the push number of its latest reset start). A doomed entry whose source
read has not been loaded ends the read at once as ABORTED. A loaded read
leaves with the recovery entries (below), and a read already with seq ends
with seq's own abort or, on another channel, normally. Once the read and
its verdict are in, the program head is dropped like a failed move, with
status ABORTED on ``mvx``, and rr completes it. The part queue is not used
for a move, so it is completed once. The destination channel's reset waits
for this, because the head keeps its old bit until it leaves. A move
fetched during a reset of its source channel is not loaded until the
reset ends.

The recovery entries of a channel in reset leave the table one a cycle
without going to seq. A recovery read sends ``rcv_end`` with ``ABORTED`` for
its LUN, as if seq had aborted it, and rr ends its recovery with that
status. The port has no ready, so a final event's ``rcv_end`` from stage 2
goes first and the drop waits a cycle. A move source read tells
mnf_sched_move that the read ended ABORTED. Entries that rr hands over
during the reset are dropped the same way.

A dropped head that was the next member of a forming program group ends the
group. The member still at buf loses its more flag, so it becomes the last,
or the member held in its slot is marked for a flush. A read or erase group
open at seq is closed by seq's own abort, and the drop clears the LUN's
group flag.

The up to four LUN operations in a channel's queue to seq when the reset
starts are not dropped. seq takes them once the reset is over, and the
reads and erases among them go with ``LAST`` set whatever they were pushed
with. A member pushed with ``LAST`` clear would otherwise reach seq after
its next member had been dropped from the list, and seq would keep the LUN
open for a member that never comes. For example, with the first member of
a read group on rows 0x02202 and 0x02302 of LUN 96 in the queue and the
second at the head of the read list, the reset drops the second, and the
first goes to the die after the reset as a single-plane read.

The head of the queue is the exception. If seq has already seen it and not
taken it when the reset starts, it keeps its word until taken, because the
stream to seq must hold (``a_lop_hold`` of the seq checker). Such a head
with ``LAST`` clear still opens a group that never closes, which is listed
in the specification's known issues. The bound checker's
``a_group_member_follows`` asserts that seq takes a read or erase with
``LAST`` clear only while a later member of its LUN is queued behind it or
the LUN's group is still open in sched, so that case stops a test at the
take instead of at its watchdog.

``ch_reset_done`` is raised from the second cycle of the request once no
staging job of the channel is outstanding at buf, no event that sends a LUN
operation or staging job of the channel is in the pipeline, no list head of
the channel has the old bit, no token with the old bit is in stage 1 or 2,
the part queue is empty, no recovery entry of the channel is left and no
doomed move source read of the channel is still waiting. Final events from
seq (``ABORTED``) are taken as usual. Because every command fetched before
the reset has left by then, a second reset of the channel cannot meet a
command whose bit equals the channel's bit again. The one exception is a
move that waits in the slot queue through two resets of its source channel
while its program is listed on another channel. It is granted with matching
epochs and runs.

Staged data is not dropped, and its LUN operations reach seq after the
reset, as the interface document states for a staged program. A group member
waiting in its slot keeps waiting. A ``std`` that returns during the reset
is taken in the first cycle in which no LUN event goes ahead of it, and
pushes nothing, because the channel's queue may be full and seq takes nothing
until the reset is done. Were it to wait for room, it would hold every later
``std`` in buf's output, and ``ch_reset_done`` would never rise, since it
waits for that job. Its member is flushed after the reset instead. If a
member of its group is held in a slot, that one is flushed first, with
``LAST`` clear when the ``std`` is good and set when it failed, and the
new member follows it. For example, when the reset meets a group of rows
0x55405 to 0x55705 with 0x55405 held and 0x55505 staging, the last two are
dropped and the die then sees 0x55405 with ``LAST`` clear and 0x55505 with
``LAST`` set. Every flush waits until the request falls, because a flush is
not counted by ``ch_reset_done`` and would take it low again. The bound
checker's ``a_reset_std_taken`` asserts that such a ``std`` is taken.

Ordering
========

The hazard row implements the Ordering table of the interface document. A
read is held when its block has an entry with an erase outstanding, or a
program outstanding with either the whole-block bit set or the read's page
between the lowest and highest page. A program or erase books itself into
its block's entry when its token arrives, taking a free entry if the block has
none. If all eight entries are taken it waits without one (it overflows), and
every later write of the LUN overflows too, so that the order stays simple. When the head of the write list has no entry and an entry
could take it, the LUN asks for a claim event, which enters it. A completion
decrements the counts, moves the lowest page past the completed page if it
was the lowest, and frees the entry when both counts are zero.

Because programs and erases of a LUN share one list, a program always waits
behind an earlier erase of its block, and the other way round, and programs
of one block go to the die in fetch order.

The rule is that a read waits only for the programs and erases of its LUN
that were fetched before it. Two marks are taken when a read is fetched, and
each is compared with a count of the LUN by the sign of their difference:

* The overflow mark is the overflow-in count. The read is held while the
  overflow-out count is behind its mark, that is until every write that
  overflowed before it has claimed an entry and shows in the hazard row.
* The writes-fetched mark. The oldest pending write of the LUN is the write
  base while writes are in flight, and otherwise the next write of the list
  (writes dispatched). The hazard row holds the read only while the oldest
  pending write is behind this mark, because the row cannot tell which of
  its writes came after the read. The same mark tells the pick whether an
  aged write at the head of the write list came before the read at the head
  of the read list, which is the oldest read while the list is in fetch
  order.

The counts and marks are 11 bits wide, two bits more than a tag, and the
compare is exact for every count that can occur. A read and the writes
fetched before it that are still pending hold distinct tags, so a read is
at most 511 writes ahead of a count, or 514 for the write base, which may
still point at up to three completed members of a group. A write fetched
after a read goes before it only as one of the last three members of a group
that an earlier write started, or by claiming an entry at the head of the
write list, so a read is at most four writes behind. The window from four
behind to 514 ahead fits in 2,048 values. The bound checker watches the
window in every simulation (``a_overflow_mark_window`` and the two after it).

``formal/sched_mark.sby`` proves the compares of ``mnf_sched_look`` at four
tags, with 4-bit counts that wrap as in the LUN table. Beside the counts the
wrapper keeps, for every queued read, the exact differences between its marks
and the counts, and asserts that each compare gives the sign of its
difference and that the differences stay in the window. The wrapper lets a
LUN fetch, claim, dispatch and complete writes and reads in any order the
rules above allow, with groups of up to four writes, and starts an empty LUN
at any count. The proof is unbounded (``abc pdr``). In its last run it took
192 seconds of processor time but 606 seconds of wall time on the loaded
shared machine, which is just past the 600-second limit of ``make formal``. With 3-bit counts it
fails, and its cover task reaches a read two writes behind, three ahead, and
a compare across the wrap.

For example, a read R of row 0x03001 fetched behind an erase of block 0x030,
with a program of row 0x03000 fetched after R, is held by the erase. When the
erase finishes, the program's entry still covers the whole block, but no
write fetched before R is pending, so R goes ahead of the program
(counterexample S6).

Holds are still conservative in one way, which the Ordering table allows. A
read may be held by a later write of its page or block while an earlier
write of its LUN is pending. The hold cannot deadlock, because writes never
wait for reads.

Wait bound
----------

Take a read R of LUN L. Let W be the programs and erases of L that were
fetched before R and had not finished when R was fetched, with a
multi-plane group counted once, and let Q be the reads of L queued ahead of
R. With suspend off and no barrier or channel reset on L, the LUN operation
of R goes out within

  T_wait <= T_run + sum over W of (t_W + T_stage) + |Q| x T_read + |W| x T_disp + T_disp

after R's token is taken. T_run is the rest of the operation running on L at
that point, t_W is tPROG for a program and tBERS for an erase, T_stage is the
staging time of a program at buf, T_read is tR plus the data output of one
read, and T_disp is the dispatch latency, 3 cycles in an idle unit and more
when other events compete, since one event enters the pipeline per cycle
for the whole unit. No write fetched after R can go first, because the
writes of W are ahead of it in the write list and R is free to go once the
last of them finishes, and an aged write goes ahead only of the reads fetched
after it. The one exception is a multi-plane group that a write of W starts,
whose later members go with it and add nothing to the time on the die. With
suspend on, reads can run inside t_W and the bound still holds.

Firmware must not program a page twice without erasing its block in between.
If it does, the first completion moves the lowest page past the page and a
read fetched after the second program may overtake it.

Writes after a move
-------------------

A MOVE reads its source page through the recovery table, not the read list,
so the reads-first rule does not keep later writes of the source LUN behind
it. Garbage collection posts the moves of a block's valid pages and then an
ERASE of that block, and without a further rule the erase would reach the
die before the move has its data and the pages would be lost. So a program
or erase fetched after a MOVE of its LUN waits until the move's source data
is decided. That is the case once the source read has ended and rr's final
verdict for the slot is in, which comes after every ladder, soft or rebuild
step of the source codewords has ended. A move that is given up is decided
too: its source read ended without ``DONE`` (so no verdict is awaited), it
was cut before it left because the move was doomed at a channel reset, or
it was dropped from the recovery table at a reset.

We count per LUN the MOVEs fetched with it as source and the moves whose
source data is decided. A write takes the fetched count as its moves mark,
which travels with it in the link word and the write head fields like its
other marks. The head waits while the done count is behind its mark
(``lun_move_wait``). For this to name the right moves, the counts of a LUN
must come back in fetch order. ``mnf_sched_move`` decides per slot and
gives a count back only when the other slot holds no older move of the same
source LUN that still has its count, and slots are granted in fetch order,
so every older move of the LUN has either given its count back or sits in
the other slot. A move's own program goes only after its count is back. For
example, with moves A and B of LUN 9 in the two slots, A fetched first, B
decoding cleanly while A's codeword 1 goes through the ladder, B's count
stays until A's final verdict and goes back in the cycle after A's. Drops at
a channel reset do not wait.

A write fetched after a move also never joins a multi-plane group started by
a write fetched before it. sched compares the two moves marks and ends the
group where they differ.

For example, MOVEs of rows 0x02200 and 0x02202 of LUN 84 are fetched, then an
ERASE of block 0x022 of that LUN. The erase has mark 2. It waits at the head
of the write list, holding its hazard entry, until both moves are decided.
If codeword 3 of row 0x02202 needs ladder level 2, the two offset reads of
that row reach the die before the erase.

The counts are 12 bits. A LUN has at most 34 moves outstanding, 32 waiting
for a slot and two in the slots, so a mark is at most 34 ahead of the done
count. A mark that the done count has passed counts as done. The compare
only looks for marks up to the number of moves outstanding ahead, so it goes
wrong only if more than 4,061 moves of the LUN are decided while one write
stays listed.

The bound checker ``mnf_sched_move_chk`` follows every move by tag from its
fetch to its decision, with its own record of the source read, its final
event, the verdicts on ``mvd``, the cut and the drop from the table. It
asserts that a move gives its count back exactly once (``a_move_count_once``),
only once decided (``a_move_release_decided``), after every older move of its
source LUN (``a_move_release_order``) and at most three cycles after the
oldest undecided move of the LUN is decided (``a_move_release_prompt``). It
also asserts that no slot is freed while its move still holds a count
(``a_move_count_released``), and that the open count of the LUN in stage 2
equals the number of its undecided moves (``a_move_count_open``) and is at
most 34 (``a_move_count_bound``).

A write waits for the moves before it on top of the `Wait bound`_ of its
list. A move M is decided within

  T_move <= T_slot + T_wait(M) + T_disp + T_src + T_rcv

where T_slot is the time until M has a slot, T_wait(M) is the read bound
above for a read fetched with M, T_src is the source read with its decode,
and T_rcv is the recovery of its source codewords by rr (zero when all four
pass the first decode). T_slot covers the moves ahead of M in the slot
queue, two at a time, each until its program has finished, and so includes
their source reads, their decode and recovery, their staging and their
tPROG. T_rcv is bounded by rr's ladder, soft read and rebuild steps and by
the reads of other rr contexts of the LUN, which rr picks ahead.

The wait must not close a loop, and four rules keep it open:

* A source read takes its marks at the fetch of its MOVE. A MOVE token is
  taken only after a mark event on its source LUN has been through stage 2
  and copied that LUN's overflow-in and writes-fetched counts. Marks taken
  later, at the slot grant as before, count the writes fetched after the
  move, which wait for the move, and the ERASE above would hold its own
  source read for good.
* rr's reads of a LUN are picked ahead of a move source read of that LUN.
  A source read can be held by an earlier move program that waits for its
  verdict, and that verdict can wait for rr's ladder reads of the same LUN.
  A copy-back source read comes first all the same, because its program
  already heads the write list, so no write ahead of it is still queued.
* A recovery read from rr is not held while the oldest pending write of its
  LUN is a write head that waits for a move. Such a head waits for a move,
  the move may wait for a slot, the slot for the verdict of an older move,
  and that verdict for an rr context. rr runs one context per LUN, and a
  context whose recovery read is held keeps it. A recovery read of a move
  that holds a slot is not held at all, because its source read went with
  no earlier write of its page pending.
* A move does not use copy-back while the other slot holds an older move of
  its source LUN that has not given its count back. Its program would wait
  for that move, the copy-back hold would keep the LUN from everything but
  the program, and the older move's ladder reads of that LUN would never
  go. The move then reads with 00h-30h and programs with 80h-10h. Its own
  count is no such wait, because the program needs its own verdict anyway,
  and a first verdict with the fail bit set ends the hold.

No write that waits for a move holds anything the move's decision needs.
The decision needs the move's slot, its source read, an rr context, rr's
regions and engines and, for the ladder and soft reads, a free source LUN.
The waiting write is still listed, so it holds no slot, staging slot,
channel unit or operation of the LUN in seq. Its hazard entry holds no rr
read of the move, and the other rr reads of the LUN go as the third rule
says. The copy-back hold is kept out by the fourth rule, and every other
hold of the source LUN (an operation in seq, a group, a suspend, a cache
read sequence, a barrier or the pair wait of the other LUN) ends without
waiting for a move of that LUN.

Recovery reads
==============

Recovery reads from rr arrive on ``rcv`` and wait in a table of six
entries, outside the linked lists. rr has at most four in flight, and the
source reads of the two move slots take the other two. A move's source read
is copied in from ``mnf_sched_move`` in a cycle when rr offers nothing, so
the two never compete for an entry. A LUN can hold more than one entry, but
only its first entry is marked, held and picked, because the pipe keeps one
held flag per LUN. The lowest rr entry of the LUN is first, then its move
source read, but the source read of a copy-back move comes first. A LUN with
an entry is eligible for recovery when it
could take any new operation (no operation in seq, no staging, no open group,
not suspended, no barrier), and the pick takes recovery ahead of every other
class of that LUN. The dispatch goes through the pipeline as a control event
like SUSPEND and RESUME, carries the entry's fields from stage 0 to stage 2,
and pushes a READ with ``PURPOSE`` RCV. Unlike SUSPEND and RESUME it counts
as an operation in seq, so the final event of the recovery read, which names
the tag of the read being recovered, frees the LUN again. That event reads
the tag's operation word, which still holds the original READ, so it
touches no list and no hazard row.

A recovery read obeys the read-after-program and read-after-erase holds as
if it were a host read fetched when it arrived. A new entry asks the pick for
a claim event on its LUN, and that event, or any earlier event of the LUN in
stage 2, copies the LUN's overflow-in and writes-fetched counts into the
entry as its two marks. From then on every event of the LUN checks the
entry's row against the hazard row and its marks against the counts, like
the read at the head of the read list, and keeps a held flag per LUN. The
entry goes only once it has its marks and is not held. For example, a
rebuild that reads the parity page of a stripe while that page's PROG_PARITY
waits in the write list behind an erase of another block waits for the
program's final event, although recovery is the first class of its LUN.

The source read of a move is held the same way, with the marks of its fetch
(see `Writes after a move`_). It brings them into the table but still waits
for an event of its LUN before it is picked, so that its hold is looked up
first. A later program of the source page is no concern, because the
program waits for the read. For example, a PROGRAM of row 0x07c04 fetched before a MOVE of
that row waits in the write list, and the move's source read then stays in
the table until the program's final event (test ``move_src_after_program``).
A copy-back move is decided when its read enters the table, and its LUN is
held from the moment that read leaves the table until the program is
taken. Before that the LUN runs as usual, so an open cache read, a read
group, a suspended program or a barrier of the LUN can end first. The read
needs an idle LUN, and a hold from the load would refuse the reads that let
such a sequence end. For example, with a cache read sequence open and the
next read of the chain ready, CACHE_END is not sent, so the hold would keep
the chain, the source read and the program waiting for each other. Once the
hold has started, the copy-back program goes even while its LUN owns an
active barrier, because that barrier waits for the hold to end. A barrier of
another LUN in its scope runs first, as for any write.

Timing
======

The unit is timed alone at 400 MHz, at the slow corner and before placement,
by ``make syn-mnf_sched``. Stage 2 is the long stage, because the hazard row
update, the lookups and the group decision all start from the LUN's row and
end in per-LUN flags and the output queues. We keep them apart as follows.

* The stage 2 forward is chosen in stage 1 and registered with the row, so
  the row of stage 2 comes straight from ``s2_row_reg``. A 589-bit mux select
  after a LUN compare cost about 750 ps of buffering at the start of stage 2.
* ``mnf_sched_look_ahead`` gives the hold and room of the row as the event's
  own update will leave it, but works from the row before the update. Every
  entry is looked up both unchanged and as updated, and the entry that the
  update lands on picks the second answer. A claim in the same event is
  passed as a one-step offset of the overflow count, so both leads are
  formed before the claim is known. ``mnf_sched_look`` is kept for the
  lookups on a row as read and for the formal proofs.
* A read dispatch changes neither the hazard row nor the write counts, so the
  hold of the next read of a group is looked up on the row as read and the
  popped head's link word (``u_look_next``).
* The suspend table writes its cache page flag one cycle after the push. The
  same push clears the LUN's ripe flag, which cannot be set again before
  that write lands, so no SUSPEND is decided on the old flag.

None of these changes when a rule acts, so the pipeline model is unchanged.
The lookup on the updated row was checked against ``mnf_sched_hz`` followed
by ``mnf_sched_look`` with a Yosys SAT miter at two and three entries, and
with a temporary simulation compare at eight entries in the unit bench.

=================================== ======= ============= ==============
Revision                            Worst   Register path Total negative
=================================== ======= ============= ==============
before these changes                -315 ps -315 ps       -62.5 ns
lookup ahead, late cache page flag  -276 ps -276 ps       -103.5 ns
all of the above                    -82 ps  -7 ps         -5.3 ns
=================================== ======= ============= ==============

The total negative slack of the first row is that of the linked top from
``make synth``, and the others are of the block alone. The worst path of the
last row starts at the ``ch_reset_req[0]`` input and ends at the write enable of the operation table macros, so it depends on the
assumed input delay of 30 % of the period. The only failing register path
group runs from ``fin_lun`` (``s2_lun_reg``) through the 128-way select of
the recovery and move flags, the hazard row's entry search, the overflow
count of a write token without an entry and the claim compare of
``u_look_rcv`` into ``lun_rcv_held`` (120 endpoints, -741 ps in total).

Trace
=====

The bound checker ``mnf_sched_chk`` prints every LUN operation and LUN event
of one channel, and the staging jobs and results, when a simulation runs
with ``+sched_trace=<channel>``. For example, ``+sched_trace=3`` in
``mp_pair`` shows the read members of LUN 4 going out with ``LAST`` clear.

Model checking
==============

Three Murphi models in ``model/`` are run by ``make model``. The first two
were written before the RTL and use one channel and one target with two LUNs.
Each counterexample below led to a rule, and each rule has a directed test.

LUN protocol model
------------------

``model/mnf_lun_protocol.m`` has sched, seq and the die as three parties that talk
through per-LUN message queues (LUN operations down, LUN events up). It covers
plain reads, programs, suspend and resume with one read per suspend and up
to two suspends per program, cache read with 31h and 3Fh, the read hold, and
one channel soft reset at any point. A program that ends on the die is
reported by seq only at a later poll, which it makes only while the LUN is
not suspended, so a SUSPEND can meet an ended program. The answer then says
that nothing was suspended, and the die flags a second such SUSPEND for one
program as an error.
A move in this model is a copy-back within its LUN, from the other page to
its own. sched decides it once its program heads the program queue, sends
its source read as a plain read on an idle LUN, and its program once that
read has ended. From the source read to the program sched sends nothing
else to the LUN, and the model checks this at every send. The constant
``HOLD_AT_READ`` set to false starts the hold at the decision, as the RTL
did before, and the model then finds counterexample P7. At the top level
``ver_reset_random`` seed 816 met the same loop with an open cache read
sequence in place of the suspend.
Its cache read rules are those of `Cache read`_: a cache read only behind the
one read in seq, a CACHE_END once no cache read can follow, and no program,
plain read or suspend while a sequence is open. The RTL's extra reasons to
close a chain (an aged write, a barrier) are not in the model.
Any message that the receiving state does not expect is an error. Firmware
fetches three commands, each a read, program or move of one of two pages. It checks
that every command gets exactly one final event, that one LUN at a time holds
the bus for data output, that no read returns a version older than the last
program of its page fetched before it, and that no state is stuck. It leaves
out erases, multi-plane groups, cache program, timeouts, staging and the
suspend timing limits, and it lets sched dispatch in any order rather than
reads first. The constant ``ENDED_RULE`` set to false drops the rule that an
answer with nothing suspended ends the write, and the model then finds
counterexample P6. At the reset, sched completes every command that is still
queued and was fetched before the reset, and the reset ends only once none
is left. The model checks that no such command is left when the reset ends
and that no command fetched during the reset is dropped. With the fetch
check of the drop removed, it finds a command fetched during the reset that
is dropped.

Pipeline model
--------------

``model/mnf_sched_pipe.m`` is stage 0 to 2 cycle by cycle with the LUN, link
and operation tables, the per-LUN flags, the write-back and link forwards and
nothing else. The RAMs return the old word when a read meets a write. It has
rows 0 and 1 in block 0 and row 2 in block 1, one hazard entry per LUN and
three commands (read, program or erase). seq finishes an operation at any
time. It checks that every command is dispatched and finished exactly once,
that a LUN never has two operations in seq, that no read passes an earlier
program of its page or erase of its block, that no write passes an earlier
write of its block, that a write goes ahead of a queued read only while a
write fetched before that read is pending (its final event not yet taken),
and that no state is stuck. Aging is in it as an input that can mark the
write head of the LUN in stage 2 aged in any cycle, and an aged head goes
ahead of the reads fetched after it. Its write counts do not wrap, because it
restarts from reset after every three or four commands, so the compares of
the marks are proved on their own (see `Ordering`_). It leaves out staging,
groups, barriers, claims competing with dispatches on other channels,
recovery reads from rr other than those of a move and the round-robin order (the lowest ready LUN goes
first). A fourth command kind is the source read of a move. It is fetched in
order like the others and takes its LUN's counts as marks in its stage 2.
Slots are granted in fetch order in any later cycle, and the read then sits
in a one-entry recovery table of its LUN. A claim event looks up its hold,
and it is picked ahead of the LUN's lists once looked up and not held, so
the read-after-program check covers it. With the held flag of the table
forced low the model finds a move read that passes an earlier program of
its page. Once the source read has ended, rr may ask for one recovery read
of the source page, which waits in a one-entry table of its LUN, goes ahead
of the move source reads and is never held. The move is decided when that
read ends, or at once when no recovery is needed, and a recovery read still
waiting at a channel reset gives the move up. The model counts moves
fetched and moves decided per LUN, the latter given back in fetch order,
and a write head waits while the count at its fetch is ahead of the decided
ones. Every write dispatch checks that no move of its LUN fetched before it
is still undecided. The constant ``MOVE_MARKS_AT_FETCH`` set to false makes
the source read take its marks at the grant, as the design did before the
move wait, and ``RELEASE_AT_DECISION`` set to false gives the count back
when the source read is sent, as the design did before the recovery reads
were waited for.
The channel reset is in the model as the epoch bits of the RTL. It may start
once per run in any cycle in which a command is queued, and from then on the
lowest LUN with a list head of the old epoch is picked for a drop, a write
head only once it has a hazard entry. A drop takes the place of a dispatch
in stage 0, runs through the same stages, and leaves its hazard entry in
stage 2. The reset ends once no list head, drop or token of the old epoch is
left, and the model checks then that no command fetched before the reset is
still queued, and at each drop that the command was queued and fetched
before the reset. With the wait for the decided move in it, ``make model``
explored 55,069,639 states with eight threads and found no error (see
`Runs`_). Its limit is 900 s a model, which a loaded machine may exceed.
The staging slots, program groups and the suspend rules (minimum time,
counts) were added to the RTL after the model was run and are not in it.
The rotation of a held read head is in it. Each row counts its reads and
the rotations since its last other event, and keeps the turned flag. A LUN
whose head is held with another read queued may rotate in any cycle in
which no dispatch of it is in the pipeline, also while it has an operation
in seq, and the rotation goes ahead of a plain write of its LUN, as in the
pick. The write check above is what a rotation could break, because a read
that turns issuable behind a held head must reach the head before any write
of its LUN is picked. Some rules need four
commands on one LUN to show, so the model is also run with ``NLUN`` 1 and
``NCMD`` 4 by editing the two constants.

Units model
-----------

``model/mnf_sched_units.m`` was added with the rule for the other LUN of a
target. It has one channel with LUNs 0 and 1 on one target and LUN 2 on
another, four units and pages of two units, so that a forming group again
needs every unit. It covers sched's dispatch with groups of up to three
programs and their waiting member, the staging jobs, the allocator with its
reserve and alternation, the channel queue of two operations in order, the
two-entry operation queues of seq, reads that take a unit after tR and free
it after their data has gone out, program data that frees its units, and the
group lock on the other LUN. The workload is fixed (three programs of one
page on LUN 0, a read and a program on LUN 1, and a read on LUN 2), and the
model tries every dispatch order. It checks that no state is stuck, that units are
conserved, that one LUN at a time forms a program group and that the other
LUN of a locked group that still forms holds no unit. With the constant
``PAIR_RULE`` set to false it finds the deadlock: LUN 1's program takes two
units while LUN 0's group is locked, and LUN 0's last member never gets its
units. The constant ``WAIT_RULE`` adds the pair wait: a program that would
open a group while the other LUN is busy waits instead of going alone, and
the other LUN gets nothing new meanwhile. The model checks that no state is
stuck with the wait and that the two LUNs of a target never wait at the same
time. With ``WAIT_RULE`` false it explores 7,284 states. LUN 2 also has two
programs of one page, and the constant ``FORM_RULE`` adds the form wait: a
program that would open a group while another LUN of the channel forms one
waits at its head instead of going alone.

The constants ``SUSPEND_RULE`` and ``CACHE_RULE`` add suspend and the next
page of a cache-program chain. A LUN whose program or group is in its array
time with nothing behind it and no staged page is suspended once for a read
queued behind it, takes that read (which needs a unit for its data), and
resumes. The next program of a LUN whose program runs may start staging
whenever its LUN is not suspended, with or without a read queued, because
the lead point is a matter of time and an aged page ignores the reads. Its
units stay held until the running program ends. The workload gains a fourth program on LUN 0 and a
read on LUN 2 behind its group. The model checks that no state is stuck, so
held pages and suspended LUNs can never take every unit from the reads that
would release them, and that a suspended LUN has no staged page and takes
only reads. Probe invariants confirmed that both a suspended LUN waiting for
a unit and a staged cache page holding units during a program are reached.

The constant ``CHAIN_GROUP_RULE`` lets the next page of a chain open a
group. seq then takes the members' data into the die's cache registers
while the running program is in the array, with the group lock on the other
LUN between the planes. seq sees the end of the running program only once
the chained group is loaded whole, and the chained group then goes into the
array. The workload gains a fifth program and a read on LUN 0, so that LUN 0
can run a group of three and chain a group of two behind it. A next page
that would open a group while the other LUN is busy takes the pair wait, as
in ``dispatch program``. The model
checks in addition that a suspended LUN has nothing in its cache registers
and that a partly loaded group keeps the lock. Its first run found that a
LUN then holds five operations in seq, past the range of its count, which
is the reason for the wider operation and flight counts in the RTL. Probe
invariants, run before the pair wait was added, confirmed that a chained
group of two is loaded and that LUN 0 is suspended after it has gone into
the array. They were not run again with the pair wait. With the empty cache
register taken out of the suspend condition the model finds a suspend with
a loaded cache register, and with the status of the running program taken
before the chained group is whole it finds the lock dropped mid-group.

Runs
----

Measured with rumur 2025.02.02, C compiled with ``cc -O2 -mcx16``, on a
shared machine whose load changed the time between runs:

==================================== ========== ===========
Model                                States     Time
==================================== ========== ===========
LUN protocol                         4,546,691  26 s
pipeline, two LUNs, three commands   55,069,639 697 s
pipeline, one LUN, four commands     3,647,378  77 s
units                                275,431    16 s
==================================== ========== ===========

The LUN protocol, two-LUN pipeline and units rows are one ``make model`` run
on the tree that holds both the move decision and the chained groups
(e15fcc7), with no error in any model. It has the copy-back hold in the LUN
protocol model, the move wait up to the decision, the recovery read of a
move, the marks at fetch and the rotation of a held read head in the
pipeline model, and chained groups in the units model. The pipeline model
took 697 s of its 900 s limit on a machine that was also building
testbenches, and an earlier run on a machine loaded about twice over
stopped at that limit with 54.6 million states and no error. The LUN
protocol model has no move wait, so the copy-back rule of `Writes after a
move`_ is argued there and not model checked. The queue to seq is in no
model, so the ``LAST`` rule of `Channel soft reset`_ is covered only by the
bound checker and the tests. ``make model`` runs rumur's default of eight
threads. The pipeline model with two LUNs and four commands ran past five minutes and 25 million states, so it is not used. The
run with one LUN and four commands is from before the move read was added to
the model and was not repeated.

Counterexamples and rules
-------------------------

============================= ================================================
Counterexample                Rule
============================= ================================================
P1: sched chains a cache read seq sends a CACHE read that finds no read in
(31h) to a read whose data    progress on its LUN as a plain read, and takes a
has already left              CACHE_END with no open sequence as a no-op
P2: a program finishes while  seq answers every SUSPEND with SUSPENDED, also
its SUSPEND is on the way     when the program has already finished, and sched
                              keeps the LUN suspended until it has seen
                              RESUMED
P3: a channel reset drops a   seq answers every SUSPEND and RESUME that a
queued SUSPEND and sched      reset drops with SUSPENDED and RESUMED, and
waits for SUSPENDED forever   every dropped operation with ABORTED
P4: after a downgraded cache  sched sends CACHE_END whenever it holds a cache
read or a reset sched thinks  sequence open and has no read of that LUN in
a cache sequence is open and  seq, before any plain read, program or suspend
holds a plain read forever
P5: a read fetched after a    a read fetched after a program that a reset
program that a reset aborted  aborted may return the old data or an
returns the old data          uncorrectable status (a checker fix, not a
                              design change)
P6: a SUSPEND reaches a       a ``SUSPENDED`` with the SUSP status bit clear
program that has ended on the ends the write in sched, so no second SUSPEND
die, and after the RESUME     goes to it before its final event
sched suspends it again
P7: a copy-back move is       a copy-back holds its LUN from the dispatch of
decided while its LUN's       its source read to its program, not from the
program is suspended for a    decision
read; the hold refuses the
read, so the program is never
resumed and the source read
waits for it
S1: a page programmed twice   firmware never programs a page twice without an
with no erase between, the    erase; a program fetched behind an erase of its
first completion releases a   block holds reads of the whole block
later read
S2: no forward into stage 1,  stage 1 takes the row from the write-back
a LUN event writes back a     register when it holds the same LUN
stale row and loses a read
S3: no forward in stage 2, a  stage 2 takes the row from the write-back
dispatch finds an empty list  register too
S4: no link forward, a token  stage 2 takes the link word from the link
appended behind a head that   written one cycle earlier when the addresses
is being dispatched is lost   match
S5: without the no-entry      a read is held while a write fetched before
hold, a read of a block whose it is queued without a hazard entry
program has no entry goes
first
S6: erase of a block, read of the hazard row holds a read only while a
a page, program of another    write fetched before it is pending
page of it; the program holds
the read after the erase ends
S7: as S6 plus a program of a the overflow hold counts only the writes that
block without an entry; the   overflowed before the read, up to their claim
read waits for the later
program's claim
S8: a program aged at the     an aged write goes ahead only of the reads
head goes ahead of a read     fetched after it
fetched before it, so the
read waits for a write
fetched after it
============================= ================================================

S1's erase case (program, erase, program of one page), S5 and S7 only show
with four commands on one LUN. Removing the whole-block bit or the no-entry
hold from the model makes that run fail, and removing either forward makes
the two-LUN run fail. S6 came from the two-LUN run with the pending-write
condition taken out of the hold, S7 from the one-LUN run with the
overflow hold counting every unclaimed write, as the RTL did before, and S8
from the two-LUN run with an aged write going ahead of every read, as the
RTL did before.

Directed tests
--------------

P1 to P4 concern seq and the die as much as sched, so they belong at the top
level. Of them, the cache read chain itself is run by the top-level tests
``cache_read_seq`` and ``cache_read_random``, while P1 and P4 as stated (a
chained read that finds its predecessor gone, a reset in the middle of a
chain) have no directed test yet. S1 to S5 are sched unit tests with a
seq model that finishes every operation after a set time (reads 30 cycles,
programs 300, erases 500), reports ``BUSY`` one cycle after it takes the last
plane of a program or erase, and a buf model that answers a staging job after
20 cycles.

==== ======================================================= ==================
Test Stimulus                                                Expected outcome
==== ======================================================= ==================
P1   cache read on: read A, wait until A's final event has   B is issued with
     left seq, then read B of the same LUN with CACHE set    00h-30h and
     and a CACHE_END                                         completes OK, no
                                                             die-model error
P2   suspend on: program P with a short tPROG, a read of     events DONE(P),
     the same LUN posted so that SUSPEND reaches seq after   SUSPENDED,
     the die is ready                                        RESUMED; no 61h
                                                             to a ready die
P3   channel reset while a SUSPEND waits in seq behind a     ABORTED(P),
     running program P                                       SUSPENDED; later
                                                             commands to the
                                                             LUN complete
P4   cache read pair A, B on one LUN, channel reset after    C completes OK
     A's data, then plain read C of that LUN
P5   program P of page X with a long tPROG, read R of X      R returns the old
     posted after it, channel reset during P                 data or UNCORR
S1   one LUN: PROGRAM row 0x01001, ERASE block 0x010,        read's LUN
     PROGRAM row 0x01001, READ row 0x01001, back to back     operation only
                                                             after the final
                                                             event of the
                                                             second program
S2   tokens READ LUN 1 row 1, READ LUN 0 row 0, READ LUN 1   each read
     row 0 on three consecutive cycles                       dispatched exactly
                                                             once, per LUN in
                                                             fetch order
S3   two READ tokens for one idle LUN on consecutive cycles  both dispatched
                                                             once
S4   LUN with one queued read, its dispatch and a READ token the second read
     for that LUN in the same or next cycle                  is dispatched
                                                             later, never lost
S5   one LUN with a read in seq: PROGRAM to nine different   read's LUN
     blocks, then READ of the ninth block's page             operation only
                                                             after the ninth
                                                             program's final
                                                             event
S6   LUN 9: ERASE row 0x03000, READ row 0x03001, PROGRAM    read after the
     row 0x03000, back to back                               erase's final
                                                             event and before
                                                             the program is
                                                             staged
S7   as S6 on LUN 10, then PROGRAMs of eight more blocks     read before every
                                                             program is staged
S8   ``AGING_LIMIT`` 1,024: ERASE on LUN 23 taking 3,000     the read goes
     cycles, 100 cycles later READ row 0x41003 and PROGRAM   before the program
     row 0x42000                                             is staged
N1   PROGRAMs of 40 new blocks on LUN 8, 100 cycles apart,   read before the
     and a READ after the ninth                              tenth program is
                                                             staged
==== ======================================================= ==================

Further directed tests
----------------------

These cover RTL features that the models leave out, with the same seq and
buf models as above.

==== ======================================================= ==================
Test Stimulus                                                Expected outcome
==== ======================================================= ==================
G1   ERASE on LUN 41, then PROGRAM rows 0x55405, 0x55505,    four programs with
     0x55605, 0x55705 with ``MULTI_PLANE`` set               ``LAST`` 0, 0, 0, 1
                                                             in that order,
                                                             each ``STAGED``
G2   as G1 on LUN 42 with rows 0x55406 to 0x55706, the       0x55406 with
     second ``std`` with ``ERR``                             ``LAST`` 1, then
                                                             0x55606 and
                                                             0x55706 with
                                                             ``LAST`` 0, 1
G3   as G1 on LUN 43 with rows 0x55407 to 0x55707, the       0x55407 and
     fourth ``std`` with ``ERR``                             0x55507 with
                                                             ``LAST`` 0, then
                                                             0x55607 with
                                                             ``LAST`` 1
G4   G1 on LUNs 50 and 51 of one channel at the same time    only one LUN has a
                                                             group in
                                                             formation; the
                                                             other LUN's
                                                             programs go alone
                                                             meanwhile
G5   G1 on LUN 60, and three READs of LUN 61 (the other LUN   the group goes with
     of its target) fetched once the first program has been  ``LAST`` 0, 0, 0, 1
     staged                                                  and every read
                                                             goes after the
                                                             last member
G6   a READ of LUN 63 taking 2,000 cycles at the die, then   the group goes with
     G1 on LUN 62 (the other LUN of its target), and 800     ``LAST`` 0, 0, 0, 1,
     cycles later a second READ of LUN 63                    its first program
                                                             is staged after
                                                             the first read's
                                                             final event, and
                                                             the second read
                                                             goes after the
                                                             last member
G7   ERASE of block 0x300 on LUN 44, then READs of rows      four reads with
     0x55422, 0x55522, 0x55622 and 0x55722                   ``LAST`` 0, 0, 0, 1
                                                             in that order
A1   ``AGING_LIMIT`` 1,024: a PROGRAM on one LUN, then 80    the program goes
     READs of that LUN, each read taking 30 cycles at the    before the last
     die                                                     read and at most
                                                             1,024 cycles after
                                                             its fetch plus the
                                                             read then running
R1   programs and reads queued on channel 0, then            ``ch_reset_done``
     ``ch_reset_req`` with seq taking no LUN operation       rises and stays
                                                             high while
                                                             requested; every
                                                             command completes
                                                             after the request
                                                             falls
R2   as R1 while a four-plane program group is being formed  as R1
U1   ``SUSPEND_EN`` set, ``SUSP_MIN_TIME`` 512,              as in the example
     ``SUSP_MAX_COUNT`` 2, ``SUSP_READS`` 2: PROGRAM row     under `Suspend and
     0x40000 on LUN 12 with tPROG 3,000 cycles, and 700      resume`_
     cycles later READs of rows 0x05000 to 0x05400 and
     0x40000
U2   as U1, but seq sends the program's final event before   ``RESUME`` still
     ``SUSPENDED``                                           follows, every
                                                             command completes
                                                             once, no new
                                                             SUSPEND for a LUN
                                                             without a running
                                                             write
U3   ``SUSP_MIN_TIME`` 700: PROGRAM A on LUN 13 with tPROG    SUSPEND 700 to 708
     100, after it PROGRAM B with tPROG 3,000 and 40 cycles  cycles after B's
     later a READ, so A's deadline has not come yet          ``BUSY`` event
U4   ``SUSP_MIN_TIME`` 0: PROGRAM row 0x42005 on LUN 14 and  no SUSPEND, each
     ERASE of block 0x430 on LUN 15, then a READ of that     read after its
     page and of row 0x43007                                 write's final
                                                             event
U5   ``SUSP_MIN_TIME`` 0, ``SUSP_READS`` 4: PROGRAM on LUN   RESUME after the
     64 with tPROG 4,000, six READs of it, then a            read in flight,
     MODE_SWITCH on LUN 65 while LUN 64 is suspended         fewer than four
                                                             reads suspended,
                                                             no read or
                                                             SUSPEND until the
                                                             barrier ends
U6   as U1 with ``SUSP_READS`` 1 and five READs, but the     one SUSPEND and
     SUSPEND finds the program ended (``SUSPENDED`` with     one RESUME; the
     SUSP clear) and its final event comes 400 cycles after  program's final
     the RESUME                                              event after the
                                                             RESUME
A2   ``SUSPEND_EN`` set, ``SUSP_MIN_TIME`` 0,                the program goes
     ``AGING_LIMIT`` 1,024: three READs, a PROGRAM with      aged and is
     tPROG 3,000 cycles and 60 more READs, all on one LUN,   suspended one to
     reads taking 80 cycles at the die                       four times
B1   READ on LUN 96, MODE_SWITCH on LUN 97, READs on LUNs 98 the MODE_SW goes
     and 100                                                 after the first
                                                             read's final
                                                             event, the other
                                                             reads after its
                                                             own
==== ======================================================= ==================

Decisions
---------

Writing the models fixed these choices, which the RTL follows:

* Programs and erases of a LUN share one list, so write order is fetch
  order.
* Every member of a multi-plane group gets its own final event, and the LUN is
  free when all of them are in.
* A read group is started only when the next member can go at once, and an
  open group is always finished.
* A read waits only for writes fetched before it. It is held by the
  overflowed writes fetched before it until they claim an entry, and by the
  hazard row only while one of its earlier writes is pending.
* ``std`` carries only a tag, so sched keeps its own table of outstanding
  staging jobs.

Throughput breakdown
====================

The use-case runs print where each channel's bus time goes. The monitor in
``dv/tb/mnf_tb_perf.svh`` only reads signals. It classes every cycle of the
measured window by the state of the channel's bus engine (``mnf_if``) and by
the last opcode latched on the pins:

============================ =================================================
Class                        Cycles
============================ =================================================
program data                 data input bursts after 80h, with their DQS
                             preamble and postamble
read data                    data output bursts after 00h or 06h-E0h
command and address          command and address cycles, chip select, tADL and
                             the other waits that the engine holds
polls                        78h or 70h with its row cycles, and the status
                             byte when no other target had a phase between
idle                         the engine has no item
============================ =================================================

An idle cycle is charged to one cause. We look at the channel's LUNs and take
the first cause in this list that any of them shows, so that the cause
nearest to the bus wins:

================== ============================================================
Cause              What the monitor sees
================== ============================================================
phase              a seq context requests a phase (arbitration, engine queue)
read units         a seq context waits for a channel unit (``ua_req``)
chain follower     a chained read waits for the next cache read or CACHE_END
next member        a seq context holds an open group for its next plane, or a
                   staged member waits in its sched slot (``lun_slot``)
XOR context        a PROG_PARITY of the channel is held in the stager until
                   its context has no pending member
staging units      a staging job of the channel waits for four units
staging            a staging job of the channel is past allocation (lookup,
                   AXI fetch, encode, XOR, part)
stager slot        a free LUN has a program at its head and sched has no
                   room for another staging job
pair wait          a LUN with a queued write, or the other LUN of its target,
                   has its pair-wait flag set
seq timers         a seq context waits on tWB, tWHR, tRR, tCCS or reports
busy die           a LUN in array time or between polls has a read running or
                   more work queued behind it
held in sched      a free LUN has queued commands that sched does not send
firmware           nothing is queued for the channel
================== ============================================================

The firmware cause covers dies that are in tPROG with nothing queued behind
them, because the bus then has nothing to carry until the firmware model
posts more work.

Use case 1
----------

``make uc1`` gives these figures over its last 600,000 cycles, at seed 201
and, with the same binary, at seed 202. The cache read column is ``make
uc1`` at seed 201 on a copy of the tree whose firmware model writes
``SCHED_CTRL`` 6 (``CACHE_READ`` off). The opcodes are counted on the pins
per read completed in the window.

================================ =========== =========== ================
Figure                           Seed 201    Seed 202    Seed 201, cache
                                                         read off
================================ =========== =========== ================
user throughput                  10.02 GB/s  10.17 GB/s  10.51 GB/s
reads completed in the window    917         931         962
bus engine busy                  98.8 %      98.8 %      99.0 %
polls                            0.6 %       0.6 %       0.6 %
idle, a phase was requested      1.1 %       1.2 %       1.0 %
idle, any other cause            0.0 %       0.0 %       0.0 %
bus time per read beside data    1.41 us     1.21 us     0.83 us
30h per read                     0           0           1.00
31h per read                     1.02        1.01        0
78h per read                     1.04        1.01        0.98
06h-E0h per read                 3.32        3.39        2.35
================================ =========== =========== ================

The bus time beside the data is the engine's busy time divided by the reads,
less the 11.52 us of a page. The 10.2 GB/s target allows 1.33 us.

The bus never waits for units, dies, sched or the firmware model, so the
0.49 GB/s that seed 201 lost with cache read chains are spent on the bus
itself. With chains on, every read goes out as a random cache read (00h,
address, 31h), and the chains never close in the window because every LUN
always has reads queued. Each read then needs about one more column change
(06h-E0h) than a plain read, and its bus time beside the data grows by
0.58 us. The polls do not change. Why the cache read needs the extra column
change is not traced. The channel document gives a likely reason: the
context sends 31h and polls again before the output, and if the other LUN
of the target has had a phase in between, the first output must reselect
its LUN with 06h-E0h.

The third read-group member hold and the pair wait were not turned off in a
copy for lack of time. Neither can act in this test as we read the RTL. The
pair-wait flag is set only when a program is dispatched, and use case 1 has
none. A read group needs two queued reads of one page in different planes of
the same block group, and the random rows of use case 1 almost never give
that.

On the revision with the form wait, ``make uc1`` at seed 201 gives
10.11 GB/s (926 reads in the window), with the bus split per target:
90.8 % read data, 7.1 % command and address, 0.9 % polls and 1.1 % idle
(all of it a requested phase). Per read there are 1.02 31h, 1.03 78h and
3.32 06h-E0h, the same as at seed 201 in the table above. On the revision
before it the same seed gave 10.02 GB/s with 90.9 % read data. Seed 202 and
the runs with a rule turned off in turn (``SCHED_CTRL`` 6 for cache read, 3
for multi-plane, which also turns off the pair wait and the read-group
holds, and 2 for both, as the tests ``uc1_cache_off``, ``uc1_groups_off``
and ``uc1_both_off``) were not run on this revision for lack of time.

The figures above were taken when the monitor kept one phase kind per
channel and reset it when the chip select moved. A data output that
followed another target's phase was then counted as command time, which in
use case 1 is nearly every output, so the table gives the engine's busy time
and the polls, and the data share follows from the throughput instead. The
monitor now keeps a kind per target, so such an output counts as read
data.

Use case 2
----------

With the form wait, ``make uc2`` reaches 6.89 GB/s at seed 301 and 6.80 GB/s
at seed 302, against 4.45 and 4.31 GB/s on the revision before it. Both runs
end their loop with no scoreboard error and no member program failed, and
both post 9 batches. Seed 302 ran the command line of ``make uc2`` on the
binary that ``make`` built from this revision. Seed 301 ran the same command
line on a binary that adds the program opcode and member phase counters to
the monitor. The monitor only reads, so the design under test is the same.
The bus figures are the share of the last 600,000 cycles of the
800,000-cycle loop, over all eight channels, and the range over the
channels follows in parentheses.

================================ ===================== ===================== ========== ==========
Figure                           Seed 301              Seed 302              Seed 301,  Seed 302,
                                                                             before     before
================================ ===================== ===================== ========== ==========
user throughput                  6.89 GB/s             6.80 GB/s             4.45 GB/s  4.31 GB/s
share of the 11.02 GB/s bound    62.5 %                61.7 %                40.3 %     39.2 %
program data                     60.0 % (53.5 to 62.9) 59.9 % (54.8 to 61.8) 31.5 %     31.4 %
command and address              1.6 %                 1.6 %                 0.9 %      0.9 %
polls                            1.0 %                 1.0 %                 0.5 %      0.5 %
idle                             37.3 %                37.4 %                67.1 %     67.2 %
idle, a phase was requested      0.2 %                 0.3 %                 0.7 %      0.5 %
idle, next member                28.1 % (19.5 to 35.3) 28.6 % (19.4 to 35.1) 17.3 %     19.1 %
idle, stager slot                0.4 %                 0.4 %                 0.1 %      0.2 %
idle, seq timers                 0.1 %                 0.1 %                 0.2 %      0.2 %
idle, busy die                   5.5 % (0.0 to 21.7)   4.9 % (0.0 to 22.6)   37.6 %     34.9 %
idle, firmware                   3.0 % (0.0 to 6.1)    3.2 % (0.0 to 6.2)    11.1 %     12.2 %
================================ ===================== ===================== ========== ==========

The other causes are below 0.05 % on every channel. The busy die share fell
from about 36 % to 5 %, and the bus carries program data for 60 % of the
window. The channels split in two. Channels 0 and 2 have 22 % and 16 % busy
die at seed 301 and about 54 % and 57 % program data. The other six channels
have 0 % to 3 % busy die and 61 % to 63 % program data.

The program commands on the pins at seed 301 are given below. That run's
monitor counted every PHY slot of a latch, and every count it printed is a
multiple of 16, the four slots of each of the four cycles that WE_n is held
low. The table gives the counts divided by 16, and the monitor now counts
each latch once. No 15h went out, so no member was sent as a cache program.

========= ===== ===== ===== ===================
Channel   80h   11h   10h   planes per 10h
========= ===== ===== ===== ===================
0         69    33    37    1.9
1         80    56    24    3.3
2         74    37    37    2.0
3         81    57    25    3.2
4         79    55    23    3.4
5         80    60    20    4.0
6         78    59    20    3.9
7         80    60    19    4.2 (window edge)
========= ===== ===== ===== ===================

Channels 5 to 7 send their members as four-plane programs. Channels 0 and 2
send groups of two planes on average, which is consistent with their busy
die share, because each group of fewer planes costs its die one more tPROG
while the rest of its members wait. By the test's code the four-plane erases
fall on dies of channel 0, which then sit out the stripes. Why channels 0
and 2 split their groups is not traced.

The largest cause is now the next member, 28 % of the window. It is the time
a staged member waits in its sched slot for the next member's ``std``, and on
channel 7 also the time the parity pages wait in the stager. The stripe group
lifetimes at seed 302 show where a group's time goes. Times are in
microseconds, and a group's lifetime runs from its first member's token to
the release of its last context. Polling is the time from the release of
the group before it in the same four contexts to its first token.

=================== ====== ====== ====== ====== ====== ====== ====== ====== ====== ========
Contexts and use    0-3/0  0-3/1  0-3/2  0-3/3  0-3/4  4-7/0  4-7/1  4-7/2  4-7/3  Mean of
                                                                                   reuses
=================== ====== ====== ====== ====== ====== ====== ====== ====== ====== ========
firmware polling    first  0.3    0.4    0.6    0.2    first  0.6    0.7    0.7    0.5
member staging      531.0  539.3  559.1  472.1  498.1  534.1  594.5  484.8  541.4  527.0
wait, last member   1.8    3.8    31.9   44.8   8.8    70.5   48.1   11.9   46.4   27.9
parity staging      4.4    3.0    14.8   12.3   2.8    15.8   7.2    15.9   7.1    9.0
parity data out     24.6   25.0   25.0   25.0   25.1   24.6   24.6   25.0   24.6   24.9
lifetime            561.9  571.0  643.4  554.2  534.8  692.0  674.4  551.0  619.5  592.6
=================== ====== ====== ====== ====== ====== ====== ====== ====== ====== ========

With eight contexts the firmware model keeps two stripe groups in flight. A
group puts 16 pages on each channel, 184 us of bus time, so the bus is full
only if each group releases its contexts within about twice that, 370 us.
The groups live 593 us on average, and 527 us of it is member staging, from
the first member's token to the accumulation of all but the last member.
Polling, the parity page and the last member add about 60 us. The firmware
model is not the limit, because it posts the next group within a microsecond
of the release.

The monitor follows every member from its token to the LUN operation that
takes it to seq. At seed 301 (the same run as the 301 column above, 1,108
members in 9 groups) a member spends on average:

============================================= ==========
Phase                                          Mean
============================================= ==========
in the sched queue, token to staging job       217.7 us
waiting for four units, job to unit grant      10.6 us
staging, unit grant to ``std``                 6.9 us
staged in the sched slot, ``std`` to seq       11.4 us
============================================= ==========

The group means at that seed are close to seed 302: lifetime 589.7 us, member
staging 523.2 us, last member 27.7 us. As we read the RTL, the queue
time is mostly the form wait, because the four LUNs of a channel form their
groups one after the other. The
10.6 us a staging job waits for units is nearly one page transfer
(11.52 us), so the trace confirms that staging waits for four units at
once. A forming group holds at most two pages of the channel's eight units,
the staged member in its slot and the member being staged, so a member
gets its units only when the member two before it has sent all four
codewords. Each member then takes its units wait and its staging, about
17.5 us, for an 11.52 us page on the bus, which is 66 % and close to the
60 % program data share.

Design changes
--------------

Ranked by what the figures show, with the measured gain where there is one:

1. Use case 2: the form wait is built and gave 6.89 and 6.80 GB/s at seeds
   301 and 302, from 4.45 and 4.31 GB/s.
2. Use case 2: a member should go to seq once its own data is staged, with
   ``LAST`` given later, instead of waiting in its slot for the next
   member's ``std``. This is the next member share, 28 % of the window. The
   gain is not measured.
3. Use case 2: staging that takes units codeword by codeword, so that the
   next member's fetch overlaps the data output of the member before it.
   It is built in ``mnf_buf``, with the allocator granting one unit at a
   time, and ``make uc2`` at seed 301 still gives 7.13 GB/s on 7056d1f
   (7.21 GB/s on f95adb5, where later planes also get units first). A
   member now waits 10.7 us for its fourth unit and 5.8 us from there to its
   ``std``. The fourth unit is the last codeword of the member two before
   it, which goes to seq only at the ``std`` of the member before it, so the
   units wait stays near one page transfer until change 2 is made.
4. Use case 2: channels 0 and 2 program groups of two planes on average.
   Finding why would recover part of their 16 % to 22 % busy die share.
5. Use case 1: cache read chains cost 0.58 us of bus time per read at seed
   201, 0.49 GB/s. Leaving random reads out of chains, or having seq bring a
   chained read out with no more column changes than a plain read, should
   give the 10.51 GB/s of the run with cache read off. Only the first was
   measured.
6. Use case 1: even plain reads need 2.35 column changes each. The bus time
   beside the data is 0.83 us then, against the 0.73 us that
   ``ddr_read_bus_time`` measures on an idle channel. Output of every
   codeword in one burst would save part of it. The gain is not measured.
7. Use case 2: a PROG_PARITY that holds no stager slot and no LUN while its
   context has pending members. Channel 7 carries the parity die of every
   group and has the highest next member share, 35 %, against 20 % to 30 %
   elsewhere. A PROG_PARITY waiting in the stager also sets ``lun_slot``,
   and the next member cause ranks above XOR context, so part of that
   difference is probably the parity wait.

Bus time on the die pins
========================

The perf monitor also classes every cycle of the window on the PHY pins
that the die models sample, so that an engine wait with nothing on the bus
counts as idle. A cycle is busy when CLE, ALE, WE_n or RE_n is active or
DQS is driven, and its class follows the command that opened the target's
current sequence (80h, 81h or 85h for program data, 78h or 70h for polls).
A wait of at most 200 cycles on the same target that ends in a data or
status transfer (tADL, tWHR, tCCS) counts with that transfer. Every other
cycle is idle and goes to the cause of `Throughput breakdown`_ that the
monitor sees in it. The die trace logs each data burst with its bytes but no
command or address cycle, so we print its data share beside the pins as a
check.

The figures below were taken on 6c440bb, which is 90109c6 with this
monitor. The monitor only reads, and ``make uc2`` on 90109c6 itself gave the
same 7.13 GB/s and the same engine classes.

Use case 2 on the pins
----------------------

``make uc2`` at seed 301 gives 7.13 GB/s against the 9.37 GB/s target. In %
of the 600,000-cycle window:

======== ======== ======= ===== ===== ======== ===== ======== ===== ========
Channel  Program  Command Polls Idle  Next     Busy  Firmware Other Die
         data     and                 member   die            idle  trace
                  address                                           data in
======== ======== ======= ===== ===== ======== ===== ======== ===== ========
0        60.2     0.7     1.5   37.5  23.1     11.8  2.0      0.6   58.4
1        65.1     0.8     1.7   32.5  23.7     0.0   8.6      0.2   63.7
2        64.3     0.8     1.5   33.4  22.1     9.5   1.7      0.1   63.0
3        65.3     0.8     1.6   32.3  22.8     5.8   3.3      0.4   63.7
4        64.2     0.8     1.6   33.4  23.3     1.4   8.4      0.3   63.0
5        64.9     0.8     1.7   32.6  25.2     0.0   6.7      0.7   63.0
6        63.6     0.8     1.7   34.0  24.3     0.0   7.9      1.8   62.2
7        65.4     0.8     1.8   32.1  31.4     0.0   0.0      0.7   64.5
all      64.1     0.8     1.6   33.5  24.5     3.6   4.8      0.6   62.7
======== ======== ======= ===== ===== ======== ===== ======== ===== ========

The bus carries program data for 64 % of the window and commands and polls
for about 2.4 %, so a third of it is idle. Three quarters of the idle time is
a staged member waiting in its sched slot for the next member's staging
result, most of all on channel 7, which carries every parity page. The other
idle column holds requested phases, the stager slot and seq timers. A busy die
shows only on channels 0, 2, 3 and 4, and no idle cycle waits for units, an
XOR context or the pair wait.

Use case 1 on the pins
----------------------

``make uc1`` at seed 201 gives 10.14 GB/s against the 10.2 GB/s target. In %
of the window:

======== ======== ======= ===== ===== ========
Channel  Read     Command Polls Idle  Die
         data     and                 trace
                  address             data out
======== ======== ======= ===== ===== ========
0        90.5     4.7     0.7   4.1   89.9
1        90.3     4.8     0.8   4.1   89.9
2        90.5     4.8     0.7   4.0   89.9
3        90.2     4.8     0.8   4.2   89.7
4        90.4     4.9     0.7   4.0   89.9
5        90.5     4.7     0.8   4.0   90.0
6        90.6     4.7     0.7   3.9   90.2
7        90.5     4.8     0.7   4.0   90.2
all      90.4     4.8     0.7   4.0   90.0
======== ======== ======= ===== ===== ========

Every idle cycle is charged to a requested phase, and the engine classes of
the same run show 1.2 % idle where the pins show 4.0 %. We read the
difference as engine waits with nothing on the pins (tWB, tRHW and the
chip-select change), which was not traced. The channel never waits for
units, a busy die, sched or the firmware model.

Stripe group lifetimes
----------------------

The same ``make uc2`` run, in microseconds. Polling runs from the release of
the group before it in the same contexts to its first token, and the
lifetime runs from that token to the release of its last context.

=================== ====== ====== ====== ====== ====== ====== ====== ====== ====== ========
Contexts and use    0-3/0  0-3/1  0-3/2  0-3/3  0-3/4  4-7/0  4-7/1  4-7/2  4-7/3  Mean of
                                                                                   reuses
=================== ====== ====== ====== ====== ====== ====== ====== ====== ====== ========
firmware polling    first  0.5    0.5    0.6    0.5    first  0.3    0.3    0.3    0.4
member staging      496.8  520.9  519.3  508.7  452.5  506.2  479.2  422.5  454.9  479.7
wait, last member   3.5    37.3   42.5   5.5    36.9   65.5   22.8   83.5   102.2  47.2
parity staging      5.6    6.0    3.6    6.4    3.6    15.6   16.2   15.9   6.4    8.3
parity data out     24.6   25.0   24.6   25.0   25.0   24.6   25.0   24.6   24.6   24.8
lifetime            530.5  589.2  590.0  545.5  518.0  656.4  589.4  591.8  588.1  573.1
=================== ====== ====== ====== ====== ====== ====== ====== ====== ====== ========

A group lives 573 us against the 370 us that a full bus needs (see
`Throughput breakdown`_), and 480 us of it is member staging. The
firmware model posts the next group within a microsecond of the release.

Read bus time in use case 3
---------------------------

``test_uc3`` counts each read's own cycles on the pins. A read owns its
00h-30h, its polls until the data output, and its output commands with their
data, less the data beats at four bytes a cycle. The suspend, its polls until
the first read and the resume are shared among the reads sensed while the
LUN was suspended. The perf monitor's figure charges engine cycles to phases
instead, so it also holds the waits between phases.

Each mix was run on its ``make uc3`` command line at the first of its two
seeds, for lack of time:

=========== ===== ========== ========= ========== ======= ==========
Mix         Seed  On the     Own       Suspend    Reads   Perf
                  pins       cycles    and                monitor
                                       resume
=========== ===== ========== ========= ========== ======= ==========
1:64:64     331   840 ns     331 ns    509 ns     158     913 ns
1:64:256    332   716 ns     335 ns    380 ns     451     965 ns
1:64:512    333   635 ns     329 ns    306 ns     646     1,026 ns
=========== ===== ========== ========= ========== ======= ==========

All three mixes stay within the 900 ns budget on the pins, where the perf
monitor gives 913, 965 and 1,026 ns. About half of the pin figure is the
suspend share, and the monitor puts most of that in the polls until the die
is suspended. The pins cover fewer reads than the monitor (158 of 179, 451
of 558 and 646 of 864), because cache reads are left out (6, 50 and 122),
and the other reads they miss were not traced.
