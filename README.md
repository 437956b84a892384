# Highworth-L2

Highworth-L2 is a 4 MiB, 16-way, four-bank shared L2 cache for an eight-core
cluster. It lets up to 64 partitions share the cache through per-partition
way masks, miss-slot quotas, memory bandwidth shares and a share of the
request table, and sizes the partitions from hardware utility monitors. The
RTL is Verilog-2005 and the checkers and testbenches are SystemVerilog.

The block is being built unit by unit. This repository holds the complete
specification, the shared RTL, the ingress unit and the memory port without
its bandwidth regulator, each with its own testbench. The other units are
specified and not yet built, so there is no top level yet (see the known
issues below).

## Block diagram

```
        AXI4 slave 512b                                   APB    irq
              |                                            |      ^
        +-----------+   monitor feed   +--------+     +----------+
        |  ingress  |----------------->|  umon  |<--->|   ctrl   |
        +-----------+                  +--------+     +----------+
              | requests, responses        | curves      ^  | masks, config
        +-----------+                  +--------+        |  |
        |   admit   |                  | alloc  |--------+  |
        +-----------+                  +--------+           |
           |  |  |  |   one lookup per bank per cycle       |
        +------+ +------+ +------+ +------+                 |
        | bank | | bank | | bank | | bank |<----------------+
        | miss | | miss | | miss | | miss |   walker ops, masks
        +------+ +------+ +------+ +------+
           |  |  |  |   memory reads, write-backs
        +-----------+
        |  memport  |---> AXI4 master 256b
        +-----------+
```

## Features

| Unit | Module | Status |
|------|--------|--------|
| Ingress: AXI4 slave (512-bit data, 8-bit IDs, 8-bit AxUSER), 128-entry request table, write data and read response buffers, per-ID R and B order with the in-order bypass, latency-class priority, protocol errors, request-table flow control (`s_axi_part_full`) | `hw_l2_ingress` | built, own testbench |
| Memory port: AXI4 master (256-bit, two beats a line), two-stage pick over every MSHR read and WBB write, R and B routing by ID, error routing and write error log, forced drain | `hw_l2_memport` | built without the token-bucket regulator, own testbench |
| Shared RTL: one-port and 1R1W RAM wrappers, SECDED (72,64), FIFO, round-robin and age arbiters, address map with the XOR-folded bank index | `rtl/common` | built, unit tests |
| Admission and bank arbiter | `hw_l2_admit` | specified, not built |
| Bank pipeline | `hw_l2_bank` | specified, not built |
| Miss handling | `hw_l2_miss` | specified, not built |
| Utility monitors | `hw_l2_umon` | specified, not built |
| Allocation engine | `hw_l2_alloc` | specified, not built |
| Control, maintenance and sweeper | `hw_l2_ctrl` | specified, not built |

## Documents

The specification, the port and register interface, the buses between the
units, the design review record, the protocol models and the verification
plan are in `doc/`. The C register header is `include/hw_l2_regs.h`.

## Building and testing

The test command, which CI runs, is:

```
make ci
```

It runs the targets below that are marked as CI. The tools each target uses,
with their versions, are listed in `tools/README.rst`.

| Target | What it does | CI |
|--------|--------------|----|
| `make lint` | Verilator `-Wall` and slang on every unit build and parameter corner | yes |
| `make elab` | elaboration check: no latch, combinational loop, undriven or multiply driven net | yes |
| `make test` | every registered unit test (`dv/tb/*/tests.txt`), random initial state, assertions on | yes |
| `make mutants` | the planted faults of the landed units (`dv/mutants.tsv`) against their tests | yes |
| `make model` | the two Murphi protocol models | no |
| `make synth` | synthesis of each built unit at 425 MHz, ASAP7 slow corner (needs `FLOW_HOME`) | no |

## Results

The figures below were measured on the built units alone. The targets of
the requirements that need the top level (the 10-cycle read hit, 0.9 lines
per cycle end to end, 85% memory busy with real misses, the bandwidth
shares, the monitor accuracy and the latency-class percentile) cannot be
measured until admission, the banks and the miss units exist.

| Measurement | Result | Make target (test) |
|-------------|--------|--------------------|
| Ingress alone, reads spread over the banks, bank model answering every request | 1.000 R beats per cycle over 10,000 cycles | `make test` (`ingress_throughput`) |
| Ingress in-order bypass: bank response taken in cycle t with R or B free | on R or B in cycle t+1 in every case (1,995 of 1,995) | `make test` (`ingress_bypass`) |
| Throttled partition filling the request table while a latency-class partition issues | latency-class reads accepted within 1 cycle | `make test` (`ingress_part_full`) |
| Memory port alone, 64 MSHRs recycling 12 cycles after their last beat, 128-cycle memory latency | port busy 88.9% of 20,000 cycles | `make test` (`memport_busy_b4_p64`) |
| Unit tests | 57 passed, 0 failed | `make test` |
| Message protocol model (two request entries, one set, two ways, three lines, two partitions, two MSHRs, one WBB entry) | no error, 8,306,157 states | `make model` |
| Bank pipeline protocol model, cycle by cycle | no error, 3,561,672 states | `make model` |
| Planted faults of ingress and the memory port | 7 killed, 1 waived as equivalent (reason in `dv/mutants_waived.txt`) | `make mutants` |

Synthesis at 425 MHz against the ASAP7 slow corner (RVT cells), with the RAM
wrappers kept as black boxes, gives the figures below. The slack is the
synthesis tool's estimate of the layout, before any placement.

| Unit | Cells | Registers | Worst setup slack | Make target |
|------|-------|-----------|-------------------|-------------|
| `hw_l2_ingress` | 81,565 | 9,380 | +38 ps | `make synth` |
| `hw_l2_memport` | 19,780 | 3,765 | +194 ps | `make synth` |

## Known issues

Each line below is a feature not yet built, a check not yet run, or a
weakness found and left open.

- Admission, bank pipeline, miss handling, utility monitors, allocation engine and control unit are specified but not built, so there is no top-level module, no top-level test and no measurement of the requirements' targets.
- The memory port has no token-bucket regulator yet. Its pick is round-robin per bank and across banks, with forced drains first.
- The reference model and scoreboard have only their own self-test (`refmodel_verdicts`). They have not yet checked a design.
- Coverage, formal proofs, layout (`make pnr`) and equivalence checking are not set up yet. Synthesis covers only the two built units, with the RAM wrappers as black boxes instead of fakeram and fakeregfile macros.
- The message protocol model runs with two request table entries, because three did not finish within five minutes. Neither model checks liveness beyond stuck states, and three rules of the specification (write merges into a pending MSHR, released writes merging into a non-installing MSHR, the match-again allocation) are not modelled. The protocol models document lists what else they leave out.
- Fault M08 of the mutant table survives and is waived as equivalent by reading. No equivalence proof was run for it.
- The handshake checkers do not check the cycle right after a reset, because a reset pulse released at the same clock edge is not seen by `disable iff`.
- The testbenches repeat some per-channel check code (AR against AW, R against B), which a later clean-up could share.
