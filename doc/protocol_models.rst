=================================
Highworth-L2 Protocol Models
=================================

1 Design
========

Two Murphi models check the protocol between the request table, the bank
pipeline, the miss handling unit (MSHRs and write-back buffer) and the memory
port before their RTL is written. They are checked with rumur. Both describe
one bank at the smallest size at which requests collide, and both carry the
rules of section 7, which the specification must state.

The message model (``model/hw_l2_msgs.m``) treats every lookup, fill, memory
transfer and walker step as one atomic message. It covers supersede, victim
copy, waits, retries, write-around, a mask change and a clean of the cache.
The pipeline model (``model/hw_l2_pipe.m``) runs the same bank cycle by cycle
through the hit pipeline of Highworth-L2 Specification, section 13.2, with the tag and
replacement rows, the MSHR and WBB compares and the same-set window, and with
no stall or bypass beyond those stated in section 7.

Data is a version number per line. Every write performed on a line raises the
line's version by one, and a ghost records the newest version acknowledged by
a B response. Idle fields are undefined, so they do not multiply the states.

2 Message Model
===============

2.1 Size
--------

The message model is built at the size below.

============================  =======  ==============================================
Item                          Value    Note
============================  =======  ==============================================
Sets                          1        every lookup meets the same set
Ways                          2        partition 0 has both, partition 1 way 1
Lines                         3        symmetric (scalarset)
Partitions                    2        partition 1 only reads
MSHRs                         2        two read targets each
Write-back buffer entries     1
Request table entries         2
Writes in one run             2        keeps versions finite
Mask changes in one run       1        way 1 leaves partition 0 or partition 1
Clean operations in one run   1        whole cache, started at any time
============================  =======  ==============================================

2.2 Behaviour
-------------

A request is accepted with its partition as its ID. When both of its chains
(Highworth-L2 Specification, section 6.1) are released at acceptance it is looked
up at once, otherwise it stays in the table until they are. A lookup is a hit,
a merge or wait on a live MSHR, a wait on a superseded MSHR that holds write
data, or a miss. A miss needs a free MSHR (the grant) and is retried while
none is free. It reserves a way by SRRIP within the mask, superseding a pending
way's MSHR, and gets its line from a victim slot, a full WBB entry, a partial
WBB entry after its B, or memory.

Memory reads are issued on AR and answered in any order across MSHRs. A read
response that arrives for an MSHR that is not waiting for it is an error.
The WBB entry is written to memory and answered by B at any time. The victim
leaves to the WBB before the fill, and the fill installs, drops or sends the
line to the WBB as section 7 states, answers the targets and releases the
waiting requests. A released request repeats the line match without touching
replacement state.

2.3 Left out
------------

Memory errors, full-line writes (only partial writes are modelled), invalidate
and clean by set, way, range or partition, the sweeper, quotas other than the
free-MSHR condition, the per-ID response order across lines in ingress, SECDED,
and more than one set. A request table of three entries was run for 190 s on
four threads (21 million states, no error) and cut, so the committed model
has two.

3 Pipeline Model
================

3.1 Size and stages
-------------------

The pipeline model has one set, two ways, three lines, one partition with
both ways, two MSHRs, one WBB entry, three request table entries and at most
two writes. Its stages are listed below.

=======  ==============  ==============================================================
Stage    Cycle           Action
=======  ==============  ==============================================================
0        2               admission pick, the set enters the window
1        3               tag and replacement address, fills enter here
2        4               tag and replacement row read (no bypass)
3        5               way compare, MSHR and WBB compare
4        6               tag row, replacement row, MSHR, WBB and data writes, response
=======  ==============  ==============================================================

One rule is one clock cycle. In each cycle it chooses whether admission picks a
request, whether a ready fill enters the bank input, which memory read response
arrives and whether the WBB entry gets its B. Memory reads are issued as soon
as they are allowed. The window holds every op from stage 0 to stage 4. A
stage 4 op writes the tag row and the replacement row whole, as read in stage
2, when it changes them.

3.2 Left out
------------

Walker ops, mask changes, a second partition, more than one set (so the data
array port and the window's set compare are not exercised), memory errors and
full-line writes.

4 Properties
============

Both models check the properties below. A message that a state does not
expect (a read response for an idle MSHR, a fill whose way is no longer
reserved, a pending way without its MSHR) stops the run as an error.

======================================  ==================================================================
Property                                Check
======================================  ==================================================================
Data, reads                             a read returns at least the version acknowledged when it was accepted
Data, writes                            a write merges only into a copy that holds the latest version
Data, memory                            a partial write merged in memory finds the version it was built on
Data, clean                             at completion, memory holds every version acknowledged before the start
Data, copies                            a clean or dirty line in the array holds the latest version
Ownership, not lost                     the latest version is in memory or in a dirty copy
Ownership, one owner                    at most one dirty copy holds the latest version
Ownership, memory order                 memory never receives an older version after a newer one
Ownership, reads                        no installing memory read of a line is in flight with its WBB entry
Order                                   no response overtakes an older request of its ID, line and channel
Deadlock                                no state without an enabled rule, and quiescence means nothing outstanding
======================================  ==================================================================

5 Runs
======

The models are compiled and run as below (eight threads). Rumur exits with a
non-zero status when an error is found.

.. code-block:: sh

   rumur --deadlock-detection stuck --output hw_l2_msgs.c model/hw_l2_msgs.m
   cc -O2 -mcx16 -o hw_l2_msgs hw_l2_msgs.c -lpthread
   ./hw_l2_msgs

The pipeline model is run in the same way. The results are in the table below.

==============  ==========  ===========  ========  ===========
Model           States      Rules fired  Time      Result
==============  ==========  ===========  ========  ===========
hw_l2_msgs      8,306,157   34,548,925   42 s      no error
hw_l2_pipe      3,561,672   10,224,622   33 s      no error
==============  ==========  ===========  ========  ===========

6 Counterexamples
=================

Each model was first run on the protocol as first planned, before the
specification carried the rules of section 7, and each fault found was
fixed before the next run. Ways are numbered from 0, partition 0 is p0, and A,
B and C are lines of the one set. Each counterexample is a top-level directed
test, named in the table at the end of this section.

6.1 Released write misses the victim slot
-----------------------------------------

1. p0 reads A. It misses, MSHR m0 reserves way 0 and reads memory.
2. p0 writes A. The line is pending, so the write waits on m0.
3. m0's read returns and its fill installs A clean and releases the write.
4. p0 reads B. It misses and picks way 0, so MSHR m1 holds A as a clean victim.
5. The replayed write finds A not installed and leaves by write-around (version 1 in the WBB, B sent).
6. p0 writes A. Its lookup copies A from m1's victim slot (version 0) and merges into a stale copy.

Rule 7.3 fixes it.

6.2 Fill outside the mask drops write data
------------------------------------------

1. p0 writes A and misses into way 0 (MSHR m0).
2. p0 writes C and misses into way 1 (MSHR m1).
3. A mask commit removes way 1 from p0.
4. m1's memory read returns and the write is merged (version 1).
5. m1's fill finds way 1 outside the mask, installs nothing and sends B. Version 1 is lost.

Rule 7.1 fixes it.

6.3 Victim record left behind by a copy
---------------------------------------

1. p1 reads A. It misses into way 1 (MSHR m0).
2. p0 writes A and waits on m0. m0 fills A clean and releases the write.
3. p1 reads C. It misses into way 1, and MSHR m1 holds A as its victim.
4. The replayed write copies A from m1's victim slot into a no-way MSHR, merges (version 1), and that MSHR sends A to the WBB, then B.
5. p0 writes A. Its lookup still matches m1's victim record and merges into version 0.

Rule 7.2 fixes it.

6.4 Clean completes across a supersede
--------------------------------------

1. p0 reads A (miss, fill into way 0), then writes A (hit, dirty, version 1, B).
2. p0 reads B. It misses into way 0, and MSHR m0 holds A as a dirty victim.
3. A clean starts. Its walk skips the pending way and ends with m0 busy.
4. p0 reads A. It matches m0's victim and picks way 0, so MSHR m1 supersedes m0 and takes the dirty A.
5. m0 answers its read and retires. No WBB entry is busy, so the clean completes with version 0 in memory.

Rule 7.4 fixes it.

6.5 Clean ignores an MSHR holding copied dirty data
---------------------------------------------------

This fault remains under rule 7.4 without its last two sentences.

1. p1 reads A (miss, fill into way 1). p0 writes A (hit, dirty, version 1, B).
2. p1 reads B. It misses into way 1, and MSHR m0 holds A as a dirty victim.
3. p0 reads A. It copies the victim into MSHR m1 (way 0), and the dirty state moves to m1.
4. A clean starts. Both ways are pending, so the walk ends at once and marks m1.
5. No victim record or WBB entry is marked, so the clean completes with version 0 in memory.

6.6 Fill and pick in one cycle
------------------------------

1. p0 reads A. It misses, MSHR m0 reserves way 0, and the memory read returns.
2. In cycle t the window is empty. Admission picks p0's write of A, and m0's fill enters the bank input.
3. The fill reads the tag row in cycle t+1 and the write reads it in cycle t+2, with way 0 pending.
4. The fill installs A in cycle t+3 and frees m0.
5. The write compares against its stale row (A pending) and in cycle t+4 tries to wait on m0, which is free. Had it gone on, it would have written the row back with way 0 pending and no MSHR behind it.

Rule 7.6 fixes it.

6.7 B between compare and allocation
------------------------------------

1. A write of A by p0 is replayed and leaves by write-around, so the WBB holds a partial entry for A.
2. p0 reads A. In stage 3 its compare matches the partial entry.
3. The entry's B arrives in the same cycle.
4. In stage 4 an MSHR is allocated to wait for that B, which never comes. The read hangs (quiescence check).

Rule 7.7 fixes it.

6.8 Directed tests
------------------

The counterexamples become the top-level tests listed below.

====  =====================================  ======================================================================================================
Sec.  Test                                   Stimulus
====  =====================================  ======================================================================================================
6.1   top_model_released_write_victim        read A, write A (same ID, waits), read B into A's way before the replay, then write A and read A
6.2   top_model_fill_outside_mask            partial-write miss to A, commit a mask without A's reserved way before the fill, then read A
6.3   top_model_victim_copy_record           read A, write A (waits), read C into A's way, replayed write copies A, then write A and read A
6.4   top_model_clean_supersede              dirty A, miss B victimizes A, clean, read A supersedes B's MSHR with a slow B fill, check memory at irq
6.5   top_model_clean_copied_dirty           dirty A, miss B victimizes A, read A copies it, clean while the copy's memory is slow, check memory at irq
6.6   top_model_fill_pick_same_cycle         fill of A ready in the same cycle as a pick of a write to A's set, both at every offset 0 to 4
6.7   top_model_wbb_b_after_compare          partial WBB entry for A, read A whose compare sees the entry, memory B delayed to 0 to 3 cycles after it
====  =====================================  ======================================================================================================

7 Rules for the Specification
=============================

The models carry the rules below. Each is a requirement of the bank and miss
handling RTL.

7.1 An MSHR that holds write data and does not install its line (superseded,
its way outside the mask at fill time, bypass mode) sends the line to the WBB
before the write's B. A lookup of the line of a superseded MSHR that holds
write data waits on that MSHR. A write allocated to an MSHR gets its B at the
fill, after the line is installed or in the WBB.

7.2 A lookup that copies a line from a pending way's data slot takes the
victim's dirty state into its own MSHR and cancels the victim record in the
same pass, so the fill of the old MSHR never writes that victim back.

7.3 A released request repeats the line match in this order: installed line,
live MSHR of the line, superseded MSHR of the line holding write data,
victim record, full WBB entry, partial WBB entry, memory. A released write
also waits on a superseded MSHR of its line that reads memory. It leaves by
write-around only when the match reaches memory. A released request that needs
an MSHR uses one without a way (no replacement change) and waits until one is
free.

7.4 At the end of a clean walk every dirty victim record, every MSHR holding
dirty data and every valid WBB entry is marked. A mark moves with a victim
record on a supersede and to the copying MSHR on a victim copy. Completion
waits until no victim record or MSHR is marked and every marked WBB entry has
its B. A marked MSHR holding dirty data sends its line to the WBB at its fill
(the entry is marked) and installs it clean.

7.5 A walker set op moves dirty matches to the WBB as entries are free and is
repeated on the set until it finds no dirty way. Pending ways are skipped.

7.6 A fill or walker op that enters the bank input in cycle t holds
admission's pick for that bank in cycle t. Otherwise both see an empty window.

7.7 An MSHR waiting on a partial WBB entry issues its memory read when no WBB
entry holds its line, checked every cycle, not on the B event.

7.8 A lookup that matched a full WBB entry in its compare copies that entry's
data even if the B arrives before the copy. The data row is not reused while
the set is in the window.

7.9 A superseded MSHR without write data may keep its memory read in flight
while a WBB entry for its line is written. Its targets were outstanding with
the write, so either version is a correct answer.
