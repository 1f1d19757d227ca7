==========================
NAND die and PHY models
==========================

The testbench puts one ``mnf_nand_chan_model`` on each of the eight PHY
channels. A channel model holds a PHY model and eight targets of two LUNs,
each LUN with up to four planes. It is written from ``interface.rst`` and the
ONFI specification, never from the RTL, so it can tell the sequencer and the
PHY interface that they are wrong. Every die checks the bus cycles it sees
against the ONFI timing parameters, rejects illegal sequences, models the
array times with R/B_n, and logs every command with a timestamp for the
scoreboard. Bit errors come from a per-cell threshold model so that the
read offset changes the raw bit error rate and three offset reads carry real
soft information.

Files
=====

=============================================== ==============================================
File                                            Content
=============================================== ==============================================
``dv/models/nand/mnf_nand_pkg.sv``              configuration, check reporting, trace, page
                                                store, error model, parameter page
``dv/models/nand/mnf_nand_die.sv``              ``mnf_nand_die_pkg``: LUN, target and channel
                                                classes with every protocol and timing check
``dv/models/nand/mnf_nand_phy.sv``              PHY model (serializer, read capture)
``dv/models/nand/mnf_nand_chan_model.sv``       the module the testbench instantiates
``dv/models/nand/nand.f``                       file list, paths from the repository root
``dv/models/nand/selftest/*.sv``                self-test with its own bus-cycle driver
=============================================== ==============================================

Channel model
=============

``mnf_nand_chan_model #(.CHANNEL(c), .PHY_PIPE(2))`` has ``clk``, ``rst_n``
and the PHY ports of one channel, named and sized exactly as in
``interface.rst`` (``phy_ce_n`` to ``phy_dly_tap`` in, ``phy_rb_n``,
``phy_dq_in`` and ``phy_dq_in_valid`` out). The model keeps its global
state in packages, so the testbench reaches every die through package
functions rather than hierarchical paths.

``rst_n`` should be the block's reset. While it is low, and during the first
``power_up_cycles`` (16) cycles of the simulation, the PHY feeds idle levels
to the dies (every CE_n high), the dies end any open data burst without
checking it, and the capture queue is emptied. This keeps the random
outputs of a controller that has not seen its first reset edge, and a reset
in the middle of a burst, from raising protocol errors. It is not a NAND
power cycle: the dies keep their state, their open command sequences and
their pages. ``rst_n`` defaults to 1, so an unconnected port means the dies
see the controller's outputs after the power-up cycles.

The channel class is called once a cycle with the four beats. A beat goes
to the selected target only when a pin changed or a data run is open, and
at the end of the cycle a target is advanced only when one of its LUN
events (array end, suspend end, R/B_n release) or its mode switch is due.
Each target keeps the time of its earliest event for this. Any call into
the target resets that time to zero, because a command can start a new
event, so the target is advanced in the same cycle and no check is skipped.
An idle channel therefore costs a few comparisons a cycle.

PHY model
=========

On the way out the PHY delays all inputs by ``PHY_PIPE`` cycles and splits
each cycle into four beats. Beat ``b`` carries bit ``b`` of every per-beat
field and DQ bits ``8b+7:8b``. ``phy_ce_n``, ``phy_dq_oe``, ``phy_dqs_oe``
and ``phy_ddr`` hold for the whole cycle. The dies see only beats, and every
time in the model is counted in beats of 625 ps.

On the way in the PHY captures one byte per read strobe, as
``interface.rst`` says:

* with ``phy_ddr`` low, at every beat where RE_n rises while a target is
  selected (a strobe with no CE_n low is an error and returns FFh),
* with ``phy_ddr`` high, at every DQS edge the die produces, which is one per
  data transition of RE_n (see `NV-DDR3 bursts`_).

Captured bytes go into an ordered queue and come out from lane 0 upward, at
most four per cycle. The delay from the cycle of the strobe to the cycle in
which the byte appears on ``phy_dq_in`` is ``PHY_PIPE + 3`` cycles (one
more for an NV-DDR3 strobe in the last beat of a cycle, see `NV-DDR3
bursts`_) plus a random extra delay of up to ``capture_delay_max -
PHY_PIPE - 4`` cycles. The extra delay is drawn again whenever the queue is
empty and may grow by one cycle at a time while bytes are queued, so bytes
never reorder and the total never exceeds ``capture_delay_max`` (16). With
the default pipeline the delay runs from 5 to 16 cycles.

Each DQ bit has a passing window of delay taps, drawn from the seed for each
channel and bit (centre 4 to 11, half-width 2 to 4, clipped to 0..15).
``skew_window(channel, bit, lo, hi)`` returns it. In NV-DDR3 capture mode a
bit whose ``phy_dly_tap`` field is outside its window comes back inverted.
The taps are ignored in SDR, because the SDR eye is wide and bring-up reads
the parameter page before training. ``skew_enable = 0`` turns the effect off
for tests that do not train.

Dies
====

Geometry and addressing
-----------------------

A target has two LUNs, a LUN has ``planes`` planes (1 to 4, default 4), a
block 256 pages and a page 18,432 bytes. The row address is three cycles,
least significant byte first: page in bits 7:0, block in 19:8 with the plane
in 9:8, LUN select in bit 20. Commands that take a column use two column
cycles first. Pages are stored sparsely in associative arrays keyed by
channel, target, LUN and row. A page that was never programmed, or was
erased, reads as FFh without bit errors.

Each plane of a LUN has a cache register, which the bus reads and writes,
and a data register behind it. The bus writes a program page into the cache
register. 80h fills that register with FFh first, 85h does not.

Commands
--------

The column "Busy" gives the time R/B_n stays low and SR[6] stays 0. The die
times are fields of the configuration object, in clock cycles.

============================ ======================================= ====================================
Sequence                     Effect                                  Busy
============================ ======================================= ====================================
00h, 5 addr, 30h             page read into data and cache register  ``t_r``
00h, 5 addr, 32h             queue a multi-plane read                ``t_dbsy``
00h, 5 addr, 35h             copy-back read, as 30h, and marks the   ``t_r``
                             page register as a copy-back source
00h, 5 addr, 31h             random cache read: previous page to     ``t_rcbsy``, or until the array is
                             the cache register, sense this row      free, then ``t_rcbsy``
31h                          sequential cache read of row + 1        as above
3Fh                          last page to the cache register         as above
00h (no address)             return to data output after a status    none
06h, 5 addr, E0h             change read column enhanced, selects    none, then ``tCCS``
                             LUN and plane
05h, 2 addr, E0h             change read column of the selected LUN  none, then ``tCCS``
80h, 5 addr, data, 10h       program (all planes queued by 11h)      ``t_prog``
80h, 5 addr, data, 11h       queue a multi-plane program             ``t_dbsy``
80h, 5 addr, data, 15h       cache program                           ``t_cbsy`` (array keeps ``t_prog``)
85h, 2 addr                  change write column                     none, then ``tCCS``
85h, 5 addr, [data], 10h     copy-back program of the cache register ``t_prog``
60h, 3 addr, D0h or D1h      erase, or queue a multi-plane erase     ``t_bers`` or ``t_dbsy``
70h                          status of the selected LUN              none
78h, 3 addr                  select a LUN and read its status        none
FFh                          reset the target                        ``t_rst``
EFh, FA, P1-P4               Set Features (both LUNs)                ``t_feat``
EEh, FA                      Get Features                            ``t_feat``
D5h, LUN, FA, P1-P4          LUN Set Features                        ``t_feat``
D4h, LUN, FA                 LUN Get Features                        ``t_feat``
ECh, 00h                     parameter page, three copies of 256 B   ``t_param``
90h, 00h or 20h              eight ID bytes, or "ONFI"               none
62h, LUN, mask, A, B         read DQ training pattern                none
``suspend_op`` [3 addr]      suspend a program or erase              ``t_sus``
``resume_op`` [3 addr]       resume it                               rest of the operation
============================ ======================================= ====================================

``suspend_op`` and ``resume_op`` default to 61h and D2h, the reset values of
``SUSPEND_OPCODE`` and ``RESUME_OPCODE``. A program or erase may finish just
before its suspend arrives, so a suspend with nothing to suspend, and a
resume with nothing suspended, are ignored (the trace entry says so). A
resume while the suspend is still in progress is a ``busy_lun`` error. While a LUN is suspended it takes
page reads (00h-30h), status, features and reset, and nothing else. A
suspended operation keeps its remaining time and its data, and the page is
written only when the resumed program finishes, so a read during the
suspension returns the old content.

Cache program keeps one page in the array and one in the cache register. A
15h or 10h that arrives while the previous page still programs leaves R/B_n
low until that page is done. After a final 10h R/B_n stays low until the last
page is programmed. As in ONFI, FAIL (SR[0]) belongs to the last program or
erase that entered the array and FAILC (SR[1]) to the one before it. A page
moves FAIL into FAILC when it enters the array and puts its own result in
FAIL when it ends. So at the RDY that follows a 15h the previous page's
result is in FAILC, and after the final 10h FAIL holds the last page and
FAILC the page before it. While a page is in the array its FAIL reads 0.

Copy-back follows ONFI. 00h-35h senses a page like 30h, and its data can be
read out in the usual ways. 85h with five address cycles, opened while no
program is open, starts a copy-back program of the page register, and 85h
with two column cycles inside it changes the column for new data. The
program must stay within the LUN and plane of the 35h (row bits 9:8 equal).
An 85h program on a LUN whose last read was not a 35h raises ``copyback``,
and one on another plane raises ``copyback_plane``. Either is then
programmed from whatever that plane's register holds, as a real die would.
Any other read, an 80h on the plane, the program itself and a Reset end
the copy-back source. The trace logs the program as ``TR_COPYBACK_PROGRAM``.

A failed program (see `Testbench interface`_) leaves every page of its
multi-plane group as it was, and a failed erase leaves the block as it was,
so the store never holds data that the die reported as failed.

Status register
---------------

===== ==================================================
Bit   Meaning
===== ==================================================
7     WP_n, always 1
6     RDY, the LUN takes a new command
5     ARDY, the array is idle
2     SUSP, a program or erase is suspended
1     FAILC, status of the program before the last one
0     FAIL, status of the last program or erase
===== ==================================================

R/B_n of a target is low while either LUN has RDY at 0. A status read
outputs the byte live, so every RE_n strobe returns the current value.

Interface mode
--------------

A target starts in SDR. Set Features (EFh) at ``mode_faddr`` (01h) with
P1[5:4] equal to ``ddr_if_code`` (2'b10) switches it to NV-DDR3, and
P1[5:4] = 00 back to SDR, after ``t_itc`` cycles counted from the latch of
P4. The target is busy for that time and any strobe to it before the time
has passed is an error (``tITC``). Reset (FFh) leaves a target in NV-DDR3
in NV-DDR3 and keeps its timing-mode feature, as ONFI 4 requires, and the
host must send it with NV-DDR3 timing. In SDR it sets the timing-mode
feature back to 0. In NV-DDR3 the target latches command and address cycles on WE_n as
in SDR and moves data with DQS and RE_n as below.

NV-DDR3 bursts
--------------

A data-output burst starts when RE_n falls (the read preamble). The first
rising edge of RE_n starts the data run, and RE_n then changes in every beat
of the run. The run ends at the first beat in which RE_n does not change.
Every transition of the run is one byte with one DQS edge, with one
exception: when the run already holds an even number of bytes (two or more)
and its last transition is a rise, that rise is the postamble and carries
no byte. So a burst of 2n bytes makes 2n + 1 transitions and ends high, as
in ONFI, and a single-byte burst (a status read) makes one rising transition.
A rise after the run has ended, such as one that follows a low beat, is also
the postamble. The die classifies each transition one beat late, when it
knows whether the run goes on, so the byte of that transition reaches the
PHY one beat later. An odd burst longer than one byte is not possible under
this rule. ``ddr_odd_bursts = 1`` makes every transition of the run a byte,
and then an even burst must hold low for a beat before its postamble rise.

Data input works the same way with DQS: ``dqs_oe`` high and DQS low is the
preamble, every DQS transition of the run latches the byte of its beat, and
the run ends at the first beat without a transition. Writes of even length
end low and need nothing more. An odd write ends high and must hold high for
a beat before the falling postamble edge, which then carries no byte.

Timing checks
-------------

Every gap is measured in beats at the die and compared twice: with
``4 * tmin[mode][i]`` (check name ``tXX_min``) and with ``4 * tim[mode][i]``,
the value the test programmed (check name ``tXX``). ``mode`` is the current
interface of the target. Both tables are loaded from the 128-bit timing
vector with ``set_mode_min`` and ``set_timing``. The defaults of both are the
reset values of the timing registers, which are the SDR timing mode 0 values
and the fastest NV-DDR3 values the model accepts.

========= ============================================================ =========
Check     Gap                                                          Modes
========= ============================================================ =========
tCS       CE_n low to the first WE_n or RE_n falling edge              both
tWP       WE_n low, every command, address and SDR data cycle          both
tWH       WE_n high between two cycles, and last rise to CE_n rising   both
tRP       RE_n low                                                     SDR
tREH      RE_n high between two strobes of one burst                   SDR
tWHR      last command or address latch to the first RE_n fall         both
          of the following output
tADL      last address latch to the first data latch                   both
tCCS      E0h latch to the first RE_n fall, or 85h address to          both
          the first data latch
tRR       LUN ready to the first RE_n fall of page data                both
tWB       latch of a confirm that makes the LUN busy (30h, 31h,        both
          32h, 35h, 3Fh, 10h, 11h, 15h, D0h, D1h, FFh, ECh, EEh,
          D4h, P4 of EFh or D5h, suspend, resume) to the WE_n
          fall of the next status command (70h or 78h)
tRHW      last RE_n rise to the next WE_n fall                         both
tCH       CE_n rise of one target to CE_n fall of another              both
tRPRE     RE_n fall to the first rise of the data run                  NV-DDR3
tRPST     RE_n high after the run to the next RE_n fall, WE_n          NV-DDR3
          fall or CE_n rise
tWPRE     ``dqs_oe`` rise with DQS low to the first DQS rise           NV-DDR3
tWPST     DQS low after the run to ``dqs_oe`` fall or CE_n rise        NV-DDR3
tITC      no strobe to the target before the interface change          both
========= ============================================================ =========

Protocol checks
---------------

================ ===================================================================
Check            Raised when
================ ===================================================================
ce_multi         two CE_n of the channel are low in one beat
re_no_target     RE_n rises in SDR capture mode with every CE_n high
cycle_hold       CLE, ALE or DQ changes while WE_n is low
dq_oe            DQ is not driven at a latching WE_n edge
cle_ale          CLE and ALE are both high at a WE_n rise
we_re_low        WE_n and RE_n are low together
we_at_ce_rise    CE_n rises while WE_n is low
dq_contention    ``dq_oe`` is high while the die drives DQ
phy_mode         ``phy_ddr`` differs from the interface of the die during output
mode             an SDR data cycle in NV-DDR3, or DQS toggling in SDR
no_output        a read strobe with no output selected
column           data in or out past the end of the page
data_in          data input with no program or Set Features open
address          too few, too many or unexpected address cycles
sequence         a confirm without its setup, 3Fh without a cache read, 31h without
                 a page read before it, a page read while a cache read is open
opcode           an opcode the model does not know
busy_lun         a command other than status, reset or suspend to a LUN with RDY at
                 0, an array command while the array is busy, data output from a
                 busy LUN, a target-level command while a LUN is busy
multi_lun        the other LUN of the target addressed between the first 80h of a
                 program group and its 10h or 15h
cache_hazard     a read confirm, a suspend or an 80h to its plane while a cache
                 register holds program data that has not moved to the array
                 (loaded after 80h, or waiting behind 15h)
suspended        a program, erase or cache read to a suspended LUN
suspend          suspend of a LUN that is already suspended or suspending
multi_plane      a plane twice in one group, or different pages in one group
plane            a plane number at or above ``planes``
program_over     a page programmed twice without an erase (``check_erased``)
feature          an unsupported data interface in the timing-mode feature
================ ===================================================================

Every check calls ``mnf_nand_pkg::report``, which counts it by name, puts a
``TR_ERROR`` entry in the trace and raises ``$error``. With
``quiet_errors`` set it prints instead, which only the self-test does.

Array times
-----------

All times are in clock cycles of 2.5 ns and apply to every die. The defaults
match the reset values of the long-timer registers where one exists.

============ ======= ===================================================
Field        Default Use
============ ======= ===================================================
t_r          20000   page read, 50 us
t_prog       120000  program, 300 us
t_bers       800000  erase, 2 ms
t_sus        4000    suspend latency
t_feat       400     Set and Get Features
t_rst        2000    Reset
t_itc        400     interface change
t_param      4000    parameter page read
t_cbsy       400     cache program busy
t_rcbsy      400     cache read busy
t_dbsy       200     multi-plane queue busy
============ ======= ===================================================

Bit errors
==========

Bit errors come from a threshold-voltage model with one read level. A cell
that holds 1 (erased) sits low and reads 0 when its voltage is above the read
level, and a cell that holds 0 (programmed) sits high and reads 1 when its
voltage is below it. Each state has a tail towards the read level, and the
tail's width at a read level is the probability that a cell of that state
reads wrong there.

Each bit of a programmed page is weak with probability ``p_cap`` (default
0.02) and has a weakness uniform in ``[0, p_cap)``, which is its place in its
state's tail. The weak cells of a page follow from a hash of the seed, the
page key and the page's program count, so they are fixed until the page is
programmed again. We draw the gaps between weak cells from the geometric
distribution, so a read costs the number of weak cells (about 2,950 a page)
rather than 147,456 trials.

The read level is moved by P1 of the LUN's feature at ``offset_faddr`` (89h,
the reset value of ``RR_FEAT_ADDR``), read as a signed byte ``k`` when the
read is confirmed. P2 to P4 are stored and read back but do not move the
level. A page has its own best level ``d`` (its drift), and with
``x = (k - d) / offset_step`` the two tails are

::

  t1(k) = min(p_cap, rber * scale * 2^-x)     cells holding 1
  t0(k) = min(p_cap, rber * scale * 2^x)      cells holding 0

A weak cell reads wrong exactly when its weakness is below the tail of its
own state. At ``k = d`` both tails are ``rber * scale``, which is then the
page's RBER, and any other level has more errors in total (1.25 times as
many at one ``offset_step`` away, 4.06 times at three). With ``offset_step``
of 2 (the default), a page with drift +6 read at offset 0 has 8 times the
errors in its erased cells and an eighth in its programmed ones, and a
ladder level of +4 gives 1.25 times the best rate.

Moving the level up turns erased cells right that were wrong and programmed
cells wrong that were right, and a cell changes its reading only once as the
level sweeps. Three reads at a lower level, the default and an upper level
therefore give, per bit, the read index ``{upper, lower, default}`` of the
min-sum decoder's unit document: 7 and 0 for cells that read the same at all
three levels, 5 for a cell that reads 1 except at the lower level, and 4 for
a cell that reads 1 only at the upper level. Indices 1, 2, 3 and 6 never
occur on the die, but the controller descrambles each read, which inverts all
three bits of about half the cells, so 2 and 3 appear in the decoder's input
in place of 5 and 4.

The drift of a page is 0 unless a test sets it with ``set_page_drift``, or
sets ``drift_max`` above 0 to give every page a drift from a hash of the
seed, the page key and the program count, uniform in ``-drift_max`` to
``drift_max``. The scale is 1 unless set with ``set_page_rber_scale``. At
offset 0 with no drift both tails are ``rber * scale``, so a page that a test
leaves alone has exactly the errors of a plain RBER model.

The scoreboard calls ``error_positions`` or ``predict_read`` with the same
arguments as the read and gets exactly the bits the die will flip. A change
of ``rber``, ``offset_step``, ``p_cap``, ``seed``, a drift or a page scale
changes the prediction for later reads too, so a test sets them before its
traffic.

Command trace
=============

The trace follows the tracer of "Real-time Emulation and Analysis of
Multiple NAND Flash Channels in Solid-state Storage Devices" (section 4.4):
one fixed header per command with its type, channel, target, parameters and
timestamp, and data transfers as entries of their own. Entries go to the
mailbox ``mnf_nand_pkg::trace_mb`` (class ``mnf_nand_trace``), and
``get_trace(entries)`` drains it. Status commands are left out unless
``trace_status`` is set, because polling would swamp the log.

============= ==============================================================
Field         Content
============= ==============================================================
kind          ``TR_READ`` ... ``TR_RESUME``, ``TR_DATA_OUT``, ``TR_DATA_IN``,
              ``TR_DONE`` (end of an array operation), ``TR_ERROR``
cycle         die-side clock cycle of the confirm, of the end of the data
              burst, or of the completion
stamp         ``$realtime`` when the entry was made
channel,      where; ``lun`` is -1 for target-level commands
target, lun
opcode        confirm opcode (30h, 10h, D0h ...); for ``TR_DONE`` the
              operation that ended
row, column,  address and planes of the operation
plane_mask
bytes,        data bursts: byte count and the cycle of the first strobe
start_cycle
data_hash     data bursts: FNV-1a (32 bit) of the bytes in bus order, so the
              scoreboard can tell a die-side from a controller-side mismatch
status        ``TR_DONE``: the status register after the operation
busy_cycles   ``TR_DONE``: array time from confirm to completion, including
              any suspension
since_prev    cycles since the previous command of the same LUN
feature_addr, features: address and P1 to P4
feature_data
ddr           interface of the target
text          error message
============= ==============================================================

Data bursts end at the next command or address latch or CE_n rise, so the
bus time of a read is ``cycle - start_cycle`` of its ``TR_DATA_OUT`` entry.
Cycles are counted where the dies see the pins, ``PHY_PIPE + 2`` cycles
after the controller drove them. The plusarg ``+nand_trace`` prints every
entry as it is logged.

Testbench interface
===================

Everything is in ``mnf_nand_pkg`` unless marked. ``nand_cfg()`` returns
the one configuration object, which the test fills before traffic.

================================================= ==================================================
Call                                              Effect
================================================= ==================================================
``nand_cfg().set_timing(ddr, tim)``               programmed timing set (``MNF_TIM_W`` packing)
``nand_cfg().set_mode_min(ddr, tim)``             mode minimums
``nand_cfg().t_r`` and the other times            array times in cycles
``nand_cfg().planes``, ``suspend_op``,            geometry, opcodes and feature addresses
``resume_op``, ``mode_faddr``, ``ddr_if_code``,
``offset_faddr``, ``id_bytes``
``nand_cfg().skew_enable``,                       PHY effects
``capture_delay_max``
``nand_cfg().check_erased``                       ``program_over`` on or off
``nand_cfg().power_up_cycles``                    cycles of idle pins at the start
``nand_cfg().ddr_odd_bursts``                     NV-DDR3 read burst rule
``nand_cfg().quiet_errors``                       print checks instead of ``$error``
``preload_page(ch, tgt, lun, row, data)``         store a page (bytes as they go on the bus)
``peek_page(ch, tgt, lun, row, data)``            stored page, returns 0 for an erased page
``page_programmed(ch, tgt, lun, row)``            page present in the store
``set_rber(rber)``                                RBER at a page's best read level
``set_page_rber_scale(ch, tgt, lun, row, s)``     weak page
``set_page_drift(ch, tgt, lun, row, d)``          best read level of a page (signed P1)
``error_positions(ch, tgt, lun, row, p1, pos)``   bit positions (byte * 8 + bit) a read flips
``predict_read(ch, tgt, lun, row, p1, data)``     page register contents after such a read
``rber_at(page_key(...), p1)``                    mean of the two tails of one page at P1
``tail_rate(page_key(...), p1, bit)``             the tail of the cells holding ``bit``
``inject_program_fail(ch, tgt, lun, row)``        next program of the row fails
``inject_erase_fail(ch, tgt, lun, row)``          next erase of the row's block fails
``get_trace(entries)``                            drain the command trace
``error_total()``, ``error_count(name)``,         check counts
``clear_errors()``
``skew_window(ch, bit, lo, hi)``                  passing taps of a DQ bit
``param_page(page)``                              the 256-byte parameter page
``mnf_nand_die_pkg::target_ddr(ch, tgt)``         interface of a target
``mnf_nand_die_pkg::lun_status(ch, tgt, lun)``    status register of a LUN
================================================= ==================================================

Injected failures are counted, so two calls fail the next two operations.

The parameter page carries the "ONFI" signature, 16,384 data and 2,048
spare bytes per page, 256 pages a block, 4,096 blocks and two LUNs, address
cycles 23h, two plane address bits, the array times in microseconds and the
integrity CRC (CRC-16, polynomial 8005h, initial value 4F4Eh, over bytes 0
to 253, stored at 254 and 255 least significant byte first). Read ID at 00h
returns ``id_bytes`` (default 4D 4E 46 44 10 02 34 00).

Readings of the specification
=============================

The interface leaves some details open. The model takes the reading
closest to ONFI, and these are the choices a controller must agree with.

#. In an NV-DDR3 read the rise that ends a run of an even number of bytes is
   the postamble and carries no byte, so multi-byte reads have even length
   (`NV-DDR3 bursts`_). The pins cannot tell that rise from the last byte
   of an odd burst, so one of the two has to be ruled out.
#. NV-DDR3 outputs of parameter page, features, ID and status carry each
   byte once, not twice as some ONFI modes do.
#. The data interface code 2'b10 in P1[5:4] selects NV-DDR3, as the reset
   value of ``MODE_FEAT_DATA`` (20h) implies. ONFI assigns 2'b10 to NV-DDR2
   and 2'b11 to NV-DDR3, so the code is a configuration field.
   The timing-mode number in P1[3:0] is stored but does not change the
   minimums.
#. Reset (FFh) changes no data interface. ONFI 4 returns a target to SDR
   on FFh only from NV-DDR and NV-DDR2, and keeps it in NV-DDR3. The only
   way back to SDR here is the timing-mode Set Features with P1[5:4] = 00.
#. tITC runs from the latch of P4 of the timing-mode Set Features.
#. tWB is a minimum wait of the controller from a busy-making confirm to
   the next status command on the same target, and tCH applies between
   CE_n of two different targets.
#. tADL and tCCS end at the first data latch (WE_n rise or DQS edge), as in
   ONFI, and 85h with two address cycles needs tCCS.
#. LUN Get and Set Features take the LUN number in bit 0 of their first
   address cycle.
#. Suspend and resume take the LUN's row address in three cycles or no
   address, in which case they apply to the last selected LUN.
#. Read DQ training (62h) takes four address cycles: LUN, invert mask and
   the two pattern bytes. Byte n of the output is pattern byte ``n mod 2``
   XOR the mask. Missing cycles default to mask 00h and patterns 55h, AAh.
#. 00h without address cycles after a status read returns to the output
   that was open before the status, at its current column.
#. A random cache read (00h-31h) starts the output of the previous page at
   the column given with that page's read, and 3Fh does the same for the
   last page. Cache reads use one plane.
#. The delay-line skew applies only in NV-DDR3 capture mode.
#. A failed program or erase leaves the array unchanged.
#. A copy-back program needs a 35h read of its own LUN and plane, with no
   other read of that LUN in between.

Self-test
=========

The self-test drives one channel model with its own beat-level driver
(``mnf_nand_bus_drv``), built from the bus cycles of ``interface.rst``. Every
result is an immediate assertion. It checks, in this order:

* bring-up: Reset, parameter page in SDR (signature, a bitwise CRC-16
  written separately in the test, three equal copies, geometry fields), Read
  ID, an SDR program and read, the switch of target 0 to NV-DDR3 and a Get
  Features of the timing mode,
* NV-DDR3 paths: page program and read, change read column, multi-plane
  program and erase, cache program and cache read of two pages, LUN features,
  training pattern, injected program and erase failures, suspend with a read
  in between and resume, suspend and resume of an idle LUN,
* the trace: program commands and completions counted, full-page data
  bursts counted, timestamps in order, the hash of a page burst,
* 24 programs across three targets, each overlapped with a read of the
  other LUN of its target that is read out after Read Status Enhanced,
* cache program status: two chains of 15h, 15h and 10h with the first or
  the second page failing, FAILC and FAIL at the RDY after the second 15h
  and after the 10h, and only the failed page left erased,
* chained four-plane cache programs: groups of 15h, 15h and 10h on one LUN
  and alternating on both LUNs of a target with status reads between the
  planes, a failing plane failing its whole group with FAILC at the next
  group's RDY, and suspend of a chained group with empty cache registers, a
  read while suspended and the resume, with RDY, ARDY and the suspend timed
  exactly,
* copy-back of a page with four bytes changed at column 100, with one
  ``TR_COPYBACK_READ`` and one ``TR_COPYBACK_PROGRAM`` in the trace,
* that all of the above raised no model check,
* one deliberate violation for each of tWP (above the mode minimum but below
  the programmed value, then below both), tWH, tCS, tCH, tWHR, tRHW, tADL,
  tCCS, tWB, tRR, tRPRE, tRPST, tWPRE, tWPST, tRP, tREH and tITC, and for
  busy_lun, multi_lun, cache_hazard, copyback_plane, copyback, sequence,
  opcode, program_over, ce_multi and cycle_hold, each asserting that its
  own check fired,
* a legal read after the violations that raises nothing,
* the error model: 40 pages at RBER 1e-3 for each of five model seeds within
  five standard deviations, and again for the fixed seed, the erased-cell
  errors at offset 02h at half the rate and the programmed-cell errors at
  twice the rate, both nested across the two levels, a page scaled by four,
  reproducible positions, bus reads at three offsets equal to
  ``predict_read``, and the three reads giving only read indices 0, 4, 5 and
  7, each of them seen,
* the PHY: taps outside every window invert every bit, one tap outside
  inverts one bit, centred taps read clean, both ways of ending an even
  NV-DDR3 burst, an odd burst with ``ddr_odd_bursts``, and a capture delay
  that stays within 16 cycles and varies.

Run it from the repository root::

  verilator --binary --timing --assert -j 2 -Wno-fatal -Wno-lint -Wno-style \
    --x-initial unique --x-assign unique -O2 -CFLAGS -O1 \
    -f dv/models/nand/nand.f dv/models/nand/selftest/mnf_nand_bus_drv.sv \
    dv/models/nand/selftest/mnf_nand_selftest.sv \
    --top-module mnf_nand_selftest -Mdir build/nand/obj -o selftest
  build/nand/obj/selftest +verilator+rand+reset+2 +verilator+seed+1

It prints ``selftest: PASS`` and the number of assertions, and stops at the
first failed assertion.

Limitations
===========

* The timing-mode number does not select different minimums, so one
  NV-DDR3 table serves every mode.
* The die does not check tREA, tRHZ, tDQSRE or any maximum, and models no
  read disturb, retention drift over time or program order within a block.
* A bit's delay-line window is one contiguous range of taps with hard
  edges. There is no jitter, so a tap at the edge of the window passes or
  fails every time.
* The trace mailbox is unbounded, so a long test that never calls
  ``get_trace`` keeps every entry in memory.
* Multi-plane cache read, ONFI Read Unique ID, Synchronous Reset (FCh) and
  Reset LUN (FAh) are not modelled and are reported as ``opcode``.
* A Reset during a program leaves the page as it was, where a real die
  leaves it undefined.
