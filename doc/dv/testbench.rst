=====================
Top-level testbench
=====================

The top-level testbench drives ``mnf_top`` the way firmware and a host would,
and checks every completion against a transaction-level reference model
written from ``interface.rst``. The design is connected to eight channel
models (``mnf_nand_chan_model``, described in ``nand_model.rst``), an AXI4
memory model over a sparse host memory, and a firmware model that owns the
APB port. The reference model and the scoreboard are SystemVerilog classes.
The codeword arithmetic (LDPC encoder, syndrome, scrambler and CRC) is C
called over DPI.

Structure
=========

============================== ====================================================
File                           Content
============================== ====================================================
``dv/tb/tb_top.sv``            clock (400 MHz), reset, ``mnf_top``, the eight
                               channel models, the AXI model, the cycle watchdog
                               and the test selector
``dv/tb/tb_tests.sv``          the tests, included into ``tb_top``
``dv/tb/mnf_tb_pkg.sv``        host memory, AXI model settings, firmware model,
                               reference model and scoreboard
``dv/tb/mnf_axi_mem.sv``       AXI4 subordinate with its protocol assertions
``dv/tb/mnf_tb_if.sv``         APB interface used by the firmware model
``dv/checkers/mnf_top_chk.sv`` concurrent assertions bound to ``mnf_top``
``dv/c/mnf_dv.c``              LDPC encoder and syndrome, scrambler, zlib CRC
``tests/cases/*.list``         test names with fixed seeds, known failures
============================== ====================================================

The design starts from random state (Verilator ``--x-initial unique
--x-assign unique``, run with ``+verilator+rand+reset+2`` and the test's
seed), and the testbench holds ``rst_n`` low for eight cycles before the test
begins.

Firmware model
--------------

The firmware model programs the timing registers, the long timers, the
scheduler and recovery controls, places the four submission rings and the
completion ring in host memory, and enables them. Commands are posted into
their ring (host read in ring 0, program and erase in ring 1, maintenance in
ring 3) and the doorbell is rung separately, so a test can post a batch with
one doorbell. When a ring is full the model rings the doorbell and polls
``SQ_HEAD`` until a slot frees.

Completions are taken only on ``irq``. The service thread reads and clears
``IRQ_STATUS``, reads entries from ``CQ_HEAD`` for as long as their phase bit
matches the expected phase, hands each to the scoreboard, and then writes
``CQ_HEAD``. A missing interrupt therefore stalls the test until the watchdog
fires. Interrupt coalescing is set per test (``COAL_COUNT`` 4 and
``COAL_TIMER`` 400 by default).

APB transfers are driven on the falling clock edge and sampled on the rising
edge. An access may be started in the same cycle that ``rst_n`` rises, which
is how the tests make an access in the first cycle after a reset. Every
transfer must complete with at most one wait state.

Timing of the dies
------------------

To keep page transfers short the dies are told that their SDR minimums are
faster than ONFI timing mode 0, and the SDR register set is programmed to the
same values: ``tCS`` 4, ``tWP``, ``tWH``, ``tRP`` and ``tREH`` 2, ``tWHR``,
``tADL``, ``tWB`` and ``tRHW`` 8, ``tCCS`` 16, ``tRR`` 4, ``tCH`` 2. An SDR
byte then takes four cycles. Tests that run with ``use_ddr`` first issue
MODE_SWITCH to every channel and check ``CH_CTRL.DDR``, then issue TRAIN to
target 0 of every channel and check that ``CH_TRAIN`` reads FFh. The dies take tR 2,000
cycles, tPROG 6,000 and tBERS 12,000, and ``LTIM_TR``, ``LTIM_TPROG`` and
``LTIM_TBERS`` are set to the same values with a poll interval of 200 cycles.

AXI memory model
----------------

The AXI model stores host memory as 32-byte lines in an associative array.
A line that was never written reads as a hash of its address, so the
scoreboard can tell whether the block wrote a buffer. Per test it sets the
percentage of cycles with ``awready``, ``wready`` and ``arready`` high and with
a response offered, and the latency range of reads and write responses.
Write responses are returned in random order among those that are due, and
read beats are interleaved beat by beat among due bursts of different IDs.
Responses of one ID keep their order and the beats of one read ID are never
interleaved, as AXI4 requires.
An address range can be given a SLVERR or DECERR response. Write beats to
such a range are dropped, and read beats from it return the error code.

The model checks, with assertions and with its own bookkeeping, that:

* every burst is INCR, of size 32 bytes, at most 128 beats long, aligned to 32
  bytes and within one 4 KiB page,
* at most 32 reads and 32 writes are outstanding (the most seen on one ID is
  reported at the end of the test),
* the ``W`` beats of each burst number ``AWLEN + 1`` with ``WLAST`` on the last
  one only, with ``W`` allowed to run ahead of ``AW``,
* ``AW``, ``W`` and ``AR`` hold their payload until the handshake,
* no VALID or READY output of the block is high from the second reset cycle
  on.

Reference model and scoreboard
------------------------------

The reference model keeps the contents of every page that the test has
programmed or preloaded, keyed by LUN and row. A page that is absent is
erased. An erase removes every page of its block. The model predicts each
command when it is posted, in ring order, so a read posted behind a program
of the same page in the same ring expects the new data. Tests never post a
command whose outcome depends on the order between rings.

For a read the prediction gives, per selected codeword, whether it must pass,
must fail or may go either way, and the expected 4,224 information bytes. An
erased page is read back as all ones, which is not a codeword (every row
syndrome is all ones) and fails every sector CRC, so its codewords are
expected to be uncorrectable. A codeword with raw bit errors from the die
model's error positions may pass or fail, because the testbench has no
bit-exact model of the BF decoder. A codeword whose errors exceed 2,000 bits
must fail.

The scoreboard checks each completion entry:

* the CID belongs to a posted command that has not completed yet, and the
  ring matches,
* the status is one the model allows, and the reserved fields are zero,
* the uncorrectable mask lies between the model's must-fail and may-fail
  masks and agrees with the status,
* for every selected codeword that passed, the host data and metadata equal
  the model's bytes, and every sector's CRC in host memory matches zlib's
  ``crc32``,
* for every codeword that was not selected or was reported uncorrectable,
  neither its data buffer nor its metadata slot was written,
* for a program, the die holds four codewords that, descrambled, have a zero
  syndrome, correct sector CRCs, the posted data and metadata, and the same
  parity as the C encoder produces, and ``IN_PARITY`` equals the XOR flag,
* for an erase, every page of the block that the model had programmed is
  erased on the die.

The die models' command trace is drained every 1,024 cycles. Every array
program and erase in it must belong to a posted command that the model lets
reach the NAND (not INVALID, not HOST_BUS), and each command may use it once.

At the end of a test the scoreboard requires that every posted command
completed, ``TAGS_FREE`` reads 512, ``STATUS.IDLE`` is set, ``CQ_TAIL`` equals
the firmware's head, ``CMD_DONE_COUNT`` equals the number of entries taken
since the last global reset, the top checker has no open token, and neither
the die models nor the AXI model reported a protocol or timing error.

C reference
-----------

The LDPC encoder in ``mnf_dv.c`` is built at start-up from ``LDPC_COL`` in
the generated table and does not use the table's ``phi^-1``. It writes the
parity part of the parity-check matrix as a dense 3,072 by 3,072 bit matrix,
inverts it by Gauss-Jordan elimination, and encodes a codeword by
multiplying the information part's syndrome with the inverse. It also
checks the column weights. The syndrome check evaluates all twelve block rows
of the matrix, the scrambler follows the xorshift32 stream of
``interface.rst``, and the CRC functions call zlib.

Top checker
-----------

``mnf_top_chk`` is bound to ``mnf_top`` and uses its ports and the internal
streams ``tok``, ``dr0``, ``dr1`` and ``cwd``. Each property is written once as
a sequence or implication and once as a single expression over registered
history.

======================== ===========================================================
Property                 Rule
======================== ===========================================================
``a_one_ce``             at most one ``phy_ce_n`` low per channel
``a_reset_quiet``        from the second reset cycle on every CE_n, WE_n and RE_n is
                         high, CLE, ALE and the output enables are low, no AXI
                         VALID or READY is high, ``s_apb_pready`` and ``irq`` are low
``a_*_stable``           ``AW``, ``W``, ``AR`` and ``tok`` hold their payload until
                         the handshake
``a_dr0_synz``,          a decoder never reports PASS without SYNZ
``a_dr1_synz``
``a_entry_once``         every completion entry that is not INVALID closes an open
                         token of its tag
``a_token_bound``        a tag is not issued a third time while two of its
                         completions are outstanding
======================== ===========================================================

Running
=======

``make test-top`` builds the testbench from ``dv/tb/tb.f`` and runs every
entry of ``tests/cases/top_tests.list``. ``dv/run_test.sh`` does the same
into ``build/tb`` and takes test names, for example ``dv/run_test.sh -b
read_preload``. A test prints ``TEST <name> PASS`` and exits with status zero,
or prints ``TEST <name> FAIL`` and exits non-zero. The cycle watchdog,
``+max_cycles``, fails the test when it fires.

Use-case runs
-------------

``make uc1`` runs test ``uc1``, use case 1 of the requirements. The dies get
tR 20,000 cycles (50 us) and RBER 1e-3, the AXI model a read and write
latency drawn from 40 to 2,000 cycles, and submission ring 0 and the
completion ring 512 entries. Each LUN holds eight preloaded pages at random
rows. After bring-up and the switch to NV-DDR3 the test keeps three 16 KiB
single-plane reads queued on every LUN, posting each new one on a random LUN
below that depth, for 800,000 cycles (2 ms). Every completion goes through
the scoreboard as in any other test.

The user throughput counts 4,096 bytes for every codeword that passed in a
read completed within the last 600,000 cycles (1.5 ms). The run prints it
with ``PASS`` or ``MISS`` against 10.2 GB/s, and ``make uc1`` fails on a miss
or on any scoreboard error. It also prints, per BF decoder, the number of
jobs and the cycles with a job accepted on ``dj`` and its result not yet
taken on ``dr``, per codeword. That figure includes time a result waits for
rr, so it is an upper bound on the decoder's own cycles. Note that the
requirements' limit of 288 cycles is stated at RBER 2e-3, so uc1 prints the
figure without judging it.

``uc1_short`` is the same test over one eighth of the time, and runs in
``make test-top``. Its throughput figure is printed but not judged, because
most of its window falls in the ramp-up of the first tR.

``make uc2`` to ``make uc6`` print one line naming what is missing and exit
non-zero, because the design cannot run those use cases yet.

At present ``uc1_short`` stops on a die check (``column`` or ``busy_lun``)
in NV-DDR3 within the first 50,000 cycles for seeds 205, 206 and 207, and in
SDR (``+ddr=0``) at cycle 298,600 for seed 205. It is on the known-failures
list, and no throughput figure has been measured yet.

Test plan
=========

====================== ===================================================== =====================================================
Test                   Drives                                                Checks
====================== ===================================================== =====================================================
apb_regs               a read of ``ID`` in the first cycle after reset,      reset value of every register, field masks, byte
                       every register, masked fields, a partial-strobe       strobes, ignored writes to read-only and W1C
                       write, writes to read-only registers, 15 unmapped     registers, PSLVERR on every unmapped address
                       addresses
read_preload           eight pages encoded and scrambled by the C model and  data, metadata and CRC of every passing codeword,
                       loaded into dies on eight channels, read with full    untouched buffers of unselected codewords,
                       and partial masks, plus a read of an erased page      UNCORR with the full mask for the erased page
program_read           eight page programs over eight channels, reads of     codewords on the die (syndrome, CRC, data, parity),
                       the same pages behind two of them in the same ring,   new data for the reads behind the programs, data of
                       then a read of every page                             every read-back
erase_read             two programmed pages in each of four blocks, the      erase on the die, UNCORR with the read mask for the
                       erase of each block, reads of both pages, a new       erased pages, new data after the second program
                       program of one page and its read-back
invalid_desc           an unknown opcode, a read with an empty mask, a       INVALID status, no die program, untouched buffers
                       program with mask 3, a misaligned metadata pointer,
                       a misaligned scatter entry
cq_wrap                a completion ring of eight entries, coalescing of     every completion taken once across several wraps,
                       three, twelve single-codeword reads                   with interrupts
axi_errors             AXI back-pressure (55 %) and latency of 16 to 400     HOST_BUS for the failed commands, no die program for
                       cycles, scatter entries off the 4 KiB grid, DECERR    the failed programs, lenient data check (each line
                       on a program's data, SLVERR on a program's metadata,  untouched or correct) for the failed reads, normal
                       SLVERR and DECERR on two reads' destinations, then    checks for the rest, read-backs of every program
                       read-backs
global_reset           16 programs and 8 reads in flight, ``rst_n`` low for  first-cycle doorbell takes effect, ``ID`` reads
                       six cycles, a doorbell for three posted reads in the  right, ``CMD_DONE_COUNT`` and ``TAGS_FREE`` at reset
                       first cycle after reset, then setup, a RESET of       values, the three reads and the new traffic
                       every target and new programs and reads               complete with correct data
masks_all_luns         MODE_SWITCH on every channel, one program on each of  every LUN, every read mask 1 to 15, NV-DDR3 data
                       the 128 LUNs, one read each with masks cycling        path, INVALID for the illegal masks
                       through 1 to 15, a program with mask 7, a read with
                       mask 0
sdr_program_read       program_read with the channels left in SDR            as program_read
ddr_one_lun            NV-DDR3 with training, one program and one full read  trained taps inside the die model's windows on every
                       on one LUN                                            channel, die codewords and read data
ddr_two_luns           as ddr_one_lun on both LUNs of one target             as ddr_one_lun, with the two reads interleaved
ddr_one_channel        as ddr_one_lun on all 16 LUNs of one channel          as ddr_one_lun
ddr_read_bus_time      five reads of one preloaded page on an idle channel   read data, and the bus time of each read beside its
                                                                             data from the die trace (printed, budget 360 cycles)
ddr_lun_timeout        a program to a die whose tPROG outlasts               TIMEOUT, CH_STATUS bit of the LUN, LUN_FAILED for an
                       LTIM_TIMEOUT, then an erase of the same LUN           erase with no die erase
ddr_lun_timeout_reset  as ddr_lun_timeout, then a RESET of the target        CH_STATUS clear after the reset (known failure)
====================== ===================================================== =====================================================

Readings of the specification
=============================

These are the readings the reference model takes where ``interface.rst``
leaves room.

* A read of an erased page completes with UNCORR and every selected codeword
  in the uncorrectable mask. All ones is not a codeword, and ``interface.rst``
  gives erased pages no special outcome.
* ``IN_PARITY`` of a successful program equals its XOR flag.
* A write with a partial ``s_apb_pstrb`` changes only the bytes whose strobe
  is set.
* A descriptor with a misaligned pointer is INVALID only for READ and
  PROGRAM, the opcodes whose pointers are used. Other opcodes are not tested
  with misaligned pointers.
* The die models and the channel PHY model are not reset by ``rst_n``. After
  a global reset firmware sends RESET to every target that may have been
  busy.
* An access in "the first cycle after ``rst_n`` rises" has its APB setup
  phase in the first rising edge at which ``rst_n`` is sampled high.
* ``interface.rst`` allows "one burst per ID at a time" but also has the
  DMA write a codeword's data and metadata "under one AXI ID" and wait for
  "both B responses". The testbench follows the second rule and AXI4: one ID
  may have several bursts outstanding, and their responses return in order.
  The design was seen with two writes outstanding on one ID.

Known weaknesses
================

* The testbench has no bit-exact model of the decoders, so a codeword with a
  few raw errors is accepted either as passing with correct data or as
  uncorrectable. Only error-free and erased pages have an exact prediction.
* Recovery (retry ladder, soft read, rebuild), stripe parity, moves,
  suspend, cache and multi-plane grouping, channel soft reset, program and
  erase failures and timeouts have no top-level test yet.
* The coalescing rule is checked only indirectly: completions are taken
  on the interrupt alone, so a lost interrupt shows as a watchdog failure,
  but an early or extra interrupt is not flagged.
* Ordering between rings is not tested, and the read-after-program rule is
  tested only within one ring.

Status
======

The tests were run one by one against the design as it stood when this
testbench was written, built by Verilator with ``-CFLAGS -O0`` to shorten the
build. ``apb_regs``, ``invalid_desc``, ``read_preload``, ``program_read``,
``erase_read``, ``cq_wrap``, ``axi_errors`` and ``global_reset`` passed, and
``masks_all_luns`` failed (see below). The design simulates at about 500 cycles a second in that build,
and the whole list takes far longer than the ten minutes that CI aims at.
Most of the time is spent in the design's own logic.

Since read DQ training was added to bring-up, every test of the list except
``apb_regs``, ``global_reset`` and ``sdr_program_read`` runs in NV-DDR3. Every
test of the list was run one by one with the ``make`` build (``-CFLAGS -O1``)
and passed except ``ddr_lun_timeout_reset``, which is a known failure, and
``masks_all_luns`` took 144,323 cycles. ``ddr_one_lun``, ``ddr_two_luns``,
``ddr_read_bus_time``, ``masks_all_luns`` and both timeout tests were run on
the final design. The others were run on a build that differs from it only
in the order of two wire declarations and in formatting. ``global_reset`` stays in SDR
because its doorbell in the first cycle after reset reaches dies that are
still in NV-DDR3 mode while the block is back in SDR, and a die must be reset
before the block can talk to it again.

Open failures
=============

No top-level test is open. ``masks_all_luns`` used to hang in NV-DDR3 for
two reasons in the channel. Every channel read its status bytes through
untrained delay taps, so RDY was never seen, and bring-up now runs TRAIN after
MODE_SWITCH. With training in place, a plain 00h after the other LUN's 78h
returned that LUN's page and ran past its end, and the channel now sends
06h-E0h in that case (``ddr_two_luns`` covers it).
