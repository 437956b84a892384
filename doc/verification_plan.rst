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
two-state initial state. The first random test of the allocation engine
also runs with every register starting at X
(``alloc_random_w16_p64_xstart``), which its test list marks with ``-`` in
place of the module that gets the random start. A new test that fails stays in the suite and is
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
| admission                      | own testbench with models of ingress,    | ``admit_*``, built with admission  |
|                                | the banks and the miss units, and the    |                                    |
|                                | admission checker                        |                                    |
+--------------------------------+------------------------------------------+------------------------------------+
| bank, miss, ctrl               | top level only                           | ``top_*``, each with its unit      |
+--------------------------------+------------------------------------------+------------------------------------+

Every admission test checks the pick order of Specification section 7.1.
The admission checker asserts the exact urgent order with its stated
departures. The testbench adds three checks of its own: no bank input is
idle and no other op is presented while an urgent lookup has been eligible
for 4 cycles, an op of the weighted class is never presented while an older
request of its partition has been eligible for 4 cycles, and ``m_op_urgent``
is set only on lookups of urgent partitions and always on a lookup whose
partition has been urgent for four cycles. The 4 cycles cover the class and
grant flags, which admission reads one cycle behind the events. A report is
excused in the cycles of a departure that the checker marks, and the
weighted-class departures of section 7.1 are excused as follows: an op at
the input may stay while a write of another bank holds the write slot,
while it holds the set reservation or held it in the previous cycle, or
while, in the last two cycles, a woken retried request without a grant
stood in a group of 16 beside a ready request of its bank, a new pick while
an entry of the older request's group of 16 has been blocked by the window
or a set reservation in the last two cycles, and a pick beside lookups of a
partition that was urgent in the last three cycles. The request table
releases a set chain one cycle before the testbench does, so a block in the
first cycle that the testbench finds a request dispatchable counts for that
excuse as well. A request of the
weighted class whose set the bank has reserved for another partition is not
eligible while that reservation stands, which the testbench reads from the
admission checker.

The admission tests are listed below. Section 7.3 of the Highworth-L2
Specification gives no bound for a retried request that needs the pool, so
``admit_pool_retry_*`` applies a bound of its own of 64 competing
allocations, more than four times the 15 takes that one turn of the
round-robin can last. ``admit_window_lone_*`` keeps that limit on the
lookups of the streamed set and also checks the bound of the set
reservation in section 7.1, counted while the lone request is the oldest
of its partition in the bank.

+------------------------------+------------------------------------------+------------------------------------------+
| Test                         | Stimulus                                 | Checks                                   |
+==============================+==========================================+==========================================+
| ``admit_directed_*``         | unloaded reads, both chains with memory  | presentation two cycles after the        |
|                              | errors, retry and wake under a cap of    | request, chain order, grant rules, every |
|                              | one, a pool emptied by reserved minima,  | request answered                         |
|                              | quota rewrites while every MSHR is held  |                                          |
+------------------------------+------------------------------------------+------------------------------------------+
| ``admit_wrr_b4_p64_e128``    | four backlogged partitions at weights 1, | each share of the weighted takes within  |
|                              | 2, 3 and 6 in one bank                   | 15% of its weight                        |
+------------------------------+------------------------------------------+------------------------------------------+
| ``admit_random_*``           | random traffic with hits, merges, waits, | reference model, grant rules, pick       |
|                              | retries, memory errors, quota and class  | order, reserved-minimum bound            |
|                              | rewrites and resets in mid-traffic       |                                          |
+------------------------------+------------------------------------------+------------------------------------------+
| ``admit_quota_*``            | small caps, memory latency of 40 to 200  | as ``admit_random_*``                    |
|                              | cycles, frequent quota rewrites          |                                          |
+------------------------------+------------------------------------------+------------------------------------------+
| ``admit_stress_b4_p8_e128``  | stalls of every bank source, WBB waits   | as ``admit_random_*``                    |
|                              | and retries, commit holds                |                                          |
+------------------------------+------------------------------------------+------------------------------------------+
| ``admit_reset_*``            | eight resets in mid-traffic, a request   | outputs idle in reset, clean restart     |
|                              | in the first cycle after each            |                                          |
+------------------------------+------------------------------------------+------------------------------------------+
| ``admit_order_*``            | random traffic with reserved minima      | pick order of section 7.1                |
+------------------------------+------------------------------------------+------------------------------------------+
| ``admit_woken_oldest_*``     | partition at a maximum of 2, its oldest  | R takes the freed MSHR, is picked in     |
|                              | request R retried and woken, a younger   | F + 1 and allocates in F + 6 (section    |
|                              | miss Y of R's group of 16 entries        | 7.3), and Y can be picked in F + 1 in at |
|                              | reaching admission from F - 1 to F + 1   | least a quarter of the rounds            |
|                              | around the free in cycle F, Y's entry    |                                          |
|                              | below and above R's, 16 rounds           |                                          |
+------------------------------+------------------------------------------+------------------------------------------+
| ``admit_pool_retry_*``       | every minimum 0, partition q holding     | R enters an MSHR before q has had 64     |
|                              | all 16 MSHRs of a bank with a stream of  | more allocations in the bank             |
|                              | misses whose frees are eight cycles      |                                          |
|                              | apart, one retried miss R of partition p |                                          |
+------------------------------+------------------------------------------+------------------------------------------+
| ``admit_window_lone_*``      | partition q streams hits to set S,       | the lone hit is taken before q has had   |
|                              | partition q + 2 (``WEIGHT`` 8) to other  | 64 lookups of S taken and within the     |
|                              | sets, a lone hit of partition q + 1 to   | bound of section 7.1 in weighted ops of  |
|                              | S, four rounds, at four banks and 64     | other partitions                         |
|                              | partitions and at one bank and 8         |                                          |
|                              | partitions. The ``_busy`` forms also     |                                          |
|                              | keep four hits of q + 1 to its own set   |                                          |
|                              | S + 1 outstanding                        |                                          |
+------------------------------+------------------------------------------+------------------------------------------+
| ``admit_window_urgent_*``    | partition A keeps six hits of set SA     | R is taken within the bounds of the set  |
|                              | outstanding, H twelve hits of other sets | reservation of section 7.1, and the      |
|                              | and the latency-class partition L four   | streams of A and H keep being taken      |
|                              | hits of set SU, and a lone weighted read |                                          |
|                              | R of another partition to SU, at four    |                                          |
|                              | banks and 64 partitions and at one bank  |                                          |
|                              | and 8 partitions. The ``_alone`` forms   |                                          |
|                              | run L's stream only, and ``_gap`` spaces |                                          |
|                              | the rounds                               |                                          |
+------------------------------+------------------------------------------+------------------------------------------+
| ``admit_write_slot_*``       | bank 1 is held while an urgent write of  | the reads behind W are taken within 100  |
|                              | partition 6 waits at its input, and a    | cycles of their arrival, and W within    |
|                              | weighted write W of partition 7 and      | 100 cycles of the end of the hold, or of |
|                              | reads of partitions 7 and 4 arrive at    | its arrival in the ``_stream`` forms     |
|                              | bank 0, at four banks and 64 partitions  | (write slot claim of section 7.1)        |
|                              | and at two banks and 8 partitions. The   |                                          |
|                              | ``_stream`` forms let bank 1 take an op  |                                          |
|                              | in one cycle of three while partition 6  |                                          |
|                              | keeps urgent writes coming               |                                          |
+------------------------------+------------------------------------------+------------------------------------------+

The testbench does not follow the pool turn of Specification section 7.3.
A retried request that needs the pool is therefore not judged eligible
while the pool of its bank is below two and a retried request of another
partition waits there, so the order checks skip such a request. The turn
is checked by the admission checker instead: a retried entry is passed
over by fewer than ``REQ_ENTRIES`` turns (``a_turn_bound``), and a pool
grant leaves the last slot to the partition that keeps the turn
(``a_turn_hold`` in the miss-slot checker). ``admit_pool_turn_*`` streams
misses of one partition into every MSHR of bank 0 with a fixed memory
latency and requires a retried miss of another partition to enter an MSHR
within 32 allocations of the stream.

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
| ``memport_reg_owed_turns_*`` | a write-only partition at ``MIN`` 0      | every AR turn against the testbench's    |
|                              | issues over 15 excess writes, then reads | model of the owed-turn rule, so the      |
|                              | beside a partition that owes nothing     | other partition takes the first 15 turns |
+------------------------------+------------------------------------------+------------------------------------------+
| ``memport_forced_min0``      | partition A (minimum 192) reading beside | both shares within 5% of the rule in     |
|                              | partition Z (minimum 0) whose writes are | every window after the first, which      |
|                              | all forced, one write every 32 cycles    | fails if Z's forced lines below its      |
|                              |                                          | minimum-bucket bottom come free          |
+------------------------------+------------------------------------------+------------------------------------------+
| ``memport_hold_split``,      | G (``MIN`` 192) reading beside X         | each partition between its guaranteed    |
| ``memport_hold_split3``,     | (``MIN`` 0) writing, both at ``MAX``     | bytes (5% short allowed) and its cap in  |
| ``memport_hold_split_rev``   | 256, on a memory that takes AR and AW in | every window after the first, which      |
|                              | one cycle and one line every 2 or 3      | fails if X's excess rides beside G's     |
|                              | cycles on average, and the same with the | guaranteed lines                         |
|                              | channels swapped                         |                                          |
+------------------------------+------------------------------------------+------------------------------------------+
| ``memport_hold_split_mixed`` | as ``memport_hold_split``, with half of  | both shares within 5% of the rule in     |
|                              | X's candidates reads                     | every window after the first             |
+------------------------------+------------------------------------------+------------------------------------------+
| ``memport_hold_ar_stall``    | G's guaranteed read refused on AR for    | at most the one excess write already in  |
|                              | 400 cycles with AW free, then AR at 90%  | AWVALID taken during the refusal, and    |
|                              |                                          | X's writes resumed after it              |
+------------------------------+------------------------------------------+------------------------------------------+
| ``memport_split_replaced``   | A (``MIN`` 192) beside B (``MIN`` 0),    | both shares within 5% of the rule in     |
|                              | each half reads and half writes, on a    | every window after the first, with the   |
|                              | memory that draws AR or AW and takes one | excess turn properties of the checker on |
|                              | line every 3 cycles, reads in 20 to 40   |                                          |
|                              | cycles                                   |                                          |
+------------------------------+------------------------------------------+------------------------------------------+
| ``memport_split_min1_*``     | G (``MIN`` 192) reading beside X         | both shares within 5% of the rule in     |
|                              | (``MIN`` 1) that half reads and half     | every window after the first, which      |
|                              | writes, one line every 2 cycles, on a    | fails if the channel turns lapse while G |
|                              | memory that draws AR or AW or takes AR   | reads as excess                          |
|                              | first, reads in 20 to 40 cycles          |                                          |
+------------------------------+------------------------------------------+------------------------------------------+
| ``memport_read_error``       | SLVERR and DECERR on R beats             | code routed to the MSHR with the beat    |
+------------------------------+------------------------------------------+------------------------------------------+
| ``memport_write_error``      | error on B                               | error event with the line address        |
+------------------------------+------------------------------------------+------------------------------------------+
| ``memport_backpressure``     | random AWREADY, WREADY, ARREADY          | stable payload, W after AW, no loss      |
+------------------------------+------------------------------------------+------------------------------------------+
| ``memport_backpressure_min`` | as ``memport_backpressure``, every       | as ``memport_backpressure``, with the    |
|                              | partition at ``MIN`` 4                   | excess hold set in over 100 cycles of    |
|                              |                                          | each channel                             |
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

Requests that overlap on one line are tracked as every serialization
still consistent with the responses, which is exact. The model counts a
loosening when it cannot keep them all, at the limits in the table below.

+-------------------------------------------+-------------------------------------------------------+
| Limit on one line                         | Check from then on                                    |
+===========================================+=======================================================+
| more than 256 serializations              | those with one value and one set of applied writes    |
|                                           | are merged, so each read keeps every value it could   |
|                                           | have seen, but not their link to the other reads      |
+-------------------------------------------+-------------------------------------------------------+
| more than 2,048 serializations after a    | the line turns loose, as described below              |
| merge, more than 128 values, more than 16 |                                                       |
| reads or 16 writes in flight              |                                                       |
+-------------------------------------------+-------------------------------------------------------+

Apart from the read order noted at the end of this section, the model is
exact within these limits and bounded beyond them. A loose
line is checked one read at a time against what section 6.3 of the
specification allows that read: the line's value before the overlap,
with any of the overlapping writes applied whole in any order, and with
every write accepted while loose whose B preceded the read's acceptance.
Torn values, stale values and values never written still fail. What the
loose check gives up is that all reads of the line agree on one order, and
the acceptance order of same-ID writes. Once nothing is in flight, the line
is exact again with one serialization for each value it may end with, one
per write when every write covered the whole line and one per order for up
to five partial writes. Past five partial writes, a byte that two or more
of them covered is unknown until written again. Memory write errors and
invalidations make the bytes they lose unknown (sections 10 and 11.2 of the
specification), which is counted as a loosening when requests of the line
are in flight.

A directed top-level test fails on any loosening. A random test, and the
two tests that draw their requests at random onto a few lines
(``top_overlap_order`` and ``top_supersede``), print the counts in their
log, together with the largest number of serializations, values, reads and
writes that one line reached. Two reads of one ID to one line are not held
to their acceptance order against each other (section 6.1 of the
specification), because the model cannot tell the point at which the first
read took its data.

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
|                        |                | owed AR turns raised by an excess write, an uncontested excess read  |
|                        |                | or a refund up to 15, lowered only by a turn passed over, never      |
|                        |                | below 0, excess hold set exactly as the hold and turn rule gives, no |
|                        |                | excess pick or issue while it is set, each excess pick the next      |
|                        |                | requester after the last excess winner not replaced, and a refund of |
|                        |                | exactly the turns paid by a replaced pick                            |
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
|                        |                | valid WBB entry, free entries granted in the order of specification  |
|                        |                | section 7.7 from the owed bits of the previous cycle                 |
+------------------------+----------------+----------------------------------------------------------------------+
| completion marks       | miss           | every WBB entry, victim record and dirty MSHR at the end of the walk |
|                        |                | is marked, a mark moves with its record, a WBB mark sits on an entry |
|                        |                | that waits for its B, ``m_mark_busy`` equals the marks left          |
+------------------------+----------------+----------------------------------------------------------------------+
| MSHR                   | miss           | one live MSHR per pending line, no memory read while a               |
|                        |                | non-installing MSHR with dirty data holds the line, a write's B only |
|                        |                | after its bytes are visible                                          |
+------------------------+----------------+----------------------------------------------------------------------+
| request table          | ingress        | ``s_axi_part_full`` follows its rule, entry counts per partition     |
|                        |                | within the limit and acceptances outside the reserve under a sender  |
|                        |                | that keeps the flag rule                                             |
+------------------------+----------------+----------------------------------------------------------------------+
| allocator              | alloc          | new masks disjoint, a run ends within 256 cycles                     |
+------------------------+----------------+----------------------------------------------------------------------+
| RAM wrappers           | every RAM      | one access per cycle on 1P, no read of an address written in the     |
|                        |                | same cycle whose data is used                                        |
+------------------------+----------------+----------------------------------------------------------------------+
| FIFOs, arbiters,       | shared RTL     | no overflow or underflow, one grant, at most one corrected bit       |
| SECDED                 |                |                                                                      |
+------------------------+----------------+----------------------------------------------------------------------+

The limit and reserve checks of the ingress checker are armed from the
settings and counts of the current cycle, because ``PART_REQ_LIMIT``,
``REQ_RESERVE`` and ``PART_CTRL.LATENCY`` may be rewritten under traffic.
The limit of a partition is checked while its held entries plus its
requests waiting on AR and AW are within the limit, and the limit equals
its value of the previous cycle. The check stays armed until the limit
changes or a new request of the partition is presented while its flag is
set. The reserve is checked at the acceptance of every request that was
presented with its flag clear, when neither the reserve nor a latency bit
has changed from the cycle before its presentation to its acceptance.

The admission checker sets no bound on the wait before dispatch. The
specification bounds only the misses of its section 7.4, which the
reserved-minimum checker watches. Other requests can legally wait much
longer, for example a partition with ``PART_BW.MAX`` 1 fetches one line
per 512 cycles. A request that is never served is caught by the
testbench's watchdog or drain check.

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
``memport_late_start``, DR-30, covered by the same-set window property
of section 10, and DR-67, covered by the admission tests
``admit_pool_turn_*``. The corner cases named in the requirements are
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
| ``top_share_64p_stream``             |         | 64 partitions streaming misses at the nominal memory rate,    |
|                                      |         | one tenant at MIN 128 and MAX 256 and the others at 2/256     |
|                                      |         | with MIN equal to MAX, only the share registers and the burst |
|                                      |         | depth written, every window judged by the expected-share rule |
|                                      |         | of the specification (section 8.6)                            |
+--------------------------------------+---------+---------------------------------------------------------------+
| ``top_share_8p_join``                |         | one of eight partitions streaming misses alone for a window,  |
|                                      |         | in which the memory port must stay at least 85% busy because  |
|                                      |         | the excess class lends it the idle bandwidth (sections 8.3    |
|                                      |         | and 13.1 of the specification), then joined by the other      |
|                                      |         | seven, every window from 1,024 cycles after the join judged   |
|                                      |         | by the expected-share rule (section 8.6)                      |
+--------------------------------------+---------+---------------------------------------------------------------+
| ``top_drain_waround_overwrite``      |         | one partition at a maximum share of 1/256 holding a WBB with  |
|                                      |         | bypass writes, write-arounds of two other partitions released |
|                                      |         | by failed fetches 0 to 15 cycles apart, and in alternate      |
|                                      |         | rounds a write-around of the WBB owner behind the first, so   |
|                                      |         | that a refusal arrives while another write-around waits for   |
|                                      |         | its entry. Every write-around that may force entries is       |
|                                      |         | answered within 1,000 cycles of its failed fetch, and at      |
|                                      |         | least one overwrite of each kind is required (specification   |
|                                      |         | sections 5.9 and 8.5)                                         |
+--------------------------------------+---------+---------------------------------------------------------------+
| ``top_drain_fill_two_entries``       |         | a fill over a dirty victim whose fetch fails, so that it      |
|                                      |         | needs two WBB entries, released while the WBB holds 15        |
|                                      |         | entries of its own partition at the bottom of its buckets and |
|                                      |         | one of another. The drain forces that one for the fill, and a |
|                                      |         | bypass write of a third partition must then be answered       |
|                                      |         | within 1,000 cycles by a forced entry of the fill's partition |
|                                      |         | (specification sections 5.8 and 8.5)                          |
+--------------------------------------+---------+---------------------------------------------------------------+
| ``top_share_owed_turns``             |         | one of eight partitions at the reset shares writes full lines |
|                                      |         | alone in bypass mode for a window, so that every write is     |
|                                      |         | excess and it owes 15 AR turns, then reads like the other     |
|                                      |         | seven. Every window after the switch is judged by the         |
|                                      |         | expected-share rule (specification sections 8.3 and 8.6)      |
+--------------------------------------+---------+---------------------------------------------------------------+
| ``top_share_2p_write_backs``         |         | A (MIN 192) and B (MIN 64) at MAX 256 on a memory taking a    |
|                                      |         | line every 3 cycles, every request a partial write of a new   |
|                                      |         | line that reads it and evicts a dirty line of its partition.  |
|                                      |         | Every window must hold A and B within 5% of 75% and 25% of    |
|                                      |         | the port bytes, both by ``CNT_MEM_BYTES`` and by the lines    |
|                                      |         | seen at the port, and the written lines are read back. The    |
|                                      |         | ``_wbb4`` run has four WBB entries a bank, so that fills wait |
|                                      |         | for entries and the grant order of specification section 7.7  |
|                                      |         | sets the shares                                               |
+--------------------------------------+---------+---------------------------------------------------------------+
| ``top_share_2p_write_backs_shared``  | DR-59   | the same shares and memory, both partitions writing to the    |
|                                      |         | same eight sets of every bank, bank and set drawn at random   |
|                                      |         | for each write, with the reset masks and from an empty cache, |
|                                      |         | so that each partition's fills evict the other's dirty lines  |
|                                      |         | and force its WBB entries. Every window must hold the         |
|                                      |         | ``CNT_MEM_BYTES`` of A and B within 5% of 75% and 25% of the  |
|                                      |         | port bytes. At the end each partition must have one memory    |
|                                      |         | read per write, its lines written back plus its resident      |
|                                      |         | lines must equal its writes, the two counters must sum to the |
|                                      |         | port bytes, and the written lines are read back. The          |
|                                      |         | ``_wbb4`` run has four WBB entries a bank and is a listed     |
|                                      |         | known failure                                                 |
+--------------------------------------+---------+---------------------------------------------------------------+
| ``top_share_min0_writer``            | DR-77   | G (MIN 192) reads new lines at drawn banks and sets and X     |
|                                      |         | (MIN 0, bypass mode) reads or writes new full lines, half     |
|                                      |         | each, both at MAX 256 with 56 request-table entries and eight |
|                                      |         | requests waiting at the coherence unit. The memory answers in |
|                                      |         | 60 cycles and takes one line for each credit, gaining a       |
|                                      |         | credit every two cycles and keeping two, with AR first. After |
|                                      |         | 2,000 cycles the ``CNT_MEM_BYTES`` of both, read at the       |
|                                      |         | bounds of two 8,192-cycle windows, must lie within 5% of the  |
|                                      |         | expected bytes of specification section 8.6 (87.5% and        |
|                                      |         | 12.5%). The ``_random`` form draws AR or AW when both are     |
|                                      |         | valid. ``top_share_min1_writer`` and its ``_random`` form run |
|                                      |         | X at MIN 1 (DR-87), and the random form is a listed known     |
|                                      |         | failure                                                       |
+--------------------------------------+---------+---------------------------------------------------------------+
| ``top_share_min0_write_backs*``      |         | A (partition 3, MIN 192) and B (partition 9, MIN 0) at MAX    |
|                                      |         | 256 write partial lines (``WSTRB`` 0x00FFFF0000FFFF00) to new |
|                                      |         | addresses in sets 0, 128 to 896 of every bank, bank and set   |
|                                      |         | drawn for each write, with the reset masks, 56 request-table  |
|                                      |         | entries each and six writes of each waiting at the coherence  |
|                                      |         | unit. The memory takes a line every 3 cycles, picks AR or AW  |
|                                      |         | at random when both are valid, and answers reads 60 cycles    |
|                                      |         | after AR and writes 31 cycles after the last W beat. Every    |
|                                      |         | window must hold the ``CNT_MEM_BYTES`` of A and B within 5%   |
|                                      |         | of the expected bytes of specification section 8.6 (87.5% and |
|                                      |         | 12.5%), and the end checks of                                 |
|                                      |         | ``top_share_2p_write_backs_shared`` apply. The rows differ    |
|                                      |         | only in the seed                                              |
+--------------------------------------+---------+---------------------------------------------------------------+
| ``top_share_min*_writer*_seed*``     |         | ``top_share_min0_writer`` with X at MIN 1, 2, 4 or 16 as the  |
|                                      |         | name gives, on a memory that takes one line every two cycles  |
|                                      |         | without saving credit and answers writes 31 cycles after the  |
|                                      |         | last W beat. The ``_random`` rows draw AR or AW when both are |
|                                      |         | valid, and the others take AR first. The expected bytes of    |
|                                      |         | specification section 8.6 must hold within 5% on either       |
|                                      |         | memory and at every minimum                                   |
+--------------------------------------+---------+---------------------------------------------------------------+
| ``top_hit_throughput_weighted_b1``   | DR-65   | eight partitions at ``WEIGHT`` 1 in the weighted class read   |
|                                      |         | resident lines of one bank (``NUM_BANKS`` 1,                  |
|                                      |         | ``SETS_PER_BANK`` 64), each in sets of its own. R beats per   |
|                                      |         | cycle over 20,000 cycles must reach 0.9, the figure that the  |
|                                      |         | requirements give for hits spread over the banks, because the |
|                                      |         | specification gives none for one bank                         |
+--------------------------------------+---------+---------------------------------------------------------------+
| ``top_window_lone*``                 | DR-68   | partition 3 keeps six hits to two lines of set S of bank 0    |
|                                      |         | outstanding and partition 5 (``WEIGHT`` 8) twelve hits to     |
|                                      |         | eight lines of other sets, and a lone read of partition 4 to  |
|                                      |         | set S must be answered within the bound of specification      |
|                                      |         | section 7.1, converted to cycles, in each of four rounds. The |
|                                      |         | ``_busy`` form gives partition 4 hits of its own in other     |
|                                      |         | sets, and the ``_two`` form adds a second partition streaming |
|                                      |         | S, bounded by the reservation turn. Each form runs at the     |
|                                      |         | default build, at one bank with 8 ways, 8 partitions and 16   |
|                                      |         | sets, and at two banks with 64 sets                           |
+--------------------------------------+---------+---------------------------------------------------------------+
| ``top_window_urgent*``               | DR-91,  | partition 6 (``LATENCY`` 1) keeps four hits to two lines of   |
|                                      | DR-93   | set U of bank 0 outstanding, and a read R of partition 7 to   |
|                                      |         | its resident line of U must be answered within 50 cycles in   |
|                                      |         | each of four rounds, the late reservation of specification    |
|                                      |         | section 7.1 converted to cycles. The ``_two`` form adds the   |
|                                      |         | streams of ``top_window_lone`` in set S = U - 9 and a read B  |
|                                      |         | of partition 4 to S, 200 to 400 cycles after R. R may then    |
|                                      |         | wait for ``REQ_ENTRIES`` - 1 reservations of other requests   |
|                                      |         | before its own (5,567 cycles), and B is held to the bound of  |
|                                      |         | ``top_window_lone`` (96 cycles with partition 6 beside it,    |
|                                      |         | and 43 reads of partitions 3 and 5). Both forms run at the    |
|                                      |         | builds of ``top_window_lone*``, and every stream read must    |
|                                      |         | hit                                                           |
+--------------------------------------+---------+---------------------------------------------------------------+
| ``top_window_write_slot*``           | DR-97   | partition 6 (``LATENCY`` 1) keeps 16 full-line writes to      |
|                                      |         | resident lines of bank 1 outstanding, partitions 3 and 5 run  |
|                                      |         | the streams of ``top_window_urgent_two`` on bank 0, and in    |
|                                      |         | each of four rounds partition 7 writes a resident line W of   |
|                                      |         | set S of bank 0 and partition 4 reads a resident line B of S. |
|                                      |         | W must be answered within the reservation bounds of           |
|                                      |         | specification section 7.1 and the write slot claim (4,660     |
|                                      |         | cycles), B within 84 cycles plus W's bound when W still waits |
|                                      |         | at B's handshake, and every stream of bank 0 must answer a    |
|                                      |         | read in every span of 4,744 cycles. It runs at the default    |
|                                      |         | build and at two banks with 64 sets. One bank has no other    |
|                                      |         | bank to hold the write slot, so the case is not formed there  |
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
| ``top_wbb_forward_copy``             |         | a one-way partition's dirty miss superseded with readers past |
|                                      |         | its target list, so that they are forwarded from the WBB,     |
|                                      |         | while another partition misses on lines that a bypass         |
|                                      |         | partition left in full WBB entries, in bursts of two to four  |
|                                      |         | lookups sent 0 to 11 cycles after the first forward of each   |
|                                      |         | round, 36 rounds                                              |
+--------------------------------------+---------+---------------------------------------------------------------+
| ``top_ecc_paths``                    |         | single and double-bit errors under a partial-write merge, a   |
|                                      |         | victim copy and a victim write-back, error counts after each  |
+--------------------------------------+---------+---------------------------------------------------------------+
| ``top_ecc_poison_write``             |         | full-line write hits over a spoiled word and over a word that |
|                                      |         | a merge left poisoned, nothing counted or logged              |
+--------------------------------------+---------+---------------------------------------------------------------+
| ``top_ecc_count_carry``              |         | 66,000 read hits of lines with one flipped bit,               |
|                                      |         | ``ECC_CORR_COUNT`` equal to the corrected reads               |
+--------------------------------------+---------+---------------------------------------------------------------+
| ``top_response_buffer_full``         |         | 128 requests of latency-class partitions on 128 IDs with      |
|                                      |         | RREADY and BREADY low, reads, writes and both                 |
+--------------------------------------+---------+---------------------------------------------------------------+
| ``top_commit_held_urgent``           |         | 60 commits of unchanged masks at drifting offsets while       |
|                                      |         | latency-class hits reach every bank                           |
+--------------------------------------+---------+---------------------------------------------------------------+
| ``top_wbb_released_waits``           |         | writes of two partitions released onto a superseded MSHR's    |
|                                      |         | full WBB entry, its owner at 1/256 of the port, then the      |
|                                      |         | entry's B moved across the wait notices                       |
+--------------------------------------+---------+---------------------------------------------------------------+
| ``top_wbb_forced_older``             |         | two partial WBB entries of one line of a partition at 1/256   |
|                                      |         | of the port, and a read of another partition behind them      |
+--------------------------------------+---------+---------------------------------------------------------------+
| ``top_wbb_b_at_copy``                |         | full and partial WBB entries of a bypass partition missed on  |
|                                      |         | by another partition 0 to 47 cycles after their write-back    |
|                                      |         | starts                                                        |
+--------------------------------------+---------+---------------------------------------------------------------+
| ``top_release_matrix``               |         | hits, merges and waits of reads and writes in and outside     |
|                                      |         | the mask, misses of an empty mask, retries, and waiters       |
|                                      |         | released onto a way, a live MSHR, a victim record, a          |
|                                      |         | non-installing MSHR, a partial WBB entry and nowhere          |
+--------------------------------------+---------+---------------------------------------------------------------+
| ``top_maint_clean_b_walk_end``       |         | eight full-line writes to sets 0 to 7 of the smallest build's |
|                                      |         | bank, then a range clean of the whole address space with      |
|                                      |         | write responses 62 cycles after the last W beat. Eight OKAY   |
|                                      |         | write-backs, memory current at the interrupt, and completion  |
|                                      |         | within 8 cycles per set, 16 per dirty line and 64 more after  |
|                                      |         | the later of the start and the last B                         |
+--------------------------------------+---------+---------------------------------------------------------------+
| ``top_maint_clean_b_sweep*``         |         | the same clean over write response delays of 40 to 80 cycles  |
|                                      |         | (smallest build) and 2 to 40 cycles (default build), with the |
|                                      |         | dirty lines in the first or last eight sets of the bank       |
+--------------------------------------+---------+---------------------------------------------------------------+
| ``top_chk_limit_lowered*``           |         | 40 reads of one partition held by a low RREADY, its           |
|                                      |         | ``PART_REQ_LIMIT`` lowered to 13 once it holds 32 entries.    |
|                                      |         | ``s_axi_part_full`` is compared with the rule of interface    |
|                                      |         | section 4.6 in every cycle                                    |
+--------------------------------------+---------+---------------------------------------------------------------+
| ``top_chk_reserve_raised*``          |         | reads of one partition without the latency class held until   |
|                                      |         | 20 entries are free, then ``REQ_RESERVE`` raised to 64, with  |
|                                      |         | the same flag comparison                                      |
+--------------------------------------+---------+---------------------------------------------------------------+
| ``top_chk_slow_partition``           |         | 56 reads of one set by a partition at ``PART_BW.MAX`` 1. The  |
|                                      |         | memory reads must keep one line per 512 cycles, ahead by no   |
|                                      |         | more than the bucket depth and three lines, and               |
|                                      |         | ``CNT_MEM_BYTES`` must rise by 64 per line                    |
+--------------------------------------+---------+---------------------------------------------------------------+

The forced-drain tests and ``top_share_owed_turns`` print a ``CORNER``
line with the number of times their case was reached, counted at the ports
or from the refusal notices and drain state of the miss unit, and fail when
it was never reached.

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
| top level, corners   | the directed tests of section 8.3        | cover points that no other selected test      |
|                      |                                          | reaches                                       |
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

The directed tests below were written for the rows that the other selected
tests missed. Each one counts the events of its cover properties in the
testbench, through hierarchical references to the signals that the cover
modules watch, so that the counts exist in the simulator as well. It prints
the counts in its log and fails when one of its events never happened.

+------------------------------+-------------------------------------------------------------+
| Test                         | Cover properties counted                                    |
+==============================+=============================================================+
| ``top_wbb_forward_copy``     | a WBB copy requested in the cycle of a forwarding read of   |
|                              | the same bank, the case of planted fault M23                |
+------------------------------+-------------------------------------------------------------+
| ``top_ecc_paths``            | ``cov_ecc_merge_*``, ``cov_ecc_copy_*``,                    |
|                              | ``cov_ecc_write_back_*``                                    |
+------------------------------+-------------------------------------------------------------+
| ``top_ecc_poison_write``     | ``cov_ecc_poison_full_write``, also reached by              |
|                              | ``top_ecc_paths``                                           |
+------------------------------+-------------------------------------------------------------+
| ``top_ecc_count_carry``      | none. It takes ``ECC_CORR_COUNT`` past 2^16 and checks it   |
|                              | against the corrected reads, but it does not reach the      |
|                              | missed lines of the control unit's counter (section 8.4)    |
+------------------------------+-------------------------------------------------------------+
| ``top_response_buffer_full`` | ``cov_response_buffer_full``                                |
+------------------------------+-------------------------------------------------------------+
| ``top_commit_held_urgent``   | ``cov_commit_held_urgent``                                  |
+------------------------------+-------------------------------------------------------------+
| ``top_wbb_released_waits``   | ``cov_force_data_wait``, ``cov_force_withheld_own``,        |
|                              | ``cov_wbb_b_at_wait``                                       |
+------------------------------+-------------------------------------------------------------+
| ``top_wbb_forced_older``     | ``cov_force_memory_wait``, ``cov_force_older_first``        |
+------------------------------+-------------------------------------------------------------+
| ``top_wbb_b_at_copy``        | ``cov_wbb_b_at_copy``, ``cov_wbb_b_at_memory_read``         |
+------------------------------+-------------------------------------------------------------+
| ``top_release_matrix``       | the hit, merge and wait outcomes in and outside the mask,   |
|                              | ``cov_miss_*_empty_mask``, ``cov_retry_read``,              |
|                              | ``cov_retry_write``, ``cov_write_merge_noinstall`` and      |
|                              | every ``cov_released_*`` case but the writes onto WBB       |
|                              | entries, which ``top_wbb_released_waits`` reaches           |
+------------------------------+-------------------------------------------------------------+

The drains for a full WBB (``cov_force_drain_*``), marked entries, a walker
op waiting for an entry and the charge cut at the bottom are left to
``top_forced_waits``, which prints the same counts but does not require
them.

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

The tests that failed in Verilator alone at earlier revisions are listed
below with their cause and their state now.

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
|                                          | now. ``admit_order_b4_p64_e128`` failed at seed |
|                                          | 51 because a younger entry of a partition was   |
|                                          | presented while an older one had waited 10      |
|                                          | cycles, and ``admit_quota_b4_p64_e128`` failed  |
|                                          | at seed 21 because a non-urgent entry was       |
|                                          | presented while an urgent one had waited the    |
|                                          | full slack. Reports of both kinds came from the |
|                                          | simulator once the order checks ran in every    |
|                                          | admission test. The first kind came from the    |
|                                          | weighted-class pick, which let a group winner   |
|                                          | hide older entries of its group (section 7.1 of |
|                                          | the specification), and is fixed. The second    |
|                                          | kind came from the testbench, which read the    |
|                                          | checker's departure flag one cycle late, and is |
|                                          | corrected.                                      |
+------------------------------------------+-------------------------------------------------+
| ``admit_reset_b4_p64_e128``,             | a write counted against the reserved-minimum    |
| ``admit_order_b4_p64_e128``              | bound of section 7.4 of the specification       |
|                                          | entered its MSHR one or two cycles late in      |
|                                          | Verilator's stimulus, once the weighted class   |
|                                          | was sorted in two orders. In both runs it had   |
|                                          | waited for the write slot while an urgent write |
|                                          | of another bank waited at its input, which      |
|                                          | section 7.4 excludes from the bound. Admission  |
|                                          | followed its write-slot rule, and the testbench |
|                                          | did not apply that condition. The testbench now |
|                                          | drops such a write from the bound. Both tests   |
|                                          | pass in Verilator and in the simulator at their |
|                                          | seeds (worst 12 cycles from the request table   |
|                                          | write against 15), and at three further seeds   |
|                                          | each in the simulator and four in Verilator     |
|                                          | (worst 13).                                     |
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

8.5 Reach of the Directed Tests
-------------------------------

The full run of section 8.4 was not repeated after the directed tests of
section 8.3 were added. Their reach was measured in Verilator on their own,
with the build and run settings of ``make coverage`` and a selection of
just these ten tests, one build and two runs at a time. The model took
1,156 s to build and the whole run 1,291 s on the shared machine.
``top_forced_waits`` was then run once on the same model and its coverage
merged with theirs. Verilator stops a test at its first error, so the two
tests in the known-issues list wrote no coverage. The next table gives the
result for the ten rows that the full run missed.

+--------------------------------+--------------------------------------+-----------------------------------+
| Row                            | Reached by                           | Result                            |
+================================+======================================+===================================+
| lookup outcomes                | ``top_release_matrix``               | hit, except                       |
|                                |                                      | ``cov_retry_wake_quota``, which   |
|                                |                                      | the retry wake row shares and the |
|                                |                                      | full run hit                      |
+--------------------------------+--------------------------------------+-----------------------------------+
| write merge                    | ``top_release_matrix``               | hit                               |
+--------------------------------+--------------------------------------+-----------------------------------+
| released data movement         | ``top_release_matrix``,              | hit                               |
|                                | ``top_wbb_released_waits``,          |                                   |
|                                | ``top_wbb_forward_copy``             |                                   |
+--------------------------------+--------------------------------------+-----------------------------------+
| ECC on a merge, copy and       | ``top_ecc_paths``                    | hit                               |
| write-back                     |                                      |                                   |
+--------------------------------+--------------------------------------+-----------------------------------+
| poison cleared by a full write | ``top_ecc_paths``                    | hit                               |
+--------------------------------+--------------------------------------+-----------------------------------+
| forced drain                   | ``top_wbb_released_waits``,          | hit                               |
|                                | ``top_wbb_forced_older``,            |                                   |
|                                | ``top_forced_waits``                 |                                   |
+--------------------------------+--------------------------------------+-----------------------------------+
| B in the match cycle           | ``top_wbb_b_at_copy``,               | hit                               |
|                                | ``top_wbb_released_waits``,          |                                   |
|                                | ``top_wbb_forward_copy``             |                                   |
+--------------------------------+--------------------------------------+-----------------------------------+
| set op waiting for the WBB     | ``top_forced_waits``                 | hit. The operations of the row    |
| (maintenance operations row)   |                                      | are left to the maintenance tests |
+--------------------------------+--------------------------------------+-----------------------------------+
| response buffer full           | ``top_response_buffer_full``         | not hit. At most 126 of the 128   |
|                                |                                      | entries hold a buffered response  |
+--------------------------------+--------------------------------------+-----------------------------------+
| commit held                    | ``top_commit_held_urgent``           | hit                               |
+--------------------------------+--------------------------------------+-----------------------------------+

The control unit's counter module (``hw_l2_ctrl_counter``) had 10 of its 13
lines covered in this run, as in a run of ``top_wbb_forward_copy`` alone, so
``top_ecc_count_carry`` does not reach the carry into the upper half of a
control unit counter that the full run missed.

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

Planted fault M23 grants an MSHR's WBB copy in a cycle in which the WBB
read port serves a forwarding read, so the copy takes the forwarded
entry's data. No test made the two meet in one bank until
``top_wbb_forward_copy`` was written, and that test kills the fault through
the scoreboard's data check. No fault is waived at this revision.

10 Formal Properties
====================

SymbiYosys proves the properties below on the formal build (1 bank, 4 ways,
4 sets, 4 partitions, 4 MSHRs, 8 request entries). Each property is a
clocked assertion of one expression and is also written as concurrent SVA
that runs in simulation. A proof is either complete (induction or PDR) or
bounded, and a bounded proof states its depth in cycles from reset. An
undecided proof is a failure. ``make formal`` runs every proof and its
cover task in parallel. It is part of CI, and it fails when any proof or
cover task fails or runs past its limit of 2,400 seconds. The properties and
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
| pool                   | admit        | the pool equals ``MSHRS_PER_BANK`` less the sum of   | complete | proved           |
|                        |              | max(held plus granted, minimum), and a grant above   |          | (k-induction)    |
|                        |              | the minimum needs a positive pool and port room and  |          |                  |
|                        |              | leaves the last pool slot to another partition that  |          |                  |
|                        |              | keeps the pool turn                                  |          |                  |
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
| progress               | admit, bank, | a miss within its reserved minimum enters an MSHR    | 24       | bounded pass     |
|                        | miss         | within 16 cycles of its handshake under the          |          |                  |
|                        |              | specification's conditions                           |          |                  |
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
|                        |                       |                                             | ``a_urgent_class``, ``a_reserved_grant``,    |
|                        |                       |                                             | ``a_turn_hold`` (miss-slot checker)          |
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
| progress               | ``fv_min_entry``      | see below                                   | ``a_min_entry`` (reserved-minimum checker)   |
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
a separate task that assumes the proved quota properties. The pool row is
proved by k-induction (smtbmc with yices, depth 4) in a third task that
assumes the same properties, with no invariant beyond them. Depth 4 took
365 and 452 seconds in two runs, and depth 3 passed in 514 seconds, all on
the machine loaded five to ten times over its cores. With the pool turn
property the task took 828 seconds in one run on the shared machine, so
every proof task is limited to 2,400 seconds.
Strengthening invariants were also tried, checked as assertions in the
pool task: the reset state in the first cycle after a reset, the four
registered comparisons of each partition's used count against its applied
minimum (``reach_below_reg`` to ``reach_above_two_reg``), and a
``grant_now`` bit of the previous cycle implying what ``a_grant_pool``
requires of a take. At depth 1 the step cannot close, because the
clocked assertions of the harness judge the values of the previous cycle,
and at depth 2 neither yices nor boolector decided within the limit. With
``a_grant_pool`` and the last two invariants left out, yices had not
decided the pool definition at depth 2 after 300 seconds. The invariants
are therefore not used. PDR had not
decided the pool definition after nine minutes in an earlier run.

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
| ``fv_admit_quota``     | a free shrinks the pool when the used count equals the       | ``a_pool``, induction step (step 6 |
| (pool)                 | minimum (``>=`` for ``>``)                                   | in the earlier bounded run)        |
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
| ``fv_min_entry``       | ``grant_now`` drops the reserved term, so a partition below  | ``a_min_entry``, step 22           |
|                        | its minimum needs a positive pool                            |                                    |
+------------------------+--------------------------------------------------------------+------------------------------------+

The reserved-minimum bound (progress) is proved to a bound by
``fv_min_entry``, which joins admission, one bank and its miss unit at the
formal build, with four write-back buffer entries and two targets per
MSHR. The harness stands in for
ingress, the memory port, the walker and the control unit with the rules
below:

* a request is written only into a free table entry, with a partition
  below ``NUM_PARTITIONS`` and not before the bank has initialized, and
  its entry completes in the cycle after its bank response is taken;
* write data is reported only for a write entry that still waits for it;
* the minima, maxima, latency classes, weights, masks and strict bits are
  fixed from reset within their register ranges, and the minima sum to at
  most ``MSHRS_PER_BANK``;
* one walker op is out at a time, and a commit hold stays up until the
  bank has drained;
* a memory read is issued once while its MSHR is pending and answered with
  its two beats in order, and a write response may come for any issued
  write, also before its data is read, because the data port is not
  modelled;
* no completion marks are sent.

A free input picks one request at its table write. The handshake is taken
as the cycle before the table write (cycle 0), and monitors decide the
conditions of section 7.4 of the specification as listed below. Several
are stricter than the specification, which only narrows the requests that
the proof covers.

* The partition's held plus granted count is below its applied minimum,
  and the pool is not negative, in every cycle from 0 up to and including
  the dispatch cycle.
* No other request of the partition to the same set, and no request of
  the same line and ID, holds a table entry at the table write.
* No request that held an entry at the table write has an untaken lookup
  while its partition is urgent, from cycle 3 until the watched request
  is taken.
* No other urgent lookup of the set is taken from cycle -24 until the
  watched request is taken.
* No commit hold that was up in cycle 2 is still up in cycle 3.
* The bank has initialized.
* A write is watched only when its data is reported with the request, so
  that its AW handshake is its handshake. With one bank the write slot
  condition always holds.

The assertion requires that a watched request which meets every condition
has, by cycle 16, allocated an MSHR (``m_alloc_valid`` with its entry) or
had an outcome other than an allocation or a retry (a hit, merge or wait,
which needs no MSHR of its own). BMC proves it to 24 cycles from reset.
The bank initializes in the first six cycles, so only requests written in
the first few cycles after that reach their cycle 16 inside the bound, and
the traffic ahead of them is limited to what can start after reset. The
cover task reaches the cycle-16 check of a qualifying request
(``c_min_entry_due``) and an allocation of a qualifying request in cycle
8 or later (``c_min_entry_alloc``), in steps 22 and 15. Run as the tasks
of ``make formal``, the proof took 490 seconds (231 seconds of process
time) under a load of about 85 on the 8 cores, and the cover task 160
seconds under a load of about 40. The margin to the limit is small, so
the depth is not raised.

The write-back buffer's ``encode`` function is static and is called from
a clocked and a combinational block, which the formal front end turns into
a second driver of its input from a flop that nothing reads. The harness
script deletes that flop before the proof.

The reserved-minimum checker (``hw_l2_min_entry_chk``) states the same
property as a concurrent assertion bound into the top. It watches one
request per bank at a time, the next one whose start conditions hold, and
adds the write slot condition across banks. Its results in the four
top-level tests of the bound, run by ``make test``, are listed below.

+--------------------------+------------------------------------------+---------------------------+
| Test                     | Watched misses that met every condition  | Slowest MSHR entry        |
+==========================+==========================================+===========================+
| ``top_min_entry``        | 200                                      | 13 cycles                 |
+--------------------------+------------------------------------------+---------------------------+
| ``top_min_entry_stress`` | 177                                      | 13 cycles                 |
+--------------------------+------------------------------------------+---------------------------+
| ``top_min_entry_loaded`` | 298                                      | 11 cycles                 |
+--------------------------+------------------------------------------+---------------------------+
| ``top_min_entry_bound``  | 189                                      | 13 cycles                 |
+--------------------------+------------------------------------------+---------------------------+

The concurrent assertions run in every test whose testbench binds the
checker: the miss-slot checker in the admission tests (``admit_*``) and the
top-level tests, the ingress checker in the ingress tests (``ingress_*``)
and the top-level tests, and the bank and reserved-minimum checkers in the
top-level tests.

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

12 Gate-Level Runs
==================

The synthesized netlist of the full top is run in the simulator by
``make pnr`` and, on its own, by ``make gate``. Both are release steps
outside CI. The top is synthesized flat with the RAM wrappers tiled over the
ASAP7 macros, at the build set by ``GATE_BUILD`` in ``pnr/pnr.mk``. The
netlist runs with the ASAP7 RVT cell models, their timing checks off. The
platform does not model every macro cell (``fakeram7_64x256`` is a black
box), so each cell is modelled in ``pnr/gate/`` on the behavioral model of
its RAM wrapper. The model drives X
on its read data in every cycle after a write or an idle cycle, as the
specification allows, and makes its whole array unknown when an enable,
write enable or address is X.

The runs below are made on one netlist, one simulation at a time. Each
fails on a missing file, an exit code other than 0, a missing closing line
or a time-out of ``GATE_TIMEOUT`` seconds (3,600 by default).

+----------------+--------------------------------------------+------------------------------------------+
| Run            | Testbench and start                        | Passes when                              |
+================+============================================+==========================================+
| top-level test | ``tb_top`` with ``top_smoke``, seed 1, the | exit 0 and ``N passed, 0 failed``        |
|                | netlist from a random two-state state      |                                          |
+----------------+--------------------------------------------+------------------------------------------+
| start from X   | ``pnr/gate/tb_top_reset.sv``, every        | every valid and ready output,            |
|                | register at X, every bus idle with its     | ``s_axi_part_full``, ``s_apb_pready``,   |
|                | ready inputs high, 8 cycles of reset       | ``s_apb_pslverr`` and ``irq`` known in   |
|                |                                            | each of the 256 cycles after reset       |
+----------------+--------------------------------------------+------------------------------------------+

``top_smoke`` covers read and write hits and misses, a dirty victim written
back, merged reads, retried misses, bypass writes, a read of a victim in the
write-back buffer and APB writes of the masks and quotas. The testbench is
compiled with ``HW_L2_NETLIST`` and without the bound checkers, assertions
and corner probes of the RTL, because a flat netlist has none of the modules
they bind to or read. The reference model, the scoreboard and the AXI and
APB protocol checkers on the ports stay in. The netlist declares the
testbench's parameters unused, and the testbench is given the netlist's
values, including the RTL's reset epoch length (``EPOCH_CYCLES`` 1,048,576).

The default of ``GATE_BUILD`` is the layout build (``SETS_PER_BANK`` 64,
``SAMPLED_SETS`` 16, others at default). Its ``top_smoke`` run takes about
35 minutes and 12 GiB of memory, so the smallest shipped top build
(``NUM_BANKS`` 1, ``NUM_WAYS`` 8, ``NUM_PARTITIONS`` 8, ``SETS_PER_BANK``
16) is also given, for a quicker check with
``make gate GATE_BUILD=NUM_BANKS=1,NUM_WAYS=8,NUM_PARTITIONS=8,SETS_PER_BANK=16``.
``GATE_RESYNTH=0`` reruns the simulations on the last netlist, which must
have been synthesized at the same ``GATE_BUILD``.

The table below gives the results on two synthesis threads and a machine
shared with other runs. The layout build of revision 414308f, whose pool
turn registers in admission had no reset, was measured by ``make gate``
from synthesis on. At this revision, which resets them, the layout build
was synthesized by ``make gate`` and its start from X run by hand with the
command of ``make gate``, and ``top_smoke`` was not repeated. The smallest
build of revision 414308f was synthesized by ``make gate`` and its start
from X run the same way. At revision d3b6155 the smallest build was
measured by ``make gate`` from synthesis on, and the layout build's
simulations by ``make gate GATE_RESYNTH=0``.

+-------------------------------+----------------------------------------+---------------------------------+
| Step                          | Smallest build                         | Layout build                    |
+===============================+========================================+=================================+
| start from X, this revision   | not run                                | pass                            |
+-------------------------------+----------------------------------------+---------------------------------+
| synthesis, 414308f            | 390,053 cells, 67,463 registers,       | 1,307,070 cells, 211,501        |
|                               | 51 macros, 133 s                       | registers, 181 macros, 935 s    |
+-------------------------------+----------------------------------------+---------------------------------+
| ``top_smoke``, seed 1,        | not run                                | pass, 45 checks, 2,572 s        |
| 414308f                       |                                        |                                 |
+-------------------------------+----------------------------------------+---------------------------------+
| start from X, 414308f         | pass                                   | FAIL, 184 of 256 cycles with an |
|                               |                                        | unknown control output          |
+-------------------------------+----------------------------------------+---------------------------------+
| synthesis, d3b6155            | 383,838 cells, 67,166 registers,       | 1,255,547 cells, 209,449        |
|                               | 51 macros, 141 s                       | registers, 181 macros, 763 s    |
+-------------------------------+----------------------------------------+---------------------------------+
| ``top_smoke``, seed 1,        | pass, 45 checks, 400 s                 | pass, 45 checks, 2,129 s        |
| d3b6155                       |                                        |                                 |
+-------------------------------+----------------------------------------+---------------------------------+
| start from X, d3b6155         | pass, 1 s                              | pass, 9 s                       |
+-------------------------------+----------------------------------------+---------------------------------+

At revision 414308f the layout build's netlist kept every control output
known for 72 cycles after reset. Then admission's picked flags of
request-table entries 0, 32, 64 and 96 went unknown in the cycle after the
banks' initialization ended, and ``s_axi_bvalid``, ``s_axi_rvalid``,
``m_axi_arvalid`` and ``s_axi_part_full`` followed, while the RTL of the
same build started from X stayed known. The pool turn's entry and
partition registers, loaded only while no turn is held, had no reset. With
a reset on them the netlist keeps every control output known.

The netlist run of ``top_smoke`` makes 45 checks, one fewer than the RTL
run, because the count of events seen by the bound bank checkers is left
out. The designers' RTL changes before the release, so these runs are
repeated on the release revision.

13 Status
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
admission ordering tests, the latency-class tail at four banks, the
reserved-minimum conditions under load (``top_min_entry_bound``), the
forced waits of DR-22, both forced-drain corners
(``top_drain_waround_overwrite``, ``top_drain_fill_two_entries``) and the
share tests ``top_share_8p_rate2``, ``top_share_8p_join`` and
``top_share_8p_rate3_write``. Of the share tests, ``top_share_64p_stream``,
``top_share_owed_turns``, ``top_share_2p_write_backs_shared_wbb4`` and the
memory port's ``memport_reg_small_share`` and ``memport_hold_split_mixed``
miss the 5% figure and are listed with their measured causes. So are the
latency-class tail at two banks, the monitor curve under uneven traffic
(``top_monitor_curve_uneven``), whose error is that of 1-in-128 set
sampling, ``top_response_buffer_full``, whose cover point cannot be reached
as written, ``top_release_matrix``, which no longer reaches two of its
corners since the revision that joined the admission, share-hold and
output-register changes, and ``top_hit_throughput_weighted_b1``, whose
eight weighted partitions at one bank get 0.885 lines per cycle against
the 0.9 of hits spread over the banks, which it is held to for want of a
one-bank figure.

Of the admission review cases, ``admit_woken_oldest_*``,
``admit_pool_retry_starve_b4_p64_e128`` and ``admit_window_lone_*`` pass,
and so do ``top_window_lone*``, ``top_share_min0_writer`` with its
``_random`` form and ``top_share_min1_writer``.
``top_share_min1_writer_random`` is a listed known failure.

``make coverage`` is part of ``make ci``. It fails below 90% of lines or
branches and on any unhit cover point that is not listed with its reason in
``dv/coverage/known_unhit.txt``. At this revision 38 of the 42 cover-point
rows are hit, and the nine points listed as unhit are those that only
``top_release_matrix`` reaches and the full response buffer. The formal
proofs of section 10 cover ordering, the quotas, the pool count, the
request table limits, exact occupancy, the masks, placement and the window.
Progress within the reserved-minimum bound is proved only to 24 cycles from
reset and is checked in the top-level tests by a bound checker.
