============
Channel unit
============

Each of the eight channels has one ``mnf_chan``, which holds the sequencer
``mnf_seq`` and the bus engine ``mnf_if``. The sequencer keeps a context for
each of the channel's 16 LUNs (8 targets of 2 LUNs) and turns every LUN
operation from sched into a chain of short bus phases. The bus engine turns a
phase into per-beat PHY levels in SDR or NV-DDR3 timing and hands the bytes it
reads back to the sequencer. A phase never waits on the buffer, a LUN or the
host while it holds the bus, so while one LUN is in its array time or between
polls the other LUNs use the bus.

The ports are those of ``mnf_chan`` under "Unit ports" in the interface
specification, and every bus cycle follows its "Bus cycles" rules. This
document covers what the specification leaves to the design.

Structure
=========

===================== =========================================================
Module                Job
===================== =========================================================
``mnf_chan``          connects ``mnf_seq`` and ``mnf_if``
``mnf_seq``           LUN queues, unit requests, event and part merging,
                      ready/busy synchronizers, channel soft reset
``mnf_seq_opq``       two-entry operation queue of one LUN (16 instances)
``mnf_seq_lun``       one LUN context (16 instances), its read, program and
                      erase steps, timers and units
``mnf_seq_lun_op``    decode of the context's operation, its array time and
                      its dispatch at the head
``mnf_seq_lun_cache`` cache read chain and the cache program page in the array
``mnf_seq_lun_susp``  suspend and resume state of a context
``mnf_seq_request``   the phase request of a context from its state
``mnf_seq_report``    final events, BUSY events and parts of a context
``mnf_seq_group``     the stored members of a context's multi-plane group
``mnf_seq_phase``     phase arbiter and item generator
``mnf_seq_train``     read DQ training windows and the delay taps
``mnf_seq_land``      matches read bytes to their destination, ``nwr``,
                      ``cwl`` and ``rcl``
``mnf_if``            bus engine, chip select, timing, program data queue
``mnf_if_cap``        byte capture, packing and descrambling
``mnf_if_scr``        xorshift32 step and seed
===================== =========================================================

Operations from sched land in a two-deep queue per LUN. The head is the
operation the context is running, and the second entry holds the next plane of
a multi-plane group, the next cache page or an operation that overlays the
running one (a suspend, a read during the suspend, a resume). The second entry
can leave the queue before the head. ``lop_ready`` is low only when the addressed LUN's queue is full
or a channel reset runs, and sched never fills a queue when it keeps its own
rules.

Phases and items
================

A context asks for one phase at a time and names its type and fields. The
arbiter grants one phase per cycle when the generator is free. The channel
reset sequencer goes first, then phases that complete a pair that the same LUN
started (the status read after its poll, the data output after its 00h or
06h), then all other requests round-robin. While a LUN holds a pair open, or
holds a multi-plane group between its first 00h, 80h or 60h and its last confirm,
the other LUN of the same target gets no phase. Other targets do, which is how
their commands fill one target's tWHR and tCCS gaps.

==================== ==========================================================
Phase                Bus cycles
==================== ==========================================================
read command         00h, two column cycles, three row cycles, then 30h,
                     32h for a plane of a read group other than the last,
                     or 35h for a copy-back read
poll                 78h and three row cycles, or 70h for target operations
status read          one byte
output command       00h
change column        06h, two column cycles, three row cycles, E0h
data output          the codewords whose units are in hand, back to back
program              80h (85h for copy-back), column 0, three row cycles,
                     tADL, four codewords of program data, then 11h, 10h
                     or 15h
erase                60h, three row cycles, D1h or D0h
features             EFh, EEh, D5h or D4h, the LUN address for D5h and D4h,
                     the feature address, and for a set tADL and P1 to P4
raw read             a byte count of ID, feature or parameter page bytes
suspend, resume      the opcode from ``SUSPEND_OPCODE`` or ``RESUME_OPCODE``
                     and three row cycles
training             62h, the LUN address, 00h (no inversion), 55h, AAh
mode                 no bus cycle, the engine changes its timing set
==================== ==========================================================

A LUN_GET_FEAT, and every target-wide command (GET_FEAT, SET_FEAT, PARAM
and READ_ID), holds the other LUN of its target off the bus from its command
to its report. Feature and parameter page bytes come after a plain 00h,
which returns whatever output the die selected last, and 06h-E0h cannot
select them again. If the other LUN ran a data output in between, the 00h
would return that LUN's page bytes instead. A target-wide command also
waits before its command until the other LUN is at rest (see `Target-wide
commands`_).

The generator turns a phase into bus items for ``mnf_if``: a chip select, a
command or address cycle, a wait, a data input or output burst, a mode change
and an end marker. Items queue four deep in ``mnf_if``, so the next phase is
usually generated while the current one is on the bus. The end marker comes
back as a pulse with the LUN's number when the engine reaches it, and the
context starts its next timer from there. Bytes that a phase will read get a
landing descriptor in a queue of eight, because they come back in issue order.
Read bytes can arrive before the end marker of their own phase is seen, so a
context counts its outstanding phases and takes a phase as finished only when
the count reaches zero.

Waits between the phases of one LUN are the context's own timers, counted
from the end pulse: tWB and then the array time before the first poll, tWHR
before a status or data read, the larger of tWHR and tRR after the 00h that
starts data output, tCCS after a column change, and ``LTIM_POLL`` between
polls. Waits inside a phase are held by the engine: tCH and tCS around a
change of target, tADL before program and feature data, and tRHW before a
WE_n pulse to a target whose RE_n rose less than tRHW ago. Since a phase ends only after
tWH, every timer starts tWH later than the specification requires, which costs
a few cycles and never shortens a wait.

Operation sequences
===================

A row is sent as three cycles, least significant byte first, with the LUN
select in bit 4 of the third cycle (bit 20 of the row address). Codeword ``k``
starts at column ``4608 * k``, so the column cycles are ``00h`` and
``k * 12h``.

=============== ===============================================================
Operation       Sequence
=============== ===============================================================
READ            read command at the column of the first selected codeword,
                tWB, ``LTIM_TR`` or a rising R/B_n, polls until RDY, then one
                unit per selected codeword through ``ualloc``, output
                command, tWHR and tRR, data output of every codeword whose
                unit is in hand. A later codeword that was not output yet
                (a hole in the mask, or a unit that came late) follows a
                change column and tCCS. ``DONE`` goes out when the last
                selected codeword has been read out of the page register
                (see below for the first output on a two-LUN target, and
                `Multi-plane read`_ for a read with ``LAST`` clear)
PROGRAM         program phase, tWB, then ``LTIM_TPROG`` and polls until RDY
                and ARDY. A plane with ``LAST`` clear ends in 11h and is
                polled right after tWB until RDY, then the context waits for
                the next plane. Every plane of the group then gets ``DONE``,
                or ``FAIL`` with a ``PROG_FAIL`` part when status bit 0 is
                set. A program with ``CACHE`` set ends in 15h (see `Cache
                program`_)
ERASE           erase phase with D1h or D0h, otherwise as PROGRAM with
                ``LTIM_TBERS`` and ``ERASE_FAIL``
RESET           FFh, tWB, ``LTIM_TRST``, 70h polls until ready, which also
                clears the failed bits of both LUNs of the target. It goes
                out in the channel's mode, and the die stays in that mode
SET_FEAT        EFh, feature address, tADL, P1 to P4, tWB, ``LTIM_TFEAT``,
                70h polls
GET_FEAT        EEh, feature address, tWB, ``LTIM_TFEAT``, 70h polls, output
                command, tWHR, four bytes into the part's data (P1 in bits
                7:0)
LUN_SET_FEAT,   as SET_FEAT and GET_FEAT with D5h and D4h, a LUN address cycle
LUN_GET_FEAT    before the feature address, and 78h polls
PARAM           one unit through ``ualloc`` before the command (see
                `Target-wide commands`_), ECh 00h, tWB, ``LTIM_TR``, 70h
                polls, output command, tWHR, 768 raw bytes into the unit
                with ``nwr_last`` on the final beat and a raw ``cwl`` whose
                bits 63:56 hold the length in words (24)
READ_ID         90h 00h, tWHR, eight bytes into the part's data
MODE_SW         EFh with ``MODE_FEAT_ADDR`` and ``MODE_FEAT_DATA`` to targets
                0 to 7 in turn, tWB and ``LTIM_TITC`` after the last one,
                then the channel changes to the NV-DDR3 set and raises
                ``ch_ddr``
TRAIN           for each tap from 0 to 15, a training phase, tWHR and eight
                bytes into the part's data, then ``DONE`` with the trained
                taps in bits 31:0 and the bits with a window in bits 39:32 of
                the part's data
=============== ===============================================================

For example, a READ of codewords 0, 2 and 3 of row 0x01234 on target 5, LUN 1
sends 00h, 00h, 00h, 34h, 12h, 10h, 30h. After the poll it sends 00h and reads
codeword 0, then 06h, 00h, 24h, 34h, 12h, 10h, E0h and, after tCCS, reads
codewords 2 and 3 in one burst.

A plain 00h returns data from whichever LUN of the target the die selected
last, which is the one its last 78h or 06h-E0h named. If the other LUN of the
target was granted any phase between a read's poll and its first output
command, the context sends 06h-E0h with its own row instead of 00h and waits
the larger of tWHR, tRR and tCCS. Without this the two LUNs of a target
reading at once could each take the other's page, and the second output ran
past the end of the page.

Our own 78h poll normally makes the plain 00h safe again, because it selects
our LUN. It does not when the other LUN opened feature bytes with a
LUN_GET_FEAT after our read command. The die then stays on those bytes
across the 78h, and the 00h would return them. In ``chan_feat_reselect``
(seed 232) a read of LUN 1 got the bytes after LUN 0's four feature bytes
in place of its codewords 0 and 1. ``mnf_seq`` keeps a flag per LUN for
this case, set by a granted GET_FEAT-type phase of the other LUN and
cleared by our own read command or change column. While it is set, our poll grant is passed
to the context as a grant of the other LUN, so the first output goes through
06h-E0h.

Cache read
----------

A read whose queue entry behind it holds a read with ``CACHE`` set starts
that read's array time before its own data goes out. When the head read's
poll finds RDY, the context sends 31h for the next read, waits tWB, and
polls until RDY again, which the die raises once it has moved the head's
page to the cache register and started sensing the next row. Only then
does the head's data output run, from the cache register, with the next
page's tR going on behind it. The head's final event goes out as usual
after its last codeword, and the chained read becomes the head with its
array read already started.

The chained read cannot be read out before the die moves its page to the
cache register, which takes either the next 31h or 3Fh. Its context
therefore waits until the queue entry behind it is filled: another read
with ``CACHE`` set gets 31h and the chain goes on, and anything else
(normally the CACHE_END that sched sends) gets 3Fh. A target-wide command
waiting on the other LUN closes the chain with 3Fh at once (see
`Target-wide commands`_). After either one the context polls until RDY and
reads its page out as above.

31h comes in two forms. The sequential one is the bare opcode and senses the
next page of the LUN that the die selected last. We use it when the next
read is the following page in the same block (row plus one, page not 0xFF),
starts at codeword 0, and no phase of the other LUN of the target was
granted since our own last poll or change column. Otherwise we send the
random form, 00h, the next read's column and row, and 31h. 3Fh has no
address either, so when the other LUN has had a phase since ours, the
context first polls with 78h, which selects its LUN again, and holds the
other LUN off the bus from that poll until the 3Fh is granted. That poll is
enough even when the other LUN left LUN_GET_FEAT bytes open, because 3Fh
needs only the LUN selection. The flag of ``mnf_seq``
stays set in that case, and the page after the 3Fh goes out through 06h-E0h.

For example, reads of rows 0x26000 to 0x26002 of one LUN, all codewords,
give 00h-30h for 0x26000, 31h after its poll, the output of 0x26000, 31h
again once 0x26001 is the head and 0x26002 is queued behind it, the output
of 0x26001, then 3Fh when the CACHE_END arrives, and the output of 0x26002.

A read with ``CACHE`` set that reaches the head with no cache read started
for it runs as a plain read with 30h, and a CACHE_END that reaches the head
is answered with ``DONE`` at once. Its event has ``CLOSE`` set, because it
belongs to no command. A channel reset or a timeout forgets the chain, and
the FFh of the reset ends the die's cache sequence as well.

Multi-plane read
----------------

sched sends the planes of a read group as READs of one page with ``LAST``
clear on all but the last. A plane with ``LAST`` clear gets the read command
with 32h, tWB and polls until RDY (the die's tDBSY). The context then keeps
its tag, row, codeword mask, relocation addresses and flags, takes it off
the queue and waits for the next plane. The last plane gets 30h, ``LTIM_TR``
and the usual polls, and one tR senses every plane. The data then comes out
plane by plane in the order of the group, each plane starting with a change
column to its own row, because a plain 00h would return the plane that the
die selected last. Each plane's codewords take units and land with their
own tag, row and flags, so a codeword that fails its decode goes to
recovery as for any read. No plane of a group runs a cache read.

From the first 00h to the 30h the other LUN of the target gets no phase, as
for a program group. Every plane is reported with the last one. A plane
whose codewords have all been read out gets ``DONE`` and no part. After a
timeout or a channel reset, a plane with codewords still in the page
register gets ``TIMEOUT`` or ``ABORTED`` with a part that counts them.

For example, reads of codewords 0 to 3 of rows 0x01008 and 0x01108 of
target 2, LUN 0 give 00h 00h 00h 08h 10h 00h 32h, a poll, 00h 00h 00h 08h
11h 00h 30h, polls until RDY, then 06h with row 0x01008 and E0h, four
codewords, 06h with row 0x01108 and E0h, and four codewords.

Cache program
-------------

A PROGRAM with ``CACHE`` and ``LAST`` set is a cache page. It goes out as
80h, the address, the data and 15h, and is polled at ``LTIM_POLL`` until
RDY alone, which means that the die has moved the page to its data register
and the cache register is free again. The page is not reported yet. The
context takes it off the queue, keeps its tag and row, and starts a count of
``LTIM_TPROG`` for its array time.

A multi-plane group is a cache group when its last plane has ``CACHE`` set.
Its earlier planes go out with 11h and are stored as members, as in any
program group, and its last plane ends in 15h. At the RDY after that 15h
the context moves the tags of the earlier planes to the cache program state
beside the last one, so the group's member store is free for the next
group. Everything below applies to a cache group as to a single cache page,
and every plane of the group is reported with the same result, the earlier
planes first and the last plane at the end.

While the page or group is in the array only a PROGRAM may start on the
LUN. The next page goes out at once with 15h or 10h, or the next group with
11h for its earlier planes and 15h or 10h for its last one. Each 11h is
polled until RDY alone, because ARDY stays low while the array is busy.
Behind a page in the array, RDY after the last confirm comes back only when
that page has ended, so the context polls after the rest of the count, or
at a rising R/B_n. At that RDY the earlier page or group has left the array,
and status bit 1 (FAILC) is its result, so it is reported first with
``DONE``, or ``FAIL`` and a ``PROG_FAIL`` part. A 10h page waits for RDY and
ARDY and reports the earlier page from FAILC and itself from bit 0. When
anything other than a program reaches the head, or nothing at all before
the count runs out, the context polls the page in the array with 78h until
ARDY and reports it from bit 0.

This follows the ONFI status bits. FAILC is the result of the command
before the last one, which at the RDY after the next 15h is the page that
has just left the array. FAIL is the result of the last command, the page
that has just gone into the array, and is valid only once ARDY is set.

For example, three programs of rows 0x07b00 to 0x07b02 queued together go
out as 15h, 15h and 10h. The first page is reported at the RDY after the
second 15h, and the other two after the 10h, when RDY and ARDY are set.
With three four-plane groups of rows 0x0c000 to 0x0c302, the first group
goes out as 11h, 11h, 11h and 15h, the second follows the same way while
the first is in the array, and its 15h is polled until the first group has
ended. The four planes of the first group are then reported, 0x0c000 first
and 0x0c300 last, and the third group goes out with 10h once the second one
has been reported.

A cache page or group in the array can be suspended once its cache
registers are empty. sched sends the SUSPEND only after the page before it
has been reported and before the next page is handed over, so the SUSPEND
reaches the head while the context waits on the page's array time. The
context sends ``SUSPEND_OPCODE`` with the page's row, waits tWB, polls with
78h until RDY
and ARDY are both set, and answers with ``SUSPENDED``. We wait for ARDY
because RDY alone only says that the cache register is free. No FAILC is
owed at this point, because the page before was reported at the RDY after
this page's 15h. The page has already left the queue, so the reads of the
suspension and the RESUME run at the head. After the RESUME the die holds
RDY low until the page has ended and takes no next page before then. The
context therefore waits on the page with the array time that was left at
the suspend (the count stands still meanwhile), but at least ``LTIM_POLL``,
then polls it with 78h until RDY and ARDY and reports it from bit 0. A next
page that has reached the head meanwhile goes after that report, as a cache
page on an idle die. sched hands such a page over at the lead point moved
by the suspension, so it usually waits at the head for that report. A SUSPEND
that arrives during the final polls stops them, and they start again after
the resume.

For example, with ``LTIM_TPROG`` at 200,000 cycles, a cache page of row
0x07900 on target 4 that gets a SUSPEND 50,000 cycles after its 15h sees 61h
00h 79h 00h, tWB, and 78h polls until the status shows RDY, ARDY and SUSP.
After the reads and D2h 00h 79h 00h, the context waits about 150,000 cycles
before it polls the page again.

A program that goes with 10h behind a cache page still in the array is never
suspended, because it ends together with the page before it. sched does not
send a SUSPEND for it, and the context would not act on one.

A timeout or channel reset reports the page in the array with ``TIMEOUT``
or ``ABORTED`` before the head. If the page is suspended at that time, or
its SUSPEND or RESUME is on the bus, that SUSPEND or RESUME goes back to the
head and is answered as one that found nothing to act on, so its tag never
gets a second final event. A channel reset that finds the page suspended
and the queue empty reports the page on its own.

Copy-back
---------

A move within one LUN and plane reaches seq as a READ and a PROGRAM that
both have ``COPYBACK`` set. The read runs as the source read of any move,
with two changes. Its command ends in 35h, and its first output always goes
through 06h-E0h with the source row and the larger of tWHR, tRR and tCCS,
because after a 35h we do not rely on a plain 00h to select the page
register for output. The program runs as any single-plane program except
that its phase starts with 85h. It carries all four codewords from the
relocation slot, scrambled for the destination row, so nothing the 35h
sensed is kept. A copy-back read or program never joins a group or a cache
read, and a SUSPEND behind the program acts on it as on any program. sched
sends the program with ``CACHE`` set when another program of the LUN follows
it, and we still confirm it with 10h and report it at its own end, because
the die takes no 15h after 85h. The next page then waits in the queue behind
it for one tPROG.

For example, a move of row 0x04a10 to row 0x04e05 on target 3, LUN 0 sends
00h 00h 00h 10h 4Ah 00h 35h, polls until RDY, sends 06h 00h 00h 10h 4Ah 00h
E0h and reads the four codewords in one burst. Some microseconds later,
after the decode and the re-encode, it sends 85h 00h 00h 05h 4Eh 00h, the
four codewords and 10h, and polls until RDY and ARDY.

Suspend and resume
------------------

A SUSPEND waits in the second queue entry behind the PROGRAM or ERASE it
targets (a cache page in the array is the exception, see `Cache program`_).
When the context next waits on that operation's array time, it sends
``SUSPEND_OPCODE`` followed by the three row cycles of the operation, waits
tWB and polls until RDY and ARDY, and answers with ``SUSPENDED``. The program
or erase keeps the head of the queue, and the reads that follow run on the
second entry as usual. A RESUME sends ``RESUME_OPCODE`` with the same row
cycles and is answered with ``RESUMED`` at once. After tWB the context waits
for the rest of the operation's array time, which is ``LTIM_TPROG`` or
``LTIM_TBERS`` less the busy time counted before the suspend, and at least
``LTIM_POLL``. It then polls every ``LTIM_POLL`` cycles as usual, and a rising
R/B_n cuts the wait short. For example, a program with ``LTIM_TPROG`` of
120,000 cycles that was suspended after 10,000 cycles of busy time is first
polled 110,000 cycles after its resume. Its busy time for the timeout goes on
from where the suspend stopped it. SUSPEND and RESUME get no
part. A SUSPEND that reaches the head because its operation has already
finished, failed or is being aborted is answered with ``SUSPENDED`` and no bus
activity, and its status byte is the last one read with SUSP (bit 2) cleared,
so sched takes the operation as ended. A RESUME of a LUN that is not
suspended is answered with ``RESUMED`` in the same way. Neither ever gets a
final event, because sched counts no operation for them. For example, a
SUSPEND sent while the program's last poll is on the bus waits behind the
program, which then reports ``DONE``, and the SUSPEND is answered
``SUSPENDED`` with SUSP clear in the next cycles.

We send the row cycles after both opcodes because the interface
specification names only the opcodes, and the row selects the LUN on a
target with two.

Target-wide commands
--------------------

Read ID (90h), Read Parameter Page (ECh), Get Features (EEh) and Set
Features (EFh) address the whole target. The command set table of the ONFI
specification marks them as not acceptable while another LUN of the target
is busy. LUN Get Features and LUN Set Features (D4h, D5h) are LUN
operations and do not wait, and Reset (FFh) is accepted on a busy target.

A GET_FEAT, SET_FEAT, PARAM or READ_ID therefore waits at its first command
until the other LUN of its target is at rest. A LUN is at rest when its
context is idle, reads out a plain read that the die has finished, holds a
PARAM that is still waiting for its unit, or waits for a TRAIN sweep. In
all but the last case this holds only with no suspended operation, no cache
program page in the array and no cache read chain open. Such a read has already found RDY, and its next output after the
command goes through 06h-E0h (see `Operation sequences`_).
Every other state counts as busy, from the first command of an operation
to its poll that finds RDY. A cache read chain counts as busy from its
first 31h until the page after the 3Fh has been read out, although the die
shows RDY and ARDY for parts of that time.

While a target-wide command waits, the other LUN is steered to rest rather
than waited for, so the command does not starve behind an endless chain:

* A read whose next cache read is queued is read out as a plain read, with
  no 31h.
* A chain that is open sends 3Fh at its next step instead of 31h, even when
  the next cache read is already queued. That read later runs as a plain
  read with 30h, and the chain starts again behind it.
* A cache program chain takes no further page or group. A group whose
  first plane has gone out is completed first. The context then polls the
  page in the array until ARDY, as when anything other than a program
  reaches the head.
* A new operation that reaches the head is held at its first command until
  the target-wide command has been granted.

An operation that was already waiting at its first command when the
target-wide command arrived goes first, so a stream of target-wide commands
on one LUN cannot starve the other LUN either.

A PARAM takes its channel unit before it starts to wait, and until the unit
comes it holds the other LUN back in no way. This matters because the other
LUN is kept off the die from the ECh to the PARAM's report. Had the PARAM
asked for its unit after its poll, the next page of a cache program chain on
the other LUN, already staged in four units and held at its first command,
could not load and free them. Two such chains on one channel hold all eight
units, and ``tw_param_staged`` (seeds 991 and 992) stopped that way with
``a_wait_unit`` firing. With the unit in hand the PARAM needs only the bus
and the landing path once its ECh is out.

Only one PARAM of a channel at a time may hold a unit before its ECh. The
others wait their turn in round-robin order, counted as at rest, and do not
ask ``ualloc``. Without this limit, eight PARAMs whose other LUNs each still
have to read out a cache read chain could hold all eight units while those
chains wait for one. A PARAM whose polls time out sends its unit back on
``udrop`` before it leaves its report. sched treats SET_FEAT and
MODE_SW as barriers and sends them only when every LUN they cover is idle,
so for those two the wait in seq ends at once.

The wait is bounded by the work below, which the other LUN finishes before
the command goes. At most one operation waiting at its first command comes
on top of it. A PARAM first waits for its turn at an early unit, behind at
most one such wait of every other PARAM of the channel, and then for the
unit itself within the channel unit bound ``U`` under "Wait bounds" in the
specification.

=============================== ==============================================
Other LUN                       Target-wide command goes after
=============================== ==============================================
at rest                         nothing
plain read                      the poll that finds RDY
program or erase                its report
multi-plane group               the poll of the last plane that finds RDY
                                for a read group, the report of the group
                                otherwise
read with a cache read queued   the poll that finds RDY, with no 31h
open cache read chain           the read-out of the page in the cache
                                register, then 3Fh and the read-out of the
                                page behind it, at most two pages and one tR
cache program chain             the page or group being loaded, if its
                                first 80h has gone out, and the end of the
                                pages in the array, at most two tPROG
suspended program or erase      the reads that sched runs in its suspends
                                (at most ``SUSP_MAX_COUNT`` suspends of
                                ``SUSP_READS`` reads each), its resumes and
                                the rest of its array time
=============================== ==============================================

For example, let LUN 0 of a target read rows 0x03a08 to 0x03a0d as one
chain while a GET_FEAT of LUN 1 arrives just after the 31h for 0x03a0a.
LUN 0 reads out 0x03a09, sends 3Fh where it would have sent 31h for
0x03a0b, and reads out 0x03a0a. The EEh then goes out, and 0x03a0b follows
it with 00h-30h and starts a new chain with 31h for 0x03a0c.

``fix_cache_reselect_id``, ``fix_cache_reselect_feat`` and
``fix_cache_reselect_param`` (seeds 913 to 915) post a READ_ID, GET_FEAT or
PARAM_PAGE of LUN 1 at eight points across one page time of a six-read chain
on LUN 0. They check on the die trace that the command arrives only after
LUN 0's last 31h has been followed by 3Fh and a data output, and before the
command of the chain's last read. The die model also refuses 90h, ECh, EEh
and EFh while a LUN of the target has RDY or ARDY clear, and reports it as
``busy_lun``.

Read DQ training
----------------

A sampling tap outside a DQ bit's window returns that bit wrong in NV-DDR3
mode, and status bytes are read through the same taps. With the reset value
of ``CH_DLY_TAP`` most bits of the die models sit outside their window, so
every status poll after the mode switch reads garbage and no LUN operation
ever sees RDY. Firmware therefore runs TRAIN on every channel after
MODE_SWITCH and before any other NV-DDR3 traffic.

TRAIN waits until every other context of the channel is idle, because each
byte captured during the sweep sees the tap under test. It then owns the bus:
the arbiter grants phases only to the training context until the sweep ends,
and a second TRAIN on the channel waits for the first. For each tap value
``t`` from 0 to 15 every DQ bit is driven at ``t``, the pattern 55h, AAh is
read eight bytes long, and ``mnf_seq_train`` marks a bit as passing at ``t``
when it is right in all eight bytes. Each bit keeps the longest run of passing
taps, and the first such run wins a tie. After the last tap a bit with a
window is driven at ``start + (length - 1) / 2`` of its run, which for a
window of 7 to 9 gives 8. A bit without a window takes the value last
written to ``CH_DLY_TAP`` (0 after reset), not its tap from an earlier TRAIN,
and ``CH_TRAIN`` bits 7:0 show the bits that found one.

The sweep runs on the target named by the TRAIN, and ``CH_TRAIN`` keeps a
result for each target. A TRAIN in which all eight bits found a window sets
the target's bit in 15:8 (passed) and clears it in 23:16 (failed), and a TRAIN
that left any bit without a window does the opposite. Both bits are clear for
a target that was never trained. Firmware reruns training with another
TRAIN whenever it chooses, and the new sweep replaces both the taps and the
target's result.

The trained taps stay in force across a channel soft reset. A write that
changes ``CH_DLY_TAP`` hands every bit back to the register, which is how
firmware overrides training. ``CH_DLY_TAP`` reads the taps in force, so
after a TRAIN it shows the trained taps, and after a write it shows the
written value. The TRAIN completion's data carries the same taps.

Status
------

A read, a parameter page and a feature read are ready when RDY (bit 6) is
set. A program, an erase, a Reset and a feature write need RDY and ARDY (bit
5). Between the planes of a group RDY alone is enough. Status polls use Read
Status Enhanced (78h) for LUN operations. Reset, Set Features, Get Features
and the parameter page are target operations, which we poll with Read Status
(70h), and we return to their data output with 00h.

Every operation that waits on the array counts its time from the confirm. A
poll that finds the LUN busy after ``LTIM_TIMEOUT`` cycles ends the operation
with ``TIMEOUT`` and a part whose count is the number of codewords not yet
read out (one for other operations), and sets the LUN's ``lun_failed`` bit.
While the bit is set, every operation except RESET gets ``FAIL`` and a
``LUN_FAILED`` part at once, with no bus activity.
A staged PROGRAM answered this way never reads its four units, so the
LUN sends their base addresses on ``udrop`` before it leaves the report and
takes its next operation. The LUN counts as busy until then, so a channel
reset cannot free the same units again.

Events and parts
----------------

Each accepted operation gets exactly one final ``lev`` event. ``STATUS``
carries the last status byte read for it. ``prt`` parts go out for PROGRAM,
ERASE, RESET, the four feature operations, READ_ID and MODE_SW, all with count
1, and for a READ or PARAM only when it ends without its data (``TIMEOUT``,
``ABORTED`` or ``LUN_FAILED``). A READ that ends normally is completed by the
buffer's parts after decoding. ``cwl`` for a codeword goes out after the
``nwr_ack`` of its last word, in landing order. Its ``NOCRC`` and ``NORCV``
come from the READ's LUN operation, through the phase request and the
landing descriptor.

Codewords of recovery reads (purpose ``RCV``) go out on their own port,
``rcl``, from a four-entry queue, so they never wait behind host codewords
in rr's main queue. Everything else (host,
move and raw) goes out on ``cwl`` from a 16-entry queue. That is one entry
for each of the channel's eight units and each of the eight relocation
codewords, so the host queue can never be full when a codeword lands, and
the bus never stops in a data output because of rr. Note that the buffer
acknowledges last words in write order across both queues, so
``mnf_seq_land`` keeps one bit per written codeword to know which queue an
``nwr_ack`` belongs to.

A landed codeword holds its channel unit until rr takes it, so it must be
taken within the channel unit bound ``U`` under "Wait bounds" in the
specification. ``mnf_wait_chk`` checks this as ``a_wait_cwl`` and
``a_wait_rcl``, from the first cycle the port's valid is high without ready.
The landing checker ``mnf_land_chk`` (in the same file, bound to
``mnf_seq_land``) asserts that a host codeword never finds its queue full
(``a_land_host_room``) and that ``rcl`` carries only recovery codewords.

The only non-final event is ``BUSY``. It goes out once for every program or
erase, when the confirm of its last plane (10h, 15h or D0h) has left the
bus, and goes ahead of any report of the same context. sched starts the
minimum suspend time from it. A resumed operation sends no second one.

Data path
=========

Read bytes come back from the PHY up to four a cycle, lanes filled from 0.
``mnf_if_cap`` matches them against the read bursts the engine has started,
packs them into 32-bit beats and flushes a short last beat, so a status byte
is one beat with the byte in bits 7:0. Codeword beats are descrambled and
queued in a 32-beat capture queue. The engine strobes a read byte only when
the queue, the bytes being packed and the bytes still in the PHY all fit, so
the queue never overflows and ``nwr`` backpressure just slows the strobes
down. In NV-DDR3 mode the die takes an RE_n that stops toggling as the end of
the burst, so a pause after the first strobes of a burst ends it with RE_n
high for ``tRPST`` and the strobes resume after a new ``tRPRE`` preamble. The
die goes on from the column where it stopped. Before the first strobe of a
burst RE_n simply stays low, which lengthens the preamble.

An NV-DDR3 burst of even length ends with RE_n low, so the rise into the
postamble is one more transition, and the die can return one more byte. Bytes
that arrive when no burst expects any are dropped. Because the PHY may return
a byte up to 16 cycles after its strobe, a new read burst starts no sooner
than 24 cycles after the last strobe of the previous one, so a late byte is
never taken for the next burst.

Program data arrives through ``nrd`` into a 16-beat queue. The request for
codeword 0 goes out before the program phase's first cycle, and the request
for each later codeword just after the previous codeword's data item, so a
buffer that serves one request at a time still streams. The engine pauses
WE_n or DQS when the queue runs dry. ``ufree`` is sent for a codeword's unit
when its last byte has gone out, but only for addresses inside the channel's
own unit region (``1152 * CHANNEL`` to ``1152 * CHANNEL + 1151``), because a
move programs from a relocation slot that is not a channel unit.

The scrambler follows the "Scrambler" section of the interface specification.
The capture side reseeds at every codeword boundary of a burst, and the
program side seeds each codeword's data item from its row and index. Status,
feature, ID and parameter page bytes are never scrambled.

Bus timing notes
================

These readings cover points where the interface specification is silent.

* tRHW is counted per target from the rise of its RE_n, because a die sees
  WE_n only while it is selected. A WE_n pulse to another target follows its
  own tCH and tCS.
* In NV-DDR3 mode feature bytes go out one per DQS transition, like page
  data, with the same preamble and postamble. Data input bursts are always a
  multiple of four bytes, so DQS always ends low before the postamble.
* A change of target always goes through CE_n high for tCH and low for tCS,
  and CE_n stays low between the phases of one target.
* The mode change waits for the engine to finish every queued item, so a
  phase is never generated with the timing set of the old mode.
* When program data runs late inside an NV-DDR3 burst, DQS stops low and is
  held low for a whole tWPRE before it toggles again, because the die takes
  the next rise as the start of a new burst.
* tWB is kept per target. Every write cycle to a target starts it again, and
  so does the end of an NV-DDR3 data burst, because a Set Features ends on
  its P4. A 70h or 78h to that target waits for it, so a status poll never
  follows a confirm to the other LUN of the target too early.

Budget of a read
================

A read of a page in NV-DDR3 mode needs 4,608 cycles of data. The bus time
beside the data must stay under 0.9 us (360 cycles). The engine spends one
cycle taking each item from its queue, a command or address cycle lasts tWP
plus tWH, and a change of target costs tCH plus tCS. With the NV-DDR3 reset
values of the timing registers and one poll, the phases of one read take the
cycles below. A change of target (14 cycles) is counted on every phase,
although the status read and the data output usually follow their own command
on the same target and then need only one cycle to select.

========================== ======= ============================================
Step                       Cycles  Note
========================== ======= ============================================
read command               78      select, seven cycles of 9, end
poll command               51      select, four cycles of 9, end
status read                27      select, tRPRE, one beat, tRPST, end
output command             24      select, 00h, end
data output overhead       26      select, tRPRE, tRPST, end
total held by this read    206
tWHR before status         34      free for other targets
tWHR before data           34      free for other targets
tRHW before 00h            34      free for other targets
========================== ======= ============================================

A read therefore holds the bus for 206 cycles beside its data. When no other
target has a phase to fill its gaps, the bus stays idle for another 102
cycles, for 308 in all, which still meets the budget. Each extra poll adds
about 112 cycles (poll command, tWHR, status read), so ``LTIM_TR`` should be
at least the die's tR, and the rising R/B_n of the target starts the poll as
soon as the die is ready. A change column (06h) costs about 70 cycles on the
bus and tCCS beside it, so we use it only for a hole in the codeword mask, a
unit that came late or a first output after the other LUN of the target took
the die. These figures are derived from the sequence.

``make top-one-ddr_read_bus_time:113`` measures the same thing from the die
trace. It reads one page of one LUN five times on an otherwise idle channel
with the NV-DDR3 reset values of the timing registers, and takes for each of
the middle three reads the cycles from the end of the previous read's data to
its 30h, plus the cycles from the die going ready to the end of its data, less
the 4,608 data beats. Each read came to 291 cycles (727.5 ns), of which 54
are before the 30h and 237 after the die is ready, against the 360-cycle
budget. On an idle channel this includes every gap that another target could
fill, so it is an upper bound for a loaded channel.

Bus time of a read under load
=============================

The performance monitor of the testbench (``dv/tb/mnf_tb_perf.svh``) charges
every busy cycle of the bus engine to the phase whose items the engine is
working on, from the phase's grant to its end marker, and sorts the phases by
what they do. The totals over the measured window are divided by the reads
that reached seq in it. A data output is charged less its 1,152 beats per
codeword. Idle engine cycles are charged to nobody, because on a loaded
channel another target fills them. The use-case runs print this table after
the channel breakdown.

Use case 3 at 1:64:64 (seed 331), run with the command line of ``make uc3``
and ``+max_cycles=1050000`` on this revision, gives these figures over its
600,000-cycle window (166 reads):

=================================== ======== ===============
Phases                              ns/read  Phases per read
=================================== ======== ===============
read command (00h-30h)              169.2    0.98
cache commands (31h, 3Fh)           6.1      0.05
polls of the read (78h and status)  214.5    2.92
output command (00h)                51.2     0.96
change column (06h-E0h)             11.9     0.07
data output beside its beats        50.0     1.02
read phases beside the data         503.1
suspend command (61h)               40.5     0.38
polls until suspended               327.3    5.21
resume command (D2h)                41.5     0.36
with suspend and resume             912.4
polls of resumed operations         131.4    2.00
=================================== ======== ===============

The read's own phases take 0.50 us against the 0.9 us budget. The largest
part beside them is the polling of a suspend, about seven polls per suspend,
because the context polls from tWB on at ``LTIM_POLL`` for the die's tSUS
(10 us in the testbench). There is no register for tSUS, so the context
cannot wait it out first.

The die-trace figure that ``test_uc3`` printed for that run counted whole
CE_n-low stretches, which hold idle engine time and the tR of the read. The
test now counts each read's own cycles on the PHY pins instead, as the
scheduler document describes under Bus time on the die pins.

Two changes were in the build of this run. A resumed program was polled at
``LTIM_POLL`` for the whole of its remaining tPROG, and it now waits for the
rest of its array time first (see `Suspend and resume`_), and the run above
shows about three polls per resume. The second change served one LUN's unit
requests in a row until every codeword it was about to read out had a unit.
In ``uc1_short`` (seed 205) it cut the 06h-E0h per 31h from 1.13 to 0.48 and
raised the user throughput of the short window from 7.69 to 9.70 GB/s, with
the 78h per 31h unchanged at 1.54. That run then stopped on the AXI memory
model's limit of 32 outstanding writes (33 at cycle 277,658), because buf
lets up to four bursts share a write ID, so the change is not in the design
until buf keeps to the limit. The full ``make uc1`` was not rerun.

After a global reset
====================

A global reset clears every context, so the sequencer no longer knows what
the dies are doing. A program from before the reset may still be running,
and dies that share the supply with the block come back busy from their
power-on. Until the R/B_n of a target has been seen high, its LUNs get no
phase other than a Reset (FFh), which ONFI allows on a busy target. The
check starts three cycles after the reset, once the synchronizer holds the
pin and no longer its reset value. Every target opens at the latest
``LTIM_TIMEOUT`` cycles after the reset, so a target whose R/B_n never rises
gets its commands anyway and they end in ``TIMEOUT``. Note that R/B_n shows
the LUNs, not the array, so a cache program still in the array after the
reset is not waited for, and firmware should send a Reset first.

For example, ``chan_global_reset_ddr`` power cycles the dies with the block
and doorbells three reads of channel 7 in the first cycle after the reset.
The die model holds each target busy for 2,000 cycles after its power-up,
and the reads wait for R/B_n. A channel soft reset does not use this hold,
because its own FFh and polls leave every target ready.

Channel soft reset
==================

While ``ch_reset_req`` is high no LUN operation is accepted. The sequencer
stops granting phases, lets the engine finish every queued item and the
landing queue drain, and then aborts every operation in its contexts and
queues, each with ``ABORTED`` and a part that counts the codewords not yet
read out (one for other operations). A codeword whose data output had already
started lands and gets its ``cwl``. The contexts of LUN 0 of every target
then send FFh and poll until ready, and every ``lun_failed`` bit is cleared.

ONFI 4 keeps a die that is in NV-DDR3 in NV-DDR3 across FFh (only NV-DDR and
NV-DDR2 fall back to SDR), so the FFh and its polls go out with the timing
set of the channel's current mode. From NV-DDR3 the context of LUN 0 then
runs the MODE_SW sequence with P1 to P4 of zero (SDR, timing mode 0) to
targets 0 to 7, waits tWB and ``LTIM_TITC``, and changes the channel to the
SDR set. Every LUN that still owes a read offset restore then gets it (see
`Read offset after a cut-short recovery read`_), and ``ch_reset_done`` goes
high once those have ended and stays high until the request drops. Firmware
brings the channel back with MODE_SWITCH and TRAIN. The trained taps are
still in force, so the TRAIN only confirms them.

A reset that comes after the first Set Features of a MODE_SWITCH has gone
out lets the mode switch finish. Aborting it would leave the targets it had
switched in NV-DDR3 while the channel is still in SDR, and the FFh would
reach them in the wrong mode. During the drain only the context of the mode
switch gets phases. It completes with ``DONE``, the channel is then in
NV-DDR3, and the reset goes on from there as above. A MODE_SWITCH that has
sent nothing yet is aborted like any other operation.
``make top-one-chan_reset_mode_switch:241`` resets a channel after one of
the eight Set Features and checks that every target ends in SDR and that
the channel comes back to NV-DDR3 and carries traffic.

Read offset after a cut-short recovery read
-------------------------------------------

An offset read of recovery moves the LUN's read level with LUN Set Features
and puts ``FDEF`` back with a second one before its final event. The die
keeps feature values across FFh, so a channel reset or a timeout between the
two would leave every later read of that LUN at the wrong level. We
therefore mark the LUN in its context when the grant of the offset Set
Features goes out, and keep that operation's ``FADDR`` and ``FDEF`` beside
the mark. The mark clears only when a restore with those values has been
polled ready (RDY and ARDY).

A marked context runs the restore as an internal step before it takes
anything else from its queue: D5h, the LUN address, ``FADDR``, P1 to P4 from
the kept ``FDEF``, tWB, ``LTIM_TFEAT`` and 78h polls. It sends no event and
no part. In a channel reset the restore has its own step after the FFh and,
from NV-DDR3, after the return to SDR, so it goes out in SDR. A LUN left
failed by a ``TIMEOUT`` keeps its mark until a RESET of either LUN of its
target or a channel reset clears the failed bit, and gets the restore then.
A restore that times out leaves the mark set and the LUN failed, so the
next Reset brings it round again. A channel reset that meets a running
restore aborts it like any other step, and the reset's own restore step
sends it again.

For example, ``rstoff_ladder_reset`` (seed 1300) reads one weak codeword of
target 5, LUN 1 on channel 3 and resets the channel at cycle 10,000, 1,513
cycles after the Set Features of ladder level 0 (P1 of +8). The die sees the
FFh at 10,197, the restore after the switch to SDR at 13,831 and the next
page read of the LUN at 18,624. After MODE_SWITCH and TRAIN, four clean pages
of the LUN read back with the ITER that the model gives at the default
offset. Before this step the LUN stayed at +8, where a clean page has about
eight times its errors. ``a_offset_restore_first`` in ``mnf_seq_chk`` checks
every channel in every test. Once an offset read of a LUN has had its final
event with the offset still set, the LUN may get only the FFh, 70h polls and
status reads, the mode Set Features and the restore, until the restore goes
out. The checker takes ``FADDR`` and ``FDEF`` from the operations that sched
hands over.

A global reset clears every mark with the rest of the context. The testbench
power cycles the dies with the block, and they come back at their default
features. Dies that keep their supply across a global reset would keep any
offset that was set when it came, so firmware must power cycle them or send
LUN_SET_FEAT of ``RR_FEAT_ADDR`` with ``RR_DEFAULT`` to every LUN before
the first read.

One case is left open. A marked LUN with a cache program page in the array
waits for the page to end before its restore, and a PROGRAM that reaches the
head meanwhile goes first. It takes a ``TIMEOUT`` of an offset read during
the page's suspend and a Reset of the other LUN before the page ends, and no
test reaches it.

Not built
=========

* Per-target interface modes. Every target of a channel is in the channel's
  mode, which holds because FFh changes no mode in NV-DDR3 and only
  MODE_SW and the channel reset change it, always on every target.
