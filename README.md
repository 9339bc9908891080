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

This repository holds the specification, the package of shared types and formats, the common RTL, and
the two Murphi protocol models. The units of the block are being built; `doc/known_issues.rst` lists
every unit that is not yet built and every target not yet measured. Nothing below claims more than that.

| item | state | checked by |
|---|---|---|
| Specification (`doc/spec.rst`, `doc/interface.rst`) | written | read, no RTL yet to check against |
| Design review table (`doc/design_review.rst`) | written, no covering test yet | |
| Package (`rtl/dcf_pkg.sv`) | written | `make lint` |
| Common RTL: RAM wrappers, FIFO, round-robin arbiter, SECDED (39,32) | built | `make test`, `make lint`, `make elab` |
| Map-update protocol model, map cache pipeline model | written | `make model` |

## Layout

| folder | content |
|---|---|
| `rtl/` | package, units, and one `.f` file list per build |
| `dv/` | testbenches: `unit/` per hardest unit and common RTL, `murphi/` protocol models |
| `doc/` | specification, interface, design review, test plan, known issues |
| `scripts/` | the Yosys elaboration check |

## Use

| command | what it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on every build; waivers in `rtl/lint/` with reasons |
| `make test` | every cocotb test under `dv/` through pytest (Verilator, assertions on) |
| `make elab` | Yosys reads each build and fails on latches, combinational loops, undriven or multiply driven nets |
| `make model` | the Murphi models under `dv/murphi/` with rumur, each limited to five minutes (outside CI) |

CI runs `.ci/run`, which installs the Python packages the tests use (cocotb 2.1, cocotbext-axi,
cocotbext-apb, pytest) and runs `make lint test elab`. The simulators and Yosys come from the machine
image; `rumur` comes from Debian's package of that name.

## Measured results

None yet. The lookup-rate, read-latency, write-amplification and mount targets are measured once the
units they need are built.
