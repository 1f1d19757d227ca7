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
  read-after-erase holds on a hazard row of eight open blocks, multi-plane
  grouping, suspend and resume, write aging and channel barriers.
- ONFI sequencers with Read Status Enhanced polling over interleaved LUNs,
  program, erase, features, parameter page, Read ID, the switch from SDR to
  NV-DDR3, LUN timeout and channel soft reset; SDR and NV-DDR3 beat
  generation and a scrambler seeded by page address.
- 512 KiB page buffer in 64 SRAM macros with a 13-port crossbar,
  codeword-unit allocation, a stager and an AXI4 manager with 32 reads and
  32 writes outstanding.
- QC-LDPC code with 256-bit circulants and a 12 x 144 base matrix, rate
  0.917, an encoder at 256 bits a cycle with CRC insertion, and two
  bit-flipping decoders.
- Eight XOR parity contexts in the buffer.

The specification is in `doc/`: `interface.rst` for everything seen at the
ports and registers, `specification.rst` for the architecture and the derived
figures, `units/` for each unit, `dv/` for the testbenches, and
`design_review.rst` for the review of the plan. The software register header
is `sw/mnf_regs.h`.

## Building and testing

The tools are Verilator 5, slang, Yosys with read_slang, Python 3 with NumPy,
and zlib. The test command is

```
make lint test elab mutants
```

| Target | What it runs |
| --- | --- |
| `make lint` | Verilator -Wall and slang on the shipped build, and the bound checkers |
| `make test` | LDPC table check, register header check, NAND model self-test, unit testbenches of mnf_bf, mnf_enc and mnf_sched, and the top-level tests of `tests/cases/top_tests.list` |
| `make elab` | Yosys elaboration, failing on latches, combinational loops, and undriven or multiply driven nets |
| `make mutants` | the mutants of `dv/mutants/mutants.tsv` for the units in `dv/mutants/enabled.list` |
| `make model` | the two Murphi models of the scheduler (outside CI, needs rumur) |

Tests that fail on the design as it stands stay in the suite. They are listed
in `tests/cases/known_failures.list`, reported as `KNOWN FAIL`, and do not
fail the run.

## Measured results

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| BF decoder cycles per codeword at RBER 2e-3, jobs back to back | at most 288 | 167.2 | `make test-units` (`tb_bf`) |
| BF decoder cycles per codeword at RBER 1e-3 | | 154.4 | `make test-units` (`tb_bf`) |
| BF frame error rate at RBER 2e-3, 1,000 codewords | | 0.005 | `make test-units` (`tb_bf`) |
| Encoder cycles per page, jobs back to back | | 529 | `make test-units` (`tb_enc`) |
| Use case 1 read throughput | at least 10.2 GB/s | not run yet | |
| Use case 2 write throughput | at least 9.37 GB/s | not run yet | |
| Use case 3 read latency and write throughput | 150 us, 70 % | not run yet | |
| Soft decoder frame error rate | twice NumPy min-sum | not built | |

No synthesis, timing or layout run of the full design has been made.

## Known issues

| Item | Reason |
| --- | --- |
| mnf_ms min-sum decoder | not built yet |
| Retry ladder, soft read and rebuild in mnf_rr | not built yet; a codeword that fails its first decode ends uncorrectable |
| MOVE, PROG_PARITY, REGEN_PARITY | not built yet; sched drops MOVE and REGEN_PARITY tokens, so such a command never completes |
| Cache read and cache program | not built yet; a cache read runs as a plain read |
| XOR context release and the member count | not built yet; contexts are never freed, and ACC runs at about 6.2 GB/s, below use case 2 |
| RESET of a target in NV-DDR3 | the target returns to SDR while its channel stays in NV-DDR3, so the channel's 70h polls fail; top-level test ddr_lun_timeout_reset fails |
| Top-level reference model | a codeword that fails its first decode on a command that may enter recovery may pass or fail, because the soft decoder has no model |
| Use cases 1 to 6 | no throughput, latency or recovery run exists yet |
| Simulation speed | the top-level testbench runs at about 4,000 cycles a second, too slow for the 2 ms use-case runs |
| Timing at 400 MHz | not checked by any make target; a pre-placement run of the encoder and XOR unit made by hand showed positive slack, and the other units are argued from their pipelines only |
| Channel soft reset | built in each unit and tested in the unit harnesses, not yet at the top level |
| Coverage and formal runs | not set up yet |
| Mutants | only the rows of mnf_bf and mnf_enc run in CI; the other units' rows wait for their own tests to pass |
