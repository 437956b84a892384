==========================
Highworth-L2 Design Review
==========================

1 Method
========

The architecture of Highworth-L2 was reviewed before any design work by
reviewers who had no part in it and read only the requirements and the
architecture. They worked concrete cases through it step by step
(operations that meet on the same state, full queues, errors and resets in
mid-operation), recomputed its budgets and reported only faults they could
show with a failing case. The architecture was then fixed, and the fixes
are stated as rules in the Highworth-L2 Specification. Changes to the
architecture made later got the same review, which found DR-13 to DR-18.

A second review then took the Highworth-L2 Specification itself, with the
unit interfaces written from it, and worked its rules through the same
kind of cases. Its findings are DR-19 to DR-30, each fixed in the
specification. The protocol models of Highworth-L2 Protocol Models, run on
the architecture's protocol, found the faults DR-31 to DR-33 and four more
already listed (DR-13 to DR-16). Their rules are stated in the
specification. The refill rule of the regulator was later rewritten so that
the minimum buckets follow the delivered rate, and a review of the changed
rules found DR-34 to DR-39. DR-40 and DR-42 were found by the top-level
share tests and reviewed in the same way. DR-41 was found by working the
reserved-minimum bound through a latency-class load. The share hold of
miss slots was reviewed as specified before its RTL, and the review found
DR-43 to DR-51. The pick was later changed so that it reads only registered
grant and class terms, and a review of the changed rules found DR-52 to
DR-57. DR-58 (a clean that never completed) and DR-59 (forced write-backs
charged as excess) were found at the ports. The charging rule that fixes
DR-59 was reviewed as written, and the review found DR-60 to DR-64. The
weighted class of admission was then made oldest first within a partition
so that it follows section 7.1, and a review of the changed order found
DR-65 to DR-69. DR-70 was found by the run of the DR-59 case with four
WBB entries a bank, and a review of the memory port's excess hold found
DR-71 to DR-73. DR-77 to DR-80 come from a share case measured at the
ports, a reader with a minimum beside a partition without one that writes.
A review of that fix and of the set reservation that fixes DR-68 found
DR-83 to DR-92. The held set reservation of DR-91 was then mended, and a
review of the mended rule found DR-93 to DR-98. The rule that gives a
replaced excess winner its turn back and keys the channel turns on a
minimum was worked through the memory port unit tests and by reasoning,
which found DR-100 to DR-102. DR-103 was found by the top-level share
tests of the same change, and DR-105 by the same test on a memory that
takes AR first. The narrowed urgent flag and the write slot claim that
mend the loss of load behind DR-110 and the hang of DR-97 were worked
through the admission unit tests and the top-level window tests, which
found DR-111.

2 Findings
==========

Each finding is listed below with its failing case, its severity, the fix
and the test or run that covers it. A test named for a unit that is not yet
built comes with that unit, and its full description is in the
Highworth-L2 Verification Plan. No requirement was eased by any fix.

+-------+------------------------------------+--------------+------------------------------------+--------------------------------+
| ID    | Failing case                       | Severity     | Fix                                | Covered by                     |
+=======+====================================+==============+====================================+================================+
+-------+------------------------------------+--------------+------------------------------------+--------------------------------+
| DR-1  | Op B to set S is picked one cycle  | data         | The same-set window runs from      | ``top_same_set_pairs``: pairs  |
|       | after op A to S, before A reaches  | corruption   | admission's pick to the op's last  | from two partitions at pick    |
|       | tag read and enters the window. B  |              | tag or replacement write.          | spacings 0 to 4 cycles with    |
|       | reads stale tag and RRPV rows and  |              | Admission blocks the sets it       | the placement and replacement  |
|       | writes them back over A's update,  |              | picked in the previous cycles, and | checkers on. Comes with admit  |
|       | or takes A's new dirty way as an   |              | the bank input checks fills and    | and bank.                      |
|       | invalid victim.                    |              | walker ops the same way.           |                                |
+-------+------------------------------------+--------------+------------------------------------+--------------------------------+
| DR-2  | Victim choice skipped pending      | invariant,   | Pending ways are candidates with   | ``top_isolation`` with one-way |
|       | ways, so whether a second miss of  | 16-cycle     | their stored RRPV. Choosing one    | and two-way partitions (hit    |
|       | a two-way partition evicted the    | bound        | supersedes its MSHR, which keeps   | and miss sequence equal with   |
|       | first miss's line or an older line |              | its targets, installs nothing and  | others idle and saturating),   |
|       | depended on fill timing. A one-way |              | hands its victim on. A merge or    | ``top_one_way_conflict`` (slot |
|       | partition's second miss to a set   |              | wait updates RRPV as a hit does,   | entry time under a 16-line     |
|       | parked about 150 cycles.           |              | and a re-referenced victim is      | conflict). Come with bank and  |
|       |                                    |              | copied from the data slot.         | miss.                          |
+-------+------------------------------------+--------------+------------------------------------+--------------------------------+
| DR-3  | Partition p has a cap of 1. R1 and | hang         | Retried requests become            | ``top_retry_wake`` (the        |
|       | R2 retry, R0's slot frees and      |              | dispatchable whenever a grant is   | sequence above),               |
|       | wakes R1, R1 merges and returns    |              | possible, checked every cycle,     | ``top_quota_random`` with the  |
|       | the grant, and no release ever     |              | oldest first.                      | cycle watchdog. Come with      |
|       | comes for R2. A partition retried  |              |                                    | admit.                         |
|       | on an empty pool was never woken   |              |                                    |                                |
|       | by another partition's free.       |              |                                    |                                |
+-------+------------------------------------+--------------+------------------------------------+--------------------------------+
| DR-4  | A fill read p's mask in cycle 4, a | invariant    | A commit holds the bank inputs     | ``top_commit_offsets``:        |
|       | commit removed way 5 in cycle 5,   | (placement)  | until every op that read the old   | commits at each cycle offset   |
|       | and the fill wrote way 5 with      |              | masks has made its last tag write, | from fills and installs with   |
|       | owner p in cycle 6, outside p's    |              | then switches every mask in one    | the placement checker. Formal  |
|       | mask.                              |              | cycle.                             | placement proof. Come with     |
|       |                                    |              |                                    | bank and ctrl.                 |
+-------+------------------------------------+--------------+------------------------------------+--------------------------------+
| DR-5  | p's partial-write miss W to set S  | 16-cycle     | Two chains: partition and set      | ``top_partial_write_set``:     |
|       | parked until its replay after the  | bound        | releases when a lookup takes       | slot entry time of R with W    |
|       | fill, and p's read R to another    |              | effect, line and ID when the       | ahead of it in the same set.   |
|       | line of S, within p's reserved     |              | response is taken. A replay moves  | Comes with admit.              |
|       | minimum, waited behind W for over  |              | data only and changes neither      |                                |
|       | 130 cycles.                        |              | replacement state nor the counted  |                                |
|       |                                    |              | outcome.                           |                                |
+-------+------------------------------------+--------------+------------------------------------+--------------------------------+
| DR-6  | A waiting partial write whose      | hang         | An error response counts as        | ``top_fetch_error_chain``: DDR |
|       | fetch got SLVERR was answered and  |              | completion for both chains. A      | error on a fetch with a        |
|       | not performed, so requests chained |              | partial write whose fetch failed   | waiting partial write and a    |
|       | behind it waited forever and its   |              | leaves through the WBB with its    | same-set, same-ID successor.   |
|       | freed entry could be reused under  |              | strobes.                           | Comes with miss.               |
|       | a stale predecessor.               |              |                                    | ``memport_errors_*``           |
|       |                                    |              |                                    | (memport testbench, built)     |
|       |                                    |              |                                    | covers the error routing.      |
+-------+------------------------------------+--------------+------------------------------------+--------------------------------+
| DR-7  | Dirty line A was the victim of p's | data (clean  | Completion waited for the MSHRs    | ``top_clean_pending_victim``:  |
|       | pending MSHR. The range clean's    | guarantee)   | busy at the end of the walk, then  | range clean over a dirty       |
|       | walk skipped the pending way, the  |              | for the WBB entries busy then.     | victim of a pending miss,      |
|       | fill moved A to the WBB after the  |              | Replaced by the rule of DR-16.     | memory checked at the          |
|       | walk, and the clean completed      |              |                                    | interrupt.                     |
|       | before that entry's B.             |              |                                    |                                |
+-------+------------------------------------+--------------+------------------------------------+--------------------------------+
| DR-8  | s held all 16 MSHRs of a bank when | lost         | A grant also needs a physically    | ``top_quota_rewrite`` under    |
|       | p's minimum was set to 4. The pool | request,     | free MSHR, the pool is signed,     | saturating traffic. Formal     |
|       | wrapped to -4, p was granted       | invariant    | quota writes apply to new grants,  | quota proof. Come with admit.  |
|       | without a free MSHR, and lowering  |              | and the property is that no grant  |                                |
|       | a maximum below the held count     |              | takes a partition above its        |                                |
|       | broke the cap at once.             |              | maximum.                           |                                |
+-------+------------------------------------+--------------+------------------------------------+--------------------------------+
| DR-9  | Every array over 4,096 bits was    | throughput   | ``hw_ram_1r1w`` maps to            | ``top_hit_throughput``. The    |
|       | mapped to one-port macros, so the  |              | register-file macros (1R1W) or     | macro list of the layout run.  |
|       | response buffer gave at most 0.5   |              | flops, and fill beats are gathered | Come with the top level.       |
|       | lines per cycle and fill beats     |              | into full rows.                    |                                |
|       | needed a write mask.               |              |                                    |                                |
+-------+------------------------------------+--------------+------------------------------------+--------------------------------+
| DR-10 | The hit budget went from response  | latency      | A response with no older same-ID   | ``top_hit_latency``: AR        |
|       | select (cycle 8) to RVALID (cycle  | target       | response outstanding bypasses the  | handshake to first R beat of   |
|       | 9), but a write and read of the    |              | buffer into the R register.        | an unloaded hit. Comes with    |
|       | response buffer takes three edges, |              |                                    | the top level.                 |
|       | giving cycle 11.                   |              |                                    |                                |
+-------+------------------------------------+--------------+------------------------------------+--------------------------------+
| DR-11 | 85% busy needs 150-cycle MSHR      | memory busy  | A 146-cycle budget with the next   | ``top_miss_stride`` at 64,     |
|       | turnaround and the budget left no  | target       | miss woken at the last R beat, an  | 128, 256 and 1,024-byte        |
|       | room for the next lookup (83.7%).  |              | XOR-folded bank index and 16 WBB   | strides, clean and dirty       |
|       | A 256-byte stride used one bank's  |              | entries per bank.                  | victims, each at least 85%     |
|       | MSHRs (22%), and 8 WBB entries per |              |                                    | busy at 128-cycle latency.     |
|       | bank capped dirty fills at 49%.    |              |                                    | Comes with bank and miss.      |
+-------+------------------------------------+--------------+------------------------------------+--------------------------------+
| DR-12 | Partitions A (90% share) and B     | share and    | Above its reserved minimum, a      | ``top_share_90_10``: both      |
|       | (10%) both stream misses with caps | busy targets | partition is granted only while    | shares within 5% and the port  |
|       | of 16. B's misses take MSHRs as    |              | fewer than two of its MSHRs in the | busy. Comes with admit.        |
|       | fast as A's but issue at 3.25      |              | bank wait for the memory port.     | ``memport_shares_rate2``,      |
|       | bytes per cycle, so B holds about  |              |                                    | ``_rate3`` and ``_rate5``      |
|       | 56 of 64 MSHRs and the port is 20% |              |                                    | (memport testbench) check the  |
|       | busy.                              |              |                                    | buckets alone.                 |
+-------+------------------------------------+--------------+------------------------------------+--------------------------------+
| DR-13 | A write merged into an MSHR that   | data         | Such an MSHR sends its line to the | ``top_nonfill_write``: each of |
|       | then installs nothing (superseded, | corruption   | WBB before the write's B: the full | the four cases with a read of  |
|       | its way left the mask, bypass      |              | merged line when memory data was   | the line right after. Comes    |
|       | mode, or a memory error on a       |              | merged, else the written bytes     | with bank and miss.            |
|       | partial write). Its bytes were     |              | with their strobes. While it is    |                                |
|       | dropped while its B reported       |              | outstanding no lookup of its line  |                                |
|       | success, and a later lookup could  |              | issues a memory read.              |                                |
|       | fetch the stale line from memory.  |              |                                    |                                |
+-------+------------------------------------+--------------+------------------------------------+--------------------------------+
| DR-14 | A lookup copied a dirty victim     | data         | The victim's dirty state moves to  | ``top_victim_copy_dirty``:     |
|       | from a pending way's data slot     | corruption   | the new MSHR and the old MSHR's    | copy, write, evict and write   |
|       | into a new MSHR, and the old       |              | victim record is cancelled in the  | back the copy before the old   |
|       | MSHR's fill still wrote the victim |              | same pipeline pass. Maintenance    | fill returns. Comes with bank  |
|       | back later, over newer data        |              | treats an MSHR holding dirty data  | and miss.                      |
|       | written to the copy and written    |              | as a dirty line.                   |                                |
|       | back first.                        |              |                                    |                                |
+-------+------------------------------------+--------------+------------------------------------+--------------------------------+
| DR-15 | A write waited on MSHR m, which    | data         | A released data movement matches   | ``top_wait_rematch``: waiting  |
|       | was superseded. When m released it | corruption   | the line again against tags,       | write, supersede, new miss of  |
|       | the write went around to memory    |              | MSHRs, victim records and WBB, and | the same line, release. Comes  |
|       | while a newer MSHR was fetching    |              | merges, copies or waits there. A   | with bank and miss.            |
|       | the old line, which then installed |              | write goes around only when no     |                                |
|       | without the write.                 |              | copy of the line and no memory     |                                |
|       |                                    |              | read of it is outstanding.         |                                |
+-------+------------------------------------+--------------+------------------------------------+--------------------------------+
| DR-16 | A clean completed while a          | data (clean  | Set ops mark the pending ways they | ``top_clean_supersede``: range |
|       | superseded dirty victim was only   | guarantee)   | pass, and at the end of the walk   | clean while a dirty victim is  |
|       | in the cache: the MSHR busy at the |              | every victim record and every MSHR | handed on by a supersede,      |
|       | end of the walk retired, but its   |              | holding dirty data is marked.      | memory checked at the          |
|       | victim record had moved to a newer |              | Marks move with the record.        | interrupt.                     |
|       | MSHR that was not yet filled.      |              | Completion waits for every marked  |                                |
|       |                                    |              | record to reach the WBB and for    |                                |
|       |                                    |              | those entries and the entries busy |                                |
|       |                                    |              | at the end of the walk to get      |                                |
|       |                                    |              | their B.                           |                                |
+-------+------------------------------------+--------------+------------------------------------+--------------------------------+
| DR-17 | The allocator laid out new masks   | invariant    | Masks are built in partition       | ``top_alloc_overlap`` with     |
|       | from old masks that software had   | (isolation)  | order. Each active partition keeps | overlapping old masks and the  |
|       | written overlapping. Two           |              | its old ways not yet claimed by a  | disjointness assertion.        |
|       | partitions kept the same way, so   |              | lower-numbered partition, up to    |                                |
|       | the result was not disjoint and    |              | its count, and the shortfalls are  |                                |
|       | isolation was lost.                |              | filled from unclaimed ways, lowest |                                |
|       |                                    |              | partition and way first. An        |                                |
|       |                                    |              | assertion checks that the result   |                                |
|       |                                    |              | is disjoint.                       |                                |
+-------+------------------------------------+--------------+------------------------------------+--------------------------------+
| DR-18 | A throttled partition filled the   | latency and  | Per-partition limits and a global  | ``ingress_part_full`` (ingress |
|       | 128-entry request table with       | share        | reserve for latency-class          | testbench, built): flags       |
|       | retried misses and blocked every   | targets      | partitions, signalled to the       | against a reference count,     |
|       | other partition at the AR channel. |              | coherence unit by the registered   | limits and reserve rewritten   |
|       |                                    |              | ``s_axi_part_full`` flags with a   | under traffic.                 |
|       |                                    |              | margin of two. Ingress never       | ``top_part_full`` comes with   |
|       |                                    |              | refuses a presented request        | the top level.                 |
|       |                                    |              | because of its partition.          |                                |
+-------+------------------------------------+--------------+------------------------------------+--------------------------------+
| DR-19 | Dirty line X was the victim of p's | data         | One match order for lookups,       | ``top_source_order``: both     |
|       | pending MSHR while an older WBB    | corruption   | released movements and re-matches: | cases, each with a read after  |
|       | entry of X held stale data. A read |              | tag, victim record, non-installing | the B. Comes with bank and     |
|       | of X could copy the WBB entry, and |              | MSHR, newest WBB entry, nowhere. A | miss.                          |
|       | a full-line write of X that took   |              | miss that finds a victim record    |                                |
|       | its write data left the victim     |              | copies it and cancels the record,  |                                |
|       | record, whose write-back then      |              | full-line writes included.         |                                |
|       | landed after the write's B.        |              |                                    |                                |
+-------+------------------------------------+--------------+------------------------------------+--------------------------------+
| DR-20 | A one-way partition alternated     | hang         | A write that finds its line        | ``top_write_bounce``: the      |
|       | misses to X and Y in one set while |              | pending merges its bytes into the  | sequence above with the        |
|       | a partial write of X waited on X's |              | MSHR's line buffer under a byte    | watchdog and a read after the  |
|       | MSHR. Every X MSHR was superseded  |              | mask, as a target sharing          | B. Comes with bank and miss.   |
|       | before it installed, so the        |              | ``MSHR_TARGETS`` with reads, and a |                                |
|       | released write found another       |              | released write merges into a       |                                |
|       | pending or non-installing MSHR and |              | non-installing MSHR alike. Its B   |                                |
|       | waited again without end.          |              | follows that fill. It waits only   |                                |
|       |                                    |              | when the targets are full.         |                                |
+-------+------------------------------------+--------------+------------------------------------+--------------------------------+
| DR-21 | Partition a, with a maximum share  | share target | A forced drain never issues an     | ``memport_forced_own``         |
|       | of 1/256, streamed full-line write |              | entry charged to the waiting op's  | (memport testbench) and        |
|       | misses over its own dirty lines.   |              | own partition, which waits for its | ``top_drain_share``. Come with |
|       | Its own fills forced its WBB       |              | own tokens. Every forced line is   | the memory port regulator and  |
|       | entries out at about 16 times its  |              | charged, and the debt of lines     | miss.                          |
|       | share, and its bucket stopped at   |              | forced for other operations is     |                                |
|       | the -65,536-byte floor, so the     |              | bounded as DR-35 gives.            |                                |
|       | excess was never repaid.           |              |                                    |                                |
+-------+------------------------------------+--------------+------------------------------------+--------------------------------+
| DR-22 | Partition a left bank 0's WBB full | hang,        | Every WBB entry that another       | ``top_forced_waits``: each     |
|       | of unissued entries with no        | isolation    | operation waits on is issued       | wait against a partition at    |
|       | tokens. A clean's completion, a    |              | whatever the tokens and still      | zero tokens, each ending       |
|       | write-around of partition r and    |              | charged: a full WBB for a fill,    | within 1,000 cycles. Comes     |
|       | r's read waiting for a partial     |              | walker op or write-around, a B     | with the memory port           |
|       | entry's B each waited about        |              | awaited by an MSHR or a released   | regulator, miss and ctrl.      |
|       | 525,000 cycles for a's refill,     |              | movement, and every entry a        |                                |
|       | since only fills and walker ops    |              | completion counts. The             |                                |
|       | forced a drain.                    |              | own-partition exception of DR-21   |                                |
|       |                                    |              | applies. A waiter with no entry it |                                |
|       |                                    |              | may force is passed over and never |                                |
|       |                                    |              | holds up the others.               |                                |
+-------+------------------------------------+--------------+------------------------------------+--------------------------------+
| DR-23 | Partition A (minimum 75%) used the | share target | The minimum bucket refills by      | ``memport_late_start``         |
|       | idle port alone, and every excess  |              | issued lines and an excess issue   | (memport testbench): A alone,  |
|       | line drained its minimum bucket to |              | leaves it unchanged. A guaranteed  | then B, both shares within 5%  |
|       | the floor. When B (25%) started, A |              | issue takes from both buckets.     | from the first window after B  |
|       | got at most 58% of the port in the |              |                                    | starts. Comes with the memory  |
|       | first 8,192-cycle window.          |              |                                    | port regulator.                |
+-------+------------------------------------+--------------+------------------------------------+--------------------------------+
| DR-24 | A miss within p's reserved minimum | 16-cycle     | Fills and urgent lookups alternate | ``top_min_entry_stress``: the  |
|       | waited about 30 cycles behind      | bound        | at the bank input and within a     | four cases, commits at every   |
|       | another partition's back-to-back   |              | contended set, and the oldest      | offset, every sample within 16 |
|       | fills, 45 to 60 when those fills   |              | urgent lookup waits at the input.  | cycles. Comes with admit,      |
|       | were to its set, 17 behind a       |              | The walker's priority slot is one  | bank, miss and ctrl.           |
|       | walker op writing back 16 ways,    |              | cycle in eight and a set op moves  |                                |
|       | and a memory round trip behind a   |              | one way. Fills wait for WBB        |                                |
|       | commit held by a fill waiting for  |              | entries ahead of the input, so a   |                                |
|       | a WBB entry. The stated conditions |              | commit waits only for the          |                                |
|       | excluded none of these. The same   |              | pipeline. The remaining conditions |                                |
|       | gap was found in the fill priority |              | are stated with a cycle budget.    |                                |
|       | at the bank input.                 |              |                                    |                                |
+-------+------------------------------------+--------------+------------------------------------+--------------------------------+
| DR-25 | A clean started during a sweep     | hang         | A waiting maintenance operation    | ``top_sweep_starve``: the      |
|       | waited for the sweep pass, and     |              | runs at the end of the current     | sequence above, the clean done |
|       | commits that moved a way of a      |              | pass, and the commits made         | within two passes.             |
|       | strict partition every 300 cycles  |              | meanwhile are swept in one full    |                                |
|       | kept extending the sweep. The      |              | pass after it. Only a commit that  |                                |
|       | clean never started, and every     |              | removes ways from a strict         |                                |
|       | maintenance register write got     |              | partition asks for a pass.         |                                |
|       | PSLVERR.                           |              |                                    |                                |
+-------+------------------------------------+--------------+------------------------------------+--------------------------------+
| DR-26 | After reset p's line sat in way 12 | isolation    | The invariant carries its          | ``top_isolation_commit``:      |
|       | when software committed disjoint   | invariant    | precondition: disjoint masks and   | commits before the             |
|       | masks that gave way 12 to r. p's   |              | lines, every valid line in its     | precondition holds, sequences  |
|       | next read hit with r idle and      |              | owner's mask (masks unchanged      | compared once it holds.        |
|       | missed with r saturating, and with |              | since the lines were installed, or |                                |
|       | STRICT set it depended on how fast |              | a completed sweep), and no         |                                |
|       | the sweep ran under r's load.      |              | maintenance running.               |                                |
+-------+------------------------------------+--------------+------------------------------------+--------------------------------+
| DR-27 | p had a maximum of 1, and the last | quota        | The wake only pre-selects the      | ``top_wake_max1``: maximum 1,  |
|       | R beat of its MSHR woke p's        | invariant,   | request for the last pick stage.   | the fill held for a WBB entry, |
|       | retried miss. If the grant counted | busy target  | Its grant is checked against the   | targets held by R              |
|       | that MSHR as free, p held two      |              | live counts at dispatch, which     | backpressure, quota checker    |
|       | MSHRs while the fill waited for a  |              | include the free.                  | on. Comes with admit and miss. |
|       | WBB entry. If not, the woken       |              |                                    |                                |
|       | lookup retried and the wake gained |              |                                    |                                |
|       | nothing.                           |              |                                    |                                |
+-------+------------------------------------+--------------+------------------------------------+--------------------------------+
| DR-28 | In a build with 4 WBB entries a    | hang         | A set op handles one selected way  | ``top_walk_dirty_set`` in the  |
|       | clean reached a set with 16 dirty  |              | and one WBB entry, and the walker  | wbb_4 build, under dirty-miss  |
|       | ways. A set op that had to hold an |              | sends the set again until no       | traffic.                       |
|       | entry for every dirty way could    |              | selected way is left. A refused op |                                |
|       | never proceed, and at 16 entries   |              | changes nothing and is helped by   |                                |
|       | it needed the whole WBB free at    |              | the forced drain.                  |                                |
|       | once under fill traffic.           |              |                                    |                                |
+-------+------------------------------------+--------------+------------------------------------+--------------------------------+
| DR-29 | A write hit on a dirty line merged | data         | The window runs to the op's last   | ``top_same_set_data``: each of |
|       | its bytes with no tag or           | corruption   | write of the set's state: a tag,   | those ops followed at spacings |
|       | replacement write, so its window   |              | replacement or data array write, a | 0 to 4 by a read or copy of    |
|       | ended before the data write, and a |              | WBB push or the end of a fill that | the line. Comes with bank and  |
|       | read hit or victim copy of the     |              | installs nothing.                  | miss.                          |
|       | line taken next read the old data. |              |                                    |                                |
|       | A write-around push and the end of |              |                                    |                                |
|       | a fill that installed nothing left |              |                                    |                                |
|       | the same gap in the CAM.           |              |                                    |                                |
+-------+------------------------------------+--------------+------------------------------------+--------------------------------+
| DR-30 | The window property was stated at  | verification | The property is checked at the     | Formal same-set window         |
|       | admission as no two ops of one set |              | bank input: no op is taken while   | property and its SVA on the    |
|       | in the window together. With       |              | an op of its set has not ended its | bank. Comes with bank.         |
|       | withdrawable dispatch a picked op  |              | window.                            |                                |
|       | may wait at the bank input beside  |              |                                    |                                |
|       | a same-set fill taken in that      |              |                                    |                                |
|       | cycle, so the property failed a    |              |                                    |                                |
|       | correct design and missed the bank |              |                                    |                                |
|       | input, where the hazard is.        |              |                                    |                                |
+-------+------------------------------------+--------------+------------------------------------+--------------------------------+
| DR-31 | A dirty line was copied from a     | data (clean  | A marked MSHR that holds dirty     | top_model_clean_copied_dirty   |
|       | victim slot into a new MSHR, the   | guarantee)   | data and installs its line also    | (the sequence above, memory    |
|       | walk of a clean found both ways    |              | writes it to the WBB (the entry is | checked at the interrupt).     |
|       | pending and marked only that MSHR, |              | marked) and installs it clean, and |                                |
|       | and the clean completed while the  |              | completion waits for that entry's  |                                |
|       | copy was still only in the MSHR,   |              | B.                                 |                                |
|       | so memory held the old data at the |              |                                    |                                |
|       | interrupt.                         |              |                                    |                                |
+-------+------------------------------------+--------------+------------------------------------+--------------------------------+
| DR-32 | A fill entered the bank input in   | data         | A fill or walker op taken in the   | top_model_fill_pick_same_cycle |
|       | the cycle admission picked a write | corruption,  | cycle of a same-set pick enters    | (fill and pick of one set at   |
|       | of the same set, when both saw an  | hang         | the window first, and the picked   | every offset 0 to 4). Comes    |
|       | empty window. The write compared   |              | op waits at the bank input without | with admit and bank.           |
|       | against a row read before the      |              | having read any state.             |                                |
|       | fill's install and would have      |              |                                    |                                |
|       | waited on a freed MSHR or written  |              |                                    |                                |
|       | the row back with a pending way    |              |                                    |                                |
|       | and no MSHR.                       |              |                                    |                                |
+-------+------------------------------------+--------------+------------------------------------+--------------------------------+
| DR-33 | A read matched a partial WBB entry | hang         | An MSHR whose source is memory     | top_model_wbb_b_after_compare  |
|       | in its compare, the entry's B      |              | after write-back checks every      | (memory B delayed 0 to 3       |
|       | arrived in that cycle, and the     |              | cycle that no WBB entry holds its  | cycles after the compare).     |
|       | read's MSHR was allocated to wait  |              | line, and a released request's     | Comes with miss.               |
|       | for a B that never came.           |              | wait ends at the first B after its |                                |
|       |                                    |              | match.                             |                                |
+-------+------------------------------------+--------------+------------------------------------+--------------------------------+
| DR-34 | REG_BURST was 1. A (minimum 192,   | share target | Both buckets are max(REG_BURST, 4) | ``memport_reg_burst1`` and     |
|       | maximum 256) and B (64, 256) read  |              | lines deep.                        | ``memport_reg_burst2``: the    |
|       | at one line every two cycles. A's  |              |                                    | two cases, every window within |
|       | minimum bucket held one line and   |              |                                    | 5% of the expected bytes.      |
|       | gained 0.75 line per issue, so     |              |                                    |                                |
|       | refill was lost whenever A sat at  |              |                                    |                                |
|       | the top across an issue it did not |              |                                    |                                |
|       | win, and A got 2,560 lines of a    |              |                                    |                                |
|       | window against 3,072 (2,048 with   |              |                                    |                                |
|       | the class one cycle old). At       |              |                                    |                                |
|       | REG_BURST 2 with both channels     |              |                                    |                                |
|       | busy A got 2,728 against 4,095.    |              |                                    |                                |
+-------+------------------------------------+--------------+------------------------------------+--------------------------------+
| DR-35 | P (minimum 0, maximum 16) had      | share        | Both buckets stop at minus         | ``memport_reg_forced_debt`` (P |
|       | 10,000 lines forced while held.    | target,      | max(REG_BURST, 4) lines and the    | within 5% in the first window  |
|       | Its minimum bucket never refilled  | starvation   | charge below that is forgiven.     | after the rewrite) and         |
|       | at minimum 0, and after P was set  |              | Ordinary issues never reach it.    | ``memport_reg_forced_recover`` |
|       | to 64/256 beside three partitions  |              | The sweep after an automatic apply | (first read within 512 x (B +  |
|       | at 64/256 it got 257 lines of the  |              | has no own partition.              | 1) / MAX cycles of the last    |
|       | first window against 1,024. A      |              |                                    | forced line).                  |
|       | strict partition with maximum 8    |              |                                    |                                |
|       | had 16,384 lines forced by a sweep |              |                                    |                                |
|       | and issued no read for about       |              |                                    |                                |
|       | 1,048,576 cycles. A sweep after an |              |                                    |                                |
|       | automatic apply was said to be     |              |                                    |                                |
|       | started by software.               |              |                                    |                                |
+-------+------------------------------------+--------------+------------------------------------+--------------------------------+
| DR-36 | Sixteen partitions had minimum     | share target | The minimum bucket of a partition  | ``memport_reg_wake_a2``,       |
|       | equal to maximum, P0 at 4/256. P0  |              | that has had no candidate for 64   | ``_a3``, ``_a5``,              |
|       | idled for 16,384 cycles and woke   |              | cycles is held at one line.        | ``memport_reg_wake_b2``,       |
|       | at the start of a window with a    |              | Shorter gaps cut nothing, so a     | ``_b3``, ``_b5``. The steady   |
|       | full minimum bucket, getting 71,   |              | busy partition keeps its           | case at 2/256 is               |
|       | 50 and 33 lines against 64.0, 42.7 |              | guaranteed bytes. The target is    | ``memport_reg_small_share``, a |
|       | and 25.6 at one line every 2, 3    |              | kept as written, and the           | listed known failure.          |
|       | and 5 cycles. Four partitions at   |              | whole-line limit is stated as a    |                                |
|       | 8, 83, 83 and 82 gave the 8/256    |              | known limit.                       |                                |
|       | one up to 15.2% more. The 5%       |              |                                    |                                |
|       | target was narrowed to 240 lines a |              |                                    |                                |
|       | window.                            |              |                                    |                                |
+-------+------------------------------------+--------------+------------------------------------+--------------------------------+
| DR-37 | A (128/256), B (64/256) and C      | verification | The excess is D less the           | ``memport_reg_not_backlogged`` |
|       | (64/256) read at one line every    |              | guaranteed bytes of the backlogged | runs the case above against    |
|       | two cycles, and C had no candidate |              | partitions and less the bytes of   | the corrected model.           |
|       | for one cycle. The expected-share  |              | the others. The MIN/256 reading    |                                |
|       | model left C out of the excess and |              | needs every partition with a       |                                |
|       | expected A 2,560 and B 1,536 where |              | nonzero minimum backlogged.        |                                |
|       | the rule gives 2,048 and 1,024.    |              |                                    |                                |
|       | The performance section promised   |              |                                    |                                |
|       | MIN/256 of the bytes whenever the  |              |                                    |                                |
|       | minima summed to 256.              |              |                                    |                                |
+-------+------------------------------------+--------------+------------------------------------+--------------------------------+
| DR-38 | With the refill applied to groups  | verification | Every bucket is updated in every   | ``memport_reg_rewrite_p64``:   |
|       | of eight partitions in turn, a     |              | cycle. The grouped refill was      | minimum rewritten within a     |
|       | minimum rewritten from 0 to 256    |              | taken out.                         | window, the window split at    |
|       | one cycle before its group's turn  |              |                                    | the write.                     |
|       | multiplied up to 16 earlier issues |              |                                    |                                |
|       | by the new value, and a rewrite    |              |                                    |                                |
|       | from 256 to 0 lost up to 8 lines.  |              |                                    |                                |
|       | A new minimum did not apply from   |              |                                    |                                |
|       | the next issue as stated.          |              |                                    |                                |
+-------+------------------------------------+--------------+------------------------------------+--------------------------------+
| DR-39 | The grouped refill's figures       | verification | The grouped refill and its figures | ``memport_reg_rewrite_p8`` at  |
|       | assumed eight groups, a lag of     |              | were taken out, and the unit       | eight partitions.              |
|       | exactly 1,600 lines gave 1.0%      |              | interfaces describe the port with  |                                |
|       | rather than below 1%, and the unit |              | the regulator.                     |                                |
|       | interfaces still described a       |              |                                    |                                |
|       | memory port without the regulator. |              |                                    |                                |
+-------+------------------------------------+--------------+------------------------------------+--------------------------------+
| DR-40 | Eight backlogged partitions with   | share target | Among the guaranteed candidates,   | ``top_share_8p_rate5_mixed``:  |
|       | MIN equal to MAX at 48, 40, 32,    |              | partitions whose minimum bucket is | worst window 1.5%.             |
|       | 28, 28, 28, 26 and 26 on a memory  |              | more than B less one line go first |                                |
|       | taking one line every five cycles. |              | (Highworth-L2 Specification,       |                                |
|       | The guaranteed round-robin gave    |              | section 8.3).                      |                                |
|       | each partition equal turns, so the |              |                                    |                                |
|       | bucket of the 48/256 partition     |              |                                    |                                |
|       | stayed at its top and lost refill, |              |                                    |                                |
|       | and it got 16.2% against 18.75%.   |              |                                    |                                |
+-------+------------------------------------+--------------+------------------------------------+--------------------------------+
| DR-41 | A latency-class partition hits in  | 16-cycle     | The condition now excludes only    | ``top_min_entry_loaded`` and   |
|       | every bank. Most misses within a   | bound        | older urgent lookups taken after   | ``top_min_entry_bound``:       |
|       | reserved minimum have an older     |              | cycle 2 (Highworth-L2              | misses within a minimum under  |
|       | urgent lookup of their bank not    |              | Specification, section 7.4), since | a latency-class and a          |
|       | taken two cycles before their      |              | the input may take any op before L | streaming tenant, each         |
|       | handshake, so section 7.4 excluded |              | is presented. A count of waiting   | condition judged from port     |
|       | them. Worked through with the      |              | older lookups does not fit (worked | events. The bank checker       |
|       | input's exact data and tag slots,  |              | case in 7.4). The first urgent     | asserts that an urgent lookup  |
|       | the table of 7.4 also failed: a    |              | lookup of another set that can be  | is taken within nine cycles of |
|       | walker op in its slot after a fill |              | taken now goes ahead of a walker   | its presentation.              |
|       | in its turn held L to cycle 13,    |              | op in its priority slot (section   |                                |
|       | and a commit hold begun before L   |              | 5.3). A commit hold begun before   |                                |
|       | was presented lasts until every    |              | L's presentation is a condition.   |                                |
|       | bank's exempt lookup has written   |              |                                    |                                |
|       | its tags.                          |              |                                    |                                |
+-------+------------------------------------+--------------+------------------------------------+--------------------------------+
| DR-42 | Two backlogged partitions at MIN   | share target | An excess write makes its          | ``top_share_2p_rate5_write``:  |
|       | 64, MAX 256 and MIN 32, MAX 96 on  |              | partition owe its next excess turn | worst window 0.2%.             |
|       | a memory taking one line every     |              | on AR, so the excess of both       |                                |
|       | five cycles, with 60% writes. In   |              | channels is split equally          |                                |
|       | the window where only the first    |              | (Highworth-L2 Specification,       |                                |
|       | had dirty victims, its write-backs |              | section 8.3).                      |                                |
|       | took the AW excess while the AR    |              |                                    |                                |
|       | excess was still split equally,    |              |                                    |                                |
|       | and it got 61.2% against 56.25%.   |              |                                    |                                |
+-------+------------------------------------+--------------+------------------------------------+--------------------------------+
| DR-43 | Partition A (PART_BW.MIN 192) and  | share        | Contention became the lead: a      | Not covered by a test with a   |
|       | B (MIN 0) both backlogged at a     | target,      | partition counts only for lines    | MIN 0 partition beside a       |
|       | 128-cycle latency. A's look-ahead  | progress     | owed within four issues that it    | guaranteed one.                |
|       | allowance of six lines stayed      |              | holds no slot for, counting grants | ``top_share_4p_rate3_minmax``  |
|       | above its waiting MSHRs, so A set  |              | still in their lookup, and only    | covers MIN below MAX.          |
|       | contention in every cycle and B    |              | while a lookup of it was taken     |                                |
|       | was held out of the last free      |              | without a grant in the last 16     |                                |
|       | MSHRs of every nearly full bank,   |              | cycles (Highworth-L2               |                                |
|       | far below its 12.5% of D.          |              | Specification, section 7.6).       |                                |
+-------+------------------------------------+--------------+------------------------------------+--------------------------------+
| DR-44 | Partition Q (PART_BW.MIN 64)       | 85% busy     | The fix of DR-43. Q sets the lead  | The miss-stream busy tests     |
|       | misses once every 64 cycles beside | target       | only for 16 cycles after a lookup  | cover the lone stream. The     |
|       | a lone stream at reset shares. Q's |              | of Q is refused, and grants        | light partition beside it is   |
|       | owed count saturated, it never     |              | already taken count toward its     | not tested.                    |
|       | reached its allowance while it     |              | slots.                             |                                |
|       | held an MSHR, and the last quarter |              |                                    |                                |
|       | of every bank stayed idle, leaving |              |                                    |                                |
|       | the stream at about 76% busy.      |              |                                    |                                |
+-------+------------------------------------+--------------+------------------------------------+--------------------------------+
| DR-45 | PART_MSHR.MIN 8 with MAX 4 is      | bound        | None needed. The write gets        | ``ctrl_regs``, whose register  |
|       | accepted, so the reservation can   |              | PSLVERR because MIN must lie       | model expects PSLVERR for MIN  |
|       | never be used and a miss within    |              | between 0 and MAX, and MAX 0 is    | above MAX and for MAX 0.       |
|       | the minimum never gets a slot.     |              | refused too (Highworth-L2          |                                |
|       |                                    |              | Interface, register table).        |                                |
+-------+------------------------------------+--------------+------------------------------------+--------------------------------+
| DR-46 | Minima summing to MSHRS_PER_BANK   | hang         | Not fixed here, because the        | Not covered. Open issue.       |
|       | leave partition Z without a slot.  |              | refusal of such a sum belongs to   |                                |
|       | Its miss X is retried for as long  |              | the control unit's register        |                                |
|       | as the setting lasts, and a hit of |              | checks. Section 7.2 now states     |                                |
|       | partition R that shares X's AXI ID |              | that responses sharing an ID with  |                                |
|       | waits behind it under per-ID       |              | such a miss wait behind it, so     |                                |
|       | order.                             |              | software must keep one MSHR        |                                |
|       |                                    |              | unreserved while a partition       |                                |
|       |                                    |              | without a minimum has traffic.     |                                |
+-------+------------------------------------+--------------+------------------------------------+--------------------------------+
| DR-47 | A minimum is raised while another  | bound        | None needed. The bound of section  | ``top_min_entry_bound`` judges |
|       | partition holds every MSHR of the  |              | 7.4 requires a pool that is not    | its samples by the conditions  |
|       | bank. The new reservation waits    |              | negative and names this case.      | of section 7.4.                |
|       | for an MSHR to free, about 130     |              |                                    |                                |
|       | cycles.                            |              |                                    |                                |
+-------+------------------------------------+--------------+------------------------------------+--------------------------------+
| DR-48 | Four idle partitions each reserve  | wording      | Section 7.6 now excludes the MSHRs | Text only.                     |
|       | one MSHR per bank. A partition     |              | that the pool keeps for other      |                                |
|       | alone then has at most 48 MSHRs,   |              | partitions' unused minima.         |                                |
|       | so the claim that it can keep      |              |                                    |                                |
|       | every MSHR busy was wrong.         |              |                                    |                                |
+-------+------------------------------------+--------------+------------------------------------+--------------------------------+
| DR-49 | A partition with a small share     | wording      | Section 8.6 now states which       | Text only.                     |
|       | saves a burst while idle and       |              | expected counts can miss 5% by the | ``memport_reg_small_share``    |
|       | spends it in the first window, B + |              | bucket swing and which by a        | stays listed.                  |
|       | 4 lines above its figure, which    |              | fraction of a line, over aligned   |                                |
|       | section 8.6 called a fraction of a |              | windows relative to the expected   |                                |
|       | line.                              |              | bytes.                             |                                |
+-------+------------------------------------+--------------+------------------------------------+--------------------------------+
| DR-50 | A lowered PART_MSHR.MAX applies to | wording      | Not changed here, because the      | Not covered. Open issue.       |
|       | grants within four cycles, so a    |              | quota timing belongs to admission  |                                |
|       | checker cannot tell which value    |              | and was not part of this change.   |                                |
|       | was in force for a grant in        |              |                                    |                                |
|       | between.                           |              |                                    |                                |
+-------+------------------------------------+--------------+------------------------------------+--------------------------------+
| DR-51 | After PART_BW.MIN is lowered to 0  | wording      | Section 7.6 now says that O_p is   | Text only.                     |
|       | the partition keeps an owed count  |              | kept, so the partition keeps its   |                                |
|       | of up to four lines, although the  |              | owed lines until they are charged. |                                |
|       | text said its allowance was then   |              |                                    |                                |
|       | 0.                                 |              |                                    |                                |
+-------+------------------------------------+--------------+------------------------------------+--------------------------------+
| DR-52 | A lookup of partition P is picked  | text only    | Behaviour kept and stated. A grant | ``admit_quota_*`` and          |
|       | in cycle t with the maximum of 16  |              | is made at the pick, a raised      | ``admit_random_*``: every      |
|       | in force for that pick, and the    |              | minimum or lowered maximum is in   | grant is checked at its take   |
|       | control unit lowers the maximum to |              | force from the pick that first     | against the minimum and        |
|       | 3 in cycle t. The lookup is taken  |              | uses it, and a grant made before   | maximum of the four cycles     |
|       | in t + 1 in its first cycle at the |              | keeps its take (Highworth-L2       | before. The quota checker      |
|       | input and takes P above 3. A       |              | Specification, sections 7.2 and    | asserts the maximum used by    |
|       | minimum raised in cycle t likewise |              | 7.5). The bound of section 7.4     | the pick.                      |
|       | does not stop a grant made from    |              | already requires a pool that is    |                                |
|       | the pool by the pick of t, which   |              | not negative.                      |                                |
|       | can leave the pool negative.       |              |                                    |                                |
+-------+------------------------------------+--------------+------------------------------------+--------------------------------+
| DR-53 | Latency-class partition L with     | hang while   | Not fixed. The behaviour predates  | none; no test builds the case  |
|       | minimum 1 and an empty pool runs a | the stream   | the changed pick, and A is outside |                                |
|       | stream of hits in bank b, one      | lasts        | the bound of section 7.4 because a |                                |
|       | ready every cycle, and has an      |              | hit holds L's only reserved slot   |                                |
|       | older retried miss A. Every        |              | at A's handshake. A fix would hold |                                |
|       | returned grant is taken by the     |              | back the grants of a partition's   |                                |
|       | next hit, which needs no grant to  |              | younger lookups while one of its   |                                |
|       | be a candidate, one cycle before A |              | retried requests waits, which      |                                |
|       | becomes a candidate, so A is never |              | needs a count of retried requests  |                                |
|       | dispatched with a grant while the  |              | per bank and partition. Listed as  |                                |
|       | stream lasts.                      |              | an open weakness.                  |                                |
+-------+------------------------------------+--------------+------------------------------------+--------------------------------+
| DR-54 | Partition B with minimum 8 in bank | latency      | Not fixed. The class rule of       | ``top_latency_class`` (99th    |
|       | b runs hits at 1.2 lookups per     | target,      | section 7.1 is unchanged by the    | percentile 15 cycles) covers   |
|       | cycle. Its grants return within    | progress of  | changed pick. The bound of section | the measured load only         |
|       | five cycles, so it stays below its | non-urgent   | 7.4 excludes older urgent lookups  |                                |
|       | minimum and every lookup of B is   | requests     | not taken by cycle 2, and the      |                                |
|       | urgent. L's latency-class reads    |              | latency-class target is measured   |                                |
|       | wait behind B's older urgent       |              | with the other partitions at their |                                |
|       | backlog, and no non-urgent request |              | reset minima. Listed as an open    |                                |
|       | of the bank is picked while B's    |              | weakness.                          |                                |
|       | backlog lasts.                     |              |                                    |                                |
+-------+------------------------------------+--------------+------------------------------------+--------------------------------+
| DR-55 | Minima summing to                  | configured   | No change. Section 7.2 states that | ``admit_directed_*`` (a pool   |
|       | ``MSHRS_PER_BANK`` leave partition | behaviour    | such minima stop every partition   | emptied by reserved minima)    |
|       | Z, with no minimum, retried for as |              | without a minimum in that bank.    | and ``top_clean_min_hold``     |
|       | long as they stay. A read of       |              | The request table share of section |                                |
|       | partition R with the same ARID as  |              | 5.2 limits the entries Z can hold, |                                |
|       | Z's miss waits for it under AXI    |              | and the order of responses with    |                                |
|       | order, and Z's retried misses hold |              | one ID is the requester's choice   |                                |
|       | request table entries.             |              | of IDs.                            |                                |
+-------+------------------------------------+--------------+------------------------------------+--------------------------------+
| DR-56 | ``PART_MSHR.MIN`` 8 with ``MAX``   | 16-cycle     | The condition of section 7.4 now   | ``top_min_entry_bound`` judges |
|       | 4. A miss of the partition holding | bound        | requires held plus granted below   | each condition from port       |
|       | 4 slots is within its minimum and  |              | the maximum as well as below the   | events                         |
|       | urgent, but never gets a grant, so |              | minimum. A minimum above the       |                                |
|       | the 16-cycle bound fails.          |              | maximum is not refused by the      |                                |
|       |                                    |              | control unit, which is left as it  |                                |
|       |                                    |              | is.                                |                                |
+-------+------------------------------------+--------------+------------------------------------+--------------------------------+
| DR-57 | Section 7.3 put the pick of a      | text only    | Section 7.4 states that a woken    | ``top_miss_stride_*_clean``    |
|       | woken request in cycle F + 1,      |              | request stands among the normal    | (turnaround with the early     |
|       | while the candidate rule of 7.4    |              | candidates and can be picked in F  | wake), the admission checker's |
|       | made it F + 2. Section 7.5 said no |              | + 1, section 7.5 names             | order assertion in every       |
|       | miss unit signal of a cycle        |              | ``m_port_waiting`` as the second   | admission test                 |
|       | reaches that pick, but the         |              | exception and the reset of the     |                                |
|       | ``m_port_waiting`` level does.     |              | copies, and the second departure   |                                |
|       | Section 7.4 did not say what the   |              | leaves the input idle after a      |                                |
|       | input shows when the second        |              | take.                              |                                |
|       | departure holds after a take.      |              |                                    |                                |
+-------+------------------------------------+--------------+------------------------------------+--------------------------------+
| DR-58 | A range clean over eight dirty     | hang         | Marks are taken from the state in  | the three                      |
|       | lines of a one-bank build, with    |              | the marking cycle. A WBB entry     | ``top_maint_clean_b_*`` tests  |
|       | writes answered 62 cycles after    |              | whose B arrives then is not        | and the mark properties of the |
|       | their last W beat. The last B      |              | marked, and a victim record        | miss unit's checker            |
|       | arrives in the cycle of the        |              | pushed, handed on or copied then,  |                                |
|       | walk-end mark, so the entry leaves |              | the line of an MSHR pushed then    |                                |
|       | for cooling with its mark set and  |              | and a fill op taken then carry the |                                |
|       | MAINT_STATUS.BUSY never clears.    |              | new mark. A mark is also cleared   |                                |
|       |                                    |              | at the entry's release.            |                                |
+-------+------------------------------------+--------------+------------------------------------+--------------------------------+
| DR-59 | A (MIN 192) and B (MIN 64)         | share target | A forced line takes 64 bytes from  | ``top_share_2p_write_backs``   |
|       | backlogged with partial-write      |              | both buckets while its minimum     | (within 0.7% before the fix    |
|       | misses that each evict a dirty     |              | bucket has room (section 8.3). No  | and 0.2% after at the default  |
|       | line. B's entries forced for A's   |              | excess pick is made on one channel | build) and its ``_shared``     |
|       | fills while B's minimum bucket is  |              | in the cycle after the memory      | form, whose partitions share   |
|       | empty are charged as excess, cost  |              | refused an unforced guaranteed     | their sets (within 2.4% before |
|       | B none of its guaranteed bytes and |              | line on the other.                 | the fix and 0.7% after over    |
|       | go ahead of every other write.     |              |                                    | nine seeds), so neither fails  |
|       |                                    |              |                                    | before the fix,                |
|       |                                    |              |                                    | ``memport_forced_min0`` and    |
|       |                                    |              |                                    | the forced-charge property of  |
|       |                                    |              |                                    | the memory port's checker. At  |
|       |                                    |              |                                    | four WBB entries a bank the    |
|       |                                    |              |                                    | case failed for the cause of   |
|       |                                    |              |                                    | DR-70                          |
+-------+------------------------------------+--------------+------------------------------------+--------------------------------+
| DR-60 | The fix of DR-59 as first written: | share target | A forced line whose partition has  | ``memport_forced_min0`` (544   |
|       | Z (MIN 0) beside A (MIN 192). Z's  |              | less than four lines of minimum    | lines a window against 544,    |
|       | forced lines take its minimum      |              | bucket above the bottom leaves     | 672 under the first rule)      |
|       | bucket to its bottom, after which  |              | that bucket alone, takes 64 bytes  |                                |
|       | every forced line is forgiven and  |              | from the maximum bucket and owes   |                                |
|       | owes no AR turn, so Z gets up to   |              | one AR turn, like an unforced      |                                |
|       | 16.7% of D against 12.5%.          |              | excess write.                      |                                |
+-------+------------------------------------+--------------+------------------------------------+--------------------------------+
| DR-61 | P (MIN 1) has a read that another  | starvation   | Section 8.5 now bounds the wait    | text only                      |
|       | partition's request shares, A (MIN |              | only while the requester's forced  |                                |
|       | 255) reads on every issue, and     |              | lines are a fraction of the issues |                                |
|       | cleans force nine of P's dirty     |              | below MIN/256, and says that reads |                                |
|       | lines every 2,000 issues. P's      |              | can also be passed over for up to  |                                |
|       | minimum bucket never reaches one   |              | 15 owed turns.                     |                                |
|       | line, so its read is excess while  |              |                                    |                                |
|       | A is guaranteed and never issues.  |              |                                    |                                |
+-------+------------------------------------+--------------+------------------------------------+--------------------------------+
| DR-62 | After a forced line takes the      | share target | Not fixed. An exact signed O_p was | open, listed as a known issue  |
|       | minimum bucket of Z (MIN 64) from  |              | built and made four share tests    |                                |
|       | 0 to below zero, the share unit's  |              | worse (``top_share_8p_rate2`` 3.3% |                                |
|       | owed count O_p stays at 64 and     |              | to 11.7%), so it was taken out.    |                                |
|       | later shows two owed lines where   |              | Section 7.6 states how O_p departs |                                |
|       | the bucket gives one, so Z takes   |              | from the bucket, by up to four     |                                |
|       | the last free MSHRs of nearly full |              | lines until the refill repays the  |                                |
|       | banks ahead of partitions further  |              | debt. The signed balance of        |                                |
|       | behind.                            |              | section 7.7 is such a count and    |                                |
|       |                                    |              | orders only the WBB entry grants.  |                                |
+-------+------------------------------------+--------------+------------------------------------+--------------------------------+
| DR-63 | Z (MIN 64) spends eight saved      | text         | Section 8.6 gives 2B + 1 lines and | text only, no test checks the  |
|       | lines early in a window and has 16 |              | a threshold of 20 x (2B + 1)       | bound                          |
|       | entries forced near its end, which |              | lines, and the forced-drain row    |                                |
|       | takes its minimum bucket to minus  |              | counts only maximum-bucket debt.   |                                |
|       | B. Its bytes exceed the rule by 16 |              |                                    |                                |
|       | lines against the stated B + 4.    |              |                                    |                                |
+-------+------------------------------------+--------------+------------------------------------+--------------------------------+
| DR-64 | Section 8.6 step 2 still said that | text         | The sentences are corrected in     | text only                      |
|       | every excess write owes an AR      |              | sections 7.6, 8.2, 8.3 and 8.6.    |                                |
|       | turn, the MIN below MAX and        |              |                                    |                                |
|       | forced-entry rows contradicted     |              |                                    |                                |
|       | DR-60, and section 8.2 said that a |              |                                    |                                |
|       | partition that wakes or whose MIN  |              |                                    |                                |
|       | is raised starts at its share.     |              |                                    |                                |
+-------+------------------------------------+--------------+------------------------------------+--------------------------------+
| DR-65 | Eight weighted partitions at       | throughput   | When a take moves the pointer on   | a scratch copy of              |
|       | WEIGHT 1 with hits in one bank.    |              | by one partition, the second stage | ``top_hit_throughput`` with    |
|       | The first version of the           |              | uses a second order, sorted        | its reads over eight           |
|       | oldest-first weighted order waited |              | against the partition after the    | partitions at one bank: 0.779  |
|       | one cycle on every move of the     |              | pointer, instead of waiting. It    | lines per cycle before the     |
|       | round-robin pointer, so the bank   |              | still waits when the pointer moves | change, 0.500 with the first   |
|       | took one lookup every two cycles.  |              | further.                           | version, 0.889 now. Its        |
|       |                                    |              |                                    | ``_weighted_b1`` form, with    |
|       |                                    |              |                                    | each partition in sets of its  |
|       |                                    |              |                                    | own, is listed and gives 0.886 |
|       |                                    |              |                                    | against 0.9, a known failure   |
+-------+------------------------------------+--------------+------------------------------------+--------------------------------+
| DR-66 | Partition p at its maximum of two  | order        | A woken request stands back only   | ``admit_woken_oldest_*``,      |
|       | slots, R its oldest request,       |              | for a ready request that comes     | passing. R takes the freed     |
|       | retried and woken for an MSHR that |              | before it in the order in use.     | MSHR and allocates in F + 6    |
|       | frees in cycle F, and Y a younger  |              |                                    |                                |
|       | ready miss of p in R's group. R    |              |                                    |                                |
|       | stands back for Y in F + 1, Y      |              |                                    |                                |
|       | takes the slot and R waits a       |              |                                    |                                |
|       | loaded miss latency, again at      |              |                                    |                                |
|       | every wake.                        |              |                                    |                                |
+-------+------------------------------------+--------------+------------------------------------+--------------------------------+
| DR-67 | Every minimum 0, q streams misses  | starvation   | Fixed. The retried entries of each | ``admit_pool_turn_*`` at two   |
|       | and holds all 16 MSHRs of a bank,  |              | bank take turns at the pool, in    | builds and                     |
|       | and p has one retried miss R. At   |              | entry order, and while one holds   | ``admit_pool_retry_starve_*``  |
|       | each free, q's fresh miss is       |              | the turn the last pool slot is     | (the retried miss starved      |
|       | picked in F + 1, before R reaches  |              | kept for its partition. Section    | before the fix and now enters  |
|       | the pick in F + 2, and R never     |              | 7.3 states the rule and its bound  | an MSHR within two of the      |
|       | gets a grant, so the responses of  |              | of REQ_ENTRIES - 1 turns.          | stream's allocations),         |
|       | its AXI ID wait behind it.         |              |                                    | ``a_turn_bound``,              |
|       |                                    |              |                                    | ``a_turn_hold`` and the pool   |
|       |                                    |              |                                    | task of ``fv_admit_quota``     |
+-------+------------------------------------+--------------+------------------------------------+--------------------------------+
| DR-68 | Section 7.1 did not say how the    | text,        | Fixed. A take that passes over p   | ``admit_window_lone_*`` and    |
|       | pointer moves when a partition's   | starvation   | while p's request is ready but     | ``top_window_lone*``, which    |
|       | only request is held by the        |              | held by the window reserves that   | fail before the fix, and the   |
|       | same-set window or hidden, so a    |              | request's set in its bank, and the | reservation properties of the  |
|       | lone request of p to a set that q  |              | weighted requests of other         | admission checker              |
|       | streams could be read as starved   |              | partitions to the set wait until   |                                |
|       | or as served.                      |              | the request is taken or leaves the |                                |
|       |                                    |              | weighted class. Section 7.1 states |                                |
|       |                                    |              | the rule and its bound in          |                                |
|       |                                    |              | weighted-class ops of other        |                                |
|       |                                    |              | partitions.                        |                                |
+-------+------------------------------------+--------------+------------------------------------+--------------------------------+
| DR-69 | Section 7.2 said a grant is made   | text         | A grant is decided at the pick and | text only                      |
|       | at the pick and section 7.4 that   |              | counted at the take. Section 7.3   |                                |
|       | it is made at the take. Section    |              | says that no later bound is given. |                                |
|       | 7.3 gave a woken request only F +  |              |                                    |                                |
|       | 2 at the earliest, with no later   |              |                                    |                                |
|       | bound.                             |              |                                    |                                |
+-------+------------------------------------+--------------+------------------------------------+--------------------------------+
| DR-70 | The DR-59 case with four WBB       | share target | Free WBB entries go first to the   | the ``_wbb4`` run of           |
|       | entries a bank, one line every     |              | fills of partitions owed two lines | ``top_share_2p_write_backs``   |
|       | three cycles and a 60-cycle write  |              | by a signed balance, then one,     | (B 96.7% above its share       |
|       | latency. Every entry is reserved   |              | and to the others only when no     | before the fix, 3.0% after)    |
|       | or awaits its B while fills wait,  |              | owed fill of the bank has waited   |                                |
|       | and free entries went to the       |              | for 16 cycles (section 7.7). A     |                                |
|       | lowest MSHR. A's fills waited with |              | fill that waits for an entry makes |                                |
|       | its minimum bucket full and no     |              | its partition backlogged (section  |                                |
|       | candidate at the port, and B took  |              | 8.6).                              |                                |
|       | the port as excess, up to 96.7%    |              |                                    |                                |
|       | above its share. Forced lines were |              |                                    |                                |
|       | 4 to 20 a window.                  |              |                                    |                                |
+-------+------------------------------------+--------------+------------------------------------+--------------------------------+
| DR-71 | G (MIN 192, MAX 256) has reads     | share target | The case is inside section 8.6. G  | ``memport_hold_split``,        |
|       | only and X (MIN 0, MAX 256) writes |              | has a candidate waiting at the     | ``memport_hold_split3`` and    |
|       | only, on a memory that takes one   |              | port in every cycle of each        | ``memport_hold_split_rev``     |
|       | line every two cycles on average   |              | window, so it is backlogged, and D | (31.4% to 31.8% below g before |
|       | and AR and AW in the same cycle.   |              | counts each line taken on either   | the fix, above g after).       |
|       | The hold was set in the cycle      |              | channel. The hold is now set while | ``memport_hold_split_mixed``   |
|       | after a refused guaranteed read,   |              | an unforced guaranteed line is in  | is a listed known failure      |
|       | so X's next write was picked after |              | AxVALID of the other channel, from |                                |
|       | each AR handshake, waited in       |              | two registers, and it stops the    |                                |
|       | AWVALID beside G's next read, and  |              | issue of an excess winner as well  |                                |
|       | was taken with it. G got 51.2% to  |              | as its pick. G gets 77.9% to       |                                |
|       | 52.0% of D against 75%, also with  |              | 85.2%, and the port carries 2.1%   |                                |
|       | the channels swapped and at one    |              | to 4.2% fewer lines in these cases |                                |
|       | line every three cycles.           |              | (section 8.3). With half of X's    |                                |
|       |                                    |              | candidates reads, G gets 74.6% to  |                                |
|       |                                    |              | 75.7% against the 87.5% of the     |                                |
|       |                                    |              | equal split.                       |                                |
+-------+------------------------------------+--------------+------------------------------------+--------------------------------+
| DR-72 | Section 8.3 said that an excess    | text         | Section 8.3 states the hold once,  | ``memport_hold_ar_stall`` (one |
|       | line waits while the memory        |              | as fixed under DR-71, with the     | write taken while AR is        |
|       | refuses a guaranteed line on the   |              | lines that set it, the picks and   | refused for 400 cycles, 200    |
|       | other channel. As built, the hold  |              | issues it stops, the idle channel  | with the issue not held)       |
|       | stopped only the excess pick, in   |              | it can leave and why it always     |                                |
|       | the cycle after each refused       |              | ends.                              |                                |
|       | cycle, and a winner picked earlier |              |                                    |                                |
|       | issued beside the refused line.    |              |                                    |                                |
+-------+------------------------------------+--------------+------------------------------------+--------------------------------+
| DR-73 | Nothing checked the hold. The      | verification | The memory port checker asserts    | the hold properties, each      |
|       | memory port's random,              |              | that each channel's hold is set    | failing under its planted      |
|       | backpressure, error and reset      |              | exactly while an unforced          | fault, and                     |
|       | tests ran at MIN 0, where the hold |              | guaranteed line is in AxVALID of   | ``memport_backpressure_min``   |
|       | never sets, and with the hold      |              | the other, and that no excess pick | (hold set in about 17,000 AR   |
|       | removed every memory port test and |              | or issue is made while it is set.  | and 22,000 AW cycles)          |
|       | top-level share test that passed   |              | A backpressure test runs with      |                                |
|       | before still passed.               |              | every partition at MIN 4.          |                                |
+-------+------------------------------------+--------------+------------------------------------+--------------------------------+
| DR-77 | G (MIN 192, MAX 256) reads new     | share target | While partitions with and without  | ``top_share_min0_writer`` and  |
|       | lines and X (MIN 0, MAX 256) reads |              | a minimum, or a guaranteed and an  | its ``_random`` form           |
|       | or writes full new lines in bypass |              | excess partition (DR-87), both     |                                |
|       | mode, half each, on a memory that  |              | have candidates, an excess line    |                                |
|       | takes one line per credit, gains a |              | waits for an unforced excess line  |                                |
|       | credit every two cycles, keeps two |              | in AxVALID on the other channel,   |                                |
|       | and takes AR first. ARVALID was    |              | and the channels take the excess   |                                |
|       | low in 1,759 of 8,192 cycles, and  |              | in turns (section 8.3). G gets     |                                |
|       | X's excess writes took those       |              | 87.3% and 87.2% of the lines in    |                                |
|       | cycles, because the hold covered   |              | the two windows at seed 195, X     |                                |
|       | only a guaranteed line in AxVALID. |              | 12.6% and 12.9%, and 87.4% and     |                                |
|       | G got 72.2% to 74.0% of the lines  |              | 87.2% with AR or AW drawn at       |                                |
|       | against 87.5%.                     |              | random at seed 196.                |                                |
+-------+------------------------------------+--------------+------------------------------------+--------------------------------+
| DR-78 | The same G and X in the memory     | share target | The turns of DR-77 keep two excess | ``memport_hold_split_mixed``,  |
|       | port alone, on a memory that takes |              | lines from issuing together, and G | a listed known failure         |
|       | AR and AW in one cycle at one line |              | gets 77.0% to 78.0%. Not fixed     |                                |
|       | every two cycles. X's excess read  |              | further: G's 32 MSHRs at a 20- to  |                                |
|       | and write could issue together,    |              | 120-cycle latency leave it without |                                |
|       | and its writes filled the cycles   |              | a read candidate in 5,079 of the   |                                |
|       | without a guaranteed read in       |              | 40,960 window cycles, X's excess   |                                |
|       | ARVALID. G got 74.6% to 75.7%      |              | fills them, and section 8.6 is     |                                |
|       | against 87.5%.                     |              | exact only for partitions with a   |                                |
|       |                                    |              | candidate in every cycle.          |                                |
+-------+------------------------------------+--------------+------------------------------------+--------------------------------+
| DR-79 | X's bypass writes held their MSHRs | share target | An MSHR that installs nothing and  | the wait count assertion of    |
|       | while their fills waited for WBB   |              | holds dirty data counts as waiting | the miss checker in every      |
|       | entries, which waited for the port |              | until its fill has handed the line | top-level test, and            |
|       | behind G's reads. They did not     |              | to the WBB (section 7.6). An       | ``top_share_min0_writer``      |
|       | count as waiting, so neither the   |              | earlier form of the fix of DR-77   |                                |
|       | first share hold condition nor the |              | alone also brought that case       |                                |
|       | slots S_p saw them. X held 1.8 to  |              | within 0.4% of its expected        |                                |
|       | 6.6 MSHRs of a bank on average,    |              | figures, so no test is known to    |                                |
|       | and 34% of G's lookups were        |              | fail without this change.          |                                |
|       | refused.                           |              |                                    |                                |
+-------+------------------------------------+--------------+------------------------------------+--------------------------------+
| DR-80 | Nothing checked the changed rules. | verification | The memory port checker asserts    | every ``memport_*`` and        |
|       | The hold assertions of the memory  |              | each channel's hold against the    | top-level test. The AR hold    |
|       | port checker stated the old hold,  |              | rule of section 8.3, that two      | cause, the single-excess and   |
|       | and no assertion compared the      |              | excess lines never issue in one    | the wait count assertions each |
|       | waiting MSHR counts with the MSHR  |              | cycle under it, and that none      | fired with their rule removed  |
|       | states.                            |              | issues beside an excess line of    | from the RTL in a scratch run, |
|       |                                    |              | the other channel in AxVALID. The  | and the AW hold cause without  |
|       |                                    |              | miss checker asserts every         | the class term of DR-87        |
|       |                                    |              | partition's wait count.            |                                |
+-------+------------------------------------+--------------+------------------------------------+--------------------------------+
| DR-83 | Partition p3 (WEIGHT 1) streams    | starvation   | A weighted-class take also passes  | ``admit_window_lone_busy_*``,  |
|       | hits to set S of bank 0 and p5     |              | over its own partition, so a take  | which fail before the fix      |
|       | (WEIGHT 8) to eight other sets,    |              | of a younger request of p flags a  |                                |
|       | and p4 keeps four hits to its own  |              | request of p that the window       |                                |
|       | set T outstanding besides its read |              | holds. Section 7.1 states the      |                                |
|       | B of S. The pointer reaches p4     |              | rule.                              |                                |
|       | only from p3, whose take has just  |              |                                    |                                |
|       | put S in the window, and p4 then   |              |                                    |                                |
|       | takes a read of T. That take       |              |                                    |                                |
|       | passed over no partition, so B was |              |                                    |                                |
|       | never reserved and never taken.    |              |                                    |                                |
+-------+------------------------------------+--------------+------------------------------------+--------------------------------+
| DR-84 | A request was flagged for one      | starvation   | A request passed over while ready  | ``a_reserve_turn`` of the      |
|       | cycle and only while no            |              | except for the window stays        | admission checker in every     |
|       | reservation stood. Beside the case |              | flagged, whether or not a          | admission test. A form of      |
|       | of DR-83, a partition with WEIGHT  |              | reservation stands, until it holds | ``admit_window_lone`` with the |
|       | 2 that alternates two sets can     |              | the reservation or leaves the      | case's partitions passed       |
|       | take the bank's one reservation    |              | weighted class. Reservations go    | before the fix at one seed, so |
|       | again in each round just before p4 |              | round the flagged entries in entry | no failing test was built      |
|       | is passed over, so B never gets    |              | order from the last holder, so a   |                                |
|       | it.                                |              | flagged request waits for at most  |                                |
|       |                                    |              | REQ_ENTRIES - 1 others. Section    |                                |
|       |                                    |              | 7.1 states the turn and the bounds |                                |
|       |                                    |              | with it.                           |                                |
+-------+------------------------------------+--------------+------------------------------------+--------------------------------+
| DR-85 | A reserved read B presented but    | text,        | A reserved op at the bank input is | ``a_reserve_stays`` of the     |
|       | not taken, because a fill or tag   | starvation   | replaced only by an urgent lookup, | admission checker, which       |
|       | write took the bank input or a     |              | which section 7.1 lists as a       | ``admit_random_b4_p64_e128``   |
|       | commit hold began, could be        |              | departure from the order. Before   | fails with the hold removed. A |
|       | replaced at the input by a         |              | the fix a held op already gave way | form of ``admit_window_lone``  |
|       | weighted op of another partition.  |              | only to a partition nearer the     | that refuses B when first      |
|       | Section 7.1 did not say whether    |              | pointer or an older request of its | presented passed before the    |
|       | that take can pass over p4, and    |              | own partition, whose take does not | fix, so no failing test was    |
|       | its bound did not count such       |              | pass over p4, so the walked case   | built                          |
|       | cycles.                            |              | was not reproduced.                |                                |
+-------+------------------------------------+--------------+------------------------------------+--------------------------------+
| DR-86 | N was a sum of weights without     | text         | N takes the largest weight that    | text only                      |
|       | saying when they count. With B     |              | each partition has while R waits.  |                                |
|       | reserved and N = 9, a write of     |              |                                    |                                |
|       | PART_CTRL(5).WEIGHT = 15 while S   |              |                                    |                                |
|       | drains lets p5 take 15 reads       |              |                                    |                                |
|       | before B, more than the 11 of the  |              |                                    |                                |
|       | bound.                             |              |                                    |                                |
+-------+------------------------------------+--------------+------------------------------------+--------------------------------+
| DR-87 | X at MIN 1 in the case of DR-77.   | share target | The turns apply while two or more  | ``top_share_min1_writer``, its |
|       | The turns applied only beside a    |              | partitions have candidates and one | ``_random`` form,              |
|       | partition with MIN 0, so G's reads |              | of them has a minimum, whatever    | ``memport_split_min1_*`` and   |
|       | filled ARVALID in every cycle and  |              | their classes (section 8.3). A     | the turn properties of the     |
|       | the memory never took AW. X's      |              | class term alone let them lapse on | memory port checker            |
|       | writes then held MSHRs that        |              | a memory that draws AR or AW,      |                                |
|       | counted as waiting (section 7.6),  |              | because G's bucket stays near one  |                                |
|       | X was held in every bank, and G    |              | line and reads as excess in many   |                                |
|       | got 98.8% of the lines at seed 195 |              | cycles, and X then got 5.8% to     |                                |
|       | and 99.2% to 99.4% at seed 197     |              | 8.8% above its share at seeds 196  |                                |
|       | against 87.3%.                     |              | and 198. With the wider turns X is |                                |
|       |                                    |              | 1.9% above its share at seed 198   |                                |
|       |                                    |              | and G 0.3% below, and              |                                |
|       |                                    |              | ``memport_split_min1_drawn`` gives |                                |
|       |                                    |              | 0.1% where the class term gave     |                                |
|       |                                    |              | 22.5%.                             |                                |
+-------+------------------------------------+--------------+------------------------------------+--------------------------------+
| DR-88 | A one-way partition's partial-     | text,        | Such an MSHR counts from the cycle | ``top_one_way_conflict*``,     |
|       | write misses to one set each       | throughput   | its line is complete until the WBB | ``top_supersede`` and the wait |
|       | supersede the last. The superseded |              | takes it, and its read in flight   | count assertion, passing       |
|       | MSHR installs nothing and holds    |              | is not counted (section 7.6).      |                                |
|       | dirty data, and the first text of  |              |                                    |                                |
|       | the DR-79 rule counted it as       |              |                                    |                                |
|       | waiting through its own memory     |              |                                    |                                |
|       | read, so two such misses held the  |              |                                    |                                |
|       | partition's grants in the bank for |              |                                    |                                |
|       | about a read latency.              |              |                                    |                                |
+-------+------------------------------------+--------------+------------------------------------+--------------------------------+
| DR-89 | L (MIN 8) beside X and Y at MIN 0, | text         | No longer applies. The excess hold | text only                      |
|       | on a memory that takes a read and  |              | no longer waits for an excess line |                                |
|       | a write in one cycle and raises    |              | in AxVALID of the other channel,   |                                |
|       | AxREADY two cycles after AxVALID.  |              | so each channel can hold an excess |                                |
|       | Under the excess turns one excess  |              | line at once (section 8.3). The    |                                |
|       | line was in AxVALID at a time, so  |              | case was not run again.            |                                |
|       | the port carried one every three   |              |                                    |                                |
|       | cycles, and the text did not say   |              |                                    |                                |
|       | so.                                |              |                                    |                                |
+-------+------------------------------------+--------------+------------------------------------+--------------------------------+
| DR-90 | G (MIN 192) with ``PART_MSHR.MAX`` | text, share  | A miss refused at its own          | text only                      |
|       | 1 reads new lines beside X (MIN 0) | target       | partition's ``PART_MSHR.MAX``, or  |                                |
|       | on a 60-cycle memory at one line   |              | a request held by its own          |                                |
|       | every two cycles. G moves about    |              | ``PART_REQ_LIMIT``, no longer      |                                |
|       | 415 of the 4,096 lines of a        |              | makes the partition backlogged     |                                |
|       | window, but its refused misses     |              | (section 8.6).                     |                                |
|       | made it backlogged, so section 8.6 |              |                                    |                                |
|       | expected 87.5%.                    |              |                                    |                                |
+-------+------------------------------------+--------------+------------------------------------+--------------------------------+
| DR-91 | R of p7 holds the reservation of   | starvation   | A reservation that stands for 16   | ``admit_window_urgent_*``,     |
|       | set U. A latency-class partition   |              | cycles is late and also holds      | which fail before the fix, and |
|       | reads U one line at a time, each   |              | every urgent lookup of its set,    | ``a_reserve_due_pick`` and     |
|       | take just before a pick at which   |              | and a reservation whose set is     | ``a_reserve_bound`` of the     |
|       | p7 comes first, so R is passed     |              | free is due, so that no other      | admission checker              |
|       | over in every round and keeps the  |              | weighted request of the bank is    |                                |
|       | reservation, and the flagged read  |              | dispatched before its holder. The  |                                |
|       | B of p4 to another set never gets  |              | holder is then taken and the       |                                |
|       | it.                                |              | reservation passes on. Section 7.1 |                                |
|       |                                    |              | states the rules and the bound of  |                                |
|       |                                    |              | one weighted op once the set is    |                                |
|       |                                    |              | free.                              |                                |
+-------+------------------------------------+--------------+------------------------------------+--------------------------------+
| DR-92 | The case of DR-68 with p5's reads  | text         | A flagged R is now taken at most   | ``admit_window_lone_busy_*``,  |
|       | as misses. p5's second read of a   |              | one weighted op after its set is   | whose own takes flag R, check  |
|       | set is released while its first is |              | free, whoever flagged it, so the   | the 2N + 16 bound. No miss     |
|       | still in the window, and p5's own  |              | 2N + 16 bound holds with the       | form was built                 |
|       | take then flags it, so the 2N + 16 |              | own-partition flag. Section 7.1    |                                |
|       | bound counted from the cycle R is  |              | says so.                           |                                |
|       | ready does not apply and its       |              |                                    |                                |
|       | example of 34 ops is not backed in |              |                                    |                                |
|       | that form.                         |              |                                    |                                |
+-------+------------------------------------+--------------+------------------------------------+--------------------------------+
| DR-93 | Input A of DR-91 with no weighted  | starvation   | In the cycle after an urgent       | the ``alone`` forms of         |
|       | traffic in the bank. p6 (LATENCY   |              | lookup of a set is taken, every    | ``admit_window_urgent``, which |
|       | 1) keeps U busy with urgent hits,  |              | request of the bank ready in the   | fail before the fix            |
|       | so the bank makes no               |              | weighted class with that set is    |                                |
|       | weighted-class take, R of p7 is    |              | flagged. Section 7.1 states it.    |                                |
|       | never flagged and no reservation   |              |                                    |                                |
|       | of U ever stands.                  |              |                                    |                                |
+-------+------------------------------------+--------------+------------------------------------+--------------------------------+
| DR-94 | A released data movement of the    | starvation   | A late reservation holds every     | ``a_reserve_blocks`` for other |
|       | latency-class p6 holds the         |              | urgent lookup of its set but its   | partitions. No test of the     |
|       | reservation of U, and the hold     |              | own request, those of the holder's | data movement case was built   |
|       | then covered only urgent lookups   |              | partition included.                |                                |
|       | of other partitions. p6's own hits |              |                                    |                                |
|       | of U kept U busy, the reservation  |              |                                    |                                |
|       | never became due and every other   |              |                                    |                                |
|       | flagged request of the bank waited |              |                                    |                                |
|       | with it.                           |              |                                    |                                |
+-------+------------------------------------+--------------+------------------------------------+--------------------------------+
| DR-95 | A reserved write whose reservation | starvation   | A due reservation holds only the   | the write-slot terms of the    |
|       | is due cannot be loaded while      |              | weighted class. A reservation held | admission checker's            |
|       | urgent writes of another bank wait |              | by a write holds nothing in a      | reservation state. No failing  |
|       | at their input and keep the write  |              | cycle after one in which an urgent | test was built                 |
|       | slot. The due hold then stopped    |              | write of another bank waited or    |                                |
|       | every op of its bank,              |              | asked for the slot. Such a write   |                                |
|       | latency-class and reserved-minimum |              | is not bounded while that lasts,   |                                |
|       | lookups included.                  |              | as any weighted write is not       |                                |
|       |                                    |              | (section 7.4).                     |                                |
+-------+------------------------------------+--------------+------------------------------------+--------------------------------+
| DR-96 | The first form of this rule held   | latency      | Urgent lookups are held only by a  | ``top_latency_class`` (15      |
|       | urgent lookups of a reserved set   | target, text | late reservation of their set, and | cycles at seed 114) and the    |
|       | at once and held every urgent      |              | section 7.4 names only that as a   | reserved-minimum checker       |
|       | lookup of a bank while a           |              | condition. An urgent lookup held   |                                |
|       | reservation was due.               |              | by a late reservation waits behind |                                |
|       | ``top_latency_class`` then gave a  |              | its holder, which waits behind     |                                |
|       | 99th percentile of 17 cycles       |              | urgent lookups of other sets, so a |                                |
|       | against 16, a weighted stream of   |              | bank input filled by urgent        |                                |
|       | p7 beside hits of p6 to one set    |              | lookups of other sets at every     |                                |
|       | cost p6 a drain and a window per   |              | pick keeps it waiting. This is     |                                |
|       | round (19 cycles), and the section |              | listed in the known issues.        |                                |
|       | 7.4 condition excluded nearly      |              |                                    |                                |
|       | every miss of a bank with a        |              |                                    |                                |
|       | reservation.                       |              |                                    |                                |
+-------+------------------------------------+--------------+------------------------------------+--------------------------------+
| DR-97 | A weighted write of p7 to set S of | hang         | Fixed. In a cycle after one in     | ``admit_write_slot_*``, whose  |
|       | bank 0 never gets the write slot   |              | which an urgent write of another   | held and stream forms both     |
|       | while urgent writes of p6 queue at |              | bank was at its input, the         | fail before the fix, and the   |
|       | bank 1, because urgent writes are  |              | weighted class passes over the     | window test of the case, which |
|       | served first and one waiting at    |              | writes of the bank, and a          | passes at seeds 236 and 237    |
|       | its input keeps the slot. While    |              | reservation held by a write holds  | (worst W 34 cycles)            |
|       | that write is the first candidate  |              | nothing. When the slot has been    |                                |
|       | of the weighted class nothing of   |              | closed to the bank through 16      |                                |
|       | that class is loaded, so the class |              | cycles with a weighted write       |                                |
|       | stops and the write keeps the      |              | ready, the bank claims the slot,   |                                |
|       | reservation. In 6,000 cycles at    |              | and no other bank loads a write    |                                |
|       | the mended rule bank 0 answered 8  |              | until a write of the claiming bank |                                |
|       | reads of p3, 16 of p5 and 9 of p1, |              | is taken (section 7.1). Section    |                                |
|       | and neither the write nor a        |              | 7.4 names the claim as a condition |                                |
|       | flagged read B of p4 was answered. |              | for an urgent write.               |                                |
|       | The class also stops when the      |              |                                    |                                |
|       | write holds no reservation, as it  |              |                                    |                                |
|       | did before the change.             |              |                                    |                                |
+-------+------------------------------------+--------------+------------------------------------+--------------------------------+
| DR-98 | Section 8.3 says that an excess    | text         | Fixed in section 8.3, which now    | the checker property of the    |
|       | winner dropped because its         |              | states the rule that the design    | give-back. Found by reading    |
|       | partition has no maximum tokens    |              | and its checker follow: every      | the design                     |
|       | keeps its turn spent. The memory   |              | unissued excess winner that a      |                                |
|       | port gives back the turn of every  |              | forced or guaranteed pick replaces |                                |
|       | unissued excess winner that a      |              | gets its turn back.                |                                |
|       | forced or guaranteed pick          |              |                                    |                                |
|       | replaces. X (MIN 0, MAX 8) wins    |              |                                    |                                |
|       | the AR excess turn, a forced write |              |                                    |                                |
|       | of X then empties its maximum      |              |                                    |                                |
|       | bucket, and G's guaranteed read    |              |                                    |                                |
|       | loads next. X gets its turn back   |              |                                    |                                |
|       | and is picked before the partition |              |                                    |                                |
|       | after it once its bucket holds a   |              |                                    |                                |
|       | line.                              |              |                                    |                                |
+-------+------------------------------------+--------------+------------------------------------+--------------------------------+
| DR-   | Two partitions at MIN 0, as at the | share target | Open. The channels stay            | none                           |
| 100   | reset settings, one reading and    |              | independent there so that the      |                                |
|       | one writing, on a memory that      |              | port's rate at the reset settings  |                                |
|       | takes AR first. No partition with  |              | is unchanged, and section 8.6      |                                |
|       | candidates has a minimum, so the   |              | states how the AW excess is split. |                                |
|       | channels are picked independently, |              | Found by reasoning and not run.    |                                |
|       | and the writer gets the cycles in  |              |                                    |                                |
|       | which ARVALID is low rather than   |              |                                    |                                |
|       | half of the excess.                |              |                                    |                                |
+-------+------------------------------------+--------------+------------------------------------+--------------------------------+
| DR-   | G (MIN 192) reading beside X (MIN  | share target | Open. Section 8.6 is exact only    | ``memport_hold_split_mixed``   |
| 101   | 0) that half reads and half        |              | for partitions with a read         | is a listed known failure      |
|       | writes, on a memory that takes AR  |              | candidate in every cycle.          |                                |
|       | and AW in one cycle. G has no read |              | Restoring the hold on an excess    |                                |
|       | candidate in about an eighth of    |              | line in AxVALID brings back the    |                                |
|       | the cycles, and an excess line of  |              | delay of DR-102.                   |                                |
|       | X can now wait in AxVALID on each  |              |                                    |                                |
|       | channel, so X fills those cycles   |              |                                    |                                |
|       | with two lines at a time. G gets   |              |                                    |                                |
|       | 74.5% to 77.2% of the port against |              |                                    |                                |
|       | 87.5%, where it got 77.0% to 78.0% |              |                                    |                                |
|       | while one excess line at a time    |              |                                    |                                |
|       | was in AxVALID.                    |              |                                    |                                |
+-------+------------------------------------+--------------+------------------------------------+--------------------------------+
| DR-   | Every partition at MIN 4 with      | throughput   | The excess hold waits only for a   | ``memport_backpressure_min``   |
| 102   | reads and writes on a memory that  |              | guaranteed line in AxVALID and for |                                |
|       | raises each ready in 20% to 30% of |              | the other channel's turn (section  |                                |
|       | cycles                             |              | 8.3). The port then carries 8,679  |                                |
|       | (``memport_backpressure_min``,     |              | lines and the longest read wait is |                                |
|       | seed 19). Channel turns keyed on a |              | 3,638 cycles, against 3,440 before |                                |
|       | minimum apply in nearly every      |              | the change.                        |                                |
|       | cycle there. With an excess line   |              |                                    |                                |
|       | in AxVALID also holding the other  |              |                                    |                                |
|       | channel, one excess line moved per |              |                                    |                                |
|       | handshake, the port carried 7,733  |              |                                    |                                |
|       | lines in 30,000 cycles against     |              |                                    |                                |
|       | 8,730 before the change, and a     |              |                                    |                                |
|       | read waited 4,069 cycles against   |              |                                    |                                |
|       | the testbench's limit of 4,000.    |              |                                    |                                |
+-------+------------------------------------+--------------+------------------------------------+--------------------------------+
| DR-   | A (MIN 192) beside B (MIN 0), both | share target | Fixed in section 8.3. An excess    | ``top_share_min0_write_backs`` |
| 103   | with partial-write misses to       |              | read picked while no other         | at seeds 260, 262, 264, 268,   |
|       | shared sets that read their line   |              | partition had an excess read       | 271 and 273                    |
|       | and write back a dirty victim, on  |              | candidate makes its partition owe  |                                |
|       | a memory that takes one line every |              | an AR turn while the channels take |                                |
|       | three cycles and draws AR or AW. B |              | turns, and such a pick pays none.  |                                |
|       | got 5.2% to 9.3% more than its     |              | In the worst window of seed 271, A |                                |
|       | expected bytes in one window at    |              | and B then issue 326 and 355       |                                |
|       | four of six seeds. In the worst    |              | excess lines. At the six seeds B   |                                |
|       | window of seed 271, A issued 162   |              | is at most 4.9% above its expected |                                |
|       | excess reads and 155 excess writes |              | bytes (seed 260) and A within      |                                |
|       | and B 183 excess reads and 183     |              | 0.7%. The rest of B's lead at seed |                                |
|       | writes, so B led A by 49 excess    |              | 260 is owed turns lost at the      |                                |
|       | lines. A had no read candidate in  |              | limit of 15 (25 in its worst       |                                |
|       | 531 cycles of that window, and B   |              | window).                           |                                |
|       | won 55 AR excess picks in which no |              |                                    |                                |
|       | other partition had an excess read |              |                                    |                                |
|       | candidate. The owed count kept no  |              |                                    |                                |
|       | record of those picks, so A never  |              |                                    |                                |
|       | got them back.                     |              |                                    |                                |
+-------+------------------------------------+--------------+------------------------------------+--------------------------------+
| DR-   | DR-103 on a memory that takes AR   | share target | Open. Three holds of the AR excess | none registered                |
| 105   | first. B gets about twice its      |              | were tried and none is kept. Held  |                                |
|       | expected bytes and A 15% to 17%    |              | while a forced write is in         |                                |
|       | less, at every seed and with or    |              | AWVALID, B was 48% to 60% above    |                                |
|       | without the fix of DR-103 (B 110%  |              | and seed 271 of DR-103 went to     |                                |
|       | to 119% above at seeds 260 and 271 |              | 5.8%. Held while any write is in   |                                |
|       | with it). In a window of seed 260, |              | AWVALID, B was 19% to 24% above,   |                                |
|       | A has no read candidate in 5,892   |              | but the port's rate in             |                                |
|       | of 8,192 cycles, because its fills |              | ``memport_forced_min0`` halved     |                                |
|       | wait for WBB entries whose writes  |              | (1,024 lines a window against      |                                |
|       | the memory takes only while        |              | 2,048). Held from a read taken     |                                |
|       | ARVALID is low. B's excess reads   |              | past a waiting write until that    |                                |
|       | keep ARVALID high, with 634 AR     |              | write is taken, B stayed 112%      |                                |
|       | excess picks in which no other     |              | above and a read of                |                                |
|       | partition had an excess read       |              | ``memport_backpressure_min``       |                                |
|       | candidate. B owes 323 turns for    |              | waited more than 4,000 cycles.     |                                |
|       | its writes in that window and pays |              | Found by running the test of       |                                |
|       | 14, so its count stays at the      |              | DR-103 with the AR-first memory.   |                                |
|       | limit of 15. A's minimum bucket    |              |                                    |                                |
|       | overflows while it cannot issue,   |              |                                    |                                |
|       | so A also misses its guaranteed    |              |                                    |                                |
|       | bytes.                             |              |                                    |                                |
+-------+------------------------------------+--------------+------------------------------------+--------------------------------+
| DR-   | ``top_min_entry_bound`` (seed 161) | throughput   | An urgent take flags only when the | ``top_min_entry_bound``,       |
| 110   | missed its load check once an      |              | bank took no weighted-class op in  | failing before the fix, and    |
|       | urgent take flagged the weighted   |              | the 16 cycles before it, because   | the ``alone`` forms of         |
|       | requests of its set (DR-93). The   |              | while the class takes ops its own  | ``admit_window_urgent`` for    |
|       | streaming tenant held at most 9    |              | passes flag a waiting request      | DR-93                          |
|       | memory reads in one bank against   |              | (section 7.1). At seed 161 the     |                                |
|       | the 10 asked, and 12 before. Each  |              | tenant then holds up to 10 reads   |                                |
|       | urgent take flagged every ready    |              | in one bank, just enough for the   |                                |
|       | weighted request of its set, so    |              | check, and the slowest qualifying  |                                |
|       | the run formed 762 reservations    |              | miss enters its MSHR in 13 cycles. |                                |
|       | over the four banks against 575,   |              |                                    |                                |
|       | and the due picks of bank 0        |              |                                    |                                |
|       | stopped its weighted class in      |              |                                    |                                |
|       | 2,119 of 9,141 cycles. The         |              |                                    |                                |
|       | tenant's lookups fell from 2,075   |              |                                    |                                |
|       | to 1,790 and its memory reads from |              |                                    |                                |
|       | 1,571 to 1,446, while late holds   |              |                                    |                                |
|       | stood in only 47 cycles. Without   |              |                                    |                                |
|       | the urgent-take flag the tenant    |              |                                    |                                |
|       | reached 11 reads, and without the  |              |                                    |                                |
|       | due hold 12.                       |              |                                    |                                |
+-------+------------------------------------+--------------+------------------------------------+--------------------------------+
| DR-   | The write slot claim of DR-97      | latency      | Accepted. A claim needs 16 cycles  | text only. No test measures    |
| 111   | delays the writes of the other     |              | in which the slot stayed closed to | the wait of an urgent write    |
|       | banks. While bank 0 claims the     |              | a waiting weighted write, and it   | behind a claim                 |
|       | slot for a weighted write of p7,   |              | ends with one write of the         |                                |
|       | an urgent write of p6 to bank 1 is |              | claiming bank. Section 7.4 names a |                                |
|       | not loaded until a write of bank 0 |              | claim of another bank as a         |                                |
|       | is taken, which follows the order  |              | condition of the bound for a       |                                |
|       | of bank 0.                         |              | write.                             |                                |
+-------+------------------------------------+--------------+------------------------------------+--------------------------------+


3 Status of the Covering Tests
==============================

The rows below have their covering tests in the test lists, and ``make
test`` runs them on every landing. DR-11 and DR-24 are measured by the
target tests named in the table. The latency-class tests belong to no row,
and of them only ``top_latency_class_b2`` is a listed known failure.

+--------------------------------------------+------------------------------------------------+
| Rows                                       | Status                                         |
+============================================+================================================+
| DR-1 to DR-5, DR-8 to DR-11, DR-13 to      | covering tests built and passing               |
| DR-15, DR-18 to DR-20, DR-24, DR-27, DR-29,|                                                |
| DR-32, DR-33                               |                                                |
+--------------------------------------------+------------------------------------------------+
| DR-6                                       | ``top_fetch_error_chain`` and the memory port  |
|                                            | error tests built and passing                  |
+--------------------------------------------+------------------------------------------------+
| DR-30                                      | the window assertion of the bank checker runs  |
|                                            | in every top-level test, and the formal proof  |
|                                            | passes to depth 16                             |
+--------------------------------------------+------------------------------------------------+
| DR-7, DR-16, DR-25, DR-26, DR-28, DR-31    | covering tests built and passing               |
+--------------------------------------------+------------------------------------------------+
| DR-12, DR-21, DR-23                        | ``top_share_90_10``, ``memport_forced_own``    |
|                                            | and ``memport_late_start`` built and passing   |
+--------------------------------------------+------------------------------------------------+
| DR-22                                      | ``top_forced_waits`` and                       |
|                                            | ``top_forced_waits_alone`` built and passing   |
+--------------------------------------------+------------------------------------------------+
| DR-34 to DR-39                             | ``memport_reg_*`` built and passing, apart     |
|                                            | from ``memport_reg_small_share``, the          |
|                                            | whole-line case of DR-36, which is a listed    |
|                                            | known failure                                  |
+--------------------------------------------+------------------------------------------------+
| DR-40, DR-42                               | ``top_share_8p_rate5_mixed`` and               |
|                                            | ``top_share_2p_rate5_write`` built and passing |
+--------------------------------------------+------------------------------------------------+
| DR-41                                      | ``top_min_entry_loaded`` and                   |
|                                            | ``top_min_entry_bound`` built and passing,     |
|                                            | and the wait assertion of the bank checker     |
|                                            | runs in every top-level test                   |
+--------------------------------------------+------------------------------------------------+
| DR-52, DR-56, DR-57                        | covering tests built and passing               |
+--------------------------------------------+------------------------------------------------+
| DR-53, DR-54                               | not fixed and not covered, listed as open      |
|                                            | weaknesses                                     |
+--------------------------------------------+------------------------------------------------+
| DR-55                                      | covering tests built and passing               |
+--------------------------------------------+------------------------------------------------+
| DR-17                                      | the allocation engine's unit tests lay out     |
|                                            | masks from overlapping old masks               |
|                                            | (``alloc_overlap_w16_p64`` and every           |
|                                            | ``alloc_*`` test from the reset masks) against |
|                                            | their own layout model, and the bound          |
|                                            | disjointness assertion runs in each.           |
|                                            | ``top_alloc_overlap`` passes at the top level  |
+--------------------------------------------+------------------------------------------------+
| DR-43, DR-44                               | ``top_share_8p_rate2`` and                     |
|                                            | ``top_share_8p_join`` built and passing. No    |
|                                            | test puts a partition with MIN 0, or a light   |
|                                            | partition, beside a guaranteed one             |
+--------------------------------------------+------------------------------------------------+
| DR-45, DR-47                               | ``ctrl_regs`` and ``top_min_entry_bound``      |
|                                            | built and passing                              |
+--------------------------------------------+------------------------------------------------+
| DR-46, DR-50                               | open, no covering test                         |
+--------------------------------------------+------------------------------------------------+
| DR-48, DR-49, DR-51                        | text only                                      |
+--------------------------------------------+------------------------------------------------+
| DR-58, DR-60                               | covering tests built and passing               |
+--------------------------------------------+------------------------------------------------+
| DR-59                                      | ``memport_forced_min0`` and the forced-charge  |
|                                            | property pass. ``top_share_2p_write_backs``    |
|                                            | and ``top_share_2p_write_backs_shared`` pass   |
|                                            | but did not fail before the fix                |
+--------------------------------------------+------------------------------------------------+
| DR-70                                      | ``top_share_2p_write_backs_wbb4`` built and    |
|                                            | passing, and                                   |
|                                            | ``top_share_2p_write_backs_shared_wbb4`` is a  |
|                                            | listed known failure                           |
+--------------------------------------------+------------------------------------------------+
| DR-61, DR-63, DR-64, DR-69                 | text only                                      |
+--------------------------------------------+------------------------------------------------+
| DR-62                                      | open, no covering test                         |
+--------------------------------------------+------------------------------------------------+
| DR-65                                      | fixed. ``top_hit_throughput_weighted_b1``      |
|                                            | builds it and is a listed known failure        |
+--------------------------------------------+------------------------------------------------+
| DR-66                                      | ``admit_woken_oldest_*`` built and passing     |
+--------------------------------------------+------------------------------------------------+
| DR-67                                      | ``admit_pool_turn_*`` and                      |
|                                            | ``admit_pool_retry_starve_*`` built and        |
|                                            | passing                                        |
+--------------------------------------------+------------------------------------------------+
| DR-68                                      | fixed. ``admit_window_lone_*`` and             |
|                                            | ``top_window_lone*`` built and passing         |
+--------------------------------------------+------------------------------------------------+
| DR-71                                      | ``memport_hold_split``,                        |
|                                            | ``memport_hold_split3`` and                    |
|                                            | ``memport_hold_split_rev`` built and passing.  |
|                                            | ``memport_hold_split_mixed`` is a listed known |
|                                            | failure                                        |
+--------------------------------------------+------------------------------------------------+
| DR-72, DR-73                               | ``memport_hold_ar_stall``,                     |
|                                            | ``memport_backpressure_min`` and the hold      |
|                                            | properties of the memory port checker built    |
|                                            | and passing                                    |
+--------------------------------------------+------------------------------------------------+
| DR-77, DR-79, DR-80                        | ``top_share_min0_writer``, its ``_random``     |
|                                            | form and the checker assertions built and      |
|                                            | passing                                        |
+--------------------------------------------+------------------------------------------------+
| DR-78                                      | ``memport_hold_split_mixed`` is a listed known |
|                                            | failure                                        |
+--------------------------------------------+------------------------------------------------+
| DR-87                                      | ``top_share_min1_writer``, its ``_random``     |
|                                            | form and ``memport_split_min1_*`` built and    |
|                                            | passing                                        |
+--------------------------------------------+------------------------------------------------+
| DR-83 to DR-86                             | fixed. ``admit_window_lone_busy_*`` and the    |
|                                            | reservation properties of the admission        |
|                                            | checker built and passing. No test that fails  |
|                                            | before the fix was built for DR-84 or DR-85    |
+--------------------------------------------+------------------------------------------------+
| DR-88                                      | ``top_one_way_conflict*``, ``top_supersede``   |
|                                            | and the wait count assertion built and passing |
+--------------------------------------------+------------------------------------------------+
| DR-89, DR-90                               | text only                                      |
+--------------------------------------------+------------------------------------------------+
| DR-91, DR-93                               | fixed. ``admit_window_urgent_*`` built and     |
|                                            | passing, failing before the fix                |
+--------------------------------------------+------------------------------------------------+
| DR-92, DR-94, DR-95                        | fixed, no failing test built                   |
+--------------------------------------------+------------------------------------------------+
| DR-96                                      | ``top_latency_class`` passing                  |
+--------------------------------------------+------------------------------------------------+
| DR-97                                      | fixed. ``admit_write_slot_*`` and              |
|                                            | ``top_window_write_slot*`` built and passing,  |
|                                            | failing before the fix                         |
+--------------------------------------------+------------------------------------------------+
| DR-98                                      | text and checker                               |
+--------------------------------------------+------------------------------------------------+
| DR-100                                     | open, no covering test                         |
+--------------------------------------------+------------------------------------------------+
| DR-101                                     | ``memport_hold_split_mixed`` is a listed known |
|                                            | failure                                        |
+--------------------------------------------+------------------------------------------------+
| DR-102                                     | ``memport_backpressure_min`` built and passing |
+--------------------------------------------+------------------------------------------------+
| DR-103                                     | fixed. ``top_share_min0_write_backs`` passing  |
|                                            | at six seeds                                   |
+--------------------------------------------+------------------------------------------------+
| DR-105                                     | open. ``top_share_min0_write_backs_ar_first``  |
|                                            | is a listed known failure                      |
+--------------------------------------------+------------------------------------------------+
| DR-110                                     | fixed. ``top_min_entry_bound`` passing,        |
|                                            | failing before the fix                         |
+--------------------------------------------+------------------------------------------------+
| DR-111                                     | text only                                      |
+--------------------------------------------+------------------------------------------------+
