================================
Highworth-L2 Verification Plan
================================

1 Approach
==========

Highworth-L2 is verified against the Highworth-L2 Specification by
self-checking tests in SystemVerilog. The testbench and the transaction-level
reference model are written from the specification and the Highworth-L2
Interface, without reading the RTL. Where the RTL and the specification
disagree, the specification decides which one is fixed. Expected values come
from the reference model or from an independent implementation in the
testbench, never from the design.

Every test runs on a fixed seed, has a cycle watchdog that fails it, prints
a line ``N passed, N failed`` at its end and stops with an error on any
failed check or assertion. Every test runs with the bound checkers and the
assertions of the RTL on, and compiles in both the simulator and Verilator,
which measures coverage. Every top-level test also runs once from a random
two-state initial state. A new test that fails stays in the suite and is
entered in the known-issues list with its reason.

2 Units and Testbenches
=======================

Only the hardest units have a testbench of their own. The next table lists
where each unit is tested.

+--------------------------------+------------------------------------------+------------------------------------+
| Unit                           | Testbench                                | Tests                              |
+================================+==========================================+====================================+
| shared RTL (FIFO, arbiters,    | small unit tests, one per module         | ``common_*``, built                |
| RAM wrappers, SECDED)          |                                          |                                    |
+--------------------------------+------------------------------------------+------------------------------------+
| ingress                        | own testbench with a coherence-unit      | ``ingress_*``, built with ingress  |
|                                | model and a bank response model          |                                    |
+--------------------------------+------------------------------------------+------------------------------------+
| memory port                    | own testbench with candidate models and  | ``memport_*``, built with the      |
|                                | the DDR model                            | memory port                        |
+--------------------------------+------------------------------------------+------------------------------------+
| allocation engine              | own testbench with a snapshot model, a   | ``alloc_*``, built with the        |
|                                | control unit model and its own model of  | allocation engine                  |
|                                | the allocation and the mask layout       |                                    |
+--------------------------------+------------------------------------------+------------------------------------+
| utility monitors               | own testbench with a recency stack model | ``umon_*``, built with umon        |
|                                | per group and set, and models of the     |                                    |
|                                | bank, memory port and control unit sides |                                    |
+--------------------------------+------------------------------------------+------------------------------------+
| admit, bank, miss, ctrl        | top level only                           | ``top_*``, each with its unit      |
+--------------------------------+------------------------------------------+------------------------------------+

The ingress tests are listed below.

+------------------------------+------------------------------------------+------------------------------------------+
| Test                         | Stimulus                                 | Checks                                   |
+==============================+==========================================+==========================================+
| ``ingress_smoke``            | single reads and writes, one ID          | data path, one response each             |
+------------------------------+------------------------------------------+------------------------------------------+
| ``ingress_alternation``      | AR and AW valid together for long runs   | acceptance order alternates, one request |
|                              |                                          | per cycle                                |
+------------------------------+------------------------------------------+------------------------------------------+
| ``ingress_order``            | many IDs, bank responses in random order | R and B in acceptance order per ID,      |
|                              |                                          | every entry answered once                |
+------------------------------+------------------------------------------+------------------------------------------+
| ``ingress_bypass``           | in-order responses on an idle channel    | response on R or B the cycle after it is |
|                              |                                          | taken                                    |
+------------------------------+------------------------------------------+------------------------------------------+
| ``ingress_protocol_errors``  | each fault of the specification's        | SLVERR, AxLEN + 1 beats, ID order kept,  |
|                              | upstream protocol checks, AxLEN up to    | nothing presented to admission           |
|                              | 255                                      |                                          |
+------------------------------+------------------------------------------+------------------------------------------+
| ``ingress_part_full``        | limits and reserve rewritten under       | flags equal the reference count rule, no |
|                              | traffic, a compliant sender              | limit exceeded, reserve kept             |
+------------------------------+------------------------------------------+------------------------------------------+
| ``ingress_backpressure``     | random RREADY and BREADY, full table     | no loss, ARREADY and AWREADY only on     |
|                              |                                          | free entries                             |
+------------------------------+------------------------------------------+------------------------------------------+
| ``ingress_reset``            | reset in mid-traffic, AR and AW in the   | no transfer during reset, clean restart  |
|                              | first cycle after reset                  |                                          |
+------------------------------+------------------------------------------+------------------------------------------+
| ``ingress_random``           | all of the above mixed, fixed seeds      | reference ordering model                 |
+------------------------------+------------------------------------------+------------------------------------------+

The memory port tests are listed below. The tests of the token buckets
(``memport_shares_*``, ``memport_forced_drain``, ``memport_forced_own`` and
``memport_late_start``) come with the regulator, and the others with the
memory port. The regulator tests run in a testbench of their own
(``tb_memport_share``), whose miss-side model keeps every MSHR and WBB entry
of an active partition raised, and which tracks each partition's maximum
bucket from the issues it sees. An unforced issue that this bucket cannot
pay for, beyond three lines and eight cycles of refill, fails the test.

+------------------------------+------------------------------------------+------------------------------------------+
| Test                         | Stimulus                                 | Checks                                   |
+==============================+==========================================+==========================================+
| ``memport_smoke``            | single reads and writes from each bank   | fixed AXI fields, IDs, beat routing      |
+------------------------------+------------------------------------------+------------------------------------------+
| ``memport_ids``              | every MSHR and WBB entry busy, DDR out   | R beats and B routed by ID, no candidate |
|                              | of order across IDs                      | issued twice                             |
+------------------------------+------------------------------------------+------------------------------------------+
| ``memport_shares_*``         | four or eight backlogged partitions,     | bytes per partition in every window      |
|                              | reads and writes, memory taking a line   | after the first within 5% of the         |
|                              | every 2, 3 or 5 cycles, ``MIN`` below    | expected-share rule and under the cap,   |
|                              | and equal to ``MAX``                     | maximum buckets from the issues          |
+------------------------------+------------------------------------------+------------------------------------------+
| ``memport_forced_drain``     | full WBB of a partition without tokens,  | oldest entry issued and charged, bucket  |
|                              | a waiting fill of another partition      | negative                                 |
+------------------------------+------------------------------------------+------------------------------------------+
| ``memport_forced_own``       | every write of partition a (``MAX`` 16)  | forced lines issued and charged, the     |
|                              | forced for 4,000 cycles beside a         | debt stopped at the bucket bottom, no    |
|                              | backlogged partition, then forcing       | unforced issue of a before it is repaid, |
|                              | stopped                                  | and a issuing again within the repay     |
|                              |                                          | bound. The choice of entries (never for  |
|                              |                                          | a's own waits) is the miss unit's and is |
|                              |                                          | checked at the top level                 |
+------------------------------+------------------------------------------+------------------------------------------+
| ``memport_late_start``       | partition A (minimum 192) alone for      | both shares within 5% of the rule from   |
|                              | three windows, then partition B          | the first window after B starts, which   |
|                              | (minimum 64) joins                       | fails if A's excess issues drained its   |
|                              |                                          | minimum bucket                           |
+------------------------------+------------------------------------------+------------------------------------------+
| ``memport_burst_cap``        | partition at ``MAX`` 32 and a burst      | the burst spent at once and no more,     |
|                              | depth of 4 lines, idle, then alone       | then exactly the maximum share over      |
|                              |                                          | 20,000 cycles                            |
+------------------------------+------------------------------------------+------------------------------------------+
| ``memport_read_error``       | SLVERR and DECERR on R beats             | code routed to the MSHR with the beat    |
+------------------------------+------------------------------------------+------------------------------------------+
| ``memport_write_error``      | error on B                               | error event with the line address        |
+------------------------------+------------------------------------------+------------------------------------------+
| ``memport_backpressure``     | random AWREADY, WREADY, ARREADY          | stable payload, W after AW, no loss      |
+------------------------------+------------------------------------------+------------------------------------------+
| ``memport_reset``            | reset in mid-traffic, candidate in the   | no valid during reset, clean restart     |
|                              | first cycle after reset                  |                                          |
+------------------------------+------------------------------------------+------------------------------------------+

The utility monitor tests are listed below. The testbench keeps a recency
stack of tags per group and global set, most recent first, and applies the
sampled-set rule to the global set index by integer arithmetic, so it shares
no structure with the shadow ways of the design. The tests run at several
parameter corners, the formal build included.

+------------------------------+------------------------------------------+------------------------------------------+
| Test                         | Stimulus                                 | Checks                                   |
+==============================+==========================================+==========================================+
| ``umon_directed_*``          | loops of K tags for K from 1 to          | every counter word read back, every hit  |
|                              | ``NUM_WAYS``, unsampled sets, runs of    | position reached, snapshot contents and  |
|                              | one set back to back and one apart,      | binding, counters saturating at          |
|                              | epochs with accesses in their last       | 2^32 - 1 and wrapping at 2^32            |
|                              | cycles, rebinding at each offset from    |                                          |
|                              | the epoch pulse, preset counters near    |                                          |
|                              | their limits                             |                                          |
+------------------------------+------------------------------------------+------------------------------------------+
| ``umon_random_*``            | random feed over hot and cold sets,      | every read and snapshot against the      |
|                              | occupancy, lookup counts, charges,       | model                                    |
|                              | reads, epochs and rebinding              |                                          |
+------------------------------+------------------------------------------+------------------------------------------+
| ``umon_occupancy_*``         | occupancy events from every bank in one  | occupancy exact one cycle after each     |
|                              | cycle, also all for one partition        | event                                    |
+------------------------------+------------------------------------------+------------------------------------------+
| ``umon_reset_*``             | reset in mid-traffic, an access and      | outputs low in reset, accesses before    |
|                              | counts in the first cycle after reset,   | initialization ignored, clean restart    |
|                              | an access in the first cycle after       |                                          |
|                              | initialization                           |                                          |
+------------------------------+------------------------------------------+------------------------------------------+

3 Testbench
===========

The top-level testbench contains these models:

* per-core traffic generators behind a coherence-unit model, mixing loops,
  Zipf reuse and streams per partition, and obeying ``s_axi_part_full``
  unless a test turns that off;
* a DDR controller model with random latency, out-of-order responses across
  IDs, backpressure and error responses;
* an APB host;
* an error injector that flips stored bits through the RAM models.

3.1 Reference Model
-------------------

The transaction-level reference model predicts the items below. It does not
model timing or the general replacement state, so occupancy, placement and
replacement confinement are checked by the bound checkers of section 3.2.

+------------------+------------------------------------------------------------+--------------------------------+
| Item             | Reference model                                            | Checked by                     |
+==================+============================================================+================================+
| read data        | flat byte memory. A read may return the value before or    | scoreboard on R                |
|                  | after each write that was outstanding together with it on  |                                |
|                  | another ID or channel, and must see every write whose B    |                                |
|                  | preceded its handshake                                     |                                |
+------------------+------------------------------------------------------------+--------------------------------+
| response codes   | SLVERR for protocol faults, injected double-bit errors and | scoreboard on R and B          |
|                  | poisoned words, the DDR model's code for reads of a line   |                                |
|                  | whose fetch it failed                                      |                                |
+------------------+------------------------------------------------------------+--------------------------------+
| order            | acceptance order per ID on R and B, one response per       | scoreboard                     |
|                  | request                                                    |                                |
+------------------+------------------------------------------------------------+--------------------------------+
| memory image     | final image after a clean of everything, with writes of    | end of test                    |
|                  | overlapping requests in either order. Bytes of a word      |                                |
|                  | written back with an uncorrectable error are unknown until |                                |
|                  | written again.                                             |                                |
+------------------+------------------------------------------------------------+--------------------------------+
| masks            | shadow and live masks, commits, allocator layout           | APB reads, placement checker   |
+------------------+------------------------------------------------------------+--------------------------------+
| monitors         | exact LRU stack per group on the sampled sets in           | ``MON_*`` registers, exact     |
|                  | acceptance order, epochs, rebinding                        |                                |
+------------------+------------------------------------------------------------+--------------------------------+
| monitor curve    | LRU stack over every set of the partition (full cache)     | ``top_monitor_curve_*``,       |
|                  |                                                            | within 10%                     |
+------------------+------------------------------------------------------------+--------------------------------+
| allocator        | steps of the allocation and the mask layout from the       | ``ALLOC_RESULT``,              |
|                  | snapshot counters                                          | ``PART_MASK``                  |
+------------------+------------------------------------------------------------+--------------------------------+
| isolation        | 2-bit SRRIP within the mask with supersede, from the point | per-request hit or miss of the |
|                  | where the precondition of the specification's isolation    | tested partition               |
|                  | rule holds (disjoint masks and lines, every valid line in  |                                |
|                  | its owner's mask, no maintenance running)                  |                                |
+------------------+------------------------------------------------------------+--------------------------------+
| regulator        | expected bytes per partition and window                    | ``top_share_*``,               |
|                  |                                                            | ``memport_shares_*``           |
+------------------+------------------------------------------------------------+--------------------------------+
| accesses         | one per accepted request without a protocol fault          | ``CNT_ACCESSES``, exact at     |
|                  |                                                            | rest                           |
+------------------+------------------------------------------------------------+--------------------------------+

Requests that overlap on one line are tracked as every order still
consistent with the responses. The model loosens its checks, and counts
it, when a line has more than 16 reads or 16 writes in flight, more than
128 values or more than 256 orders. A directed top-level test fails on any
loosening.
A random test, and the two tests that draw their requests at random onto a
few lines (``top_overlap_order`` and ``top_supersede``), print the count in
their log.

3.2 Bound Checkers
------------------

Invariants that the reference model cannot see are checked by SystemVerilog
checkers bound to the units, listed below. The array checkers rebuild each
array from its write ports.

+------------------------+----------------+----------------------------------------------------------------------+
| Checker                | Bound to       | Property                                                             |
+========================+================+======================================================================+
| ``hw_l2_axi_chk``      | both AXI ports | valid held until ready, stable payload, beat counts, RLAST, ID order |
|                        |                | on the slave                                                         |
+------------------------+----------------+----------------------------------------------------------------------+
| ``hw_l2_apb_chk``      | APB            | access phases, PSLVERR cases, no PREADY in reset                     |
+------------------------+----------------+----------------------------------------------------------------------+
| ``hw_l2_memport_chk``  | memory port    | fixed fields, each candidate issued once, no valid or ready in reset |
+------------------------+----------------+----------------------------------------------------------------------+
| placement              | bank           | every tag write that installs a line with owner p writes a way of    |
|                        |                | p's live mask in that cycle                                          |
+------------------------+----------------+----------------------------------------------------------------------+
| occupancy              | bank, umon     | a copy of every tag array rebuilt from the write ports gives         |
|                        |                | ``CNT_OCCUPANCY`` of every partition, one cycle behind               |
+------------------------+----------------+----------------------------------------------------------------------+
| replacement            | bank           | RRPV writes change only ways of the requester's mask, the victim is  |
|                        |                | a candidate, the aging rule holds                                    |
+------------------------+----------------+----------------------------------------------------------------------+
| same-set window        | admit, bank    | no op reads a set whose tag, RRPV or data write by an older op is    |
|                        |                | outstanding                                                          |
+------------------------+----------------+----------------------------------------------------------------------+
| quota                  | admit          | no grant takes held plus granted above the maximum, a grant needs a  |
|                        |                | free MSHR, the sum of minima fits                                    |
+------------------------+----------------+----------------------------------------------------------------------+
| WBB                    | miss           | no two writes of one line in flight, no memory read of a line with a |
|                        |                | valid WBB entry                                                      |
+------------------------+----------------+----------------------------------------------------------------------+
| MSHR                   | miss           | one live MSHR per pending line, no memory read while a               |
|                        |                | non-installing MSHR with dirty data holds the line, a write's B only |
|                        |                | after its bytes are visible                                          |
+------------------------+----------------+----------------------------------------------------------------------+
| request table          | ingress        | ``s_axi_part_full`` follows its rule, entry counts per partition     |
+------------------------+----------------+----------------------------------------------------------------------+
| allocator              | alloc          | new masks disjoint, a run ends within 256 cycles                     |
+------------------------+----------------+----------------------------------------------------------------------+
| RAM wrappers           | every RAM      | one access per cycle on 1P, no read of an address written in the     |
|                        |                | same cycle whose data is used                                        |
+------------------------+----------------+----------------------------------------------------------------------+
| FIFOs, arbiters,       | shared RTL     | no overflow or underflow, one grant, at most one corrected bit       |
| SECDED                 |                |                                                                      |
+------------------------+----------------+----------------------------------------------------------------------+

The handshake checkers take reset from its sampled value rather than from
``disable iff``, so the first cycle after a reset is checked like any
other. A tag write that invalidates a valid line outside any allocation or
fill is a walker op. Its event names no way, so the placement and occupancy
checkers count the line out of its owner at once and clear it in their copy
of the tag array when its way is next allocated. The self-test
``checkers_first_cycle`` plants a violation in the first cycle after a
reset for each kind of rule (a valid dropped before its ready, a payload
changed while stalled, a response with no request, an APB setup phase with
no access phase) and PREADY high in reset, with both release styles of
reset, and passes only when the rule fires.

4 Top-Level Tests
=================

The top-level tests are listed below. The finding column names the row of
the Highworth-L2 Design Review that the test covers. Every row of that
table has a directed test here, except DR-23, covered by
``memport_late_start``, and DR-30, covered by the same-set window property
of section 10. The corner cases named in the requirements are
``top_shrink_sweep``, ``top_wbb_victim_read``, ``top_one_way_conflict``,
``top_umon_rebind`` and ``top_clean_min_hold``. Every counterexample of
Highworth-L2 Protocol Models becomes one more directed test, named
``top_model_`` followed by the counterexample's name.

+--------------------------------------+---------+---------------------------------------------------------------+
| Test                                 | Finding | Stimulus                                                      |
+======================================+=========+===============================================================+
| ``top_smoke``                        |         | each lookup outcome and line source once                      |
+--------------------------------------+---------+---------------------------------------------------------------+
| ``top_random``                       |         | mixed loops, Zipf reuse and streams per partition, random     |
|                                      |         | masks, DDR latency and backpressure, full reference checks    |
+--------------------------------------+---------+---------------------------------------------------------------+
| ``top_id_order``                     |         | many requests per ID over all banks, hits and misses mixed    |
+--------------------------------------+---------+---------------------------------------------------------------+
| ``top_overlap_order``                |         | reads and writes of one line on different IDs and channels    |
+--------------------------------------+---------+---------------------------------------------------------------+
| ``top_bypass_mode``                  |         | empty masks, reads and partial and full writes                |
+--------------------------------------+---------+---------------------------------------------------------------+
| ``top_supersede``                    |         | chains of supersedes in one set, with merges and waits        |
+--------------------------------------+---------+---------------------------------------------------------------+
| ``top_errors``                       |         | DDR read and write errors at random                           |
+--------------------------------------+---------+---------------------------------------------------------------+
| ``top_protocol_errors``              |         | every upstream protocol fault in traffic                      |
+--------------------------------------+---------+---------------------------------------------------------------+
| ``top_ecc``                          |         | single and double-bit errors injected through the RAM model   |
|                                      |         | on hits, merges, copies and write-backs                       |
+--------------------------------------+---------+---------------------------------------------------------------+
| ``top_apb_regs``                     |         | reset value of every field, PSLVERR cases, refused writes     |
+--------------------------------------+---------+---------------------------------------------------------------+
| ``top_regs_header``                  |         | every register of the C header read after reset against its   |
|                                      |         | reset value, every writable field written and read back       |
+--------------------------------------+---------+---------------------------------------------------------------+
| ``top_counters``                     |         | partition counters against the model and the checkers         |
+--------------------------------------+---------+---------------------------------------------------------------+
| ``top_reset_traffic``                |         | reset in mid-traffic on every port, then traffic again        |
+--------------------------------------+---------+---------------------------------------------------------------+
| ``top_reset_first_access``           |         | AR, AW and APB accesses in the first cycle after reset        |
+--------------------------------------+---------+---------------------------------------------------------------+
| ``top_maint_reset_walk``             |         | reset during a walk under traffic, AR and APB accesses in the |
|                                      |         | first cycle after it, a new operation to its end              |
+--------------------------------------+---------+---------------------------------------------------------------+
| ``top_maint_ops``                    |         | each operation on each scope, memory checked at the interrupt |
+--------------------------------------+---------+---------------------------------------------------------------+
| ``top_sweep_commit``                 |         | commit during a sweep, sweep requested during maintenance     |
+--------------------------------------+---------+---------------------------------------------------------------+
| ``top_alloc_auto``                   |         | automatic mode over several epochs                            |
+--------------------------------------+---------+---------------------------------------------------------------+
| ``top_alloc_software``               |         | software mode and ``ALLOC_APPLY``                             |
+--------------------------------------+---------+---------------------------------------------------------------+
| ``top_alloc_infeasible``             |         | too many active partitions, floors above the ways             |
+--------------------------------------+---------+---------------------------------------------------------------+
| ``top_alloc_commit_offsets``         | DR-4    | automatic commits while two partitions fill continuously,     |
|                                      |         | floors swapped every epoch so that every commit moves ways    |
+--------------------------------------+---------+---------------------------------------------------------------+
| ``top_shrink_sweep``                 |         | a strict partition's mask shrinks while its misses are in     |
|                                      |         | flight and the sweeper runs                                   |
+--------------------------------------+---------+---------------------------------------------------------------+
| ``top_wbb_victim_read``              |         | a read of a victim still in the WBB, full and partial entries |
+--------------------------------------+---------+---------------------------------------------------------------+
| ``top_one_way_conflict``             | DR-2    | a one-way partition under a 16-line set conflict              |
+--------------------------------------+---------+---------------------------------------------------------------+
| ``top_umon_rebind``                  |         | a monitor group rebound mid-epoch                             |
+--------------------------------------+---------+---------------------------------------------------------------+
| ``top_clean_min_hold``               |         | a range clean while other partitions' reserved minima hold    |
|                                      |         | every MSHR                                                    |
+--------------------------------------+---------+---------------------------------------------------------------+
| ``top_same_set_pairs``               | DR-1    | same-set pairs from two partitions at pick spacings 0 to 4    |
+--------------------------------------+---------+---------------------------------------------------------------+
| ``top_isolation``                    | DR-2    | disjoint masks and reserved slots, others idle and saturating |
+--------------------------------------+---------+---------------------------------------------------------------+
| ``top_isolation_shares``             | DR-2    | the same with the regulator holding every partition to a      |
|                                      |         | share and a burst depth of two lines                          |
+--------------------------------------+---------+---------------------------------------------------------------+
| ``top_retry_wake``                   | DR-3    | cap of 1, two retries, the first woken request merges         |
+--------------------------------------+---------+---------------------------------------------------------------+
| ``top_quota_random``                 | DR-3    | random quotas and traffic, watchdog                           |
+--------------------------------------+---------+---------------------------------------------------------------+
| ``top_commit_offsets``               | DR-4    | commits at each cycle offset from fills and installs          |
+--------------------------------------+---------+---------------------------------------------------------------+
| ``top_partial_write_set``            | DR-5    | read behind a partial-write miss in the same set              |
+--------------------------------------+---------+---------------------------------------------------------------+
| ``top_fetch_error_chain``            | DR-6    | failed fetch with a waiting partial write and a chained       |
|                                      |         | successor                                                     |
+--------------------------------------+---------+---------------------------------------------------------------+
| ``top_clean_pending_victim``         | DR-7    | range clean over a dirty victim of a pending miss             |
+--------------------------------------+---------+---------------------------------------------------------------+
| ``top_quota_rewrite``                | DR-8    | quota rewrites under saturating traffic                       |
+--------------------------------------+---------+---------------------------------------------------------------+
| ``top_hit_throughput``               | DR-9    | hits spread over the banks                                    |
+--------------------------------------+---------+---------------------------------------------------------------+
| ``top_hit_latency``                  | DR-10   | unloaded read hits                                            |
+--------------------------------------+---------+---------------------------------------------------------------+
| ``top_miss_stride``                  | DR-11   | miss streams at 64, 128, 256 and 1,024-byte strides, clean    |
|                                      |         | and dirty                                                     |
+--------------------------------------+---------+---------------------------------------------------------------+
| ``top_share_90_10``                  | DR-12   | two partitions at 90% and 10% streaming misses                |
+--------------------------------------+---------+---------------------------------------------------------------+
| ``top_nonfill_write``                | DR-13   | write in an MSHR that installs nothing: supersede, way left   |
|                                      |         | the mask, bypass, fetch error                                 |
+--------------------------------------+---------+---------------------------------------------------------------+
| ``top_victim_copy_dirty``            | DR-14   | dirty victim copied, written and written back before the old  |
|                                      |         | fill                                                          |
+--------------------------------------+---------+---------------------------------------------------------------+
| ``top_wait_rematch``                 | DR-15   | waiting write released after a supersede and a new miss of    |
|                                      |         | its line                                                      |
+--------------------------------------+---------+---------------------------------------------------------------+
| ``top_clean_supersede``              | DR-16   | range clean while a dirty victim is handed on by a supersede  |
+--------------------------------------+---------+---------------------------------------------------------------+
| ``top_alloc_overlap``                | DR-17   | allocation from overlapping old masks                         |
+--------------------------------------+---------+---------------------------------------------------------------+
| ``top_part_full``                    | DR-18   | a throttled partition with a full share of retried misses,    |
|                                      |         | latency-class reads beside it                                 |
+--------------------------------------+---------+---------------------------------------------------------------+
| ``top_source_order``                 | DR-19   | dirty victim of a pending miss with an older stale WBB entry  |
|                                      |         | of its line, read of the line, then a full-line write of the  |
|                                      |         | line from an empty-mask partition, each with a read after the |
|                                      |         | B                                                             |
+--------------------------------------+---------+---------------------------------------------------------------+
| ``top_write_bounce``                 | DR-20   | one-way partition alternating misses to two lines of a set    |
|                                      |         | while another partition writes part of one of them, B and     |
|                                      |         | data checked, watchdog                                        |
+--------------------------------------+---------+---------------------------------------------------------------+
| ``top_drain_share``                  | DR-21   | partition at a maximum share of 1 streaming full-line write   |
|                                      |         | misses over its own dirty lines beside a partition streaming  |
|                                      |         | misses, bytes per window against the share and the repaid     |
|                                      |         | debt                                                          |
+--------------------------------------+---------+---------------------------------------------------------------+
| ``top_forced_waits``                 | DR-22   | a partition at zero tokens holding a full WBB, with fills of  |
|                                      |         | its own waiting for entries, while a clean completes, two     |
|                                      |         | fills, a write-around and a walker set op of others wait for  |
|                                      |         | space and a read waits for a partial entry's B, each within   |
|                                      |         | 1,000 cycles and each ended by a forced line                  |
+--------------------------------------+---------+---------------------------------------------------------------+
| ``top_forced_waits_alone``           | DR-22   | the same with the zero-token partition writing one line at a  |
|                                      |         | time, so none of its own fills waits for an entry             |
+--------------------------------------+---------+---------------------------------------------------------------+
| ``top_min_entry_stress``             | DR-24   | misses within a reserved minimum during back-to-back fills of |
|                                      |         | another partition to other sets and to their own set, walker  |
|                                      |         | set ops on dirty sets and commits at every offset, entry time |
|                                      |         | within 16 cycles                                              |
+--------------------------------------+---------+---------------------------------------------------------------+
| ``top_sweep_starve``                 | DR-25   | commits that move a way of a strict partition every 300       |
|                                      |         | cycles while a clean waits for the sweep, clean done within   |
|                                      |         | two passes                                                    |
+--------------------------------------+---------+---------------------------------------------------------------+
| ``top_isolation_commit``             | DR-26   | disjoint masks committed over lines in the other partition's  |
|                                      |         | ways, strict and not strict, sequences compared from the      |
|                                      |         | point where the precondition holds                            |
+--------------------------------------+---------+---------------------------------------------------------------+
| ``top_wake_max1``                    | DR-27   | maximum of 1, retried miss woken while the fill waits for a   |
|                                      |         | WBB entry and the targets wait on R backpressure              |
+--------------------------------------+---------+---------------------------------------------------------------+
| ``top_walk_dirty_set``               | DR-28   | clean of sets with every way dirty under dirty-miss traffic,  |
|                                      |         | in the wbb_4 build                                            |
+--------------------------------------+---------+---------------------------------------------------------------+
| ``top_walk_yield``                   |         | a clean visiting a set of eight dirty ways while              |
|                                      |         | latency-class hits of that set keep arriving                  |
+--------------------------------------+---------+---------------------------------------------------------------+
| ``top_same_set_data``                | DR-29   | write hit on a dirty line, write-around and a fill that       |
|                                      |         | installs nothing, each followed at spacings 0 to 4 by a read  |
|                                      |         | hit or a victim copy of the line                              |
+--------------------------------------+---------+---------------------------------------------------------------+
| ``top_model_released_write_victim``  | DR-15   | read A, write A on the same ID (waits), read B into A's way   |
|                                      |         | before the replay, then write A and read A                    |
+--------------------------------------+---------+---------------------------------------------------------------+
| ``top_model_fill_outside_mask``      | DR-13   | partial-write miss to A, commit of a mask without A's         |
|                                      |         | reserved way before the fill, then read A                     |
+--------------------------------------+---------+---------------------------------------------------------------+
| ``top_model_victim_copy_record``     | DR-14   | read A, write A (waits), read C into A's way, the replayed    |
|                                      |         | write copies A, then write A and read A                       |
+--------------------------------------+---------+---------------------------------------------------------------+
| ``top_model_clean_supersede``        | DR-16   | dirty A, a miss victimizes A, clean, a read of A supersedes   |
|                                      |         | that MSHR with a slow fill, memory checked at the interrupt   |
+--------------------------------------+---------+---------------------------------------------------------------+
| ``top_model_clean_copied_dirty``     | DR-31   | dirty A, a miss victimizes A, a read copies it, clean while   |
|                                      |         | the copy's memory read is slow, memory checked at the         |
|                                      |         | interrupt                                                     |
+--------------------------------------+---------+---------------------------------------------------------------+
| ``top_model_fill_pick_same_cycle``   | DR-32   | fill of A ready in the cycle of a pick of a write to A's set, |
|                                      |         | at every offset 0 to 4                                        |
+--------------------------------------+---------+---------------------------------------------------------------+
| ``top_model_wbb_b_after_compare``    | DR-33   | partial WBB entry of A, a read of A whose compare sees it,    |
|                                      |         | memory B 0 to 3 cycles after the compare                      |
+--------------------------------------+---------+---------------------------------------------------------------+
| ``top_latency_class``                |         | latency-class hits while the others saturate every bank       |
+--------------------------------------+---------+---------------------------------------------------------------+
| ``top_latency_class_b2``             |         | the same at two banks                                         |
+--------------------------------------+---------+---------------------------------------------------------------+
| ``top_share_*``                      |         | 2, 4 and 8 backlogged partitions, memory taking a line every  |
|                                      |         | 2, 3 or 5 cycles with random latency and backpressure,        |
|                                      |         | ``MIN`` below and equal to ``MAX``, reads and dirty victims   |
+--------------------------------------+---------+---------------------------------------------------------------+
| ``top_monitor_curve_*``              |         | loops, Zipf reuse and streams, each group bound to its own    |
|                                      |         | partition, at the default build and at both ends of           |
|                                      |         | ``SAMPLED_SETS``                                              |
+--------------------------------------+---------+---------------------------------------------------------------+
| ``top_monitor_curve_uneven``         |         | Zipf reuse over lines placed on random sets, so the sampled   |
|                                      |         | sets see sequences of their own, at the default build         |
+--------------------------------------+---------+---------------------------------------------------------------+
| ``top_min_entry``                    |         | misses within reserved minima under saturation                |
+--------------------------------------+---------+---------------------------------------------------------------+
| ``top_min_entry_loaded``             |         | the same beside a latency-class partition hitting and a       |
|                                      |         | streaming tenant holding every MSHR above the minima          |
+--------------------------------------+---------+---------------------------------------------------------------+
| ``top_min_entry_bound``              |         | the same load with commits of unchanged masks every 150 to    |
|                                      |         | 400 cycles and the measured partition issuing reads and       |
|                                      |         | writes at random intervals, a third of them just behind a     |
|                                      |         | latency-class hit of their bank, each condition of the bound  |
|                                      |         | decided from port events and at least half the misses         |
|                                      |         | qualifying                                                    |
+--------------------------------------+---------+---------------------------------------------------------------+

There is one clock and one reset, so the reset tests reset the whole block
together with every model. ``top_reset_traffic`` asserts reset with
transfers in flight on every port, and ``top_reset_first_access`` presents
an AR, an AW with its W beat and an APB access in the first cycle after
reset.

5 Cover Points
==============

The cover points below are collected in Verilator and must all be hit by
the test suite.

+----------------------------------------------------------------------------------+----------------------+
| Cover point                                                                      | Where                |
+==================================================================================+======================+
| every row of the lookup outcome table, for reads and writes, in and outside the  | bank                 |
| mask                                                                             |                      |
+----------------------------------------------------------------------------------+----------------------+
| every line source, including a new MSHR waiting on a non-installing one          | bank, miss           |
+----------------------------------------------------------------------------------+----------------------+
| each step of the line match order taken while a later one also holds the line    | bank, miss           |
+----------------------------------------------------------------------------------+----------------------+
| write merged as a target into a live and into a non-installing MSHR, targets     | bank, miss           |
| full with reads and writes mixed, a write target of a failed memory read         |                      |
+----------------------------------------------------------------------------------+----------------------+
| supersede of a pending way, of a way superseded before, of an MSHR with waiters  | bank                 |
+----------------------------------------------------------------------------------+----------------------+
| victim copy of a clean and of a dirty victim                                     | bank, miss           |
+----------------------------------------------------------------------------------+----------------------+
| every row of the released data movement table                                    | bank, miss           |
+----------------------------------------------------------------------------------+----------------------+
| every fill case, fill waiting for a WBB entry                                    | miss                 |
+----------------------------------------------------------------------------------+----------------------+
| two WBB entries of one line, newer held for the older's B                        | miss                 |
+----------------------------------------------------------------------------------+----------------------+
| B of a matched WBB entry in the cycle of the match, for a wait, a copy and a     | bank, miss           |
| memory read after write-back                                                     |                      |
+----------------------------------------------------------------------------------+----------------------+
| fill and walker op taken in the cycle of a same-set pick                         | admit, bank          |
+----------------------------------------------------------------------------------+----------------------+
| forced drain for each waiting operation, an entry withheld for its own           | memport, miss        |
| partition, an older entry of the line forced first, a bucket below -65,536 bytes |                      |
+----------------------------------------------------------------------------------+----------------------+
| excess issue with the minimum bucket stopped at zero                             | memport              |
+----------------------------------------------------------------------------------+----------------------+
| grant refused for each of its conditions, pool negative                          | admit                |
+----------------------------------------------------------------------------------+----------------------+
| retry woken by a free, by an early wake, by a quota write                        | admit                |
+----------------------------------------------------------------------------------+----------------------+
| same-set block at each pick spacing 0 to 4, for fills and walker ops             | admit, bank          |
+----------------------------------------------------------------------------------+----------------------+
| urgent lookup waiting at the bank input, a fill and a walker op yielding to it   | bank                 |
| and going first after yielding, walker priority slot lapsing                     |                      |
+----------------------------------------------------------------------------------+----------------------+
| in-order bypass on R and on B, response buffer full                              | ingress              |
+----------------------------------------------------------------------------------+----------------------+
| request table full, ``s_axi_part_full`` for the limit and for the reserve        | ingress              |
+----------------------------------------------------------------------------------+----------------------+
| each upstream protocol fault                                                     | ingress              |
+----------------------------------------------------------------------------------+----------------------+
| single and double-bit error on a read, a merge, a copy and a write-back, poison  | bank                 |
| cleared by a full write                                                          |                      |
+----------------------------------------------------------------------------------+----------------------+
| memory read error with a waiting partial write, memory write error               | miss, memport        |
+----------------------------------------------------------------------------------+----------------------+
| each maintenance operation on each scope, a set op waiting for the WBB           | ctrl                 |
+----------------------------------------------------------------------------------+----------------------+
| completion waiting on a marked record, a mark moved by supersede and by copy     | ctrl, miss           |
+----------------------------------------------------------------------------------+----------------------+
| sweep extended by a commit, sweep after maintenance, maintenance after a sweep   | ctrl                 |
| pass with a pass pending, commit during a sweep that asks for no pass            |                      |
+----------------------------------------------------------------------------------+----------------------+
| commit held by an op in flight and by an urgent lookup waiting at its start      | ctrl, bank           |
+----------------------------------------------------------------------------------+----------------------+
| waiting apply replaced by a newer run, shadow write while an apply is ready      | alloc, ctrl          |
+----------------------------------------------------------------------------------+----------------------+
| allocator infeasible, overlapping old masks, a way given to no one               | alloc                |
+----------------------------------------------------------------------------------+----------------------+
| monitor rebound mid-epoch, counter saturated, back-to-back forwarding            | umon                 |
+----------------------------------------------------------------------------------+----------------------+
| reset with traffic on every port, access in the first cycle after reset          | top                  |
+----------------------------------------------------------------------------------+----------------------+

6 Parameter Corners
===================

The top-level tests run at both ends of every parameter range in the builds
listed below.

+--------------+----------------------------------------------------+------------------------------------------+
| Build        | Parameters (others at default)                     | Tests                                    |
+==============+====================================================+==========================================+
| default      | none                                               | every top-level test                     |
+--------------+----------------------------------------------------+------------------------------------------+
| banks_1      | ``NUM_BANKS`` 1                                    | ``top_random``, ``top_isolation``,       |
|              |                                                    | ``top_monitor_curve_zipf_b1``            |
+--------------+----------------------------------------------------+------------------------------------------+
| banks_2      | ``NUM_BANKS`` 2                                    | ``top_random``, ``top_miss_stride``      |
+--------------+----------------------------------------------------+------------------------------------------+
| ways_8       | ``NUM_WAYS`` 8                                     | ``top_random``, ``top_isolation``,       |
|              |                                                    | ``top_alloc_auto``                       |
+--------------+----------------------------------------------------+------------------------------------------+
| parts_8      | ``NUM_PARTITIONS`` 8                               | ``top_random``, ``top_share_*_mixed``,   |
|              |                                                    | ``top_alloc_auto``                       |
+--------------+----------------------------------------------------+------------------------------------------+
| sampled_16   | ``SAMPLED_SETS`` 16                                | ``top_random``, ``top_monitor_curve_*``  |
|              |                                                    | ``_s16``                                 |
+--------------+----------------------------------------------------+------------------------------------------+
| sampled_64   | ``SAMPLED_SETS`` 64                                | ``top_random``, ``top_monitor_curve_*``  |
|              |                                                    | ``_s64``                                 |
+--------------+----------------------------------------------------+------------------------------------------+
| layout       | ``SETS_PER_BANK`` 64, ``SAMPLED_SETS`` 16          | ``top_random``, ``top_smoke``            |
+--------------+----------------------------------------------------+------------------------------------------+
| wbb_4        | ``WBB_ENTRIES`` 4                                  | ``top_random``, ``top_walk_dirty_set``   |
+--------------+----------------------------------------------------+------------------------------------------+
| small        | ``NUM_BANKS`` 1, ``NUM_WAYS`` 8,                   | ``top_random``, ``top_maint_ops``        |
|              | ``NUM_PARTITIONS`` 8, ``SAMPLED_SETS`` 16,         |                                          |
|              | ``SETS_PER_BANK`` 64                               |                                          |
+--------------+----------------------------------------------------+------------------------------------------+

7 Targets
=========

The performance targets of the specification are measured by tests of
``make test``, as listed below. A missed target fails its test and is
entered in the known-issues list. A target is never rewritten from a
result.

+--------------------+------------------------+----------------------------------------------+------------------------+
| Target             | Test                   | Measurement                                  | Pass                   |
+====================+========================+==============================================+========================+
| unloaded read hit  | ``top_hit_latency``    | cycles from the AR handshake to the first R  | every sample 10 or     |
|                    |                        | beat of the same request, one request        | less                   |
|                    |                        | outstanding, line resident, RREADY high,     |                        |
|                    |                        | 1,000 samples over all banks                 |                        |
+--------------------+------------------------+----------------------------------------------+------------------------+
| latency-class hit, | ``top_latency_class``  | the same latency for a latency-class         | 99th percentile 16 or  |
| 99th percentile    |                        | partition whose lines are resident, while    | less                   |
|                    |                        | other partitions stream misses and hits into |                        |
|                    |                        | every bank, at least 10,000 samples, each    |                        |
|                    |                        | read with no older read of its ID            |                        |
|                    |                        | outstanding                                  |                        |
+--------------------+------------------------+----------------------------------------------+------------------------+
| hit throughput     | ``top_hit_throughput`` | R beats per cycle over 20,000 cycles after   | 0.9 or more            |
|                    |                        | warm-up, reads of resident lines spread over |                        |
|                    |                        | the banks, 64 IDs, RREADY high               |                        |
+--------------------+------------------------+----------------------------------------------+------------------------+
| memory port busy   | ``top_miss_stride``    | R plus W data beats per cycle over 20,000    | 0.85 or more in every  |
|                    |                        | cycles after warm-up, DDR latency fixed at   | run                    |
|                    |                        | 128 cycles without backpressure, clean and   |                        |
|                    |                        | dirty victims                                |                        |
+--------------------+------------------------+----------------------------------------------+------------------------+
| bandwidth share    | ``top_share_*``        | bytes of each partition's AR and AW lines on | within 5% of the       |
|                    |                        | the memory port per 8,192-cycle window,      | expected bytes,        |
|                    |                        | every partition backlogged, DDR model        | relative, in every     |
|                    |                        | accepting a line every 2, 3 or 5 cycles,     | window, and none above |
|                    |                        | after one warm-up window of 8,192 cycles.    | its maximum            |
|                    |                        | The expected bytes follow the specification's|                        |
|                    |                        | expected-share rule from the window's total. |                        |
|                    |                        | The worst window is printed as ``share worst |                        |
|                    |                        | window``                                     |                        |
+--------------------+------------------------+----------------------------------------------+------------------------+
| monitor accuracy   | monitor curve tests    | scaled miss curve from the snapshot          | within 10% at every    |
|                    |                        | registers against the model's full-cache LRU | way count where the    |
|                    |                        | misses of the bound partition over the same  | model has 1,000 misses |
|                    |                        | epoch, traffic spread evenly over the global | or more, and the       |
|                    |                        | sets (every set holds the same loop lines,   | snapshot equal to the  |
|                    |                        | Zipf ranks or stream lines), and unevenly in | sampled-set stacks     |
|                    |                        | ``top_monitor_curve_uneven``                 |                        |
+--------------------+------------------------+----------------------------------------------+------------------------+
| reserved minimum   | ``top_min_entry``, the | cycles from the AR handshake, or the later   | every sample 16 or     |
|                    | stress variant of      | of the AW and W handshakes, to the MSHR      | less, and at least     |
|                    | DR-24, the loaded      | allocation of a miss that meets the          | half the misses of     |
|                    | variant and            | conditions of the specification's            | ``top_min_entry_bound``|
|                    | ``top_min_entry_bound``| reserved-minimum bound                       | qualifying             |
+--------------------+------------------------+----------------------------------------------+------------------------+

8 Coverage
==========

``make coverage`` runs a selection of the test suite in Verilator and
measures the line and branch coverage of the RTL and the cover points of
section 5. One model is built for each file list, top and parameter set
that the selected tests use, with assertions on and the cover modules of
``dv/coverage/`` bound in. The model with the most tests is built first,
and every test runs with its own seed and arguments from a random initial
state as soon as its model is built. The coverage files of all runs are
merged, an annotated copy of the sources is written beside them, and the
figures are taken over ``rtl/`` only. A failed build or test still leaves
the figures of the other runs, and fails the run.

``make coverage`` is part of CI, and its runs are test runs. A selected test
is judged exactly as in ``make test``, and ``make ci`` leaves the selection
out of the simulator's run, so every selected test runs once, in Verilator.
The simulator cannot share one build among runs that start from their own
random two-state state, so each of its runs compiles the design again. A
Verilator model is built once per file list, top and parameter set and
serves every selected test of that set.

A line counts as covered when every coverage point that spans it was hit.
Each arm of an ``if``, a ``case`` and a conditional operator counts as one
branch. Verilator places line points in procedural blocks only, so a
continuous assignment is measured through the branches of its conditional
operators. Code that a parameter set does not elaborate has no coverage point
in that build, so the small build is run as well as the default one.

The run passes only when all of the conditions below hold.

+--------------------+-----------------------------------------------------------+
| Condition          | Required                                                  |
+====================+===========================================================+
| lines              | 90% or more of the lines of ``rtl/`` covered              |
+--------------------+-----------------------------------------------------------+
| branches           | 90% or more of the branches of ``rtl/`` covered           |
+--------------------+-----------------------------------------------------------+
| cover points       | every row of section 5 has its cover properties, and      |
|                    | every one of them is hit                                  |
+--------------------+-----------------------------------------------------------+
| tests              | every selected test passes or is in the known-issues list |
+--------------------+-----------------------------------------------------------+
| builds and files   | every model builds, every run writes its coverage file,   |
|                    | and every RTL file is compiled by some model              |
+--------------------+-----------------------------------------------------------+
| exclusions         | every entry has a reason, and every RTL entry still       |
|                    | matches a line                                            |
+--------------------+-----------------------------------------------------------+

Verilator inlines every task into its caller, so the top testbench, whose
tests are all called from one ``initial`` block, once verilated into a
single C++ function of about 1.5 million lines. Every task and function
of the top testbench is therefore marked ``no_inline_task`` and becomes a
function of its own. These tasks use the testbench's own variables, which
Verilator reports as impure, and ``dv/coverage/coverage.vlt`` waives that
report for the top testbench alone. The top-level tests passing in the
coverage run show that the model behaves as the simulator does. The
simulator ignores the marks.

What remains large is the flattened RTL with its coverage counters, about
1.7 million lines of C++ for the default top. About 1.0 million lines are
the clocked logic and 0.5 million the settle code run once at start. The
build settings below keep that compile parallel and short.

+-------------------------------+---------------------------------------------------+
| Setting                       | Effect                                            |
+===============================+===================================================+
| ``--output-split 5000``,      | C++ files and functions small enough to compile   |
| ``--output-split-cfuncs 1000``| in parallel                                       |
+-------------------------------+---------------------------------------------------+
| ``--output-groups 24``        | 24 compile units of each kind, so that no unit    |
|                               | holds a third of the model                        |
+-------------------------------+---------------------------------------------------+
| ``OPT_FAST=-O1``              | clocked logic compiled with light optimization    |
+-------------------------------+---------------------------------------------------+
| ``OPT_SLOW=-O0``              | code run once at start compiled unoptimized       |
+-------------------------------+---------------------------------------------------+
| ``--builds``, ``--build-jobs``| models built at once (2) and compile jobs of each |
|                               | (half of ``JOBS``, which is ``nproc`` by default) |
+-------------------------------+---------------------------------------------------+

8.1 Test Selection
------------------

The tests of the run are listed in ``dv/coverage/tests.txt``. The
selection is meant to keep the run within about 12 minutes on eight cores,
so that CI stays near half an hour. Every parameter set of the top
testbench is a model of its own and its largest cost, so the top-level
tests are taken from the default build, with the small build added for the
code that only one bank and eight partitions elaborate. Tests that measure
a target run long and reach little that the functional tests miss, so only
one miss stream is kept. The next table gives the selection.

+----------------------+------------------------------------------+-----------------------------------------------+
| Unit                 | Tests                                    | Reason                                        |
+======================+==========================================+===============================================+
| shared RTL           | ``common_*``                             | every shared module, short runs               |
+----------------------+------------------------------------------+-----------------------------------------------+
| ingress              | default-build tests and ``*_b1_p8_e8``   | both ends of the bank, partition and table    |
|                      |                                          | ranges                                        |
+----------------------+------------------------------------------+-----------------------------------------------+
| admission            | ``*_b4_p64_e128`` and ``*_b1_p8_e8``     | both ends of the same ranges                  |
+----------------------+------------------------------------------+-----------------------------------------------+
| memory port          | ``*_b4_p64`` and ``*_b1_p8``             | both ends of the bank and partition ranges    |
+----------------------+------------------------------------------+-----------------------------------------------+
| control unit         | ``ctrl_regs``, ``ctrl_regs_slow_drain``, | register map, commit drain and the smallest   |
|                      | ``ctrl_regs_storm``, ``ctrl_regs_min``   | build                                         |
+----------------------+------------------------------------------+-----------------------------------------------+
| utility monitors     | ``*_default``, ``umon_occupancy_b4`` and | default and formal builds                     |
|                      | ``*_formal``                             |                                               |
+----------------------+------------------------------------------+-----------------------------------------------+
| allocation engine    | ``*_w16_p64`` and ``*_w8_p8``            | counter and layout corners that the top-level |
|                      |                                          | tests do not set up                           |
+----------------------+------------------------------------------+-----------------------------------------------+
| top level            | the functional tests of the default      | every unit in place, errors, resets,          |
|                      | build, ``top_miss_stride_64_dirty``,     | maintenance, allocation, the walker's yield   |
|                      | ``top_walk_yield`` and                   | and forced drains                             |
|                      | ``top_forced_waits``                     |                                               |
+----------------------+------------------------------------------+-----------------------------------------------+
| top level, small     | ``top_maint_ops_small``                  | the one-bank, 8-way, 8-partition build        |
+----------------------+------------------------------------------+-----------------------------------------------+

8.2 Exclusions
--------------

Exclusions are listed in ``dv/coverage/exclusions.txt``, each with its
reason. The testbench, checkers, models and cover modules under ``dv/`` are
excluded because they are not part of the design, and their line coverage
is turned off in the coverage builds. The two RAM tilings over the SRAM
macros (``hw_ram_1p_macro`` and ``hw_ram_1r1w_macro``) are read only by
synthesis and are excluded whole. One RTL line is excluded as unreachable,
the default arm of the maintenance job state machine in ``hw_l2_ctrl_maint``,
whose register is reset and only ever takes its five named states. A line
exclusion quotes the text of its line, so it fails the run once that line
moves or changes.

8.3 Cover Points
----------------

Each row of section 5 is mapped in ``dv/coverage/cover_points.txt`` to
the cover properties that hit it, split where a row names several cases.
Properties that no checker holds sit in the cover modules of
``dv/coverage/``, which only the coverage builds compile and which bind to
the unit that owns each event. A row without a property fails the run.

Two rows are observed through a nearby event, as the table below gives.

+--------------------------------+----------------------------------------------------------+
| Row                            | Observed as                                              |
+================================+==========================================================+
| supersede of an MSHR with      | supersede of an MSHR whose target list is full, the      |
| waiters                        | state in which further lookups of its line wait on it.   |
|                                | The waits themselves are held in admission, which does   |
|                                | not see the supersede.                                   |
+--------------------------------+----------------------------------------------------------+
| a bucket below -65,536 bytes   | a charge cut at the bucket's bottom. The specification's |
|                                | buckets stop at minus one burst depth (section 8.2), so  |
|                                | no bucket goes below -65,536 bytes.                      |
+--------------------------------+----------------------------------------------------------+

8.4 Status
----------

At this revision ``make coverage`` is part of ``make ci``. It was run once,
whole, on the shared machine at ``JOBS=3`` while other work kept its load
average between 25 and 45 on eight cores. It took 1,227 s for 134
tests on 18 models and used 2,848 s of processor time. The default
top model took 651 s to build (690 s of processor time) and the
small top model 264 s. The line and
branch figures are above the target. The run fails on the cover points
that no selected test reaches and on ``admit_quota_b4_p64_e128``, which
failed in Verilator in this run and has since been listed as a known
failure.

The next table gives the figures by unit, with the exclusions of
section 8.2. ``hw_l2_top`` holds no procedural code and has no line point.

+----------------------+----------------------+----------------------+
| Files                | Lines                | Branches             |
+======================+======================+======================+
| ``rtl/admit``        | 412 of 412           | 140 of 140           |
+----------------------+----------------------+----------------------+
| ``rtl/alloc``        | 255 of 255           | 88 of 88             |
+----------------------+----------------------+----------------------+
| ``rtl/bank``         | 682 of 692           | 177 of 180           |
+----------------------+----------------------+----------------------+
| ``rtl/common``       | 73 of 73             | 32 of 32             |
+----------------------+----------------------+----------------------+
| ``rtl/ctrl``         | 518 of 521           | 149 of 150           |
+----------------------+----------------------+----------------------+
| ``rtl/ingress``      | 268 of 268           | 146 of 146           |
+----------------------+----------------------+----------------------+
| ``rtl/memport``      | 337 of 337           | 110 of 110           |
+----------------------+----------------------+----------------------+
| ``rtl/miss``         | 870 of 876           | 360 of 364           |
+----------------------+----------------------+----------------------+
| ``rtl/umon``         | 227 of 227           | 86 of 86             |
+----------------------+----------------------+----------------------+
| total                | 3,642 of 3,661       | 1,288 of 1,296       |
|                      | (99.5%)              | (99.4%)              |
+----------------------+----------------------+----------------------+

The nine tests that failed in Verilator alone at the previous revision are
listed below with their cause and their state now.

+------------------------------------------+-------------------------------------------------+
| Tests                                    | Cause and state                                 |
+==========================================+=================================================+
| ``top_wbb_victim_read``,                 | Verilator ignores the ``disable iff`` of a      |
| ``top_write_bounce``,                    | property that joins two implications with       |
| ``top_fetch_error_chain``                | ``and`` when both antecedents hold, which a     |
|                                          | random start state gave under reset. A small    |
|                                          | example fires in Verilator and not in the       |
|                                          | simulator. The ingress checker now states each  |
|                                          | channel in a property of its own. All three     |
|                                          | pass in Verilator.                              |
+------------------------------------------+-------------------------------------------------+
| ``alloc_infeasible_w8_p8``,              | the stimulus drew fewer infeasible runs and     |
| ``alloc_reset_w8_p8``                    | in-run resets than the test's minimum in        |
|                                          | Verilator's random stream. The testbench keeps  |
|                                          | the owed resets for runs and runs past its      |
|                                          | epoch count until the counts are met. Both pass |
|                                          | in Verilator and in the simulator.              |
+------------------------------------------+-------------------------------------------------+
| ``admit_random_*``, ``admit_order_*``    | run before the admission changes landed. Both   |
| (both builds)                            | random tests and ``admit_order_b1_p8_e8`` pass  |
|                                          | now. ``admit_order_b4_p64_e128`` fails at seed  |
|                                          | 51: a younger entry of a partition is presented |
|                                          | while an older one has waited 10 cycles, and    |
|                                          | ``admit_quota_b4_p64_e128`` fails at seed 21: a |
|                                          | non-urgent entry is presented while an urgent   |
|                                          | one has waited the full slack. Both pass in the |
|                                          | simulator, are listed as known failures, and    |
|                                          | their cause is not found.                       |
+------------------------------------------+-------------------------------------------------+

Of the 42 cover point rows, 34 are hit. The next table gives the rows that
are not, with the cover properties missed.

+--------------------------------+----------------------------------------------------------+
| Row                            | Cover properties missed                                  |
+================================+==========================================================+
| lookup outcomes                | ``cov_wait_read_out``, ``cov_wait_write_out``            |
+--------------------------------+----------------------------------------------------------+
| write merge                    | ``cov_write_merge_noinstall``                            |
+--------------------------------+----------------------------------------------------------+
| released data movement         | ``cov_released_read_noinstall``, ``_nowhere``,           |
|                                | ``_victim``, ``_wbb_partial``,                           |
|                                | ``cov_released_write_noinstall``, ``_victim``            |
+--------------------------------+----------------------------------------------------------+
| forced drain                   | ``cov_force_data_wait``, ``cov_force_older_first``,      |
|                                | ``cov_force_withheld_own``                               |
+--------------------------------+----------------------------------------------------------+
| response buffer full           | ``cov_response_buffer_full``                             |
+--------------------------------+----------------------------------------------------------+
| ECC on a merge, copy and       | ``cov_ecc_merge_single``, ``cov_ecc_copy_single``,       |
| write-back                     | ``cov_ecc_copy_double``, ``cov_ecc_write_back_single``,  |
|                                | ``cov_ecc_write_back_double``                            |
+--------------------------------+----------------------------------------------------------+
| poison cleared                 | ``cov_ecc_poison_full_write``                            |
+--------------------------------+----------------------------------------------------------+
| commit held                    | ``cov_commit_held_urgent``                               |
+--------------------------------+----------------------------------------------------------+

The lines missed are the released data movement arms of
``hw_l2_bank_decide``, the exempt lookup of a commit hold in
``hw_l2_bank_input``, the carry into the upper half of a control unit
counter, a victim marked dirty by a released write in ``hw_l2_miss_mshr``,
and the drain and forced-wait paths of ``hw_l2_miss_wbb``. No exclusion
was added for them, because each is reachable.

9 Mutants
=========

The mutant campaign applies 30 one-line faults to the RTL, half of them in
control logic. A script draws the lines once with ``shuf`` over the files of
each unit and picks each line's fault from a fixed list of operators
(comparison, logic and arithmetic operator swaps, dropped inversions,
flipped constants). The table of faults holds the unit, file, line, old
text, new text and the tests that must catch the fault, and it is committed
before any run. A row leaves the table only when it does not build or its
line is gone, and later draws only add rows. Each fault is applied to a
copy of the RTL and run against its test. A surviving fault gets a new test
or is proved equivalent with eqy or mcy, and at most two are waived, each
with its reason. The shares of the units are listed below. A unit's share
joins CI in the landing where its own tests first pass.

The maintenance walker (``hw_l2_ctrl_walk``), the maintenance unit with its
sweeper (``hw_l2_ctrl_maint``) and the regulator (``hw_l2_memport_regulator``)
were written after the control and memory port shares were drawn. A later
draw over these three files added two faults each, one in control logic and
one in data, as the last column of the table shows.

+------------+----------+--------------------------------------+----------------------+
| Unit       | Faults   | Joins CI with                        | Added over new files |
+============+==========+======================================+======================+
| ingress    | 5        | ingress testbench                    |                      |
+------------+----------+--------------------------------------+----------------------+
| memport    | 5        | memport testbench                    | 2 (regulator)        |
+------------+----------+--------------------------------------+----------------------+
| admit      | 4        | admission at the top level           |                      |
+------------+----------+--------------------------------------+----------------------+
| bank       | 5        | bank at the top level                |                      |
+------------+----------+--------------------------------------+----------------------+
| miss       | 5        | miss handling at the top level       |                      |
+------------+----------+--------------------------------------+----------------------+
| umon       | 3        | monitors at the top level            |                      |
+------------+----------+--------------------------------------+----------------------+
| alloc      | 2        | allocator at the top level           |                      |
+------------+----------+--------------------------------------+----------------------+
| ctrl       | 7        | control at the top level             | 4 (walker,           |
|            |          |                                      | maintenance)         |
+------------+----------+--------------------------------------+----------------------+
| total      | 36       |                                      | 6                    |
+------------+----------+--------------------------------------+----------------------+

``make mutants`` runs the faults in parallel, one job each. A fault's tests
run one at a time in the order of its row, and the first test that fails
kills the fault, so each row lists the test that catches its fault first.
A test in the known-issues list is not run against a fault, because its
failure shows nothing. A build error or a wall-clock time-out is no kill,
and the testbench's cycle watchdog is one. A fault proved equivalent is
checked again by eqy in every run. The proof takes the whole module as one
partition and runs at the parameter builds named in
``dv/mutants_proved.txt``. With a partition for every output bit, the
64-partition regulator splits into 20,244 partitions of two to three
seconds each.

10 Formal Properties
====================

SymbiYosys proves the properties below on the formal build (1 bank, 4 ways,
4 sets, 4 partitions, 4 MSHRs, 8 request entries). Each property is a
clocked assertion of one expression and is also written as concurrent SVA
that runs in simulation. A proof is either complete (induction or PDR) or
bounded, and a bounded proof states its depth in cycles from reset. An
undecided proof is a failure. ``make formal`` runs every proof and its
cover task in parallel. It is part of CI, and it fails when any proof or
cover task fails or runs past its limit of 540 seconds. The properties and
their results are listed below.

+------------------------+--------------+------------------------------------------------------+----------+------------------+
| Property               | Unit         | Statement                                            | Depth    | Status           |
+========================+==============+======================================================+==========+==================+
| placement              | bank         | a tag write that installs a line with owner p writes | 16       | bounded pass     |
|                        |              | a way of p's live mask                               |          |                  |
+------------------------+--------------+------------------------------------------------------+----------+------------------+
| quota                  | admit        | a grant never takes held plus granted above the      | complete | proved (PDR)     |
|                        |              | maximum, and needs an MSHR free after all grants.    |          |                  |
|                        |              | Held, granted and their total equal the counts of    |          |                  |
|                        |              | the port events, and the urgent class follows them   |          |                  |
+------------------------+--------------+------------------------------------------------------+----------+------------------+
| reserved grant         | admit        | a partition below its minimum and its maximum has a  | complete | proved (PDR)     |
|                        |              | grant in every cycle without a take or free while    |          |                  |
|                        |              | the pool is not negative                             |          |                  |
+------------------------+--------------+------------------------------------------------------+----------+------------------+
| pool                   | admit        | the pool equals ``MSHRS_PER_BANK`` less the sum of   | 9        | bounded pass     |
|                        |              | max(held plus granted, minimum), and a grant above   |          |                  |
|                        |              | the minimum needs a positive pool and port room      |          |                  |
+------------------------+--------------+------------------------------------------------------+----------+------------------+
| occupancy              | bank, umon   | every occupancy counter equals the valid ways it     | 18       | bounded pass     |
|                        |              | owns, one cycle behind the tag writes                |          |                  |
+------------------------+--------------+------------------------------------------------------+----------+------------------+
| ID order               | ingress      | R and B of one ID leave in acceptance order          | 11       | bounded pass     |
+------------------------+--------------+------------------------------------------------------+----------+------------------+
| no loss or duplicate   | ingress      | every accepted request gets exactly one last         | 11       | bounded pass,    |
|                        |              | response beat, and no response is sent for a free    |          | safety part only |
|                        |              | entry                                                |          |                  |
+------------------------+--------------+------------------------------------------------------+----------+------------------+
| request table          | ingress      | with a sender that obeys ``s_axi_part_full``, no     | complete | proved (PDR) at  |
|                        |              | partition holds more than its limit and a            |          | the flags, and   |
|                        |              | non-latency-class partition never takes the reserve  | 10       | bounded pass for |
|                        |              |                                                      |          | the whole unit   |
+------------------------+--------------+------------------------------------------------------+----------+------------------+
| same-set window        | bank         | no op is taken at the bank input while an op of its  | 16       | bounded pass     |
|                        |              | set is in the window                                 |          |                  |
+------------------------+--------------+------------------------------------------------------+----------+------------------+
| progress               | admit, bank  | a miss within its reserved minimum enters an MSHR    |          | not proved       |
|                        |              | within 16 cycles under the specification's           |          |                  |
|                        |              | conditions                                           |          |                  |
+------------------------+--------------+------------------------------------------------------+----------+------------------+
| disjoint masks         | alloc        | the mask layout gives disjoint masks from any old    | complete | proved (PDR)     |
|                        |              | masks                                                |          |                  |
+------------------------+--------------+------------------------------------------------------+----------+------------------+

Each harness in ``dv/formal/`` leaves every input of the unit free except
for the legal-input rules listed below, and holds reset in the first cycle.
Each also has a cover task that must reach the property's trigger, so a
proof cannot pass on an unreachable condition. The harnesses, their rules
and the concurrent assertions that state the same properties in simulation
are listed below.

+------------------------+-----------------------+---------------------------------------------+----------------------------------------------+
| Property               | Harness               | Legal inputs assumed                        | Concurrent assertion                         |
+========================+=======================+=============================================+==============================================+
| placement              | ``fv_bank_place``     | masks change only in the cycle after a      | ``a_install_in_mask`` (bank checker)         |
|                        |                       | drained commit hold                         |                                              |
+------------------------+-----------------------+---------------------------------------------+----------------------------------------------+
| quota, reserved grant, | ``fv_admit_quota``    | see below                                   | ``a_grant_slot``, ``a_grant_max``,           |
| pool                   |                       |                                             | ``a_grant_pool``, ``a_pool_definition``,     |
|                        |                       |                                             | ``a_urgent_class``, ``a_reserved_grant``     |
|                        |                       |                                             | (miss-slot checker)                          |
+------------------------+-----------------------+---------------------------------------------+----------------------------------------------+
| occupancy              | ``fv_occupancy``      | none beyond reset. The counters are         | ``a_occ_event_exact``, ``a_occ_event_quiet`` |
|                        |                       | compared once the init walk has cleared     | (bank checker)                               |
|                        |                       | every set                                   |                                              |
+------------------------+-----------------------+---------------------------------------------+----------------------------------------------+
| ID order, no loss or   | ``fv_ingress_order``  | requests of the watched ID pass the         | ``a_r_send_in_order``, ``a_b_send_in_order``,|
| duplicate              |                       | protocol checks, and a bank answers only a  | ``a_r_channel_match`` (ingress checker)      |
|                        |                       | presented entry, a write after its data     |                                              |
+------------------------+-----------------------+---------------------------------------------+----------------------------------------------+
| request table, flags   | ``fv_ingress_table``  | see below                                   | ``a_part_limit``, ``a_reserve_kept``         |
|                        |                       |                                             | (ingress checker)                            |
+------------------------+-----------------------+---------------------------------------------+                                              |
| request table, unit    | ``fv_ingress_limits`` | as for the flags, with the partition field  |                                              |
|                        |                       | equal to the low six ID bits, a bank that   |                                              |
|                        |                       | answers only presented entries, and write   |                                              |
|                        |                       | and read data held at zero                  |                                              |
+------------------------+-----------------------+---------------------------------------------+----------------------------------------------+
| same-set window        | ``fv_bank_window``    | admission sends lookup and move codes only, | ``a_window``, ``a_one_take`` (bank checker)  |
|                        |                       | one walker op is out at a time, and a       |                                              |
|                        |                       | commit hold stays up until drained          |                                              |
+------------------------+-----------------------+---------------------------------------------+----------------------------------------------+
| disjoint masks         | ``fv_alloc_masks``    | none                                        | ``a_result_disjoint`` (allocator checker)    |
+------------------------+-----------------------+---------------------------------------------+----------------------------------------------+

The ingress harness watches one free ID and numbers its requests in
acceptance order. The bank model returns that number in the read data, and
it answers the write whose number equals a second free value with SLVERR
and every other watched write with OKAY. Watched reads are answered with
OKAY. A response of the watched ID out of order, twice or without an
outstanding request then fails an assertion for some choice of the two free
values. That a response is eventually sent is a liveness rule and is not
proved. Requests of the watched ID that fail the protocol checks are
excluded, and their order is checked in simulation only.

The miss-slot harness is bound to ``hw_l2_admit_quota`` and uses only its
ports, so it can be rerun on any version of admission that keeps them. It
counts held and granted slots from the port events and assumes these rules
of the surrounding admission logic:

* an op is taken with a grant only for a partition whose ``grant_now`` bit
  was set in the cycle before, since admission registers that bit with the
  op it presents;
* an outcome (``out_grant``) arrives only for a partition with an
  outstanding grant, ``out_alloc`` only with ``out_grant``, and a free only
  for a partition that holds a slot;
* ``min_applied`` is the register of applied minima, changed only through
  ``min_change_valid`` for one partition per cycle, with every minimum at
  most ``MSHRS_PER_BANK`` and their sum at most ``MSHRS_PER_BANK``;
* no event arrives in the first cycle after reset.

``cfg_mshr_max``, ``cfg_latency_class`` and ``port_waiting`` stay free and
may change in any cycle. The grant rules are therefore checked against the
values of the cycle in which the grant was decided. The harness runs as
three tasks. PDR proves the quota row completely. It took three minutes in
one run and 524 seconds, close to the limit, in another on a machine loaded
about nine times over its cores. The reserved grant row is proved by PDR in
a separate task that assumes the proved quota properties. PDR had not
decided the pool definition after nine minutes, so the pool row is a
bounded task that assumes the same properties. Its depth is 9, because
depth 10 took 163 seconds in one run and ran past the limit in another on
the loaded machine.

The request table is proved at two levels. ``fv_ingress_table`` drives
``hw_l2_ingress_quota`` (the counts and ``s_axi_part_full`` flags) from a
model of the coherence unit and the table. Limits of 3 to
``REQ_ENTRIES``, a reserve of at most ``REQ_ENTRIES`` - 3 and the latency
classes are set in reset and then held. One request can stand on each of
AR and AW, a new one is presented only while its flag is clear, and it
stays until accepted. The table accepts at most one request per cycle into
a free entry, AR and AW in turn when both are valid. Releases name a
partition that holds an entry, and requests with a partition at or above
``NUM_PARTITIONS`` hold entries without a partition count.
``fv_ingress_limits`` checks the same properties on the whole of ingress
with the same sender rules, to a depth of 10. At that depth its cover
task reaches a partition one entry below its limit and an acceptance that
leaves one entry above the reserve. The flag proof also passes with a margin of one entry instead of
two, and with the margin of two a compliant sender stays one entry below
every limit and one entry above the reserve (both proved with the same
harness), so the specified margin is one entry larger than the rules need.

PDR was run on the ingress order and placement harnesses and had not
decided after three to five minutes, so these properties, the window and
the occupancy are proved to a bound. Each harness was also run on a copy of
the RTL with one planted fault, and each proof failed with a
counterexample. The faults are listed below.

+------------------------+--------------------------------------------------------------+------------------------------------+
| Harness                | Planted fault                                                | Failing assertion, step            |
+========================+==============================================================+====================================+
| ``fv_ingress_order``   | a response bypasses the buffer without being the oldest of   | counterexample, not recorded here  |
|                        | its ID                                                       |                                    |
+------------------------+--------------------------------------------------------------+------------------------------------+
| ``fv_bank_place``      | a fill is installed without the mask check                   | counterexample, not recorded here  |
+------------------------+--------------------------------------------------------------+------------------------------------+
| ``fv_bank_window``     | a fill is taken without the window check                     | counterexample, not recorded here  |
+------------------------+--------------------------------------------------------------+------------------------------------+
| ``fv_alloc_masks``     | the mask layout forgets the ways taken earlier               | counterexample, not recorded here  |
+------------------------+--------------------------------------------------------------+------------------------------------+
| ``fv_admit_quota``     | ``grant_now`` compares the used count with ``<=`` against    | ``a_grant_max``, step 3            |
| (quota)                | the maximum                                                  |                                    |
+------------------------+--------------------------------------------------------------+------------------------------------+
| ``fv_admit_quota``     | a free shrinks the pool when the used count equals the       | ``a_pool``, step 6                 |
| (pool)                 | minimum (``>=`` for ``>``)                                   |                                    |
+------------------------+--------------------------------------------------------------+------------------------------------+
| ``fv_admit_quota``     | ``grant_now`` sees a partition below its minimum only when   | ``a_reserved_grant``, step 7       |
| (reserved grant)       | its used count plus one is below it                          |                                    |
+------------------------+--------------------------------------------------------------+------------------------------------+
| ``fv_ingress_table``   | the flag margin is 0 instead of 2                            | ``a_reserve``, step 7              |
+------------------------+--------------------------------------------------------------+------------------------------------+
| ``fv_ingress_limits``  | the flag margin is 0 instead of 2                            | ``a_reserve``, step 5              |
+------------------------+--------------------------------------------------------------+------------------------------------+
| ``fv_occupancy``       | the counter never subtracts a line that a tag write removes  | ``a_occupancy``, step 17           |
+------------------------+--------------------------------------------------------------+------------------------------------+

The reserved-minimum bound (progress) has no harness at this revision. The
reserved grant row proves its admission step, that a partition below its
minimum is not refused a grant while the pool is not negative, in every
cycle without a take or free. The bound
itself needs admission and the bank together with the fills and walker ops
of section 7.4 of the specification, and it is checked in simulation only
by the admission tests, which measure it.

The concurrent assertions run in every test whose testbench binds the
checker: the miss-slot checker in the admission tests (``admit_*``) and the
top-level tests, the ingress checker in the ingress tests (``ingress_*``)
and the top-level tests, and the bank checker in the top-level tests.

11 Continuous Integration
=========================

From the first RTL on, CI runs ``make lint``, ``make test`` and
``make elab``, aiming at ten minutes. Once every unit runs at the top level
it adds ``make coverage``, ``make formal`` and ``make mutants``, aiming at
half an hour. ``make model`` runs the protocol models outside CI. A check
that cannot run fails. The results of each run, and what was not run, are
reported in the README.

``make ci`` runs two lanes side by side. One lane is ``make coverage``,
which starts first because the Verilator build of the default top is the
longest single step. The other runs ``make lint``, ``make elab``,
``make formal``, ``make test`` and ``make mutants`` in turn, and two of
them run at once when the coverage lane is done. Every target spreads its
work over ``JOBS`` processes (``nproc`` by default), every check runs to
its end, and any failure fails the target. In this run ``make test`` leaves
out the tests of the coverage selection, which run in Verilator instead.

Each test log ends with the wall-clock and processor seconds of its run,
and each coverage build log with those of its build, so the slowest steps
can be read from the logs of any run.

12 Status
=========

At this revision ``make test`` runs the unit tests of the shared RTL, the
testbenches of ingress, admission, the memory port (with its regulator),
the control unit, the utility monitors and the allocation engine, the
checker and reference model self-tests, and every top-level test of this
plan, including the target measurements. The mutant shares of every unit
run in ``make mutants``, and ``make formal`` runs the proofs of section 10.
Tests that fail are listed with their reason in ``dv/known_failures.txt``
and run without failing CI.

The tests of the regulator, the maintenance walker, the sweeper, the
allocator, monitor rebinding and the register header pass, and so do the
admission ordering test, the latency-class tail at four banks, the
reserved-minimum conditions under load (``top_min_entry_bound``) and the
forced waits of DR-22. Of the share tests, ``top_share_8p_rate2`` and
``top_share_8p_rate3_write`` miss the 5% figure and are listed with their
measured causes, as are the latency-class tail at two banks and the
monitor curve under uneven traffic (``top_monitor_curve_uneven``), whose
error is that of 1-in-128 set sampling.

``make coverage`` is part of ``make ci`` and fails: eight of the 42
cover-point rows are not hit (section 8.4). The formal
proofs of section 10 cover ordering, the quotas, the request table limits,
exact occupancy, the masks, placement and the window. Progress within the
reserved-minimum bound is checked in simulation only.
