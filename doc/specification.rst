=========================
maoming-nfc specification
=========================

maoming-nfc is the NAND back end of an enterprise SSD. Firmware posts 64-byte
descriptors into rings in host memory, and the block turns them into ONFI
sequences on eight channels of sixteen LUNs each, moves data between the NAND
and host memory over one AXI4 manager, and protects every page with CRC-32,
QC-LDPC and die-level XOR parity. Host protocol, mapping, wear leveling and
garbage-collection policy stay in firmware.

The ports, registers, descriptor, completion entry, codeword layout, LDPC
code, scrambler and the streams between units are specified in
``interface.rst``. This document explains how the units work together and
derives the performance figures that the tests measure. Each unit has its own
section under ``units/``.

Block diagram
=============

::

            APB                                         AXI4 (256 bit)
             |                                               |
        +----+----+   tok    +-----------+            +------+------+
        |  mnf_q  |--------->| mnf_sched |---stg----->|   mnf_buf   |
        | rings,  |<--prt----|  per-LUN  |<--std------| page buffer |
        | regs,   |          |  queues   |            | AXI manager |
        | cmd tbl |          +-----+-----+            +--+--+--+--+-+
        +----+----+            lop | ^ lev               |  |  |  |
             ^                     v |                   |  |  |  |
             |  prt        +-------+-+-------+   nwr/nrd |  |  |  |
             +-------------| mnf_chan x8     |<----------+  |  |  |
             |             | mnf_seq, mnf_if |              |  |  |
             |             +-------+---------+              |  |  |
             |                 cwl |   PHY x8               |  |  |
             |                     v                        |  |  |
             |             +-----------------+  dj/dr  +----+-+|  |
             +-------------|     mnf_rr      |-------->|mnf_bf||  |
                           +-----------------+         | x2   ||  |
                                                       +------+|  |
                               ej/ejd  +---------+             |  |
                                       | mnf_enc |-------------+  |
                               xj/xjd  +---------+                |
                                       | mnf_xor |----------------+
                                       +---------+

Units
=====

=========== ========= =========================================================
Unit        Instances Job
=========== ========= =========================================================
mnf_q       1         APB registers, four submission rings, descriptor fetch,
                      512-entry command table, completion ring, interrupts
mnf_sched   1         per-LUN queues for 128 LUNs, dispatch to the channels,
                      suspend and resume, cache and multi-plane grouping,
                      read-after-program hold, write aging
mnf_seq     8         ONFI sequences for the 16 LUNs of a channel, status
                      polling, bus-phase arbitration
mnf_if      8         SDR and NV-DDR3 beats, preambles, read training,
                      scrambler
mnf_buf     1         512 KiB page buffer, unit allocation, stager, AXI
                      manager and data mover
mnf_enc     1         CRC-32 insertion and LDPC encoding at 256 bits a cycle
mnf_bf      2         bit-flipping decoders, four circulant columns a cycle
mnf_ms      1         layered normalized min-sum decoder
mnf_rr      1         codeword jobs for every read, retry ladder, soft read,
                      rebuild
mnf_xor     1         eight stripe parity contexts
=========== ========= =========================================================

Read path
=========

sched dispatches a read to the channel once the LUN is free and no ordering
hold applies. seq sends 00h, the address and 30h, starts a timer with
``LTIM_TR`` and polls the LUN with Read Status Enhanced when the timer
expires, then every ``LTIM_POLL`` cycles. A rising R/B_n of the target also
starts a poll. When the LUN is ready seq takes one channel unit per selected
codeword and starts data output with 00h at the column that was sent with the
read. Change Read Column Enhanced is used only to skip to a later codeword.
The LUN is reported free when its data has left the page register.

Each landed codeword becomes a job in rr, which hands it to a free BF
decoder. The decoder loads the 144 words, decodes, writes the 132 corrected
information words back and checks the eight sector CRCs. rr then queues the
codeword for the DMA, which writes the 4 KiB of data and the 128 metadata
bytes under one AXI ID. The codeword's unit is freed when the last write beat
is accepted, and its part of the command is settled when both write
responses are in. The command's completion entry is written when every
codeword of its mask has been settled.

A codeword that fails first-pass decoding gives its channel unit back at
once. Recovery reads it again into a recovery slot, so a read in recovery
never holds a channel unit, and the good codewords of the same page are
written to the host without waiting for it.

Program path
============

sched stages a program only when its LUN can take the data at once. buf
takes four channel units, fetches the four scatter entries and the page's
metadata, and when every beat has arrived without error runs the encoder
and then, when the descriptor names an XOR context, the XOR accumulation.
The page is then ready, and sched sends it to the channel, where seq issues
80h, the address, the data and 10h (11h between the planes of a group, 15h
for a cache program). Each unit is freed when its codeword has gone to the
NAND. A page is accumulated into its stripe completely or not at all, and
every program completion carries the IN_PARITY bit, so after an error
firmware knows which pages are in the parity.

Stripe parity
=============

An XOR context is open from its first member until a PROG_PARITY command
names it. Each context counts the members that have been fetched but not yet
accumulated, and the parity page is staged only when that count is zero. The
context is encoded straight into channel units and is free again as soon as
its data has gone to the NAND, which ``XOR_CTX_FREE`` shows, so firmware can
open the next stripe without waiting for tPROG. A program that names a
context whose PROG_PARITY has been fetched completes with INV_CTX, until the
context is free again. The parity
page is itself a codeword of the code, because the code is linear, and it is
decoded with CRC checking off.

Recovery
========

rr runs up to four recovery contexts, one per failing codeword on different
LUNs. The retry ladder reads the codeword again at each read-offset level
from the registers, each step one atomic LUN operation that sets the offset
with LUN Set Features, reads, and restores the default offset. When every
level fails, three reads at the soft offsets are combined per bit into a
3-bit index, mapped through the LLR table, and decoded by the min-sum
decoder. When that fails too and the read names its stripe (the XOR flag
and the stripe's dies in the descriptor), rr rebuilds the codeword from the
other members and the parity page and checks the result's CRCs. Only then
is the codeword reported uncorrectable. Recovery reads are the highest class
of their LUN. Recovery reads are not yet held by the read-after-program
rule, and REGEN_PARITY is not built.

Scheduler rules
===============

sched keeps one linked list per LUN and class over the 512 tags, and takes
one event per cycle. These rules decide what goes to a channel:

1. A LUN has at most one operation in seq, except that the next cache read
   or cache program may follow it.
2. Recovery goes first, then reads, then programs and erases, then the rest.
3. A queued read suspends a running program or erase when suspend is
   enabled, the read can be issued (it is not held by rule 6 or a barrier),
   the operation has run ``SUSP_MIN_TIME``, it has been suspended fewer than
   ``SUSP_MAX_COUNT`` times, and no page of the LUN is staged, partly loaded
   or in the die's cache register behind it. A suspended LUN takes at most
   ``SUSP_READS`` plain page reads and resumes after them, or as soon as no
   read can be issued.
4. A program or erase that has waited ``AGING_LIMIT`` cycles goes ahead of
   the reads fetched after it on its LUN. On the die it can be suspended like
   any other write, until it has been suspended ``SUSP_MAX_COUNT`` times.
5. Consecutive operations of one LUN on different planes of the same page
   are grouped, up to four.
6. The ordering holds of ``interface.rst`` (Ordering and shared resources)
   are kept with a hazard row per LUN of up to eight open blocks, compared
   in parallel. A program of a ninth block waits in its queue, and every
   read fetched after it waits with it.
7. A mode switch or target-level Set Features is a barrier: it blocks new
   suspends, resumes suspended LUNs, and waits until every LUN it covers is
   idle.

Cache program and suspend
-------------------------

A cache-program chain runs page by page, or group by group with multi-plane
grouping. The next page of a chain starts staging no earlier than
``CACHE_LEAD`` cycles before the running page's expected end (its 15h plus
``LTIM_TPROG``), and only while no issuable read is queued for the LUN. A read
held by rule 6 or a barrier does not count, and an aged page ignores the
condition. Both are checked again when a hold clears. ``CACHE_LEAD`` is the
staging plus the load of one page or group, so the next page reaches the
cache register just as the running one ends. For example, with NV-DDR3
channels a four-plane group loads in 4 x 4,608 cycles plus its commands, and
with about 8,000 cycles of staging ``CACHE_LEAD`` is 28,000. Note that
``CACHE_LEAD`` is not yet a field of the register file.

Once its staging has started, a page is loaded next, ahead of reads, so staged
data never waits in channel units behind a read. A group whose first plane is
loaded is completed. When the cache register behind a running page is empty,
the page can be suspended like a plain program. A LUN with a cache page handed
to seq is not suspended until seq reports that page in the array, or returns
it unloaded at sched's request. Before it suspends a cache page, seq latches
the previous page's status (FAILC), and it takes ARDY as the suspended
signal, because RDY stays low while the cache register is busy.

Writes that cannot be suspended
-------------------------------

A read that arrives at a LUN running a program or erase waits for the cases
below and then for one suspend, which takes ``Ts = tSUS + 2 x LTIM_POLL``
(the SUSPEND goes at the context's next poll slot, and the LUN is polled until
it reports suspended). Every other reason a running write is not suspended is
a defect. The last column says whether the present RTL keeps the bound.

================================= ================================================ ========
Case                              The write is not suspended for at most           Kept now
================================= ================================================ ========
``SUSPEND_EN`` clear              the whole operation (``LTIM_TPROG`` or           yes
                                  ``LTIM_TBERS``, ended at ``LTIM_TIMEOUT``)
Minimum time                      ``SUSP_MIN_TIME`` after the confirm (10h, 15h or yes
                                  D0h) of the operation
Maximum count                     the rest of the operation once it has been       yes
                                  suspended ``SUSP_MAX_COUNT`` times
SUSPEND or RESUME outstanding     one ``Ts``, or one RESUME and one ``Ts``         yes
Reads per suspend                 one RESUME and one ``Ts`` after the last of the  yes
                                  ``SUSP_READS`` reads of a suspension
Barrier on the LUN                the rest of the operation, because a barrier     yes
                                  resumes its LUNs and waits until they are idle
Staged data in a unit             ``CACHE_LEAD``, until the page is loaded         no
Multi-plane group partly loaded   ``CACHE_LEAD``, until its last plane is loaded   no
Page in the cache register        ``CACHE_LEAD`` past the running page's expected  no
                                  end
Cache page handed to seq          its load, four page transfers and commands for   no
                                  a group
Aged write                        never a reason                                   yes
================================= ================================================ ========

Apart from a barrier, a disabled suspend and the maximum count, a read
therefore waits at most ``CACHE_LEAD``, one ``LTIM_POLL`` for the end of the
running page, ``SUSP_MIN_TIME`` of the page that follows it, one RESUME and
one ``Ts`` before its LUN takes it. A die whose tPROG exceeds ``LTIM_TPROG``
adds the difference. With no cache page on the LUN the first three terms are
``SUSP_MIN_TIME`` alone. The wait of a write is at
most ``AGING_LIMIT`` plus ``SUSP_MAX_COUNT`` suspensions of ``SUSP_READS``
reads each.

Programming for mixed traffic
-----------------------------

Firmware that mixes host reads with programs and erases (use case 3) sets
the scheduler registers as below. The rest keep their reset values.

=================== ======== ===========================================================
Register            Value    Reason
=================== ======== ===========================================================
``SUSP_MIN_TIME``   2,000    a read waits at most 5 us for the minimum time
``SUSP_MAX_COUNT``  15       an erase of 2 ms sees about a dozen reads at 1:64:512
``SUSP_READS``      8        reads that queued during one suspend go together
``AGING_LIMIT``     400,000  the reset value, because an aged write is still suspended
``SCHED_CTRL``      7        cache read, cache program and multi-plane on
=================== ======== ===========================================================

Performance
===========

The figures below are derived from the requirements. The measured values
stand in ``README.md`` with the make target that measured each.

================================= ==============================================
Figure                            Derivation
================================= ==============================================
Raw bus                           8 channels x 1,600 MT/s x 1 byte =
                                  12.8 GB/s, four bytes per channel per clock
Read bus bound (use case 1)       12.8 x 16,384 / 18,432 = 11.38 GB/s
Read target                       10.2 GB/s leaves 1.33 us of bus time per
                                  page beside its 11.52 us of data; seq's
                                  budget for that is 0.9 us
Write bus bound (use case 2)      12.8 x 16,384 / 18,432 x 31 / 32 =
                                  11.02 GB/s for 32-die stripes
Write target                      85 % of that, 9.37 GB/s, which needs
                                  four-plane programs
Decoders                          a codeword every 144 cycles at full rate,
                                  so two BF decoders at 288 cycles each
Encoder                           132 input cycles per codeword plus the
                                  parity solve, overlapped
XOR unit (use case 2)             at the full bus a page of 18,432 bytes
                                  arrives every 576 cycles, and 31 of every
                                  32 pages are accumulated while the 32nd is
                                  copied out, so each ACC and COPY must take
                                  at most 576 cycles, so 528 words at 0.92
                                  words a cycle; ACC into an open context
                                  reads the page and the context side by side
AXI                               30 data IDs of 4,224 bytes cover about 6 us
                                  of latency at 12.8 GB/s per direction
================================= ==============================================

Use case 3 gives no read size. With 16 KiB reads the 1:64:256 mix alone
would need 124 % of the bus, so the 70 % write figure could not be met by any
design. The mixes are therefore read as flash operations: a read is 4 KiB (one
codeword), P is one four-plane program group and E one four-plane erase,
writes saturate as in use case 2, and reads and erases are issued in the
mix's ratio to the program groups. At 1:64:512 the writes at 70 % take 60 %
of each bus and the read data 29 %, which leaves 1.17 us per read for
commands, polls and suspends.

Wait bounds
===========

Every wait inside the block ends within a bound that follows from the
registers, so a hang shows up at the wait that caused it. A checker bound to
``mnf_top`` (``mnf_wait_chk``) times each wait on the unit streams and fires
its assertion when the bound is passed. The bounds are deliberately loose.
They assume the worst case of every queue in front of the wait, not a typical
one, and they only have to be finite and known.

Two quantities outside the block enter the bounds. Host memory is assumed to
answer every AXI request within ``L`` = 4,000 cycles (10 us) and to take or
give at least one beat every two cycles. A test that holds the host longer
on purpose raises ``L`` by its hold (``axi_write_stall`` holds W for 40,000
cycles). A page moves over the bus in ``P``
cycles, which is 4,608 in NV-DDR3 (four bytes a cycle) and 18,432 times the
larger of ``tWP + tWH`` and ``tRP + tREH`` of the SDR set in SDR. From these
we define the channel share ``S = 16 (P + L)``, the time in which every LUN
of a channel can move one page and wait once for the host.

============================== ======================== ====================== ==========================================
Wait                           Starts                   Ends                   Bound in cycles
============================== ======================== ====================== ==========================================
LUN operation in seq           ``lop`` accepted, or the the final ``lev``      ``(1 + SUSP_MAX_COUNT x SUSP_READS) x
                               LUN's previous final     event of the LUN       (LTIM_TIMEOUT + LTIM_POLL + S)``
                               event if later
BF decode job                  ``dj`` accepted, or the  ``dr_valid``           ``16 x 276 + 39 x BF_MAX_ITER + 64``
                               decoder's previous
                               result if later
Min-sum decode job             ``msj`` accepted         ``msr_valid``          ``16 x 564 + 564 x MS_MAX_ITER + 400``
DMA-out job                    ``dmo_valid`` without    ``dmo_ready``          ``D = 2 L + 60 x 144``
                               ``dmo_ready``
Channel unit request           ``ualloc_valid`` without ``ualloc_ready``       ``U = S + 32 x (BF bound) + D``
                               ``ualloc_ready``
Staging job                    ``stg`` accepted         ``std`` of its tag     ``U + 2 L + 2 x 528 + 4 x 192 + 2 x 576``
Parity page staging            its context's            ``std`` of its tag     as a staging job
(``SRC_XOR``)                  ``xor_ctx_pending`` bit
                               clear after ``stg``
Recovery read                  ``rcv`` accepted         ``rcv_end`` of the LUN three LUN operations
Command in sched               ``tok`` accepted         the first ``lop`` of   ``AGING + (n + 1) x T`` with
                                                        its tag, its part from ``T = 4 x (LUN operation) + staging``
                                                        sched or buf, or a
                                                        ``std`` with ``ERR``
Parity page in sched           its context's            as a command in sched  as a command in sched
(PROG_PARITY)                  ``xor_ctx_pending`` bit
                               clear after ``tok``
Recovery context               ``dmo`` with ``DROP``    ``dmo`` of the same    ``2,048 x (51 x (3 x LUN operation +
                               and without ``UNC``      codeword without       BF bound + 400) + MS bound + D)``
                                                        ``DROP``, or the part
                                                        from rr that ends it
============================== ======================== ====================== ==========================================

The terms come from the rules above. A LUN operation waits on the array for
at most ``LTIM_TIMEOUT`` before seq ends it with ``TIMEOUT``, and a program or
erase can be suspended ``SUSP_MAX_COUNT`` times for ``SUSP_READS`` reads each.
A BF job makes 276 buffer accesses, which lose at most 15 cycles each to the
crossbar's round robin, and runs 39 cycles an iteration. A channel unit is
held either by staged program data, which reaches the bus within ``S``, or by
a read codeword, which waits for a decoder behind at most 32 others (the 64
codewords that fit in the eight channels' units, over two decoders) and then
for the DMA. A staging job needs its units, one descriptor lookup and fetch
from the host, its 528 beats, four encodes of 132 words and a 60-cycle solve,
and with ``XEN`` an accumulation of up to 576 cycles. A recovery read first
waits for the LUN's running operation, and during a channel reset for the
reset, which issues one Reset per target.

A command waits in sched for the commands that may go before it on its
channel. We count them as ``n``: every command of the channel still queued at
its token, every later token and recovery read of the channel while it
waits, and 16 for each reset of the channel that runs in that time. A MOVE counts the
tokens of every channel, because its source read and relocation slot are
shared. Each of them holds the channel for at most one turn ``T``, which is
its own staging, its LUN operation and one recovery read. Reads go ahead of
writes only until the write head has waited ``AGING`` cycles, which is the
first term. A PROG_PARITY is timed from the cycle its context has every
member in, so this row also bounds an XOR context whose members are all
accumulated until its parity page has been staged and taken by seq.

A codeword that fails its first decode can find every other codeword of the
512 tags in recovery ahead of it (2,048 in all), and the contexts take the
soft and rebuild regions one at a time, so we allow each of them a whole
recovery. One recovery is at most 51 recovery reads (15 ladder levels, since
level 15 is the soft read, three soft reads, and 32 stripe members with the
parity page), each with its BF decode and an accumulate pass, then one
min-sum decode and its DMA-out.

For example, with the testbench's NV-DDR3 channels and ``BF_MAX_ITER`` of 20,
a BF job must produce its result within 5,260 cycles of the previous one, and
a staging job must end within 333,664 cycles.

Note that ``LTIM_TIMEOUT`` dominates the LUN operation, recovery read,
command and recovery context bounds. At its reset value of 4,000,000 cycles
those fire only far past the cycle budget of most tests, so there they catch
a hang only where a test lowers ``LTIM_TIMEOUT``. The other bounds do not
depend on it. Waits toward ``mnf_q`` (parts, lookups, tokens), the recovery
reads of moves, and the waits inside ``mnf_xor`` other than the parity page
are not bounded here.

Resets
======

A global reset (``rst_n``) returns every unit to its reset state in one
cycle. The AXI and APB ports accept nothing while it is low, and the PHY
outputs are idle. Firmware must set up the rings again afterwards. Host
memory writes that were outstanding are abandoned, because the block cannot
take their responses, so the AXI subordinate must be reset with the block.

A channel soft reset affects one channel only and is described in
``interface.rst``. The other seven channels keep running.
