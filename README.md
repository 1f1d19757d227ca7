# maoming-nfc

maoming-nfc is an eight-channel ONFI NAND back-end controller for an
enterprise SSD. It takes 64-byte descriptors from rings in host memory,
schedules them over 128 LUNs, runs the ONFI sequences on eight 1,600 MT/s
channels, and moves and protects the data with CRC-32 and QC-LDPC. The RTL is
Verilog-2005 for one 400 MHz clock on ASAP7, and the testbench is
SystemVerilog.

```
         APB                                          AXI4 256-bit
          |                                                |
     +----+----+  tok   +-----------+  stg/std   +---------+---------+
     |  mnf_q  |------->| mnf_sched |----------->|      mnf_buf      |
     +----+----+        +-----+-----+            | buffer, AXI, DMA  |
          ^ prt           lop | ^ lev            +--+---+---+---+----+
          |                   v |                   |   |   |   |
          |          +--------+-+--------+  nwr/nrd |   |   |   |
          +----------| mnf_chan x8       |<---------+   |   |   |
          |          | mnf_seq + mnf_if  |---- PHY x8   |   |   |
          |          +--------+----------+              |   |   |
          |               cwl v                         |   |   |
          |          +-------------------+  dj/dr  +----+-+ |   |
          +----------|      mnf_rr       |-------->|mnf_bf| |   |
                     +-------------------+         |  x2  | |   |
                                                   +------+ |   |
                              mnf_enc (CRC, LDPC) ----------+   |
                              mnf_xor (stripe parity) ----------+
```

## Features

- APB4 register file, four prioritized submission rings with weights, a
  completion ring with phase bit and interrupt coalescing, and a 512-entry
  command table.
- Per-LUN queues for 128 LUNs with read priority, the read-after-program and
  read-after-erase holds on a hazard row of eight open blocks (a read waits
  only for writes of its LUN fetched before it), multi-plane grouping,
  suspend and resume with an exact minimum time from the die's confirm,
  cache read chains (31h and 3Fh), cache program chains (15h), write aging
  and channel barriers.
- ONFI sequencers with Read Status Enhanced polling over interleaved LUNs,
  multi-plane reads (32h), programs and erases, cache program with the next
  page sent while the last one is in the array, features, parameter page,
  Read ID, the switch from SDR to NV-DDR3, read DQ training with a delay-tap
  sweep per bit and a pass or fail result per target, LUN timeout and
  channel soft reset; SDR and NV-DDR3 beat generation and a scrambler seeded
  by page address.
- 512 KiB page buffer in 64 SRAM macros with a 15-port crossbar,
  codeword-unit allocation, a stager and an AXI4 manager with 32 reads and
  32 writes outstanding.
- QC-LDPC code with 256-bit circulants and a 12 x 144 base matrix, rate
  0.917, an encoder at 256 bits a cycle with CRC insertion, and two
  bit-flipping decoders.
- A layered normalized min-sum decoder with 256 lanes and 3-bit soft input.
- Read recovery with up to four contexts on different LUNs: a retry ladder of
  up to 15 read-offset levels set with LUN Set Features, a soft read of
  three offset reads decoded by the min-sum decoder, and a rebuild from the
  other pages of the stripe that the read descriptor names, checked by the
  sector CRCs.
- Eight XOR stripe parity contexts in the buffer, accumulated at one word a
  cycle, with per-context member counts, PROG_PARITY straight from the
  context into channel units, release of the context once the parity
  page's data is on the NAND, and REGEN_PARITY, which refills a context from
  the stripe's pages after a parity page has failed to program.

The specification is in `doc/`: `interface.rst` for everything seen at the
ports and registers, `specification.rst` for the architecture and the derived
figures, `units/` for each unit, `dv/` for the testbenches, and
`design_review.rst` for the review of the plan. The software register header
is `sw/mnf_regs.h`.

## Building and testing

The tools are Verilator 5, slang, Yosys with read_slang, Python 3 with NumPy,
and zlib. The test command is

```
make lint test elab formal coverage mutants
```

CI runs these targets through `.ci/run`, three chains side by side, as
described in `doc/dv/ci.rst`.

| Target | What it runs |
| --- | --- |
| `make lint` | Verilator -Wall and slang on the shipped build, and Verilator -Wall with the bound checkers, the three side by side |
| `make test` | LDPC table check, register header check, NAND model self-test, unit testbenches of mnf_bf, mnf_enc, mnf_ms and mnf_sched, and the top-level tests of `dv/tests/cases/top_tests.list` |
| `make elab` | Yosys elaboration, failing on latches, combinational loops, and undriven or multiply driven nets |
| `make coverage` | line and branch coverage of `rtl/` and the cover points, merged from the runs of `make test` and judged against 90 % (`doc/dv/coverage.rst`) |
| `make mutants` | the mutants of `dv/mutants/mutants.tsv` for the units in `dv/mutants/enabled.list`, the top-level rows in one shared build of a copy |
| `make formal` | the SymbiYosys proofs of `formal/`, described in `doc/dv/formal.rst` |
| `make model` | the three Murphi models of the scheduler (outside CI, needs rumur) |
| `make uc1` | use case 1, a 2 ms run of random reads over all 128 LUNs (outside CI) |
| `make uc2`, `make uc3` | use case 2 and the three mixes of use case 3 (outside CI) |
| `make uc4` | use case 4, the soft decoder's frame error rate against NumPy min-sum (outside CI) |
| `make uc5` | use case 5, 256 moves over all LUNs at RBER 1e-3 with every destination read back (outside CI) |
| `make uc6` | use case 6, bring-up from random state and traffic on seeds 601 to 603 (outside CI) |
| `make random-long` | a longer run of the random mixed test (outside CI) |
| `make synth` | ORFS synthesis of every block alone and of the top with the blocks as black boxes, then slow-corner timing before placement of each block and of the linked top (outside CI); `make syn-<block>` and `make sta-mnf_top` run one step |

Every top-level test brings the channels up in SDR, trains them, switches
them to NV-DDR3 and runs there, except `apb_regs`, `sdr_program_read` and
`global_reset`. Tests that fail on the design as it stands stay in the suite.
They are listed in `dv/tests/cases/known_failures.list`, reported as
`KNOWN FAIL`, and do not fail the run.

## Measured results

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| Use case 1 user throughput over the last 1.5 ms of a 2 ms run | at least 10.2 GB/s | 10.02 GB/s at seed 201 and 10.17 GB/s at seed 202, missed; 10.51 GB/s at seed 201 with cache read off, which costs about 0.6 us of bus time per read (see the sched unit document, Throughput breakdown) | `make uc1` |
| Decoder busy cycles per codeword in use case 1 (RBER 1e-3, includes time a result waits to be taken) | | 276.7 and 275.2 for the two BF decoders | `make uc1` |
| BF decoder cycles per codeword at RBER 2e-3, jobs back to back | at most 288 | 167.2 | `make test-units` (`tb_bf`) |
| BF decoder cycles per codeword at RBER 1e-3 | | 154.4 | `make test-units` (`tb_bf`) |
| Bus time of a page read beside its data, NV-DDR3, idle channel | at most 0.9 us | 727.5 ns (291 cycles) | `make test-top` (`ddr_read_bus_time`) |
| Encoder cycles per page, jobs back to back | | 529 | `make test-units` (`tb_enc`) |
| Min-sum decoder cycles for 20 iterations, acceptance to result | at most 11,600 (29 us) | 11,534 (28.8 us) | `make test-units` (`tb_ms`) |
| Use case 2 write throughput | at least 9.37 GB/s (85 % of 11.02 GB/s) | 3.88 GB/s, 35.2 % of the bus bound, run to its end with no scoreboard error (seed 301) on an earlier revision; on the current one seed 301 stops on the watchdog at 4,000,000 cycles before its run ends, so it has no figure; a listed miss | `make uc2` |
| Use case 3 read latency and write throughput | 150 us, 70 % | no figure: the 1:64:256 and 1:64:512 mixes stopped on design faults (see known issues), 1:64:64 not run | `make uc3` |
| Use case 5, 256 moves over all LUNs at RBER 1e-3 | destination decodes to the source, no AXI data beats | every destination read back as the model predicts, 0 data beats, 0.70 GB/s relocated with the two relocation slots (measured on the revision before failed moves were completed by rr) | `make uc5` |
| Soft decoder frame error rate | at most twice NumPy min-sum | 1.07, 1.13 and 1.06 times NumPy at RBER 1.1e-2, 1.2e-2 and 1.3e-2 | `make uc4` |
| Use case 6, bring-up from random state, then traffic | pass on several seeds | seeds 601, 602 and 603 pass (64 parameter pages with good CRCs each, taps at the middle of every random window, no scoreboard error) | `make uc6` |
| Line and branch coverage of `rtl/` from the unit testbenches and the passing top-level tests | at least 90 % each | 97.3 % of lines, 95.2 % of branches; 52 of 56 cover points hit | `make coverage` |
| Testbench speed, four top-level runs side by side | 2 ms run under 30 minutes | about 5,800 cycles a second; the 2 ms `uc1` run took 4 minutes | `make uc1` |
| Mutant rows killed, proved equivalent or waived | every live row, at most two waived | 32 of 38 killed, 4 proved equivalent, M39 and M40 waived; 15 min 1 s for the unit rows and 23 min 50 s for the top-level rows with their 791 s schemata build, on the loaded machine | `make mutants` |

### Synthesis

`make synth` synthesizes every block alone with the ORFS Yosys step, one
block at a time, and then the top with the blocks as black boxes. OpenSTA
links the top netlist with every block netlist and times the whole hierarchy
at the slow corner and 400 MHz, including the paths that cross block
boundaries. Only data pins are timed, because the reset tree is not
buffered before placement. The eight channels share one mnf_chan netlist
built with `CHANNEL` 0, since the parameter only changes constant register
and LUN offsets. A block timed alone sees the SDC's port delays (30 % of the
period on every input and output), and its register-to-register slack,
which does not depend on them, is given as well. There is no wire load and
no buffering of high-fanout nets beyond what ABC inserts, which makes every
slack here optimistic. The cell counts
include the macros, and the reports are in `build/synth/<block>.timing.rpt`.
The figures were measured on the tree before this revision's changes to
mnf_sched (suspend deadlines, read marks, cache program), mnf_chan (read
groups, cache program) and mnf_buf, which have not been synthesized yet.
The mnf_rr row is from the current revision.

| Block | In the top | Cells | Macros | Worst slack alone | Register to register | Yosys time, peak memory |
| --- | --- | --- | --- | --- | --- | --- |
| mnf_xor | 1 | 43,492 | none | +731 ps | +1,566 ps | 2 min, 0.2 GB |
| mnf_rr | 1 | 44,545 | none | +149 ps | +383 ps | 8 min, 0.2 GB |
| mnf_q | 1 | 42,004 | 24 fakeregfile_128x64, 4 fakeram7_256x256 | +562 ps | +1,332 ps | 4 min, 0.2 GB |
| mnf_sched | 1 | 149,400 | 22 fakeregfile_128x64 | -834 ps | -301 ps | 24 min, 0.6 GB |
| mnf_chan | 8 | 120,705 | none | +617 ps | +935 ps | 12 min, 0.6 GB |
| mnf_ms | 1 | 432,275 | 164 fakeregfile_128x64, 20 fakeram7_256x256 | -82 ps | -82 ps | 34 min, 2.3 GB |
| mnf_buf | 1 | 423,994 | 64 fakeram7_256x256 | +355 ps | +975 ps | 15 min, 1.2 GB |
| mnf_enc | 1 | 218,642 | none | +1,296 ps | +1,296 ps | 16 min, 0.9 GB |
| mnf_bf | 2 | no figure | | | | not run, see known issues |

Each row was measured by `make syn-<block>`, which `make synth` runs for
every block. The machine was shared with test builds and Yosys had between
39 % and 75 % of a core, which explains the long times. mnf_rr registers its
`dr0` and `dr1` results at the block edge, and its worst path now runs from
the `msr_valid` input into the part FIFO. The misses of mnf_sched and mnf_ms
lie inside the blocks (see known issues).

The linked top holds 2,316,223 cells and 298 macros (88 fakeram7_256x256 and
210 fakeregfile_128x64) without mnf_bf, and its worst slack is -301 ps, with
a total negative slack of -551 ns (`make sta-mnf_top`, the last step of
`make synth`). Both mnf_bf instances are empty black boxes in it. Paths into,
out of and inside the decoders are therefore not timed, and this is not yet
the whole-top figure. The 20 worst
endpoints are all inside mnf_sched, on the path from the LUN register of
slot 2 in `u_pipe/u_slots` to the suspend state table in `u_susp`, at -301 ps
to -297 ps. OpenSTA needed 9 GB and 6 minutes for the linked top.

## Known issues

| Item | Reason |
| --- | --- |
| global_reset runs in SDR | its doorbell in the first cycle after reset reaches dies still in NV-DDR3 while the block is back in SDR, and FFh cannot bring them back (ONFI 4 keeps NV-DDR3 across FFh); `chan_global_reset_ddr` is the NV-DDR3 variant, with the dies power cycled with the block |
| Top-level test channel_reset | on seed 221 the reset no longer frees a unit twice: staged programs that have not reached seq keep their units and run after the reset, and the buffer waits for rr before it frees. The test still fails. Decoder and DMA of the reset channel are empty at the reset, because the channel completes little work while reads, members and recoveries are queued on it (61 refills in 400,000 cycles), and after the reset has completed the run hits the cycle watchdog with a command left. That hang is not traced; random_mix hangs on similar mixed traffic |
| REGEN_PARITY | a regeneration does not wait for programs of its member pages, so firmware posts it after they have completed, and posts a program or PROG_PARITY naming its context only after it has completed |
| MOVE gaps | a source codeword that fails its first decode now goes through the ladder, the soft read and the rebuild into its relocation slot, and a move that is still uncorrectable, or whose source or recovery read ends without data, completes with that status and programs nothing. A copy-back move whose source needs recovery falls back to 80h-10h. None of this has passed a top-level test yet (see the move test rows below). The rebuild of a move source reads its stripe from dwords 5 to 7 of the MOVE descriptor, which the reference model does not know, so it has no test. The source read does not wait for earlier programs of its page (a change in mnf_sched, `move_src_after_program`). A channel reset inside a copy-back hold is not tested. sched still sends a copy-back program as a cache page when another program of its LUN follows; seq confirms it with 10h, and the next page's staged data then waits one tPROG in seq holding four channel units (a change in mnf_sched and mnf_sched_pipe) |
| PROG_PARITY wait | a parity page that waits for members holds its LUN and a stager slot until they are accumulated, so reads of that LUN wait with it. A channel reset in that wait completes it ABORTED and leaves its context closing in q with its members, so the context is lost until a block reset. Keeping the PROG_PARITY in sched until its members are in needs a per-LUN flag in the sched pipeline, which is not built |
| Member count | a member whose staging is still waiting for units when its channel is reset is cancelled from its context's count and completes ABORTED, but `xor_member_reset` did not bring a member into that state (its member got units), so this path has no passing test. A member on a LUN marked failed is staged and accumulated before seq answers LUN_FAILED, so it needs no cancel, and `xor_member_failed` shows its PROG_PARITY going |
| Parity page aborted by a channel reset | a parity page that seq has taken is aborted, and the reset frees its units and so releases its context; firmware then regenerates the parity with REGEN_PARITY. No test runs this sequence. A parity page still staged in sched keeps its units and is programmed after the reset |
| Staged program on a failed LUN | seq answers a staged program on a LUN marked failed with LUN_FAILED without sending its data, so its four channel units stay taken until the next channel reset, and two such programs leave the channel no units for a page. `fail_staged_lun` (seed 523) shows the hang: both programs complete LUN_FAILED, then four full-page reads and two programs of other targets of channel 4 never complete, and `a_wait_unit` stops the run at cycle 378,304 on a unit request of channel 4 |
| Suspend after a cache chain | the 10h page that ends a cache program chain is never suspended, because the suspend state in sched takes the final event of the page before it as the end of the running write; reads of that LUN then wait for the whole tPROG of the last page. `fail_susp_cache_last` (seed 524, tPROG 20,000 cycles) measures it: a read posted 44 cycles after the last page entered the array got no suspend and reached the die 20,193 cycles later, after that page had ended |
| Read DQ training | a sweep waits for the whole channel to go idle |
| Top-level test random_mix | seeds 201 to 206 now stop on the wait-bound checker rather than the cycle watchdog: on seed 201 a staging job of channel 0 waits past its bound of 333,664 cycles, and on seed 204 a unit request of channel 6 waits past its bound of 322,688 cycles. The channel's units are therefore never freed for staging; which codewords hold them is not traced. sched now finishes a read group behind a running write instead of closing it after the second member, and chains no cache read behind a group member, which did not cure it |
| Top-level test sched_deadline_full | seed 421: the case of 128 writes started within SUSP_MIN_TIME passes, but in the case of three earlier confirms on one LUN the erase started with fewer earlier confirms than the case needs and was never suspended; whether the stimulus or sched is at fault is not traced |
| Use case 3 runs | uc3_512 (seed 333) now stops at cycle 297,186 on `mnf_sched_chk` `a_final_has_op` with no UNCORR before it. On channel 6, target 4, LUN 1 a four-plane program ended on the die at cycle 261,464, a SUSPEND reached the LUN 2,476 cycles later (the die logged nothing to suspend), a read was served, and its RESUME found nothing to resume 4,649 cycles before the assertion; `holes_susp_late` drives that case. uc3_256 (seed 332) left four-plane program groups uncompleted for 2.8 M cycles |
| Top-level test holes_susp_late | seed 707 never makes a SUSPEND reach a LUN after its program has ended, the case that stops uc3_512, so it fails its own check that the case occurred; the die logged 8 RESUMEs with nothing to resume, and no checker fired |
| Parity page read with recovery | recovery reads carry no NOCRC, so a parity codeword read with NO_CRC that fails its first decode is recovered with CRC checking on and ends uncorrectable; firmware should set NO_RCV with NO_CRC on a parity read |
| Use case 1 after cache read | `make uc1` (seed 201) now reaches 10.02 GB/s against 10.2 GB/s, where it reached 10.51 GB/s before this revision. The firmware model turns cache read on (`SCHED_CTRL` reset value 7), so random reads queued for one LUN now run as cache read chains, and sched also holds a third read-group member and waits for the other LUN of a target before a program group; which of these costs the throughput has not been measured |
| Use case 2, listed miss | `make uc2` (seed 301) runs to its end with no scoreboard error but reaches 3.88 GB/s against 9.37 GB/s. Only five stripe groups were posted in the 800,000 cycles, because the firmware model waited for contexts to be released. The likely cause, from reasoning and not yet traced, is that a group takes both LUNs of each of its targets while a program group starts only when the other LUN of its target is quiet, so the second LUN's members, and with them the parity page and the context release, wait for a whole tPROG |
| Move tests on this revision | `cb_move` (seed 521) and `move_copyback` (seed 507) failed on the integration revision on checks of their own (the 85h data input counted as an intruder, the copy-back program looked for as TR_PROGRAM), which are corrected but not run again. `move_rcv_ladder` (seed 508) stopped at cycle 24,000 on an rr checker assertion made stale by the edge registers, since replaced. `move_rcv_soft`, `move_src_timeout` and `move_src_after_program` (seeds 509 to 511) have not been run |
| Rebuild limits | a stripe member that fails its BF decode ends the rebuild (members get no ladder or soft read), and members are read one at a time |
| Recovery pending table | when its 16 entries are full, host codewords on every channel wait in rr's main queue. seq lands a channel's codewords in order, so a recovery codeword behind a waiting host codeword cannot land, no context finishes and the wait never ends (random_mix seed 201 hangs so, traced in the hang dump). A separate landing port for recovery codewords from seq to rr is needed and not built |
| Soft read with reset registers | with RR_CTRL at its reset value (7) and no ladder levels, a failing codeword goes to a soft read with a zero LLR table, costing three reads and a min-sum decode before it is reported uncorrectable |
| Allocator free in the free_all cycle | the formal proof of `mnf_buf_alloc` needs the assumption that no unit of a channel is freed in the cycle of that channel's `free_all`; without it a unit can be granted twice. mnf_buf now ties `free_all` low and frees a reset channel's held units through the mask port after the channel has drained, so the assumption only matters for the allocator on its own |
| Timing of mnf_ms at 400 MHz | -82 ps alone (`make syn-mnf_ms`). The read enable of the P memory in `u_p_ram` drives the `ren_in` pins of 32 fakeregfile_128x64 macros from one NOR2x1 with 1.0 ns of slew, after `u_dec` `p_raddr[3]` has already driven 70 loads. It may close once placement buffers the net. If not, the enable can be registered once per macro column |
| Timing of the whole top at 400 MHz | -301 ps without mnf_bf (`make synth`). The path runs from `lun_reg` of a slot in `u_pipe/u_slots` through the 128-bit slot decode `lun_slot`, the channel pick and grant, the dispatch LUN mux `disp_lun` and `u_pipe` into `state_reg` of `u_susp`, about 50 cells. Registering the dispatch LUN or the slot decode before the suspend table would cut it. mnf_bf was not synthesized in the last run for lack of time on the shared machine, so the decoders are not in the figure, and mnf_rr alone misses by 13 ps on a path from its `dr0_valid` input that the top would time only with mnf_bf |
| Mutants | M39 and M40 (ms) are waived as equivalent, the table's only two waivers, because their eqy proofs on mnf_ms_dec have not finished (three runs of M39 stopped after 33, 40 and 34 minutes, none with a failed partition). Every other live row is killed or proved equivalent, and the rows of all nine units run in CI. The proofs of M03, M10, M11 and M28 are not rerun by `make mutants` |
| CI time | a whole `.ci/run` has not been timed on an idle machine. Its steps were timed on the shared machine (`doc/dv/ci.rst`). From those figures we expect the chain of `make test-top` alone to take about 25 minutes on eight idle cores, most of it the 95 top-level runs, so CI as a whole is likely to stay over its half-hour aim |
