===========================
Highworth-L2 Specification
===========================

1 Design
========

Highworth-L2 is a shared, non-inclusive L2 cache for an eight-core cluster.
It sits between the cluster's coherence unit and the DDR controller and lets
up to 64 partitions share the cache without disturbing one another. Each
partition has a way mask that confines its fills and its replacement state,
a reserved minimum and a cap of miss slots in every bank, a share of the
memory port and a share of the request table. Four utility monitors measure
how many misses a partition would save with more ways, and an allocation
engine turns their counts into new masks at every epoch.

The default build is 4 MiB: four banks of 1,024 sets, 16 ways and 64-byte
lines. The block runs on one clock (``clk``, 425 MHz in the reference flow)
with one synchronous, active-low reset (``rst_n``). Requests arrive on a
512-bit AXI4 slave, one line per beat, and memory is reached through a
256-bit AXI4 master. Configuration, counters and maintenance sit behind a
32-bit APB slave, and one level interrupt (``irq``) reports completed
maintenance and uncorrectable errors. The ports and registers are listed in
Highworth-L2 Interface, and the buses between the units in Highworth-L2 Unit
Interfaces.

The block contains eight units, shown below.

::

           AXI4 slave, 512 bits                        APB        irq
                  |                                     |          ^
            +-----------+   monitor feed   +--------+  +------------+
            |  ingress  |----------------->|  umon  |<>|    ctrl    |
            +-----------+                  +--------+  +------------+
                  |  requests, responses       |  counts     |  masks,
            +-----------+                  +--------+        |  config,
            |   admit   |                  | alloc  |--------+  walker
            +-----------+                  +--------+        |
              |   |   |   |   one lookup per bank per cycle   |
            +----+ +----+ +----+ +----+                       |
            |bank| |bank| |bank| |bank| <---------------------+
            |miss| |miss| |miss| |miss|
            +----+ +----+ +----+ +----+
              |   |   |   |   line reads, write-backs
            +-----------+
            |  memport  |---> AXI4 master, 256 bits
            +-----------+

The units and their contents are listed in the next table.

+-------------------------+-------------------+-------------+-------------------------------------------------+
| Unit                    | Module            | Instances   | Contents                                        |
+=========================+===================+=============+=================================================+
| Ingress                 | ``hw_l2_ingress`` | 1           | AXI4 slave, request table, write data and read  |
|                         |                   |             | response buffers, per-ID response order,        |
|                         |                   |             | AxUSER decode, protocol error responses,        |
|                         |                   |             | request-table flow control                      |
+-------------------------+-------------------+-------------+-------------------------------------------------+
| Admission and arbiter   | ``hw_l2_admit``   | 1           | scheduling state per entry, dependency chains,  |
|                         |                   |             | per-bank dispatch, same-set window, miss-slot   |
|                         |                   |             | grants, retried and waiting requests            |
+-------------------------+-------------------+-------------+-------------------------------------------------+
| Bank pipeline           | ``hw_l2_bank``    | NUM_BANKS   | tag, replacement and data arrays, init walk,    |
|                         |                   |             | way compare, RRIP within the mask, owner field, |
|                         |                   |             | SECDED, op arbitration                          |
+-------------------------+-------------------+-------------+-------------------------------------------------+
| Miss handling           | ``hw_l2_miss``    | NUM_BANKS   | MSHRs with target merging, victim records,      |
|                         |                   |             | line buffers, write-back buffer (WBB)           |
+-------------------------+-------------------+-------------+-------------------------------------------------+
| Memory port             | ``hw_l2_memport`` | 1           | AXI4 master, selection over every bank,         |
|                         |                   |             | per-partition token buckets, error routing      |
+-------------------------+-------------------+-------------+-------------------------------------------------+
| Utility monitors        | ``hw_l2_umon``    | 1           | four shadow-tag LRU monitors, per-partition     |
|                         |                   |             | occupancy, access, miss and byte counters       |
+-------------------------+-------------------+-------------+-------------------------------------------------+
| Allocation engine       | ``hw_l2_alloc``   | 1           | epoch timer, greedy way allocation, mask layout |
+-------------------------+-------------------+-------------+-------------------------------------------------+
| Control and maintenance | ``hw_l2_ctrl``    | 1           | APB registers, mask table with shadow and       |
|                         |                   |             | commit, maintenance walker, sweeper, error      |
|                         |                   |             | logs, interrupt                                 |
+-------------------------+-------------------+-------------+-------------------------------------------------+

The request table index is the tag that a request carries through
admission, the bank and the MSHR back to its response.

The block keeps these invariants:

* Every read returns the last value written to its address, and responses
  keep AXI order per ID.
* A fill for partition p lands only in a way that is enabled in p's mask at
  fill time.
* Replacement state is per way and ages only within the requester's mask.
* With disjoint masks and reserved miss slots, a partition's per-request
  hit and miss sequence is the same whether the other partitions are idle
  or saturating, under the precondition of section 5.11.
* The occupancy counters equal the valid lines owned by each partition,
  one cycle after each tag write.
* No grant takes a partition above the maximum of miss slots in force when
  it is made, and a miss within its reserved minimum enters a slot within
  16 cycles under the conditions of section 7.4.

2 Parameters
============

The build is set by the parameters of ``hw_l2_top`` listed below.

+--------------------+-----------+------------------------+-------------------------------------------+
| Parameter          | Default   | Range                  | Meaning                                   |
+====================+===========+========================+===========================================+
| ``NUM_BANKS``      | 4         | 1, 2, 4                | bank pipelines                            |
+--------------------+-----------+------------------------+-------------------------------------------+
| ``NUM_WAYS``       | 16        | 8 to 16                | ways per set                              |
+--------------------+-----------+------------------------+-------------------------------------------+
| ``SETS_PER_BANK``  | 1024      | power of two, 4 to     | sets in each bank                         |
|                    |           | 4096                   |                                           |
+--------------------+-----------+------------------------+-------------------------------------------+
| ``NUM_PARTITIONS`` | 64        | 8 to 64                | partition IDs accepted from AxUSER        |
+--------------------+-----------+------------------------+-------------------------------------------+
| ``SAMPLED_SETS``   | 32        | 16, 32, 64             | sampled sets of every monitor group       |
+--------------------+-----------+------------------------+-------------------------------------------+
| ``MSHRS_PER_BANK`` | 16        | 4 to 16                | miss slots per bank                       |
+--------------------+-----------+------------------------+-------------------------------------------+
| ``MSHR_TARGETS``   | 4         | 2 to 4                 | read and write targets of one MSHR        |
+--------------------+-----------+------------------------+-------------------------------------------+
| ``WBB_ENTRIES``    | 16        | 4 to 16                | write-back buffer entries per bank        |
+--------------------+-----------+------------------------+-------------------------------------------+
| ``REQ_ENTRIES``    | 128       | 8 to 128, power of two | outstanding upstream requests             |
+--------------------+-----------+------------------------+-------------------------------------------+
| ``ADDR_WIDTH``     | 40        | 33 to 48               | byte address width of both AXI ports      |
+--------------------+-----------+------------------------+-------------------------------------------+
| ``EPOCH_CYCLES``   | 1,048,576 | 256 to 2^32 - 1        | reset value of the epoch length           |
+--------------------+-----------+------------------------+-------------------------------------------+

The ranges of ``MSHRS_PER_BANK``, ``MSHR_TARGETS``, ``WBB_ENTRIES``,
``REQ_ENTRIES`` and ``ADDR_WIDTH`` are elaboration ranges. The
requirements fix them at their defaults, and only the defaults are
measured against the performance targets. ``NUM_BANKS`` x
``SETS_PER_BANK`` must be at least ``SAMPLED_SETS``, except in the formal
build below.

Three builds are named. Their settings are listed below.

+--------------+---------------------------------------------------+-----------+---------------------------------+
| Build        | Settings (others at default)                      | Capacity  | Use                             |
+==============+===================================================+===========+=================================+
| default      | none                                              | 4 MiB     | product                         |
+--------------+---------------------------------------------------+-----------+---------------------------------+
| layout       | ``SETS_PER_BANK`` 64, ``SAMPLED_SETS`` 16         | 256 KiB   | placed and routed with the      |
|              |                                                   |           | PDK's SRAM macros               |
+--------------+---------------------------------------------------+-----------+---------------------------------+
| formal       | ``NUM_BANKS`` 1, ``NUM_WAYS`` 4,                  | 1 KiB     | proofs only, outside the        |
|              | ``SETS_PER_BANK`` 4, ``NUM_PARTITIONS`` 4,        |           | supported ranges                |
|              | ``MSHRS_PER_BANK`` 4, ``REQ_ENTRIES`` 8           |           |                                 |
+--------------+---------------------------------------------------+-----------+---------------------------------+

Every unit elaborates at the formal size. There the sampling ratio of
section 3.3 is 1, so every set is sampled.

3 Address Map
=============

3.1 Fields
----------

A byte address ``addr`` of ``ADDR_WIDTH`` bits is split into the fields
below, where b = log2(``NUM_BANKS``) and s = log2(``SETS_PER_BANK``). The
line address is ``addr[ADDR_WIDTH-1:6]``. The low six bits of a request
address are ignored, so a request always names the line that contains it.

+-------------+---------------------------------+----------------+--------------------------------------+
| Field       | Bits                            | Default        | Use                                  |
+=============+=================================+================+======================================+
| offset      | ``addr[5:0]``                   | ``addr[5:0]``  | byte in the line                     |
+-------------+---------------------------------+----------------+--------------------------------------+
| bank field  | ``addr[5+b:6]`` (absent, b = 0) | ``addr[7:6]``  | folded into the bank index           |
+-------------+---------------------------------+----------------+--------------------------------------+
| set         | ``addr[5+b+s:6+b]``             | ``addr[17:8]`` | set within the bank                  |
+-------------+---------------------------------+----------------+--------------------------------------+
| tag         | ``addr[ADDR_WIDTH-1:6+b+s]``    | ``addr[39:18]``| tag, ``ADDR_WIDTH`` - 6 - b - s bits |
+-------------+---------------------------------+----------------+--------------------------------------+

3.2 Bank Index
--------------

The bank is the XOR of the bank field with every other b-bit field of the
address up to the top of the set, so sequential streams and power-of-two
strides from 128 bytes to the set span spread evenly over the banks. Bit j
of the bank is

    ``bank[j] = XOR of addr[6 + j + b*i] for every i >= 0 with 6 + j + b*i <= 5 + b + s``

which gives, for each bank count, the bits below.

+---------------+------------------------------------------------+---------------------------------------------+
| ``NUM_BANKS`` | Bank                                           | Default (s = 10)                            |
+===============+================================================+=============================================+
| 1             | 0                                              | 0                                           |
+---------------+------------------------------------------------+---------------------------------------------+
| 2             | ``bank[0]`` = XOR of ``addr[6+s:6]``           | XOR of ``addr[16:6]``                       |
+---------------+------------------------------------------------+---------------------------------------------+
| 4             | ``bank[0]`` = XOR of the even bits of          | ``bank[0]`` = XOR of ``addr[6]``,           |
|               | ``addr[7+s:6]`` (6, 8, 10, ...),               | ``addr[8]`` ... ``addr[16]``,               |
|               | ``bank[1]`` = XOR of the odd bits              | ``bank[1]`` = XOR of ``addr[7]``,           |
|               | (7, 9, 11, ...)                                | ``addr[9]`` ... ``addr[17]``                |
+---------------+------------------------------------------------+---------------------------------------------+

In terms of the fields, ``bank[j]`` is bank field bit j XOR every set bit
``set[m]`` with m mod b = j. When a line address is rebuilt from a bank,
set and tag (for a write-back, a walker op or an error log), the bank field
is recovered as

    ``field[j] = bank[j] XOR (XOR of set[m] for every m < s with m mod b = j)``

and the address is ``{tag, set, field, 6'b0}``. Strides of the set span
(256 KiB at default) and above map to one bank and one set, as in any
set-associative cache.

3.3 Global Set Index and Sampled Sets
-------------------------------------

Every set of the cache has a global set index ``g = set * NUM_BANKS +
bank``, from 0 to T - 1 where T = ``NUM_BANKS`` x ``SETS_PER_BANK``. The
monitors sample the sets chosen by a pure function of g. With
``RATIO = max(1, T / SAMPLED_SETS)``, a power of two, set g is sampled when

    ``(g mod RATIO) == ((g / RATIO) * 29) mod RATIO``

and its shadow set index is ``g / RATIO``. Exactly one set in each block of
RATIO consecutive global sets is sampled, so there are T / RATIO shadow
sets (``SAMPLED_SETS``, or T in the formal build). The odd multiplier 29
walks the sampled set across the banks and the low set bits. Every monitor
group samples the same sets. The first sampled sets of the default build
(RATIO 128) and the layout build (RATIO 16) are listed below as a check.

+------------+--------------+-----------------------------+----------------------------+
| Shadow set | g / RATIO    | Default: g (bank, set)      | Layout: g (bank, set)      |
+============+==============+=============================+============================+
| 0          | 0            | 0 (0, 0)                    | 0 (0, 0)                   |
+------------+--------------+-----------------------------+----------------------------+
| 1          | 1            | 157 (1, 39)                 | 29 (1, 7)                  |
+------------+--------------+-----------------------------+----------------------------+
| 2          | 2            | 314 (2, 78)                 | 42 (2, 10)                 |
+------------+--------------+-----------------------------+----------------------------+
| 3          | 3            | 471 (3, 117)                | 55 (3, 13)                 |
+------------+--------------+-----------------------------+----------------------------+
| 4          | 4            | 628 (0, 157)                | 68 (0, 17)                 |
+------------+--------------+-----------------------------+----------------------------+
| last       | 31, 15       | 3,971 (3, 992)              | 243 (3, 60)                |
+------------+--------------+-----------------------------+----------------------------+

4 Storage
=========

4.1 Tag Entry and States
------------------------

A tag entry holds the tag, a 2-bit state and the owner partition
(ceil(log2(``NUM_PARTITIONS``)) bits). The states are listed below.

+-------------+----------+------------------------------------------------------------------+
| State       | Encoding | Meaning                                                          |
+=============+==========+==================================================================+
| invalid     | 0        | no line                                                          |
+-------------+----------+------------------------------------------------------------------+
| pending     | 1        | reserved for an outstanding MSHR and holding that MSHR's tag. The|
|             |          | data slot still holds the old line (the victim) until the fill   |
|             |          | moves it out.                                                    |
+-------------+----------+------------------------------------------------------------------+
| clean       | 2        | valid, equal to memory                                           |
+-------------+----------+------------------------------------------------------------------+
| dirty       | 3        | valid, newer than memory                                         |
+-------------+----------+------------------------------------------------------------------+

A valid line is one in the clean or dirty state. The owner of a valid line
is the partition whose fill installed it, and a hit by another partition
never changes it. A pending way counts as a line of no partition.

4.2 Arrays
----------

Every array sits behind one of two RAM wrappers. The arrays of one bank and
the shared arrays are listed below with their size in bits at the default
and layout builds. TAG_W is the tag width of section 3.1 (22 at default, 26
in the layout build).

+-------------------+--------------------------------------------+-------+--------------+--------------+
| Array             | Rows x row                                 | RAM   | Default bits | Layout bits  |
+===================+============================================+=======+==============+==============+
| Tag and state     | sets x ``NUM_WAYS`` x (TAG_W + 2 + owner)  | 1P    | 491,520      | 34,816       |
+-------------------+--------------------------------------------+-------+--------------+--------------+
| Replacement       | sets x ``NUM_WAYS`` x 2-bit RRPV           | 1R1W  | 32,768       | 2,048        |
+-------------------+--------------------------------------------+-------+--------------+--------------+
| Data              | (sets x ``NUM_WAYS``) x 576                | 1P    | 9,437,184    | 589,824      |
+-------------------+--------------------------------------------+-------+--------------+--------------+
| MSHR line buffer  | ``MSHRS_PER_BANK`` x 512                   | 1R1W  | 8,192        | 8,192        |
+-------------------+--------------------------------------------+-------+--------------+--------------+
| WBB data          | ``WBB_ENTRIES`` x 512                      | 1R1W  | 8,192        | 8,192        |
+-------------------+--------------------------------------------+-------+--------------+--------------+
| Write data buffer | ``REQ_ENTRIES`` x (512 data + 64 strobes)  | 1R1W  | 73,728       | 73,728       |
+-------------------+--------------------------------------------+-------+--------------+--------------+
| Response buffer   | ``REQ_ENTRIES`` x 512                      | 1R1W  | 65,536       | 65,536       |
+-------------------+--------------------------------------------+-------+--------------+--------------+
| Shadow tags       | (4 x shadow sets) x ``NUM_WAYS`` x         | 1R1W  | 55,296       | 31,744       |
|                   | (valid + TAG_W + LRU position)             |       |              |              |
+-------------------+--------------------------------------------+-------+--------------+--------------+

The first five arrays are per bank, and the last three are in ingress and
umon. WBB strobes and addresses, MSHR state and victim records are held in
flops. A data row holds the line's eight 64-bit words in bits 511:0 (byte k
of the line in bits 8k+7:8k) and their check bits in bits 575:512 (word i
in bits 512+8i+7:512+8i).

4.3 RAM Wrappers
----------------

Two wrappers hide the PDK's macros. Both have a synchronous read with one
cycle of latency, no write mask and no reset of their contents. Their
behaviour is given below.

+----------------+---------------------------------------------------+--------------------------------------------+
| Wrapper        | Access                                            | Read data                                  |
+================+===================================================+============================================+
| ``hw_ram_1p``  | one read or one write per cycle on one address    | valid from the cycle after a read and held |
|                |                                                   | through later writes and idle cycles until |
|                |                                                   | the next read                              |
+----------------+---------------------------------------------------+--------------------------------------------+
| ``hw_ram_1r1w``| one read and one write per cycle, on independent  | valid from the cycle after a read and held |
|                | addresses                                         | until the next read. A read and a write of |
|                |                                                   | one address in the same cycle return       |
|                |                                                   | undefined data.                            |
+----------------+---------------------------------------------------+--------------------------------------------+

The simulation model of ``hw_ram_1r1w`` returns X for a read that meets a
write of its address, so a design that uses such data fails in a four-state
simulation. Designs forward the written row instead of reading it in that
cycle. Because no macro has a write mask, every partial update is a
read-modify-write in a pipeline, and narrower writes (the two 256-bit fill
beats) are gathered in flops and written as one full row.

In synthesis an array of more than 4,096 bits behind ``hw_ram_1p`` is
built from the PDK's one-port SRAM macros, and one behind ``hw_ram_1r1w``
from its one-read, one-write register-file macros. An array of 4,096 bits
or fewer becomes flops. The macro cells are listed in the synthesis and
layout configuration (``syn/asap7.mk``) and are shown below.

+----------------+-------------------------+-----------------------------+
| Wrapper        | Macro                   | Words x bits                |
+================+=========================+=============================+
| ``hw_ram_1p``  | ``fakeram7_2048x39``    | 2,048 x 39                  |
+                +-------------------------+-----------------------------+
|                | ``fakeram7_256x256``    | 256 x 256                   |
+                +-------------------------+-----------------------------+
|                | ``fakeram7_64x256``     | 64 x 256                    |
+----------------+-------------------------+-----------------------------+
| ``hw_ram_1r1w``| ``fakeregfile_128x64``  | 128 x 64                    |
+                +-------------------------+-----------------------------+
|                | ``fakeregfile_64x64``   | 64 x 64                     |
+                +-------------------------+-----------------------------+
|                | ``fakeregfile_32x46``   | 32 x 46                     |
+----------------+-------------------------+-----------------------------+

Each wrapper uses one macro size per array, the one that needs the fewest
macros, and of those the fewest bits. The array is tiled in columns of the
macro width (the last column padded with zeros) and rows of the macro depth,
where the upper address bits enable one row. Register-file write masks are
held open. The macros do not hold their read data through writes and idle
cycles, so the wrapper keeps the last read row in flops and selects it from
the cycle after the read data was valid. The tiling of each array is listed
below.

+-------------------+-----------------------------------+-----------------------------------+
| Array             | Default build                     | Layout build                      |
+===================+===================================+===================================+
| Tag and state     | 8 x ``fakeram7_256x256`` (2 x 4)  | 3 x ``fakeram7_64x256`` (3 x 1)   |
+-------------------+-----------------------------------+-----------------------------------+
| Replacement       | 8 x ``fakeregfile_128x64`` (1 x 8)| flops                             |
+-------------------+-----------------------------------+-----------------------------------+
| Data              | 120 x ``fakeram7_2048x39``        | 12 x ``fakeram7_256x256`` (3 x 4) |
|                   | (15 x 8)                          |                                   |
+-------------------+-----------------------------------+-----------------------------------+
| MSHR line buffer  | 16 x ``fakeregfile_64x64`` (two   | 16 x ``fakeregfile_64x64`` (two   |
|                   | arrays of 8 x 1)                  | arrays of 8 x 1)                  |
+-------------------+-----------------------------------+-----------------------------------+
| WBB data          | 8 x ``fakeregfile_64x64`` (8 x 1) | 8 x ``fakeregfile_64x64`` (8 x 1) |
+-------------------+-----------------------------------+-----------------------------------+
| Write data buffer | 9 x ``fakeregfile_128x64`` (9 x 1)| 9 x ``fakeregfile_128x64`` (9 x 1)|
+-------------------+-----------------------------------+-----------------------------------+
| Response buffer   | 8 x ``fakeregfile_128x64`` (8 x 1)| 8 x ``fakeregfile_128x64`` (8 x 1)|
+-------------------+-----------------------------------+-----------------------------------+
| Shadow tags       | 7 x ``fakeregfile_128x64`` (7 x 1)| 8 x ``fakeregfile_64x64`` (8 x 1) |
+-------------------+-----------------------------------+-----------------------------------+

The counts in parentheses are columns by rows. The simulation model is used
in every test, so no test needs the PDK.

4.4 Data Protection
-------------------

Each 64-bit data word carries eight SECDED check bits of a (72,64) Hsiao
code. A word is encoded when it is written to the data array and checked
every time the data array is read, which happens on a read hit, a partial
write merge, a victim or walker write-back, a victim copy and a released
data movement. A single-bit error is corrected in the data passed on and
counted. A word with a double-bit error is uncorrectable, and every read
that finds one is logged. Error handling is given in section 11.1.

5 Request Flow
==============

5.1 Acceptance
--------------

Ingress accepts at most one request per cycle into the request table. One
address channel has the turn and only its ready can be high, so when both
AR and AW are valid they alternate, and this acceptance order is the order
of the whole block. The turn for the next cycle is taken from the valids
of this one, so ARREADY and AWREADY come from registers and depend only on
reset, on a free request table entry and on the turn (Highworth-L2
Interface, section 4.2). W beats pair with the
accepted AWs in AW order. AxUSER[5:0] is the partition and AxUSER[7:6]
the monitor group.

An entry is allocated at the AR or AW handshake and freed when the last
response beat of the request leaves (the R beat with RLAST, or the B
handshake). A read becomes dispatchable at once, and a write when its W
beat is in the write data buffer. Requests that fail the protocol checks of
section 11.3 hold an entry and take their place in the per-ID response
order, but never reach admission, a bank or a monitor. AxCACHE, AxPROT and
AxQOS are ignored, and an exclusive access (AxLOCK set) is performed as a
normal access and answered OKAY.

Each accepted request is reported to the activity record of the allocator,
and one whose monitor group is enabled and bound to its partition is
passed to umon, both in acceptance order.

5.2 Request Table Sharing
-------------------------

A throttled partition must not fill the request table with retried misses
and block every other partition at the AR channel. Each partition p has a
limit (``PART_REQ_LIMIT(p)``, 3 to ``REQ_ENTRIES``) and one global reserve
(``REQ_RESERVE``) keeps entries for latency-class partitions. Ingress
counts the entries each partition holds and drives
``s_axi_part_full[p]`` from a register. The flag is asserted when either
condition below holds in the previous cycle:

* partition p holds ``PART_REQ_LIMIT(p)`` - 2 entries or more;
* p is not latency-class and ``REQ_RESERVE`` + 2 or fewer entries are free.

The coherence unit must not present a new request of partition p on AR or
AW while ``s_axi_part_full[p]`` is asserted. A request already presented
stays presented and is accepted normally. The margin of two covers the
registered flag and one presented request on each channel. Ingress never
refuses a presented request because of its partition, so a compliant
coherence unit never exceeds a limit, never takes the reserved entries from
latency-class partitions, and a throttled partition never blocks the AR
channel. Requests with a partition at or above ``NUM_PARTITIONS`` count
against the free entries only.

5.3 Dispatch and the Bank Input
-------------------------------

Admission dispatches at most one lookup per bank per cycle (section 7). A
write's data and strobes are read from the write data buffer at dispatch
and travel with the lookup, so at most one write is dispatched per cycle
over all banks.

Each bank takes one op per cycle from four sources in this priority:

1. a walker set op in its priority slot, which opens in exactly one cycle
   of every eight while the walker has an op for the bank and lasts until
   that op is taken, or lapses while its set is in the window or must
   yield to an urgent lookup. While the slot is open, the first urgent
   lookup of another set that can be taken goes ahead of the walker op, and
   later ones do not;
2. a fill from the miss unit, except that a fill and an urgent lookup
   (section 7.1) that can both be taken alternate, the lookup first;
3. a lookup or released data movement from admission;
4. a walker set op outside its priority slot.

Admission presents the oldest urgent lookup of a bank at the bank input
even while its set is in the window (section 6.2), and presents no other op
to that bank while that lookup waits. A set reservation holds urgent
lookups back from the bank input as section 7.1 describes. While the
lookup waits, a fill or walker set op of its set is taken ahead of it only
when that op was already waiting when the previous urgent lookup of the
set was taken. The ops of a
contended set therefore alternate between urgent lookups and the fills and
walker ops that yielded to them.

An op that needs a second access of a one-port array (a tag write, a
partial-write merge or a data write after a data read) holds the bank input
for one cycle per extra access, and no op holds it for more than three
cycles. A read hit needs no extra access. Every op is subject to the
same-set window of section 6.2, and every op's window ends within five
cycles of its take, so another op of its set can be taken six cycles after
it. These limits and the alternation keep the bound of section 7.4.

5.4 Lookup Outcomes
-------------------

A lookup reads the tag set, the replacement set and the requester's live
mask, and compares the line against the tags, the MSHRs (line and victim
address) and the WBB. The outcome is decided by the first match in the line
match order of section 5.5. A line is hit in any way of the set, in or
outside the requester's mask. Only the replacement update is confined to
the mask. The outcomes and their counted result are listed below. The
counted result drives the partition counters ``CNT_ACCESSES`` (hit or miss)
and ``CNT_MISSES``.

+------------------------------------------+-----------------------------------------------------+------------+
| Case                                     | Action                                              | Counted as |
+==========================================+=====================================================+============+
| tag hit, read                            | data read and corrected, response                   | hit        |
+------------------------------------------+-----------------------------------------------------+------------+
| tag hit, write                           | data written (a partial write by read, merge and    | hit        |
|                                          | re-encode), state dirty, B response                 |            |
+------------------------------------------+-----------------------------------------------------+------------+
| pending line, a target free              | merged as a target of the MSHR (section 5.7)        | hit        |
+------------------------------------------+-----------------------------------------------------+------------+
| pending line, target list full           | waits on the MSHR (section 5.9)                     | hit        |
+------------------------------------------+-----------------------------------------------------+------------+
| miss, with a grant                       | victim chosen (section 5.6), tag written pending,   | miss       |
|                                          | MSHR allocated with a line source (section 5.5)     |            |
+------------------------------------------+-----------------------------------------------------+------------+
| miss, empty mask, with a grant           | MSHR allocated in bypass mode, no way reserved      | miss       |
+------------------------------------------+-----------------------------------------------------+------------+
| miss, without a grant                    | retried (section 5.9), no effect on any array       | none       |
+------------------------------------------+-----------------------------------------------------+------------+

A pending line is one whose tag matches a way in the pending state, and its
MSHR is always live (not superseded). A line that is held only by a
superseded MSHR, a bypass MSHR, a victim record or the WBB is a miss,
because the tags do not hold it. A hit, merge or wait sets the way's RRPV
to 0 when the way is in the requester's mask and leaves it unchanged
otherwise. The targets of an MSHR (``MSHR_TARGETS``) are the requests it
answers, reads and writes alike, including the request that allocated it.

5.5 Line Match and Line Sources
-------------------------------

A lookup, a released data movement and an MSHR that matches its line again
all look for the line in the order below and act on the first place that
holds it:

1. a way of the set whose tag matches, valid or pending;
2. the victim record of a pending MSHR;
3. a non-installing MSHR whose fill has not ended;
4. the newest WBB entry of the line;
5. nowhere in the bank.

An MSHR that will not install its line (superseded, in bypass mode, or
whose fill found its way outside the mask) is called non-installing. A
victim record is newer than every WBB entry of its line, and a
non-installing MSHR is newer than every WBB entry as well, so the first
match is always the newest copy of the line. A line is never both a victim
record and in a non-installing MSHR, so the order between those two steps
never decides.

A lookup that misses (its line is not in a way) allocates an MSHR with one
of the sources below, chosen by its first match.

+-------------------------+-------------------------------------------------+---------------------------------------------+
| Source                  | First match and request                         | Line arrives                                |
+=========================+=================================================+=============================================+
| victim copy             | victim record, any read or write                | copied from the pending way's data slot in  |
|                         |                                                 | the same pipeline pass                      |
+-------------------------+-------------------------------------------------+---------------------------------------------+
| match again             | non-installing MSHR, any read or write          | no memory read. When that MSHR's fill has   |
|                         |                                                 | ended the line is matched again and a       |
|                         |                                                 | source chosen.                              |
+-------------------------+-------------------------------------------------+---------------------------------------------+
| WBB copy                | WBB entry with every strobe set, read or        | copied from the entry, no memory read       |
|                         | partial write with a way                        |                                             |
+-------------------------+-------------------------------------------------+---------------------------------------------+
| memory after write-back | WBB entry with partial strobes, read or partial | memory read issued after that entry's B     |
|                         | write with a way                                |                                             |
+-------------------------+-------------------------------------------------+---------------------------------------------+
| memory                  | nowhere, read or partial write with a way       | from two R beats                            |
+-------------------------+-------------------------------------------------+---------------------------------------------+
| write data              | WBB entry or nowhere, write with every strobe   | from the write data, no memory read         |
|                         | set or write in bypass mode                     |                                             |
+-------------------------+-------------------------------------------------+---------------------------------------------+

A victim copy moves the victim's dirty state, poison bits and mark to the
new MSHR, and the old MSHR's victim record is cancelled in the same
pipeline pass, so its fill never writes that victim back. This holds for a
write with every strobe set too, which would otherwise leave the old
victim to be written back after its own newer data. When the way the lookup
reserves is the pending way whose victim it copies, the record is cancelled
before the supersede (section 5.6), so the line is installed by the new
MSHR and is not written back. A WBB copy is clean, because the entry still
writes the line to memory. A write in bypass mode never reads memory. Its
MSHR holds only the written bytes and hands them to the WBB with their
strobes, charged to the requester.

Every write target of an MSHR (the allocating write and every write merged
later, section 5.7) is kept in the line buffer under a byte mask, and data
from the line source fills only the bytes that no target has written.

An MSHR holds dirty data when it has a write target or when it copied a
dirty victim. Maintenance treats such an MSHR as a dirty line
(section 10.3).

Memory reads obey the rules below. A memory read is never issued for a line while
a WBB entry of that line is valid. While an MSHR that holds dirty data and
will not install its line is outstanding, no lookup of that line issues a
memory read. An MSHR whose source is memory after write-back checks in
every cycle that no WBB entry holds its line and then issues its read, so a
B that arrives between its match and its allocation is never missed. While
a memory read of a line is outstanding, its MSHR holds the line, so the
line is neither valid in a way nor found nowhere, and no WBB entry of that
line is written until the read has returned.

5.6 Replacement
---------------

Replacement is 2-bit SRRIP with one RRPV per way. The candidates for a
victim are the ways of the requester's mask, pending ways included with
their stored RRPV. An invalid candidate is taken first, lowest index
first. Otherwise the candidate with the highest RRPV is taken (lowest index
on a tie), and in the same write every candidate's RRPV is raised by 3
minus that highest value. The reserved way gets RRPV 2. Ways outside the
mask are neither aged nor chosen, so with disjoint masks one partition's
traffic never changes another partition's victim choice. Fills, data
movements and walker ops never change replacement state.

A chosen way in the clean or dirty state becomes the new MSHR's victim
record (address, dirty bit, owner and poison bits). The line stays in the
data slot until the fill moves it out, and lookups can still copy it
(section 5.5).

Choosing a pending way supersedes its MSHR. The superseded MSHR keeps its
targets and its waiting requests, installs nothing, takes no more lookup
merges (a released write may still merge, section 5.9) and hands its victim
record, unless a copy in the same pass has cancelled it, to the new MSHR,
which moves the old victim out at its own fill. Marks of section 10.3 move
with the record. The tag state after any sequence of lookups is therefore
the same whether earlier fills have landed or not, and a partition's hit
and miss sequence does not depend on how fast its fills return.

5.7 Merges and Fills
--------------------

A read or write that finds its line pending in an MSHR with a free target
merges as a target. A merged write's bytes are written into the line buffer
under its byte mask, over any data already there, and the MSHR then holds
dirty data. Reads and writes share the ``MSHR_TARGETS`` slots, and a
request that finds them all taken waits (section 5.9).

When the line buffer of an MSHR holds its line and the WBB entries the fill
may need are reserved, the miss unit presents a fill op to the bank. Until
then the fill waits in the miss unit, ahead of the bank input, and holds no
set in the window, no bank input and no commit. The fill reads the
requester's live mask when it is taken, so a fill is always checked
against the mask at fill time. The cases are listed below.

+--------------------------------------+-----------------------------------------------------------------+
| Case                                 | Fill                                                            |
+======================================+=================================================================+
| reserved way still in the mask       | victim moved out, line written with owner p, clean if the data  |
|                                      | came from memory or a WBB copy, dirty if the MSHR holds dirty   |
|                                      | data                                                            |
+--------------------------------------+-----------------------------------------------------------------+
| reserved way has left the mask       | victim moved out, way invalid, nothing installed                |
+--------------------------------------+-----------------------------------------------------------------+
| superseded                           | no way and no victim, nothing installed                         |
+--------------------------------------+-----------------------------------------------------------------+
| bypass mode                          | nothing installed                                               |
+--------------------------------------+-----------------------------------------------------------------+
| memory read error                    | victim moved out, way invalid, nothing installed, read targets  |
|                                      | answered with the memory's response code                        |
+--------------------------------------+-----------------------------------------------------------------+

Moving a victim out means sending a dirty victim to the WBB and dropping a
clean one. A victim whose record was
cancelled by a copy is not moved.

An MSHR that holds dirty data and installs nothing sends its line to the
WBB before the B of any of its writes is sent. It sends the full line with
every strobe set when memory data or a copied line filled the unwritten
bytes, and otherwise only the written bytes with their strobes (a bypass
write, or writes whose memory read failed).

Read targets are answered from the line buffer one per cycle, and may be
answered as soon as the line buffer is complete. A fill ends with its tag
write, or, for an MSHR without a way (superseded or in bypass mode), when
any dirty data has been handed to the WBB. Every write target gets its B
when the fill has ended. Requests waiting on the MSHR are released when its
fill ends, and the MSHR frees when its fill has ended and every target has
been answered.

5.8 Write-Back Buffer
---------------------

The WBB of a bank holds victims, walker write-backs, write-arounds and the
lines of non-installing MSHRs, each with its line address, strobes, poison
bits and charged partition. An entry leaves as one AW and two W beats and
frees on its B. When two entries hold one line, the newer is issued only
after the older has received its B, so the WBB never has two writes to one
line in flight. A lookup that matches the WBB sees the newest entry of the
line. An op that has matched a full entry reads or copies its data even
when the entry's B arrives first, because an entry is not written again
while an op of its set is in the window.

5.9 Waits, Retries and Released Data Movement
---------------------------------------------

A retried request has had no effect on any array and goes through a full
lookup when it is dispatched again (section 7.3). A request that waits has
taken effect. It is counted and its replacement update is made, and only
its data movement is left. A waiting request is released when the fill of
the MSHR it waits on ends (section 5.7) or, for a WBB wait, when the entry
gets its B. A WBB wait ends at the first B of that entry after the match,
even one that arrives in the cycle of the match, and the entry is not
written again until every request waiting on it has been released, so a
wait is never lost or carried over to the entry's next line.

A released data movement matches the line again against the tags, the
MSHRs, the victim records and the WBB in the order of section 5.5, and
acts as listed below. It never
changes replacement state or the request's counted outcome.

+-----------------------------------+---------------------------------------------+---------------------------------------------+
| Line found                        | Read                                        | Write                                       |
+===================================+=============================================+=============================================+
| valid in a way                    | reads the line                              | merges its bytes, state dirty               |
+-----------------------------------+---------------------------------------------+---------------------------------------------+
| pending in a live MSHR            | merges as a target, or waits again when the | merges as a target, or waits again when the |
|                                   | target list is full                         | target list is full                         |
+-----------------------------------+---------------------------------------------+---------------------------------------------+
| victim of a pending MSHR          | reads the data slot                         | merges into the data slot and marks the     |
|                                   |                                             | victim record dirty                         |
+-----------------------------------+---------------------------------------------+---------------------------------------------+
| in a non-installing MSHR          | waits on it again                           | merges as a target, or waits again when the |
|                                   |                                             | target list is full                         |
+-----------------------------------+---------------------------------------------+---------------------------------------------+
| WBB, newest entry full            | reads the entry                             | waits for that entry's B                    |
+-----------------------------------+---------------------------------------------+---------------------------------------------+
| WBB, newest entry partial         | waits for that entry's B                    | waits for that entry's B                    |
+-----------------------------------+---------------------------------------------+---------------------------------------------+
| nowhere                           | fetched through a bypass MSHR               | write-around: a WBB entry with its strobes  |
+-----------------------------------+---------------------------------------------+---------------------------------------------+

A write therefore leaves by write-around only when no copy of the line and
no memory read of it is outstanding. The bypass fetch of a released read
needs a grant like a miss of its partition (section 7.2), and waits for one
as a retried request does. A write-around that finds the WBB full waits for
a free entry, and the WBB is drained for it as in section 8.5. A read whose
memory read failed is answered with the error.

5.10 Write Responses and Visibility
-----------------------------------

A write's B is sent only when its bytes are visible to every later lookup.
That is after the data write for a hit or a released merge into a way or a
victim's data slot, after the fill for a write target of an MSHR (installed,
or handed to the WBB), and when the WBB entry is written for a
write-around. The WBB answers lookups, so a
write-around needs no memory response before its B. A write response error
from memory therefore cannot reach the original writer (section 11.2).

5.11 Isolation
--------------

A partition p's hit and miss sequence depends only on its own requests,
whatever the other partitions do, when all of the following hold:

* p's live mask is disjoint from every other partition's live mask;
* no line is accessed both by p and by another partition;
* every valid line lies in a way of its owner's live mask, which holds when
  no commit has changed the masks since the valid lines were installed, or
  when every partition that lost ways is strict and the sweep after the
  last commit has completed;
* no maintenance operation or sweep is running.

Victim choice and aging are confined to the mask (section 5.6), the tag
state does not depend on fill timing, and p's requests to one set take
effect in acceptance order (section 6.1), so under these conditions only
p's own requests change the tag and replacement state of p's ways. Retries
have no effect on any array, so the reserved miss slots bound p's latency
(section 7.4) without changing its sequence.

6 Ordering and Hazards
======================

6.1 Dependency Chains
---------------------

At allocation each request table entry records two predecessors, listed
below. An entry is not dispatchable until both have released it.

+--------------------+------------------------------------------------+--------------------------------------------+
| Chain              | Predecessor                                    | Released when                              |
+====================+================================================+============================================+
| partition and set  | youngest older entry of the same partition,    | its lookup can no longer be retried        |
|                    | bank and set                                   |                                            |
+--------------------+------------------------------------------------+--------------------------------------------+
| line and ID        | youngest older entry to the same line with the | its response has been taken by ingress     |
|                    | same ID on the same channel                    |                                            |
+--------------------+------------------------------------------------+--------------------------------------------+

A lookup taken with a grant is never retried, so it releases its
partition-and-set successor two cycles after its take. Any other lookup
releases it in the outcome cycle (cycle 7 of section 13.2) unless the
outcome is a retry, and the successor may be selected in that same cycle.
Either way the successor reaches the bank input no earlier than the cycle
after the predecessor's outcome, by which time the predecessor has taken
effect (hit, merge, wait or allocate).

A response with an error code counts as completion for both chains. A
retry releases neither. Requests that fail the protocol checks are in no
chain. Each partition's requests to one set therefore take effect in
acceptance order, which keeps replacement state and the monitors
deterministic, and same-ID writes to one line are performed in acceptance
order.

6.2 Same-Set Window
-------------------

Each bank keeps a same-set window that holds every op from the cycle
admission picks it (or the cycle a fill or walker op is taken) to its last
write of the set's state: a tag, replacement or data array write, a WBB
push, or the end of a fill that installs nothing. Data writes are inside
the window because a later op of the set can copy the data slot (a victim
copy) or read it (a hit) in the cycle after a merge has changed no tag or
replacement entry. Admission does not pick a request whose set is in the
window of its bank, including the sets it picked in the previous cycles,
except the oldest urgent lookup, which waits at the bank input as section
5.3 describes. The window is enforced at the bank input, where no op of any
source is taken while an op of its set is in the window. A fill or walker
op taken in the cycle admission picks an op of its set enters the window
first, and the picked op waits at the bank input, where it has read no
state. No op reads tag,
replacement or data state that an older op has yet to write. There is no
state bypass.

6.3 Order of Overlapping Requests
---------------------------------

A request accepted after the response of another request to its line has
been sent sees that request's effect. Requests to one line that are
outstanding together with different IDs, or on different channels, take
effect in an unspecified order, each atomically for the whole line. For
such requests a read returns either the data before or the data after each
overlapping write, and the final memory image holds the writes in one of
their orders.

6.4 Response Order and In-Order Bypass
--------------------------------------

Ingress returns R in acceptance order per ARID and B in acceptance order
per AWID. A response whose entry has no older outstanding response of the
same ID and channel goes straight from the bank into the R or B register
when that channel's register is free in that cycle. Any other response is
written to the response buffer and leaves when it is next in its ID's
order. Among the responses that are free to leave, and among the bank
responses that compete for ingress in one cycle, latency-class partitions
go first and then the oldest request.

6.5 Mask Commit
---------------

The live masks (``PART_MASK``) change only by a commit, which copies every
shadow mask (``PART_SHADOW``) in one cycle. A commit holds the bank inputs
until every op already taken at a bank input has made its last tag write,
then switches every mask, so a fill or an install is always checked against
the mask it writes under. An op reads the masks when it is taken, so a fill
or walker op that waits ahead of the bank input (for a WBB entry, for
example) holds no commit and reads the new masks when it is taken. The hold
does not stop an urgent lookup presented at the bank input no later than
the cycle the hold began (section 5.3), and the commit waits for that
lookup's last tag write as well. A commit therefore waits at most a few
cycles for the ops in the pipeline. A commit is started by a write to
``MASK_COMMIT``, by ``ALLOC_APPLY`` or by the allocator in automatic mode.
Only masks go through the commit. Every other per-partition setting applies
from the cycle after its register write.

7 Admission and Miss Slots
==========================

7.1 Classes
-----------

Dispatch has two classes per bank. The urgent class holds the requests of
latency-class partitions (``PART_CTRL.LATENCY``) and of partitions whose
held plus granted slots in that bank are below their reserved minimum.
Urgent requests go first, oldest first. The rest are served by weighted
round-robin over partitions. Each pick takes the dispatchable request whose
partition comes first counting from the pointer, and within a partition the
oldest dispatchable request. The pointer moves to the partition of every
weighted-class take and stays there for up to ``PART_CTRL.WEIGHT``
consecutive takes (a weight of 0 counts as 1), then moves on by one. A
partition with no dispatchable request is passed over without a charge,
and the pointer does not wait for it. An op presented but not taken charges
nothing.

A request of the weighted class is dispatchable at a pick when every
condition below holds:

* its chains are released and, for a write, its data is present;
* its set is neither in the window exported by the bank nor the set of the
  op at the bank input;
* its set is not reserved in its bank for another partition;
* it is not retried, or its partition has a grant from the counts at the
  start of the cycle (section 7.2);
* for a write, the write slot is not closed to its bank (see below);
* it is not at the bank input.

A request passed over while its set is in the window could otherwise wait
for as long as another partition keeps that set busy, so each bank holds
one set reservation. A weighted-class take of partition q passes over q and
every partition that comes before q, counting from the partition that came
first before the take. When a take passes over partition p while a request
R of p is ready in the weighted class except that its set S is in the
window or is the set of the op at the bank input, R is flagged. A take of
another request of p therefore flags R as well. A bank that takes only
urgent lookups makes no weighted-class take, so an urgent lookup of S
taken in cycle t flags too when the bank took no weighted-class op in
cycles t - 16 to t - 1. In cycle t + 1 every request of the bank that is
ready in the weighted class with set S and is not at the bank input is
then flagged. While the weighted class takes ops, its passes flag R, and
an urgent take does not. The flag is set whether or not a reservation
stands, and it stays until R holds the reservation or is no longer ready in
the weighted class. When no
reservation stands, the bank reserves the set of the flagged request that
comes first in entry order after the last holder, so reservations go round
the flagged requests in turn. A reservation starts two cycles after the
take that flagged its request at the earliest. While it stands, the
weighted-class requests of other partitions to S in that bank are not
dispatchable. From the 16th cycle after it starts, the reservation is late,
and every urgent lookup of S in that bank, those of R's own partition
included, is held as well. S then drains from the window even when urgent
lookups keep it busy. Most reserved requests are taken in the weighted
order before the reservation is late, so a latency-class partition keeps
its set in the common case. Fills and walker ops of S are not held. The
reservation ends in the cycle after R is taken or is no longer ready in the
weighted class, for example when its partition becomes urgent or a retried
R loses its grant.

Once S is free, R goes ahead of the weighted class of its bank. The
reservation becomes due in the cycle after one in which it stands and S is
neither in the window nor the set of the op at the bank input, and it stays
due until it ends. While it is due, no weighted-class request of the bank
other than R is dispatchable, and no pick loads another op of that class.
Only the weighted-class op at the bank input in the first due cycle can
still be taken before R. Urgent lookups of other sets still go first, and
fills and walker ops go ahead of R as section 5.3 gives. An urgent lookup
of S that a late reservation holds therefore waits behind R's one op and
the op of S presented when the reservation became late, much as it can
wait behind any op of S that another partition has taken.

A weighted write can be loaded only with the write slot (section 5.3). The
slot is closed to the weighted writes of a bank in every cycle after one in
which an urgent write of another bank was at its bank input. While the slot
is closed, the weighted class passes over the writes of the bank, and a
reservation held by a write holds nothing, so a write that cannot be loaded
keeps neither S nor the weighted class of its bank. A weighted write
picked before the slot closed is not loaded without the slot, and its bank
then loads nothing from that pick.

Urgent writes alone could keep the slot closed indefinitely, so a waiting
weighted write claims it. When the slot has been closed to bank b through
16 consecutive cycles, in each of which a weighted write of b was ready in
the cycle before, b claims the slot from the second cycle after them. While
the claim stands, another bank loads a write only in place of one waiting
at its input, a write waiting at another bank input keeps the slot until it
is taken, and b may load a write once no write waits at a bank input. The claim ends in the cycle after a
write of b is taken, or in the second cycle after one in which no weighted
write of b was ready. One bank claims at a time, and of banks that become due in the same
cycle the lowest-numbered claims first. A weighted write W of b that waits
while urgent writes of other banks keep coming is therefore loaded in the
first claim in which it comes first in the weighted order of b.

After the reservation is set, at most one op of another partition to S is
taken, the one already picked or at the bank input, and S leaves the window
within six cycles of the last take of S (section 5.3). The bounds below
hold for a read R while it stays ready in the weighted class, its partition
p has no older request in the bank, no fill or walker op of S is taken and
no departure listed below hides R's group of 16 entries. For each partition
other than p that has a weighted-class request in the bank while R waits,
take the largest max(``PART_CTRL.WEIGHT``, 1) that it has while R waits. N
is the sum of these.

* A flagged R holds the reservation once at most ``REQ_ENTRIES`` - 1
  reservations of other requests of the bank have ended. Each of them ends
  when its request is taken, within the next two bounds when the same
  conditions hold for that request, or when its request is no longer ready
  in the weighted class.
* From the cycle after R's reservation is late, no op of S other than R is
  taken from admission except the op at the bank input in that cycle, so S
  is free at most six cycles after that op is taken (section 5.3).
* Once R holds the reservation and S has been out of the window and off the
  bank input in one cycle, the bank takes at most one op picked in the
  weighted class before R. This bound also holds for a partition with
  older requests in the bank, and for a write R while the reservation
  holds.
* Counted from the cycle R is ready, and while no other request of the bank
  is flagged or holds the reservation and no urgent lookup of S is taken,
  the bank takes at most 2N + 16 weighted-class ops of other partitions
  before R. A flag set by a take of R's own partition does not void this
  bound.

With one partition at weight 1 streaming S and one at weight 8 streaming
other sets, N is 9 and at most 34 weighted-class ops of other partitions
are taken before R.

A partition's class is judged at each pick from the counts at the start of
the cycle and the latency bit of the previous cycle (section 7.5). An op
whose take in cycle t brings its partition to the minimum therefore leaves
the partition's other lookups urgent for the pick of cycle t. A lookup
loaded by that pick is presented in cycle t + 1 with ``m_op_urgent`` set,
and the mark is cleared from cycle t + 2 if the lookup is still waiting.

Only lookups are urgent (section 7.4), so an urgent lookup goes ahead of the
older data movements of its own partition, which are served in the
weighted class. Within that class the order is kept as follows:

* The first pick stage sorts each group of 16 entries both against the
  pointer of the previous cycle and against the partition after it. The
  second stage uses the first order when the pointer stays and the second
  when a take moves it on by one. When the pointer moves further, or when
  the winner of the second order of a group is the op at the bank input,
  a group winner can hide older requests of its group, so the weighted
  class presents nothing for one cycle.
* When a group winner that the request table found granted has lost its
  grant by the pick (section 7.5), the weighted class also presents
  nothing for one cycle. The same wait follows when a woken winner
  (section 7.3) has no grant at the pick while another request of its
  group is ready for its bank.
* A woken retried request whose grant is not yet possible stands back for
  a request of its group that is ready for its bank and comes before it in
  the weighted order, that is, one of a partition nearer the pointer or an
  older one of its own partition. Readiness here is judged before the
  window and reservation checks, so a woken request also stands back for a
  request whose set is in the window or reserved for another partition.
* A withdrawn op is offered again in the next cycle. A data movement
  waits for ``m_wbb_free`` there only when it was retried for a full WBB.

Four cases depart from this order:

* An op of the weighted class that waits at the bank input stays there
  while the candidate that would replace it is a write that cannot have the
  write slot, even when an older request of its own partition has become a
  candidate.
* A reserved op that waits at the bank input is replaced only by an urgent
  lookup, even when a nearer partition or an older request of its own
  partition has a candidate. It is still withdrawn when it loses its grant
  or, as a write, the write slot.
* A group winner whose set has entered the window, is the set of the op
  just loaded or has been reserved for another partition since the request
  table judged it, or a write to which the write slot has closed since
  then, is skipped at the pick and hides the rest of its group for that
  cycle, so a younger request of a partition can be loaded then. A
  woken request that stands back for a request whose set is in the window
  or reserved is hidden in the same way.
* The request table sees a class change one cycle after the pick (section
  7.5), so for one pick the lookups of a partition that has just left the
  urgent class are in neither class, and a younger data movement of that
  partition can be loaded ahead of them.

7.2 Grants
----------

For each bank and partition, admission counts held slots (allocated MSHRs)
and granted slots (dispatched requests still in the lookup). A grant to
partition p in bank b needs every condition below:

* an MSHR of the bank is free after all outstanding grants;
* held plus granted of p is below its maximum (``PART_MSHR.MAX``);
* held plus granted of p is below its minimum (``PART_MSHR.MIN``), or
  the bank's unreserved pool is positive, the share hold of p in the bank
  is clear (section 7.6) and the pool turn of the bank leaves p a slot
  (section 7.3).

The pool is the free MSHRs, less outstanding grants, less the unused
reservation max(0, minimum - held - granted) of every partition, kept as a
signed count. A hit, merge or wait returns the grant, and an allocation
turns it into a held slot. A request dispatched without a grant still hits
normally and is retried if it misses.

The conditions are applied to the counts that section 7.5 gives for the
cycle of the pick. A grant is decided at the pick and counted from the take
of its op at the bank input. A grant is never made
on counts that a take has already changed, and a release (a returned grant,
a freed MSHR or a lowered minimum) is used one cycle after it is reported,
so the release timing can only withhold a grant. A raised minimum or a
lowered maximum is in force from the pick that first uses it (section
7.5). An op picked earlier and taken in the cycle of the change keeps its
grant, so a raised minimum can leave the pool negative, which the
conditions of section 7.4 allow for.

The sum of the minima never exceeds ``MSHRS_PER_BANK``, because a
``PART_MSHR`` write that would break it is refused. When the minima sum to
exactly ``MSHRS_PER_BANK`` the pool is never positive, so a partition with
no minimum gets no miss slot in that bank and its misses stay retried until
software lowers a minimum. Responses of other partitions that share an AXI
ID with such a miss wait behind it (section 6.4), so software must keep at
least one MSHR per bank unreserved while a partition without a minimum has
traffic. Quota writes apply to
new grants within four cycles of the register write, and slots already held
drain normally. No grant ever takes a
partition's held plus granted count above the maximum in force when the
grant is made, so after a lowered maximum a partition may hold more slots
than the new value until they free. A miss of a partition below its
reserved minimum is dispatched with a grant ahead of all non-urgent
traffic, and its entry into an MSHR is bounded as in section 7.4.

7.3 Retries
-----------

Retried requests become dispatchable again, oldest first, whenever a grant
for their partition in their bank is possible. The condition is checked
every cycle rather than signalled as an event, so no release is lost when a
woken request does not use its slot. A partition's retried miss may be
woken as soon as the last R beat of one of its MSHRs arrives, so that its
lookup stands at the second pick stage when that MSHR frees. The wake only
selects the request early. Its grant is still checked against the counts
when it is dispatched, so a partition at its maximum never gets a grant
before its MSHR has freed. A request woken for an MSHR freed in cycle F is
picked in cycle F + 1, taken at the bank input in cycle F + 2 at the
earliest and allocates in cycle F + 6. When a ready request of its group of
16 entries comes before it in the weighted order, the woken request stands
back for it (section 7.1) and is picked in cycle F + 2 at the earliest.
No later bound in cycles is given, because the pick follows the order of
section 7.1.

A retried request that needs the pool reaches the pick through the request
table two cycles after the free (section 7.5), one cycle after a fresh or
woken op of another partition can be picked for the same slot. The retried
requests of each bank therefore take turns at the pool. The turn goes round
the request table entries that are retried in that bank, in entry order from
the entry after the last holder. While an entry holds the turn, the last
slot of the pool is kept for its partition, and another partition gets a
grant from the pool only while the pool is two or more. The turn passes on
when any of the following happens:

* the holder's partition has an op with a grant taken at the bank input;
* the holder leaves the retry state;
* the holder's partition is at its maximum in the bank or held by the share
  hold (section 7.6).

The grant terms follow the turn that stays after each cycle, so a new turn
keeps the slot from the second pick after it starts, and a turn that ends
frees the slot for the next pick. A retried request gets the turn after at
most ``REQ_ENTRIES`` - 1 turns of other entries of its bank. The bound is
given in turns rather than cycles, because the holder is still picked in
the weighted order of section 7.1 and the slot is kept until it is used. A
younger request of the holder's partition can take the kept slot first,
which also ends the turn, so the turn bounds the wait behind other
partitions only.

7.4 Reserved-Minimum Bound
--------------------------

A miss L of partition p to bank b enters an MSHR (its way is written
pending, or its bypass MSHR is allocated) within 16 cycles of its handshake
when all of the conditions below hold. For a write the handshake is the
later of the AW and W handshakes.

* From L's handshake to its dispatch, p's held plus granted slots in b are
  below its minimum and its maximum, and the pool of b is not negative.
  The pool goes negative only after a minimum has been raised while other
  partitions held the reserved MSHRs, and the raised minimum is then
  honoured as those MSHRs free.
* No older request of p to L's set is still to take effect, and L's
  line-and-ID predecessor, if any, has had its response written by L's
  handshake (section 6.1).
* Every older urgent lookup of b is taken at the bank input no later than
  two cycles after L's handshake.
* For a write L, no urgent write of another bank waits at its bank input
  and no other bank claims the write slot (section 7.1) between L's
  handshake and its dispatch, because one write is dispatched per cycle
  over all banks.
* No other urgent lookup of L's set is taken at the bank input from 24
  cycles before L's handshake until L is taken.
* No mask commit hold that began before cycle 3 is in force in cycle 3.
* L's set is not reserved in b from L's handshake until L is taken, or the
  reservation is not late (section 7.1) in that time.
* ``STATUS.INIT_DONE`` is set.

Fills, walker set ops and the ops of other partitions in L's set are not
conditions, because the rules of section 5.3 bound them. A commit hold that
begins in cycle 3 or later does not stop L (section 6.5). One that began
earlier lasts until the urgent lookup it exempts in every bank has been
taken and has made its last tag write, which can take eleven cycles, so it
is a condition. A late reservation of L's set holds L until the reserved
request has been taken and its window has ended (section 7.1), so it is a
condition as well. The worst case is listed below.

+-------+-------------------------------------------------------------------+
| Cycle | Step                                                              |
+=======+===================================================================+
| 0     | handshake                                                         |
+-------+-------------------------------------------------------------------+
| 1     | request table write                                               |
+-------+-------------------------------------------------------------------+
| 2     | admission picks L, and a write of L's set is taken (the older     |
|       | urgent lookups of b were taken earlier)                           |
+-------+-------------------------------------------------------------------+
| 3     | L presented at the bank input, where it waits                     |
+-------+-------------------------------------------------------------------+
| 7     | a fill of another set is taken while L's set is in the window     |
+-------+-------------------------------------------------------------------+
| 8     | L's set leaves the window, and the fill's data accesses block L   |
+-------+-------------------------------------------------------------------+
| 9     | a second fill takes its turn ahead of L                           |
+-------+-------------------------------------------------------------------+
| 10    | the second fill's data accesses block L                           |
+-------+-------------------------------------------------------------------+
| 11    | the first fill's tag write holds the input                        |
+-------+-------------------------------------------------------------------+
| 12    | L is taken                                                        |
+-------+-------------------------------------------------------------------+
| 16    | L's way is written pending and its MSHR allocated                 |
+-------+-------------------------------------------------------------------+

The allocation itself is not seen at the ports. When L needs its line from
memory, no write-back of that line is outstanding, p has the tokens of a
read and no other read candidate waits at the memory port, the MSHR's read
is presented on AR four cycles after the allocation, in cycle 20 of the
worst case above.

Without the first urgent lookup's pass at the walker's priority slot
(section 5.3), L can be taken only in cycle 13: a fill of L's set with no
way taken in cycle 2, a walker op and a fill of other sets taken in cycles
4 and 5 whose tag writes hold cycles 8 and 9, a fill in its turn in cycle
10 and a walker op in its slot in cycle 12.

A request that fails a condition is still served, without this bound. The
conditions exclude only other urgent requests that compete with L for the
same bank input or set, set reservations, and commit holds that began
before L was presented.

Older urgent lookups are limited by the cycle of their take, not by their
number. Before cycle 3 the bank input may take any op, so older lookups
taken by cycle 2 add nothing to the table above. An older lookup U that
still waits after cycle 2 can delay L by about six cycles whatever order
the input gives its sources, because a fill or walker op yields only to an
urgent lookup of its own set and can open the window of L's set while U
waits. The case below, with U of another set accepted in cycle -1, ends one
cycle over the bound.

+-------+-------------------------------------------------------------------+
| Cycle | Step                                                              |
+=======+===================================================================+
| -2..0 | misses of other sets are taken, and their tag writes hold the     |
|       | input in cycles 2 to 4                                            |
+-------+-------------------------------------------------------------------+
| 1     | a fill of U's set is taken, its tag write holds the input in      |
|       | cycle 5 and U's set stays in the window up to cycle 6             |
+-------+-------------------------------------------------------------------+
| 2     | U presented at the bank input                                     |
+-------+-------------------------------------------------------------------+
| 6     | a fill of L's set is taken while U waits                          |
+-------+-------------------------------------------------------------------+
| 8     | U is taken, after the fill's data accesses have blocked cycle 7   |
+-------+-------------------------------------------------------------------+
| 9     | L presented                                                       |
+-------+-------------------------------------------------------------------+
| 12    | L's set leaves the window, and U's tag write holds the input      |
+-------+-------------------------------------------------------------------+
| 13    | L is taken, and its way is written pending in cycle 17            |
+-------+-------------------------------------------------------------------+

A fill must be able to pass waiting urgent lookups, or a stream of
latency-class hits would stop every fill of the bank. A limit on the number
of older urgent lookups would therefore need the bank to see the set of the
urgent lookup behind the one presented, which the admission interface does
not carry.

Only lookups (reads and writes) are urgent. A released data movement is
never urgent and is picked by the weighted round-robin of section 7.1. A
grant is decided at the pick and counted when its op is taken at the bank
input, and a pick that is presented but not taken counts neither as a
grant nor toward the partition's weight.

The order at the bank input is defined on the candidates of each pick. A
lookup of bank b is a candidate of the pick of cycle t when its partition
was urgent in cycle t - 1 and is urgent in cycle t, a retried request has a
grant possible from the counts at the start of cycle t, no set reservation
of b that is late holds it in cycle t (section 7.1), and one of the
following holds:

* in cycle t - 1 the request table held it ready (chains released, write
  data present, a retried request with a grant possible after the events of
  cycle t - 2) and it was not at the bank input;
* it was accepted in cycle t - 1 with both chains released and its write
  data present;
* it was withdrawn from the bank input in cycle t - 1.

A woken retried request whose grant is not yet possible stands among the
normal candidates of the second stage (section 7.3). Its grant is checked
there from the counts at the start of each cycle, so it can be picked in
the cycle after the free, before the request table shows it ready. It is
an urgent candidate under the rule above from the pick after the table
shows it ready.

The lookup at the bank input in cycle t is excluded. The pick of cycle t
presents in cycle t + 1 the oldest candidate, unless the op presented in
cycle t is an urgent lookup older than every candidate that is not taken
in cycle t and is still urgent and granted, in which case it stays. An
older candidate therefore replaces a younger urgent lookup that has not
been taken.

Three cases depart from this order:

* An urgent write that cannot have the write slot because an urgent write
  of another bank waits at its input gives way to the oldest urgent read of
  its bank, which replaces a younger op waiting at the input. An idle bank
  input stays idle instead, so that the write is presented as soon as the
  slot frees. The same holds while the slot is given to the write of
  another bank.
* When the oldest urgent lookup that the first pick stage found in a group
  of 16 entries is not a candidate in cycle t (it has lost its grant or its
  urgency), while other urgent lookups of that group wait behind it,
  admission keeps the bank input as it is for that cycle rather than
  present a lookup that may not be the oldest candidate. The op at the
  input stays if it was not taken, and the input is idle in cycle t + 1
  otherwise. For the read order
  of the first case an urgent write with lookups of its group behind it
  holds the reads back in the same way.
* When the op presented in cycle t is taken and the pick of cycle t chose a
  retried lookup whose grant that take removes (section 7.5), nothing is
  loaded and the bank input is idle in cycle t + 1.

7.5 Grant and Release Timing
----------------------------

Admission keeps every term of the grant and class rules in registers, so
no event reported by the banks, the miss units or the control unit in a
cycle is used by the pick of that cycle. There are two exceptions: the take
of the presented op, which is counted at once, and the ``m_port_waiting``
level, which the miss unit drives from a register and which blocks a grant
in the cycle it is driven. The counts at the start of cycle t include every
event reported up to cycle t - 1, as listed below. The copies of the
maximum, the latency bits and the weights are not reset. They follow the
control unit's outputs in every cycle, reset included, and the counts and
applied minima are cleared by the reset.

+------------------------------------------------+-------------------+------------------------------+
| Event                                          | Counted in cycle  | First used by the pick of    |
+================================================+===================+==============================+
| take of an op with a grant in cycle t          | t                 | t (see below)                |
+------------------------------------------------+-------------------+------------------------------+
| ``ALLOC`` outcome in cycle t                   | t                 | t + 1 (no change to the sum) |
+------------------------------------------------+-------------------+------------------------------+
| other outcome of a granted op in cycle t       | t                 | t + 1                        |
+------------------------------------------------+-------------------+------------------------------+
| MSHR free in cycle t                           | t                 | t + 1                        |
+------------------------------------------------+-------------------+------------------------------+
| minimum applied in cycle t                     | t                 | t + 1                        |
+------------------------------------------------+-------------------+------------------------------+
| ``m_port_waiting`` level of cycle t            | not counted       | t                            |
+------------------------------------------------+-------------------+------------------------------+
| maximum, latency bit or weight output changed  | not counted       | t + 1                        |
| by the control unit in cycle t                 |                   |                              |
+------------------------------------------------+-------------------+------------------------------+

A changed minimum is applied one partition per cycle, lowest partition
first, from the cycle its output changes. The request table sees the
counts one cycle ahead of the pick. Its grant and class flags of cycle t
include the events of cycle t - 1, so a retried request that a release in
cycle t makes dispatchable reaches the second stage through the table for
the pick of cycle t + 2. A woken request that stands at the second stage
can be picked in cycle t + 1 (sections 7.1 and 7.3).

The pick judges every candidate with the counts at the start of its cycle,
because the take of that cycle is known too late to order the candidates.
The grant carried by a newly loaded op (``m_op_grant``) is then set as
follows:

* when the presented op is not taken, from the counts at the start of the
  cycle;
* when the presented op is taken, from those counts plus that take. A
  retried lookup that has no grant after the take is not loaded, which is
  the third departure of section 7.4.

An op that stays presented has its grant judged again in every cycle from
the counts at the start of that cycle. Because the take is counted in the
cycle it happens and releases only in the next, no take is granted on
counts that are out of date, and the pool and total rules hold at every
take.

The release timing costs the following:

* A lookup picked in the cycle of a release is presented without the grant
  that the release makes possible. It hits normally and is retried if it
  misses.
* A request woken for an MSHR freed in cycle F allocates in cycle F + 6,
  so the freeing to allocation step of the miss turnaround (section 13.3)
  takes seven cycles and the turnaround 147 of the 150 cycles allowed.
* A partition whose count falls below its minimum by a release in cycle t
  becomes urgent for the pick of cycle t + 1, and a raised latency bit or a
  changed minimum reaches the pick one cycle after its output changes.

7.6 Share Hold
--------------

MSHRs above the reserved minima are granted in step with the bandwidth
shares of section 8. An MSHR holds its slot from allocation until its line
is installed, and at a long memory latency nearly all of them are in flight.
A partition's bandwidth then follows the number of MSHRs it holds rather
than its buckets, and slots granted round-robin would pull every share
toward equal. The last free MSHRs of a nearly full bank therefore go to the
partitions furthest behind their share.

An MSHR waits for the memory port from its allocation until its AR is
issued or it has taken its line from a copy or the write data. MSHRs that
wait on a non-installing MSHR or on a WBB entry's B are counted. An MSHR
that installs nothing and holds dirty data (a write in bypass mode, for
example) also waits from the cycle its line is complete until its fill has
handed the line to the WBB, because its slot is held until then and its
line still has to leave on AW. Its own memory read in flight is not
counted, like any issued read. The slots
S_p of partition p are its MSHRs that wait, over every bank, plus its
lookups taken with a grant in the last six cycles, whose MSHRs are not yet
counted.

The share unit keeps an owed count O_p for every partition, in units of
1/256 of a line. It follows the minimum bucket of section 8.2 from the
lines that the memory port issues, and is updated in every cycle as below:

1. Every line issued on AR or AW, for whichever partition, adds
   ``PART_BW.MIN`` of p to O_p. Two lines in one cycle add twice that.
2. Every line charged to p (section 8.4) then takes 256 from O_p when O_p
   holds at least 256, and otherwise leaves it.
3. The result is clipped to 1,024 (four lines).

Reset clears every O_p. The owed lines of p are N_p = floor((O_p + 4 x
``PART_BW.MIN``) / 256), the lines owed now or after four more issued
lines, which covers the time from a grant to the MSHR's count. The
shortfall of p is N_p - S_p, taken as 0 when negative and as 4 when above
4. Partition p has demand when one of its reads or writes was taken at a
bank input without a grant in the last 16 cycles, which shows that it has
a miss that may need a slot. The lead is the largest shortfall among the
partitions with demand, or 0 when none has both.

The share hold of p in bank b, which blocks a grant above p's minimum in b
(section 7.2), is set when either condition below holds:

* two or more of p's MSHRs in b wait for the memory port;
* fewer than ``MSHRS_PER_BANK`` / 4 MSHRs of b are unallocated and the
  shortfall of p is below the lead.

A partition that is owed lines for which it holds no slot, and whose
misses are refused, thus takes the last free MSHRs of every nearly full
bank ahead of the partitions less far behind. The share hold is registered.
Its first condition follows the MSHRs of the previous cycle. The second
follows the MSHR counts of three cycles earlier and the takes and issued
lines of four cycles earlier, so S_p can lag a grant by those cycles.

Several consequences follow from the rule:

* A partition backlogged alone is held only by the per-bank limit. The
  lead can then come only from itself, and the partition with the lead is
  never held by it. MSHRs in flight are not limited beyond
  ``PART_MSHR.MAX``, so a partition alone can keep every MSHR busy except
  those that the pool keeps for other partitions' unused reserved minima
  (section 7.2).
* A partition without demand never sets the lead, whatever its owed count,
  so idle partitions, and partitions whose misses get their slots, take
  nothing from backlogged ones.
* A partition with ``PART_BW.MIN`` 0 gains no owed count. It takes slots
  above its minimum in the last quarter of a nearly full bank only while no
  partition with demand is behind its share, as the regulator gives it
  excess only. At the reset settings every partition is alike and slots
  above the minima go round-robin.
* Writes in bypass mode hold their MSHRs while their fills wait for WBB
  entries, which wait for the port in turn. They count as waiting, so two
  of them hold their partition in the bank like two waiting reads, and a
  partition whose writes queue at the port cannot fill a bank with them.
* A share rewritten under traffic applies to the refill of the next issued
  line and to the counts of the next cycle. O_p is kept, so after
  ``PART_BW.MIN`` is lowered to 0 the partition keeps its owed lines until
  they have been charged.
* Grants below the reserved minimum do not look at the share hold, so the
  bound of section 7.4 and the isolation of section 5.11 are unchanged.
* The second condition lasts only while a partition with demand is behind.
  Demand lapses 16 cycles after the last refused lookup, and the shortfall
  falls as the partition behind gets its slots.
* A partition whose misses are refused for a reason of its own, such as
  its ``PART_MSHR.MAX``, can keep the lead while its owed count stays
  high. The last quarter of every nearly full bank is then kept from the
  others for as long as its misses keep coming.
* O_p never falls below zero, while a forced line takes from a minimum
  bucket that holds less than a line (section 8.3). Each such forced line
  can leave O_p one more line above the bucket, up to four lines, until the
  refill has repaid the bucket's debt. A partition whose entries are forced
  for other partitions' fills can then count as further behind its share
  than its bucket shows, and take the last free MSHRs of a nearly full bank
  ahead of partitions that are behind.

7.7 Write-Back Entry Grants
---------------------------

Free WBB entries are also granted in step with the bandwidth shares. An
entry is held from its grant to a fill until its B, at least a memory write
latency later, so in a bank with few entries every entry can be reserved
or issued while fills wait. The misses of a partition whose victims are
dirty each move one read and one write, and the entries that its fills are
granted, not its buckets, then set its bytes.

The share unit keeps a balance for every partition, in units of 1/256 of a
line. Every line issued on AR or AW adds ``PART_BW.MIN`` of p, and every
line charged to p takes 256. The result is clipped to 1,024 above and
below zero (four lines), and reset clears it. Unlike O_p of section 7.6,
the balance falls below zero, so a partition that has taken lines above
its share is owed nothing until the refill has made up for them. A
partition is owed when its balance holds at least one line.

In each cycle the WBB of a bank grants free entries to one waiting fill,
taken from the first group below that has a fill the free entries fit, and
within the group the lowest MSHR:

1. fills of partitions whose balance holds at least two lines;
2. fills of partitions whose balance holds at least one line;
3. other fills, only while no fill of an owed partition has been left
   waiting in the bank in the last 16 cycles.

A fill is left waiting in a cycle when it wants entries, holds none and is
not granted. The WBB reads the balances two cycles after the charges. A
fill served by a forced drain (section 8.5) takes the entries drained for
it whatever its group. The rule has these consequences:

* A partition that waits alone, or among partitions none of which is owed,
  takes free entries in MSHR order once no owed fill of its bank has been
  left waiting for 16 cycles. At the reset settings no partition is owed.
* A partition ahead of its share waits while another partition's owed
  fills wait in its bank. A partition with ``PART_BW.MIN`` 0 is never owed,
  so like its excess candidates at the port, its fills are served only
  when no owed fill waits.
* At the default build the WBB is seldom full and the order is seldom
  used.

8 Memory Port and Regulator
===========================

8.1 Transfers
-------------

Reads come from the MSHRs and writes from the WBBs of every bank. Every
line is one burst of two 256-bit beats with the fixed attributes below.

+-----------+---------------------------------------+------------------------------------------------+
| Field     | Value                                 | Note                                           |
+===========+=======================================+================================================+
| ARID      | {bank[1:0], MSHR[3:0]}                | bank bits zero where ``NUM_BANKS`` is below 4  |
+-----------+---------------------------------------+------------------------------------------------+
| AWID      | {bank[1:0], WBB entry[3:0]}           | bank bits zero where ``NUM_BANKS`` is below 4  |
+-----------+---------------------------------------+------------------------------------------------+
| AxADDR    | rebuilt line address (section 3.2)    | 64-byte aligned                                |
+-----------+---------------------------------------+------------------------------------------------+
| AxLEN     | 1                                     | two beats, low half of the line first          |
+-----------+---------------------------------------+------------------------------------------------+
| AxSIZE    | 5                                     | 32 bytes                                       |
+-----------+---------------------------------------+------------------------------------------------+
| AxBURST   | INCR                                  |                                                |
+-----------+---------------------------------------+------------------------------------------------+
| AxCACHE   | 4'b0011                               |                                                |
+-----------+---------------------------------------+------------------------------------------------+
| AxPROT,   | 0                                     |                                                |
| AxLOCK,   |                                       |                                                |
| AxQOS     |                                       |                                                |
+-----------+---------------------------------------+------------------------------------------------+

Responses may return out of order across IDs, and the two beats of one ID
return in order. R beats are routed by RID into the line buffer of their
MSHR and B responses by BID to their WBB entry. RREADY and BREADY are held
high outside reset. The W beats of a write carry the entry's strobes, so a
partial entry writes only its written bytes.

8.2 Token Buckets
-----------------

Each partition has a minimum bucket and a maximum bucket. Both are signed
counts of eighths of a byte, and a share is given in units of 1/256.
The two buckets refill on different clocks:

* The maximum bucket refills by time. It gains ``PART_BW.MAX`` eighths of a
  byte in every cycle, which is MAX/256 of the port's nominal 32 bytes per
  cycle, so it caps the partition's rate in absolute terms.
* The minimum bucket refills by traffic. Every line that the memory port
  issues, on AR or on AW and for whichever partition, adds 2 x
  ``PART_BW.MIN`` eighths of a byte (MIN/256 of 64 bytes) to the minimum
  bucket of every partition. A cycle that issues on both channels adds
  twice that amount.

The minimum buckets therefore run on a virtual clock that advances once per
line delivered, so a partition's guaranteed bytes are a fraction of what
the memory accepts, at whatever rate it accepts them, rather than of the
port's nominal rate. When the minima of the partitions that have traffic
sum to 256, the minimum refills add exactly the 64 bytes that each issue
takes. Both refills are exact.

The limits of the buckets are listed in the next table, where the depth B
is max(``REG_BURST``, 4) lines.

+----------------+-------------------------------------------+----------------------+
| Bucket         | Top                                       | Bottom               |
+================+===========================================+======================+
| maximum        | B                                         | minus B              |
+----------------+-------------------------------------------+----------------------+
| minimum        | B, or one line once the partition has had | minus B              |
|                | no read or write candidate for 64 cycles  |                      |
+----------------+-------------------------------------------+----------------------+

The depth bounds what an idle partition saves in its maximum bucket. Both
buckets are kept at least four lines deep. A partition gains less than one
line of minimum bucket per issue, and the class is read from bucket values
up to one cycle old (section 8.3), so a bucket of one or two lines that
sits at the top across an issue it does not win loses refill, and one that
was refilled for its next issue can still read as empty. A partition that
has had no candidate for 64 cycles keeps at most one line of guaranteed
bytes, so one that wakes starts no more than a line ahead of its share.
Shorter gaps, as between the issue of one miss and the next, leave the
bucket as it is, because cutting it there would hand a busy partition's
guaranteed bytes to the excess class.

Ordinary issues never reach the bottom (section 8.3). Forced lines can
take the maximum bucket to its bottom (section 8.5), and the part of a
charge below it is forgiven, so no partition owes more than B. No charge
is cut at the bottom of the minimum bucket, because a forced line takes
from it only while it is at least four lines above the bottom. Debt in
either bucket is kept across a change of share, so a partition whose
forced lines left debt starts up to B lines behind its share. Reset
clears both buckets of every partition.

Every bucket is updated in every cycle, and each update applies the
limits, so a lower burst depth takes effect even where nothing is added.

8.3 Selection
-------------

A candidate is a read of an MSHR that may issue or a WBB entry that may
issue. Its class is set by the buckets of its charged partition, as the
next table shows.

+------------+----------------------------------+---------------------------------+
| Class      | Minimum bucket                   | Maximum bucket                  |
+============+==================================+=================================+
| guaranteed | at least 64 bytes                | at least 64 bytes               |
+------------+----------------------------------+---------------------------------+
| excess     | less than 64 bytes               | at least 64 bytes               |
+------------+----------------------------------+---------------------------------+
| held       | any value                        | less than 64 bytes              |
+------------+----------------------------------+---------------------------------+

The memory port issues at most one read on AR and one write on AW per cycle,
and picks each on its own. A forced entry (section 8.5) goes before every
other write candidate. Guaranteed candidates go before excess ones,
round-robin over partitions within each class, and a held candidate is
issued only when it is forced. While an unforced guaranteed line is in
AxVALID on one channel, the other channel is under an excess hold. It picks
no excess candidate and issues no excess winner picked earlier, and such a
winner is kept until the hold ends unless a forced or guaranteed pick
replaces it. While two or more partitions had a candidate in the previous
cycle and at least one of them has a nonzero ``MIN``, the channels also
take the excess in turns. A channel is then under the excess hold when the
other channel has the excess turn and has excess candidates. These are the
partitions with a candidate in the previous cycle whose class is now
excess, and an unforced excess winner that waits for the port. The turn
passes to the other channel with every issued line that is not guaranteed,
forced lines included, and is at AR after reset. Among the guaranteed
candidates, those of partitions whose minimum bucket is more than B less
one line go first, round-robin among themselves.

A partition can owe excess turns on AR. It owes one for every issued
write that leaves its minimum bucket unchanged (table below). It also owes
one for every issued excess read that was picked while no other partition
had an excess read candidate, when the channels take the excess in turns
at the issue. The excess round-robin on AR passes over a partition until
it has paid its owed turns, and each pass pays one. When two or more
partitions have excess read candidates and all of them owe turns, the
turn is served as usual and each of them pays one. A pick with no other
excess read candidate pays nothing. A partition owes at most 15 turns.

The excess round-robin of a channel moves past a partition when it picks
that partition's candidate. An excess winner that a forced or guaranteed
pick replaces before it issues gives its turn back, whatever kept it from
issuing (the excess hold, a busy channel or a maximum bucket emptied since
the pick). The round-robin returns to where it stood before that winner
was picked, and the owed turns that the pick paid are owed again. An
excess winner dropped for want of maximum tokens in a cycle without a
forced or guaranteed pick keeps its turn spent, and the next excess pick
starts after it. Within a
partition, candidates are taken in the order of bank and then MSHR or WBB
entry, starting after the one the partition issued last. Reads and writes
draw on the same buckets. An issued line takes from the buckets of its
charged partition as listed below.

+---------------------------------+------------------+------------------+
| Line issued                     | Minimum bucket   | Maximum bucket   |
+=================================+==================+==================+
| guaranteed                      | minus 64 bytes   | minus 64 bytes   |
+---------------------------------+------------------+------------------+
| excess, not forced              | unchanged        | minus 64 bytes   |
+---------------------------------+------------------+------------------+
| forced, minimum bucket at least | minus 64 bytes   | minus 64 bytes   |
| four lines above its bottom     |                  |                  |
+---------------------------------+------------------+------------------+
| forced, minimum bucket less     | unchanged        | minus 64 bytes   |
| than four lines above its       |                  |                  |
| bottom                          |                  |                  |
+---------------------------------+------------------+------------------+

The near-full rule keeps the refill of a backlogged partition with a
large minimum from being lost. With equal turns, each of eight guaranteed
partitions wins one issue in eight, or 0.125 of a line per issue, while a
partition with ``MIN`` 48 gains 0.1875 of a line per issue.
Its bucket then reaches the top of four lines within about 64 issues, and
the refill above the top returns as excess, split equally, which pulls
every share toward equal. Serving a bucket near its top first spends that
refill while it is still held.

Writes issue as their partitions' victims come, and without owed turns
the AW excess would follow the partition with more dirty lines while the
AR excess is still split equally. A partition whose MSHRs are all waiting
has no read candidate for a while, and the excess reads of the others
then go unopposed. Every excess line that the AR round-robin did not
arbitrate is therefore owed, and the turns passed over later give it back,
so the excess of both channels together stays equal among partitions that
have reads waiting. The 15-turn limit bounds what a partition can be
passed over for after the others have been away.

An excess issue uses bandwidth that no guaranteed candidate wanted, so it
leaves the minimum bucket alone. A partition that has used an idle port
keeps the guaranteed bytes it has earned and owes none, and when another
partition starts, both get their minimum shares from the first full window.
A forced line is issued for another operation's wait, not for spare
bandwidth, and takes from the minimum bucket even when its partition has no
guaranteed bytes left. Otherwise the entries of a partition that are forced
for other partitions' fills would be issued on top of its share. Near the
bottom of the minimum bucket a forced line is charged as excess and owes an
AR turn, so it is paid for in excess turns rather than forgiven, which
matters most for a partition with a small or zero ``MIN``. The four lines
cover the forced line itself and the three other issues that the bucket
value read at the issue can lack.

The excess hold exists because both channels draw on one memory. A memory
that takes AR and AW in the same cycle would otherwise take an excess line
beside each guaranteed one and split its bandwidth evenly between them. The
hold is taken from AxVALID and not from a refusal, because an excess line
picked in the cycle after a guaranteed line was taken would reach AxVALID
beside the next one. A channel whose candidates are all excess therefore
idles for as long as a guaranteed line waits on the other, and the port
carries fewer lines where the memory would have taken both. The hold ends
when the memory takes that line, which under AXI does not depend on the
other address channel. Every write that an operation of the L2 waits on is
forced (section 8.5), and a forced line neither sets the hold nor waits for
it. At the reset settings every line is excess or forced, so the two
channels are picked independently.

The turns exist because a memory that prefers one channel would otherwise
decide the split of the excess. A memory that takes AR first gives AW every
cycle in which ARVALID is low, and the excess writes of one partition then
fill every gap between the reads of another. Where reads fill ARVALID in
every cycle, the same memory never takes an excess write, and the MSHRs
that the writes hold then keep their partition out of every bank (section
7.6). With the turns, an excess line of one channel is followed by one of
the other whenever both have excess candidates, and the owed AR turns split
the AR excess among partitions, so every partition's excess is counted over
both channels together. A turn does not outlast the traffic of the other
channel, because it passes when that channel issues a line that is not
guaranteed. A channel therefore waits for the turn only while the other has
excess candidates and is busy with guaranteed lines.

The turns do not depend on the classes of the partitions. A backlogged
partition with a large minimum spends its bucket as soon as it fills, so it
reads as excess in many cycles, and a partition with a small minimum reads
as excess in nearly all of them. Where no partition with candidates has a
minimum, or only one partition has candidates, the channels stay
independent, so the port's rate at the reset settings is unchanged. An
excess line can wait in AxVALID on each channel at once, so a memory that
takes AR and AW in one cycle still carries two excess lines in that cycle.

A guaranteed pick replaces a waiting excess winner most often when the
winner's own bucket has just reached a line. A partition with a minimum
would otherwise lose an excess turn each time, while one without a minimum
has no guaranteed picks of its own and never does. Giving the turn back
keeps the excess turns of both equal.

The class of a candidate is taken when it is picked, from bucket values at
most one cycle old, and an unforced line is charged by that class. A forced
line is charged by the room of its minimum bucket, read at the issue from
bucket values that lack the charges of the previous cycle and of a read
issued in the same cycle. The buckets are read again at the issue. A
guaranteed pick whose partition has no minimum tokens left by then, or an
unforced pick whose partition has no maximum tokens left, is dropped and a
new pick is made, so each class spends only its own round-robin turns. A
read and a write of one partition may issue in the same cycle. Each issue
is charged in full, so ordinary issues can take a bucket below zero by up
to three lines, and the refill repays that debt like any other.

Refill and charge both happen at the issue. A read or write response other
than OKAY (section 11.2) changes neither, and no issue is refunded.

8.4 Charging
------------

Every issued line is charged to one partition, as listed below, and the
same 64 bytes are added to that partition's ``CNT_MEM_BYTES`` counter.

+---------------------------------------------------+----------------------------------------+
| Transfer                                          | Charged to                             |
+===================================================+========================================+
| line read of an MSHR                              | the requester of the MSHR              |
+---------------------------------------------------+----------------------------------------+
| victim write-back caused by a fill                | the requester of the MSHR              |
+---------------------------------------------------+----------------------------------------+
| line of a non-installing MSHR                     | the requester of the MSHR              |
+---------------------------------------------------+----------------------------------------+
| line written back at install by an MSHR marked by | the requester of the MSHR, the line's  |
| a clean (section 10.3)                            | new owner                              |
+---------------------------------------------------+----------------------------------------+
| write-around                                      | the writer                             |
+---------------------------------------------------+----------------------------------------+
| walker or sweeper write-back                      | the owner of the line                  |
+---------------------------------------------------+----------------------------------------+

8.5 Forced Drain
----------------

A WBB entry that another operation waits on is issued whatever the tokens
of its partition, is still charged, and may take the buckets below zero.
The waiting operations, and the entries they force, are listed below.

+-----------------------------------------------+---------------------------------------------------+
| Waiting operation                             | Entry forced                                      |
+===============================================+===================================================+
| fill, walker set op or write-around that      | the oldest entry of the bank that may issue, one  |
| needs a free entry while the WBB is full      | at a time per bank, the next one only after the   |
|                                               | waiting operation has taken the entry freed       |
+-----------------------------------------------+---------------------------------------------------+
| MSHR whose memory read waits for an entry's B | that entry                                        |
| (memory after write-back)                     |                                                   |
+-----------------------------------------------+---------------------------------------------------+
| released data movement waiting for an entry's | that entry                                        |
| B                                             |                                                   |
+-----------------------------------------------+---------------------------------------------------+
| maintenance or sweep completion (section      | every marked entry                                |
| 10.3)                                         |                                                   |
+-----------------------------------------------+---------------------------------------------------+

An entry charged to the waiting operation's own partition is never forced
for it, and that partition waits for its own tokens. The own partition of
a fill or an MSHR is its requester, and that of a write-around or a
released data movement is the writer or reader. Walker set ops and
completions have no own partition, whether software or the sweep after an
automatic apply started them, so every entry they wait on is forced. The entry freed by a forced drain for a full
WBB goes to the operation that caused it. A forced entry still obeys the
rule of section 5.8, so when an older entry of its line has not received
its B, that older entry is forced first, unless it is charged to the
waiting operation's own partition.

The drain for a full WBB serves the waiting fills, walker set ops and
write-arounds of a bank in turn by kind, and the fills round-robin over
the MSHRs. An operation is served only while the bank has an entry that
may issue and that it may force. An operation whose only such entries are
its own partition's is passed over, so it never holds up the operations
behind it, and it waits for its own tokens or for a free entry.

A fill that needs two entries (a dirty victim and a non-installing dirty
line) keeps the first entry drained for it while the drain forces a second.
When only its own partition's entries are left to force, it is passed over
like any other waiter, and the entry it held is freed. It then waits for
two free entries, or is served again once another partition's entry is
pending.

The WBB of a bank keeps one write-around record, the partition of the
latest ``RETRY_WBB`` notice, and a later notice replaces it. The drain
serves the partition of that record. A write-around whose record was
replaced is not lost. It is dispatched again whenever a WBB entry is free
or reserved for a waiting write-around, takes a free entry or one drained
for its own partition, and otherwise gets ``RETRY_WBB`` again and becomes
the record.

A forced line takes 64 bytes from the maximum bucket whatever its class,
down to its bottom, and from the minimum bucket while that bucket has four
lines of room (section 8.3). The maximum bucket repays its debt by time,
and a partition in debt there issues nothing unforced until it has repaid
it, which takes at most 512 x (B + 1) / ``MAX`` cycles. Its reads can then
still be passed over until it has paid up to 15 owed AR turns. The minimum
bucket repays its debt from the virtual clock, so forced lines come out of
the partition's guaranteed bytes while it has them, and out of its excess
turns after that. Over any interval a partition's bytes, forced lines
included, stay within its maximum share, one burst depth, the
maximum-bucket debt still owed at the end and the forced lines forgiven
at the bottom of the maximum bucket.

A forced drain lets no partition exceed its share by its own traffic,
because its own waits never force its entries. A forced line is repaid
from its buckets unless it was forgiven, and a forgiven line was drained
for another operation's wait.

Reads are never forced. A request of another partition that merges into
or waits on an MSHR (sections 5.7 and 5.9) waits for the read of that MSHR
and therefore for the tokens of its requester. The wait is bounded when the
requester has a nonzero ``MIN`` and its forced lines are a fraction f of
the issued lines below ``MIN``/256. Its minimum bucket is then at most
B + 1 lines short of a line and gains ``MIN``/256 - f of a line per issued
line, so it reaches a line within 256 x (B + 1) / (``MIN`` - 256 x f)
issues. Its maximum bucket refills by time, and its candidates are served
in turn. A requester with ``MIN`` 0, or one whose forced lines reach
``MIN``/256 of the issued lines (for example when software cleans its
dirty lines in bulk), can stay excess, so while guaranteed candidates take
every issue, a request that shares its line waits with it. Such sharing is
outside the isolation conditions of section 5.11. It keeps a partition with a small share from
holding up other partitions' fills, reads and writes and the completion of
maintenance.

8.6 Expected Shares
-------------------

A partition is backlogged in a window when, in every cycle of the window,
it has a read or write candidate, a miss that waits for a slot above its
reserved minimum or a fill that waits for a WBB entry. A miss refused
because its own partition is at its ``PART_MSHR.MAX`` in the bank, or a
request held back by its partition's own ``PART_REQ_LIMIT``, does not count,
because no share rule can give that partition more. The share hold of
section 7.6 keeps such a miss back only while the partition has as many
MSHRs waiting at the port as its share lets it issue soon, and the grants
of section 7.7 serve the fills of partitions behind their share first, so
the buckets and not the MSHRs or the WBB entries set its bytes.

The bytes that each backlogged partition gets in a window of T cycles
follow from the rules above, and a reference model computes them from D,
the bytes that the port issued in the window (counted at the DDR
controller), as below. For partition p, m is its ``PART_BW.MIN`` and its cap
c = ``PART_BW.MAX`` x T / 8 bytes is the refill of its maximum bucket.

1. Each backlogged partition is owed a = min(m x D / 256, c) guaranteed
   bytes. When these sum to D or less, its guaranteed bytes are g = a.
   Otherwise g = min(a, L), with the level L chosen so that the g of the
   backlogged partitions sum to D.
2. The excess is D less the g of the backlogged partitions and less the
   bytes that the partitions which are not backlogged issued in the
   window. Each backlogged partition gets e = min(c - g, L2), with the
   level L2 chosen so that the e sum to the excess, or e = c - g for every
   partition when these sum to less.
3. The expected bytes of the partition are g + e.

Step 2 splits the excess equally because the excess class is served
round-robin, an excess winner replaced by a guaranteed or forced pick keeps
its turn, and every write that leaves the minimum bucket unchanged, forced
or not, takes its partition's next excess turn on AR (section 8.3). So does
every excess read that no other partition contested while the channels take
the excess in turns. While two or more partitions have candidates and one
of them has a minimum, the two channels also take the excess in turns, so
the split does not depend on the order in which the memory takes AR and AW.
The exception is a memory that takes AR first while fills wait for WBB
entries. Excess reads then keep back the writes that the fills wait on, and
with partial-write misses in shared sets a partition at MIN 0 beside one at
MIN 192 gets about twice its expected bytes. Where no partition with
candidates has a minimum, as at the reset settings, the channels are picked
independently, and the excess of AW goes to the partitions with writes at
the rate the memory takes AW. It is exact when every backlogged partition
has a read candidate in every cycle. A partition that lacks read candidates
for a while gets back the excess that the others read meanwhile, up to 15
turns each, in the contested turns that follow. When some backlogged
partitions have writes alone, the excess of AW goes to those, and each
partition is then checked only to lie between g and c.

The outcome of the rule in the cases that verification must cover is
listed in the next table. The examples use a memory that accepts one line
every three cycles (21.3 bytes per cycle) unless they say otherwise.

+-------------------------------+--------------------------------------------------------------+
| Case                          | Outcome                                                      |
+===============================+==============================================================+
| every partition backlogged,   | each gets m/256 of D, below its cap, at any memory rate. A   |
| minima summing to 256         | (192) and B (64) get 16.0 and 5.3 bytes per cycle, 75% and   |
|                               | 25%.                                                         |
+-------------------------------+--------------------------------------------------------------+
| idle partitions               | their minimum buckets hold at most one line and the          |
|                               | rest of their refill is lost. The minima of the backlogged   |
|                               | partitions then sum below 256, and the remainder is excess,  |
|                               | split equally up to each cap. With A at 128 and B at 64      |
|                               | (``MIN`` equal to ``MAX``) and C (64) idle, A and B get 13.3 |
|                               | and 8.0 bytes per cycle. With one line every two cycles both |
|                               | caps bind at 16 and 8 bytes per cycle, and the port is 75%   |
|                               | busy. A partition that starts again first spends the burst   |
|                               | it saved.                                                    |
+-------------------------------+--------------------------------------------------------------+
| share of 1/256                | the minimum bucket gains a quarter of a byte per issue, one  |
|                               | guaranteed line per 256 lines issued, 16 lines in a window   |
|                               | of a fully busy port.                                        |
+-------------------------------+--------------------------------------------------------------+
| minima summing above 256      | step 1 water-fills. Partitions owed less than the level get  |
|                               | all they are owed and the others share the rest equally.     |
|                               | With every cap at 256, A (192), B (64) and C (64) get 50%,   |
|                               | 25% and 25%, and A (256) and B (128) get 50% each. The       |
|                               | buckets above the level saturate and the round-robin of the  |
|                               | guaranteed class sets the level. Minima are scaled in        |
|                               | proportion only by keeping their sum at 256 or less.         |
+-------------------------------+--------------------------------------------------------------+
| ``MIN`` below ``MAX``         | m/256 of D is guaranteed and the rest is excess, shared      |
|                               | equally up to each cap. A partition with ``MIN`` 0 gets      |
|                               | excess only. With A at 64 and 256, B at 64 and 64, C (128)   |
|                               | idle and one line every two cycles, A gets 24 and B 8 bytes  |
|                               | per cycle. G (192) reading beside X (0), which in bypass     |
|                               | mode half reads and half writes full lines, both at ``MAX``  |
|                               | 256, get 87.5% and 12.5% on a memory that takes one line     |
|                               | every two cycles, whether it takes AR first or picks AR or   |
|                               | AW at random. With X at ``MIN`` 1 they get 87.3% and 12.7%   |
|                               | on the same memories.                                        |
+-------------------------------+--------------------------------------------------------------+
| MSHRs short                   | the shares still hold. With eight partitions at 56, 48, 40,  |
|                               | 32, 24, 20, 18 and 18 (``MIN`` equal to ``MAX``), one line   |
|                               | every two cycles and reset MSHR quotas, each gets m/256 of D |
|                               | (section 7.6).                                               |
+-------------------------------+--------------------------------------------------------------+
| ``MIN`` equal to ``MAX``      | the share of D is guaranteed. Excess comes only when other   |
|                               | partitions are idle or the memory is slower than the caps,   |
|                               | and never takes the partition above MAX/8 bytes per cycle.   |
+-------------------------------+--------------------------------------------------------------+
| share rewritten in a window   | a new ``MIN`` applies from the next issue and a new ``MAX``  |
|                               | from the next cycle. Bucket contents are kept, clipped to    |
|                               | the burst depth. The window is split at the cycle the write  |
|                               | takes effect, and its expected bytes are the sum of the      |
|                               | parts, each computed with its own D and settings.            |
+-------------------------------+--------------------------------------------------------------+
| forced drain with debt        | the forced lines count in the window they issue in. The      |
|                               | partition is held until its maximum bucket has repaid them,  |
|                               | so over windows that start and end without maximum-bucket    |
|                               | debt its bytes follow the rule.                              |
+-------------------------------+--------------------------------------------------------------+
| entries forced for other      | the forced lines come out of the guaranteed bytes of the     |
| partitions' fills             | partition they are charged to, and out of its excess turns   |
|                               | once its minimum bucket is near its bottom, so its bytes     |
|                               | follow the rule. A (192) and B (64), both with ``MAX`` 256,  |
|                               | whose misses are partial writes that each write back a dirty |
|                               | line, get 75% and 25%, also with four WBB entries a bank,    |
|                               | where their fills wait for entries (section 7.7). A (192)    |
|                               | beside Z (0), every write of Z forced, get 87.5% and 12.5%.  |
+-------------------------------+--------------------------------------------------------------+
| read and write of one         | both lines advance the virtual clock and both are charged,   |
| partition in one cycle        | which can leave up to three lines of debt (section 8.3).     |
+-------------------------------+--------------------------------------------------------------+
| memory error response         | no effect on the buckets. The line was charged and counted   |
|                               | in the refill at its issue.                                  |
+-------------------------------+--------------------------------------------------------------+
| reset                         | every bucket is cleared. At the reset settings (``MIN`` 0,   |
|                               | ``MAX`` 256) every partition is excess after two cycles and  |
|                               | the port is shared equally.                                  |
+-------------------------------+--------------------------------------------------------------+

Over one window a partition's bytes differ from the expected figure by the
change of its buckets across the window, and by one line for the turn of
the excess round-robin. Forced lines can take a minimum bucket down to
its bottom, so the difference is at most 2B + 1 lines (17 lines at the
reset depth). The target of section 13.1 is relative to the
expected bytes of each partition, over consecutive aligned windows. A
partition whose expected count in a window is below 20 x (2B + 1) lines can
therefore miss it when its buckets swing across the window, for example
when it spends a saved burst, and one whose expected count is below 20
lines can miss it by a fraction of a line because every issue is a whole
line. Eight backlogged partitions with
``MIN`` equal to ``MAX`` at 128, 64, 32, 16, 8, 4, 2 and 2, on a memory that
accepts one line every five cycles, give each 2/256 partition 12 lines
against 12.8 (6.3% low). This is a known limit of the design and does not
change the target.

9 Monitors and Allocation Engine
================================

9.1 Monitor Groups
------------------

Each monitor group g is bound to one partition and enabled by
``MON_CTRL(g)``. A group observes an accepted request when it is enabled,
AxUSER[7:6] equals g and AxUSER[5:0] equals the bound partition. Umon takes
the observed requests in acceptance order, one per cycle, and keeps those
whose global set is sampled (section 3.3). Reads and writes are observed
alike.

A kept access reads its shadow set, finds the tag's LRU position, updates
every position of the set (true LRU over ``NUM_WAYS`` positions, position 0
most recent) and writes the set back. A hit at position k increments
``MON_HITS(g,k)``. A miss installs the tag at position 0 in an invalid way,
or else in the way at the last position. Every kept access increments
``MON_ACCESSES(g)``. Back-to-back accesses to one shadow set are forwarded,
so umon keeps one access per cycle. Monitor counters saturate at
2^32 - 1. The shadow tags hold the full tag, so each monitor is exact on its
sampled sets.

The scaled miss curve of group g at w ways is

    ``misses(w) = (accesses - sum of hits[0 .. w-1]) * RATIO``

A write to ``MON_CTRL(g)`` that changes the enable or the binding clears
the group's live counters, which then count only requests accepted after
the write, and keeps its shadow tags. No group observes a request accepted
before ``STATUS.INIT_DONE`` is set.

9.2 Epochs
----------

The last cycle of the first epoch is the ``EPOCH_LENGTH``-th cycle with
``rst_n`` high. A write to ``EPOCH_LENGTH`` restarts the timer, and the last
cycle of the current epoch is then the ``CYCLES``-th cycle after the one in
which the write's access phase completes. A request belongs to the epoch in
which it was accepted, except that one accepted in an epoch's last cycle
belongs to the next epoch. This holds for the monitor counters and for the
activity record of the allocator alike. At each epoch end every group's
live counters are copied to its snapshot registers and cleared, whether the
group is enabled or not, and the counts include every request that belongs
to the epoch.

A partition is active in an epoch when a request of it belongs to that
epoch (protocol errors excluded) or its floor (``PART_ALLOC.FLOOR``) is
nonzero. A partition is bound when an enabled group is bound to it, and it
is sized from the lowest-numbered such group.

9.3 Allocation
--------------

At each epoch end with ``ALLOC_CTRL.ENABLE`` set, the allocator runs the
steps below on the snapshot counters. Floors and ceilings are
``PART_ALLOC.FLOOR`` and ``PART_ALLOC.CEILING`` as they are in the first
cycle of the run, so a write during a run applies from the next run.

1. If the active partitions, or the sum over them of max(floor, 1), exceed
   ``NUM_WAYS``, the result is infeasible and nothing is applied.
2. Every active partition gets max(floor, 1) ways.
3. Each remaining way goes to the bound active partition below its ceiling
   with the largest marginal gain ``MON_HITS_SNAP(g,n)``, where n is the
   partition's current way count (lowest partition index on a tie). With
   no such partition it goes to the lowest-numbered active partition below
   its ceiling, or to no one.
4. The masks are laid out as in section 9.4. Inactive partitions get an
   empty mask.

A run ends within 256 cycles, so it always ends before the next epoch.

9.4 Mask Layout
---------------

The new masks are built in partition order, from partition 0 upward, from
the live masks as they are when the run starts:

1. Each active partition keeps those of its old ways that no
   lower-numbered partition has already kept, lowest way first, up to its
   new count.
2. The shortfalls are then filled from the ways that no partition kept,
   lowest partition first and lowest way first.

The resulting masks are disjoint, and a bound assertion checks it. Old
masks written by software may overlap, and this layout still yields
disjoint masks. With disjoint old masks it moves only the ways lost and
gained.

9.5 Apply
---------

In automatic mode (``ALLOC_CTRL.MODE`` 1) a feasible result is written to
every shadow mask and committed as one commit (section 6.5), which replaces
any uncommitted shadow mask. The apply waits while a commit is pending and
is never taken in a cycle in which an APB write to ``PART_SHADOW`` or
``MASK_COMMIT`` completes, so such a write is performed and then
overwritten. An apply takes the latest feasible result when it is taken,
so a run that ends while the previous apply still waits replaces it, and
that run has laid out its masks from live masks that do not yet hold the
previous result. In software mode the result waits in
``ALLOC_RESULT`` with ``ALLOC_STATUS.RESULT_READY`` set until software
applies it with ``ALLOC_APPLY`` or a later run replaces it. A run in
software mode that ends while an automatic apply still waits cancels that
apply, and its own result waits for ``ALLOC_APPLY``. An infeasible run sets
``ALLOC_STATUS.INFEASIBLE`` and changes no mask.

9.6 Partition Counters
----------------------

Umon keeps four counters per partition. ``CNT_OCCUPANCY`` is the exact
number of valid lines owned by the partition over every bank, updated from
every bank's tag writes (a way's contribution changes when its state or
owner is written). It equals the tag arrays one cycle after each tag
write. ``CNT_ACCESSES`` and ``CNT_MISSES`` count lookups by
their counted outcome (section 5.4), and ``CNT_MEM_BYTES`` counts the bytes
charged by the regulator. The last three wrap at 2^32.

10 Maintenance
==============

10.1 Operations
---------------

Maintenance operations are clean, invalidate and clean-and-invalidate, on
one way of one set, on an address range or on one partition. They are
started through ``MAINT_CTRL`` and described by the operand registers of
Highworth-L2 Interface. One operation runs at a time.

+-----------------------+---------------------------------------------------------------+
| Operation             | Effect on each selected valid way                             |
+=======================+===============================================================+
| clean                 | a dirty line is written to the WBB and becomes clean          |
+-----------------------+---------------------------------------------------------------+
| invalidate            | the way becomes invalid and dirty data is dropped             |
+-----------------------+---------------------------------------------------------------+
| clean-and-invalidate  | a dirty line is written to the WBB, and the way becomes       |
|                       | invalid                                                       |
+-----------------------+---------------------------------------------------------------+

A way is selected by the set and way scope when it is the given way of the
given bank and set, by the range scope when its rebuilt line address lies
between the base and limit (both included), and by the partition scope when
its owner is the given partition. Pending ways are never selected.

10.2 Walk
---------

The walker visits every set of every bank, all banks in parallel, with one
set op per bank at a time (a set and way operation visits one set). A set op
reads the tag set, selects the matching valid ways and handles the lowest
selected way whose state changes: when cleaning it moves that way's dirty
line to the WBB (charged to the line's owner), and it writes the way's new
state. The walker sends the same set again until no selected way is left,
so a set with k such ways takes k ops and a set with none takes one. A
cleaning op needs one WBB entry. When none is free it changes nothing and
is sent again, and the WBB is drained for it as in section 8.5. A set op
holds the bank input for at most two cycles. The walker's priority slot of
section 5.3 gives it one input slot in every eight cycles, ahead of which
one urgent lookup of another set may be taken, so a walk progresses under
saturating traffic.

When a set op passes a pending way, it marks that way's MSHR and the victim
record the MSHR holds. This covers dirty data that is in flight in the set
while the walk passes it.

10.3 Completion
---------------

At the end of the walk every outstanding victim record and every MSHR
holding dirty data is marked as well. A mark moves with its record on a
supersede or a victim copy. For a clean or a clean-and-invalidate, a marked
MSHR that holds dirty data and installs its line also writes the line to
the WBB and installs it clean. The operation completes when all three
conditions below hold:

* every marked victim record has left its way, a dirty one by entering the
  WBB or by being cancelled with its dirty data handed to a marked MSHR;
* every marked MSHR that holds dirty data has finished its fill, which for
  a clean or a clean-and-invalidate has written its line to the WBB;
* every marked WBB entry (valid at the end of the walk, or written from
  marked data) has received its B. These entries are forced out as in
  section 8.5.

``STATUS.MAINT_DONE`` is then set. Every write whose B was sent before a
clean started is in memory when the clean completes. An invalidate drops
dirty data, and lines that were pending when the walk passed are installed
normally. This rule replaces waiting for the MSHRs that were busy at the
end of the walk, which a supersede can defeat.

10.4 Sweeper
------------

The sweeper uses the same walker. When a commit removes ways from a
partition whose strict bit (``PART_CTRL.STRICT``) is set, a sweep starts. It
clean-and-invalidates every valid line whose owner has the strict bit set
and whose way is outside that owner's live mask. It completes as a clean-
and-invalidate does, without setting ``STATUS.MAINT_DONE``, and
``MAINT_STATUS.SWEEP_BUSY`` is set while it runs or waits.

A sweep runs in passes, and a pass ends when its walk and its completion
have ended. A commit that removes ways from a strict partition while a
pass runs asks for one more full pass, and commits of any other kind ask
for none. A maintenance operation started during a pass runs when that pass
ends, and the pass asked for by the commits that came before or during it
runs after the operation, so the operation waits for at most one pass. A
sweep asked for while a maintenance operation runs starts after the
operation. The sweep ends with a pass that no commit has asked to repeat.
Fills that land after a mask change are checked
against the mask at fill time (section 5.7), so the sweeper never races a
fill into a lost way.

11 Errors
=========

11.1 Data Errors
----------------

A single-bit error is corrected in every read, merge, copy and write-back
and counted in ``ECC_CORR_COUNT``. An uncorrectable word is handled as
follows:

* A read hit returns SLVERR with the data as read, every correctable word
  corrected.
* A partial-write merge keeps the word uncorrectable unless the write
  covers all eight of its bytes. The merged word is written with its
  check bits XORed with 8'h03, which decodes as a double-bit error.
* A write hit that covers every byte of the line replaces the whole row.
  The row it reads on the merge path is not checked, so the write is
  neither counted nor logged, whatever that row holds.
* A victim or walker write-back writes the word to memory as read. Memory
  keeps no check bits, so a later read of that line from memory returns
  OKAY with those bytes undefined until they are written again.
* A victim copy, a WBB entry and an MSHR line buffer carry a poison bit per
  word. A read answered from poisoned data returns SLVERR, an install
  writes a poisoned word with the check bits XORed with 8'h03, and a write
  that covers all eight bytes of a word clears its poison.

Every uncorrectable error found in a data array read is logged with its
address, bank, set and way in the ``ECC_ERR`` registers and sets
``STATUS.UNCORR_ERR``.

11.2 Memory Errors
------------------

A read response other than OKAY marks the MSHR with the first such code,
and the fill follows section 5.7. Every read target gets the memory's code
(SLVERR or DECERR) in each of its responses. The write targets of the
MSHR leave through the WBB with their strobes, since they need no memory
data, and get OKAY. A write response
other than OKAY cannot reach the original writer, so it is logged with its
address in the ``MEM_WERR`` registers and sets ``STATUS.UNCORR_ERR``.

11.3 Upstream Protocol Errors
-----------------------------

A request with any of the faults below gets SLVERR and never reaches a bank
or a monitor:

* AxLEN other than 0;
* AxSIZE other than 6 (64 bytes);
* AxBURST FIXED (0) or the reserved value 3 (INCR and WRAP are both
  accepted, and with one beat they mean the same);
* a partition ID at or above ``NUM_PARTITIONS``.

A read gets AxLEN + 1 R beats with SLVERR, zero data and RLAST on the last
beat. A write takes its AWLEN + 1 W beats, discards them and gets one B
with SLVERR. These requests keep their place in the per-ID order. WLAST is
not checked. The beat count is taken from AWLEN.

11.4 Memory-Side Protocol Errors
--------------------------------

The memory port relies on the DDR controller to return exactly two R beats
for every AR and one B for every AW, with the IDs issued. Behaviour after a
response with an ID that has no outstanding request is undefined, and a
bound checker flags it in simulation.

11.5 APB Errors
---------------

An access to an unmapped or unaligned address, a write of an out-of-range
field and a write that breaks a rule of its register get PSLVERR, as listed
in Highworth-L2 Interface. A refused write changes nothing, and an
erroneous read returns 0.

11.6 Interrupt
--------------

``irq`` is the OR of the sticky status bits ``STATUS.MAINT_DONE`` and
``STATUS.UNCORR_ERR``, each under its bit of ``IRQ_ENABLE``. It is a level
output, driven from a register.

12 Reset and Initialization
===========================

The block has one clock and one reset. No domain or unit is reset alone, so
every reset restarts the whole block, and the coherence unit, the DDR
controller and the APB host must be reset with it.

While ``rst_n`` is low, no port accepts or offers a transfer. AWREADY,
WREADY, ARREADY, BVALID and RVALID of the slave, AWVALID, WVALID, ARVALID,
RREADY and BREADY of the master, PREADY and ``irq`` are low, and
``s_axi_part_full`` is all zero. A reset in mid-traffic abandons every
transfer in flight on every port. Dirty lines are lost, and memory lines
whose write-back was in flight hold undefined data.

Reset clears all control state and no RAM contents. After reset each bank
clears its tag and replacement arrays one set per cycle (``SETS_PER_BANK``
cycles), and umon clears its shadow tags one row per cycle.
``STATUS.INIT_DONE`` is set when both walks have finished. AXI requests are
accepted into the request table from the first cycle after reset, and
dispatch starts when ``STATUS.INIT_DONE`` is set. APB registers are usable from
the first cycle after reset. A maintenance operation started during
initialization starts its walk when initialization ends.

13 Performance
==============

13.1 Targets
------------

The block meets the targets below at the default build. How each is
measured is given in the Highworth-L2 Verification Plan.

+------------------------------------------+-----------------------------------------------------------+
| Target                                   | Value                                                     |
+==========================================+===========================================================+
| unloaded read hit                        | first R beat within 10 cycles of the AR handshake         |
+------------------------------------------+-----------------------------------------------------------+
| latency-class hit, others saturating     | 99th percentile within 16 cycles                          |
+------------------------------------------+-----------------------------------------------------------+
| hits spread over the banks               | at least 0.9 lines per cycle upstream                     |
+------------------------------------------+-----------------------------------------------------------+
| miss stream, 128-cycle loaded latency    | memory port at least 85% busy                             |
+------------------------------------------+-----------------------------------------------------------+
| oversubscribed memory port               | each partition within 5% of its configured share over     |
|                                          | 8,192-cycle windows                                       |
+------------------------------------------+-----------------------------------------------------------+
| monitor accuracy                         | scaled miss curve within 10% of the full-cache figure at  |
|                                          | every way count with at least 1,000 misses                |
+------------------------------------------+-----------------------------------------------------------+
| reserved minimum                         | a request within it enters an MSHR within 16 cycles       |
+------------------------------------------+-----------------------------------------------------------+

The targets are read as follows:

* The latency-class figure counts every read hit of the partition whose ID
  has no older read outstanding at its handshake. A hit behind an older
  miss of its own ID waits for that miss under the per-ID order of section
  6.4, so its latency reflects the choice of IDs rather than the cache.
* The memory port is busy for one cycle per 32 bytes moved on R or on W,
  so the write-backs of a miss stream with dirty victims count, as they
  draw on the same buckets as its reads.
* The port is oversubscribed when the backlogged partitions ask for more
  lines than the memory accepts, at whatever rate it accepts them. Each
  partition's configured share is then its expected bytes of section 8.6,
  and the figure is relative to it. When the minima sum to 256 and every
  partition with a nonzero ``MIN`` is backlogged, that is ``PART_BW.MIN``/256
  of the bytes the memory accepted.
* The monitor figure applies to traffic whose accesses are spread evenly
  over the global sets, as set sampling assumes. A footprint confined to a
  few sets is sampled in full or not at all.
* The reserved-minimum figure holds under the conditions of section 7.4.

13.2 Hit Pipeline
-----------------

The stage budget of an unloaded read hit is listed below. It leaves one
cycle spare and holds only because an in-order response bypasses the
response buffer (section 6.4).

+-------+-------------------------------------------------------------+
| Cycle | Stage                                                       |
+=======+=============================================================+
| 0     | AR handshake                                                |
+-------+-------------------------------------------------------------+
| 1     | request table write, AxUSER decode                          |
+-------+-------------------------------------------------------------+
| 2     | admission select                                            |
+-------+-------------------------------------------------------------+
| 3     | dispatch register, tag and replacement RAM address          |
+-------+-------------------------------------------------------------+
| 4     | tag and replacement RAM read                                |
+-------+-------------------------------------------------------------+
| 5     | way compare, hit way, MSHR and WBB match                    |
+-------+-------------------------------------------------------------+
| 6     | data RAM read                                               |
+-------+-------------------------------------------------------------+
| 7     | SECDED correction                                           |
+-------+-------------------------------------------------------------+
| 8     | bank output, in-order check, response select                |
+-------+-------------------------------------------------------------+
| 9     | R register, RVALID                                          |
+-------+-------------------------------------------------------------+

13.3 Miss Turnaround
--------------------

At a 128-cycle loaded latency, 85% of the port needs each of the 64 MSHRs
to turn round in at most 150 cycles, from one allocation to the next. The
budget is listed below. ``REQ_ENTRIES`` is 128 so that misses are waiting
when MSHRs free, and the early wake of section 7.3 overlaps their lookup
with the fill. With dirty victims each fill also holds a WBB entry for
about 131 cycles, which the 16 entries per bank cover.

+--------------------------------------------+--------+
| Step                                       | Cycles |
+============================================+========+
| allocation to AR                           | 4      |
+--------------------------------------------+--------+
| loaded memory latency                      | 128    |
+--------------------------------------------+--------+
| two R beats                                | 2      |
+--------------------------------------------+--------+
| last R beat to the MSHR freeing            | 6      |
+--------------------------------------------+--------+
| freeing to the next allocation             | 7      |
+--------------------------------------------+--------+
| total                                      | 147    |
+--------------------------------------------+--------+

The clock period is 2.35 ns, about two 32-bit adder delays at the slow
corner. The way compare with victim choice, admission selection over 128
entries and the memory port's pick over every candidate each take two
stages, and SECDED decode has its own stage.

14 Protocol Models
==================

The messages between the request table, the bank, the MSHRs, the WBB and
memory, and the bank pipeline cycle by cycle, are model-checked before the
bank and miss handling RTL is written. The models, what they leave out and
their counterexamples are given in Highworth-L2 Protocol Models, and each
counterexample is a directed test of the Highworth-L2 Verification Plan.
The rules the models needed are stated in sections 5.5, 5.7, 5.8, 5.9,
6.2, 10.2 and 10.3.

Three rules of this specification differ from the models and are not
checked by them. They are covered by directed tests instead
(``top_write_bounce`` for the first two, ``top_wait_rematch`` for the
third):

* a write that finds its line pending merges into the MSHR as a target,
  where the models make it wait (section 5.7);
* a released write that finds a non-installing MSHR merges into it, where
  the message model makes it wait (section 5.9);
* a lookup that finds a non-installing MSHR allocates an MSHR that matches
  the line again when that MSHR's fill has ended (section 5.5), where the
  message model makes the lookup wait on it.

With the last rule a memory read and a WBB write of one line are never
outstanding together, which is stricter than the message model requires.

15 References
=============

The monitors and the allocator follow two published designs, cited below.
Only their shadow-tag monitoring, set sampling and greedy capacity
allocation are used.

+--------------------------------------------------------+-----------------------------------------------------+
| Document                                               | Used for                                            |
+========================================================+=====================================================+
| Hybrid L2 NUCA Design and Management Considering Data  | section IV-A, cache capacity allocation: virtual    |
| Access Latency, Energy Efficiency, and Storage         | tags with per-recency hit counters, the stack       |
| Lifetime                                               | property of LRU, greedy allocation with a minimum   |
|                                                        | share per core                                      |
+--------------------------------------------------------+-----------------------------------------------------+
| EnCache: A Dynamic Profiling Based Reconfiguration     | section 3.1, profiling cache design: tag-only       |
| Technique for Improving Cache Energy Efficiency        | monitoring of sampled sets                          |
+--------------------------------------------------------+-----------------------------------------------------+

The related documents of the block are Highworth-L2 Interface (ports and
registers), Highworth-L2 Unit Interfaces (buses between the units),
Highworth-L2 Protocol Models, Highworth-L2 Design Review and Highworth-L2
Verification Plan.
