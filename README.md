# Mudminnow-FTL

Mudminnow-FTL is a hardware flash translation layer for a 16-channel, 8-way NVMe SSD controller. It owns the logical-to-physical map of the drive: host commands come in as descriptors, each 4 KiB logical page is translated through a map cache held in DRAM, writes are packed into open superblocks, and die-addressed flash work goes out to the channel controllers. Host data never passes through the block, which moves buffer addresses and map entries only.

## Block diagram

```
   command in          completion out
       |                     ^
       v                     |
  +----------------------------------+
  |              mm_cmd              |  1,024 commands, page split, flush order
  +----------------------------------+
     | lookups, updates   ^ results     flash reads of mapped pages
     v                    |                      |
  +----------------------------------+           |
  |   mm_xlt  <------------> mm_mshr |<--> mm_gtd (map-page directory)
  |  tag pipeline,          256 misses,          |
  |  update lines, ring     fills, write-back    |
  +----------------------------------+           |
     | valid-count changes  | write-backs        |
     v                      v                    v
  +--------+   takes   +----------+  programs  +----------+ --> flash work out
  | mm_blk |<--------->| mm_alloc |----------->| mm_sched | <-- flash status in
  +--------+           +----------+            +----------+
     ^  physical blocks                             |
     +----------------------------------------------+

  mm_csr: APB registers, interrupt, statistics, and the AXI4 DRAM port shared by
          mm_xlt, mm_mshr, mm_gtd, mm_blk and mm_alloc
```

## Features

- Full default geometry: 16 channels x 8 ways, 4 planes, 256 pages per block, 4,096 superblocks (2^31 slots), 1,875,000,000 logical pages, a 64K-slot 16-way map cache and 256 map misses in flight. Channels (4 to 32), ways (1 to 8), planes (1 to 4) and map-cache slots (1K to 64K) are parameters of `mm_top`.
- Reads, writes, trims and flushes end to end, with non-blocking map misses, coalescing of requests to a loading map page, write-back of dirty map pages while they stay resident, and allocation into open superblocks until the drive fills.
- The ordering rules of `doc/architecture.rst`: in-order tag pipeline with forwarding, linearizable entries, the outstanding-lookup ring as fill and release fence, and the compare-and-swap that loses to any newer update.
- One AXI4 DRAM master, AXI4-Stream command, completion, flash work and flash status ports, APB registers (`include/mm_regs.h`) and one interrupt.

Garbage collection, wear leveling, failure handling, checkpoints and rebuild are not built yet. `doc/known_issues.rst` lists them with every failing test and missed target.

## Documents

| document | content |
| --- | --- |
| `doc/architecture.rst` | the design, ordering rules, flow control, reserves, errors, and the protocol model findings |
| `doc/interface.rst` | ports, descriptor formats, registers, DRAM layouts, reset, and the outcome wherever requests meet |
| `doc/verification.rst` | benches, tests, cover points and the set-up of each measured target |
| `doc/design_review.rst` | the faults found in the plan, their fixes and the tests that cover them |
| `doc/mutants.rst` | the planted-fault table and how it is run |
| `doc/known_issues.rst` | what is not built, failing tests and missed targets |

## Build and test

The test command is:

```
make lint test elab mutants
```

| target | what it runs |
| --- | --- |
| `lint` | Verilator `-Wall` and slang on every build in `syn/builds.txt` |
| `test` | every testbench under `dv/` through `scripts/run_tests.py` |
| `elab` | Yosys `read_slang` on every build, failing on latches, loops, undriven or multiply driven nets |
| `mutants` | the rows of `dv/mutants.tsv`, each applied to a copy and run against its test |
| `proof` | the long release-proof runs, outside CI |
| `model` | the Murphi models in `dv/murphi/` (needs the Debian package `rumur`), outside CI |
| `synth`, `pnr` | the OpenROAD flow on ASAP7, outside CI. `synth` takes the full-size design, and `pnr` takes each unit at the reduced sizes of `syn/orfs/pnr_blocks.txt`, because the reduced top is past 40,000 cells |

Tools: Verilator 5.052, slang, Yosys with `read_slang`, Python 3, a C++ compiler and ccache. `.ci/run` checks for them and installs `g++` and `ccache`.

`scripts/run_tests.py` compiles the C++ that Verilator generates through ccache whenever `ccache` is on the path, with the cache in `build/ccache`. The mutant copies use the same cache, so their unmutated baselines compile nothing new and each mutant recompiles only the generated files that its line changes. `OBJCACHE=` in the environment turns the cache off.

`make proof` runs `top/mixed_200k` and `top_large_map/mixed_evictions`, each for hours. The mixed-traffic tests of the top-level bench take `+commands=N` for a shorter run, for example of the built proof binary:

```
build/test/top_large_map/Vtb_top +test=mixed_evictions +seed=51 +fast +short +commands=10000
```

## Measured results

Figures from the RTL of this landing. Each names the make target and test that measured it. The throughput and hit-latency rows were measured again after the last change to the admission of mm_xlt, and the other rows come from the full run before it.

| figure | measured | target | measured by |
| --- | --- | --- | --- |
| translation throughput, 100,000 random map-cache hits, DRAM at 80 cycles, backpressure | 0.9355 per cycle | at least 0.85 | `make test`, `top/translation_throughput` |
| the same with one factory bad block in each data superblock | 0.9008 per cycle (3,786 reads from spares) | at least 0.85 | `make test`, `top/translation_throughput_badblocks` |
| median hit latency with half of the requests missing, against none missing | 93 against 103 cycles (0.903 times) | at most 1.2 times | `make test`, `top/hit_latency` |
| peak map misses in flight in that run | 240 | at least 200 | `make test`, `top/hit_latency` |
| release proof, mixed commands checked against the reference model | 281,738 commands (640,541 pages written, 226,590 trimmed), all read back, passed | 200,000 | `make proof`, `top/mixed_200k` |
| release proof with evictions, shortened to 10,000 commands, 5,089 map pages touched against 1,024 cache slots | passed with 36,617 map misses, 22,812 write-backs, 2,170 map loads | 200,000 commands | `make proof` build, `top_large_map/mixed_evictions` run with `+commands=10000` |
| tests | 138 passed, 0 failed | | `make test` |
| mutants | 29 killed, 1 survived and waived as equivalent | | `make mutants` |
| full-size synthesis, before the timing fixes of mm_xlt and mm_alloc | 505,831 cells (568 macros), 307,222 um2, slack not measured | 425 MHz | `make synth` |

## CI run time

Before the build cache, `.ci/run` took about 22 minutes on 8 cores and about 100 CPU-minutes, nearly all of it in the C++ compiler: each of the 12 benches built once for `make test`, and each of the 30 mutant rows built its bench twice from scratch, once for its unmutated baseline and once for the mutant. CPU seconds of single steps, measured on the shared machine under heavy load (`doc/verification.rst` has every bench):

| step | before | after | measured by |
| --- | --- | --- | --- |
| `top` bench build and `top/smoke`, cold cache | 198 | 231 | `scripts/run_tests.py --bench top --test smoke` |
| the same from a copy with a one-line change in `mm_blk.sv` | 198 | 53 | the same, in the copy |
| mutant row M15 (`cmd`) | 269 | 128 | `scripts/mutants.py run --id M15` |
| mutant row M03 (`xlt_mshr`) | 280 | 146 | `scripts/mutants.py run --id M03` |
| mutant row M20 (`gtd_blk`) | 458 | 264 | `scripts/mutants.py run --id M20` |

The mutant rows above were run alone, so their baselines compiled their bench from scratch. In `make lint test elab mutants` the baselines come whole from the cache that `make test` filled (a copy of `gtd_blk` built in 11 s instead of 216 s), and a mutant of `gtd_blk` rebuilt in 62 s. From these figures the 41 bench builds of `make mutants` should fall from about 5,500 to at most about 2,000 CPU seconds on the loaded machine. That is an estimate: the whole of `.ci/run` has not been run again with the cache.

`make synth` does not pass on this RTL and timing at 425 MHz is not closed. Of `make pnr`, only mm_csr has passed. Write amplification comes with garbage collection. `doc/known_issues.rst` has the details.
`make synth` now accepts every array of the full-size design. Its slack on this RTL is not measured yet, and timing at 425 MHz is not closed. Of `make pnr`, only mm_csr has passed. Write amplification comes with garbage collection. `doc/known_issues.rst` has the details.
