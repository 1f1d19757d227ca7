=============================
Scheduler unit testbench
=============================

``tb_sched`` puts ``mnf_sched`` between three small models of its
neighbours and checks every transfer on its ports against a reference model
of the scheduler rules. The models and the checks were written from the
interface document (command token, LUN operation, LUN event, staging, unit
ports, ordering and shared resources), the scheduler rules of the
specification and the unit's own description, without reading the RTL. The
bound checker ``mnf_sched_chk`` runs in the same simulation, so its
assertions fire in every test too.

Files
=============

================================ ===============================================
File                             Content
================================ ===============================================
``dv/unit/sched/tb_sched.sv``    clock, reset, token driver, seq and buf
                                 models, reference model, checks and tests
``dv/unit/sched/sched.f``        file list, paths from the repository root
``dv/checkers/mnf_sched_chk.sv`` bound assertions (shared with the top level)
================================ ===============================================

``make test-units`` builds and runs the testbench (target
``unit-tb_sched``) with Verilator ``--x-initial unique --x-assign unique
--assert`` and ``+verilator+rand+reset+2 +verilator+seed+1``. ``+only=NAME``
runs one test (``s1``, ``g2``, ``rand1`` and so on, as listed in the initial
block) and ``+verbose`` prints every token, LUN operation, staging job and
event. The testbench prints ``N passed, N failed`` after the last test and
then stops through ``$fatal`` if any test failed. The whole run takes about
20 seconds of wall time.

Neighbour models
================

Inputs change on the falling clock edge and handshakes are sampled on the
rising edge, so the test tasks never race with the drivers.

The token driver plays ``mnf_q``. Tests queue tokens, and the driver offers
them in order with a per-test probability of a gap, holding each one until
``tok_ready``. Tags are drawn from the ones the model shows free.

The seq model answers each LUN operation with an optional ``ACCEPTED`` and
``BUSY`` and then one final event after a latency drawn per operation class.
The final event is ``DONE``, or with a small probability ``FAIL`` or
``TIMEOUT``. Events of a channel are offered in order of their due time, one
at a time, and are held until ``lev_ready``. A SUSPEND takes the running
write's final event out of the queue and answers ``SUSPENDED``. A RESUME
answers ``RESUMED`` and puts the final event back with the time it had left.
While ``ch_reset_req`` is high the model takes no LUN operation of that
channel, and when the request rises it turns every final event it still owes
into ``ABORTED`` and answers every pending SUSPEND and RESUME, as the
interface document asks of seq.

The buf model takes staging jobs with a random ``stg_ready``, and answers
each with ``std`` after a random latency, with random codeword addresses and
``ERR`` either at random or for a tag that the test names.

Reference model
===============

The model keeps every command by tag with its fetch order, and every LUN
with its operations in seq, its open multi-plane group, its staging job,
its staged programs that wait for seq, its program group in formation and
its suspend state. A command leaves the model at its final event, or at a
``std`` with ``ERR``. The time of a final event is the cycle in which the
design takes it, which is the earliest moment the design can know about it,
so every "after the final event" check is strict.

================================ ==============================================
Rule                             Check
================================ ==============================================
exactly once                     every LUN operation names a live command in
                                 the right state and LUN, never twice, and at
                                 the end of each test no command is left
fields                           the operation code follows the unit's command
                                 table, with the token's row, ``CWMASK``,
                                 ``FADDR`` and ``FDATA``, ``PURPOSE``,
                                 ``LEVEL`` and ``CACHE`` 0, and for a program
                                 ``STAGED`` and the ``CW0`` to ``CW3`` of its
                                 ``std``. A staging job carries the tag,
                                 channel, source, ``XEN``, ``XCTX`` and
                                 ``NOCRC`` of its token
one operation per LUN            a new operation only when the LUN has none in
                                 seq, except the next member of an open group
                                 and a read while suspended
staging                          a program is staged only for a LUN with
                                 nothing in seq, no staging job, no staged
                                 program waiting and no suspend, or as the
                                 next member of its own program group after
                                 the previous ``std`` is back
list order                       reads, writes (programs and erases) and other
                                 commands of a LUN are issued in fetch order
                                 within their list. The one exception is a
                                 read that passes an older read held after
                                 it was fetched, because the read list moves
                                 a held head to its tail. The check takes the
                                 older read as held while a write of its
                                 block and an earlier write are pending, or
                                 an earlier write without a hazard entry, and
                                 counts the passes
read holds                       a read goes only after the final event of
                                 every earlier program of its row and earlier
                                 erase of its block on its LUN
ninth block                      a read fails if the earlier uncompleted writes
                                 of its LUN span more than eight blocks,
                                 because one of them then has no hazard entry
write order                      a program or erase goes only after every
                                 earlier write of its block has completed
groups                           ``LAST`` is clear only with ``MULTI_PLANE``.
                                 The members of a group are of one class and
                                 have the same row bits 19:10 (and page,
                                 except erases), different planes and at most
                                 four members. A program goes with ``LAST``
                                 clear only after the next member was staged,
                                 and only one LUN of a channel continues a
                                 program group at a time
other LUN of a group             a program group starts only when the other
                                 LUN of its target has no staging job,
                                 staged program, open group, suspend or
                                 read or other command in seq, and that LUN
                                 gets no operation from the first member's
                                 staging job to the last member's LUN
                                 operation. A read of it is not counted as
                                 passed over meanwhile
reads first                      a write or other command must not go while a
                                 read of its LUN waits that the design must see
                                 as issuable (below)
fairness                         such a read is passed over by at most 40
                                 dispatches of other LUNs of its channel
barrier                          a MODE_SW or SET_FEAT goes only when every LUN
                                 in its scope is idle, one per channel, and no
                                 operation of its scope goes until its final
                                 event
suspend                          a SUSPEND needs ``SUSPEND_EN``, names the
                                 running write, comes no earlier than
                                 ``SUSP_MIN_TIME`` cycles after the write's
                                 LUN operation, at most
                                 ``SUSP_MAX_COUNT`` times per write and never
                                 with staged data. The LUN then takes at most
                                 ``SUSP_READS`` plain reads, one at a time,
                                 and a RESUME only after ``SUSPENDED`` with no
                                 read in flight
channel reset                    ``ch_reset_done`` within 4,000 cycles, held
                                 while requested, never without a request and
                                 never with a staging job of the channel at
                                 buf, and no staging job of the channel after
                                 it. Once it is done no command of the channel
                                 fetched before the request is still queued,
                                 unless its LUN operation is already in
                                 sched's output queue (probed at
                                 ``lop_push``, because the ports do not show
                                 that queue)
progress                         every command is dispatched within 60,000
                                 cycles of its fetch and every test drains
                                 within its limit. A cycle watchdog fails a
                                 test in which no transfer happens for 20,000
                                 cycles
unit reset                       no port ready or valid while ``rst_n`` is low
                                 (from the second reset cycle on), and a token
                                 offered in the first cycle after reset is
                                 taken and dispatched
================================ ==============================================

A read counts as issuable for the reads-first and fairness checks only when
the design cannot have a reason to hold it. It must be the oldest queued read
of its LUN, fetched at least 32 cycles before its LUN became free, with no
uncompleted write of its block on the LUN (the whole-block bit and the page
range are conservative), no write of its block completed in the last 32
cycles, no channel reset since its fetch, and no write of the LUN that may be
without a hazard entry. A write is taken as possibly without an entry when,
at its fetch, the LUN's uncompleted writes (with those completed in the last
32 cycles) span eight blocks or more, or an earlier such write is still
queued. Writes that have waited ``AGING_LIMIT`` minus 256 cycles are exempt
from the reads-first check, and so are barriers. Both checks are off while ``SUSPEND_EN`` is set. The
32-cycle margin covers the pipeline and the claim event and makes the checks
weaker, never stricter, than the rules.

Readings of the specification
=============================

These points are not settled word for word by the documents. The model
takes the reading below.

* The ordering table asks a read to wait for an earlier program of the same
  page. The model compares the whole row on the read's LUN, so the plane bits
  count, and a program of another LUN never holds a read.
* The ninth-block rule of the specification holds reads fetched after a
  write without an entry. The unit description holds every read of the LUN.
  The model fails a read only in the first case, and test N1 checks that a
  read is not held by writes fetched after it, because reads go first and a
  read's wait must stay bounded.
* A program or erase, aged or not, goes ahead of a queued read of its LUN,
  fetched before it, only while a write fetched before that read is pending
  or finished less than 32 cycles ago. This is checked at every staging job
  and erase, so the random tests check the read-hold rule and the aging rule
  too.
* "The program goes" in A1 and A2 means its staging job. The bound is
  ``AGING_LIMIT`` plus the read then running plus 32 cycles. Because A1 as
  written sends the program to an idle LUN, where it goes at once, A1 is also
  run with a read in front of the program.
* For a PROG_PARITY staging job the model checks ``SRC`` XOR, ``NOCRC`` set
  and ``XCTX``, and leaves ``XEN`` alone, which the documents do not fix.
* A SUSPEND whose write finished less than 32 cycles before it was taken is
  accepted, which is the race of counterexample P2.

Tests
=====

The seq model finishes reads in 30 cycles, programs in 300 and erases in 500,
and buf answers after 20 cycles, unless a test says otherwise. Every test
starts with eight cycles of reset from the state the previous test left.

============================== ================================================
Test                           Stimulus
============================== ================================================
s1 to s8, n1, g1 to g7, a1,    the directed tests of the unit description, as
r1, r2, u1 to u5, a2, b1       listed there, and a1 also as
                               ``a1_aging_busy_lun``
p3                             sched's side of counterexample P3, with the
                               SUSPEND held in seq until a channel reset
                               answers ``ABORTED`` and ``SUSPENDED``, after
                               which a RESUME and four reads must follow
rand1, rand5                   6,000 random reads, program groups, erases and
                               other commands on four LUNs per channel, seeds
                               71 and 75
rand2                          2,000 commands with MODE_SWITCH and SET_FEAT
rand3, rand4                   2,000 commands with suspend on,
                               ``SUSP_MIN_TIME`` 300 and 512
r5                             four reads fill channel 0's LUN operation
                               queue while seq takes nothing, then channel 0
                               is reset while a lone program of LUN 8 stages
                               (400 cycles), and a program of channel 1 is
                               staged behind it
r6, r7                         the same with the second member of a program
                               group on LUN 9 staging at the reset, good (r6)
                               or failing (r7)
random_resets                  traffic with two channel resets, then a unit
                               reset in mid-traffic followed by a token in the
                               first cycle after it, then more traffic
reset_ports_quiet              the port check over every reset of the run
run_watchdog                   reported only when the whole run passes
                               2,000,000 cycles, which then stops
============================== ================================================

Random traffic writes the pages of each block in order and erases a block
before its pages run out, so no page is programmed twice. Back-pressure is
random on every port: ``tok_valid`` 70 %, ``lop_ready`` 70 %, ``lev_valid``
60 %, ``stg_ready`` 60 % and ``std_valid`` 70 % of the cycles. Latencies are
20 to 90 cycles for reads, 150 to 600 for programs, 300 to 900 for erases
and 8 to 60 for staging, with 4 % ``std`` errors, 2 % ``FAIL`` and 1 %
``TIMEOUT``.

The counterexamples P1, P2, P4 and P5 need the die model or cache reads and
are top-level tests. Cache read and cache program are not built, so nothing
here checks them.

Results
=======

Measured with the ``make unit-tb_sched`` build, Verilator 5.052, seed 1. All
41 tests pass, including ``g7_read_group``, ``s8_aged_write_behind_read``,
``reset_ports_quiet`` and the channel reset cases ``r1_channel_reset`` to
``r7_reset_std_error_held_member``. r3 and r4 drop XOR members and parity
pages at a reset, and replay the held reads of the top-level test
``reset_queued`` with the top's scheduler settings.

r5 to r7 expect the staged member (or both members in r6, with ``LAST`` 0
then 1) to reach seq only after the reset ends, and the channel 1 program
to reach seq while the reset still runs. On the design in which a ``std``
of a channel in reset waited for room in the channel's queue, all three
stop at the bound checker's ``a_reset_std_taken``.

S6 and S7 fail on the design before the pending-write condition of the read
hold (the read goes about 330 cycles after the later program is staged), and
u3 fails on the design that counted ``SUSP_MIN_TIME`` in 256-cycle units.
With the new rule check, rand1 also fails on that earlier design with three
writes that went ahead of a read with no earlier write pending. g7 failed on
the design in which a read group member needed an empty LUN, so the second
member closed the group.

Not checked
-----------

The fairness check arms rarely in the random tests (tens of times per run),
because reads are mostly taken before the 32-cycle margin has passed. The
suspend conditions that need the design's view of time (a read that could go
at once, no aged write) are checked only in u1 to u5 and a2. The wait bound
of the unit description is not measured here.

The mutant rows of sched (M12 to M15) were run with ``scripts/mutants.py run
--only``, and all four are killed by this testbench. M14 (the other list's
last-entry compare inverted) first ran past the script's 600-second
wall-clock limit, because after the fault every later test ran to its own
drain limit. The testbench now ends the run with ``FAIL run_watchdog`` once
it passes 2,000,000 cycles (a full run takes about 500,000), which kills it.
