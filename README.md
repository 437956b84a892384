# Highworth-L2

Highworth-L2 is a 4 MiB, 16-way, four-bank shared L2 cache for an eight-core
cluster. It lets up to 64 partitions share the cache through per-partition
way masks, miss-slot quotas, memory bandwidth shares and a share of the
request table, and sizes the partitions from hardware utility monitors. The
RTL is Verilog-2005 and the checkers and testbenches are SystemVerilog.

Every unit is built and runs at the top level: ingress, admission, the bank
pipelines, miss handling, the memory port with its bandwidth regulator, the
utility monitors, the allocation engine and the control unit with its
maintenance walker and sweeper. The block is tested at the top level
against a transaction-level reference model. Some targets are still missed
and are listed under the known issues below.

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
| Admission and bank arbiter: both dependency chains, two-stage pick over 128 entries, urgent class oldest first, weighted round-robin, same-set window, miss-slot grants with reserved minima, caps and the signed pool, retries and early wake | `hw_l2_admit` | built, own testbench |
| Bank pipeline: tag, replacement and data arrays behind the RAM wrappers, init walk, way compare against tags, MSHRs and WBB, SRRIP within the mask with supersede, owner field, SECDED with correction, walker set ops, response queue with latency-class priority | `hw_l2_bank` | built, tested at the top level |
| Miss handling: 16 MSHRs with read and write targets, all line sources, bypass, victim records, line buffers, 16-entry write-back buffer with forwarding, forced drain and completion marks | `hw_l2_miss` | built, tested at the top level |
| Memory port: AXI4 master (256-bit, two beats a line), two-stage pick over every MSHR read and WBB write, R and B routing by ID, error routing and write error log; token-bucket regulator with minimum buckets refilled per issued line and maximum buckets per cycle, guaranteed before excess class, forced drain with bounded debt | `hw_l2_memport` | built, own testbenches |
| Utility monitors: four groups bound by `MON_CTRL`, sampled sets, shadow tags in a 1R1W RAM with true LRU and same-set forwarding, per-position hit counters, epoch snapshots; per-partition occupancy, access, miss and memory byte counters | `hw_l2_umon` | built, own testbench |
| Allocation engine: epoch timer, active partitions, feasibility, floors and ceilings, greedy hand-out of ways by marginal hits, disjoint layout moving only lost and gained ways, automatic apply through the commit drain or software mode | `hw_l2_alloc` | built, own testbench |
| Control unit: APB3 slave, the complete register map, masks with shadow table and commit drain, quotas, request-table limits, shares, error logs, counter reads; maintenance walker (clean, invalidate, both, by set and way, range or partition) with completion marks and interrupt; sweeper under strict isolation | `hw_l2_ctrl` | built, own testbench |
| Top level with the final ports | `hw_l2_top` | built, top-level testbench |
| Shared RTL: one-port and 1R1W RAM wrappers tiled over the ASAP7 macros in synthesis, SECDED (72,64), FIFO, round-robin and age arbiters, address map with the XOR-folded bank index | `rtl/common` | built, unit tests |

The age arbiter of the shared RTL (`hw_arb_age`), which no unit instantiates
at this revision, grants in the same cycle and one-hot the requester
allocated longest ago, where an allocation makes its entry the youngest
from the next cycle and reset orders the entries by index with entry 0 the
oldest.

## Documents

The specification, the port and register interface, the buses between the
units, the design review record, the protocol models and the verification
plan are in `doc/`. The C register header is `include/hw_l2_regs.h`.

## Building and testing

The test command, which CI runs, is:

```
make ci
```

It runs the targets below that are marked as CI. The coverage run goes
beside the other targets and its runs are test runs, so in CI `make test`
leaves out the tests of the coverage selection. Every target spreads its
work over `JOBS` processes, which is `nproc` unless set. The tools each
target uses, with their versions, are listed in `tools/README.rst`.

A clean clone of this revision's RTL and tests ran `.ci/run`, which calls
`make ci`, with an empty `HOME` in 32 minutes on this eight-core machine
(revision 135ad8e, which differs from this one in this README only). The longest steps are the Verilator
build of the default top and the planted-fault runs. From the processor
time of each target, a machine with two cores is expected to take about 90
minutes, within CI's two-hour limit; that was not run. Each test and
coverage build log ends with its wall-clock and processor seconds.

| Target | What it does | CI |
|--------|--------------|----|
| `make lint` | Verilator `-Wall` and slang on every unit build and parameter corner | yes |
| `make elab` | elaboration check: no latch, combinational loop, undriven or multiply driven net | yes |
| `make test` | every registered test (`dv/tb/*/tests*.txt`), random initial state, assertions on; in CI the tests of the coverage selection run in `make coverage` instead | yes |
| `make mutants` | the planted faults (`dv/mutants.tsv`) against their tests | yes |
| `make formal` | SymbiYosys proofs of the formal build (`dv/formal/`) | yes |
| `make coverage` | line, branch and cover-point figures in Verilator (`dv/coverage/`); its runs are test runs | yes |
| `make model` | the two Murphi protocol models | no |
| `make synth` | synthesis of each unit and of the full top at 425 MHz, ASAP7 slow corner, with the RAM macros (needs `FLOW_HOME`) | no |
| `make pnr` | synthesis, layout at the slow and fast corners, sign-off and equivalence of each unit at the layout build or a reduced size, and gate-level runs of the allocation engine and of the full top (`make gate` alone; needs `FLOW_HOME`) | no, a release step |

## Results

The figures below were measured by the make targets named. The top-level
targets run on the default build (four banks, 16 ways, 1,024 sets per bank)
with the DDR model at a 128-cycle loaded latency where a latency matters.

| Measurement | Target | Result | Make target (test) |
|-------------|--------|--------|--------------------|
| Unloaded read hit, AR handshake to first R beat | 10 cycles | worst 9 cycles over 1,000 hits | `make test` (`top_hit_latency`) |
| Hits spread over the banks | 0.9 lines per cycle | 1.000 lines per cycle over 20,000 cycles | `make test` (`top_hit_throughput`) |
| Latency-class hits, other partitions saturating every bank, 99th percentile | 16 cycles | 15 cycles over 10,017 hits; 17 at two banks (missed, see known issues) | `make test` (`top_latency_class`, `top_latency_class_b2`) |
| Miss streams at 64, 128, 256 and 1,024-byte strides, clean victims, memory port busy | 85% | 86.6%, 86.4%, 86.3%, 85.6% | `make test` (`top_miss_stride_*_clean`) |
| The same streams with dirty victims, R plus W beats per cycle | 85% | 100.0% at every stride, the regulator's cap at its reset shares | `make test` (`top_miss_stride_*_dirty`) |
| Miss within its partition's reserved minimum, handshake to MSHR entry | 16 cycles | worst 13 cycles, 12 with fills and quota pressure, 12 with every bank saturated and a streaming tenant holding the spare MSHRs; with every condition of the specification judged from port events under a latency-class and a streaming tenant, 260 of 300 misses qualify and the slowest enters in 13 cycles | `make test` (`top_min_entry`, `top_min_entry_stress`, `top_min_entry_loaded`, `top_min_entry_bound`) |
| Bandwidth shares, memory oversubscribed, worst 8,192-cycle window against the expected share | 5% | 0.5% (90/10, DR-12), 0.1% (two partitions, one line every 3 cycles), 1.2% (two, dirty victims, every 5 cycles), 0.2% (four, every 2 cycles, writes), 0.5% (four, MIN below MAX), 0.4% (four, every 5 cycles, mixed), 0.6% (eight, every 5 cycles), 1.2% (eight, writes, every 3 cycles), 4.3% (eight, one partition alone and then joined, after the join), 0.2% (two, partial-write misses over dirty lines, every 3 cycles), 1.7% (the same with four WBB entries a bank), 0.3% (the same with shared sets), 3.2% and 2.5% (a reader at MIN 192 beside a MIN 0 partition that half writes in bypass mode, on a memory that takes AR first and one that draws AR or AW), 1.0% (the same beside a MIN 1 partition, AR first), 4.9% (a MIN 0 partition beside one at MIN 192, partial-write misses in shared sets, on a memory that draws AR or AW); seven cases missed, among them eight partitions at one line every two cycles (5.2%), see known issues | `make test` (`top_share_*`) |
| Lone weighted read beside another partition's stream of its set, AR handshake to first R beat | the bound of specification section 7.1, 79 cycles in this case | worst 26 cycles over 12 reads at three builds; 68 with its partition's own hits to other sets outstanding; 55 with two partitions streaming the set | `make test` (`top_window_lone*`) |
| Weighted read beside a latency-class stream of its set, AR handshake to first R beat | the late reservation of specification section 7.1, 50 cycles in this case; with two partitions streaming another set, the reservation bound of 5,567 cycles | worst 37 cycles at three builds; 69 with the other set's streams, whose lone read B waits at most 30 cycles against 96 | `make test` (`top_window_urgent*`) |
| Weighted write beside another bank's latency-class writes, AW handshake to B | the reservation bounds and write slot claim of specification section 7.1, 4,660 cycles in this case | worst 34 cycles at two builds, with a read of its set answered within 41 cycles against 84 | `make test` (`top_window_write_slot*`) |
| Monitor miss curves against the full-cache LRU figure, every way count with 1,000 misses | 10% | 0.0% for loops, Zipf reuse and streams at 1 in 128, 16 and 4 sampling, with traffic that repeats every set; 33.2% worst with Zipf reuse over lines on random sets at 1 in 128 (missed, see known issues) | `make test` (`top_monitor_curve_*`) |
| Address-range clean with other partitions' reserved minima holding every miss slot | | done in 811 cycles | `make test` (`top_clean_min_hold`) |
| Memory port alone, 64 MSHRs recycling, 128-cycle latency | | 88.9% busy | `make test` (`memport_busy_b4_p64`) |
| Unit and top-level tests | | 361 tests: 349 passed, 0 failed, 12 listed known failures (196 in the simulator and 153 in the Verilator coverage runs passed) | `make test`, `make coverage` |
| Planted faults (deliberate test bugs), 36 over the eight units | | 36 in the table: 33 killed, each by a test that passes without its fault, 2 proved equivalent with eqy (M09, M38), 1 waived (M35, see known issues) | `make mutants` |
| Formal properties of the formal build | | proved by PDR: allocator masks disjoint, miss-slot quotas and reserved grants, request table limits at the flags; by k-induction (depth 4): the pool count; bounded: whole-ingress table limits (10), ingress per-ID order with no loss or duplicate (11), bank placement and same-set window (16), exact occupancy (18), a miss below its reserved minimum entering an MSHR within the bound of the specification, over admission, one bank and its miss unit (24) | `make formal` |
| Line and branch coverage of the RTL, cover points of the verification plan | 90%, every point | 99.6% of lines (4,075 of 4,091), 99.6% of branches (1,476 of 1,482), 38 of 42 cover-point rows (nine points listed as unhit, see known issues) | `make coverage` |
| Message protocol model (two request entries, one set, two ways, three lines, two partitions, two MSHRs, one WBB entry) | | no error, 8,306,157 states | `make model` |
| Bank pipeline protocol model, cycle by cycle | | no error, 3,561,672 states | `make model` |

The specification counts the memory port as busy by the R and W bytes it
carries. With dirty victims the reads and write-backs together fill the
port at its nominal 32 bytes per cycle, which the regulator's reset shares
allow every partition.

Synthesis at 425 MHz against the ASAP7 slow corner (RVT cells), with the RAM
wrappers tiled over the fakeram and fakeregfile macros, gives the figures
below. The constraints hold back 235 ps (10% of the period) of every setup
path for wire delay, so a slack of 0 ps or more keeps that margin. The
slack is the synthesis tool's estimate before placement. Every row comes
from one plain `make synth` run from a clean clone at revision ae0b9c6, which
synthesized the units one after another and then the full top with the
units kept whole, on two threads, in 9 minutes of wall time. The full top
keeps the margin by 52 ps. `make synth` fails on a negative slack and on a
unit of the top that has no line in its summary.

| Unit | Cells | Registers | Macros | Worst setup slack after the 235 ps margin | Make target |
|------|-------|-----------|--------|-------------------------------------------|-------------|
| `hw_l2_ingress` | 95,142 | 11,527 | 17 | +4 ps | `make synth` |
| `hw_l2_admit` | 530,292 | 26,321 | 0 | +20 ps | `make synth` |
| `hw_l2_bank` (one bank) | 48,615 | 12,307 | 136 | +6 ps | `make synth` |
| `hw_l2_miss` (one bank) | 95,461 | 20,311 | 24 | +27 ps | `make synth` |
| `hw_l2_miss_share` | 16,680 | 2,348 | 0 | +27 ps | `make synth` |
| `hw_l2_memport` | 67,116 | 10,407 | 0 | +7 ps | `make synth` |
| `hw_l2_umon` | 63,396 | 14,347 | 7 | +68 ps | `make synth` |
| `hw_l2_alloc` | 16,605 | 3,280 | 0 | +278 ps | `make synth` |
| `hw_l2_ctrl` | 25,670 | 6,267 | 0 | +244 ps | `make synth` |
| `hw_l2_top`, default build, units kept whole | 1,392,871 | 205,037 | 664 | +52 ps | `make synth` |

### Layout

`make pnr` (outside CI, needs `FLOW_HOME`) synthesizes each unit on its own,
then places and routes it in the stock OpenROAD-flow-scripts on the ASAP7
platform, from one configuration (`pnr/config.mk`) and one constraint file
(`pnr/constraints.sdc`, which reads `syn/constraints.sdc`). The full design
is far above 40,000 cells, so it is laid out unit by unit: each of the nine
modules that `hw_l2_top` instantiates is a block of its own, and the top
holds only the wiring between them. `make pnr` fails when a unit of the top
has no block in the run. The blocks are built at the 256 KiB layout build of
the specification (`SETS_PER_BANK` 64, `SAMPLED_SETS` 16, other parameters
at default) with the ASAP7 SRAM and register-file macros, the bank and miss
handling as one bank of four. Two units are laid out at reduced sizes.
Admission takes 32 request-table entries in place of 128, because at 128 it
synthesizes to 530,000 cells; the reduced build keeps all 64 partitions and
four banks, and the pick keeps its two groups of 16 entries and the stage
that combines them. Ingress takes 64 request-table entries (51,000 cells):
at 128 (95,000 cells) the router did not close at this revision (see the
known issues).

Each block is timed at 2,353 ps at the slow (WC) and fast (BC) corners from
extracted wires, with a 400 ps maximum and a 50 ps minimum delay on every
port but the clock. In layout the clock uncertainty is 50 ps for setup and
20 ps for hold, the clock's jitter, in place of the 235 ps that synthesis
holds back for wires and skew. Timing repair keeps 10 ps of hold and 40 ps
of setup margin, and a second hold repair after global routing
(`pnr/hold.tcl`) has no cap on its buffers, because the ports' minimum
delays are counted from the clock's source edge while their registers sit
140 to 400 ps down the tree. No timing exception is set. The sign-off
script (`pnr/signoff.tcl`) reads the unrouted nets and the router's last
DRC report, and checks the final layout again: DRC, antennas, placement,
the router's wiring check (opens, dead ends), the clock and its period,
ports without both delays, unclocked registers and unconstrained ends, and
any timing exception in the timed constraints. `pnr/summary.sh` fails a
block on any of these, on a negative slack at either corner or on a missing
figure. Each routed netlist is then proved equal to its RTL by the
equivalence checker. The tools that run each step are listed in
`tools/README.rst`.

`make pnr` runs three jobs at a time (`PNR_JOBS`), each layout on two cores
(`PNR_CORES`), with the top-level netlist runs first among them, since their
simulation takes longest. A plain `make pnr` after `make synth`, from a
clean clone at revision ae0b9c6 on eight cores, took 31 minutes. The
simulation of the top-level netlist held 11.3 GiB when read 16 minutes in;
its peak was not recorded.

The routed blocks are listed below, all from that one run at revision
ae0b9c6. Cells are counted after synthesis and after layout (with the port,
hold and clock buffers, without taps and fillers). Every block has all nets
routed, no DRC violation in the router's report or on the final layout, no
antenna, placement or wiring fault, and no negative setup or hold slack at
either corner.

| Block | Build | Cells, synthesis | Cells, routed | Macros | Setup slack WC | Hold slack WC | Setup slack BC | Hold slack BC | DRC | Equivalence | Make target |
|-------|-------|------------------|---------------|--------|----------------|---------------|----------------|---------------|-----|-------------|-------------|
| `hw_l2_ingress` | 64 request-table entries | 50,593 | 80,043 | 17 | +165.2 ps | +38.7 ps | +1,042.9 ps | +13.1 ps | 0 | proved | `make pnr` |
| `hw_l2_admit` | 32 request-table entries | 171,123 | 218,798 | 0 | +113.6 ps | +45.9 ps | +1,059.1 ps | +9.7 ps | 0 | proved | `make pnr` |
| `hw_l2_bank` (one bank) | layout | 54,513 | 117,712 | 15 | +116.7 ps | +42.2 ps | +914.4 ps | +3.6 ps | 0 | proved | `make pnr` |
| `hw_l2_miss` (one bank) | layout | 95,983 | 170,598 | 24 | +279.1 ps | +18.1 ps | +1,025.3 ps | +10.3 ps | 0 | proved | `make pnr` |
| `hw_l2_miss_share` | layout | 16,680 | 22,253 | 0 | +778.3 ps | +45.3 ps | +1,366.9 ps | +8.9 ps | 0 | proved | `make pnr` |
| `hw_l2_memport` | layout | 67,116 | 117,862 | 0 | +284.4 ps | +52.9 ps | +1,039.7 ps | +12.2 ps | 0 | proved | `make pnr` |
| `hw_l2_umon` | layout | 63,629 | 87,183 | 8 | +828.3 ps | +23.9 ps | +1,421.7 ps | +10.1 ps | 0 | proved | `make pnr` |
| `hw_l2_alloc` | layout | 16,605 | 32,118 | 0 | +1,070.0 ps | +49.1 ps | +1,387.2 ps | +11.8 ps | 0 | proved | `make pnr` |
| `hw_l2_ctrl` | layout | 25,507 | 41,660 | 0 | +1,026.5 ps | +46.2 ps | +1,296.0 ps | +9.3 ps | 0 | proved | `make pnr` |

`make gate`, also part of `make pnr`, synthesizes the full top flat at the
layout build, because the netlist of `make synth` keeps the units whole at
the default build. In that run the netlist had 1,349,312 cells, 213,058
registers and 181 macros (410 s). With the ASAP7 cell models, timing checks
off and behavioral models of the macro cells, it passed `top_smoke` (seed 1,
45 checks, 1,415 s) from a random two-state start, and with every register
at X it left reset with every control output known (256 cycles checked,
`pnr/gate/tb_top_reset.sv`).

The allocation engine is also run at gate level in the simulator, with the
ASAP7 cell models and their timing checks off. Its synthesized and routed
netlists both pass the unit test `alloc_random_w16_p64` (seed 1, from the
random two-state start that every unit test uses). Both also leave reset
with every control output known when every register starts at X and the
inputs are idle (`pnr/gate/tb_alloc_reset.sv`, 64 cycles checked after
reset).

## Known issues

Each line below is a check not yet run, a missed target or a weakness found
and left open.

- Gate-level runs of the full top: only `top_smoke` (seed 1) runs on the netlist, which is of the layout build rather than the default build that `make synth` times. The top testbench's corner probes, share counter and forwarding wait read the RTL hierarchy and are left out of netlist builds, so no test that expects a corner, and not `top_wbb_forward_copy`, can pass on a netlist.
- Timing of the full top: it keeps the 235 ps margin by 52 ps (`make synth` at revision ae0b9c6, 1,392,871 cells). Its latest paths run from a bank's write-back buffer state into the memory port's write select (`g_bank[3].u_miss/u_wbb.state_reg` to `u_memport/u_wr_select.win_last_reg`, +52 ps to +63 ps). The estimate of the full top moves by tens of picoseconds with the hierarchy that synthesis keeps: with the share unit kept whole, before the read bypass of ingress took its bank from the ready compare, it read -58 ps on ingress's path from the write-response pick into `u_resp.r_id_reg`. Alone, ingress keeps the margin by 4 ps, the bank by 6 ps and the memory port by 7 ps.
- Unit outputs that still reach another unit through logic: ingress `s_rsp_ready` and the write data buffer's read data, the bank's `s_op_ready`, `s_fill_op_ready`, `s_walk_ready`, CAM request, WBB push, `m_out_index` and `m_alloc_mshr`, and the control unit's PRDATA, PSLVERR and `s_apply_ready`. The bank window export and the miss unit's `m_wbb_free` level still reach admission's pick in their own cycle. The request table's per-entry lookups of the urgent and grant bits by bank and partition remain, since those bits change with the pool and the port-waiting level for every partition at once. Alone, ingress keeps the margin by 4 ps, the bank by 6 ps, the miss unit by 27 ps and the memory port by 7 ps.
- `top_latency_class_b2` misses the latency-class target at two banks with 17 cycles at its seed and at seed 3 (16 at seeds 1 and 2), and is listed in `dv/known_failures.txt`.
- Bandwidth shares: seven cases miss 5% and are listed in `dv/known_failures.txt`. 64 partitions with one streaming tenant (`top_share_64p_stream`, 16.6%): the 2/256 partitions get up to 35 lines of a window against about 29, and one line is 3.4% of such a partition's window. A partition that wrote alone and then reads (`top_share_owed_turns`, 6.4%): the owed AR turns of section 8.3 of the specification take bytes out of its first window, so that rule and the expected share of section 8.6 disagree. `memport_reg_small_share` (a 2/256 share gets 12 lines of a window against 12.8) is a whole-line limit. In the memory port alone, on a memory that takes AR and AW in one cycle, a reader at MIN 192 beside a MIN 0 partition that half reads and half writes gets 77.0% to 78.0% against 87.5% (`memport_hold_split_mixed`): the reader has no read candidate in 12% of the cycles, and the other partition's excess fills them. Two partitions at 192 and 64 whose partial-write misses share their sets, with four WBB entries a bank and bank and set drawn at random (`top_share_2p_write_backs_shared_wbb4`, B 17.4% above its share): A's requests pile up in partition-and-set chains behind lookups retried for want of an MSHR, so two of the banks see few of A's misses and the free entries go to B; the same sets in a fixed order give B 4.0% to 5.7% above at the revision before the pool turn. With four WBB entries and sets of their own (`top_share_2p_write_backs_wbb4`, 1.7%) the port carries about 2,360 lines a window against 2,730, because every entry of a bank is reserved or waits for its B while fills wait; the grant order of section 7.7 keeps the shares but not the rate. Eight partitions at MIN equal to MAX, 56 down to 18, on a memory that takes one line every two cycles (`top_share_8p_rate2`, 5.2%) passed at 4.7% until the due reservation of section 7.1 came to stop the weighted class of a bank until its reserved request is taken; the partitions have no read candidate in 55% to 77% of the cycles while their requests wait inside, so the large share's bucket tops out and its refill is split equally. `top_share_8p_join` passes at 4.3% and `top_share_min0_write_backs` at 4.9% (seed 260), close to the target. The forced-line charging fault of DR-59 did not show at the default build in `top_share_2p_write_backs` or its shared-set form, so no default-build top-level test fails without that fix; `memport_forced_min0` does.
- The share hold (Specification, section 7.6) was changed after its design review, and the changed rule was not reviewed again. A partition refused a grant for its own reason (at its `PART_MSHR.MAX`) still counts as having demand and can keep the last quarter of nearly full banks from the others, priority by whole lines owed favours large shares, and no test runs a lightly loaded partition beside a guaranteed one. Minima that reserve every MSHR of a bank hang requests of other partitions that share an AXI ID with a partition that has no minimum (DR-46), which is documented and not refused by the registers. A lowered maximum's first cycle in force is not defined (DR-50).
- Set reservation (Specification, section 7.1): an urgent take of a set flags the weighted requests of that set once the bank has taken no weighted-class op for 16 cycles, a reservation holds the urgent lookups of its set once it is late (from its 16th cycle), and a due reservation is served ahead of the bank's weighted class. An urgent lookup of a late-reserved set waits behind the reserved request, which still yields to urgent lookups of other sets (DR-96). A due reservation stops the weighted class of its bank even while its holder cannot be taken for another reason, which lowers the supply of misses (`top_share_8p_rate2`). The reserved-minimum bound of section 7.4 also needs L's set to be free of a late reservation, and a write's bound needs no other bank to claim the write slot. `top_min_entry_bound` passes with the tenant at exactly the 10 reads in a bank that its load check asks for, so that check is close to its limit.
- Write slot (Specification, section 7.1): a weighted write is passed over while an urgent write of another bank holds the write slot, and after 16 such cycles its bank claims the slot, so urgent writes of other banks wait for it (DR-111). The top-level reserved-minimum checker does not model the claim.
- Excess split (Specification, section 8.3): a partition at MIN 0 beside one at MIN 192, both with partial-write misses in shared sets, stays within 5% of its share on a memory that draws AR or AW (`top_share_min0_write_backs`, worst 4.9% at seed 260). On a memory that takes AR first it gets about twice its expected bytes and the MIN 192 partition 15% to 17% less, because excess reads keep back the writes that the other partition's fills wait on (DR-105, `top_share_min0_write_backs_ar_first`, listed). With no partition at a minimum the channels are picked independently (DR-100), and `memport_hold_split_mixed` is worse (G 74.5% to 77.2%, DR-101).
- Admission: a retried miss can be starved by its own partition's younger hits, which take every returned grant first (DR-53), and a partition below its minimum makes all its lookups urgent, which can hold back latency-class and non-urgent requests of the bank (DR-54). Neither is fixed or has a test. A weighted request that a take passes over while its set is in the window reserves that set in its bank (DR-68, `admit_window_lone_*`). The bound of section 7.1 of the specification holds only while no urgent lookup, fill or walker op of the set is taken and the request's partition has no older request in the bank. Each departure of section 7.1 that hides the request's group of 16 can add a round of the round-robin, and a bank holds one reservation at a time, which the flagged requests take in turn, so a request can wait for up to `REQ_ENTRIES` - 1 other reservations. No test builds that wait or a weight written while a request waits. Retried requests that need the pool take turns in each bank (DR-67), which bounds their wait behind other partitions in turns rather than cycles, and the admission testbench does not follow the turn, so its order checks skip such a request while the pool is below two.
- Admission order: every admission test now runs the order checks of section 7.1. The weighted class keeps two orders, for the current pointer and the next partition, and still idles one cycle when the pointer moves on by more than one partition or when the second order's winner is the op at the bank input. Four departures are stated in section 7.1 (a group winner blocked by the window hides its group for one cycle, a partition that leaves the urgent class is in neither class for one pick, a held op stays while the replacing write has no write slot, a reserved op at the input is replaced only by an urgent lookup), and the testbench excuses them over windows of two to four cycles, which could hide a real fault inside them. It excuses in the same way a held op that stays while a woken retried request without a grant stands in a group of 16 beside a ready request. Eight weighted partitions at one bank take 0.885 lines per cycle (`top_hit_throughput_weighted_b1`), against the 0.9 that the requirements set for hits spread over the banks, and the test is listed in `dv/known_failures.txt`.
- The share unit's owed count O_p departs from the minimum bucket after a forced line taken from a bucket below one line, by up to four lines until the refill repays the debt (Specification, section 7.6, DR-62). An exact signed count was built and made four share tests worse, so it is not used. The excess hold of section 8.3 (no excess pick or issue while an unforced guaranteed line of the other channel is in AxVALID) costs 2.1% to 4.2% of the port's lines on a memory that takes AR and AW in one cycle, and while partitions with and without a minimum, or a guaranteed and an excess partition, both have candidates, the excess turns between the channels let a channel idle while the other has the turn (DR-77, DR-87). The equal split is still missed in the memory port test `memport_hold_split_mixed` (DR-78). The read-wait bound of section 8.5 holds only while the requester's forced lines stay below its share of the issues (DR-61), and no test covers DR-61 or DR-63.
- The write-back entry grant order of section 7.7 of the specification and the pool turn of section 7.3 were not reviewed after they were built. Under the grant order a fill of a partition with `PART_BW.MIN` 0 takes a free entry only when no owed fill of its bank has been left waiting for 16 cycles, and otherwise waits for a forced drain; no test measures that wait. A pool turn ends whenever its partition is at its maximum or held by the share hold, so a partition whose hold keeps toggling can lose its turns.
- Maintenance completion under traffic: at 16 sets with random traffic, two of six seeds of a scratch run took about 60,000 cycles to complete a clean, because marked MSHRs with high numbers wait long for fill reservations while the WBB is full and the fill grant favours the lowest MSHR. The design before the walk-end mark fix shows the same timing at those seeds.
- `top_release_matrix` no longer reaches two of its corners (a released write-around, a retried write) after the admission, share-hold and output-register changes, and fails before it writes coverage. The eight cover points that it alone reaches are listed as unhit in `dv/coverage/known_unhit.txt`, with `cov_response_buffer_full`, which cannot be reached as written because up to five entries are held outside the response buffer (Unit Interfaces, section 2.3). `make coverage` reports these and fails on any other unhit point. `top_response_buffer_full` is listed in `dv/known_failures.txt`.
- Tests that fail in Verilator write no coverage, so the points they reach are counted only through other tests.
- The reserved-minimum bound (Specification, section 7.4) excludes older urgent lookups of the bank taken after the second cycle of the miss, and a mask commit begun before the miss is presented, as before. The formal proof of the bound is bounded at 24 cycles from reset, which covers only requests written soon after the bank's initialization with little traffic ahead of them, and its harness is stricter than the specification (writes with their data, no same-set request of the partition in the table, no completion marks).
- Monitor curves miss 10% under traffic that differs from set to set (`top_monitor_curve_uneven`, 33.2% worst at this revision). The curves are exact on the sampled sets, so the error is that of sampling 32 sets. Listed in `dv/known_failures.txt`.
- Forced drain: a fill that needs two write-back entries is now passed over while only its own partition's entries are left, and the entry it held is freed, so such a fill can lose its progress more than once and is bounded only by its tokens.
- A lone request on an ingress address channel waits one cycle for the registered turn. Its effect on throughput under mixed traffic was not measured.
- Planted faults: M35 (the walker's set register reset to the last set) is waived, because every walk loads the register before its first op and no port shows the fault. M38 is proved equivalent at the two-partition build only. The sweeper has no planted fault of its own, since the draw over its file fell on operand registers.
- Layout: admission is laid out with 32 of its 128 request-table entries and ingress with 64 of its 128, and the full top only unit by unit, so the wires between the units are neither laid out nor timed. Ingress at 128 entries (95,241 cells) does not route at this revision: the macro placer packs its 17 register files side by side, each one's pin edge against its neighbour, and the router was left with 1,140 violations with the files fenced 15 um inside the die edge, 1,077 with that fence at 35% utilization, 1,494 with the files placed in two rows by a script, and a global-route overflow of 11,187 with them in columns back to back, a run stopped at detailed routing (each floorplan run once, the first in `make pnr`, the others by `make pnr-blocks`). The fenced floorplan passed at the revision before the change to ingress's read bypass (96,538 cells, 142,380 routed, setup +198.3 ps and hold +25.4 ps at WC, +973.1 ps and +13.1 ps at BC, equal to its RTL; `make pnr-blocks` and `make pnr`), so that floorplan depends on the netlist and was not kept. The thinnest margins are the bank's hold at BC (+3.6 ps), the share unit's hold at BC (+8.9 ps) and admission's setup at WC (+113.6 ps) (`make pnr` at ae0b9c6).
- The pool induction took 828 s on a loaded machine with the pool turn property, and the reserved-minimum proof up to 490 s. Every proof task is limited to 2,400 s.
- The reference model is exact up to its limits of serializations per line. Past them a line is checked read by read against the values section 6.3 of the specification allows, without holding all reads to one order or same-ID writes to their order, and bytes covered by more than five overlapping partial writes are not checked until written again. Two reads of one ID to one line are not held to their order.
- The message protocol model runs with two request table entries, because three did not finish within five minutes. Neither model checks liveness beyond stuck states, and three rules of the specification (write merges into a pending MSHR, released writes merging into a non-installing MSHR, the match-again allocation) are not modelled.
- The reference model and the testbench handle only 40-bit addresses.
- `duplicates` reports repeated port lists between units, checkers, formal harnesses and gate-level testbenches, per-channel check code in the testbenches, repeated cover-property shapes and small helper functions; they are left as they are.
