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
  cache read chains (31h and 3Fh), write aging and channel barriers.
- ONFI sequencers with Read Status Enhanced polling over interleaved LUNs,
  program, erase, features, parameter page, Read ID, the switch from SDR to
  NV-DDR3, read DQ training with a delay-tap sweep per bit and a pass or
  fail result per target, LUN timeout and channel soft reset; SDR and
  NV-DDR3 beat generation and a scrambler seeded by page address.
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
  context into channel units, and release of the context once the parity
  page's data is on the NAND.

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

| Target | What it runs |
| --- | --- |
| `make lint` | Verilator -Wall and slang on the shipped build, and the bound checkers |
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
| `make synth` | ORFS synthesis and slow-corner timing before placement, of the top or of one block with `SYN_TOP` and `SYN_F` (outside CI) |

Every top-level test brings the channels up in SDR, trains them, switches
them to NV-DDR3 and runs there, except `apb_regs`, `sdr_program_read` and
`global_reset`. Tests that fail on the design as it stands stay in the suite.
They are listed in `dv/tests/cases/known_failures.list`, reported as
`KNOWN FAIL`, and do not fail the run.

## Measured results

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| Use case 1 user throughput over the last 1.5 ms of a 2 ms run | at least 10.2 GB/s | 10.02 GB/s, missed (10.51 GB/s before cache read chains and the new read-group and pair-wait rules) | `make uc1` |
| Decoder busy cycles per codeword in use case 1 (RBER 1e-3, includes time a result waits to be taken) | | 276.7 and 275.2 for the two BF decoders | `make uc1` |
| BF decoder cycles per codeword at RBER 2e-3, jobs back to back | at most 288 | 167.2 | `make test-units` (`tb_bf`) |
| BF decoder cycles per codeword at RBER 1e-3 | | 154.4 | `make test-units` (`tb_bf`) |
| Bus time of a page read beside its data, NV-DDR3, idle channel | at most 0.9 us | 727.5 ns (291 cycles) | `make test-top` (`ddr_read_bus_time`) |
| Encoder cycles per page, jobs back to back | | 529 | `make test-units` (`tb_enc`) |
| Min-sum decoder cycles for 20 iterations, acceptance to result | at most 11,600 (29 us) | 11,534 (28.8 us) | `make test-units` (`tb_ms`) |
| Use case 2 write throughput | at least 9.37 GB/s (85 % of 11.02 GB/s) | 3.88 GB/s, 35.2 % of the bus bound, run to its end with no scoreboard error (seed 301); a listed miss after two attempts | `make uc2` |
| Use case 3 read latency and write throughput | 150 us, 70 % | no figure: the 1:64:256 and 1:64:512 mixes stopped on design faults (see known issues), 1:64:64 not run | `make uc3` |
| Use case 5, 256 moves over all LUNs at RBER 1e-3 | destination decodes to the source, no AXI data beats | every destination read back as the model predicts, 0 data beats, 0.70 GB/s relocated with the two relocation slots (measured on the revision before failed moves were completed by rr) | `make uc5` |
| Soft decoder frame error rate | at most twice NumPy min-sum | 1.07, 1.13 and 1.06 times NumPy at RBER 1.1e-2, 1.2e-2 and 1.3e-2 | `make uc4` |
| Use case 6, bring-up from random state, then traffic | pass on several seeds | seeds 601, 602 and 603 pass (64 parameter pages with good CRCs each, taps at the middle of every random window, no scoreboard error) | `make uc6` |
| Line and branch coverage of `rtl/` from the unit testbenches and the passing top-level tests | at least 90 % each | 97.3 % of lines, 95.2 % of branches; 52 of 56 cover points hit | `make coverage` |
| Testbench speed, four top-level runs side by side | 2 ms run under 30 minutes | about 5,800 cycles a second; the 2 ms `uc1` run took 4 minutes | `make uc1` |

Synthesis before placement at the slow corner and 400 MHz, one block at a
time (`make synth SYN_TOP=<block> SYN_F=<file list>`):

| Block | Cells | Worst slack |
| --- | --- | --- |
| mnf_bf | 479,084, with 20 fakeram7_64x256 | +1,097 ps |
| mnf_enc | 218,642 | +1,296 ps |
| mnf_buf_xbar | 201,017, with 64 fakeram7_256x256 | +406 ps |

These figures have no wire load and no buffering of high-fanout nets, so
they are optimistic. `make synth` of the whole top has no figure after three
runs. The first was refused for BF constant tables above the flow's memory
limit, which are now decoded logic. The second was ended by the machine
running out of memory after 1 h 26 min in Yosys's coarse optimization. The
third passed the memory check and the fine mapping and was stopped after
2 h 28 min, at the start of ABC mapping of the first BF decoder, because
Yosys held 6.9 GB while test builds shared the machine. mnf_ms was synthesized
alone three times, and the kernel stopped Yosys for lack of memory each time,
the last time after 7 minutes with Yosys at 1.9 GB while other builds held
the rest of the machine, so it has no figure either.

## Known issues

| Item | Reason |
| --- | --- |
| Lost recovery reads | a recovery read that ends with TIMEOUT, ABORTED or FAIL ends its recovery with that status; no test exercises it |
| global_reset runs in SDR | its doorbell in the first cycle after reset reaches dies still in NV-DDR3 while the block is back in SDR, and FFh cannot bring them back (ONFI 4 keeps NV-DDR3 across FFh); `chan_global_reset_ddr` is the NV-DDR3 variant, with the dies power cycled with the block |
| Top-level test channel_reset | the test refills the reset channel so that codewords should be in every stage at the reset, but on seed 221 only the die, recovery and staging hold work then, and after the reset the buffer checker `a_no_double_free` fires. The likely cause, not confirmed by a trace, is the gap named in the sched unit document: staged programs held in sched through the reset reach seq afterwards although buf has freed their units |
| Channel reset during MODE_SWITCH | a channel reset that aborts a mode switch between its first and last Set Features leaves the targets in mixed modes, and the FFh then goes out in the wrong mode to some of them |
| REGEN_PARITY | not built; sched drops REGEN_PARITY tokens, so such a command never completes |
| MOVE gaps | a source codeword that fails its first decode ends the move UNCORR without recovery; the source read does not wait for earlier programs of its page; a failed source read is not tested; copy-back is not built |
| Cache program | not built: sched never sets CACHE on a program, so no 15h reaches the die; top-level tests cache_program, susp_dr6_cache_program and susp_dr14_cache_suspend fail on it |
| PROG_PARITY wait | a parity page that waits for members holds its LUN and a stager slot until they are accumulated, so reads of that LUN wait with it |
| Member count | a member that completes without staging (LUN_FAILED, or a channel reset that aborts it before sched stages it) is never cancelled, so its context's PROG_PARITY would wait forever |
| Parity page aborted by a channel reset | the reset frees its units and so releases the context; firmware must regenerate the parity, and REGEN_PARITY is not built |
| Read DQ training | a sweep waits for the whole channel to go idle |
| Decoder syndrome check | the top checker cannot decide a result whose FLIPS count is saturated |
| Coverage cover points | c_reset_done (only channel_reset reaches it, and that test fails), c_raw and c_decode_synz_crc_fail are hit by no test; each is on the known-failures list as `coverage:<name>` |
| Top-level test random_mix | seeds 201 to 203 hit the cycle watchdog at 1,500,000 cycles on the previous revision; the cause is not traced. sched now finishes a read group behind a running write instead of closing it after the second member, and no longer chains a cache read behind a group member, and seeds 204 to 206 are in the list. No run of this revision finished on the shared machine, so whether the hang remains is not known |
| Top-level test mp_pair | no read group reaches the die as 32h members (seed 401). sched sends the members with `LAST` clear on all but the last, but seq issues every read as 00h-30h and steps planes for programs and erases only |
| Use case 3 runs | uc3_512 (seed 333) reported a codeword UNCORR with ITER 20 where the model predicts a pass at ITER 2, then `mnf_sched_chk` `a_final_has_op` fired; uc3_256 (seed 332) left four-plane program groups uncompleted for 2.8 M cycles; neither was rerun or traced on this revision |
| Parity page read with recovery | recovery reads carry no NOCRC, so a parity codeword read with NO_CRC that fails its first decode is recovered with CRC checking on and ends uncorrectable; firmware should set NO_RCV with NO_CRC on a parity read |
| Use case 1 after cache read | `make uc1` (seed 201) now reaches 10.02 GB/s against 10.2 GB/s, where it reached 10.51 GB/s before this revision. The firmware model turns cache read on (`SCHED_CTRL` reset value 7), so random reads queued for one LUN now run as cache read chains, and sched also holds a third read-group member and waits for the other LUN of a target before a program group; which of these costs the throughput has not been measured |
| Use case 2, listed miss | `make uc2` (seed 301) runs to its end with no scoreboard error but reaches 3.88 GB/s against 9.37 GB/s. Only five stripe groups were posted in the 800,000 cycles, because the firmware model waited for contexts to be released. The likely cause, from reasoning and not yet traced, is that a group takes both LUNs of each of its targets while a program group starts only when the other LUN of its target is quiet, so the second LUN's members, and with them the parity page and the context release, wait for a whole tPROG |
| Stripe after a parity program failure | REGEN_PARITY is not built, so a stripe whose parity program failed cannot get new parity, and design review finding 13 has no test |
| Rebuild limits | a stripe member that fails its BF decode ends the rebuild (members get no ladder or soft read), and members are read one at a time |
| Recovery pending table | when its 16 entries are full, host reads on every channel wait until recovery catches up |
| Recovery reads and the read hold | a recovery read is now held like a host read fetched when it reaches sched. The new top-level test `sched_rebuild_queued` (a rebuild posted while PROG_PARITY waits in sched behind an erase of its LUN) and `sched_deadline_full` (suspend of writes that started with 128 others, or three on their LUN, within SUSP_MIN_TIME) are in the list but have not been run on this revision, and `rec_rebuild_busy` was not rerun |
| Soft read with reset registers | with RR_CTRL at its reset value (7) and no ladder levels, a failing codeword goes to a soft read with a zero LLR table, costing three reads and a min-sum decode before it is reported uncorrectable |
| Allocator free in the free_all cycle | the formal proof of `mnf_buf_alloc` needs the assumption that no unit of a channel is freed in the cycle of that channel's `free_all`; without it a unit can be granted twice. mnf_buf raises `free_all` only on a drained channel, and `a_free_all_quiet` watches for it in simulation |
| Timing of mnf_ms at 400 MHz | no cell count or slack: three runs of `make synth SYN_TOP=mnf_ms` were stopped by the kernel for lack of memory on the shared machine, the last one 7 minutes in, during the optimization after the techmap |
| Timing of the whole top at 400 MHz | no figure after three runs (see above); the best figures are the block figures above, and the crossbar's request-to-ready path, with no register, has the least margin of the three blocks |
| Mutants | the rows of bf, enc, sched, chan and q run in CI, M20 against chan_phase_unknown, and M10 and M11 (q) are proved equivalent with eqy. M03 (bf) and M28 (enc), waived before as equivalent, have eqy proofs (`make mutants-eqy`, outside CI, about 14 minutes for M03). M06 (rr) survives read_preload, axi_errors and both ECC tests and M22 (buf) survives program_read, axi_errors, ecc_rber_1e3 and chan_global_reset_ddr, so buf and rr are not in CI. The ms rows M37 and M38 are killed by tb_ms, and M39 and M40, which turn `<` into `<=` at the lower saturation bound, survive; their eqy proofs did not finish in 20 minutes, so ms is not in CI. The xor rows were not judged: xor_stripe failed with no mutant when they were run, and M36 survived xor_stripe by hand (a context released two cycles after its COPY, which no test watches). M05 and M30 name lines that no longer exist and M32 does not build |
