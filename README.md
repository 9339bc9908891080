# Decorah-FTL

Decorah-FTL is a hardware flash translation layer for a 7.68 TB enterprise NVMe SSD. It owns the
logical-to-physical map, allocation of NAND space, valid-data tracking, garbage collection, media-error
handling and power-loss recovery for 64 TLC dies on 16 channels, with 4 KiB mapping over a 7.5 GB DRAM
map and 256 host commands in flight. It is written in SystemVerilog for one 333 MHz clock on ASAP7.

```
             host commands, write handles          APB            interrupt
                        |                            |                ^
                        v                            v                |
  read results <- +--------------+   lookups   +-----------+    +-----------+
  completions  <- | command      | ----------> | map       |    | registers |
                  | front end    | <---------- | arbiter   |    +-----------+
                  +--------------+   results   | and cache | <---- GC engine, health,
                     |      ^                  +-----------+       mount (compare-and-swap,
       write blocks  |      | in-flight query     |   |            replay)
                     v      |                 records  valid ops
                  +--------------+                |   |
  buffer port  <- | write        | <-- journal ---+   +--> valid tracker --> victim selector
                  | allocator    |     (summaries,          (bitmap, counts,
                  +--------------+      barriers,            states, free pool)
                     |                  checkpoint)
                     v
                  +--------------+          +-----------+
  die commands <- | die port     |          | DRAM port | <-> AXI4 to DRAM (map, bitmap,
  die status   -> +--------------+          +-----------+     bad blocks, staging)
```

## Status

Every unit is built and wired in `dcf_top`: command front end, map arbiter and map cache, write
allocator with GC pacing and the holding table, valid tracker with the erase gate, journal,
checkpoint unit, victim selector, GC engine, health manager, die port, DRAM port, registers with
statistics, error counters and interrupts, format and the mount sequencer. Write, read, trim and
flush run end to end under the top-level tests at reduced geometry and at full size, with
backpressure, busy dies, reset in mid-traffic and an access in the first cycle after reset. GC runs
at the top level, a program failure is re-driven through the holding table, and the health manager
retires blocks, poisons LBAs after uncorrectable reads and refreshes read-disturbed superblocks,
closing an open one early. Format commits the first root through the checkpoint unit, checkpoints
run in traffic, and a superblock is protected from its open until a checkpoint covers it. A restart
after reset mounts from the newest root. Power-cut cases pass for a cut right after a superblock
change, two cuts with a mount between them, a cut during mount, a cut during the root superblock
switch, an unmapped trim span, a DRAM write-back error during a checkpoint and the checkpoint
after it, an uncorrectable summary in the middle of a die's log, an uncorrectable data slot in a
flushed tail word line, an unreadable copy of a successor's OPEN records and a stream with no room
for its mount pad, which mount moves to a fresh superblock. Random cuts
(seeds 1 and 2, three cuts each), cuts during the image, the barrier and the root program of a
checkpoint, a cut between a summary program and its checkpoint, a cut after a program failure, a
trim in a failed word line, a lost record that leaves an orphan and a die retired before a
checkpoint pass the check of the pages that mount reads, and so do nine cut and mount cycles with
no checkpoint between them, the ninth of which takes a checkpoint in place of its root. Random cuts
on seed 3 pass too. Mount passes over a torn root whose root slot reads erased, fails on a DRAM
error response to any of its reads, and retires the block of a failed mount pad, which no later
mount programs, also after a reset or a second failed pad. A set of a successor's OPEN records whose program fails is journaled again in the same superblock, also
twice in a row, on the last member die of a word line and after an early close, and mount follows
the successor through it after a cut. A stream left with no die word line for a set stops with
`FATAL_CAUSE` 1, and a mount after a cut still reads every flushed write. A second program
failure while the trims of a failed die word line wait to be journaled again is handled with every
die status taken. A die word line of 2,400 trims whose program fails, followed by a second
failure on the same die of the same stream (hot or GC) before its read-back ends, has its trims
journaled again in another stream, and the flush after it completes, also across a cut. A stream that resumes after a mount in a superblock where a die lost a plane
skips that die, and its flushed writes read back after the next cut. Format ends at the highest
legal `RESERVE`, with `FREE_LOW` set at mount. A format whose factory bad blocks leave too few
superblocks for the streams or for its checkpoint ends with `MOUNT_FAIL` and `FATAL_CAUSE` 2, and
a format after a reset with a corrected table then mounts. A full-size mount
cannot be simulated.
`doc/known_issues.rst` lists every missing feature, every failing test and every target not yet
measured.

| unit | RTL | own testbench | wired in `dcf_top` |
|---|---|---|---|
| common RAM wrappers, FIFO, arbiter, SECDED (39,32) | `rtl/common` | `dv/unit/common` | yes |
| command front end | `rtl/frontend` | `dv/unit/frontend` | yes |
| map arbiter and map cache | `rtl/map` | `dv/unit/map` | yes |
| write allocator | `rtl/alloc` | `dv/unit/alloc` | yes |
| valid tracker and erase gate | `rtl/valid` | `dv/unit/valid` | yes |
| journal | `rtl/journal` | `dv/unit/journal` | yes |
| die port, DRAM port | `rtl/port` | `dv/unit/port` | yes |
| registers, format | `rtl/regs`, `rtl/mount/dcf_format.sv` | `dv/unit/regs`, `dv/unit/mount` | yes |
| victim selector | `rtl/gc` | `dv/unit/gc` | yes |
| GC engine | `rtl/gc` (`dcf_gc_*`) | `dv/unit/gc_engine` | yes |
| health manager | `rtl/health` | `dv/unit/health` | yes |
| checkpoint unit | `rtl/journal/dcf_checkpoint*.sv` | `dv/unit/checkpoint` | yes |
| mount sequencer | `rtl/mount/dcf_mount*.sv` | `dv/unit/mount` | yes |

## Layout

| folder | content |
|---|---|
| `rtl/` | package, units, one `.f` file list per unit, `top.f` for the whole design, lint waivers |
| `dv/tb/` | reference model and testbench models (host, buffer manager, channel controllers and NAND, DRAM, registers) |
| `dv/top/` | top-level tests |
| `dv/unit/` | unit testbenches |
| `dv/murphi/` | Murphi models of the map-update protocol and of the map cache pipeline |
| `dv/formal/`, `dv/sva/` | SymbiYosys proofs with their harnesses, and the same properties as concurrent SVA bound into the top-level build |
| `dv/mutants.tsv` | the table of deliberate one-line test bugs run by `make mutants` |
| `doc/` | design specification, interface, design review, test plan, known issues |
| `include/` | C register header for firmware, generated from the register table of the interface specification |
| `syn/` | OpenROAD-flow-scripts configuration and SDC for ASAP7 |
| `scripts/` | Yosys elaboration check, mutant runner, victim weight table and register header generators |

## Use

| command | what it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on every build; waivers in `rtl/lint/` with reasons |
| `make test` | every cocotb test under `dv/` through pytest (Verilator, assertions on, random initial state) |
| `make coverage` | merges the line, branch and cover-property coverage that `make test` writes under `build/coverage` and checks it against 90% (`scripts/coverage.py`, exclusions in `dv/coverage_exclusions.tsv`) |
| `make elab` | Yosys reads each build and fails on latches, combinational loops, undriven or multiply driven nets |
| `make formal` | the SymbiYosys proofs of `dv/formal/` (`doc/formal.rst`) |
| `make mutants` | each row of `dv/mutants.tsv` applied to a copy of the tree and run against its test |
| `make header` | regenerates `include/dcf_regs.h`; a unit test fails when the committed header differs |
| `make model` | the Murphi models with rumur, each limited to five minutes (outside CI) |
| `make synth` | synthesis for ASAP7 and timing before placement with OpenROAD-flow-scripts, `SYN_TOP` for one unit (outside CI, `doc/synthesis.rst`) |

`make lint`, `make elab` and `make test` run `JOBS` builds or test processes at a time, by default
the machine's core count.

CI runs `.ci/run`, which installs rumur and lcov from Debian and the Python packages the tests use
(cocotb 2.1.0, cocotbext-axi 0.1.28, cocotbext-apb 1.1.0, pytest, pytest-xdist) and runs
`make lint`, then `make test` and `make coverage`, with `make elab formal mutants` beside them at
four jobs. Verilator,
slang, Yosys and SymbiYosys come from the machine image.

## Measured results

| figure | target | measured | make target |
|---|---|---|---|
| read lookups at full size, every lookup a hit | one every 2 cycles | one every 2.00 cycles | `make test` (`dv/top/test_top_full.py`, `lookup_rate`) |
| read lookups at full size, every lookup a miss, 200-cycle DRAM latency | one every 8 cycles | one every 6.96 cycles | `make test` (`dv/top/test_top_full.py`, `lookup_rate`) |
| read rate at full size, reads only, capacity NAND timings (20 us array time) | 3.4 M reads/s | 5.38 M reads/s (NAND model alone under an ideal FTL: 5.35 M) | `make test` (`dv/top/test_top_full.py`, `read_rate_capacity`) |
| read rate at full size, reads only, nominal NAND timings | 95% of the NAND model alone under an ideal FTL | 2.36 M reads/s against 2.29 M (103%) | `make test` (`dv/top/test_top_full.py`, `read_rate_nominal`) |
| block's own read latency, idle block | none given | 24 cycles (command to die read, die status to result) | `make test` (`dv/top/test_top_full.py`, `read_latency`) |
| write amplification, reference model alone, plan geometry | none for the model | 14.05 over the last 2N blocks (11.03 without a checkpoint unit), free pool never below 3 | `make test` (`dv/tb/test_models.py`) |
| write amplification of the block, shortened plan trace (fill of N, N/12 overwrites) | within 5% of the model on the same trace | 24.90 against 15.42 for the model with the checkpoint unit (missed, 62% apart, 447 victims against 279; an earlier tree gave 17.19 and the rise has not been traced; the model lacks the checkpoint allowance and the checkpoint trigger for protected superblocks), free pool never below the reserve | `make test` (`dv/top/test_top_gc_wa.py`) |
| pages read by a mount after a cut, reduced geometry (4 dies, 2 planes, 6 word lines) | nothing beyond the last checkpoint and the open superblocks' summary pages | 214, 345 and 535 pages in three mounts: 21 root probes, 4 image pages, 69 to 318 summary reads and 120, 144 and 192 tail-check pages (missed by the tail-check pages) | `make test` (`dv/top/test_top_cut.py`, `random_cuts` seed 1) |
| timing at 333 MHz, slow corner, before placement | no negative slack | full-size `dcf_top` not measured; alone, map cache +155.4 ps, valid tracker +309.8 ps, GC engine +831.6 ps, die port +273.2 ps, DRAM port +690.2 ps, health manager +829.8 ps, checkpoint unit +555.2 ps, mount sequencer +592.9 ps; front end -208.6 ps and allocator -131.6 ps (both missed); journal not finished (Synthesis and timing, Technology mapping of the large units). Unit runs do not bound paths that cross units combinationally. `dcf_top` at the reduced geometry: -849.4 ps on 7,076 endpoints, worst from `i_die_ready` through the allocator and the die port to `o_die_beat` (missed) | `make synth SYN_TOP=<module>`, `make synth SYN_TOP=dcf_top SYN_PARAMS="NUM_DIES 4 NUM_PLANES 2 NUM_SBS 32 NUM_WLS 6 NUM_LBAS 8192"` |

The read rate is measured in two runs because the NAND alone cannot reach 3.4 M random reads per
second at its nominal 50 us array time with 256 commands in flight. The capacity run shortens the
array time until the NAND model alone, driven by an ideal FTL on the same trace, passes 4.5 M reads
per second, and the block must then sustain 3.4 M. The nominal run keeps the nominal timings and
compares the block with the NAND model alone. Both runs read 2,048 mapped LBAs on one fixed-seed
trace and count a window of 1,024 reads (design specification, Read rate). The read rate with writes
and GC underneath is not measured yet.

Mount reads each die's tail word line and the word line of each mount pad in full, because a torn
program can leave a summary readable over lost data or erased over written pages (design
specification, Tail check). These tail-check pages are what the mount-read target misses.
