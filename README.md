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
| `make elab-reduced` | the same elaboration checks on mnf_bf, mnf_enc and mnf_ms at 32-bit circulants (`syn/reduced.ys`, outside CI) |
| `make coverage` | line and branch coverage of `rtl/` and the cover points, merged from the runs of `make test` and judged against 90 % (`doc/dv/coverage.rst`) |
| `make mutants` | every row of `dv/mutants/mutants.tsv`, the top-level rows in one shared build of a copy and the rows of each unit testbench in one build of their own, and prints the rows killed, proved equivalent, waived and survived |
| `make mutants-eqy` | the equivalence proofs of the mutant rows that no test can kill (outside CI; `EQY_ROWS` picks the rows) |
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
| Use case 1 user throughput over the last 1.5 ms of a 2 ms run | at least 10.2 GB/s | 10.11 GB/s at seed 201 on the current revision (seed 202 not rerun) and 10.17 GB/s at seed 202 on an earlier revision, missed; 10.51 GB/s at seed 201 with cache read off on an earlier revision, which costs about 0.6 us of bus time per read (see the sched unit document, Throughput breakdown) | `make uc1` |
| Decoder busy cycles per codeword in use case 1 (RBER 1e-3, includes time a result waits to be taken) | | 276.7 and 275.2 for the two BF decoders | `make uc1` |
| BF decoder cycles per codeword at RBER 2e-3, jobs back to back | at most 288 | 167.2 | `make test-units` (`tb_bf`) |
| BF decoder cycles per codeword at RBER 1e-3 | | 154.4 | `make test-units` (`tb_bf`) |
| Bus time of a page read beside its data, NV-DDR3, idle channel | at most 0.9 us | 727.5 ns (291 cycles) | `make test-top` (`ddr_read_bus_time`) |
| Encoder cycles per page, jobs back to back | | 529 | `make test-units` (`tb_enc`) |
| Min-sum decoder cycles for 20 iterations, acceptance to result | at most 11,600 (29 us) | 11,534 (28.8 us) | `make test-units` (`tb_ms`) |
| Use case 2 write throughput | at least 9.37 GB/s (85 % of 11.02 GB/s) | 7.22 GB/s at seed 301 (65.5 % of the bus bound), missed, with no scoreboard error; seed 302 not run on this revision. The bus is idle 31.5 % of the window, 25.9 % with a member waiting in its sched slot for the next member's staging and 4.1 % with a busy die, mostly on channel 0 (see the sched unit document, Throughput breakdown). 6.89 GB/s at seed 301 and 6.80 GB/s at seed 302 before units were granted one at a time | `make uc2` |
| Use case 3 read latency and write throughput | p99 read completion at most 150 us, write throughput at least 70 % of use case 2, read bus time beside the data at most 0.9 us | 1:64:64 and 1:64:512 (seeds 331 and 333) run to their end with no scoreboard or checker error in 1,542,122 and 1,611,691 cycles. 1:64:256 (seed 332) prints its window figures and then hangs (see known issues). Read latency p99 204.1, 323.9 and 468.1 us (1:64:64, 1:64:256, 1:64:512), missed. Write throughput 8.14, 6.58 and 4.84 GB/s, which is 113 %, 91 % and 67.0 % of use case 2's 7.22 GB/s at seed 301, so 1:64:512 misses. Read bus time beside the data 3,994, 2,891 and 2,103 ns from the test's die trace, missed (see known issues for what it counts), and 0.89, 0.95 and 1.01 us from the perf monitor's engine cycles with the suspend and resume, of which the read's own phases are 0.50, 0.65 and 0.79 us. 86, 206 and 222 suspends | `make uc3` |
| Use case 5, 256 moves over all LUNs at RBER 1e-3 | destination decodes to the source, no AXI data beats | every destination read back as the model predicts, 0 data beats, 0.70 GB/s relocated with the two relocation slots (measured on the revision before failed moves were completed by rr) | `make uc5` |
| Soft decoder frame error rate | at most twice NumPy min-sum | 1.07, 1.13 and 1.06 times NumPy at RBER 1.1e-2, 1.2e-2 and 1.3e-2 | `make uc4` |
| Use case 6, bring-up from random state, then traffic | pass on several seeds | seeds 601, 602 and 603 pass (64 parameter pages with good CRCs each, taps at the middle of every random window, no scoreboard error) | `make uc6` |
| Line and branch coverage of `rtl/` from the unit testbenches and the passing top-level tests | at least 90 % each | 98.8 % of lines (5,452 of 5,518), 97.4 % of branches (3,093 of 3,177); 60 of 60 cover points hit, in the `.ci/run` of this revision's merge | `make coverage` |
| Testbench speed, four top-level runs side by side | 2 ms run under 30 minutes | about 5,800 cycles a second; the 2 ms `uc1` run took 4 minutes | `make uc1` |
| Timing of the whole top at 400 MHz, slow corner, before placement | no negative slack | -315 ps, missed, all failing endpoints inside mnf_sched; every block-crossing path meets timing (see Synthesis) | `make synth` |
| Mutant rows killed, proved equivalent or waived | every row, at most two waived | 35 of 41 killed and 6 proved equivalent, none waived, none survived. In the `.ci/run` of this revision's merge 34 rows were killed and M31 was not found, because the xor member count it mutates had been rewritten. The row now points at the new line and is killed by `xor_stripe` (seed 1) in a run of that row alone | `make mutants` |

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
Every row comes from one `make synth` of the tree before this revision's
merge (the channel reset drop of every queued command, the codeword unit
grants, the second soft region and the resume wait are not in it). It ran
alone at first and later beside test builds, and took 93 minutes for the
nine blocks, the top and the linked timing.

| Block | In the top | Cells | Macros | Worst slack alone | Register to register | Yosys time, peak memory |
| --- | --- | --- | --- | --- | --- | --- |
| mnf_xor | 1 | 43,377 | none | +835 ps | +1,576 ps | 1 min, 0.2 GB |
| mnf_rr | 1 | 46,888 | 16 fakeregfile_128x64 | -237 ps | +84 ps | 2 min, 0.2 GB |
| mnf_q | 1 | 42,526 | 24 fakeregfile_128x64, 4 fakeram7_256x256 | +561 ps | +1,331 ps | 1 min, 0.2 GB |
| mnf_sched | 1 | 168,648 | 22 fakeregfile_128x64 | -243 ps | -70 ps | 12 min, 0.7 GB |
| mnf_chan | 8 | 182,524 | none | +66 ps | +381 ps | 8 min, 1.2 GB |
| mnf_ms | 1 | 446,926 | 164 fakeregfile_128x64, 20 fakeram7_256x256 | +602 ps | +602 ps | 16 min, 2.1 GB |
| mnf_buf | 1 | 428,578 | 64 fakeram7_256x256 | +342 ps | +1,072 ps | 10 min, 1.2 GB |
| mnf_enc | 1 | 218,642 | none | +1,296 ps | +1,296 ps | 6 min, 0.9 GB |
| mnf_bf | 2 | 490,786 | 20 fakeram7_64x256 | +1,107 ps | +1,400 ps | 15 min, 1.3 GB |

Each row was measured by `make syn-<block>`, which `make synth` runs for
every block. The worst path of mnf_rr alone starts at its `msr_valid` input
and depends on the assumed port delay, and in the linked top the min-sum
results into rr meet timing. The worst path of mnf_sched alone starts at
its `ch_reset_req` input. Its register-to-register miss lies inside the
block (see known issues).

The circulant width of mnf_bf and mnf_enc (`CIRC`) and the lane count of
mnf_ms (`LANES`) are parameters for reduced-size builds, which
`yosys -q syn/reduced.ys` elaborates at 32 bits and `make syn-<block>
BUILD=build/reduced MNF_TOP_PARAMS="CIRC 32"` synthesizes (`LANES 32` for
mnf_ms). A reduced build keeps the 256-bit buffer ports and CRCs and does
not decode or encode the product's code. The unit documents say what scales.
The reduced mnf_bf has also been synthesized: 187,445 cells, no macros and
+1,083 ps alone.

The linked top holds 3,837,357 cells and 354 macros (40 fakeram7_64x256, 88
fakeram7_256x256 and 226 fakeregfile_128x64), both decoders included, and
its worst slack at 400 MHz is -69.6 ps, with a total negative slack of
-9.0 ns (`make sta-mnf_top`, the last step of `make synth`). The 20 worst
endpoints are all inside mnf_sched, from the `fin_lun` register of `u_pipe`
to its recovery read hold `lun_rcv_held`. Every path that crosses a block
boundary meets timing. The worst of them, at +296 ps, runs from the timing
registers in `u_q/u_regs` to the LUN timers of every channel's sequencer.

## Known issues

| Item | Reason |
| --- | --- |
| global_reset runs in SDR | its doorbell in the first cycle after reset reaches dies still in NV-DDR3 while the block is back in SDR, and FFh cannot bring them back (ONFI 4 keeps NV-DDR3 across FFh); `chan_global_reset_ddr` is the NV-DDR3 variant, with the dies power cycled with the block |
| REGEN_PARITY | a regeneration does not wait for programs of its member pages, so firmware posts it after they have completed, and posts a program or PROG_PARITY naming its context only after it has completed |
| MOVE gaps | a source codeword that fails its first decode is recovered into its relocation slot, and the final event of a move's ladder or soft read ends a recovery read in sched, not a write. The source read of a move now waits in sched's recovery entries for earlier programs of its page, as a recovery read does, but `move_src_after_program` (seed 511) passed also on a revision without that hold, so it does not show the hazard at that seed (why is not traced). The hold takes the read's marks after its slot grant, so the read can wait for more writes than it must, and an erase fetched after a move can still go before the move's source read (reasoned, not tested). Copy-back (00h-35h, 85h-10h) is built for moves within one LUN and plane whose program heads the LUN's write list, and sched sends the copy-back program as a lone page with nothing staged behind it. The copy-back hold starts when the read is loaded into the recovery entries, and the read of another move of that LUN is loaded only after the hold ends. A first verdict with the fail bit ends the hold, so recovery reads reach the LUN and the program goes with 80h-10h. A channel reset clears the copy-back mark, so the program goes with 80h-10h and the whole slot after the reset (`ver_reset_copyback`, seed 806, passes) |
| PROG_PARITY wait | a parity page that waits for members holds its LUN and a stager slot until they are accumulated, so reads of that LUN wait with it. A channel reset in that wait completes it ABORTED, and the context is released once its last member is in (`xor_parity_wait_reset`, seed 1, passes). Keeping the PROG_PARITY in sched until its members are in needs a per-LUN flag in the sched pipeline, which is not built |
| Member count | a member whose staging is still waiting for units when its channel is reset is cancelled from its context's count and completes ABORTED without IN_PARITY, and the context's PROG_PARITY then goes (`xor_member_reset`, seed 1, passes). A member on a LUN marked failed is staged and accumulated before seq answers LUN_FAILED, so it needs no cancel, and `xor_member_failed` shows its PROG_PARITY going. When the cancelled member was the only one of its stripe, the context stays empty and the COPY of its PROG_PARITY writes a page of zeros, where it used to leave the parity units' old contents in place (`chan_reset_empty_parity`, seed 1, passes, and `channel_reset` seeds 221 to 223, which failed on that page before) |
| Parity page aborted by a channel reset | a parity page that seq has taken is aborted, and the reset frees its units and so releases its context; firmware then regenerates the parity with REGEN_PARITY. No test runs this sequence. A parity page still staged in sched keeps its units and is programmed after the reset |
| Suspend after a cache chain | the page that ends a cache program chain goes with 10h on an idle LUN once the page before it has ended, so it can be suspended like any program. `fail_susp_cache_last` (seed 524, tPROG 20,000 cycles) posts a read once that page is in the array (cycle 56,234) and passes: SUSPEND at 58,255, the read confirmed at 62,377 and completed 13,872 cycles after posting, and the last page ended at 83,200. The chain's 15h pages are still not suspended |
| Read DQ training | a sweep waits for the whole channel to go idle |
| Top-level test random_mix | seeds 201 to 206 pass in the `.ci/run` of this revision, in 1,040,312 to 2,003,941 cycles, and left the known-failures list after that run. Failed first decodes now wait in a spill queue behind rr's pending table, so host codewords no longer wait for recovery. The test reads unwritten pages, and each failing codeword takes a full soft step (see Recovery throughput), so its cycle budget was raised from 1,500,000 to 3,000,000 cycles. Seeds 201 and 204 met the old budget with recovery still working and no wait bound fired |
| Use case 3 runs | 1:64:64 and 1:64:512 run to their end and pass on this revision. 1:64:256 (seed 332) hangs: a two-plane erase group of channel 6, target 3, LUN 0 (cid 1563 and 1564, posted at cycle 645,366) and two reads of that LUN queued behind it (cid 1587 and 1602) never complete, the LUN's seq context sits in its array-time wait (state BUSY) with one operation from sched and 11 commands in sched's lists, and the run ends at its 3,500,000-cycle watchdog with 206 suspends and 200 resumes. The same seed ran to its end on the revision before this one's merge, and the cause is not traced. The resume wait in seq, the codeword unit grants and the second soft region are the changes of this merge that act in this test. The read latency and the read bus time beside the data miss at every mix, and the write ratio misses at 1:64:512. The perf monitor prints the slowest 1 % of reads with the time each spent in every step. Nearly all of their time is spent queued in sched while a program or erase runs on their LUN: at 1:64:64 (seed 331) the two slowest waited 144 and 134 us there with one suspend of their LUN, and at 1:64:512 (seed 333) the slowest waited 360 to 1,910 us with no suspend of their LUN while they were queued. Why those reads do not suspend the running operation (the aging limit, SUSP_MAX_COUNT or a rule of the suspend table) is not traced. At 1:64:512, 3 reads had not completed 400,000 cycles after the run and were counted at their age |
| Use case 1 after cache read | `make uc1` (seed 201) reaches 10.11 GB/s on the current revision against 10.2 GB/s, where it reached 10.51 GB/s before this revision. The firmware model turns cache read on (`SCHED_CTRL` reset value 7), so random reads queued for one LUN now run as cache read chains, and sched also holds a third read-group member and waits for the other LUN of a target before a program group; which of these costs the throughput has not been measured |
| Use case 2, listed miss | `make uc2` reaches 7.22 GB/s at seed 301 against 9.37 GB/s, up from 6.89 GB/s, with units granted one at a time and staging codeword by codeword (seed 302 not run). A staged member still waits 10.9 us in its sched slot for the next member's staging, and 5.8 us from its fourth unit to its `std`, because the metadata burst, the encode and the XOR accumulation wait for all four units. A member that goes to seq before the next member's `std` and a PROG_PARITY that waits in sched without a LUN or stager slot are not in the design (see the sched unit document, Throughput breakdown) |
| Move tests on this revision | `move_channels` to `move_src_after_program` (seeds 501 to 511), `cb_move` (521) and `dr16_move_order` (716) pass, source recovery included (`move_rcv_ladder`, `move_rcv_soft`, `move_uncorrectable`). `move_src_after_program` does not show the hazard it was written for (see MOVE gaps). `make uc5` has not been run on this revision |
| Rebuild limits | a stripe member that fails its BF decode ends the rebuild (members get no ladder or soft read), and members are read one at a time |
| Soft read with reset registers | with RR_CTRL at its reset value (7) and no ladder levels, a failing codeword goes to a soft read with a zero LLR table, costing three reads and a min-sum decode before it is reported uncorrectable |
| Recovery throughput | a failed first decode waits in rr's 16-entry pending table or a 2,048-record spill queue, and four contexts recover codewords on different LUNs. Soft reads land in two soft staging regions (15,168 and 15,600, with the rebuild region moved to 16,032), so one context reads while the single min-sum decoder works on another's codeword, and the regions are granted round robin. A soft step of random_mix is 93 % reads, about 14,400 cycles a step with the LUNs idle and 970 of them decoding, measured with a probe on a copy of the revision before. With two regions `rr_soft_parallel` (seed 412) recovers 30 codewords on eight LUNs in 246,303 cycles, and random_mix seed 204 gave one result every 7,400 cycles under host traffic instead of 14,400 and passed in 963,023 cycles, on a build just before the last rr fix. Only two contexts can read at once, because the buffer has 64 words left above the rebuild region |
| Allocator free in the free_all cycle | the formal proof of `mnf_buf_alloc` needs the assumption that no unit of a channel is freed in the cycle of that channel's `free_all`; without it a unit can be granted twice. mnf_buf now ties `free_all` low and frees a reset channel's held units through the mask port after the channel has drained, so the assumption only matters for the allocator on its own |
| Timing of the whole top at 400 MHz | -69.6 ps with every block and both decoders in the link (`make synth`, last step `make sta-mnf_top`), total negative slack -9.0 ns. Every failing endpoint lies inside mnf_sched, on the path of the mnf_sched row below, and every path that crosses a block boundary meets timing (worst +296 ps). The slacks are before placement, with no wire load, so layout will take margin from every block. mnf_rr alone misses by 237 ps on a path from its `msr_valid` input that depends on the assumed port delay, and meets timing in the linked top. These figures are from the tree before this revision's merge (see Synthesis) |
| Mutants | no row is waived and none survives. M42, M43 and M44 bring back the faults of M05, M30 and M32, which had left the table, and are killed. `make mutants` runs every row of the table and prints the counts. The proofs of M03, M10, M11, M28, M39 and M40 are not rerun by `make mutants`, which takes their results from the table after finding their lines (`make mutants-eqy` reruns them) |
| CI time | the `.ci/run` of this revision's merge took 3,930 s with `make test` as the longest step (3,915 s), beside other runs on the machine. The one of the revision before took 3,435 s on a quiet machine. `make test` set that time: a 711 s top-level build, then 129 top-level runs at eight jobs in 2,714 s (18,800 s of CPU time), while lint (315 s), elab (274 s), formal (97 s) and mutants (972 s) ran beside it. The runs now start longest first by the times of that run, which a replay of it puts at about 220 s less (doc/dv/ci.rst). Even packed perfectly the runs need about 2,350 s of eight jobs, and the six `random_mix` seeds hold 27 % of that, so the aim needs shorter or fewer top-level tests. The two Verilator lint passes check different things (a bound checker hides an unused RTL signal from the warning), so both stay |
| Program behind a cache page | a program staged as the next cache page goes with 10h behind the 15h page when a read arrives while it is staged, and seq reports the page before it only when both have left the array, so sched cannot suspend it and the read waits for both pages. The chain's own last page waits for an idle LUN and is suspendable, so only this case is left. Holding such a page until the LUN is idle would cure it at the cost of the channel units it keeps. Found by reading `mnf_sched_susp`, not measured |
| Timing of mnf_sched at 400 MHz, listed miss | -70 ps register to register and -243 ps alone (`make syn-mnf_sched` in the `make synth` of the tree before this revision's merge, which has the first channel reset drop). The register path runs from `fin_lun` in `u_pipe` to the recovery read hold `lun_rcv_held`, and the -243 ps path starts at the `ch_reset_req` input and depends on the assumed port delay. The block was at -7 ps register to register before the channel reset drop was merged, after -315 ps, -276 ps, -834 ps and -245 ps in earlier attempts. This revision's drop of every queued command has not been synthesized |
| Channel reset and queued commands | sched drops every command queued for a channel when its reset starts, XOR members, parity pages, moves and the writes behind them included, and the recovery and move source reads waiting in its recovery entries end ABORTED through rr. A dropped member is taken off its context's count over `xcn`, a dropped PROG_PARITY releases its context through q, and a dropped move frees its relocation slot. `ch_reset_done` waits until nothing fetched before the reset is queued, which the sched checker asserts (`a_reset_done_clean`). The directed tests `ver_drop_member`, `ver_drop_parity`, `ver_drop_move`, `ver_drop_held_read`, `ver_drop_recovery` and `ver_drop_twice` (seeds 831 to 836) pass. A move whose source read runs on another channel keeps the destination channel's reset waiting until the read and its decode end, a doomed move whose source read was lost completes with rr's held status rather than ABORTED, and a move that waits for a slot through two resets of its source channel, with its program on another channel, still runs (all three reasoned, not run) |
| Top-level tests reset_queued and ver_reset_random | `reset_queued` (seed 531) now ends every queued command ABORTED, but only 5 of them through sched's parts, because its 8 reads were already in recovery at the reset and end through rr. Why they were read before their page's program had ended is not traced. After the mode switch and training, reads of rows programmed after the reset on channel 3 end UNCORR (cid 56, row 06000), as in the test's first run, which points at seq or training rather than sched. The test stays on the known-failures list. `ver_reset_random` seed 811 passes since sched drops every queued command, and seeds 812 and 813 fail on the same fault. Stripe members fetched before the reset (812: cid 189 on channel 2 and cid 230 on channel 7; 813: cid 197 of channel 0, target 5, row 04b00, completed at cycle 569,340) complete ABORTED without IN_PARITY although their pages were accumulated into their contexts, so the parity of those stripes holds pages that the firmware is told are not in them. Seed 812 passed with the channel reset drop alone and fails after the merge with the codeword unit grants, which also change what a reset does to a staging job. Not traced |
| Staged program and channel reset | the units of a program whose `std` waits in buf's output slice at a channel reset are marked staged when the stager pushes the `std` into the slice, so the reset keeps them. Fixed by reasoning from the RTL, and no test provokes the case, which needs sched's LUN operation queue of the reset channel full during the reset and a second `std` of that channel behind sched's skid |
| AXI writes outstanding | the requirements allow 32 writes outstanding, but buf lets up to four bursts share a write ID (data and metadata bursts of one codeword, split at 4 KiB), so more than 32 write bursts can be outstanding. A copy of seq that served one LUN's unit requests in a row raised the short window of `uc1_short` (seed 205) from 7.69 to 9.70 GB/s and then stopped on the AXI memory model's limit, 33 writes outstanding at cycle 277,658. That change is not in the design. The test passes on the design as it stands, and buf does not yet count its outstanding write bursts |
| Completion write error | after a SLVERR on a completion write, q sends the entry again to the same slot, as the interface says, and `f_entry_once` of the top checker counts it as a second completion (`ver_cq_error`, seed 843, a known failure). How CQ_CTRL.STOPPED is cleared is not written down |
| Wait bounds of sched and rr | `mnf_wait_chk` bounds a command in sched, a parity page with every member in and a recovery context, but with LTIM_TIMEOUT at its reset value these bounds lie far beyond any test's cycle budget, and the recovery context bound allows 2,048 recoveries ahead, so they catch a hang only in a test that lowers LTIM_TIMEOUT |
| Suspend polling | seq polls a suspending die from tWB on at `LTIM_POLL`, about seven polls per suspend in use case 3 (327 ns per read at 1:64:64, seed 331), because no register gives tSUS. A resumed program or erase now waits for the rest of its array time before its first poll |
| Use case 3 bus-time figure | `test_uc3` prints a read's bus time from the die trace by counting each CE_n-low stretch that holds the read's 30h or is charged to its LUN, and CE_n stays low on the last target while the engine is idle, so a stretch can hold the read's tR or the other LUN's program data. The perf monitor charges engine cycles to the phase on the bus and gives 0.50 us per read for the read's own phases and 0.91 us with its suspend and resume at 1:64:64 (seed 331, on a build with the resume wait and the unit request change that is not in the design). Reasoned from the test and the die model, no single read traced |
