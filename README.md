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

The main path is built: command front end, map arbiter and map cache, write allocator, valid tracker,
journal, die port, DRAM port, registers (without statistics and interrupts) and format, wired in
`dcf_top`, with the victim selector, which nothing uses until the GC engine exists. Two top-level
tests (a directed write, read, trim and flush, and the immediate error completions) pass at reduced
geometry; the other top-level tests are failing or not yet rerun and are listed. The GC engine, health
manager, checkpoint unit and mount sequencer are not built, so the block has no garbage collection, no
media-error recovery and no power-loss recovery yet. `doc/known_issues.rst` lists every missing
feature, every failing or held test and every target not yet measured.

| unit | RTL | own testbench | wired in `dcf_top` |
|---|---|---|---|
| common RAM wrappers, FIFO, arbiter, SECDED (39,32) | `rtl/common` | `dv/unit/common` | yes |
| command front end | `rtl/frontend` | `dv/unit/frontend` | yes |
| map arbiter and map cache | `rtl/map` | `dv/unit/map` | yes |
| write allocator | `rtl/alloc` | `dv/unit/alloc` | yes |
| valid tracker | `rtl/valid` | `dv/unit/valid` | yes |
| journal | `rtl/journal` | `dv/unit/journal` | yes |
| die port, DRAM port | `rtl/port` | `dv/unit/port` | yes |
| registers, format | `rtl/regs`, `rtl/mount` | `dv/unit/regs`, `dv/unit/mount` | yes |
| victim selector | `rtl/gc` | `dv/unit/gc` | yes, unused until the GC engine exists |

## Layout

| folder | content |
|---|---|
| `rtl/` | package, units, one `.f` file list per unit, `top.f` for the whole design, lint waivers |
| `dv/tb/` | reference model and testbench models (host, buffer manager, channel controllers and NAND, DRAM, registers) |
| `dv/top/` | top-level tests |
| `dv/unit/` | unit testbenches |
| `dv/murphi/` | Murphi models of the map-update protocol and of the map cache pipeline |
| `dv/mutants.tsv` | the table of deliberate one-line test bugs run by `make mutants` |
| `doc/` | design specification, interface, design review, test plan, known issues |
| `scripts/` | Yosys elaboration check, mutant runner, victim weight table generator |

## Use

| command | what it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on every build; waivers in `rtl/lint/` with reasons |
| `make test` | every cocotb test under `dv/` through pytest (Verilator, assertions on, random initial state) |
| `make elab` | Yosys reads each build and fails on latches, combinational loops, undriven or multiply driven nets |
| `make mutants` | each row of `dv/mutants.tsv` applied to a copy of the tree and run against its test |
| `make model` | the Murphi models with rumur, each limited to five minutes (outside CI) |

CI runs `.ci/run`, which installs rumur from Debian and the Python packages the tests use (cocotb
2.1.0, cocotbext-axi 0.1.28, cocotbext-apb 1.1.0, pytest, pytest-xdist) and runs
`make lint test elab mutants`. Verilator, slang and Yosys come from the machine image.

## Measured results

| figure | target | measured | make target |
|---|---|---|---|
| read lookups, every lookup a hit, front end alone | one every 2 cycles | one every 2.00 cycles | `make test` (`dv/unit/map`, `test_lookup_rate_hit_one_client`) |
| read lookups, every lookup a miss, 200-cycle DRAM latency, front end alone | one every 8 cycles | one every 6.74 cycles | `make test` (`dv/unit/map`, `test_lookup_rate_miss_one_client`) |

Both figures are from the map cache's own testbench. The same targets at the top level
(`dv/top/test_top_full.py`, `lookup_rate`) are listed with their state in `doc/known_issues.rst`. Write
amplification, the read rate and mount reads are not measured yet.
