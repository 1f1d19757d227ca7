=======
mnf_buf
=======

mnf_buf holds the 512 KiB page buffer and everything that moves data in and
out of it: the crossbar that shares the buffer among the other units, the
gearboxes of the eight NAND channels, the allocator of channel units, the
program stager, the DMA-out mover and the AXI4 manager. Its ports are listed
in ``doc/interface.rst`` under "Unit ports". This section describes what
happens behind them.

========================= ====================================================
File                      Content
========================= ====================================================
``mnf_buf.v``             top, allocator, stager and reset wiring
``mnf_buf_bank.v``        crossbar client ports and the two NAND ports
``mnf_buf_host.v``        AXI4 manager: read side, DMA out, write side, part
                          merge
``mnf_buf_xbar.v``        bank groups, macros and crossbar
``mnf_buf_nand.v``        one NAND port shared by four gearboxes
``mnf_buf_gearbox.v``     beat packing and read-ahead of one channel
``mnf_buf_alloc.v``       channel unit allocator
``mnf_buf_stager.v``      program staging jobs
``mnf_buf_dmo.v``         DMA-out jobs, write ID trackers, buffer reader
``mnf_buf_axi_rd.v``      AR issue, read ID trackers, R routing
``mnf_buf_axi_wr.v``      AW issue, W ordering, B routing
``mnf_buf_lkp.v``         descriptor lookups shared by stager and DMA out
``mnf_buf_reset.v``       unit ownership and channel reset sequencing
========================= ====================================================

Buffer and crossbar
===================

The buffer is 16 bank groups of four ``fakeram7_256x256`` macros, 64 macros
in all, each behind ``mnf_ram_sp``. Address bits 3:0 of a word pick the
group, bits 13:12 the macro within the group and bits 11:4 the row. A stream
of consecutive words therefore visits all sixteen groups in turn.

The crossbar has 15 ports. Every group runs its own round-robin arbiter over
the ports whose current request falls in that group, and grants one per
cycle. The grant is the port's ``req_ready`` in the same cycle. Because each
group decides on its own, a port that waits for a busy group holds up only
itself, and a port with a stream of consecutive words gets one word per cycle
when nobody else wants the same groups.

============ ======== ================================================
Port         Access   Client
============ ======== ================================================
0            R/W      NAND A, channels 0 to 3
1            R/W      NAND B, channels 4 to 7
2, 3         R, W     BF0 read, BF0 write
4, 5         R, W     BF1 read, BF1 write
6, 7         R, W     encoder read, encoder write
8, 9         R, W     XOR read, XOR write
10           W        DMA in (AXI read data)
11           R        DMA out (AXI write data)
12           R/W      rr
============ ======== ================================================

A request moves through four registers:

====== ==============================================================
Cycle  Step
====== ==============================================================
t      group arbitration, ``req_ready`` high
t+1    request register of the group drives the macro
t+2    macro output, selected by macro number into the group register
t+3    group register selected by the port into the port register
t+4    ``rsp_valid`` and ``rsp_data`` at the port
====== ==============================================================

For example, a read of word 0x1235 granted in cycle 100 uses group 5, macro 1
and row 0x23, and its data appears at the port in cycle 104. Read data of a
port always comes back in grant order because the latency is fixed. A write
granted in cycle t reaches the macro in t+1, and a read of the same word can
be granted no earlier than t+1 (both need group 5), so it reaches the macro
in t+2 at the earliest and sees the new data. Two requests in one cycle can
never meet on one word, since a group grants one port per cycle.

The crossbar was last synthesized on its own by an earlier form of the
synthesis target, which took any module as its top. It had 201,017 cells
including its 64 macros and met 400 MHz at the slow corner before placement.
Its worst path is combinational from a port's request address through the
group arbiter to ``req_ready``, with 406 ps of slack under the shared
constraints (30 % of the period at each port). Register to register the
worst slack is 1,119 ps. The synthesis targets now take whole blocks only.
``make syn-mnf_buf`` gives the figure of the whole buffer, and ``make synth``
runs it with every other block (see the README).

Channel gearboxes
=================

Each channel has a gearbox, and the four gearboxes of a NAND port share it
through a round-robin pick and a register slice. The pick rotates every
cycle, so a request that waits for a busy group does not hold up the other
three channels for long.

On the way in, ``nwr`` beats are placed at byte ``4 * nwr_beat`` of a word
register. The word is queued for the buffer when beat 7 or a beat with
``nwr_last`` arrives. A word ended early by ``nwr_last`` is written with its
missing bytes zero. ``nwr_ack`` pulses for one cycle in the cycle after the
crossbar grants the write of a word that held a last beat.

On the way out, ``nrd_req`` loads an address and a length of 1 to 144 words.
The gearbox reads ahead into a four-word FIFO and issues a read only while
the FIFO has room for it and every read still in flight, so the FIFO never
overflows. Each word leaves as eight ``nrd`` beats, beat ``b`` carrying bytes
``4b`` to ``4b+3``. A new request is accepted once every word of the previous
one has been issued.

Unit allocator
==============

Each channel owns 1,152 words from ``1152 * c``, split into eight units of
144 words. Unit ``u`` of channel ``c`` starts at ``1152 * c + 144 * u``.

========= ======= ======= ======= ======= ======= ======= ======= =======
Channel   Unit 0  Unit 1  Unit 2  Unit 3  Unit 4  Unit 5  Unit 6  Unit 7
========= ======= ======= ======= ======= ======= ======= ======= =======
0         0       144     288     432     576     720     864     1008
1         1152    1296    1440    1584    1728    1872    2016    2160
c         1152c   +144    +288    +432    +576    +720    +864    +1008
========= ======= ======= ======= ======= ======= ======= ======= =======

The allocator keeps a free mask per channel and grants one unit per channel
and cycle, always the lowest free one. seq takes it through ``ualloc``, and
``ualloc_addr`` is its base in the handshake cycle. The stager takes it
through ``stage_req`` and ``stage_grant``, with the unit number on
``stage_unit``. When both wait, the units alternate between them, seq first
after a reset, so neither waits longer than one grant of its channel for the
other. With eight units held and both waiting, the next eight frees give
four units to seq and four to the stager.

A staging job takes its four units one at a time, as they free, and starts
work on the first. At most one job per channel holds part of its four units
(a part set), and it is given every unit that the stager wins on its channel
until it has all four. Only then does the next job of the channel get a
unit. The rule avoids a deadlock in which two part sets and a staged member
that waits for one of them hold every unit of the channel. The Murphi model
``model/mnf_sched_units.m`` finds that deadlock with ``PART_RULE`` false,
and with the rule it finds none, with reads of the channel sharing the units
(``make model``). A part set can always finish, because the units it lacks
are held by reads, which give them back after DMA out, or by staged
programs, which give them back codeword by codeword as seq sends them.

When no part set is open, the next unit of the channel goes to a job that
waits for its first unit. A later plane of a multi-plane group goes first,
so that a group is loaded without waiting for other programs of the
channel, and the other jobs start in turn, each after at most 15 starts of
the others. We do not get the plane number from sched. A job is a later plane
when its LUN (target and LUN select of its descriptor) already has a staged
program whose LUN operation seq has not taken. sched stages the next member
of a group only after the member before it is staged, and that member stays
in its sched slot until the next member's ``std``, so the test holds for
every member after the first. Between groups, a program of a LUN is staged
only once the LUN is free, so the program before it has gone to seq. The
units of each staged program carry its LUN from the ``std`` push until seq
takes the program or the units are freed (``staged_units`` from
``mnf_buf_reset``). A move staged in its relocation slot holds no unit, so a
program staged right behind it on the same LUN gets no priority.

The priority changes only which job opens the next part set, so a forming
group still holds at most two pages of units (the staged member in its slot
and the member being staged), and sched's form wait and pair wait rest on the
same bound as before.

Units come back on ``ufree``, on ``udrop`` (all four units of a staged
program that seq answered LUN_FAILED), on the last accepted ``W`` beat of a
DMA-out codeword, on a ``dmo`` job with ``DROP``, after a staging error, and
at the end of a channel reset. Frees by address are matched against the
64 unit bases one cycle after the event. An address that is not a unit base
(a recovery slot, for example) frees nothing.

Other regions are not allocated by mnf_buf. Their owners use them directly.

====================== ======= ============== ==========================
Region                 Words   Base           Owner
====================== ======= ============== ==========================
channel units          9,216   0              allocator
relocation slots       1,152   9,216          sched (``RSLOT``)
XOR contexts           4,224   10,368         mnf_xor
recovery slots         576     14,592         rr
soft staging           864     15,168         rr
rebuild                288     16,032         rr
====================== ======= ============== ==========================

Program staging
===============

The stager runs up to 16 staging jobs at once, in slots. A slot's states
follow the job.

=============== =============================================================
State           Work
=============== =============================================================
LOOKUP          descriptor lookup through ``lkp``, result on ``lkr``
ALLOC           wait for the first unit of the channel
FETCH           issue the read bursts through the shared burst engine, each
                once its unit is granted
DRAIN           after a channel reset cut the job short, wait for the beats
                of the bursts already issued
LAND            wait until all 528 words are written into the buffer
ENC             send ``ej``, wait for ``ejd`` with the job's tag
XOR             with ``XEN``, send ``xj`` (mode ACC), wait for ``xjd``
PART            send the INPAR part (count 0) or the HOST_BUS part (count 1)
DONE            send ``std`` with the four unit addresses
=============== =============================================================

The units are granted in ALLOC and FETCH, and the ``k``-th unit granted
becomes codeword ``k``. The lookup comes first, because the LUN of the
descriptor decides the job's priority for units. A host job (``SRC_HOST``) reads each scatter
entry into data words 0 to 127 of its unit, as soon as that unit is in. The
next member of a group therefore fetches its first codewords while the
member before it is still sending its last ones on the bus. An entry aligned to 4 KiB is one burst of 128 beats. An entry
at offset ``o`` beats into its page is split into ``128 - o`` beats up to the
boundary and ``o`` beats after it. The page's 512 metadata bytes are read as
one burst of 16 beats (or two, split the same way, when the pointer is within
512 bytes of a 4 KiB boundary). Metadata beat ``b`` goes to word ``128 + (b
mod 4)`` of unit ``b / 4``, so the metadata burst waits for all four units.
Encoding starts only when the DMA-in port has
written every one of the 528 words, so the encoder never reads a word that is
still on its way.

A relocation job (``SRC_RELOC``) skips allocation and fetching. Its four
codewords are at ``9216 + 576 * RSLOT + 144 * k``, and it goes straight to
ENC. An XOR-context job (``SRC_XOR``) looks up its descriptor for the LUN, waits
until its context has no member pending, takes four units in ALLOC, sends
``xj`` with mode COPY first and then ``ej``, and ends with ``std`` without a
part. ``NOCRC``
of the staging job is passed to the encoder unchanged.

All slots share one burst engine. It picks a slot in FETCH round-robin,
loads the slot's next pointer, works out the burst and offers it to the AXI
read side, one step per cycle, so a burst leaves at most every four cycles.
A page needs five to ten bursts for its 528 beats, so the engine keeps far
ahead of the R channel.

Units granted codeword by codeword did not move ``make uc2`` by themselves.
At seed 301 it gives 7.13 GB/s on 7056d1f, the figure of the revision before
codeword staging, and 7.21 GB/s on f95adb5 with the priority of later planes.
The checker counted seven later planes that started ahead of a waiting job in
that run. We take the difference as within what a change of job order gives
at one seed, and seed 302 was not run. A member waits 11.1 us on average from
its staging job to its fourth unit and 5.6 us from there to its ``std``
(10.7 and 5.8 us on 7056d1f). The fourth unit is the last codeword of the
member two before it, which seq gets only at the ``std`` of the member before
it, so the units wait stays near one page transfer while a staged member
waits in sched for the next member's ``std``.

Sixteen slots match the eight channels' sixteen page-sized shares of units,
and they keep the AXI read side busy when each page waits several
microseconds for its data.

DMA out
=======

A ``dmo`` job without ``DROP`` takes the lowest free write ID of 2 to 31,
looks up its descriptor and plans its bursts:

======= =========================================== ======================
Burst   Host address                                Buffer words
======= =========================================== ======================
1       scatter entry ``CWIDX``, up to the 4 KiB    ``ADDR`` onward
        boundary
2       the rest of the 4 KiB after the boundary    following words
3       metadata pointer ``+ 128 * CWIDX``          ``ADDR + 128`` onward
4       the rest of the 128 bytes after a boundary  following words
======= =========================================== ======================

Bursts 2 and 4 exist only when a boundary falls inside. A RAW job writes
``LEN`` bytes (0 stands for 4,096) from ``ADDR`` to scatter entry 0, with
bursts 1 and 2 only, and the last beat carries strobes for the ``LEN mod 32``
bytes that remain. All bursts of one codeword use the job's write ID, so
their B responses come back in order.

Each burst goes out as an AW together with a plan for the buffer reader. The
reader fetches the words of each plan through the DMA-out port into an
eight-word W FIFO, and issues a read only while the FIFO has room for it and
every read in flight. The final beat of the codeword is marked, and its unit
is freed when the AXI ``W`` handshake takes it. The codeword's part (count 1)
goes to q when every burst of the ID has its B response. Jobs pass the lookup
one at a time, but their data and responses overlap across all 30 write IDs.
A job with ``DROP`` only frees its unit and sends nothing.

AXI4 manager
============

================== ======================================================
ID                 Use
================== ======================================================
read 0, 1          q's descriptor fetches (``fch``), data to ``fdat``
read 2 to 31       stager bursts, lowest free ID first
write 0, 1         q's completion writes (``cwr``, ``cwd``), B to ``cwb``
write 2 to 31      DMA-out codewords, lowest free ID first
================== ======================================================

A read ID carries one burst at a time. Its tracker holds:

============ =====================================================
Field        Content
============ =====================================================
busy         set at AR, cleared by the last R beat
meta         the burst carries metadata
slot         stager slot of the burst
pointer      buffer address of the next beat, or for metadata the
             beat index 0 to 15 that selects unit and word
============ =====================================================

R beats of different IDs may interleave. Each beat is registered, given its
buffer address from the tracker, and queued for the DMA-in port. ``rready``
is high only while the queue (and q's ``fdat`` queue) has room for two more
beats, so a beat is never refused.

A write ID carries every burst of one codeword. Its tracker holds busy, the
tag, the codeword index, the UNC flag, the number of bursts awaiting B, an
all-issued flag and a sticky error. The ID frees when its part is accepted.

Every AW enters an output slice, and its source (q or DMA out) is queued in
AW order at the same time. The W channel follows that queue, so W data always
goes out in AW order and may run ahead of its AW handshake. ``bready`` is
always high after reset.

Because up to four bursts share a write ID, the ID trackers do not bound the
number of writes in flight, so the write side counts them. The count goes up
when a burst enters the AW slice and down on every B handshake, and a
registered flag closes the AW pick (and with it the order queue) while the
count is 32. Counting from the slice rather than from the AXI handshake keeps
the flag off the ``awready`` path and can only hold a burst back early. On
the read side the 32 read IDs each carry one burst, which already bounds reads
at 32. ``mnf_buf_chk`` counts both channels at the AXI ports
(``a_writes_bound``, ``a_reads_bound``).

AR, AW and W leave through register slices, so none
of them depends combinationally on an AXI input. Every AXI valid and ready
output is gated with ``rst_n``, so it is low in every cycle of reset, the
first included. Every input handshake of the unit (``stg``, ``dmo``, ``fch``,
``cwr``, ``cwd``, ``ejd``, ``xjd``, the channel streams and the client ports)
is closed in the same way, and all of them can complete in the first cycle
after ``rst_n`` rises.

Errors
======

An ``SLVERR`` or ``DECERR`` on any R beat of a staging job marks its slot.
The job still waits for all its beats, so nothing is written into a unit
after it is freed, then frees its four units, sends the HOST_BUS part (count
1) and ``std`` with ``ERR``. No encode or XOR job is sent, so the XOR context
is not touched.

An error response on a DMA-out burst makes the codeword's part HOST_BUS. The
unit has already been freed by then. A ``dmo`` job with ``UNC`` set is
written as usual, and its part carries status UNCORR and the codeword's bit
in ``UNC``.

Errors on q's IDs are passed to q unchanged in ``fdat_resp`` and
``cwb_resp``. ``ERR`` in ``ejd`` and ``xjd`` is not looked at.

Channel soft reset
==================

The buffer's request is ``ch_reset_req`` gated by the ``ch_reset_done`` of
seq and of rr for the same channel in ``mnf_top``. So it rises only after seq
has finished the NAND phase in progress and aborted the rest, and after rr
has sent on every codeword of the channel that it held. A flush any earlier
would drop the data of that phase (program data read from the units or read
data on its way in), and the phase would never end. A unit freed while a
decoder still held it would be freed again by its ``dmo``.

``mnf_buf_reset`` follows every channel unit from its grant to its free.
It also marks the four units of a staged program from the cycle the stager
pushes its ``std`` into its output slice until seq takes the program's LUN
operation, which it sees on the ``lop`` streams. The mark is taken at the
push and not at the ``std`` handshake, because sched takes a ``std`` only
with room in the channel's LUN operation queue. During a reset that queue
can stay full, and a later ``std`` of the channel then waits in the slice
after its slot has gone idle. Its units must not be freed.
When the request of a channel rises, these steps follow:

1. The gearboxes are flushed (beats in them are dropped and read data still
   in flight is discarded) and the allocator stops granting the channel's
   units.
2. A staging job of the channel that is still waiting for its lookup or for
   units (or, for a PROG_PARITY, for its members) ends. A lookup already
   sent is answered first. A job with a part set first waits in
   DRAIN for the beats of its issued bursts and frees its units. The job
   then sends CANCEL to ``mnf_xor`` if it is a stripe member, the ABORTED
   part (count 1, no ``INPAR``) and ``std`` with ``ERR``. Staging jobs that
   hold all four units run to their end, and DMA-out codewords in the
   channel's units are counted until their last W beat. A part set cannot
   wait for its other units here, because the units of aborted reads come
   back only at step 4.
3. When the gearboxes are idle and nothing of the channel is left, we wait
   four cycles for the last frees to reach the allocator.
4. Every unit that is still held is freed in one mask free, except the units
   of staged programs that seq has not yet taken. Those programs wait in
   sched and go to seq after the reset with their data intact.
5. ``ch_reset_done`` goes high until the request falls.

The mask free uses the stager's free port when the stager leaves it idle,
lowest channel first, so the allocator's ``free_all`` input is tied low.

Checks
======

``dv/checkers/mnf_buf_chk.sv`` binds assertions to the unit and its
submodules: AXI burst length and 4 KiB rule, one read burst per ID, R beats
only for open IDs, stable payloads under back-pressure on every output
stream, quiet AXI outputs in reset, one grant per group, read data exactly
four cycles after every read grant and at no other time, queues that never
refuse a push, B responses only for live write IDs, and a shadow model of
unit ownership built from the allocator's ports that fails on a double grant
or a double free. ``mnf_buf_stager_chk`` checks that a channel never has two
part sets and that a new job never starts while a later plane of its channel
has waited two cycles for its first unit. It works the later planes out for
itself from the lookups, the ``std`` pushes and ``staged_units``, and at the
end of a run it prints how many later planes started ahead of a waiting job,
so a run shows whether it reached the case.

``formal/buf_alloc.sby`` proves the allocator's ownership rules for all
eight channels. ``formal/buf_pick.sby`` proves the unit pick of one channel
(``mnf_buf_unit_pick``, in ``mnf_buf_stager.v``) against a model of slots
that wait for their first unit, hold part of their units or hold all four,
and leave on a channel reset. The properties are that a channel has at most
one part set, every unit the allocator grants lands in exactly one slot that
wants it, the part set comes first and a later plane next, the request is
high exactly when a slot wants a unit outside a reset, and a job without
priority is passed by at most 15 plain starts (three with four slots). The
later flag is left free in the proof, so the rules hold whatever the flag
says. The ``prove`` task (16 slots) and ``prove_small`` (four slots) run PDR
and pass in seconds, where k-induction at depth 3 needed 27 minutes for 16
slots. The ``cover`` task reaches a later plane that passes an older job and
a part set that fills while new jobs wait. Each proof failed, as it should,
on a copy with one of three planted faults: a later plane ahead of the part
set (``p_fill_first``), no priority for later planes (``p_later_first``),
and a turn moved by later planes (``p_fair``).

With the later-plane priority these top-level runs pass, one seed each:
``uc2`` (301), ``stage_overlap`` (1), ``xor_stripe``, ``xor_reuse``,
``xor_member_failed``, ``xor_member_reset``, ``xor_parity_fail``,
``xor_regen``, ``xor_parity_wait_reset``, ``xor_parity_reset_regen`` (1 each),
``xor_ctx_release`` (602), ``rst_staged_slice`` (855),
``rst2_std_fail_full`` (960), ``rst2_std_done_full`` (961),
``channel_reset`` (221), ``ver_group_random`` (821), ``axi_write_stall``
(601) and ``random_mix`` (201, 202). The stager checker saw later planes
start ahead of a waiting job in ``uc2`` (7 times), ``ver_group_random`` (7)
and ``random_mix`` 201 (4), and in none of the others. No test was written to
aim at the case, and ``make syn-mnf_buf`` was not run with this change.
