=====================
Top-level testbench
=====================

The top-level testbench drives ``mnf_top`` the way firmware and a host would,
and checks every completion against a transaction-level reference model
written from ``interface.rst``. The design is connected to eight channel
models (``mnf_nand_chan_model``, described in ``nand_model.rst``), an AXI4
memory model over a sparse host memory, and a firmware model that owns the
APB port. The reference model and the scoreboard are SystemVerilog classes.
The codeword arithmetic (LDPC encoder, syndrome, scrambler, CRC and the
bit-flipping decoder) is C called over DPI.

Structure
=========

=============================== ===================================================
File                            Content
=============================== ===================================================
``dv/tb/tb_top.sv``             clock (400 MHz), reset, ``mnf_top``, the eight
                                channel models, the AXI model, the cycle watchdog
                                and the test selector
``dv/tb/tb_tests.sv``           included into ``tb_top``: die timing, the common
                                steps (``bring_up``, ``switch_to_ddr``,
                                ``make_read``, ``make_program``), the dispatch to
                                the test groups and the end-of-test checks
``dv/tb/tests_basic.svh``       the tests of the first landing
``dv/tb/tests_ddr.svh``         NV-DDR3 tests
``dv/tb/tests_ecc.svh``         decoder outcome tests at raw bit error rates
``dv/tb/tests_random.svh``      random traffic tests
``dv/tb/tests_uc.svh``          use-case runs
``dv/tb/tests_xor.svh``         stripe parity tests
``dv/tb/tests_rr.svh``          read recovery tests
``dv/tb/tests_move.svh``        relocation tests, described in the Relocation
                                section of the units
``dv/tb/tests_cb.svh``          copy-back move test
``dv/tb/tests_fail.svh``        program failures in cache chains, staging for a
                                failed LUN, suspend of a chain's last page
``dv/tb/tests_ver.svh``         lost soft reads, suspend with every deadline armed,
                                program groups on both LUNs of a target
``dv/tb/tests_ptr.svh``         misaligned pointers of every opcode beside aligned
                                twins
``dv/tb/mnf_tb_pkg.sv``         constants, DPI imports, host memory, AXI model
                                settings, the codeword, page and command classes
``dv/tb/mnf_tb_ref.svh``        reference model and scoreboard, included into the
                                package
``dv/tb/mnf_tb_fw.svh``         firmware model, included into the package
``dv/tb/mnf_axi_mem.sv``        AXI4 subordinate with its protocol assertions
``dv/tb/mnf_tb_if.sv``          APB interface used by the firmware model
``dv/checkers/mnf_top_chk.sv``  concurrent assertions bound to ``mnf_top``
``dv/c/mnf_dv.c``               LDPC encoder and syndrome, scrambler, zlib CRC,
                                the decoder model call and the checker's distance
``dv/c/mnf_bf_model.c``         bit-exact C model of ``mnf_bf``, shared with the
                                unit testbench
``dv/tests/cases/*.list``          test names with fixed seeds, known failures
=============================== ===================================================

Each group file defines ``<group>_defaults(name)``, which sets the cycle
budget, bus mode and scale of its own tests and returns 0 for any other name,
and ``<group>_run(name, found)``.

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
* at most 32 reads and 32 writes are outstanding, counted in bursts from the
  address handshake to the B response or to the last R beat (the most seen on
  one ID is reported at the end of the test, and one error is counted each
  time either count passes 32),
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

A read is predicted when it completes, because only then does the die
hold the page the read found. The model first checks that the die still
holds the page it expects (programmed with the model's data, or erased). It
then takes the bytes that a read at the default offset returns, raw bit
errors included, from ``predict_read`` of the die model, descrambles each
selected codeword and runs the C model of the bit-flipping decoder on it
with ``BF_MAX_ITER`` and the command's CRC setting. The decoder model gives
pass or fail, the corrected 4,224 information bytes and the iteration count
of each codeword, and the scoreboard expects exactly that:

* a passing codeword is written to the host with the model's corrected
  bytes, so a miscorrection that the model makes must be made by the design
  too,
* a failing codeword is in the uncorrectable mask and its buffers are
  untouched,
* the completion's ``ITER`` is the highest count over the selected
  codewords, capped at 127,
* commands without decoding report ``ITER`` 0.

An erased page reads as all ones, which descrambled is random, so its
codewords are decoded like any other and fail on their CRCs. For example, a
codeword with 81 raw errors that the model corrects in three iterations must
reach the host with the written data, and its read must report an ``ITER`` of
at least 3.

A codeword that fails its first decode on a command that may enter recovery
(no ``NO_RCV`` flag and a nonzero ``RR_CTRL``) is taken through the recovery
steps by the model, as described under `Recovery`_. The outcome is left open
in two cases only. A read of a page whose content the model lost
(a program cut by a global reset) may pass or fail and is checked by its
sector CRCs only. Which of the two decoders takes a codeword does not matter,
because both follow the same rule with the same ``BF_MAX_ITER``. A read whose
page changed on the die before it completed is left open as well and
counted, and the ECC and recovery tests fail when that count is not zero.

The scoreboard checks each completion entry:

* the CID belongs to a posted command that has not completed yet, and the
  ring matches,
* the status is one the model allows, and the reserved fields are zero,
* the uncorrectable mask equals the model's, or lies between its must-fail
  and may-fail masks where the outcome is open, and agrees with the status,
* ``ITER`` as above,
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

Recovery
--------

The model predicts each recovery step from what the die returns at that
step's read offset. The die's error model (``nand_model.rst``, Bit errors)
moves the read level with P1 of the read-offset feature, so the model reads
the codeword again with ``predict_read`` at the offset of each step,
descrambles it and decodes it.

#. Retry ladder, when ``RR_CTRL.RETRY`` is set. For level ``n`` from 0 to
   ``RR_LEVELS - 1`` the codeword is read at P1 of ``RR_LEVELn`` and decoded
   with the BF model. The first pass ends the recovery.
#. Soft read, when ``RR_CTRL.SOFT`` is set. The codeword is read at P1 of
   ``RR_SOFT0``, ``RR_SOFT1`` and ``RR_SOFT2``, and the three descrambled
   reads go to the min-sum model with ``RR_LLR_TABLE``, ``MS_MAX_ITER`` and
   ``MS_NORM``, with the CRC check unless ``NO_CRC`` is set.
#. Rebuild, when ``RR_CTRL.REBUILD`` is set and the read has its XOR flag.
   The same codeword of every other die in the descriptor's stripe mask is
   taken from die 0 up, read from the die model at ``RR_DEFAULT`` and
   decoded with the BF model, with the CRC check off for the parity page. A
   member that fails that decode goes through steps 1 and 2 as above, never
   through a nested rebuild, and its ladder and soft reads count in the die
   trace checks like those of the read itself. The first member that is
   still uncorrectable ends the rebuild. Otherwise the XOR of the members'
   information bytes passes when zlib's CRC-32 matches all eight sectors,
   and it is the expected data. ``member_fixed`` of ``rec_model`` counts
   the members by the step that decoded them.

Otherwise the codeword is uncorrectable, its bit is in the mask and its
buffers must be untouched. A codeword that passes a step must reach the host
with the bytes of that step's decode. The completion's ``ITER`` is the
highest count of every decode the command ran, the failed first pass and
failed steps included, capped at 127.

A test can also tell the model that the recovery reads of a LUN will end
without data (``lost_status`` of ``rec_model``, set to TIMEOUT, ABORTED or
LUN_FAILED). A codeword of that LUN that fails its first decode, while a
recovery step that reads the die is on, is then expected to end its command
with that status. It is not in the uncorrectable mask, its buffers must be
untouched, and ``ITER`` is that of its first decode.

The min-sum model (``mnf_ms_model.c``) keeps its codewords in private slots.
``dv/c/mnf_rec.c`` compiles its own copy of that file under other function
names and loads the three reads into a slot, so the decoder arithmetic is the
model's and is not duplicated.

The recovery tests take their pages from four kinds: clean (scale 1, no
drift), drifted (scale 1 to 1.75, drift of 3 to 8 steps either way), noisy
(scale 4 to 8) and dead (scale 14 to 19). Drifted pages fail the first
decode and most are fixed by a ladder level, noisy ones need the soft read,
and dead ones end uncorrectable. Every test posts its reads in NV-DDR3 with
``RR_DEFAULT`` 0, soft offsets 0, -4 and +4 and the LLR table ``0xe69a6b``.
That table is symmetric (entry ``7 - i`` is entry ``i`` with the other sign)
because descrambling inverts the three reads of about half the bits. The
tests also check in the die trace that each ladder step set its own level
exactly once per codeword, that each soft read set both outer offsets, and
that every LUN was left at ``RR_DEFAULT``.

C reference
-----------

The decoder model is ``mnf_bf_model.c``, the bit-exact model that the unit
testbench of ``mnf_bf`` also uses, written from the decoding rule in the
decoder's unit document. ``mnf_dv_bf_decode`` loads a codeword into a slot of
its own and returns the result fields and the decisions.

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
``a_dr_syndrome``        every result with PASS or SYNZ comes from a codeword:
                         its written-back information, encoded by the C
                         encoder, differs from the received word in at most
                         ``FLIPS`` bits
``a_dr_streams``         each result has its job, 144 loaded words at the
                         job's addresses and 132 written words at offsets 0 to
                         131 in order
``a_entry_once``         every committed completion entry that is not INVALID
                         closes an open token of its tag
``a_token_bound``        a tag is not issued again before its entry is committed
``a_cq_restart``         no completion burst starts after a completion write
                         error while a burst in flight at the error is
                         unanswered
======================== ===========================================================

The distance check does not use the decoder's flag. The decoder writes back
only words 0 to 131, so its parity decisions cannot be seen on the buffer
port. Exactly one codeword carries the written information, its encoding,
and a decoder that ended on a zero syndrome has reached it from the received
word by flips, so the two differ in at most ``FLIPS`` bits. The checker takes
the received word from the decoder's read responses and the decisions from
its write requests, both on the buffer ports inside ``mnf_top``, and calls
the C encoder when the result is accepted. A result with ``FLIPS`` saturated
at 4,095 is skipped here and is left to the full syndrome check below.

The completion checks follow the commit point of the interface (Completion
write errors). The checker pairs every ``W`` burst with its address in
``AW`` order, keeps the bursts of write IDs 0 and 1 with their entries, and
commits a burst's entries when it and every older completion burst have an
``OKAY`` response. An error response voids the failed burst, every
completion burst issued after it and any that starts within the two cycles
before ``STOPPED`` is set, because the block writes those entries again. An
entry crossing ``cwd`` is therefore not a completion. For example, with four
entries in one burst and an ``SLVERR`` on the second slot, none of the four
closes its token until the rewritten burst is answered ``OKAY``.

Full syndrome checkers
----------------------

A decoder can pass the distance check with a final decision whose parity
columns are wrong, so two more checkers compute the syndrome of all 144
columns of every final decision with the matrix of ``dv/c/mnf_ldpc_tables.h``
(``mnf_dv_synd_word`` and ``mnf_dv_synd_weight`` in ``mnf_dv.c``), never with
the RTL's tables.

``mnf_bf_synd_chk`` is bound to each ``mnf_bf``. It keeps a shadow of the
five codeword memories from the write ports of ``mnf_bf_mem`` (one lane per
load write, four lanes per decision write). When the write-back engine
releases a memory (``release_valid`` of ``mnf_bf_wb``) the memory's 144
columns are the final decision, and the checker copies them. It pairs the
copy with the next result on ``dr`` and the 132 words the decoder wrote to
the buffer for it.

``mnf_ms_synd_chk`` is bound to ``mnf_ms``. The write-back engine of the
min-sum decoder reads all 144 final columns (``mem_re`` and ``mem_addr`` of
``mnf_ms_wb``, with the decisions on ``p_sign`` one cycle later), and the
checker collects them together with the words written to the buffer. A
result with ``ITER`` 0 takes its decisions from the channel memory
(``hd_rdata``) instead.

============================ ===================================================
Property                     Rule
============================ ===================================================
``a_pass_zero_syndrome``     a result with ``PASS`` has a final decision of
                             syndrome weight zero
``a_synz_matches``           ``SYNZ`` is set exactly when that weight is zero
``a_writeback_final``        the information words written to the buffer are
                             columns 0 to 131 of that decision
``a_release_order``,         the memory released (BF) or the columns read and
``a_writeback_stream``       the words written (min-sum) belong to the job of
                             the result
============================ ===================================================

Both checkers print how many results they checked at the end of a run, so a
test whose decoders were never checked can be told from one that passed.

Wait checker
------------

``mnf_wait_chk`` is bound to ``mnf_top`` and times the waits listed under
"Wait bounds" in the specification, from the unit streams and the
configuration nets of the top. Each wait has its own assertion
(``a_wait_lun_op``, ``a_wait_unit``, ``a_wait_staging``, ``a_wait_parity``,
``a_wait_recovery``, ``a_wait_bf``, ``a_wait_ms``, ``a_wait_dma``,
``a_wait_sched``, ``a_wait_parity_members`` and
``a_wait_recovery_context``), and its message names the LUN, tag or
decoder, the cycles waited and the bound. The host latency ``L`` of those
bounds is 4,000 cycles plus the longest host wait that the checker has seen
since reset on the AXI ports (a beat offered and not taken, a write burst
without its BVALID, an open read without RVALID), so a legal host stall
raises the bounds instead of firing them.

A command in sched is followed by its tag from ``tok`` to the first ``lop``
of that tag, its part on ``prt_sched`` or ``prt_buf``, or a ``std`` with
``ERR``. The checker counts, per waiting command, the commands that may go
before it (see the specification), and it sweeps the waiting commands every
16 cycles, so a bound is seen up to 16 cycles late. A recovery context starts
at the ``dmo`` with ``DROP`` that frees the unit of a failed first decode,
and ends at the codeword's ``dmo`` without ``DROP``, at a part from rr with
its ``UNC`` bit, or at a part from rr with no ``UNC`` bit and a status other
than OK, which ends the oldest context of that tag. Moves are not followed,
because their codewords never go out on ``dmo``.

A MOVE counts the queued commands of every channel at its token, as well as
every later token. A REGEN_PARITY token is counted as a later token of its
channel but is not timed itself, because it ends in rr. Recovery reads of a
move are not timed, since the specification leaves them unbounded. The
checker keeps the longest wait of each kind since reset (``peak_lun_op`` to
``peak_recovery_context``), the largest bound that a command in sched was
given (``peak_queued_bound``) and how many commands, parity pages, recovery
reads and recovery contexts it has timed to their end, for tests that print
them.

Running

``make test-top`` builds the testbench from ``dv/tb/tb.f`` and runs every
entry of ``dv/tests/cases/top_tests.list``. ``dv/run_test.sh`` does the same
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
rr, so it is an upper bound on the decoder's own cycles. The requirements'
limit of 288 cycles is stated at RBER 2e-3, so ``make uc1`` also runs
``uc1_bf``, the same traffic at RBER 2e-3 beside ``uc1``, which judges each
decoder's figure against 288 and fails the target on a miss.

``uc1_short`` is the same test over one eighth of the time, and runs in
``make test-top``. Its throughput figure is printed but not judged, because
most of its window falls in the ramp-up of the first tR.

``uc2`` sets tPROG to 120,000 cycles (300 us) and tBERS to 800,000 (2 ms)
and writes in batches of one stripe group, four LUNs of every channel (32
dies). Each die of the group gets a four-plane program of its next page
with the XOR flag, plane ``p`` naming context ``4(g mod 2) + p`` of group
``g``, and the last die of the group gets the four PROG_PARITY commands.
Groups follow each other round-robin, so two groups fill their stripes while
the other two program. Before a batch the firmware model waits until
``SQ_HEAD`` of ring 1 has passed the PROG_PARITY commands last posted into
the group's four contexts, polls XOR_CTX_FREE until those contexts are free,
and waits for 140 free tags. The head check matters because a context still
reads free before q has fetched the previous group's members, and new
members fetched after that group's PROG_PARITY complete with INV_CTX. For every 64 four-plane program groups it posts one four-plane
erase to a die of the batch just posted, and that die sits out its group's
stripes until the erase completes, so such a stripe has 31 dies. The user
throughput counts 16 KiB for every member program completed with OK in the
last 600,000 cycles, and is printed against 85 % of the 11.02 GB/s bus
bound. ``make uc2`` fails on a miss or on any scoreboard error. Seed 301
ran to its end without a scoreboard error and printed 3.88 GB/s (35.2 % of
the bound), a miss. Only five groups were posted in its 800,000 cycles.
``uc2_short`` runs a quarter of the time and is not judged.

``make uc5`` runs use case 5, 256 moves over all LUNs at RBER 1e-3, and
reads every destination back.

``make uc6`` runs use case 6 on seeds 601, 602 and 603 side by side. The
block starts from random register contents (the build uses
``--x-initial unique`` and the run ``+verilator+rand+reset+2`` with the
seed), and each channel's PHY model gets random skew windows of 3 to 7 taps
per DQ bit. The test resets all 64 targets in SDR, reads every parameter
page and checks its three copies for the ONFI signature, a CRC-16 computed
in the test and the die's contents, switches every channel to NV-DDR3, trains
it and checks the taps against the windows and the timing-mode feature (20h)
with Get Features. Then it runs 32 reads with random masks and 32 programs
with their read-back. 20,000 cycles into that traffic one channel, drawn
from the seed, gets a soft reset (``CH_CTRL.RESET``). Its commands in flight
may end OK or ABORTED, at least one must end ABORTED, and every command of
the other seven channels must end exactly as the model predicts. The channel
is then trained again. Each seed prints one ``UC6 seed`` line, and the
target fails when any seed fails.

Use case 3
----------

``make uc3`` runs tests ``uc3_64``, ``uc3_256`` and ``uc3_512`` on two seeds
each (331 and 334, 332 and 335, 333 and 336), three runs at a time,
one for each mix of the requirements. We read the mixes as the specification
does: a read is one 4 KiB codeword, P is a four-plane program group and E a
four-plane erase group. The dies get tR 50 us, tPROG 300 us and tBERS 2 ms,
RBER 1e-3, and the AXI model a latency of 40 to 400 cycles. Suspend is on
with the reset values of ``SUSP_MIN_TIME``, ``SUSP_MAX_COUNT``,
``SUSP_READS`` and ``AGING_LIMIT``.

The test keeps 80 program groups in flight on LUNs that have none, each
group on the next page of blocks 0x100 to 0x103 of its LUN. For every group
it posts reads in the mix's ratio (1, 4 or 8 per group) of preloaded pages
in blocks 0x200 to 0x203 of random LUNs, each with one random codeword, and
after every 64th group an erase group of fresh blocks from 0x300 on a random
LUN. Writes carry no XOR flag. The run lasts 800,000 cycles (2 ms) and
every completion goes through the scoreboard.

The figures are taken after a warm-up of 200,000 cycles:

* the 99th percentile of read completion latency, from the posting of a
  read to the firmware taking its completion, over the reads posted after
  the warm-up, against 150 us,
* the write throughput, 16 KiB for each program completed after the
  warm-up. The test prints it, and ``make uc3`` divides it by the figure in
  the ``UC2 user throughput`` line of ``build/tb_top/uc2.log`` and judges
  the ratio against 70 %. Without that log the ratio is ``NOT JUDGED`` and
  the target fails, so ``make uc2`` must run first,
* the bus time of each read beside its data beats, from the die trace,
  against the 0.9 us budget, printed next to the perf monitor's figure
  with suspend and resume,
* the number of suspends and resumes the dies saw in the window.

For the bus time the dies log every chip-enable phase (``TR_BUS``, turned
on by ``nand_cfg().trace_bus``) with its first and last cycle, its data
bytes, its first opcode and the LUN selected at its end. A read owns the
phase that holds its 30h and every later phase charged to its LUN up to the
one that ends its data burst, which covers its command, its status polls,
its output command and the preamble of its output. We take off its data
beats (four bytes a cycle) and skip program, erase, suspend, resume,
feature, reset and training phases, because those belong to other
operations even when the die charges them to the read's LUN. A phase in
which another LUN's program data and our poll share one chip-enable low
stretch is dropped rather than split. Each suspend phase, the polls that
follow it up to the first read's command, and the matching resume phase are
added up and divided among all reads of the window, which is each read's
share when every suspension serves at least one read. Reads of a cache-read
chain (31h) are not counted, and the line gives their number. ``uc3_short``
runs the 1:64:512 mix for a quarter of the time, with no warm-up and
without judging, to check the figure code.

Suspend, barrier and multi-plane tests
======================================

These tests are in ``tests_susp.svh`` and run in NV-DDR3. Unless a test
says otherwise, the dies take tPROG and tBERS of 60,000 cycles so that reads
arrive while a write runs, and ``CTRL.SUSPEND_EN`` is set. A test starts
the write, waits until the die trace shows its confirm, and only then posts
its reads, so the reads are fetched after the write. Every completion goes
through the scoreboard as usual. The suspend rules are checked from the die
trace: for each write, the suspends and resumes that the die saw between
its confirm and the end of its array operation, and the page reads inside
each suspension.

======================= ================================================ ================================================
Test                    Drives                                           Checks
======================= ================================================ ================================================
susp_program_read       ``SUSP_MAX_COUNT`` 2, ``SUSP_READS`` 1: a        one read per suspend, at most two suspends, a
                        program, then three reads of other pages of      resume for each, no read outside a suspension,
                        the same LUN                                     the served reads complete before the program and
                                                                         the third after it
susp_erase_read         the same with an erase                           the same
susp_many_reads         ``SUSP_MAX_COUNT`` 1, ``SUSP_READS`` 4: four     one suspend serving all four reads
                        reads behind a program
susp_min_time           as susp_program_read, ``SUSP_MIN_TIME`` 4,000    every suspend at least ``SUSP_MIN_TIME`` cycles
                                                                         after the die's confirm
susp_erase_min_time     the same with an erase                           the same
susp_resume_idle        one read of another page, then a read of the     one suspend, one read inside it, the resume
                        page under program                               within 2,000 cycles of that read's data, the held
                                                                         read after the program
susp_held_read          ``SUSP_MIN_TIME`` 0: three reads of the page     no suspend, every read after the program, new
                        under program                                    data
susp_program_aging      ``SUSP_MIN_TIME`` 0, ``AGING_LIMIT`` 20,000:     the program's data starts within the limit plus
                        three reads, a program, 40 reads, one LUN        one read and one staging (33,368 cycles of the
                                                                         doorbell), and it is never suspended
susp_erase_aging        the same with an erase                           the same, from the erase confirm
susp_mode_switch        a program suspended for a queue of reads, then   the LUN resumes, the program ends, Set Features
                        MODE_SWITCH of its channel, then reads and a     goes to all eight targets after that, no
                        program of other LUNs of that channel            suspend behind the switch, every queued command
                                                                         completes with OK
susp_dr6_cache_program  eight programs of consecutive pages of one       cache programs (15h) on the die, no
                        LUN, reads to it and its channel neighbours      ``cache_hazard``, no hang
susp_dr14_cache_suspend the same with ``SUSP_MIN_TIME`` 0                as above, and no suspend while a 15h page is
                                                                         open in the cache register
susp_cache_read         sequential reads of one LUN around a program     a suspend for the reads, and cache reads on the
                        of that LUN, ``SUSP_READS`` 2                    die, so that one is pending at the suspend
susp_mp_other_lun       suspend off: two four-plane erase groups and     four-plane programs and erases on the die, no
                        four four-plane program groups on one LUN,       address or data of the other LUN inside a group
                        24 reads on the other LUN of its target          (die checks ``multi_lun``)
cache_read_seq          six reads of consecutive pages of one LUN,       one 30h, five 31h and one 3Fh on the LUN, rows
                        queued together, two reads of the other LUN of   sensed in the posted order, every read OK
                        the target beside them
cache_read_random       the same with scattered rows and codeword masks  the same
                        with holes
cache_program           eight programs of consecutive pages of one LUN,  at least seven 15h on the LUN, every page read
                        queued together, then reads of them              back as programmed
======================= ================================================ ================================================

The aging bound is the limit, one read already running (tR and one
codeword, 3,152 cycles) and two passes of a page at four bytes a cycle for
staging, plus 1,000 cycles of dispatch and fetch.

The die's ``multi_lun`` check covers every address cycle of the other LUN
from a group's first 80h to its 10h or 15h. The die also fails a data byte
of the other LUN in that span, which catches an output resumed with 00h
without an address.
The die model's self-test (``make test-models``) passes with the phase
record and the data check added.

Suspend bound tests
===================

These tests are in ``tests_bound.svh`` and run in NV-DDR3 with tR 8,000
cycles, tPROG 200,000 and tBERS 400,000, ``LTIM_TR``, ``LTIM_TPROG`` and
``LTIM_TBERS`` set to match, ``SUSP_MIN_TIME`` 2,000 and suspend on. Each
builds one case in which the scheduler rules 3 and 4 let a running write be
suspended, or not, and checks the completion time of a read (from posting
to the firmware taking its completion) against the bound of the
specification (Scheduler rules, Writes that cannot be suspended), with the
read's own service added:

================ ============================================================
Term             Cycles
================ ============================================================
suspend          one RESUME and Ts, so tSUS of the die (4,000) +
                 2 x ``LTIM_POLL`` + 200
read             tR + ``LTIM_POLL`` + 1,152 (one codeword on the bus) +
                 5,260 (BF wait bound) + 1,000 (fetch, DMA, completion)
chain, n planes  the larger of ``SUSP_MIN_TIME`` and ``CACHE_LEAD``, then
                 suspend and read. ``CACHE_LEAD`` is not a register yet, so
                 we take n x 7,000 from the specification's example of
                 28,000 for four planes
================ ============================================================

With the testbench's ``LTIM_POLL`` of 200 the suspend term is 4,600 cycles
and the read term 15,612. A read that waits for a whole tPROG misses every
bound by more than 100,000 cycles.

====================== ================================================ ================================================
Test                   Drives                                           Checks
====================== ================================================ ================================================
bound_aged_program     ``AGING_LIMIT`` 4,096: three reads, a program,   the program went out past the limit and before
                       a read fetched 1,000 cycles later, and a probe   the later read, at least one suspend, the later
                       read once that one is done                       read within ``SUSP_MIN_TIME`` + suspend + read
                                                                        of the confirm, the probe within suspend + read
                                                                        and before the program completes
bound_aged_erase       the same with an erase                           the same
bound_cache_empty      three programs of consecutive pages of one LUN,  the first page went with 15h, a suspend of it,
                       a probe read 4,000 cycles after the first 15h    the probe sensed inside its array time and
                                                                        within suspend + read, no ``cache_hazard``
bound_chain_staged     three four-plane groups on one LUN, a probe      the first group went as a four-plane 15h, the
                       read once the first plane of the second group    second group loaded no earlier than the lead of
                       has been loaded                                  four planes before the first group's expected
                                                                        end and with four planes, the probe posted
                                                                        before its confirm and done within the chain
                                                                        bound of four planes, no ``cache_hazard`` or
                                                                        ``multi_lun``
bound_cache_handed     three programs of consecutive pages of one LUN,  the first page went with 15h, the probe posted
                       a probe read when the AR of the second page's    before the second page's load and done within
                       last codeword goes out                           the chain bound of one plane, no
                                                                        ``cache_hazard``
bound_max_count        ``SUSP_MAX_COUNT`` 2, ``SUSP_READS`` 1: a        exactly two suspends, the first two reads
                       program, then three reads one after another,     within suspend + read, the third sensed after
                       each posted when the one before is done          the program's array end and done within
                                                                        ``LTIM_POLL`` + read of it
====================== ================================================ ================================================

The read in ``bound_cache_handed`` is aimed at the moment the next page
leaves buf for seq. From the ports we cannot tell whether it reached sched
before or after that moment, only that it came before the load began.

Results
-------

The tests were run on the design as it lands, one seed each (the seed in
``top_tests.list``). ``susp_held_read``, ``susp_resume_idle``,
``susp_program_aging``, ``susp_erase_aging`` and ``susp_mode_switch`` pass.
``susp_program_read``, ``susp_erase_read`` and ``susp_many_reads`` were run
in an earlier build in which they also checked the minimum time, and every
other check of theirs passed. The minimum time now has tests of its own,
``susp_min_time`` and ``susp_erase_min_time``, with the same stimulus, and
in ``make test-top`` after integration ``susp_program_read``,
``susp_erase_read`` and ``susp_many_reads`` pass and the two split tests
fail on the minimum time. The minimum time check failed in
that earlier build, because the scheduler counts ``SUSP_MIN_TIME`` from the LUN
operation rather than from the start of the operation on the die. With
4,000 the die saw a program's suspend 109 cycles after its 10h, since the
page transfer counts toward the minimum, and an erase's suspend 3,982
cycles after its D0h. In ``susp_mode_switch``
the barrier resumed the suspended LUN before it had served a read, which
the barrier rule allows.

``susp_mp_other_lun`` passes (seed 409). All four program groups and both
erase groups reach the die with four planes, because a program that would
open a group now waits for the read of the other LUN to finish rather than
going alone. The two cache program tests
fail only because no 15h reaches the die while cache program is not built,
and ``susp_cache_read`` only because no 31h does while cache read is not
built. In ``susp_cache_read`` the program was suspended twice and served
two reads each time.

Use case 3 has no figure yet. At 1:64:512 (seed 333) an earlier revision
completed a read of one codeword UNCORR with ``ITER`` 20 where the decoder
model passes it at 2, and ``a_final_has_op`` of the sched checker then
stopped the run at cycle 203,700. On this revision the run reaches cycle
297,186 with every completion as the model predicts and stops on
``a_final_has_op`` alone. The die log (``+nand_trace``) shows the case on
channel 6, target 4, LUN 1: its four-plane program ended on the die at cycle
261,464, while seq had not polled the LUN since cycle 258,909. A SUSPEND
reached the LUN at 263,940 (the die logged nothing to suspend), a read of
row 201EAh was served inside the supposed suspension, and the RESUME at
292,537 found nothing to resume. The LUN's last bus phases before the
assertion were a status poll at 293,770 and a 00h at 294,132.
``holes_susp_late`` drives reads into programs so that such late suspends
happen on purpose.

At 1:64:256 (seed 332) program groups never completed, and the
run stopped on the missing completions after it ended, before it printed
its figures. The test now prints the figures before it waits for the
writes, but that version has not been run. At 1:64:64 the test was not run.

Cache-program group chains
==========================

These tests are in ``tests_cp.svh``. They chain four-plane program groups
with 15h and run in NV-DDR3 with ``CACHE_PROG`` and suspend on. The dies
take tR 8,000 cycles and tPROG 40,000, with ``LTIM_TR`` and ``LTIM_TPROG``
set to match, ``SUSP_MIN_TIME`` is 2,000 and ``CACHE_LEAD`` 28,000, the
specification's figure for a four-plane group. tPROG is short so that a run
stays within CI's time, yet it puts every lead point 12,000 cycles into the
running group. Two tests need the next group confirmed well before the
running one ends, and they set ``CACHE_LEAD`` to 36,000. Group g of a chain
is page g of blocks E0h to E3h, one block per plane, and the 16 programs of
four groups are posted plane by plane so that sched can group them.

Every test checks the chain on the die trace. Every group but the last goes
as one four-plane 15h group, and the last goes with 10h once the group ahead
of it has ended. A group behind a running 15h group starts staging (the
first AR of its first codeword) no earlier than the running group's lead
point, its confirm plus tPROG less ``CACHE_LEAD``, and its load starts
before the running group ends. A suspension only moves the lead point
later, so the check holds in the tests with reads as well. The die must
raise no ``cache_hazard`` and no ``multi_lun``, every program completes as
the reference model says, the scoreboard compares every programmed page on
the die with the model, and one page of every group is read back through
the model.

Read latency
------------

A read posted into a chain must complete within the bound of the
specification (Cache program and suspend, Writes that cannot be suspended).
We add the read's own service and use the suspend and read terms of the
suspend bound tests, 4,600 and 15,612 cycles. Before the running group's
lead point no page is staged, loaded or in the cache register, and the
queued read keeps the next group from staging, so only a suspend is in the
way, which gives 20,212 cycles. In the other phases the next group is
completed and moved to the array first, so the read waits for at most
``CACHE_LEAD``, one ``LTIM_POLL`` for the poll that sees the running group
end, ``SUSP_MIN_TIME`` of the next group, a suspend and the read. That is
50,412 cycles with a lead of 28,000 and 58,412 with 36,000.

Tests
-----

=================== ==== ================================================ ================================================
Test                Seed Drives                                           Checks
=================== ==== ================================================ ================================================
cp_chain_one_lun    1200 four groups on one LUN                           the chain rules, three 15h groups and a 10h,
                                                                          every program OK
cp_chain_two_luns   1201 three groups on each LUN of one target           the chain rules on each LUN, the two chains
                                                                          overlap in time, every program OK
cp_read_before_lead 1202 three groups, a read 4,000 cycles after group    the read came before the lead point, group 0
                         0's 15h                                          was suspended and the read sensed inside its
                                                                          array time, within 20,212 cycles
cp_read_staging     1203 three groups, a read at the first AR of group 1  the read came before group 1's load, within
                                                                          50,412 cycles
cp_read_first_plane 1204 three groups, a read at the 11h of group 1's     the read came before group 1's 15h, within
                         first plane                                      50,412 cycles
cp_read_after_15h   1205 ``CACHE_LEAD`` 36,000, three groups, a read at   the read came before group 0 ended, no suspend
                         group 1's 15h                                    while group 1 waited in the cache registers,
                                                                          within 58,412 cycles
cp_group_fail       1206 three groups on each LUN of one target. Plane 1  the die fails exactly the three groups, every
                         of LUN 0's group 0 fails (FAILC at the next      plane of them completes PROG_FAIL and stays
                         group's RDY) and plane 3 of its 10h group 2      erased, the other groups are OK
                         (FAIL), plane 0 of LUN 1's group 1, the last
                         15h group, fails (FAIL at ARDY)
cp_chain_reset      1207 ``CACHE_LEAD`` 36,000, three groups, a channel   group 0 still in the array at the reset, all
                         reset at group 1's 15h, then a retrain and one   twelve programs ABORTED and erased on the die,
                         group of the same rows                           the new group OK
=================== ==== ================================================ ================================================

In each read test the read must also not reach the die inside an open
group. The reset test expects group 2 ABORTED as well, because the last
group of a chain waits in sched for the final event of the group ahead of
it, and sched drops a queued command at a channel reset.

Die model of chained groups
---------------------------

The die takes a group behind a 15h as ONFI describes multi-plane cache
program. The planes of a group go 80h, address, data and 11h, each with
tDBSY busy, and the last plane ends in 15h or 10h. A group confirmed while
the array is busy waits in the cache registers with RDY low, and it moves to
the array when the running group ends. RDY then returns after tCBSY with
ARDY low. FAIL moves into FAILC as a group enters the array, and a failing
plane fails its whole group, which stays erased. A 15h group with empty
cache registers can be suspended, and after tSUS the die shows RDY, ARDY and
SUSP. It then takes page reads, and the resume holds RDY low until the group
has ended.

The die raises ``cache_hazard`` for a read confirm or a suspend while a cache
register holds a page that has not moved to the array (an open 80h, a group
partly loaded, or a 15h group waiting), and for an 80h onto a plane whose
confirmed page still waits. A suspend is flagged there because the
reads of the suspension would pass through those registers into the
program. The die also raises ``multi_plane`` for a group mixing pages
or naming a plane twice, ``multi_lun`` for the other LUN of the target
inside a group, and ``busy_lun`` for any command but status, reset or suspend
while RDY is low.

The self-test (``make test-models``) checks these on the beat level, with
exact times taken from a record of every status change:

* three groups on one LUN (15h, 15h behind it, 10h) with status reads
  between the planes, on both LUNs of a target with the groups alternating,
  and with a failing plane in the first or the second group, each time with
  the array end of every group, RDY after each confirm, FAIL and FAILC, and
  the data of all twelve pages,
* the suspend of a chained group with empty cache registers, a read of
  another page and of a plane of the suspended group while it is
  suspended, and the resume, with the group's end moved by exactly the
  suspended time and FAILC of the failed group before it kept throughout,
* each illegal sequence above raising its own check.

It passes with 1,172 assertions.

Results
-------

The tests were run once each on the design as it stands, at the seeds of
the table. All eight fail, as listed in ``known_failures.list``, because
multi-plane groups are not chained yet. Each four-plane group goes with 10h
on an idle LUN, so the read, failure and reset tests stop at the check that
group 0 went as a 15h group. They then let the chain finish, and apart
from ``cp_group_fail`` every completion, die page and read-back matched the
model.

``cp_group_fail`` shows one more thing. With both LUNs' chains staging at
once, plane 0 of LUN 0's group 0 (row 0E000h) went alone with 10h and planes
1 to 3 followed as a three-plane group, so the injected failure on plane 1
failed only those three and the lone plane passed. The test expects the
four planes as one group, which rule 5 of the scheduler asks for, and
counts this as a failure.

After the die model changes, ``cache_program`` (417), ``bound_*`` (881 to
892), ``susp_*`` (401 to 414 and 418), ``random_mix`` (201) and
``ver_group_random`` (821) were run once each. All pass except
``bound_chain_staged`` (884) and ``bound_group_partial`` (889), which fail
as listed because groups are not chained.

On the present design a run takes 75 to 116 seconds of wall clock on a
shared machine, most of it in plain 10h groups that run one after another. A chained design overlaps
them and should be faster.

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
ptr_misaligned         each of the 15 opcodes and a MOVE with XOR with one   INVALID as the model predicts, no die command and
                       pointer off 32-byte alignment (which one and by how   no AXI beat but descriptors and completions while
                       much drawn from the seed), then their aligned twins   they run, no bus phase begun then (counted at the
                       (MODE_SWITCH and TRAIN after a channel reset, the     end of the test), contexts free, the twins not
                       MOVE with XOR with its stripe in dwords 6 and 7 not   INVALID, feature values, ID bytes, parameter page,
                       aligned), then both kinds in the same fetch bursts,   no die command or bus phase on the dies of the
                       then read-backs                                       mixed misaligned set, read-back data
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
ddr_lun_timeout_reset  as ddr_lun_timeout, then a RESET of the target        CH_STATUS clear after the reset
ecc_rber_1e3           NV-DDR3, RBER 1e-3, ``RR_CTRL`` 0, ``BF_MAX_ITER`` 20 pass or fail of every codeword, corrected data and
                       or, on one seed in three, 4 to 15, AXI ready 85 %     ``ITER`` from the decoder model, the decoder
                       with latency 8 to 120, 16 preloaded pages (one in     syndrome check, no read left open
                       five weak, at two to five times the rate), random
                       masks, ``NO_CRC`` on one read in eight, ``NO_RCV`` on
                       half, two erased pages, eight programs each followed
                       by its read in ring 1
ecc_rber_2e3           the same at RBER 2e-3                                 the same
random_mix             NV-DDR3, reads of every mask, programs and erases of  every command completes once with the model's status
                       1 to 4 planes over all 128 LUNs and the four rings,   and data, multi-plane groups reach the dies
                       AXI back-pressure and latency changed every 50 steps
read_latency           36 programs to new blocks of one LUN, 12 in flight,   every read's latency within the bound derived in the
                       with reads of the LUN posted in between               test from tR, tPROG and the bus time
channel_reset          64 programs and 64 reads over all channels, drifted    RESET reads busy then clears, work of the channel
                       pages read with recovery on and four XOR members on   in all six stages at the reset, ABORTED or OK
                       the reset channel, RBER 1e-3, then reads and one      for the channel's commands (an aborted read's
                       member at a time on that channel; the stages are      codewords untouched or correct), IN_PARITY of an
                       held in turn (a member's XOR done, AXI W once a       aborted member set exactly when its accumulation
                       codeword is in DMA, both decoders' results), the      finished, first-cycle access after the reset,
                       soft reset fires once every stage has work and the    other channels exact, earlier read buffers unchanged
                       holds are released, then NV-DDR3, training and new
                       traffic on the freed tags
mp_pair                NV-DDR3, on LUN 0 of target 2 of channel 3, program,  every completion, exactly the posted groups reach the
                       read and erase groups of four and two planes, each    die (three and one queued planes of each kind), the
                       queued behind an erase, with reads and a program of   die model sees no other LUN of the target inside a
                       LUN 1 and reads of LUN 0 posted while the program     program group
                       group forms and full-page reads of four other LUNs
                       of the channel
uc1_short              uc1 over one eighth of its time                       every completion, throughput printed, not judged
rec_ladder             NV-DDR3, eight ladder levels (±2, ±4, ±6, ±8),        every codeword's step, data, CRCs and ``ITER`` from
                       ``RR_FEAT_ADDR`` A0h, nine drifted and three clean    the model, at least eight codewords fixed by the
                       pages, random masks, ``NO_CRC`` on one read in eight  ladder at two or more levels, ladder Set Features
                                                                             per level, offsets restored
rec_soft               as rec_ladder with levels ±1 and noisy pages          as rec_ladder, at least eight codewords fixed by
                                                                             the soft read, soft-read Set Features
rec_unc                as rec_ladder with levels ±2 and dead pages           UNCORR and untouched buffers of at least eight
                                                                             codewords, good codewords of the same commands
rec_ctrl               ``RR_CTRL`` 1, 2 and 4 in turn, each over eight       the ladder alone, the soft read alone and neither
                       drifted and noisy pages, ``NO_RCV`` on one read       at work in the three rounds
rec_fail_status        an injected program failure, a read of the page and   PROG_FAIL and the page erased on the die, ERASE_FAIL
                       a new program of it, an injected erase failure on a   and the block unchanged, then a good erase
                       block with two pages, a read of one of them
rec_other_channels     a dead page on channel 0 through twelve ladder        reads of channels 1 to 7 during the recovery at most
                       levels and the soft read, waves of reads on the       twice the idle latency plus 2,000 cycles, at least
                       seven other channels                                  two waves before the recovery ends
xor_stripe             NV-DDR3, eight programs with the XOR flag on eight    XOR_CTX_FREE after reset, with the stripe open and
                       dies naming context 5, then PROG_PARITY of it and a   after the parity page; INV_CTX for the late program
                       program naming it in the same batch, then reads of    and no die program for it; the parity page on the
                       the parity page (``NO_CRC``) and of every member      die against the XOR of the members from the model,
                                                                             IN_PARITY of every program, read-back data
xor_reuse              NV-DDR3, three rounds over all eight contexts, each   as xor_stripe for every round, and the mean time of
                       round four members per context (two per LUN) and      an ACC into an open context, printed
                       the eight parity pages in one batch, and in the
                       first round a program naming each closing context;
                       then reads of all 24 parity pages
rr_ladder              NV-DDR3, ``RR_CTRL.RETRY`` only, ladder levels -6     every read OK and as the model predicts, every
                       and +6, eight preloaded pages at drift +6 whose       failing codeword fixed at level 1, one read at each
                       error scale is raised until the model has every       level and two restores of the default offset per
                       failing codeword fail level 0 and pass level 1        failing codeword, every LUN left at the default
rr_soft                NV-DDR3, ``RETRY`` and ``SOFT``, ladder level -6,     every read OK and as the model predicts, every
                       the soft reads of rec_soft, two preloaded pages at    failing codeword fixed by the soft read, one ladder
                       drift 0 whose scale is raised until the model has     read and three soft reads per failing codeword, every
                       every failing codeword fixed by the soft read         LUN left at the default offset
rec_rebuild            NV-DDR3, ``RR_CTRL`` 7 with levels ±2, two stripes    every codeword as the model predicts, at least two
                       of five and four pages programmed with the XOR flag   codewords rebuilt and three rebuilds run in the
                       and their parity pages, one dead page in the first    model, ladder and soft Set Features per step, offsets
                       and two in the second, reads of dead and good pages   restored
                       naming their stripe
rec_rebuild_busy       NV-DDR3, ``RR_CTRL`` 4, a stripe of four pages        the codeword rebuilt as the model predicts, the first
                       with one dead page, its PROG_PARITY and a read of     member read before the end of the parity program and
                       the dead page posted together                         the read of the parity page after it
rbld_member_ladder     NV-DDR3, ``RR_CTRL`` 7 with eight ladder levels ±2 to status OK, both codewords rebuilt by the model into
                       ±8, a closed stripe of five pages, a dead page read   the programmed data and the host data equal to it,
                       with mask 0011b, and another member whose drift is    both member codewords fixed by the ladder in the
                       tuned until the model fixes its two codewords by a    model, ladder and soft Set Features per step in the
                       ladder level and not by the first decode              die trace
rbld_member_soft       as rbld_member_ladder with levels ±1, and the         as rbld_member_ladder, with both member codewords
                       member's error scale tuned until the model needs the  fixed by the soft read
                       soft read for its two codewords
rbld_regen_early       NV-DDR3, on each of five dies a program of another    REGEN_PARITY OK and posted before the last member
                       block and then the member program without XOR, a      program ended, every member read after its own
                       REGEN_PARITY naming the stripe posted behind them in  program ended (die trace), the parity page on the die
                       ring 1, PROG_PARITY of the context on die 61, a read  and read back as the model's XOR, the dead page
                       of it (``NO_CRC``), then a read of a dead member      rebuilt into its programmed data
                       naming the stripe with the new parity page
rbld_stripe32          NV-DDR3, a closed stripe of 31 pages and its parity   status OK, 31 member reads in the model, the rebuilt
                       page at LUN select 1, one codeword of a dead page     data, and the time from the first member read in the
                       read naming the stripe                                die trace to the completion (printed)
chan_target_reset      NV-DDR3, a program, RESET of its target, Get          channel still in NV-DDR3, timing-mode feature kept
                       Features of the timing mode, reads and a program on   (20h), data of every read
                       both LUNs of the target
chan_feat_reselect     NV-DDR3, 24 rounds of a read with mask 1011b on LUN 1 feature data of every Get Features, and at least one
                       and a Get Features (LUN and target level, set before  round in which the feature command went out between
                       with random data) on LUN 0 of the same target at a    LUN 1's ready and its last burst (die trace)
                       later offset each round
chan_train_taps        NV-DDR3 bring-up with training, a write of            CH_DLY_TAP equals the middle of every bit's window
                       CH_DLY_TAP, a second TRAIN, then traffic              from the die model on every channel, reads back the
                                                                             written value, then the trained value again
chan_train_skew        NV-DDR3 bring-up, then new per-bit skew windows of 3  CH_DLY_TAP at the middle of every window set by the
                       to 7 taps on every channel with one bit of one        test, CH_TRAIN bits and per-target pass and fail,
                       channel given no window, TRAIN on a random target of  the TRAIN completion's taps and bits, a pass after
                       each channel, the window restored and that channel    the rerun, then reads and programs on every channel
                       trained again, then traffic
chan_global_reset_ddr  global_reset from NV-DDR3, with the dies power        as global_reset, channel back in SDR, traffic in
                       cycled while ``rst_n`` is low, then MODE_SWITCH and   NV-DDR3 after the second bring-up
                       TRAIN again and new traffic
chan_phase_unknown     a phase request of type 0 forced for one cycle on     the phase generator idle again, then reads and a
                       channel 3 (no context asks for it)                    program on that channel complete with their data
move_channels          NV-DDR3, two moves of preloaded pages to LUNs of      no AXI beat beyond two per descriptor and one per
                       other channels                                        completion entry, status OK, each destination on the
                                                                             die against the decoded source (information, CRCs, C
                                                                             encoder parity), every destination read back
move_within_channel    as move_channels with two moves within channel 3, one as move_channels
                       of them to the other LUN of the source's target
move_crossed_luns      six moves alternating between two LUNs of channel 4,  as move_channels
                       more than there are relocation slots
move_crossed_channels  the same between LUNs of channels 0 and 7             as move_channels
move_host_writes       eight pages of one block: moves from another channel  the die programs the block's pages in fetch order,
                       to pages 1, 4 and 7 and host programs to the rest,    every status OK, every page read back
                       each posted once the one before has been fetched
move_uncorrectable     RBER 1e-3, a move of a source page at 40 times the    UNCORR with the model's mask, no AXI data beat,
                       error rate, then a good move to the same destination  destination left erased, then as move_channels
axi_write_stall        32 full-page reads over all LUNs, AXI W ready held    every read as the model predicts, the block stalled
                       low for 40,000 cycles after 40 W beats, the wait      on W for at least half of the hold
                       checker's host latency raised by the hold
xor_ctx_release        four members of context 3 on four LUNs, then its      XOR_CTX_FREE against the model with the stripe open
                       PROG_PARITY with XOR_CTX_FREE polled throughout       and after the parity page, and the context read free
                                                                             no earlier than the start of the parity page's last
                                                                             data burst on the die
xor_member_failed      LTIM_TIMEOUT 40,000 and a program that times out on   TIMEOUT, then LUN_FAILED with IN_PARITY set, the
                       LUN 0 of target 4 of channel 6, then four members of  parity page OK and holding every member, the context
                       context 3 and one for that LUN, PROG_PARITY and a     free after it
                       read of the parity page with NO_CRC
xor_member_reset       three members of context 2, AXI W held so that seven  all units of channel 2 held when the member is posted
                       full-page reads hold every unit of channel 2, a       and at the reset, the reset ends, the member ABORTED
                       member of channel 2 posted once they do and staging   without IN_PARITY, the parity page OK without it, the
                       behind them, a soft reset of the channel, then        context free after it
                       PROG_PARITY and a parity read
xor_parity_fail        a stripe of members and an injected program failure   PARITY_FAIL, parity page left erased, the context
                       on its parity page                                    free afterwards
xor_regen              RBER 1e-3, ladder levels +2 and -2, a stripe whose    INV_CTX for the open context, the regeneration OK and
                       parity page fails, REGEN_PARITY naming an open        the context free after it and after the new parity
                       context and then context 6, a PROG_PARITY of it on    page, the parity page as the model predicts, four
                       another die, then a killed member read naming the     codewords rebuilt through it
                       stripe
xor_parity_wait_reset  two members of context 4, an erase on the LUN of a    the parity page ABORTED without IN_PARITY, the late
                       third member and the PROG_PARITY behind it, a soft    member OK with IN_PARITY, the context free after it,
                       reset of the parity page's channel while the parity   then a second stripe in the context and its parity
                       page waits for that member                            page read back as the model predicts
xor_parity_reset_regen RBER 1e-3, a stripe whose PROG_PARITY seq has taken   the parity page ABORTED, the context free after it,
                       when its channel is reset, REGEN_PARITY into context  the regeneration OK, the new parity page as the model
                       6, a PROG_PARITY of it on another die, then a killed  predicts, four codewords rebuilt through it
                       member read naming the stripe
dr3_cq_burst_wrap      a completion ring of eight with coalescing 2 and 200  CQ_TAIL settles at 4 with six completions held, the
                       cycles, the tail brought to slot 5, then 13 single-   first bursts after the ring frees cover slots 4 to 7
                       codeword reads with firmware away until the ring is   and 0 to 1, no burst crosses the ring's end
                       full
dr5_alloc_mixed        three waves of 32 single-codeword reads of random     seq waited for a unit, reads got units while staging
                       LUNs of channel 5 and eight page programs, AXI W      was open, staged programs went while a read waited,
                       ready 35 % with write latency 100 to 600 and read     then every program read back
                       latency 200 to 1,200
dr7_parity_erase       RBER 1e-3, tBERS 160,000, an erase on one member's    INV_CTX for the late member, neither the member of
                       LUN, a stripe of six members with its PROG_PARITY and the erasing LUN nor the parity page programmed during
                       a late member naming the closing context, then a      the erase, the context free only after the parity
                       second stripe in the freed context, then every member page, 12 codewords rebuilt as the model predicts
                       killed and read
dr12_reset_staging     RBER 1e-3, 16 members of context 6 (eight on channel  IN_PARITY of every member against its status, aborted
                       2) with slow AXI reads and three AXI error ranges, a  pages not on the die, CH_TRAIN after the new
                       soft reset of channel 2 while one of its members is   training, every chosen member rebuilt as the model
                       accumulated and another stages, a new mode switch and predicts
                       training, aborted members in the parity programmed
                       again, then PROG_PARITY and one member of each kind
                       killed and read
dr16_move_order        tBERS 40,000, an erase on the first move's source     only descriptor and completion beats on AXI, the
                       LUN, then three moves from three channels to pages 0  second source read before the first, the block
                       to 2 of one block                                     programmed in fetch order, destinations read back
dr18_rebuild_units     RBER 1e-3, eight ladder levels, two stripes with      each parity page programmed while its dead page is in
                       their parity pages on channel 4 and dead member pages recovery, the dead reads OK, eight codewords rebuilt
                       on channel 4, an erase on the parity LUN, both
                       PROG_PARITY, full-page reads of the dead pages and
                       six reads of other targets of channel 4
dr28_suspended_aged    the suspend bound settings, AGING_LIMIT 20,000,       each LUN suspended when its next page came due and
                       SUSP_READS 8, chains of three pages on targets 3 and  that page aged, every read within the chain bound
                       4 of channel 5, and eight reads to each LUN 3,000     plus seven reads, every page OK
                       cycles before its next page is due
dr29_aged_after_read   the suspend bound settings with tPROG and LTIM_TPROG  the read posted inside a 15h page, page 3 aged at
                       6,000, AGING_LIMIT 2,000, a chain of pages 0 to 2, a  page 2's 15h and not staged before the read was
                       read 500 cycles after page 0's 15h, then pages 3 and  sensed, the read within the chain bound, every page
                       4 after another 1,000 cycles                          OK
dr30_suspended_end     the suspend bound settings, a chain of three pages,   page 0 suspended for more than 2,000 cycles and the
                       four reads early in page 0, then a probe 1,000 cycles probe posted inside it, the probe within the chain
                       after page 0's lead time taken from its 15h           bound, the four reads within it plus three reads
dr31_held_next_page    the suspend bound settings, AGING_LIMIT 400,000, a    page 1 not staged before the reads, staged no earlier
                       chain of three pages, at page 0's 15h a read of page  than its lead time and no later than page 0's
                       1 and 200 cycles later a read of another block        expected end plus its suspended time, the other read
                                                                             within the chain bound, the held read sensed after
                                                                             page 1's program
dr33_long_min_time     the suspend bound settings with SUSP_MIN_TIME 20,000, the read posted inside page 0 before page 1's load,
                       a chain of three pages and a read posted as page 1    page 1 staged no earlier than its lead time, the read
                       starts staging                                        within lead, LTIM_POLL, 20,000, suspend and read
sched_deadline_full    SUSP_MIN_TIME 60,000, tBERS 160,000, long erases on   each erase started with the earlier confirms its case
                       127 LUNs and a program on the last, then an erase of  needs, was suspended 60,000 to 62,000 cycles after
                       that LUN with a read behind it, later three programs  its confirm, and the read completed before it
                       on another LUN followed by an erase with a read
                       behind it
sched_rebuild_queued   RBER 1e-3, RR_CTRL 4, tBERS 160,000, a stripe with    the codeword rebuilt, the first member read before
                       one member killed, an erase and PROG_PARITY on the    the parity program, the parity page read after its
                       parity LUN, and the dead codeword read 2,000 cycles   program ended
                       later
chan_reset_mode_switch channel 5 reset back to SDR, a MODE_SWITCH with a     reset between the first and last of the eight Set
                       soft reset after its first Set Features, a second     Features, channel and every target in SDR after it,
                       MODE_SWITCH and TRAIN, then a program and a read on   the first switch OK, NV-DDR3 and trained after the
                       every target                                          second, traffic data
cb_move                RBER 1e-3, a move within one LUN and plane whose      as move_channels, one 35h read of the source and one
                       source reads with bit errors, then a move of the same 85h-10h program of the destination on the die with
                       LUN to another plane                                  nothing else on the LUN between them, the move to
                                                                             another plane as 30h and 80h-10h, no copy-back check
                                                                             of the die raised
fail_cache_program     three chains of four consecutive page programs on     at least three 15h per chain, the failing page
                       three channels, with a program failure injected into  confirmed in the chain and failed by the die,
                       page 1, 2 or 3 of a chain                             PROG_FAIL for exactly that page and OK for the
                                                                             others, the good pages read back
fail_staged_lun        LTIM_TIMEOUT 40,000 and a program that times out on   TIMEOUT, LUN_FAILED for both programs, then every
                       LUN 0 of target 6 of channel 4, two programs for that other command OK without a hang and the programs read
                       LUN, then four full-page reads and two programs on    back
                       other targets of the channel
fail_susp_cache_last   tPROG 20,000, SUSP_MIN_TIME 2,000, three programs of  the first two pages went with 15h, a suspend on the
                       consecutive pages of one LUN, and a read of that LUN  die after the last page entered the array, the read
                       posted when the die ends the second page              confirmed before that page ended and completed before
                                                                             its program
hang_failed_staged     LTIM_TIMEOUT 40,000 and a program that times out on   LUN_FAILED for the refused programs, every unit of
                       LUN 0 of target 2 of channel 3, two programs for that channel 3 free after each round, every other command
                       LUN, then programs and reads of targets 3 to 7; then  as the model predicts, no unit freed twice (buffer
                       two more programs for the LUN with a channel reset    checkers)
                       right behind them, and the same traffic again
hang_recovery_units    five full-page reads of never-written pages on        every read as the model predicts, every unit of
                       targets 0 to 4 of channel 2, each followed by a read  channel 2 free at the end
                       of a good page of the same LUN, and reads of good
                       pages on LUN 1 of every target of the channel
wait_tight             ``LTIM_TIMEOUT`` 49,200, one read per suspend,        every completion as predicted, every wait bound but
                       ``AGING_LIMIT`` 18,000, mixed traffic with recovery,  the recovery context's within the cycles left of the
                       a rebuild, XOR members and suspends, then the parity  budget, the checker's bounds equal to the table, each
                       pages (Tight wait bounds)                             kind of wait timed to its end
====================== ===================================================== =====================================================

Hole tests
----------

These tests in ``tests_holes.svh`` reach outcomes that no other test
reaches. They run in NV-DDR3, and the reference model decides every
completion.

======================= ================================================ ================================================
Test                    Drives                                           Checks
======================= ================================================ ================================================
holes_rec_timeout       ``RR_CTRL`` 1 with levels -2 and +2,             the read ends TIMEOUT with an empty
                        ``LTIM_TIMEOUT`` 40,000, a dead codeword read;   uncorrectable mask and untouched buffers, one
                        once the host read is on the die, tR becomes     Set Features of level 0, the LUN's bit in
                        100,000 cycles                                   CH_STATUS, cleared by a RESET
holes_rec_aborted       as above with the usual timeout; a channel       the read ends ABORTED with untouched buffers,
                        reset once the first ladder read is on the die   the channel retrained, a read of another target
holes_rec_fail          as holes_rec_timeout with tBERS 10,000,000; an   the erase ends TIMEOUT, the read LUN_FAILED
                        erase of the same LUN fetched while the read is  with untouched buffers, no ladder read on the
                        on the die, so the recovery read finds the LUN   die, CH_STATUS cleared by a RESET
                        failed
holes_miscorrect        pages whose codewords 0 and 2 hold another       zero syndrome and failing CRCs in the model,
                        codeword of the C encoder added to the written   UNCORR and untouched buffers for those
                        one, read on all channels, ``NO_RCV`` on half    codewords, data of the others
holes_param_page        PARAM_PAGE of one target on every channel        ONFI signature, CRC and content of all three
                                                                         copies
holes_susp_cache_cw     three four-plane program groups on one LUN,      data of every read from the model, at least
                        each followed by 12 single-codeword reads of     one suspend
                        random pages and codewords of both LUNs of the
                        target, suspend and cache read on
holes_susp_late         two rounds of four-plane programs on four LUNs   data of every read from the model, and at least
                        of different channels, each LUN sent a           one SUSPEND that the die logs as nothing to
                        single-codeword read every 2,500 to 3,500        suspend (the case did occur)
                        cycles, ``SUSP_MAX_COUNT`` 15, ``SUSP_READS`` 1
======================= ================================================ ================================================

``holes_rec_timeout`` (seed 701), ``holes_rec_aborted`` (702),
``holes_rec_fail`` (703), ``holes_miscorrect`` (704) and
``holes_param_page`` (705) pass, each run alone with ``top-one``.
``holes_miscorrect`` hits ``c_decode_synz_crc_fail`` 16 times (and the
decoders' ``c_miscorrect`` 16 and 8 times) and ``holes_param_page`` hits
``c_raw`` 8 times. ``holes_susp_cache_cw`` (706) passes with six suspends
on the programming LUN, but no cache read reached that LUN, so it does not
test a cache read pending at a suspend. ``holes_susp_late`` (707) completes
every command as the model predicts, but no SUSPEND reached a LUN after its
program had ended, so it fails its own check and is on the known-failures
list. The die logged eight RESUMEs with nothing to resume in that run.

Lost soft reads, deadlines, resets and parity reads
---------------------------------------------------

These tests in ``tests_ver.svh`` run in NV-DDR3. The three ``ver_rcv_soft``
tests repeat the hole tests of lost recovery reads with ``RR_CTRL`` 2 (soft
read only, no ladder), so that the read that lands nothing is the first soft
read. Each then reads a dead codeword on another channel, whose soft reads
need the soft staging region, so a region left owned by the lost recovery
shows up as a hang.

======================= ================================================ ================================================
Test                    Drives                                           Checks
======================= ================================================ ================================================
ver_rcv_soft_timeout    ``LTIM_TIMEOUT`` 40,000, a dead codeword read;   the read ends TIMEOUT without an uncorrectable
                        once the host read is on the die, tR becomes     bit and with untouched buffers, soft read 0 set
                        100,000 cycles                                   once and soft read 1 never, the LUN's bit in
                                                                         CH_STATUS, cleared by a RESET, then the second
                                                                         dead read as the model predicts
ver_rcv_soft_aborted    as above with the usual timeout; a channel       the read ends ABORTED with untouched buffers, no
                        reset once soft read 0 is on the die             second soft read, the channel retrained, then
                                                                         the second dead read as the model predicts
ver_rcv_soft_fail       tBERS 10,000,000 and an erase of the read's LUN  the erase ends TIMEOUT, the read LUN_FAILED with
                        fetched while the read is on the die, so the     untouched buffers, no soft read on the die,
                        soft read finds the LUN failed                   CH_STATUS cleared by a RESET, then the second
                                                                         dead read
ver_deadline_two        ``SUSP_MIN_TIME`` 60,000, tBERS 160,000, long    at least 128 confirms in the 60,000 cycles
                        erases on 126 LUNs and a program on each of two  before each victim erase, each victim erase
                        victims, then an erase of each victim with a     suspended 60,000 to 62,000 cycles after its
                        read posted as soon as the erase is confirmed    confirm, each read completed before its erase
ver_pair_groups         tR 4,000, tPROG 30,000, ``AGING_LIMIT`` 100,000, every program completed within
                        three rounds of a four-plane program group on    ``AGING_LIMIT`` plus 16 tPROG of its post, every
                        each LUN of target 5 of channel 3, with a        read as the model predicts
                        single-codeword read of one of the two LUNs
                        every 1,000 to 2,000 cycles
ver_reset_copyback      a copy-back move within one LUN and plane; a     the reset falls before the destination program,
                        channel reset once its 35h read is on the die    the move ends OK, no 85h without a 35h after
                        and buf has taken the staging job of its slot    the FFh, the destination reads back as the
                                                                         source, then a second move of the LUN
ver_reset_busy          AXI W at 15 %, reads of one to four codewords    decoder, DMA and staged programs hold work
                        on channel 4 kept at 24 outstanding, a program   together at the reset, every command completes
                        whenever no staged program of the channel holds  once, a program staged before the reset ends
                        units, reads on channel 1 beside them; a         OK, nothing that sent its final event before
                        channel reset once decoder, DMA and staged       the reset ends ABORTED, then reads of every
                        programs of channel 4 all hold work              programmed page and new programs all OK
ver_parity_reset_regen  a stripe of four members, ``RR_CTRL`` 4; a       the parity page ends ABORTED without IN_PARITY,
                        channel reset once the PROG_PARITY is in the     its context reads free, REGEN_PARITY into
                        array (its 10h on the die)                       context 7 and a PROG_PARITY on the next die end
                                                                         OK, a dead member is rebuilt through the new
                                                                         parity page in all four codewords
ver_parity_nocrc        a stripe of four members and its parity page,    the parity page carries bad sector CRCs, a read
                        ``RR_CTRL`` 1 with ladder levels -6 and +6, the  with NO_CRC and NO_RCV ends UNCORR in exactly
                        parity page then shifted by +6 with its error    the failing codewords with no recovery read,
                        scale raised until codewords fail first and      a read with NO_CRC alone ends OK with one
                        pass at level 1                                  level 1 read per failing codeword
ver_reset_random        random reads, programs with stripes, erases and  every command of a reset channel completes once,
                        moves on all eight channels, a soft reset of     queued ones ABORTED, IN_PARITY as the model
                        one or two channels at random moments, NV-DDR3   accumulates, programs that ended OK read back,
                        and training again, then more traffic            other channels exact, the reset completes, reused
                                                                         tags correct
ver_group_random        random reads of one page in several planes of a  data and status of every command as the model
                        block group, runs of consecutive pages for       predicts, multi-plane reads and programs, cache
                        cache program and moves within one LUN and       programs and copy-back moves seen on the dies
                        plane
reset_queued            reads, programs and an erase queued on four      every command still queued in sched ends ABORTED
                        LUNs of channel 3 behind programs with tPROG     once through one part and never reaches seq, a
                        100,000, a reset once the first programs are in  second program staged before the reset as the
                        seq                                              next cache page ends ABORTED when seq had it and
                                                                         OK after the reset when not, channels 0 and 6
                                                                         OK, new programs and reads on the channel OK
                                                                         after the mode switch and training
chan_reset_empty_parity the only member of context 4 held waiting for    the member ends ABORTED without IN_PARITY, the
                        units, a channel reset, NV-DDR3 again, then the  parity page on channel 6 is all zeros
                        context's PROG_PARITY
uc3_late_suspend        a SUSPEND that reaches the die about 1,500       the read of the LUN returns the sensed page and
                        cycles before its program ends (inside tSUS),    decodes as the model predicts
                        then a read of the same LUN
ver_drop_member         tPROG 100,000 on channel 5, an XOR member and a  every command that sched held at a reset
                        program queued behind a program on the die, a    (token before it, no ``lop`` and no ``stg``)
                        channel reset                                    ends ABORTED once, without IN_PARITY, with at
                                                                         most one part from sched, before the next
                                                                         reset and with no ``lop`` or ``stg`` after it,
                                                                         the context reads free, its parity page holds
                                                                         what the context took, the LUN works after
                                                                         NV-DDR3 and training
ver_drop_parity         as ``ver_drop_member`` with a PROG_PARITY whose  as ``ver_drop_member``, and the context reads
                        one member has completed                         free after the aborted parity page
ver_drop_move           as ``ver_drop_member`` with a MOVE into the      as ``ver_drop_member``, the destination is not
                        LUN from channel 2                               programmed, a second move after the reset ends
                                                                         OK
ver_drop_held_read      a read of the page being programmed, a second    as ``ver_drop_member``
                        program and a read of its page, all queued
ver_drop_recovery       a dead page read and a read of another page of   the dead read ends ABORTED
                        the LUN with tR 60,000, so the soft read waits
                        in sched for the second read
ver_drop_twice          a member and two programs queued, a reset, two   as ``ver_drop_member``, for the commands held at
                        more programs in SDR and a second reset          either reset
ver_ring_weights        60 reads in ring 0 with ``SQ_WEIGHT`` 4 and 12   while both rings hold posted descriptors, no run
                        programs in ring 1 with weight 2, one doorbell   of one ring's tokens is longer than its weight
                        each                                             less one plus 16, every command OK
ver_fetch_error         SLVERR on the third of four descriptors of       ``SQ_CTRL.STOPPED``, ``SQ_HEAD`` on the bad
                        ring 0, a program on ring 1, then ``STOPPED``    slot, RING_ERR, the first two reads complete
                        cleared                                          and the last two not, ring 1 runs, all four OK
                                                                         after the restart
rst_move_remote_src     a MOVE from channel 2 to channel 5 with tR       the move ends ABORTED once, after its source
                        60,000, channel 5 reset while the source read is read's final event, the destination is not
                        in the array, a read and a program on each other programmed, the other channels OK, a second move
                        channel                                          after NV-DDR3 and training ends OK
rst_move_lost_src       as rst_move_remote_src, with the source channel  as rst_move_remote_src, without the order check
                        2 reset instead
rst_move_slot_twice     moves A and B hold both relocation slots behind  A and B still pending after the second reset, C
                        programs with tPROG 120,000, move C from channel ends ABORTED once without a read of its source,
                        3 to channel 6 waits for a slot while channel 3  A and B OK, a new move from channel 3 OK
                        is reset twice
rst_parity_regen        a stripe of four members and context 2, the last the parity page ends ABORTED without IN_PARITY
                        member queued behind a program with tPROG        and never reaches the die, every member OK with
                        120,000, its PROG_PARITY on channel 5 waiting    IN_PARITY, the context reads free, the new
                        for it, then a reset of channel 5, REGEN_PARITY  parity page rebuilds a dead member in all four
                        into context 7 and the parity on die 45          codewords
rst_staged_slice        eight programs on channel 4 staged with R valid  buf keeps units of a staged program that seq has
                        in 8 % of cycles, reads of the channel posted,   not taken when it frees the channel, every
                        then a reset once a LUN operation of the channel program completes once, OK when staged before or
                        is in sched's queue while a staging job is out   during the reset, without IN_PARITY, two rounds
                                                                         of programs and reads on the channel OK
                                                                         afterwards
rst2_std_fail_full      on channel 3, programs on targets 5 to 7 stage   a std of the channel reaches buf's output while
                        with AXI read latency 60,000, the first two with the queue holds four operations during the
                        an injected program failure, then tDBSY 100,000  reset, the reset ends, every command of the
                        holds a four-plane read group on target 0, so    channel completes once, the first two programs
                        planes 2 and 3 and two erases held behind longer send a clean std and end PROG_FAIL, what sched
                        erases on targets 2 and 3 fill sched's LUN       held ends ABORTED with one part from sched,
                        operation queue, then the channel is reset       queued operations not taken by seq end with
                                                                         their result, the other channels OK, a program
                                                                         and read on channel 5 and a round of programs on
                                                                         channel 3 afterwards OK
rst2_std_done_full      as ``rst2_std_fail_full`` without the failures   as ``rst2_std_fail_full``, the two staged
                                                                         programs end OK and read back as the model
                                                                         predicts
rst2_queued_abort       programs with tPROG 120,000 on four LUNs of      the twelve queued commands end ABORTED once
                        channel 2, a read, a program and an erase queued through one part from sched and never reach seq,
                        behind each, a reset, reads of the other LUN of  the programs on the die end ABORTED, the reads
                        every target posted during it                    posted during the reset end OK, the other
                                                                         channels OK, new pages and reads on the four
                                                                         LUNs OK afterwards
axi_write_limit         64 full-page reads on all channels, write        write bursts outstanding reach 32 and stay at 32
                        response latency 2 to 4, then B held for 30,000  through the hold, never 33, every read OK with
                        cycles                                           its data
axi_read_limit          64 programs on all channels with read latency 2  read bursts outstanding reach 32 and stay at 32
                        to 4, R held for 30,000 cycles once they are     through the hold, never 33, every command OK,
                        fetched, 16 reads posted on rings 0 and 2 into   every page reads back
                        the hold
ver_cq_error            firmware taking entries up to ``CQ_TAIL``,       ``CQ_CTRL.STOPPED``, RING_ERR, ``CQ_TAIL``,
                        SLVERR on the next completion slot and a         ``CMD_DONE_COUNT`` and ``TAGS_FREE`` unchanged
                        program, ``CQ_CTRL`` written with 0x5, a read of by the failed entry, then the program complete
                        the page; then SLVERR on the second of the next  once and ``CQ_TAIL`` past it; with four entries
                        slots and four invalid descriptors in one        firmware holds exactly those below ``CQ_TAIL``,
                        doorbell, ``CQ_CTRL`` written with 0x5           every entry complete once after the restart
======================= ================================================ ================================================

``rst_move_remote_src`` (seed 851), ``rst_move_lost_src`` (852),
``rst_parity_regen`` (854) and ``axi_read_limit`` (862) pass. In
``rst_move_remote_src`` the reset of the destination channel waited until the
source read ended, 65,000 cycles later, which the interface allows.
``rst_move_slot_twice`` (853) failed because the move that waited through two
resets of its source channel read its source and ended OK, and passes now.
``rst_staged_slice`` (855) passes, with 8 units of staged programs kept by
buf at the reset. The reads that it used to report as never completed were
only slow, because they run after the reset in SDR timing mode 0 (see the
specification, Known issues). ``axi_write_limit`` (861) stopped
on 33 writes outstanding, because buf did not count the bursts that share a
write ID, and passes now. ``uc1_short`` (205) and ``random_mix`` (201) pass with the AXI
model's outstanding check.

``ver_pair_groups`` was written for the hang of use case 3 at 1:64:256
(seed 332), in which four-plane program groups stayed uncompleted, as the
case where a group must wait for the other LUN of its target to be quiet
while reads of both LUNs keep arriving. On seed 805 it stops at cycle
140,585 on ``a_final_has_op`` of ``mnf_sched_chk`` instead, the assertion
that stops use case 3 at 1:64:512 (seed 333), so it is a one-target case of
that failure. seq answered a SUSPEND that reached an idle LUN head after
the program had ended with FAIL, and it now answers SUSPENDED, so the test
runs to its end and passes (521,136 cycles). Whether the 1:64:256 hang
follows is open.

``ver_rcv_soft_timeout`` (seed 801), ``ver_rcv_soft_aborted`` (802) and
``ver_rcv_soft_fail`` (803) pass, each run alone with ``top-one``, and in
each the min-sum checker checked the one soft decode of the second dead
read. ``ver_deadline_two`` (804) passes. Its victim erases were
confirmed with 128 and 129 confirms in the window before them, and each was
suspended 60,049 cycles after its confirm. On the same revision
``holes_rec_timeout`` (701), ``holes_rec_aborted`` (702) and
``holes_rec_fail`` (703) still pass.

The reset tests write ``CH_CTRL.RESET`` at a point chosen from the streams
and the die trace, and every command pending on the channel at that moment
is allowed to end ABORTED by the model. What the specification fixes is
then checked on top of that: a program staged before the reset must end OK,
and a command whose final event left seq before the reset must not be
aborted. ``ver_parity_reset_regen`` (seed 808) passes. Its reset
was written at the first 50-cycle poll of the die trace that showed the
parity page's program, and the four codewords of the dead
member rebuilt through the regenerated parity (16 member reads).

``ver_reset_copyback`` (seed 806) passes now that a channel reset clears
the copy-back mark of its moves, so the program after the FFh goes with
80h-10h and the whole slot. ``ver_reset_busy`` (seed 807) failed its own
precondition with W at 40 %: in 300,000 cycles the decoder, DMA and
staged-program stages never held work together. With tR 3,000, W at 15 %
and R at 10 % the stages hold work together and the test passes.
``ver_parity_nocrc`` (seed 809) passes since rr carries ``NO_CRC`` into the
ladder and min-sum decodes of a recovery. An earlier form of it with three
members passed for the wrong reason, because the XOR of an odd number of
sector CRCs is a good CRC, so the stripe now has four and the test checks
that the parity page carries bad CRCs.

The reference model takes a stripe member out of its context when its
completion has IN_PARITY clear only in tests that set ``follow_inpar``
(``ver_reset_random`` and the ``ver_drop_`` tests). Tests that take a member
out themselves call ``model.accumulate`` with the member's page a second
time, as ``channel_reset``, ``chan_reset_empty_parity``, ``xor_member_reset``
and ``dr12_reset_staging`` do, and the model then removes it rather than
adding it again. Either way, a context left with no member reads free in
``xor_free_mask()``, as ``XOR_CTX_FREE`` does, and a PROG_PARITY of an empty
or never opened context is expected to write a page of zeros.

Ordering, descriptor, register and recovery-region tests
---------------------------------------------------------

These tests in ``tests_fix.svh``, ``tests_fix2.svh``, ``tests_ord.svh`` and
``tests_chk.svh`` each reach one fault that was found on the design or the
checkers. The third column says how each failed before its fix. The fault of
They all pass now, and they run in NV-DDR3 apart from ``fix_pready_reset``.

========================= ================================================ ================================================
Test                      Drives                                           Checks, and the failure before the fix
========================= ================================================ ================================================
fix_move_erase            on four channels a MOVE and then an ERASE of     MOVE and ERASE OK, the source read on the die
                          the move's source block on ring 2, one           before the erase, the destination holds the
                          doorbell, tBERS 4,000                            source page; the erase goes first and the
                                                                           MOVE ends UNCORR
ord_move_erase            on four channels drawn from the seed a MOVE      as for fix_move_erase, with the destinations
                          and then an ERASE of its source block on ring    read back; the two moves that wait for a
                          2, one doorbell, tBERS 4,000, scrambler off      relocation slot find their blocks erased and
                          (970)                                            end UNCORR
ord_move_erase_scramble   the same with the scrambler on (973)             as above
ord_move_program          a MOVE and then a PROGRAM of the next page of    MOVE and PROGRAM OK, the source read on the die
                          its source block on four channels (971), or on   before the first program of the source LUN,
                          three LUNs of one channel a MOVE and programs    the destination holds the source page, and
                          of that next page in all four planes (975)       destinations and programmed pages read back;
                                                                           the programs of the waiting moves' LUNs go
                                                                           first, with data and statuses right
ord_move_slot_wait        as ord_move_erase behind two to four MOVEs of    as ord_move_erase, and at least one source read
                          other LUNs, so moves wait for one of the two     after the die has finished the first of the
                          relocation slots while their erases are          other MOVEs' programs; every move that waits
                          fetched (972, 974)                               loses its page
ord2_reset_slot_wait      behind two MOVEs that hold both relocation slots the first MOVE ABORTED with its destination
                          for 80,000 cycles, a MOVE and the ERASE of its   erased, its ERASE OK or ABORTED with the page
                          source block on ring 2, then a reset of the      still on the die, the writes posted in the reset
                          source channel with a PROGRAM and an ERASE of    OK, and the second MOVE OK with its page on the
                          the LUN posted while it runs, then after a       destination and its source read before its
                          retrain a MOVE, an ERASE of its block and a READ erase; before, the second erase went first and
                          of the LUN behind new holders (980)              that MOVE ended UNCORR
ord2_uncorr_erase         RBER 1e-3, behind slot holders a MOVE of a page  each MOVE UNCORR with the mask that the C
                          never programmed (NO_RCV) and one of a page at   decoder and recovery model give for the page
                          40 times the RBER, each followed on ring 2 by    (0xF), its destination erased, ERASE and PROGRAM
                          the ERASE of its block and a PROGRAM of the      OK, the source read before the erase; before,
                          source page, then the second part of             the erase and the program went first and the
                          ord2_reset_slot_wait on both LUNs (981)          blank MOVE moved the new page and ended OK
ord2_program_other_block  behind slot holders, on four channels a MOVE and every MOVE OK with its page on the destination,
                          then a PROGRAM of another block of its source    every PROGRAM OK and read back, and the source
                          LUN in the source's plane or the next, two of    read on the die before the later PROGRAM;
                          them with a PROGRAM of the same page in a third  before, the programs went first
                          plane fetched before the MOVE (982)
ord2_erase_other_ring     behind slot holders, on four channels a MOVE on  every command completes, ERASE and PROGRAM OK, a
                          ring 2, and the ERASE of its source block and a  MOVE OK with its page on the destination, a MOVE
                          PROGRAM of another block on ring 1 or 3 (983)    UNCORR with mask 0xF and the erase on the die
                                                                           before its source read; passed before, with
                                                                           every MOVE UNCORR
ord2_many_moves           five to eight MOVEs of pages of one block to     every MOVE OK with its page on the destination
                          LUNs of other channels, then the ERASE of the    and its source read before the erase, READs of
                          block and READs of the moved pages and of two    the moved pages UNCORR and the others OK, and a
                          pages of another block, all on ring 2 under one  source read after the first move program ended;
                          doorbell (984)                                   before, the four MOVEs that waited for a slot
                                                                           ended UNCORR
ord2_same_lun             a MOVE to another block of its source LUN in the both MOVEs OK with the page on the destination,
                          same plane (copy-back) and one to the next       ERASE and PROGRAM OK, the source read before the
                          plane, each followed on ring 2 by the ERASE of   erase; before, a first form of the test with
                          its source block; seed bit 0 adds a PROGRAM of   holders and the PROGRAM (985) hung with no
                          another page of that block, and with bit 1 clear source read on either LUN
                          slot holders go first (985, 987, 988)
ord2_recovery_erase       RR_CTRL 1 with two ladder levels, RBER 1e-3, on  the source read before the erase, ERASE OK, every
                          three channels a MOVE of a page whose failing    MOVE OK with its page on the destination; it
                          codewords the second ladder level fixes, and the passes since writes after a move wait for its
                          ERASE of its block on ring 2 (986)               source data to be decided; before, all three
                                                                           pages ended UNCORR because the erase went
                                                                           after the first of the two ladder reads
fix_move_xor_low          a MOVE with XOR over a stripe that includes      the MOVE OK with four rebuilt codewords and the
                          one of dies 0 to 4, one source page dead         destination read back; before, INVALID
fix_cache_reselect        twelve rounds of a three-page cache read chain   every command OK with its data, and the feature
                          on LUN 0 and a LUN Get Features of LUN 1 of the  read seen on the die while a chain was open;
                          same target while the chain runs                 before, the chain never sent 3Fh
fix_cache_reselect_id     a six-read cache chain on LUN 0 alone, then      every command OK with its data; in every
                          eight more, each with a READ_ID of LUN 1 posted  round the 90h reaches the die only after LUN
                          at one of eight points between the second and    0's last 31h was closed by 3Fh and a data
                          third 31h of the chain alone (913)               output, and before the command of the chain's
                                                                           last read; no ``busy_lun`` from the die
fix_cache_reselect_feat   the same with a GET_FEAT of address 82h (914)    as above for the EEh, with the value of the
                                                                           Set Features that the test sent first
fix_cache_reselect_param  the same with a PARAM_PAGE (915)                 as above for the ECh, with the page's three
                                                                           copies and CRCs
tw_param_staged           tPROG 20,000, SCHED_CTRL 3, one channel: four    every command completes within 400,000 cycles
                          rounds of four-page cache program chains on LUN  of its round with its status, ID bytes and
                          0 of targets 1 and 2, four-read cache chains on  parameter page, and the programs read back;
                          LUN 0 of targets 3 and 4, and one program on     at least one PARAM_PAGE must reach RDY while
                          each LUN of the other targets; 2,000 to 14,000   two staged programs hold the units (first
                          cycles later PARAM_PAGEs and READ_IDs of LUN 1   fetch of their data to their confirm),
                          of the four chain targets, two PARAM_PAGEs on    otherwise the case was not reached
                          the program chains in even rounds (991, 992)     (both seeds pass, because a PARAM_PAGE
                                                                           takes its unit before its ECh)
tw_chain_bound            six rounds of a twelve-read cache chain of two   the command OK with its data and on the die
                          codewords per read on LUN 0, each with a         before the command of the chain's last read,
                          READ_ID, GET_FEAT or PARAM_PAGE of LUN 1 posted  every chain read OK, and the command done
                          0 to 6,000 cycles after the chain's second 31h   within 14,112, 14,712 or 18,504 cycles of its
                          (993, 994)                                       post: two pages, one tR, tRCBSY and three
                                                                           polls of the chain, one waiting read, the
                                                                           command's own busy time and poll, and 2,000
                                                                           cycles for the fetch and completion
fix_dly_tap_read          a write of ``CH_DLY_TAP`` after a TRAIN and a    the written value on that read, a later read and
                          read whose setup phase is the next cycle         the pins; before, the trained taps
fix_tch_switch            NV-DDR3 tCH of 200 to 255, MODE_SWITCH, then a   CE_n high for at least the NV-DDR3 tCH at every
                          READ_ID of another target                        target change, from the pins; before, the SDR
                                                                           tCH after the mode item
fix_pready_reset          ``rst_n`` low in the second access cycle of a    PREADY low in every reset cycle, then an access
                          COAL_COUNT write (SDR)                           in the first cycle after reset; before, PREADY
                                                                           high in the first reset cycle
fix_rr_regions            RR_CTRL 7, a READ with XOR of a dead codeword    the READ rebuilt and OK, both MOVEs OK with their
                          whose stripe member needs the soft read, then    destinations read back, the model's step counts;
                          two MOVEs whose sources need the soft read       before, none of the three completed (seed 930)
fix_rr_regions_one        the same with one MOVE                           as above (the control, which passed before)
fix_rr_regions_many       the same with the codeword and the delays        as above
                          drawn from the seed (932 to 934)
chk_short_reset           ``rst_n`` low for one edge (950, 954) or two     no assertion fires, every command as the model
                          (951, 955) from random state, then bring-up      predicts; before, ``a_cwd_hold`` and
                          and traffic                                      ``a_rr_rsp_latency`` fired after the reset
chk_host_stall            eight page reads, then WREADY (952) or BVALID    every read as predicted, a DMA-out wait past
                          (953) held for 21,000 to 25,000 cycles           16,640 cycles, and no wait bound fired; before,
                                                                           ``a_wait_dma`` fired on the legal stall (a first
                                                                           form with holds from 17,000 cycles, seeds 952,
                                                                           955 and 957)
========================= ================================================ ================================================

Tight wait bounds
-----------------

``wait_tight`` (``tests_wait.svh``) runs ``mnf_wait_chk`` with bounds that fit
a test. It sets ``LTIM_TIMEOUT`` to three times the longest array time that an
operation of the die model can see, an erase plus one suspend (3 x (12,000 +
4,000) = 49,200 cycles), which is also more than a cache page behind another.
``SUSP_MAX_COUNT`` and ``SUSP_READS`` are 1, ``SUSP_MIN_TIME`` is 1,000,
``AGING_LIMIT`` is three tPROG (18,000) and suspend is on. After bring-up in
NV-DDR3 the test reads these registers back, computes every row of the
specification's table from them and prints it with the budget of 20,000,000
cycles. Each row must fit the cycles left of the budget, so that a hang that
starts then meets its bound before the watchdog. The check is made after
bring-up and again at the end, with the host latency the checker ended with.
The command row is taken with nothing counted ahead (n = 0), and the
recovery context row is printed but not held to the budget, because it
cannot fit any budget (specification, Known issues).

The traffic is that of the ``ver_`` tests (reads, plane reads, programs,
plane programs, cache chains and erases over the 128 LUNs, with 30 % of the
programs members of contexts 0 to 3) at RBER 1e-3. Two preloaded pages of
every LUN have drifted and one LUN in eight has a noisy page, so reads go
down the ladder and to the soft read. A closed five-die stripe with a dead
page is read halfway through, and every eighth step posts an erase and a
read of its LUN 2,500 cycles later, so the erase is suspended. Moves are
left out, because a MOVE counts the tokens of every channel ahead of it.
At the end the parity pages of the contexts are programmed and read back.
Every completion is checked against the reference model. The test also
requires suspends on the dies, codewords fixed by the ladder and by the
rebuild, commands, parity pages, recovery reads and recovery contexts timed
to their end, and the checker's own bounds equal to the table (all but the
recovery context, where the checker counts each stripe member's ladder and
soft read). It prints the longest wait of each row and how many commands
had each number counted ahead.

The parity pages are waited for up to the budget, so a parity page that
never leaves sched meets the checker first. The stripe's parity page is
programmed before the traffic for the same reason. A hang there during the
traffic would count every later token of its channel as a turn ahead of it.

Results (seed 1061 on the schemata copy of ``make mutants`` with no mutant
selected, 803,419 cycles, 377 s):

=========================== ================ =================
Wait                        Longest          Bound
=========================== ================ =================
LUN operation               40,429           378,128
BF decode job               1,181            5,260
min-sum decode job          11,548           20,704
DMA-out job                 0                16,882
channel unit request        3,868            324,866
staging job                 17,558           336,084
recovery read               31,098           1,134,384
command in sched            67,486           40,687,112 (n 21)
recovery context            268,501          1.5 x 10^12
=========================== ================ =================

The run timed 777 commands, 5 parity pages, 155 recovery reads and 68
recovery contexts, with 49 suspends, 61 codewords fixed by the ladder, 5 by
the soft read and 2 rebuilt. Of the 782 commands, 584 had at most four
counted ahead and 31 had ten or more. Seeds 1062 and 1063 also pass on the
same copy (794,166 and 804,106 cycles, 364 s and about 370 s). Their longest
command waits were 71,561 and 65,629 cycles, with up to 17 and 20 commands
counted ahead, and 32 and 33 commands had bounds past the budget. The three
seeds have not been run on the product build (``make test`` runs them from
``top_tests.list``).

Two rows of ``dv/mutants/mutants.tsv`` plant a hang for the checker. Each
changes one connection of the ``mnf_sched`` instance in ``mnf_top``, so the
rest of the block sees the transfer taken. M45 hides every PROG_PARITY token
from sched, and M46 every recovery read. Both are killed by ``wait_tight``
(seed 1061) through ``scripts/mutants.py run --only``, under the watchdog of
four clean runs (3,213,676 cycles) that ``make mutants`` sets:

===== ============================= ============= ==========
Row   Assertion                     Cycle         Wall time
===== ============================= ============= ==========
M45   ``a_wait_parity_members``     1,891,338     879 s
M46   ``a_wait_recovery``           1,184,324     574 s
===== ============================= ============= ==========

M45 stops the stripe's parity page before the traffic, which waits 1,866,160
cycles against its bound of 1,866,152. M46 stops the first recovery read, of
LUN 59, at 1,134,385 cycles against 1,134,384. The clean run takes 377 s, so
the two rows add about 30 minutes of CPU time to ``make mutants``, each well
inside its limit of 1,800 s. M46 was run on the revision before the current
one, whose budget check on a shortened watchdog also printed two scoreboard
errors at the start; the assertion ended the run. In an earlier form of the
test the stripe's parity page was waited for only 1,000,000 cycles, so
under M45 the traffic went on behind it, every later token of its channel
raised its bound, and the watchdog ended the run.

Garbage collection tests
------------------------

The tests in ``tests_gc.svh`` collect blocks as firmware does, in NV-DDR3
after bring-up in SDR. The dies take tR 1,000, tPROG 3,000 and tBERS 2,000
cycles, the RBER is 1e-3 and ``RR_CTRL`` is 7 with one ladder level at a
read offset of +4 and the soft read at 0, -4 and +4.

A victim is a block of one LUN. Its pages are programmed on ring 1, and
about a third of them go with the same page of blocks in the other planes of
the block's group, so that sched sends them as multi-plane programs. Those
other pages stay valid and are read by the host later. A stripe of context 0
runs through one more page of the first victim and the same row on three
dies of other channels, and its parity page is programmed on a fifth die.

Three quarters of the pages are valid, and each valid page gets a MOVE on
ring 2: three in four to a LUN of another channel, the rest to the victim's
own LUN, in its plane (a copy-back candidate) or in another one. Before the
moves are posted a page is made weak. ``gc_weaken`` raises the page's error
scale from a low value, with a drift of +4 for a ladder page, until a
codeword fails its first decode, and keeps that scale only when the
recovery model ends every failing codeword at the ladder level or at the
soft read, as wanted. About 40 % of the pages stay clean, 30 % go to the
ladder and 30 % to the soft read. A quarter of the moves carry the XOR flag
with the stripe, which must change nothing, and on seeds whose two low bits
are set the stripe's page is dead (error scale 16 and up), so its move
needs the rebuild.

The ERASE of a victim follows its moves on ring 2, or for about half of the
victims on ring 1 or 3 once ``SQ_HEAD`` of ring 2 has passed the moves,
because between rings only the fetch order makes the ordering rules apply.
Host reads of the valid pages of other blocks and host programs of fresh
blocks, half of them on the victims' LUNs, are posted before, between and
after the victims.

Every move is judged on its own, and the counts are checked at the end so
that one lost page does not hide the rest:

* a move must end OK with an empty uncorrectable mask, its destination must
  hold the source page (information bytes through ``fix_die_holds``) and be
  programmed exactly once, and the source read must reach the die before the
  erase of its block,
* a move that does not end OK counts as a lost page, and the log gives its
  source read, the erase and the first read of the row after the erase,
* every erase ends OK and the die erases its block once,
* the destinations, the host programs and some valid pages are read back
  through the model, which must predict every one of them exactly,
* the read offset of every LUN is back at the default.

``gc_reset_random`` runs the same collection with soft resets of one or two
of its channels (the source channel of a move, and sometimes the other end
of another move) at random points up to 30,000 cycles apart. Every pending
command of a reset channel, and every move with the channel at either end,
may then end ABORTED, and a move that names the stripe may end RBLD_ABORT
when a stripe die is on the channel. The test requires in addition:

* a move whose source read had not reached the die before the reset ends
  ABORTED, because neither its program nor its staging can have started,
* a move whose program had ended on the die before the reset ends OK,
* a move with a clean source whose read went at least 12,000 cycles before
  a reset of its source channel, and whose destination channel was not
  reset, ends OK, because its source read had ended,
* an aborted move leaves its destination erased, and an aborted erase
  leaves every page of its block on the die,
* each reset channel reads ``CH_CTRL`` 0 afterwards, goes back to NV-DDR3
  and trains, and then returns a page of known data.

On odd seeds a global reset follows up to 40,000 cycles later, with the
dies power cycled as in ``chan_global_reset_ddr``. The commands in flight
are dropped without a completion, and after a new bring-up every channel
returns a page of known data. Every command completes exactly once, which
the scoreboard checks by CID and the end of the test by ``TAGS_FREE``,
``CMD_DONE_COUNT`` and the top checker's open tokens.

A move caught by a reset may be aborted after the erase of its block was
fetched behind it. The Ordering table lets that erase go once the move's
source read was cut, so the page is gone although firmware did nothing
wrong. The test counts such pages as lost to a reset and prints them, and
does not fail on them. Firmware that collects blocks must read every MOVE
completion before it trusts the erase of their block.

The directed tests each take one rule of the specification:

======================== =============================================== ===============================================
Test                     Drives                                          Checks
======================== =============================================== ===============================================
gc_soft_erase            on three channels a clean page and a page that  every move OK with its destination, the erases
                         needs the soft read, moved to other channels,   OK and after the source reads
                         then the ERASE of their block on ring 2
gc_copyback_behind       a MOVE of a ladder page to another channel,     both moves OK, the first move takes a ladder
                         then a MOVE within the same LUN and plane, then step (otherwise the case was not reached), and
                         the ERASE of the second page's block, all on    the second move, behind the undecided first
                         ring 2                                          one, uses no 35h and no 85h
gc_dest_source_lun       on three channels a MOVE to the source LUN:     every move OK with its destination, the
                         a ladder page to another plane, a ladder page   programs OK and read back, the source reads
                         to its own plane, a clean page to another       before the programs and the erase, no 85h for
                         plane, each followed on ring 2 by a PROGRAM of  the recovered same-plane move
                         a fresh block of the LUN, the clean one also
                         by the ERASE of its block
======================== =============================================== ===============================================

Results on the build of ``tests_gc.svh`` (each seed run once, two at a
time, wall time in the order of one to two minutes a run):

=================== ===== ====== ========= ===================================================
Test                Seed  Result Cycles    Notes
=================== ===== ====== ========= ===================================================
gc_random           1101  FAIL   314,034   2 of 9 ladder pages lost to the erase (known fault)
gc_random           1102  PASS   199,630   8 moves, 3 ladder pages
gc_random           1103  PASS   337,384   9 moves, one dead page rebuilt from the stripe
gc_reset_random     1121  PASS   205,088   reset of channel 6, one clean page aborted at its
                                           destination and then erased (lost to a reset),
                                           global reset with nothing in flight
gc_reset_random     1122  FAIL   249,388   one ladder page lost to the erase, and a LUN left
                                           at a ladder read offset by the reset
gc_reset_random     1123  FAIL           both earlier forms stopped on a testbench fault,
                                           see below, the present form was not run
gc_soft_erase       1140  FAIL   126,028   3 of 3 soft-read pages lost to the erase
gc_copyback_behind  1141  PASS   63,631    35h at 28,921, first ladder step at 43,847
gc_dest_source_lun  1142  PASS   75,228
=================== ===== ====== ========= ===================================================

Every lost page in these runs has the same trace. The source read is on
the die, the ERASE of its block follows about 9,600 cycles later, and the
first recovery read of the row comes 2,800 cycles after that and finds the
page erased. This is the fault of ``ord2_recovery_erase``, and it reaches
the soft read as well as the ladder.

In ``gc_reset_random`` seed 1122 the soft reset of channel 0 (cycle 99,379)
came between a ladder level's Set Features and the Set Features that puts
the default back. The FFh of the reset does not restore the read-offset
feature on the die, so LUN 2 (ch0 t1 l0) kept P1 of +4. Later host reads
of that LUN decoded right, but with ITER 5 where the model, reading at the
default offset, gives 3 and 2, and ``rec_check_restored`` reports the LUN
at ``c0000004``. The specification does not say what a channel reset does
to a LUN's read offset. A reset in the middle of a ladder or soft read
should end with ``RR_DEFAULT`` on the LUN again.

The first form of ``gc_reset_random`` power cycled the dies in the same
cycle that ``rst_n`` fell, while channel 4 was in an NV-DDR3 data output.
The dies see the pins ``PHY_PIPE`` + 2 cycles late and the block's outputs
hold for the first reset cycle, so the die, back in SDR, met the tail of
that output and the model stopped on ``phy_mode`` at seed 1123 (die cycle
147,963). A second form power cycled two reset cycles in and stopped the
same way at 147,965. The dies are now power cycled at the end of the six
reset cycles, and that form has not been run. ``chan_global_reset_ddr``
power cycles them in the first reset cycle and can meet the same check
when a channel is in data output at that moment. Seed 1121 reached its
global reset with nothing in flight, so a global reset in mid-collection
has not yet been seen to pass.

Cover points
============

The cover points of the test plan are cover properties in
``dv/checkers/mnf_top_cov.sv``, bound to ``mnf_top``. Opcodes are matched at
their reset values on any channel, on a beat with CLE high while the
controller drives DQ.

========================== ============================================================ ===========================
Cover point                Event                                                        Expected from
========================== ============================================================ ===========================
``c_ddr_all``              every channel in NV-DDR3 (``phy_ddr`` all ones)              masks_all_luns
``c_eight_selected``       a target selected on all eight channels in one cycle         random_mix, uc1_short
``c_cmd_reset``            Reset (FFh)                                                  global_reset
``c_cmd_set_features``     Set Features (EFh)                                           every NV-DDR3 test
``c_cmd_lun_set_features`` LUN Set Features (D5h)                                       rec_ladder
``c_cmd_status_enhanced``  Read Status Enhanced (78h)                                   program_read
``c_cmd_plane_program``    multi-plane program member (11h)                             mp_pair, random_mix
``c_cmd_erase``            erase confirm (D0h)                                          erase_read
``c_cmd_suspend``          SUSPEND at its reset opcode (61h)                            susp_program_read
``c_cmd_resume``           RESUME at its reset opcode (D2h)                             susp_program_read
``c_w_stall_mid_burst``    ``WVALID`` without ``WREADY`` after a beat of the burst      axi_errors
``c_r_gap_mid_burst``      no ``RVALID`` after a beat of a read burst                   axi_errors
``c_b_error``              a write response with SLVERR or DECERR                       axi_errors
``c_r_error``              a read beat with SLVERR or DECERR                            axi_errors
``c_apb_error``            ``PSLVERR`` on an access                                     apb_regs
``c_irq``                  ``irq`` high                                                 cq_wrap
``c_token_stall``          a sched token held by back-pressure                          random_mix
``c_decoders_busy``        both BF decoders holding a job                               ecc_rber_2e3
``c_decode_fail_1``        BF decoder 1 returns a codeword that failed                  ecc_rber_2e3
``c_decode_synz_crc_fail`` a decoder reaches a zero syndrome and the CRC check fails    holes_miscorrect
``c_reset_in_traffic``     ``rst_n`` falls while a target is selected                   global_reset
========================== ============================================================ ===========================

The cover properties already in the checkers (``mnf_top_chk``,
``mnf_seq_chk``, ``mnf_sched_chk`` and ``mnf_ms_chk``) are reported with
these. ``make coverage`` fails on a cover point that no passing test hit,
as described in ``coverage.rst``.

Coverage and mutants
====================

``make test`` builds both testbenches with line and cover-point coverage,
and ``make coverage`` merges the data of the passing runs. The mutants of
``dv/mutants/mutants.tsv`` run in ``make mutants``, the top-level rows in a
single build of a copy of the tree that selects each mutant with
``+mutant=N``. Both are described in ``coverage.rst`` with their results.

A mutant that no test can kill is proved equivalent to the design with eqy
instead of being waived. ``make mutants-eqy`` (run first by ``make mutants``)
applies each such row to a copy of ``rtl/`` under ``build/mutants/eqy/`` and
checks the mutated file's module against the original with the configuration
``dv/mutants/eqy/<id>.eqy``. The module is the real one, flattened with its
submodules, and only the ASAP7 macros behind the RAM wrappers are black boxes.
Any result other than PASS fails the target, a crash or an unfinished proof
included. The rows and the wall-clock time of one run on two jobs are listed
below.

===== ======================= ================ =========== =====================
Row   Module                  Partitions       Time        Result
===== ======================= ================ =========== =====================
M03   ``mnf_bf_load``         3,384            5 min 53 s  PASS
M28   ``mnf_enc_acc``         14               4 min 54 s  PASS
M39   ``mnf_ms_check``        equiv passes     5 min 33 s  PASS
M40   ``mnf_ms_update``       equiv passes     34 s        PASS
===== ======================= ================ =========== =====================

In M03 and M28 the mutated generate loop runs one pass past the end of a
vector. slang rejects that selection by default, so the gate side reads the
copy with ``-Wno-error=range-oob``, and the extra pass then drives nothing.
M39 and M40 move the -127 saturation bound of the min-sum decoder from ``<``
to ``<=``, which cannot change a result because a value of exactly -127
saturates to itself. Their eqy runs on the whole of ``mnf_ms_dec`` never
finished. Since the lane arithmetic lives in ``mnf_ms_check`` and
``mnf_ms_update``, Yosys's equiv passes prove each row on its small module
(``dv/mutants/eqy/M39.ys`` and ``M40.ys``).

The M03 and M28 times were measured with sat alone and no time limit, where
the slowest partition (``rows_reg`` of M28) took a little over two minutes.
The configurations now limit sat to five minutes per partition, so the same
partitions are expected to go the same way.

Netlist run
===========

``make netlist`` (outside CI) checks that synthesis keeps the behaviour and
the reset of a few control units. Each unit is synthesized alone by the ORFS
Yosys step with the settings of ``syn/config.mk``, and its ASAP7 cell netlist
then runs beside the RTL in Icarus, both driven by the same inputs. The cell
models are the platform's own Verilog files, with the UDP flops, and run
without timing. The fakeregfile_128x64 macros of mnf_q_tags are black boxes
in synthesis, and both sides use our model of them.

``dv/netlist/netlist.py`` renames the netlist's modules with a ``gate_``
prefix, reads the top's ports from it, and writes the testbench into
``build/netlist/<unit>/sim``. Every input gets random bits each cycle, with a
per-unit bias and a few driven fields that are listed in
``dv/netlist/units.py`` (unit bases as free addresses in mnf_buf_alloc, for
example, and a counting tap in mnf_seq_train). ``rst_n`` is low for one
rising edge at the start, which is the reset length the specification gives,
and falls again at random about once in 4,096 cycles for one to three cycles.
Inputs change after the falling edge and the outputs are compared just
before the rising edge, so both models register exactly the values that were
compared.

From the first cycle after reset, every cycle of the run is checked, and a
unit fails on:

* an output that differs between RTL and netlist (``!==``, so X against 0
  counts),
* an output that holds an X or Z bit in either model,
* an output that never changes during the run,
* a summary line that is missing or counts fewer compared cycles than asked,
* any log line the script does not parse, a compile warning other than the
  cell library's unsupported specify paths, or a failed synthesis.

The data outputs ``m_data`` of mnf_fifo and ``alloc_tag`` of mnf_q_tags are
checked only while their valid is high, because they legally hold X when
nothing is offered. A failure prints the cycle, the port and both values,
with the inputs of that cycle, and the seed reproduces the run.

Results at fbf5d51, three seeds of 20,000 cycles each:

================== ========================================== ====== ===== ======
Unit               Parameters                                 Cells  Flops Result
================== ========================================== ====== ===== ======
``mnf_fifo``       ``WIDTH`` 128, ``DEPTH`` 4, ``CNT_W`` 3     2,724   521 PASS
``mnf_q_tags``     defaults, with 4 fakeregfile_128x64           446    63 PASS
``mnf_buf_alloc``  defaults                                    2,871   678 PASS
``mnf_sched_pick`` ``LUNS`` 16, ``LUN_W`` 4                      563    16 PASS
``mnf_seq_train``  defaults                                    1,667   197 PASS
================== ========================================== ====== ===== ======

No output differed and none was unknown after reset, over 60,000 compared
cycles per unit. The whole run took a little over three minutes, half of it
in mnf_buf_alloc. We also checked by hand, on copies, that the harness can
fail. With one AND2 cell of the mnf_sched_pick netlist changed to an OR2,
seed 1 reported 33 mismatched cycles in 2,000, the first at cycle 123. With
the first reset left out, every output of mnf_fifo was X in both models.

The units are synthesized alone, so logic that synthesis would optimize
across a unit's boundary inside its block is not covered. The large units
and the whole top have no netlist run, and nothing is simulated with
annotated delays.

Readings of the specification
=============================

These are the readings the reference model takes where ``interface.rst``
leaves room.

* A read of an erased page is decoded like any other page. All ones,
  descrambled, is not a codeword and fails its CRCs, and ``interface.rst``
  gives erased pages no special outcome.
* ``ITER`` of a completion is the highest iteration count of every decode
  of the command, passing ones and recovery steps included, as the
  completion entry table says. Commands that decode nothing report 0.
* With ``NO_RCV`` set or ``RR_CTRL`` zero, a codeword that fails its first
  decode is final and reported uncorrectable.
* ``IN_PARITY`` of a successful program equals its XOR flag, and is 0 for
  a PROG_PARITY.
* A parity page holds the XOR of its members' information bytes, CRC slots
  included, and is encoded without CRC fill, so its CRCs are not checked on
  the die or in host memory. It is read with ``NO_CRC``.
* A context that a PROG_PARITY has closed reads free in XOR_CTX_FREE by the
  time the PROG_PARITY completes. The model frees it only when a test has
  waited for that completion or seen the bit, and a test posts a program
  naming the context only after that.
* A write with a partial ``s_apb_pstrb`` changes only the bytes whose strobe
  is set.
* Every descriptor has the metadata pointer in dwords 6 and 7 and the four
  scatter entries in dwords 8 to 15, whatever its opcode and whether or not
  the opcode uses them, and any of the five off 32-byte alignment makes it
  INVALID before the opcode's own checks. The exception is a MOVE with XOR,
  whose dwords 6 and 7 hold the source stripe and are not checked, though
  its scatter entries are. With aligned pointers the model predicts OK for
  every maintenance opcode from RESET to TRAIN.
* The die models and the channel PHY model are not reset by ``rst_n``. After
  a global reset firmware sends RESET to every target that may have been
  busy. ``chan_global_reset_ddr`` instead power cycles the dies with the
  block, which puts every die back in SDR as the block is.
* An access in "the first cycle after ``rst_n`` rises" has its APB setup
  phase in the first rising edge at which ``rst_n`` is sampled high.
* ``interface.rst`` allows "one burst per ID at a time" but also has the
  DMA write a codeword's data and metadata "under one AXI ID" and wait for
  "both B responses". The testbench follows the second rule and AXI4: one ID
  may have several bursts outstanding, and their responses return in order.
  The design was seen with two writes outstanding on one ID.

Known weaknesses
================

* The ladder and soft-read steps are counted in the die trace but their
  order and their atomicity on the LUN are not checked.
* The LUN operation and recovery read bounds of ``mnf_wait_chk`` grow with
  ``LTIM_TIMEOUT``, which every test but ``wait_tight`` leaves at 4,000,000
  cycles, so there a hang in seq still ends at the cycle watchdog first. In
  ``wait_tight`` a command behind ten or more others and a recovery context
  still outlast the budget (see Tight wait bounds).
* Recovery (retry ladder, soft read, rebuild), stripe parity, moves,
  channel soft reset, program and erase failures and timeouts have no
  top-level test yet. The rebuild case of design review finding 11 is
  covered by ``rec_rebuild_busy`` only while the parity program is
  already on the die. Finding 13 (a parity program failure, REGEN_PARITY,
  then a rebuild) has no test, because REGEN_PARITY is not built.
* A PROG_PARITY of an empty context and a member whose staging fails are
  not tested, and neither is a channel reset during a parity page.
* Cache program has no passing top-level test. A recovery read is ended
  with TIMEOUT, ABORTED or FAIL only on a single-codeword read with the
  ladder alone, and never during a rebuild.
* The coalescing rule is checked only indirectly: completions are taken
  on the interrupt alone, so a lost interrupt shows as a watchdog failure,
  but an early or extra interrupt is not flagged.
* Ordering between rings is tested only for starvation
  (``ver_ring_weights``), and the read-after-program rule only within one
  ring.

Status
======

``make test-top`` runs the whole list, and ``.ci/run`` judges it against
the known-failures list, which ``reset_queued`` and ``ver_reset_random``
have left. ``channel_reset`` passes on seeds 221 and 223, while at seed 222
its stall no longer reaches the decoders and recovery at d275f7b (not
traced), and ``random_mix`` passes on seeds 201 to 206. The
six ECC seeds decode every codeword
through the decoder model (seed 312, for example, had 83 codewords of which
18 fail) and match the design in every pass or fail, corrected byte and
``ITER``. Every test of the list except ``apb_regs``, ``global_reset`` and
``sdr_program_read`` runs in NV-DDR3. ``global_reset`` stays in SDR because
its doorbell in the first cycle after reset reaches dies that are still in
NV-DDR3 mode while the block is back in SDR. FFh cannot bring such a die
back, since ONFI 4 keeps a die in NV-DDR3 across FFh. Its NV-DDR3 variant,
``chan_global_reset_ddr``, power cycles the dies with the block. ``chan_target_reset``, ``chan_phase_unknown``, ``chan_train_taps`` and
``chan_global_reset_ddr`` pass, and so do ``chan_feat_reselect`` and
``chan_train_skew`` since the 06h-E0h fix after the other LUN's feature bytes
and the per-target training result (run one by one on that build, not in a
whole ``make test-top``). With four runs side by side the testbench
simulates about 5,800 cycles a second, and the 2 ms ``uc1`` run takes about
four minutes. Those figures are from fdd5032. At 68fb4aa the CI build
simulates about 1,800 cycles a second per run (``random_mix`` seed 202
took 717 s of CPU time for 1,274,333 cycles), and ``uc1`` was not run
again.

The syndrome check was run on a copy of the design with one line of the
decoder changed so that every decode that ends without converging reports
``SYNZ``. ``ecc_rber_2e3`` seed 311 in SDR then stopped on
``a_dr_syndrome``: decoder 0 reported a zero syndrome for a word whose
written-back information was 1,738 bits from the received word after 1,139
flips. That copy is not part of the repository.

The full syndrome checkers were also run on planted faults, in a copy of
the tree outside the repository. In the first copy a wrapper around
``mnf_bf_dec`` inverted bit 255 of column 143 on every decision write of
group 35, which the decoder's own syndrome register never sees. ``tb_bf``
(seed 1) stopped 1.65 us into the run on ``a_pass_zero_syndrome``: a result
reported PASS while its final decision had syndrome weight 3, and no other
checker or comparison of the testbench had reported anything before. In the
second copy a wrapper around ``mnf_ms_wb`` inverted the same bit of the
decisions that the write-back reads, so the decoder computed its syndrome
on a wrong word. ``tb_ms`` (seed 1) stopped 2.45 us into the run on
``a_synz_matches``: a result reported SYNZ 0 for a decision of weight 0, and
``a_synz_is_true`` of ``mnf_ms_chk``, which compares with the decoder's own
syndrome register, stayed quiet. A first min-sum fault that forced SYNZ to 1
was caught by ``a_synz_is_true`` one cycle before the new checker.

In ``make test-top`` with the retry ladder and soft read in the design,
``rec_ladder``, ``rec_soft``, ``rec_unc``, ``rec_fail_status`` and
``rec_other_channels`` pass, and ``rec_ctrl`` (seed 404) passes now that
NO_RCV reaches rr. The model's classification of drifted, noisy and dead pages was
also run on its own (outside the testbench) to choose the page kinds above.
With the rebuild in the design, ``rec_rebuild``, ``rec_rebuild_busy``,
``rr_ladder`` and ``rr_soft`` pass, each run alone with ``make top-one``, and
the five ``rec_`` tests above still pass, and ``rec_ctrl`` fails as before.

With the full syndrome checkers and ``mnf_wait_chk`` in the build,
``ecc_rber_1e3`` (seed 301), ``program_read`` (103), ``susp_program_read``
(401), ``xor_stripe`` (1), ``rec_rebuild`` (407) and ``move_channels``
(501) pass, each run alone, with no wait bound passed, and so do
``ecc_rber_2e3`` (311), ``axi_errors`` (106) and ``rec_soft`` (402). The BF
checkers checked 92, 40, 3, 36, 23 and 16 results in the first six, and the
min-sum checker 3 soft decodes in ``rec_rebuild`` and 29 in ``rec_soft``.
These runs were made on a build without ``a_final_known``, which was added
afterwards. ``program_read``, ``move_channels`` and ``holes_rec_timeout``
were run again with it and pass. In ``uc3_512`` (seed 333) it does not get
to report, because ``a_final_has_op`` stops the run first in the same cycle.

The six ``ver_drop_`` tests were run once each (seeds 831 to 836).
``ver_drop_held_read`` passes: sched drops the two held reads and the
program between them. The other five fail on the commands that sched keeps
through the reset (an XOR member, a PROG_PARITY, a MOVE, the writes queued
behind each of them and the soft read of a recovery), and they are on the
known-failures list. Every other check of those five passes, including the
context and parity page checks after the reset. On the build with the new
wait assertions ``xor_stripe`` (seed 1), ``xor_member_reset`` (1),
``chan_reset_empty_parity`` (1), ``channel_reset`` (221), ``random_mix``
(201), ``rr_soft`` (402), ``uc3_64`` (331), ``ver_fetch_error`` (842) and
``ver_ring_weights`` (841) pass with no wait bound passed. In
``ver_ring_weights`` ring 0 gave 16 tokens, ring 1 all 12 of its own, and
ring 0 the other 44. ``ver_cq_error`` (843) used to stop on ``f_entry_once``, which counted
the entry that q sends again after the write error as a second completion.
With the checker counting at the commit point, and the q of the completion
write error rules merged in, it passes (121,112 cycles). In that run the
four invalid descriptors went out in separate bursts, so ``CQ_TAIL`` moved
past the first one before the stop and firmware took exactly that entry.

The rebuild tests were run with ``make top-one`` on this branch's design
and on a scratch merge with the rr branch that recovers stripe members. On
this branch ``rbld_member_ladder`` (871) and ``rbld_member_soft`` (872)
complete UNCORR, because the design ends the rebuild at a member's failed
BF decode, and ``rec_rebuild`` (407) fails its Set Features counts for the
same reason. ``rbld_stripe32`` (874) passes, and ``rbld_regen_early`` (873)
passed in its first form, without the programs of another block in front of
the members. On the merge all five pass. ``make top-one-rbld_stripe32:874``
gives a rebuild time of 150,892 cycles (377.2 us) for one codeword and 31
member reads, the same on both designs.

``ptr_misaligned`` passed on seed 980 in its first form, which checked die
commands and AXI beats but not bus phases. The model's check of every
pointer was in that build, and with it ``invalid_desc`` (109),
``random_mix`` (201), ``move_channels`` (501), ``fix_move_xor_low`` (911),
``xor_regen`` (1), ``chan_target_reset`` (231) and
``fix_cache_reselect_id`` (913) pass. Two later forms checked that the
trace sees the legal commands' bus phases, and both failed on that check
alone, every other check passing. The die logs a phase only when CE_n
rises, and the block keeps CE_n low on a target until it selects another,
so the legal READ on channel 6 ran inside a phase opened by the RESET before
it (seeds 980 to 982 for the first, 980 for the second). The present form
counts phases by the cycle in which they began, at the end of the test, and
has no such check. It passes on seed 980 on the build that added seq's
target-wide command wait and the cache-program rules (5c3da95).

Open failures
=============

The open failures are listed with their reasons in
``dv/tests/cases/known_failures.list`` and the README. The ``ITER`` fault that
the ECC tests found (reads whose codewords all pass reported 0) is fixed:
rr now puts the count on ``dmo`` and buf copies it into the part.
