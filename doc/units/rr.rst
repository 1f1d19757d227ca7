==================================
Read recovery and codeword jobs
==================================

``mnf_rr`` turns every landed codeword into a decode job and every decode
result into a DMA-out job. It is the only unit that talks to both
bit-flipping decoders, so it also balances the load between them. At full
read rate a codeword lands every 144 cycles and each decoder needs about 160
cycles for one, so both decoders are busy most of the time and the unit keeps
a queue and several jobs in flight.

A codeword that fails its first decode gives its channel unit back at once
and, with recovery on, is recovered by the retry ladder, the soft read and
the rebuild (see `Recovery`_ and `Rebuild`_). The member walk of the
rebuild also regenerates a stripe's parity (see `Parity regeneration`_).

Ports
=====

============================ ===== ========= ======================================
Port                         Width Direction Meaning
============================ ===== ========= ======================================
``cwl_valid/ready``          8     in/out    codeword landed, one per channel
``cwl_data``                 8x65  in        ``MNF_CWL_`` fields
``rcl_valid/ready``          8     in/out    recovery codeword landed, one per channel
``rcl_data``                 8x65  in        ``MNF_CWL_`` fields
``dj0_*``, ``dj1_*``         24    out       decode job to BF0 and BF1
``dr0_*``, ``dr1_*``         48    in        decode result from BF0 and BF1
``dmo_*``                    48    out       DMA-out job to buf
``prt_*``                    96    out       completion part to q
``rr_req_*``, ``rr_rsp_*``   256   out/in    buffer port of the rebuild
``rlk_*``, ``rlr_*``         512   out/in    descriptor lookup in q's command
                                             table, for the rebuild
``rcv_*``                    128   out       recovery read to sched
``msj_*``                    24    out       decode job to mnf_ms
``msr_*``                    48    in        decode result from mnf_ms
``slot_free_*``              14    in        recovery codeword sent, from buf
``mvd_*``                    2     out       relocation slot decoded, to sched
``mvx_*``                    19    in        failed move dropped, from sched
``cfg_ctrl``                 32    in        unused for now
``cfg_rr``                   672   in        ``RR_*`` registers
``ch_reset_req``             8     in        channel soft reset request
``ch_reset_done``            8     out       this unit's share of the reset is done
============================ ===== ========= ======================================

Modules
=======

=============== ==============================================================
Module          Contents
=============== ==============================================================
``mnf_rr``      landing queues, decoder slots, job contexts, result stage and
                channel job counts
``mnf_rr_out``  DMA-out and part FIFOs, relocation slot counters and ``mvd``
``mnf_rr_rcv``  recovery unit, which only connects the three modules below
``mnf_rr_pend`` pending table, spill FIFO and the waiting REGEN_PARITY
``mnf_rr_ctx``  the four recovery contexts, soft region and min-sum grants,
                recovery reads and lost reads
``mnf_rr_walk`` rebuild region, stripe lookup, member hand-out, end of the walk
``mnf_rr_rbld`` accumulate, copy and check passes on the ``rr`` buffer port
=============== ==============================================================

Job flow
========

The eight ``cwl`` ports are served round-robin, one codeword per cycle, into
a 16-entry queue that keeps arrival order. Recovery reads (purpose ``RCV``)
land on the eight ``rcl`` ports instead, which have their own round-robin
into a separate four-entry recovery queue. The two intakes can each take a
codeword in the same cycle, and a full main queue never blocks ``rcl``. The
unit records the channel with each entry, and its per-channel job count for
the soft reset counts arrivals on both.

Each decoder has a one-job slot in front of it. When a decode ID is free and
a slot is empty, the head of the recovery queue moves into a slot, or else
the head of the main queue if it is an ordinary codeword. Host codewords do
not wait for recovery, because a first-pass failure always finds room in the
pending table or its spill FIFO (see `Recovery`_), so a decode result never
waits either. If both slots are empty it goes to the decoder with fewer jobs
assigned (in its slot, inside the decoder or waiting on ``dr``), and ties
alternate. A slot offers its job on ``dj`` until the decoder takes it, so a
decoder always finds its next job waiting. The job carries the codeword
address, ``CRC = !NOCRC`` and the decode ID.

The decode ID indexes a table of 16 job contexts (tag, address, codeword
index and channel). A context is taken when a job enters a slot and freed when
its result has been handled, so at most 16 codewords are between the queue and
the DMA-out job.

A decoder result is first taken into a one-entry register at the unit's
edge, and ``dr0_ready`` and ``dr1_ready`` are low while it is full. The
decoders' valid arrives late in the cycle, and this keeps it out of the
result arbitration. A result waits there one cycle at least.

Results from the two decoders and raw transfers at the head of the queue
compete for one result stage, round-robin, and one is granted per cycle. The
granted result is registered in the stage and handled in the next cycle.
There its decode ID reads the job context, and the outcome goes to the
output FIFOs, the relocation slot counters and the recovery unit. We keep
the grant and the context read in separate cycles because together with the
output registers they made the slowest path of the unit. The decode ID is
freed at the grant. A new job can take it in the next cycle, but writes the
context only at the end of that cycle, after the stage has read it.

A grant needs room for itself in both output FIFOs (four entries each) after
whatever the stage and the dropped-move queue push in the same cycle. Only
registers are looked at, not ``dmo_ready`` or ``prt_ready``. A FIFO with
three entries therefore takes a grant only when the stage is empty, and for
the part FIFO also no dropped move is waiting.

A lost read and a rebuild outcome are not granted while the stage holds a
decode or min-sum result. Their handshakes reach the recovery unit at the
grant, but the stage's step or failure reaches it one cycle later, and the
recovery unit must see at most one of them in a cycle. For example, a
decode result granted in cycle 10 is handled in cycle 11, and a lost read
waiting since cycle 10 is granted in cycle 12 at the earliest and handled in
cycle 13.

Results from the min-sum decoder join the same stage as a fourth requester.

=================================== =========================================
Case                                Output
=================================== =========================================
``PASS`` set                        ``dmo`` with tag, address, codeword index
                                    and ``ITER``
``PASS`` clear, recovery off        ``dmo`` with ``DROP`` and ``UNC``, and a
                                    part with status ``UNCORR``, ``COUNT`` 1,
                                    the codeword's bit in ``UNC`` and ``ITER``
``PASS`` clear, recovery on         ``dmo`` with ``DROP`` only, which frees the
                                    unit, and a pending recovery entry
recovery step passes                ``dmo`` from the recovery slot (or soft
                                    read 0) with the highest ``ITER`` seen
last recovery step fails            the ``UNCORR`` part above with the
                                    highest ``ITER`` seen, no ``dmo``
rebuild passes its CRC check        ``dmo`` from the rebuild accumulator with
                                    the highest ``ITER`` seen
stripe member decoded               nothing, the member goes into the
                                    accumulator
soft read landed                    nothing, the context counts it
raw transfer (``RAW`` set)          ``dmo`` with ``RAW`` and ``LEN``, no decode
=================================== =========================================

Recovery is on when ``RR_CTRL.RETRY`` is set with a nonzero ``RR_LEVELS``, or
``RR_CTRL.SOFT`` or ``RR_CTRL.REBUILD`` is set. A codeword whose ``cwl`` has ``NORCV`` set (a READ
with the descriptor flag ``NO_RCV``) is handled as with recovery off, so a
first-pass failure ends it uncorrectable. The job context keeps the flag
until the result comes back.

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
rises one cycle after its count is zero, the result stage is empty and both
output FIFOs are empty. The
FIFOs do not record the channel, so a reset also waits for other channels'
outputs to drain, which takes a few cycles.

Reset
=====

While ``rst_n`` is low every ready and valid output of the unit is low, and
the queue, the slots and the job contexts are emptied, so every job held by
the unit is lost. The unit accepts a ``cwl`` or ``rcl`` in the first cycle after reset.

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

Recovery
========

Recovery lives in ``mnf_rr_rcv`` and its modules. A first-pass failure
enters a pending table of 16 entries with its tag, LUN, row, codeword index,
iteration count and ``NOCRC``. An entry moves into one of four contexts when one is free and
no other context works on the same LUN, and entries behind a blocked one may
go first, so a LUN that is busy with recovery holds up no other LUN. Context
``c`` owns the recovery slot at ``MNF_REG_RCV_BASE + 144c``.

A failure that finds the table full, or finds older failures still in the
spill, is written to a spill FIFO of 2,048 records in RAM. That is one record
for each codeword of the 512 tags, so the spill can never be full
(``a_spill_room`` of ``mnf_rr_rcv_chk`` checks it). The head of the spill
moves into the table as soon as an entry is free, at most one record every
three cycles, so failures reach the table in the order they happened. Host
codewords are never held back for room in the table. If they were, landed
codewords would keep their channel units while recovery runs, and a recovery
read of a LUN whose program waits for those units could never go out.

A codeword read with ``NO_CRC`` keeps the flag through its recovery. Its
ladder decodes and its min-sum decode run without the CRC check, like its
first decode, because recovery reads themselves carry no ``NOCRC``. Stripe
members of its rebuild are decoded with their own CRC check (off only for
the parity page), and the rebuilt codeword must still pass the CRC check at
the end.

A context runs these steps, each one started when the previous one has
ended:

1. Retry ladder. For each level ``n`` from 0 to ``RR_LEVELS - 1`` the context
   sends one ``rcv`` with ``LEVEL`` ``n + 1``, ``FDATA`` from ``RR_LEVELn`` and
   its slot as ``ADDR``. seq sets the offset, reads the codeword into the slot
   and restores ``RR_DEFAULT``. The codeword comes back on ``rcl`` with
   purpose ``RCV``, is matched to its context by LUN, and is decoded by BF
   like any other job. A recovery read that matches no context is dropped,
   which the bound checker flags. The first pass ends the recovery.
2. Soft read, with ``RR_CTRL.SOFT`` set. The context waits for one of the
   two soft staging regions (see `Soft regions`_) and sends three ``rcv``
   with ``LEVEL`` 15, ``FDATA`` from ``RR_SOFTn`` and ``ADDR`` soft read ``n``
   of its region. The landed reads are only counted. After the third the
   context waits for ``mnf_ms`` and hands it the region's base. The decoder
   combines the reads through the LLR table itself and writes the corrected
   information over read 0.

3. Rebuild, with ``RR_CTRL.REBUILD`` set. See `Rebuild`_.

A step that passes sends ``dmo`` from the slot, and the context stays busy
until buf pulses ``slot_free`` for that address, so the slot is not read
again before the host has its data. A soft region is released the same way,
or at once when the min-sum decode fails. When the last step fails the
context sends the ``UNCORR`` part and is free again.

Example: with ``RR_LEVELS`` 2 and ``SOFT`` set, a codeword that fails
everything costs its first decode, two ladder reads with their BF decodes,
three soft reads and one min-sum decode. That is five recovery LUN
operations, each holding the LUN for two LUN Set Features and a page read.

Soft regions
============

The buffer has two soft staging regions of three reads each, region 0 at
``MNF_REG_SOFT_BASE`` (15,168) and region 1 at ``MNF_REG_SOFT1_BASE``
(15,600). ``mnf_ms`` decodes one job at a time and is held only from its
job to its result, apart from the regions. While one context's codeword is
being decoded in its region, another context can land its three soft reads
in the other region.

A context in ``C_SOFT_WAIT`` without a region asks for one only when no
other context has a read in flight on its LUN, so its first soft read can go
to sched at once. Free regions are granted one per cycle, region 0 first,
and waiting contexts are served round-robin. When the third soft read has
landed the context stays in ``C_SOFT_WAIT`` with its region, now waiting for
the decoder, and the lower context wins if both holders wait. A context
gives its region back when its codeword has gone to the host
(``slot_free`` for the region's base), at once when the min-sum decode
fails, when a recovery read is lost, or after a move's copy into its
relocation slot.

Every wait is bounded:

==================== =========================================================
Wait                 Bound
==================== =========================================================
decoder              one decode of the other region's holder, because the
                     context that has just had its result is not waiting
region               three holds of other contexts, by the round-robin over
                     four contexts
hold of a region     three recovery reads, one decoder wait, one decode of at
                     most ``MS_MAX_ITER`` iterations, and then the host
                     transfer of a passing codeword, or for a move the
                     accumulator wait and a 132-word copy
accumulator          one pass of each other context and one check pass,
                     about 400 cycles each
==================== =========================================================

A hold is made of steps that the specification bounds (recovery read,
min-sum decode job and DMA-out job in its Wait bounds), so none of these
waits lasts until host traffic ends. A context that holds a soft region
never waits for the rebuild region (see `Region order`_), so a hold does
not include a rebuild.

For example, ``random_mix`` (seed 204) reads erased pages on purpose with a
zero LLR table, so each of its 97 failing codewords takes a full soft step.
We measured the steps of ``make top-one-random_mix:204`` on the revision with
one region, through a temporary probe in a copy of ``mnf_rr_rcv``:

============================== ================== ====================
Part of a soft step            Host traffic on    LUNs idle
============================== ================== ====================
wait for the region            23,900             14,400
read 0, ``rcv`` to landing     8,500              4,070
read 1                         7,400              4,700
read 2                         5,500              4,700
wait for the decoder           1                  1
min-sum decode                 990                970
============================== ================== ====================

The figures are average cycles over the 11 steps that ended before cycle
300,000 and the 41 that ended between cycles 300,000 and 900,000, where the
run was stopped with 54 of the 97 steps done. The decoder stops after one iteration, because a zero table makes
every bit a weak 0, and the CRC check then fails. The reads are 93 % of a
step with the LUNs idle, so the decoder was idle most of the time and a
second region nearly halves the time per codeword. The probe also showed
that with lowest-first grants only contexts 0 and 1 ever took the region,
while contexts 2 and 3 kept their codewords waiting from before cycle 100,000 to
the end of the run. The
round-robin grant now bounds that wait.

With two regions, ``make top-one-rr_soft_parallel:412`` recovers 30
codewords of eight LUNs in 246,303 cycles. Both regions are held for
237,985 of those cycles, and the decoder works during 61,398 of them.
``make top-one-random_mix:204`` passes in 963,023 cycles with 111 first-pass
failures, and between cycles 400,000 and 800,000, after host traffic, it
gives one min-sum result every 7,400 cycles against 14,400 with one region.
That run was made on the revision just before the soft read index was
cleared at the region grant instead of at the decoder grant, which changes
only the first soft step of each context.

Rebuild
=======

A stripe is the page at one row address and LUN select on each of a set of
dies, at most 32 of the 64 dies (``channel * 8 + target``) at that LUN
select. Firmware names the stripe in the
READ descriptor itself, because it already keeps the stripe layout and the
block keeps nothing once a stripe's context is released. A READ with the XOR
flag carries the dies of its stripe as a mask in dwords 4 and 5 and the
parity page's channel and target in dword 3 (see the descriptor in the
interface). The read's own die may be in the mask and is skipped.

A context whose last soft or ladder step fails waits for the rebuild region
(accumulator at ``MNF_REG_RBLD_BASE``), which one context holds at a time.
The holder (the owner) looks its tag up in q's command table on ``rlk``.
Without the XOR flag, or with no other die in the mask, the rebuild ends at
once and the codeword is uncorrectable as before. Otherwise the owner hands
out the dies of the mask, lowest first, one per cycle, to member readers.
The owner is a member reader itself whenever it has no read of its own in
flight. Any other context that is idle, and that no pending codeword or
regeneration takes in that cycle, joins the walk as a helper for one member
and goes back to idle afterwards. So up to four members are read at once,
each into the recovery slot of its own reader, and because the members lie
on different dies their reads overlap in sched and seq.

Each reader handles its member like this:

1. It sends one ``rcv`` for the member with the owner's tag and row,
   ``LEVEL`` 1 and ``FDATA`` from ``RR_DEFAULT``, so seq lands the codeword
   in the reader's slot without a channel unit, and the offset is left as it
   was.
2. The member is decoded by BF like a ladder step, with CRC checking off
   for the parity page, whose CRC slots hold the XOR of its members' CRCs.
   A member that fails is recovered on its own die as in `Recovery`_. It
   walks the ladder into the same slot and then, with ``RR_CTRL.SOFT`` set,
   takes a soft region for three soft reads and a min-sum decode. A member
   is never rebuilt itself.
3. Once decoded, the member waits for ``mnf_rr_rbld``, which XORs the 132
   corrected information words of the slot into the accumulator (the first
   member to arrive is copied). XOR does not depend on the order, so
   members are taken as they come, lowest waiting context first, one pass
   at a time. The copies of moves (see `Moves`_) share this queue. A member saved by the soft read is taken from read 0 of its
   soft region, and the region is given back when the pass ends. Each word
   takes a read of the member, a read of the accumulator and a write, about
   three cycles on the ``rr`` port, so a pass of about 400 cycles is short
   next to a page read.

The first member that fails every step, or whose read ends without landing,
fails the walk. No further die is handed out, readers that are waiting to
send a read or to accumulate stop at once, and readers with a read or a
decode under way stop when it ends. The walk ends when the mask is empty (or
the walk has failed), every helper is back and the owner has no read in
flight.

After the last member a check pass reads the accumulator and compares the
eight sector CRCs with the slots it carries. It starts when no pass is
running and goes ahead of any copy that is waiting. If they all match, the owner
sends ``dmo`` from the accumulator and holds the region until ``slot_free``
for it. If not, or if a member failed every step, it sends the ``UNCORR``
part. The iteration count of a rebuilt codeword is the highest of its own
decodes. Member decodes do not count. The result request is formed from a
one-hot copy of the owner's context index, because decoding the index was the
slowest path of the unit, and ``formal/rr_onehot.sby`` proves that both forms
of the request agree in every cycle.

sched holds one recovery read per LUN, and its six recovery entries cover
the four contexts and the two relocation slots, so member reads of
different dies need no change there. A member read waits while another
context has a read in flight on the same LUN, and the other contexts wait
for the member read the same way. A helper does not hold its member's LUN
against the pending table, because it only reads that die.

Every recovery read is held by the read-after-program rule. When it reaches
sched's recovery entries, it takes the hold marks of its LUN at the next
event of that LUN (``rcv_take_marks`` in ``mnf_sched_pipe``) and then waits,
like a host read fetched at that point, for every program of its page and
every erase of its block fetched before it (``lun_rcv_held``). Ladder, soft,
member and regeneration reads are all recovery reads. A parity page that is
still programming, or whose PROG_PARITY is still queued, is therefore read
only after its program has completed. Note that a recovery step can return
the data of a program fetched after the host read that failed, which the
ordering rules of the interface allow.

A member read that ends in seq without landing its codeword fails the walk
as above. The part carries RBLD_ABORT when the read was ABORTED by a channel
reset, and TIMEOUT or LUN_FAILED as in `Lost recovery reads`_. If a member
fails its last step and another member's read is lost in the same cycle, the
lost read decides the status.

For example, a stripe of five data pages on dies 3, 8, 13, 18 and 23 with
its parity page on die 60, and a read of die 8 whose codeword 0 fails
everything, costs the first decode and the ladder and soft steps. With the
other three contexts idle, the owner then reads die 3 while helpers read
dies 13, 18 and 23, and the first reader to come back reads die 60. That is
five member reads, each with two LUN Set Features, in two rounds instead of
five, five BF decodes and five accumulate passes.

Parity regeneration
===================

A REGEN_PARITY token reaches the unit from sched on ``rgn`` with its tag,
LUN and row, and waits in a one-entry register. It takes the next free
context ahead of the pending table, as long as no other context works on its
LUN, and then queues for the rebuild region like a codeword whose last soft
step has failed. So regenerations and rebuilds run one at a time.

The walk is the rebuild walk with three changes, and its members are read
under the read-after-program hold above. Firmware can therefore post a
REGEN_PARITY before the programs of its member pages have completed, as long
as they were fetched first. The lookup on ``rlk`` also
gives the XOR context, and the walk starts only if ``xor_ctx_free`` shows it
free. The context is then taken with ``xrg_take_valid``, which makes
``mnf_xor`` read it busy. The accumulator is the context's share of
codeword ``k`` (``MNF_REG_XOR_BASE + 528 * ctx + 132 * k``), and the walk
runs once for each codeword from 0 to 3 over the same dies. The command's own
die, the one whose parity page failed, is never read. There is no CRC check
at the end, because the context holds the members' sector CRCs XORed
together, as a parity page does.

Every member is decoded with its CRC check on, through the ladder and the
soft read when its BF decode fails. The outcome leaves through
the lost-read path as one part with ``COUNT`` 1 and no ``UNC`` bit:

====================================== ==========================================
Case                                   Part status, context
====================================== ==========================================
all 4 walks done                       OK, ``xrg_end_fill`` opens the context
context not free at the lookup         INV_CTX, nothing taken
no die in the mask but its own         INVALID, nothing taken
member fails every step                UNCORR, the context is given back empty
member read ends without landing       RBLD_ABORT, TIMEOUT or LUN_FAILED, the
                                       context is given back empty
====================================== ==========================================

For example, a stripe of five data pages costs 20 member reads, each with
two LUN Set Features, 20 BF decodes and 20 accumulate passes.

Lost recovery reads
===================

sched reports the final event of every recovery read on ``rcv_end``. Each
context counts its reads in flight in seq (at most two, because the next
read can be sent as soon as the previous one has landed, before its default
offset is restored). An end without ``DONE`` while the context waits for a
landing and has one read in flight means that read landed nothing. The
recovery then ends at once, with no further step, and the context sends one
part through the result stage with ``COUNT`` 1 and no ``UNC`` bit:

================================ ===========================================
Final event of the recovery read Part status
================================ ===========================================
``TIMEOUT`` (LUN busy past       TIMEOUT
LTIM_TIMEOUT)
``ABORTED`` (channel reset)      ABORTED, or RBLD_ABORT for a stripe member
                                 read
``FAIL`` (the LUN is marked      LUN_FAILED
failed, so sched refuses it)
================================ ===========================================

With two in flight the ending read is the older one, which has landed. A
context is free for a new codeword only when its last read has ended, so a
late end never meets the next codeword. For a move the same status goes
into the move's one part instead (see `Moves`_).

Moves
=====

A codeword landed by a move's source read (purpose ``MOVE``) that fails its
first decode enters the pending table with recovery on, marked as a move
and with its address in the relocation slot. Its context runs the usual
steps with these changes:

* ladder reads land at the codeword's address in the relocation slot, so
  BF corrects it in place;
* after a passing soft read the context copies the 132 information words
  from read 0 of its soft region to the slot with ``mnf_rr_rbld`` (a copy
  is an accumulate pass of a first member). It queues for the engine with
  the stripe members of any rebuild that is running, but it does not take
  the rebuild region;
* a rebuild accumulates into the slot, reading the stripe of a MOVE from
  dwords 5 to 7 of its descriptor;
* no step sends ``dmo``, ``UNCORR`` parts or rebuild results. The outcome
  goes into the context's lost status (OK, UNCORR or a lost-read status)
  and leaves through the lost-read path, which hands it to the slot's
  counters instead of the part FIFO.

Each slot keeps four bit masks: first decodes done, codewords in recovery,
codewords uncorrectable, and whether a recovery read was lost. The first
``mvd`` (fail set) goes out once all four first decodes are in and one has
failed, and the final ``mvd`` once no codeword is in recovery any more. Both
wait in per-slot flags and leave one per cycle, the first ahead of the final.
When sched drops the failed move, its ``mvx`` part carries UNCORR and the
uncorrectable mask, or the lost read's status with no ``UNC`` bit.

Ladder and soft reads of a move carry the move's tag, and the operation word
of that tag in sched is the destination program. sched must therefore take
the final event of such a read as the end of a recovery read and never as a
write leaving its LUN. Where it counts it as a write, the source LUN's write
count underflows and ``a_flight_leave`` of ``mnf_sched_chk`` stops the run
(``move_uncorrectable``, seed 506, at cycle 15,366).

Region order
============

A recovery can hold the rebuild region, a soft region, the min-sum decoder
and the accumulator engine, and it takes them in that order. The owner of the
rebuild region can wait for a soft region, because its members take one for
their soft reads. No context waits for the rebuild region while it holds a
soft region. A soft step that fails gives its region back in the cycle its
context starts to wait for the rebuild region, and a move that passes the
soft read copies its codeword with the engine alone. The decoder and the
engine are each held for one job or one pass and wait for nothing else, so
no circular wait can form.

For example, a host read rebuilds codeword ``k`` of a dead page, and its
member on the next die needs the soft read while two moves hold both soft
regions. The moves copy their corrected codewords between the member passes,
send their outcome and give their regions back, and the member then takes
one and the rebuild goes on.

Known gaps
==========

* Soft reads take 93 % of a soft step (see `Soft regions`_), and with two
  regions only two of the four contexts can read at once. A third region
  does not fit, because 64 words are left above the rebuild region.
* At most four members are read at once, because each member needs a
  recovery slot and there are four. The second word block of the rebuild
  region is not used as a fifth member slot.
* The reference model walks the members from die 0 up and stops at the first
  member that fails every step. The unit stops handing out dies at that
  point too, but readers already past their first read finish their current
  step, so in a stripe with a dead member and another member that needs the
  ladder, the die can see more Set Features than the model counts. No test
  builds such a stripe.

Tests
=====

The top-level tests of recovery are in ``dv/tb/tests_rec.svh``,
``dv/tb/tests_rr.svh``, ``dv/tb/tests_rr2.svh`` and ``dv/tb/tests_rbld.svh``. Each posts reads of pages whose error rates are set
in the die model and compares every completion with the reference model,
which runs the C decoders on what the die returns at each step's offset and,
for a rebuild, on the other pages of the stripe.

=========================== ===================================================
Test                        What it shows
=========================== ===================================================
``xor_regen``               the parity page of a five-page stripe fails to
                            program, REGEN_PARITY fills another context, a
                            PROG_PARITY writes it to another die, and a dead
                            member page is rebuilt through it; a
                            REGEN_PARITY naming an open context completes
                            INV_CTX. Passes on seed 1, with 4 of 4
                            codewords rebuilt through the new parity page
``rr_ladder``               pages at drift +6 fail at the default, fail again
                            at level 0 (-6) and pass at level 1 (+6)
``rr_soft``                 noisy pages fail every hard read and pass the soft
                            read
``rr_soft_parallel``        noisy pages on eight LUNs of different channels,
                            soft read only, so several contexts read at once
                            and both regions are held while the decoder works
``rec_rebuild``             a dead page in a stripe is rebuilt, and two dead
                            pages in one stripe end uncorrectable
``rec_rebuild_busy``        the rebuild starts while the parity page is
                            programming and reads it after the program ends
``rbld_member_ladder``      a dead page is rebuilt although one member
                            decodes only at a ladder level
``rbld_member_soft``        the same with a member that decodes only with the
                            soft read
``rbld_regen_early``        REGEN_PARITY is posted before its members'
                            programs have completed, and every member is read
                            after its program
``rbld_stripe32``           one codeword of a 32-die stripe is rebuilt, timed
                            from the first member read to the completion
``rbld_ladder_pair``        two members on channels 0 and 2 fail their first
                            decode in the same round of member reads and both
                            come back through their own ladders
=========================== ===================================================

On the present revision ``make top-one-rec_rebuild:407`` passes with two
codewords rebuilt and one rebuild failing as predicted (13 member reads in
the model), and ``make top-one-rec_rebuild_busy:408`` passes with the first
member read at trace cycle 29,448, the end of the parity program at 35,902
and the read of the parity page at 43,854. ``rr_ladder`` (seed 401) passes
with 30 codewords fixed at level 1, and ``rr_soft`` (seed 402) with 7
codewords fixed by the soft read. No test resets a channel during a member
read, so RBLD_ABORT has not been seen.

With member reads in parallel, ``make top-one-rbld_stripe32:874`` rebuilds
the codeword of the 32-die stripe in 54,989 cycles (137.5 us) from the first
member read to the completion, against 150,899 cycles (377.2 us) with one
member read at a time. ``make top-one-rbld_ladder_pair:875`` shows the two
ladder members read at cycles 108,316 (die 3) and 108,343 (die 18), before
either ladder read (113,458 and 114,063), and passes with both members fixed
by the ladder.

Open interface points
=====================

* The raw length in ``cwl`` bits 63 to 56 is used by seq and by this unit but
  is not named in ``mnf_defs.vh``.
* A move's source stripe sits in dwords 5 to 7 of the MOVE descriptor. The
  reference model reads it from there, but no top-level test rebuilds a
  move source yet.
