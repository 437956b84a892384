==============================
Highworth-L2 Unit Interfaces
==============================

1 Conventions
=============

The units of Highworth-L2 talk over point-to-point buses that are named
from the side that drives the valid signal. A unit that sends on a bus uses
the ``m_`` prefix for it and the receiving unit uses ``s_``. Every bus is
registered at its source unless a row below says otherwise, so a receiver
may use the signals combinationally in the cycle they arrive. All units run
on ``clk`` and are reset by the synchronous, active-low ``rst_n``. Every
internal valid is low from the first clock edge of a reset until the reset
ends, so a receiver ignores its inputs only in the first cycle of a reset.

The widths below use these names, derived from the build parameters and
the shared definitions header (``rtl/include/hw_l2_defs.vh``).

.. list-table:: Derived widths
   :header-rows: 1

   * - Name
     - Value
     - Default
   * - ``LINE_W``
     - ``ADDR_WIDTH`` - 6
     - 34
   * - ``BANK_W``
     - log2(``NUM_BANKS``), at least 1
     - 2
   * - ``SET_W``
     - log2(``SETS_PER_BANK``)
     - 10
   * - ``TAG_W``
     - ``LINE_W`` - log2(``NUM_BANKS``) - ``SET_W``
     - 22
   * - ``ENTRY_W``
     - log2(``REQ_ENTRIES``)
     - 7
   * - ``PART_W``
     - 6 (``HW_L2_PART_W``)
     - 6
   * - ``MSHR_W``, ``WBB_W``
     - 4
     - 4

A line address (``line``) is the byte address without its six offset bits.
Bank, set and tag are taken from it by ``hw_l2_addr_map`` and a line address
is rebuilt from them by ``hw_l2_addr_build``. Both are combinational and
follow the address map of the specification (Highworth-L2 Specification,
section on the address map).

Flattened vectors carry one field per index, index 0 in the lowest bits
(for example ``s_rd_line[i*LINE_W +: LINE_W]`` is MSHR ``i``). Bank ``b``,
MSHR ``m`` is index ``b*MSHRS_PER_BANK + m``.

2 Ingress
=========

2.1 Requests to admission
-------------------------

Ingress presents every accepted request that passed the protocol checks to
admission, in acceptance order, at most one per cycle. It is presented in
the cycle after the AR or AW handshake (cycle 1 of the hit budget) and
admission always takes it. A request that fails the protocol checks is
answered inside ingress and is never presented. The write data of a write
may arrive later, and its arrival is reported separately.

.. list-table:: Ingress to admission
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``m_req_valid``
     - 1
     - a new request in entry ``m_req_entry``
   * - ``m_req_entry``
     - ``ENTRY_W``
     - request table entry, the tag the request carries to its response
   * - ``m_req_write``
     - 1
     - 1 for AW, 0 for AR
   * - ``m_req_partition``
     - ``PART_W``
     - AxUSER[5:0]
   * - ``m_req_id``
     - 8
     - AxID
   * - ``m_req_line``
     - ``LINE_W``
     - AxADDR[ADDR_WIDTH-1:6]
   * - ``m_req_bank``, ``m_req_set``, ``m_req_tag``
     - ``BANK_W``, ``SET_W``, ``TAG_W``
     - decoded from ``m_req_line``
   * - ``m_wdata_valid``
     - 1
     - the W beat of entry ``m_wdata_entry`` is in the write data buffer
   * - ``m_wdata_entry``
     - ``ENTRY_W``
     - never reported before the same entry's ``m_req_valid`` cycle

2.2 Write data buffer read port
-------------------------------

Admission reads a write's data and strobes when it dispatches the write or
the write's data movement. The port is always ready and returns the row in
the next cycle. Reading an entry whose W beat has not been reported gives
undefined data.

.. list-table:: Write data buffer read port
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``s_wdb_rd_en``
     - 1
     - read entry ``s_wdb_rd_entry``
   * - ``s_wdb_rd_entry``
     - ``ENTRY_W``
     - entry
   * - ``s_wdb_rd_data``
     - 512
     - write data, valid the cycle after ``s_wdb_rd_en``
   * - ``s_wdb_rd_strb``
     - 64
     - byte strobes, same cycle as the data

2.3 Responses from the banks
----------------------------

Each bank has one response port into ingress, driven from a register of the
bank. It carries both read data and write completions, and ingress knows
from its table which one an entry is. Ingress takes at most one response
per cycle over all banks, latency-class partitions first, then the oldest
request. A taken response goes straight into the R or B register when its
entry has no older outstanding response of the same ID and channel, the
channel register is free in that cycle and no buffered response of higher
priority waits for that channel, otherwise into the response buffer.
A response taken in cycle 8 of the hit budget is on R in cycle 9.
Every R and B output, ID and response code included, is driven from the
channel register, and only RVALID and BVALID pass a reset gate. A buffered
response picked to leave passes a read stage and a data stage on its way to
the R register, or one queue stage on its way to the B register, and an
entry in these stages or in a channel register no longer counts as
waiting. The buffer therefore never holds a waiting response for every
entry. With both channels busy, up to five entries are outside it.
A bank may replace the response it offers before it is taken, so that a
latency-class response goes first: ``s_rsp_entry``, ``s_rsp_resp`` and
``s_rsp_data`` can change while ``s_rsp_valid`` stays high, and the offered
response goes later.

.. list-table:: Bank response port (one per bank)
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``s_rsp_valid[b]``
     - 1
     - response of entry ``s_rsp_entry``
   * - ``s_rsp_ready[b]``
     - 1
     - response taken in this cycle (combinational from the valids)
   * - ``s_rsp_entry``
     - ``ENTRY_W`` each
     - request table entry
   * - ``s_rsp_resp``
     - 2 each
     - OKAY, SLVERR for a double-bit data error, or the memory's code
   * - ``s_rsp_data``
     - 512 each
     - read data, ignored for writes

2.4 Completions to admission
----------------------------

Ingress reports each taken response to admission in the next cycle. This
releases the entry's line-and-ID chain. Exactly one completion is reported
for every request presented on ``m_req_valid``.

.. list-table:: Completion report
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``m_done_valid``
     - 1
     - the response of entry ``m_done_entry`` has been taken
   * - ``m_done_entry``
     - ``ENTRY_W``
     - entry

2.5 Monitor feed and activity
-----------------------------

Every request presented to admission is also reported on the activity port,
and those whose monitor group is enabled and bound to the request's
partition are reported on the monitor port, both in acceptance order in the
same cycle as ``m_req_valid``.

.. list-table:: Monitor feed and activity
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``m_act_valid``
     - 1
     - a request of partition ``m_act_partition`` was accepted
   * - ``m_act_partition``
     - ``PART_W``
     - partition
   * - ``m_mon_valid``
     - 1
     - a request for monitor group ``m_mon_group``
   * - ``m_mon_group``
     - 2
     - AxUSER[7:6]
   * - ``m_mon_bank``, ``m_mon_set``, ``m_mon_tag``
     - ``BANK_W``, ``SET_W``, ``TAG_W``
     - decoded line address

2.6 Configuration inputs
------------------------

The control unit drives these from registers. Ingress samples them every
cycle, and a change applies to requests accepted and responses selected
from the next cycle on.

.. list-table:: Ingress configuration
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``cfg_latency_class``
     - ``NUM_PARTITIONS``
     - latency-class bit of each partition
   * - ``cfg_req_limit``
     - 8 x ``NUM_PARTITIONS``
     - REQ_LIMIT of each partition, 3 to ``REQ_ENTRIES``
   * - ``cfg_req_reserve``
     - 8
     - REQ_RESERVE
   * - ``cfg_group_partition``
     - 6 x 4
     - partition bound to each monitor group
   * - ``cfg_group_enable``
     - 4
     - monitor group enables

3 Memory port
=============

3.1 Read candidates
-------------------

Every MSHR of every bank is a read candidate. The miss unit holds
``s_rd_pending`` for an MSHR from the cycle its memory read may be issued
until the cycle after the memory port issues it. The memory port issues at
most one read per cycle and must not issue a candidate twice, so it masks
candidates it has issued until their pending bit has dropped.

.. list-table:: Read candidates (miss units to memory port)
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``s_rd_pending``
     - ``NUM_BANKS`` x 16
     - the MSHR needs its line from memory
   * - ``s_rd_partition``
     - ``PART_W`` each
     - partition charged for the read (the requester)
   * - ``s_rd_line``
     - ``LINE_W`` each
     - line address
   * - ``m_rd_issue_valid``
     - 1
     - the read of MSHR ``m_rd_issue_mshr`` in bank ``m_rd_issue_bank`` is on AR
   * - ``m_rd_issue_bank``, ``m_rd_issue_mshr``
     - ``BANK_W``, ``MSHR_W``
     - candidate issued

3.2 Write candidates
--------------------

Every write-back buffer entry is a write candidate, with the partition it
is charged to and its charge class. ``s_wr_pending`` is low for an entry
while an older entry of its line has not received its B. The miss unit
raises ``s_wr_forced`` for every entry that must be drained whatever the
tokens of its partition (Highworth-L2 Specification, section 8.5), and the
memory port issues a forced entry ahead of every other write candidate,
round-robin over the forced entries of all banks.

.. list-table:: Write candidates (miss units to memory port)
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``s_wr_pending``
     - ``NUM_BANKS`` x 16
     - the entry is ready to be written to memory
   * - ``s_wr_partition``
     - ``PART_W`` each
     - partition charged for the write
   * - ``s_wr_charge``
     - 2 each
     - charge class (``HW_L2_CHARGE_*``)
   * - ``s_wr_line``
     - ``LINE_W`` each
     - line address
   * - ``s_wr_forced``
     - ``NUM_BANKS`` x 16
     - the entry is forced (only with its ``s_wr_pending`` bit)
   * - ``s_wr_force``
     - ``NUM_BANKS``
     - one forced entry of the bank, ``s_wr_force_entry``
   * - ``s_wr_force_entry``
     - ``WBB_W`` each
     - that entry
   * - ``m_wr_issue_valid``
     - 1
     - entry ``m_wr_issue_entry`` in bank ``m_wr_issue_bank`` is picked, and its AW will be issued
   * - ``m_wr_issue_bank``, ``m_wr_issue_entry``
     - ``BANK_W``, ``WBB_W``
     - candidate issued

The miss unit raises an entry's ``s_wr_forced`` bit in the cases below and
holds it until the entry is issued. An entry is never forced for a waiting
operation whose own partition (the requester of a fill or an MSHR, the
writer or reader of a released data movement) is the entry's charged
partition. Walker set ops and completions have no own partition. When a
forced entry has an older entry of its line without its B, the older entry
is forced instead, under the same exception.

* A fill, a walker set op or a write-around waits for a WBB entry while
  every entry is valid or reserved. The oldest entry of the bank with
  ``s_wr_pending`` high that is not charged to the waiting operation's own
  partition is forced, one at a time per bank, and the entry
  freed by its B is reserved for the waiting operation (sections 6.1, 6.5
  and 8.3). The waiting operations are served in turn by kind, the fills
  round-robin over the MSHRs, and one with no such entry is passed over.
* An MSHR whose memory read waits for an entry's B (memory after
  write-back), or a released data movement that waits for an entry's B
  (the WBB wait notice of section 6.2), forces that entry.
* Every entry marked after ``m_mark_valid`` is forced (section 8.4).

The miss unit also drives ``s_wr_force`` with the oldest entry whose
``s_wr_forced`` bit is high. The memory port treats ``s_wr_force`` with
``s_wr_force_entry`` as one more forced bit, so it adds no entry that the
rules above do not choose.

3.3 Write data
--------------

The memory port fetches the data of a picked write from its bank with a
request and ready handshake. A slave may wait for W before it raises
AWREADY, so the W beats of a write must never wait for its AW handshake:
the data is fetched when the write is picked, and WVALID may come before,
with or after AWVALID, always in AW order. The bank returns the 512 data bits and 64
strobes on ``s_wdat_valid`` one or more cycles later, in request order per
bank, and the memory port always takes them. The two W beats carry the low
and then the high half of the row with the matching strobes. A WBB entry
keeps its data until its B.

.. list-table:: Write data
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``m_wdat_req_valid``
     - ``NUM_BANKS``
     - request for the data of entry ``m_wdat_req_entry``
   * - ``m_wdat_req_ready``
     - ``NUM_BANKS``
     - request taken (driven by the miss unit)
   * - ``m_wdat_req_entry``
     - ``WBB_W``
     - entry
   * - ``s_wdat_valid``
     - ``NUM_BANKS``
     - data returned
   * - ``s_wdat_data``
     - 512 each
     - data
   * - ``s_wdat_strb``
     - 64 each
     - byte strobes

3.4 Read data and write responses
---------------------------------

R beats are routed by RID to the bank and MSHR, and B responses by BID to
the bank and WBB entry. Both buses are shared over banks with one valid per
bank. The miss units take a beat or a response every cycle, so RREADY and
BREADY are held high outside reset.

.. list-table:: Memory responses (memory port to miss units)
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``m_fill_valid``
     - ``NUM_BANKS``
     - an R beat for bank b
   * - ``m_fill_mshr``
     - ``MSHR_W``
     - MSHR
   * - ``m_fill_beat``
     - 1
     - 0 for the low half of the line, 1 for the high half
   * - ``m_fill_data``
     - 256
     - beat data
   * - ``m_fill_resp``
     - 2
     - RRESP of the beat
   * - ``m_wr_done_valid``
     - ``NUM_BANKS``
     - B for bank b
   * - ``m_wr_done_entry``
     - ``WBB_W``
     - WBB entry
   * - ``m_wr_done_resp``
     - 2
     - BRESP

The beat index is counted by the memory port per RID, because the DDR
controller returns the two beats of one ID in order.

3.5 Error log and charges
-------------------------

A write response other than OKAY is reported to the control unit with the
line address of the write, which the memory port keeps for every
outstanding AW. Each issued line is reported as a 64-byte charge to its
partition for the per-partition byte counters.

.. list-table:: Error log and charge events
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``m_werr_valid``
     - 1
     - a write got BRESP other than OKAY
   * - ``m_werr_line``
     - ``LINE_W``
     - line address of that write
   * - ``m_werr_resp``
     - 2
     - BRESP
   * - ``m_charge_rd_valid``, ``m_charge_rd_partition``
     - 1, ``PART_W``
     - a read was issued for the partition
   * - ``m_charge_wr_valid``, ``m_charge_wr_partition``
     - 1, ``PART_W``
     - a write was issued for the partition

3.6 Regulator
-------------

The regulator of the memory port keeps a minimum and a maximum bucket per
partition as signed counts of eighths of a byte. In every cycle the
maximum bucket of partition p gains ``cfg_bw_max`` of p. The minimum bucket
of every partition gains 2 x ``cfg_bw_min`` of that partition for each line
issued in the cycle on AR or AW, whatever its partition, so a cycle with
``m_rd_issue_valid`` and ``m_wr_issue_valid`` both high adds 4 x
``cfg_bw_min``. Every bucket is updated in every cycle. With B equal to
max(``cfg_burst``, 4) x 512, the maximum bucket is kept between -B and B,
and the minimum bucket between -B and B, or 512 once its partition has had
no candidate left to issue for 64 cycles (Highworth-L2 Specification,
section 8.2). Reset clears them.

An issued line takes 512 from the buckets of its charged partition as
listed below. The class of an unforced line is that of the candidate when
it was picked, taken from bucket values at most one cycle old. The
minimum bucket of a forced line is compared at the issue, from a flag that
the regulator registers with the class bits. A read and a write issued in
one cycle for the same partition are both charged.

.. list-table:: Bucket charge per issued line
   :header-rows: 1

   * - Line issued
     - Minimum bucket
     - Maximum bucket
   * - guaranteed (both buckets at least 512)
     - minus 512
     - minus 512
   * - excess (maximum bucket at least 512, minimum bucket below), not forced
     - unchanged
     - minus 512
   * - forced, minimum bucket at least 4 x 512 - B
     - minus 512
     - minus 512
   * - forced, minimum bucket below 4 x 512 - B
     - unchanged
     - minus 512

Forced write candidates go first, then guaranteed and then excess
candidates, round-robin over partitions within each class. Among the
guaranteed candidates, a partition whose minimum bucket is above B - 512
goes first, read from the same bucket values as the class. Held candidates
that are not forced wait. While an unforced guaranteed line is in AWVALID,
no excess candidate is picked or issued on AR, and the same holds on AW
while such a line is in ARVALID. While two or more partitions have
candidates and one of them has a minimum, the two channels also take the
excess in turns (Highworth-L2 Specification, section 8.3). Reads and
writes are selected separately and draw on the same buckets. Each write
that leaves the minimum bucket unchanged adds one to an owed count of its
partition (at most 15). The excess round-robin on AR passes over a
partition whose count is not zero, and every turn it passes over takes one
from the count. When every excess read candidate belongs to a partition
with owed turns, the pick is made as usual and each of those partitions
pays one. An excess winner that a forced or guaranteed pick replaces
before it issues gives its round-robin turn back, and the owed turns its
pick took are added again. The settings below
come from the control unit (section 8.1).

.. list-table:: Regulator configuration (control unit to memory port)
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``cfg_bw_min``
     - 9 x ``NUM_PARTITIONS``
     - ``PART_BW.MIN``, refill in quarters of a byte per issued line
   * - ``cfg_bw_max``
     - 9 x ``NUM_PARTITIONS``
     - ``PART_BW.MAX``, refill in eighths of a byte per cycle
   * - ``cfg_burst``
     - 8
     - ``REG_BURST``, bucket depth in 64-byte lines

4 Admission and Banks
=====================

4.1 Naming and Bank Timing
--------------------------

From this section on, each table names a bus at the unit that drives its
valid signal, with the ``m_`` prefix, and the receiving unit uses the same
name with ``s_``. A ready signal, and data returned at a fixed latency on
the same bus, keep the bus's name. Level signals driven from configuration
registers carry ``cfg_``. A bank-side module (``hw_l2_bank``,
``hw_l2_miss``) has one copy of each signal. Admission, umon, the allocator
and the control unit see every bank, so their ports are flattened by bank
as in section 1 and marked "each" in the width column.

The further widths below are used in sections 4 to 9.

.. list-table:: Further derived widths
   :header-rows: 1

   * - Name
     - Value
     - Default
   * - ``WAY_W``
     - ceil(log2(``NUM_WAYS``))
     - 4
   * - ``WIN_SLOTS``
     - 8, the most ops one bank can hold in its same-set window
     - 8
   * - ``POISON_W``
     - 8, one poison bit per 64-bit word of a line
     - 8
   * - ``COUNT_W``
     - 5, a count of MSHRs or ways (0 to 16)
     - 5

Every bank takes at most one op per cycle at its input, from the walker,
the miss unit or admission (Highworth-L2 Specification, section 5.3). The
buses of sections 4 to 6 are timed from the cycle an op is taken. The table
below gives those cycles for a lookup, numbered as in the hit pipeline of
the specification (section 13.2), so an op taken in cycle 3 has its outcome
in cycle 7. The bank designer may add stages only where no bus below is
timed.

.. list-table:: Bank stages of a lookup
   :header-rows: 1

   * - Cycle
     - Bank stage
     - Bus activity
   * - 3
     - op taken, tag and replacement RAM address
     - ``m_op`` taken, or ``m_fill_op`` or ``m_walk``
   * - 4
     - tag and replacement RAM read
     - ``m_cam`` request to the miss unit, write data buffer read by
       admission
   * - 5
     - way compare, first victim choice stage
     - ``m_cam`` results, write data at the bank
   * - 6
     - second victim choice stage, data RAM read
     - ``m_forward`` request
   * - 7
     - SECDED correction, outcome register
     - ``m_out``, ``m_alloc``, ``m_merge``, ``m_victim_dirty``,
       ``m_count``, forwarded data returned
   * - 8
     - response register
     - ``m_rsp`` (earliest), ``m_copy``, write-around push

4.2 Dispatch
------------

Admission presents at most one op per bank per cycle. An op is taken when
``m_op_valid`` and ``m_op_ready`` are both high. An op that is not taken
may be withdrawn or replaced in the next cycle, because admission re-picks
every cycle and a withdrawn op has read no state. A grant counts as
outstanding only from the cycle its op is taken. ``m_op_grant`` is decided
from admission's counts at the start of the cycle before the op is
presented, plus the take of that cycle when there is one, and is judged
again in every cycle the op stays presented (Highworth-L2 Specification,
section 7.5). No port input of the cycle is used for it except
``m_op_ready`` of that take and the ``m_port_waiting`` level. Admission presents a write
op (``WRITE`` or ``MOVE_WRITE``) to at most one bank in any cycle, so at
most one write is taken per cycle over all banks.

Admission marks a lookup (``READ`` or ``WRITE``) of the urgent class
(Highworth-L2 Specification, section 7.1) with ``m_op_urgent``. It presents
the oldest urgent lookup of a bank even while its set is in the bank's
window (section 4.5), and presents no other op to that bank while that
lookup waits at the input. Data movements are never marked urgent.

The bank drives ``m_op_ready`` from its own registers and from ``m_op_set``
and ``m_op_urgent``. It is low in a cycle in which the walker or a fill
takes the input, the input is held for a second array access, a mask commit
holds the input (section 8.2), the bank is initializing, the bank's
response queue has no free slot for the op (the last slot is kept for
urgent lookups), or an op taken earlier with the
set ``m_op_set`` has not ended its window by the previous cycle (section
4.5). Every taken op of admission reserves one slot of the bank's response
queue until its response leaves or its outcome needs none, so the queue
never overflows and the pipeline never stalls behind ``m_rsp_ready``.

The bank chooses among its sources each cycle in the order below, taking
the first op that may be taken (its set is not in the window and no hold
stops it):

1. a walker set op in its priority slot, which opens in one cycle of every
   eight while ``m_walk_valid`` is high and stays open until that op is
   taken, but does not apply in a cycle in which its set is in the window
   or it must yield to an urgent lookup (rule below). While the slot is
   open, the first op with ``m_op_urgent`` of another set that can be taken
   goes ahead of the walker op, and later ones do not;
2. a fill op, except when a fill and an op with ``m_op_urgent`` can both be
   taken, in which case a turn bit decides, reset to the urgent lookup and
   passed to the other source after each such take;
3. the op of admission;
4. a walker set op outside its priority slot.

While an op with ``m_op_urgent`` of set S waits at the input, a fill or
walker set op of set S is taken ahead of it only when that fill or walker
op was already presented, and stayed presented, when the previous op with
``m_op_urgent`` of set S was taken. Otherwise it yields, and the urgent
lookup is taken as soon as the window of S allows. The bank must keep the
limits below, which the reserved-minimum bound of the specification
(section 7.4) is built on: no op holds the input for more than three
cycles, a walker set op for no more than two, and every op's window ends
within five cycles of its take.

.. list-table:: Dispatch (admission to bank b)
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``m_op_valid[b]``
     - 1
     - an op for bank b
   * - ``m_op_ready[b]``
     - 1
     - the op is taken in this cycle (driven by the bank)
   * - ``m_op_entry``
     - ``ENTRY_W`` each
     - request table entry
   * - ``m_op_code``
     - ``HW_L2_OP_W`` each
     - ``HW_L2_OP_READ``, ``HW_L2_OP_WRITE`` (lookups),
       ``HW_L2_OP_MOVE_READ``, ``HW_L2_OP_MOVE_WRITE`` (released data
       movements)
   * - ``m_op_partition``
     - ``PART_W`` each
     - requester
   * - ``m_op_set``, ``m_op_tag``
     - ``SET_W``, ``TAG_W`` each
     - line of the request (the bank is b). ``m_op_tag`` is not a register
       of its own. It is selected from the request table's registers by
       ``m_op_entry``.
   * - ``m_op_grant``
     - 1 each
     - the op carries an MSHR grant for its partition in bank b
   * - ``m_op_latency``
     - 1 each
     - the partition is latency-class, for the bank's response priority
   * - ``m_op_urgent``
     - 1 each
     - the op is a lookup of the urgent class, presented even while its set
       is in the window

4.3 Write Data
--------------

The write data and strobes of a taken write op come from the write data
buffer of ingress (section 2.2). Admission asserts ``s_wdb_rd_en`` with the
op's entry in the cycle after the op is taken (cycle 4), from a register
set by the take, and ingress returns the row in cycle 5. The read data
output of ingress is connected to every bank, and a bank takes it in the
second cycle after it took a write op. No other unit reads the write data
buffer.

.. list-table:: Write data at the bank
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``s_op_wdata``
     - 512
     - ``s_wdb_rd_data`` of ingress, valid two cycles after a write op is
       taken
   * - ``s_op_wstrb``
     - 64
     - ``s_wdb_rd_strb`` of ingress, same cycle

A released ``MOVE_WRITE`` reads the buffer again when it is taken, so a
write that waits or is retried needs no copy of its data outside ingress.

4.4 Lookup Outcomes
-------------------

The bank reports one outcome for every op of admission, in cycle 7 of that
op and in the order the ops were taken. Admission takes every outcome in
the cycle it arrives. The codes are listed below. Their names are those of
the ``HW_L2_OUT_*`` codes of the shared definitions.

.. list-table:: Outcome codes
   :header-rows: 1

   * - Code
     - Name
     - Meaning
     - ``m_out_index``
   * - 0
     - ``HIT``
     - lookup hit in a way, the bank sends the response
     - none
   * - 1
     - ``MERGE``
     - read or write merged as a target, the miss unit sends the response
     - MSHR
   * - 2
     - ``WAIT_MSHR``
     - the request waits on an MSHR whose targets are all taken, or a
       released read waits on a non-installing MSHR
     - MSHR
   * - 3
     - ``WAIT_WBB``
     - the request waits for the B of a WBB entry
     - WBB entry
   * - 4
     - ``ALLOC``
     - an MSHR was allocated for the request (memory, copy, bypass fetch)
     - MSHR
   * - 5
     - ``RETRY``
     - miss or bypass fetch without a grant, no effect on any array
     - none
   * - 6
     - ``RETRY_WBB``
     - write-around found no free WBB entry, no effect on any array
     - none
   * - 7
     - ``DONE``
     - released data movement completed by the bank, which sends the
       response
     - none

A lookup, or a released data movement, that finds its line pending in a
live MSHR merges when that MSHR has a free target and waits on it
otherwise. Reads and writes share the ``MSHR_TARGETS`` targets of an MSHR.
A released ``MOVE_WRITE`` that finds a non-installing MSHR of its line
merges into it in the same way, and a released ``MOVE_READ`` waits on it.

The outcome drives the scheduling state of the entry as follows:

* ``HIT``, ``MERGE``, ``WAIT_MSHR`` and ``ALLOC`` of a lookup (``READ`` or
  ``WRITE``) release its partition-and-set chain. A lookup taken with a
  grant cannot be retried, so it releases the chain two cycles after its
  take instead, ahead of its outcome (Specification, section 6.1). A data
  movement never releases it again, and ``RETRY`` releases nothing.
* ``ALLOC`` turns the op's grant into a held slot of the partition in that
  bank in the same cycle. Every other outcome of an op with a grant returns
  the grant. Admission counts the return in the outcome cycle, and its pick
  uses it from the next cycle. ``ALLOC`` only occurs with a grant.
* ``RETRY`` leaves the entry retried with its op code, so a retried
  ``MOVE_READ`` is dispatched again as a ``MOVE_READ``. ``RETRY_WBB`` only
  occurs for ``MOVE_WRITE``, and such an entry becomes dispatchable again
  while ``m_wbb_free`` of its bank is high (section 5.1).
* ``WAIT_MSHR`` and ``WAIT_WBB`` leave the entry waiting until the release
  of that MSHR or WBB entry in that bank (section 5.3). It is then
  dispatched as ``MOVE_READ`` or ``MOVE_WRITE``.

The outcome bus is listed below.

.. list-table:: Outcome (bank b to admission)
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``m_out_valid[b]``
     - 1
     - outcome of the op of entry ``m_out_entry``
   * - ``m_out_entry``
     - ``ENTRY_W`` each
     - request table entry
   * - ``m_out_code``
     - 3 each
     - outcome code
   * - ``m_out_index``
     - 4 each
     - MSHR or WBB entry, as listed for the code

4.5 Same-Set Window Export
--------------------------

Each bank exports the sets of the ops in its window, so that admission's
pick stages can leave them out. An op's window ends with the last of its
writes to the tag, replacement or data arrays, its WBB push (section 6.7)
and its fill completion (section 6.6), and never before cycle 7, in which
it sends its messages of section 6.2. In cycle t the export holds the set
of every op taken before cycle t whose window ends in cycle t + 1 or later.
An op picked in cycle t against this export is presented in cycle t + 1 and
finds its set free of older ops, except for a fill or walker op taken in
cycle t. That case is caught by the set check of ``m_op_ready`` (section
4.2), and the op waits at the input without having read any state. The
oldest urgent lookup of the bank is the only op that admission picks while
its set is in the export, and it waits at the input in the same way. The bank
input is therefore the point where the window rule is enforced, and the
export keeps such waits rare.

.. list-table:: Window export (bank b to admission)
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``m_window_valid``
     - ``WIN_SLOTS`` each
     - slot holds an op in the window
   * - ``m_window_set``
     - ``WIN_SLOTS`` x ``SET_W`` each
     - set of that op

Data-array writes are part of the window because a write hit on a dirty
line, and a released write into a victim's data slot, change data without a
tag or replacement write. A same-set op taken one cycle later would read
the data RAM before the merge is written. WBB pushes and fill completions
are part of it because a write-around or a fill without a way changes what
a later op of the set must find in the CAM, and the CAM shows a change from
the cycle after it is sent.

5 Miss Units and Admission
==========================

5.1 Slot Accounting
-------------------

Admission counts the held MSHRs of each partition in each bank. A slot
becomes held on an ``ALLOC`` outcome (section 4.4), so the grant is turned
into a held slot in one step, and it is released by a free event from the
miss unit. The miss unit frees at most one MSHR per cycle and reports it in
the cycle the MSHR becomes allocatable again. Admission's count of free
MSHRs therefore never exceeds the number physically free.

The miss unit also reports, per partition, the share hold of the bank
(Highworth-L2 Specification, section 7.6), which blocks a grant above the
partition's minimum. It is set when two or more of the partition's MSHRs in
the bank wait for the memory port, or when fewer than ``MSHRS_PER_BANK`` / 4
MSHRs of the bank are unallocated and the share unit holds the partition
(section 5.4). An MSHR waits from its allocation until its AR is issued, or
until it has taken its line from a copy or from the write data instead (the
miss unit may only learn its source after a non-installing MSHR of the line
has ended). ``m_wbb_free`` tells admission when a write-around can find a
WBB entry.

.. list-table:: Slot state (miss unit of bank b to admission)
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``m_free_valid[b]``
     - 1
     - an MSHR of bank b was freed
   * - ``m_free_partition``
     - ``PART_W`` each
     - partition that held it (the requester of its allocation)
   * - ``m_free_mshr``
     - ``MSHR_W`` each
     - MSHR, for checkers
   * - ``m_port_waiting``
     - ``NUM_PARTITIONS`` each
     - bit p: the share hold of p in the bank is set
   * - ``m_wbb_free[b]``
     - 1
     - at least one WBB entry is free and not reserved, or free and
       reserved for a waiting write-around (section 6.1)

``m_port_waiting`` and ``m_wbb_free`` are registered levels. They describe
the state of the previous cycle, and admission checks them every cycle
together with the other grant conditions of the specification (section
7.2). A set bit of ``m_port_waiting`` blocks a grant above the partition's
reserved minimum in that bank from the cycle it is driven.

A free is counted in the cycle it is reported, and the pick uses it from
the next cycle (specification section 7.5). The free therefore delays a
grant by one cycle and never allows one early. A lookup picked in the cycle
of the free is presented without the grant the free makes possible, and is
retried if it misses.

5.2 Early Wake
--------------

When the line buffer of an MSHR becomes complete (its last R beat, or the
end of a copy), the miss unit reports the MSHR's partition. Admission then
pre-selects the oldest retried request of that partition in the bank, so
that the request stands at the last pick stage when the MSHR frees. The
grant is still checked against the counts, which include the free from the
cycle after it is reported, so no grant is ever made for an MSHR that is
not yet free. From a free event in cycle F the woken request is picked in
cycle F + 1, can be taken at the bank in cycle F + 2 and allocates in cycle
F + 6, inside the seven cycles of the miss turnaround budget (specification
section 13.3).

.. list-table:: Early wake (miss unit of bank b to admission)
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``m_wake_valid[b]``
     - 1
     - the line of an MSHR of partition ``m_wake_partition`` is complete
   * - ``m_wake_partition``
     - ``PART_W`` each
     - requester of that MSHR

5.3 Releases
------------

A request that waits is released by the miss unit of its bank. The release
of an MSHR is sent in the cycle after the miss unit receives the MSHR's
fill completion (section 6.6). A WBB entry leaves the CAM in the cycle
after its B is taken, its release is sent three cycles after the B, and the
entry is not allocated again before the cycle after its release. A request
that matched the entry in the CAM before the B has then had its outcome
reported, and a forwarding read that it made has been answered from intact
data.

Every ``WAIT_MSHR`` or ``WAIT_WBB`` outcome reaches admission no later than
the release it waits for. When an outcome and the matching release arrive
in the same cycle, admission applies the outcome first, so the entry is
released at once. For an MSHR the order follows from the same-set window,
because the line of the MSHR is in the set of every request that can wait
on it, and every fill passes the bank input under the window check.

.. list-table:: Releases (miss unit of bank b to admission)
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``m_release_mshr_valid[b]``
     - 1
     - requests waiting on MSHR ``m_release_mshr`` are released
   * - ``m_release_mshr``
     - ``MSHR_W`` each
     - MSHR
   * - ``m_release_wbb_valid[b]``
     - 1
     - requests waiting on WBB entry ``m_release_wbb`` are released
   * - ``m_release_wbb``
     - ``WBB_W`` each
     - WBB entry

5.4 Share Hold
--------------

The share unit (``hw_l2_miss_share``) decides which partitions are kept out
of the last free MSHRs of a nearly full bank and which are owed lines
(Highworth-L2 Specification, sections 7.6 and 7.7). It sums the waiting
MSHRs that each miss unit reports, counts the lookups that admission takes
at the bank inputs (``m_op_valid``, ``m_op_ready``, ``m_op_code``,
``m_op_partition`` and ``m_op_grant``, section 4.2), and keeps the owed
count and the balance of each partition from the charges of the memory
port (section 3.5) and ``cfg_bw_min`` (section 3.6). It registers every
input before use.

.. list-table:: Share hold (miss units and share unit)
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``m_wait_count``
     - ``NUM_PARTITIONS`` x ``WAIT_W`` each
     - MSHRs of each partition in the bank that wait for the memory port,
       registered
   * - ``s_share_hold``
     - ``NUM_PARTITIONS``
     - bit p: p's shortfall is below the lead, so p takes no slot above its
       minimum while the bank is nearly full
   * - ``s_share_owed``
     - 2 x ``NUM_PARTITIONS``
     - bit p: p's balance holds at least one line; bit
       ``NUM_PARTITIONS`` + p: at least two lines

``WAIT_W`` is the width of a count of 0 to ``MSHRS_PER_BANK``.
``s_share_hold`` is registered in the share unit and follows the counts of
the previous cycle and the takes and charges of two cycles earlier. The
miss unit registers it into ``m_port_waiting`` with its own nearly-full
check. ``s_share_owed`` is decoded from the balance registers, which
follow the charges of the previous cycle, and orders the WBB entry grants
of the specification's section 7.7. The WBB registers it per MSHR before
use.

6 Bank and Miss Unit
====================

6.1 CAM Lookup and WBB Reservation
----------------------------------

Every lookup, data movement and walker op compares its line against the
MSHRs, the victim records and the WBB of its bank. The bank sends the line
in cycle 4 from its pipeline register, the miss unit compares it in that
cycle and returns registered results in cycle 5. Fills make no CAM request.

The miss unit matches only MSHRs whose fill has not ended. Because every
change to the MSHRs and victim records of a set is made by an op of that
set, and the window keeps such ops apart, a result stays true for the rest
of the op's pass. The only exception is a WBB entry freed by its B, which
is covered by the release rule of section 5.3.

The request also reserves a WBB entry where the op may need one. A
``MOVE_WRITE`` reserves one for a possible write-around and a cleaning
walker op reserves one for a possible dirty line. A reservation is all or
nothing. Every granted reservation ends in exactly one push or one cancel
(section 6.7). A refused walker op, and a write-around refused its entry
(the WBB wait notice of section 6.2), wait while the miss unit drains the
WBB for them (section 3.2). The entry that drain frees is granted only to a
walker op of the bank for a walker wait, and only to a ``MOVE_WRITE`` of
``m_cam_partition`` for a write-around wait. Other requests are refused
while it is reserved. A walker op marks every MSHR that holds a way of its set,
with the victim record it holds (specification section 10.2).

.. list-table:: CAM request (bank to miss unit, cycle 4)
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``m_cam_valid``
     - 1
     - compare the line ``m_cam_set``, ``m_cam_tag``
   * - ``m_cam_set``, ``m_cam_tag``
     - ``SET_W``, ``TAG_W``
     - line
   * - ``m_cam_partition``
     - ``PART_W``
     - requester of a data movement (for the drain rules of section 3.2)
   * - ``m_cam_wbb_need``
     - 1
     - reserve one WBB entry
   * - ``m_cam_mark``
     - 1
     - walker op: mark the MSHRs holding a way of this set and their victim
       records
   * - ``m_cam_mark_clean``
     - 1
     - the walker op cleans (clean, or clean and invalidate)

The results below describe the line as the miss unit held it in cycle 4.

.. list-table:: CAM results (miss unit to bank, cycle 5)
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``m_cam_live_valid``
     - 1
     - a live MSHR holds the line (its way is pending)
   * - ``m_cam_live_mshr``
     - ``MSHR_W``
     - that MSHR
   * - ``m_cam_live_target_free``
     - 1
     - that MSHR has a free target (read or write)
   * - ``m_cam_noinstall_valid``
     - 1
     - a non-installing MSHR whose fill has not ended holds the line
   * - ``m_cam_noinstall_mshr``
     - ``MSHR_W``
     - that MSHR
   * - ``m_cam_noinstall_target_free``
     - 1
     - that MSHR has a free target, for a released write
   * - ``m_cam_victim_valid``
     - 1
     - the line is the victim record of a pending MSHR
   * - ``m_cam_victim_mshr``
     - ``MSHR_W``
     - that MSHR
   * - ``m_cam_victim_way``
     - ``WAY_W``
     - the pending way whose data slot holds the victim
   * - ``m_cam_wbb_valid``
     - 1
     - a WBB entry holds the line
   * - ``m_cam_wbb_entry``
     - ``WBB_W``
     - the newest such entry
   * - ``m_cam_wbb_full``
     - 1
     - that entry has every strobe set
   * - ``m_cam_wbb_granted``
     - 1
     - the requested WBB entry is reserved

The bank combines the results with its tag compare and acts on the first
place that holds the line, in the order below (Highworth-L2 Specification,
sections 5.4, 5.5 and 5.9):

1. a way of the set whose tag matches, valid or pending (for a pending way
   the live MSHR results apply);
2. the victim record (``m_cam_victim_valid``);
3. the non-installing MSHR (``m_cam_noinstall_valid``);
4. the newest WBB entry (``m_cam_wbb_valid``);
5. nowhere.

A lookup that misses uses the victim and non-installing results to choose
its line source (section 6.2). The WBB results matter to it only through
the miss unit, which resolves the source itself.

6.2 Allocation, Merge and Victim Updates
----------------------------------------

The miss unit presents one MSHR that the bank may allocate. After an
allocation it presents a different one from the next cycle, so the bank can
allocate in every cycle. The bank sends an allocation, a merge, a victim
update or a WBB wait notice in cycle 7, together with the op's outcome. At
most one of the four is sent per cycle.

.. list-table:: Next MSHR (miss unit to bank)
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``m_next_mshr_valid``
     - 1
     - an MSHR is free
   * - ``m_next_mshr``
     - ``MSHR_W``
     - the MSHR the next allocation takes

An allocation names the line source from the bank's point of view. The miss
unit chooses among the sources it holds itself (memory, WBB copy, memory
after write-back, or waiting for a non-installing MSHR of the line and
matching again) from its own state in the cycle the allocation arrives. The
codes are those of ``HW_L2_SRC_*``.

.. list-table:: Source codes
   :header-rows: 1

   * - Code
     - Name
     - Line arrives
   * - 0
     - ``RESOLVE``
     - chosen by the miss unit, as above
   * - 1
     - ``VICTIM_COPY``
     - from the data slot of ``m_alloc_copy_mshr``'s victim, on the copy
       bus in cycle 8 (section 6.3)
   * - 2
     - ``WRITE_DATA``
     - from ``m_alloc_wdata``, no memory read (a write with every strobe
       set, or a write in bypass mode with any strobes)

The bank chooses the source from its CAM results, as below. The miss unit
takes ``VICTIM_COPY`` and ``WRITE_DATA`` as sent.

.. list-table:: Source chosen by the bank
   :header-rows: 1

   * - CAM result of the lookup
     - Request
     - Source
   * - victim record
     - any read or write
     - ``VICTIM_COPY``
   * - non-installing MSHR, and no victim record
     - any read or write
     - ``RESOLVE`` (the miss unit matches again)
   * - neither
     - write with every strobe set, or write with ``m_alloc_bypass``
     - ``WRITE_DATA``
   * - neither
     - any other request
     - ``RESOLVE``

The miss unit applies an allocation in this order: the victim record named
by ``m_alloc_copy_mshr`` is cancelled and its dirty state, poison and mark
move to the new MSHR, then a superseded MSHR hands its remaining victim
record and mark to the new MSHR, then the victim given by the bank (if any)
becomes the new MSHR's record. A superseded MSHR is found by its set and
way, since a pending way belongs to exactly one live MSHR.

.. list-table:: Allocation (bank to miss unit, cycle 7)
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``m_alloc_valid``
     - 1
     - allocate MSHR ``m_alloc_mshr``
   * - ``m_alloc_mshr``
     - ``MSHR_W``
     - the MSHR presented on ``m_next_mshr``
   * - ``m_alloc_entry``
     - ``ENTRY_W``
     - request that allocates it (first read target, or the write)
   * - ``m_alloc_write``
     - 1
     - the request is a write
   * - ``m_alloc_latency``
     - 1
     - latency class of the requester
   * - ``m_alloc_partition``
     - ``PART_W``
     - requester, which holds the slot and is charged for the read
   * - ``m_alloc_set``, ``m_alloc_tag``
     - ``SET_W``, ``TAG_W``
     - line
   * - ``m_alloc_bypass``
     - 1
     - no way reserved (empty mask, or the bypass fetch of a released read)
   * - ``m_alloc_way``
     - ``WAY_W``
     - reserved way, written pending in this cycle
   * - ``m_alloc_supersede``
     - 1
     - the reserved way was pending, and its MSHR is superseded
   * - ``m_alloc_victim_valid``
     - 1
     - the reserved way held a valid line, which becomes the victim record
   * - ``m_alloc_victim_tag``
     - ``TAG_W``
     - tag of the victim (its set is ``m_alloc_set``)
   * - ``m_alloc_victim_dirty``
     - 1
     - the victim is dirty
   * - ``m_alloc_source``
     - 2
     - source code
   * - ``m_alloc_copy_mshr``
     - ``MSHR_W``
     - MSHR whose victim is copied, for ``VICTIM_COPY``
   * - ``m_alloc_wdata``, ``m_alloc_wstrb``
     - 512, 64
     - write data and strobes of an allocating write

The miss unit keeps a byte mask with each line buffer. The bytes of every
write target (the allocating write and every merged write) are written
into the line buffer under their strobes and set the mask. Memory beats, a
victim copy and a WBB copy fill only the bytes whose mask bit is clear, so
a write target is never overwritten by older data.

The poison bits of a victim are not in the record. They are found when its
data slot is read, by a copy or when the fill moves the victim out.

A read or write that merges as a target, a released write that changes a
victim's data slot, and a released data movement that waits for a WBB
entry's B are sent on the signals below. A merge names the live MSHR of
``m_cam_live_mshr``, or for a released write the non-installing MSHR of
``m_cam_noinstall_mshr``, and is sent only when the matching target-free
result was high.

.. list-table:: Merge and victim update (bank to miss unit, cycle 7)
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``m_merge_valid``
     - 1
     - add entry ``m_merge_entry`` as a read target of ``m_merge_mshr``
   * - ``m_merge_mshr``
     - ``MSHR_W``
     - MSHR
   * - ``m_merge_entry``
     - ``ENTRY_W``
     - request table entry
   * - ``m_merge_latency``
     - 1
     - latency class of the requester
   * - ``m_merge_write``
     - 1
     - the target is a write, answered with a B after the fill
   * - ``m_merge_wdata``, ``m_merge_wstrb``
     - 512, 64
     - write data and strobes, written into the line buffer over any data
       already there
   * - ``m_victim_dirty_valid``
     - 1
     - a released write was merged into the victim data slot of
       ``m_victim_dirty_mshr``, whose victim record becomes dirty
   * - ``m_victim_dirty_mshr``
     - ``MSHR_W``
     - MSHR holding that victim record
   * - ``m_wbb_wait_valid``
     - 1
     - a released data movement waits (``WAIT_WBB``), or a write-around was
       refused its WBB entry (``RETRY_WBB``)
   * - ``m_wbb_wait_retry``
     - 1
     - the notice is a ``RETRY_WBB``, and ``m_wbb_wait_entry`` is not used
   * - ``m_wbb_wait_entry``
     - ``WBB_W``
     - the entry waited for (``m_cam_wbb_entry`` of the op)
   * - ``m_wbb_wait_partition``
     - ``PART_W``
     - requester of the movement, its own partition for section 3.2

A notice for an entry that has received its B since the CAM compare is
ignored by the miss unit, because the wait has already ended (section
5.3). The miss unit forces a waited entry until it is issued, and the drain for a
write-around until the reserved entry is granted to a ``MOVE_WRITE`` of
``m_wbb_wait_partition`` (section 6.1).

6.3 Victim Copy Data
--------------------

A lookup that allocates with ``VICTIM_COPY`` reads the data slot of the
pending way in cycle 6 and sends the corrected line in cycle 8. A word that
was uncorrectable is sent as read with its poison bit set.

.. list-table:: Copy data (bank to miss unit, cycle 8)
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``m_copy_valid``
     - 1
     - line for MSHR ``m_copy_mshr``
   * - ``m_copy_mshr``
     - ``MSHR_W``
     - MSHR allocated in the previous cycle
   * - ``m_copy_data``
     - 512
     - line
   * - ``m_copy_poison``
     - ``POISON_W``
     - poison bit of each word

6.4 Forwarding Reads
--------------------

A released read whose line is found only in a WBB entry with full data is
answered from that entry. The bank asks for the entry in cycle 6 and the
miss unit returns it in cycle 7, with priority over every other read of the
WBB data array. The bank then sends the response from its own response
queue, where the op already holds a slot. The entry is read even when its B
has arrived since the CAM compare, because a freed entry is not pushed
again before the cycle after its release (section 5.3), which comes after
the forwarding read. A WBB copy taken by the miss unit at an allocation is
covered in the same way.

.. list-table:: Forwarding read (bank to miss unit)
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``m_forward_valid``
     - 1
     - read WBB entry ``m_forward_entry``
   * - ``m_forward_entry``
     - ``WBB_W``
     - entry (``m_cam_wbb_entry`` of the op)
   * - ``m_forward_data``
     - 512
     - entry data, in the cycle after ``m_forward_valid``
   * - ``m_forward_poison``
     - ``POISON_W``
     - poison bits, same cycle

6.5 Fill Ops
------------

Every MSHR issues exactly one fill op, including a superseded or bypass
MSHR, which has no way. The miss unit presents the fill op when the line
buffer is complete (or the memory read has failed) and the WBB entries it
may need are reserved: one for a dirty victim and one for the line of an
MSHR that holds dirty data and installs nothing or is marked by a clean.
While the WBB is full and such a fill waits, the miss unit drains the WBB
for it as in section 3.2.

The fill op is taken when ``m_fill_op_valid`` and ``m_fill_op_ready`` are
both high. Until it is taken, the miss unit may change its fields or
withdraw it, and it does so from the cycle after a victim copy, a victim
update, a merge or a supersede of that MSHR arrives. The bank sends every such
message no later than the last tag, replacement or data write of the op
that causes it, so the window keeps the fill out until the fields are
current. A fill op without a way reads no array but is checked against the
window of its set like every fill.

At the take the bank reads the requester's live mask. The line is installed
when the MSHR has a way, no memory error was reported, and the way is in
the mask. The bank then moves a valid victim out, writes the tag and sends
the fill completion.

.. list-table:: Fill op (miss unit to bank)
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``m_fill_op_valid``
     - 1
     - a fill op of MSHR ``m_fill_op_mshr``
   * - ``m_fill_op_ready``
     - 1
     - taken in this cycle (driven by the bank)
   * - ``m_fill_op_mshr``
     - ``MSHR_W``
     - MSHR
   * - ``m_fill_op_set``, ``m_fill_op_tag``
     - ``SET_W``, ``TAG_W``
     - line
   * - ``m_fill_op_partition``
     - ``PART_W``
     - requester: owner of an installed line, mask checked, partition
       charged for the write-backs
   * - ``m_fill_op_has_way``
     - 1
     - the MSHR holds a pending way (not superseded, not bypass)
   * - ``m_fill_op_way``
     - ``WAY_W``
     - that way
   * - ``m_fill_op_error``
     - 1
     - the memory read failed, nothing is installed
   * - ``m_fill_op_dirty``
     - 1
     - the MSHR holds dirty data (it has a write target, or copied a dirty
       victim)
   * - ``m_fill_op_clean``
     - 1
     - marked by a cleaning operation: an installed dirty line is also
       pushed to the WBB and installed clean
   * - ``m_fill_op_victim_valid``
     - 1
     - the MSHR holds a victim record
   * - ``m_fill_op_victim_tag``
     - ``TAG_W``
     - victim tag (same set)
   * - ``m_fill_op_victim_dirty``
     - 1
     - the victim is dirty and is pushed to the WBB
   * - ``m_fill_op_data``
     - 512
     - line buffer, in the cycle after the take
   * - ``m_fill_op_poison``
     - ``POISON_W``
     - poison bits of the line buffer, same cycle

A line that is not installed and holds dirty data, and an installed line
with ``m_fill_op_clean``, is pushed with the ``LINE`` kind of section 6.7,
whose data the miss unit takes from its own line buffer.

6.6 Fill Completion
-------------------

The bank reports the end of every fill op: with its tag write for an MSHR
with a way, and with its line push (or in its last stage, if there is none)
for an MSHR without a way. The miss unit stops matching the MSHR in the CAM
from the next cycle, sends the release of section 5.3, answers the B of
every write target, and frees the MSHR when every target has been
answered.

.. list-table:: Fill completion (bank to miss unit)
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``m_fill_done_valid``
     - 1
     - the fill of ``m_fill_done_mshr`` has ended
   * - ``m_fill_done_mshr``
     - ``MSHR_W``
     - MSHR
   * - ``m_fill_done_installed``
     - 1
     - the line was installed

6.7 WBB Pushes
--------------

The bank is the only unit that writes new WBB entries. It pushes at most
one line per cycle, each into an entry reserved for it, either by the CAM
request of its op or by the miss unit for a fill op. The miss unit
reserves a fill's entries before it presents the fill op, all of them in
one cycle or none: one for a dirty victim and one for the line of an MSHR
that holds dirty data. The bank pushes that line in the cycle of the fill
completion, or returns its reservation on ``m_wbb_cancel`` in that cycle
when the line is installed without a push, and pushes a dirty victim in
the cycle of the fill completion or the next. Every other reservation
counted on ``m_wbb_cancel`` is one granted through a CAM request. A pushed
entry is visible in the CAM from the next cycle. A victim record stays in
the CAM until its push becomes visible, and an MSHR without a way ends in
that cycle too, so a line is never absent from every structure between the
two. A push ends
its op's window no earlier than the push itself (section 4.5), so every op
that enters the window later sees it.

.. list-table:: Push kinds
   :header-rows: 1

   * - Code
     - Name
     - Data from
     - Charge class
   * - 0
     - ``VICTIM``
     - bank, data slot of the victim of ``m_wbb_push_mshr``'s fill
     - ``HW_L2_CHARGE_FILL_WB``
   * - 1
     - ``LINE``
     - miss unit, line buffer and strobes of ``m_wbb_push_mshr``
     - ``HW_L2_CHARGE_WRITE``
   * - 2
     - ``WALK``
     - bank, data slot of a dirty line selected by a walker op
     - ``HW_L2_CHARGE_WALK_WB``
   * - 3
     - ``AROUND``
     - bank, write data and strobes of a released write
     - ``HW_L2_CHARGE_WRITE``

The miss unit marks an entry pushed from marked data (the victim record or
the line of a marked MSHR) for the completion rule of section 8.4.

.. list-table:: WBB push (bank to miss unit)
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``m_wbb_push_valid``
     - 1
     - write one WBB entry
   * - ``m_wbb_push_kind``
     - 2
     - push kind
   * - ``m_wbb_push_mshr``
     - ``MSHR_W``
     - MSHR of the fill, for ``VICTIM`` and ``LINE``
   * - ``m_wbb_push_set``, ``m_wbb_push_tag``
     - ``SET_W``, ``TAG_W``
     - line written back
   * - ``m_wbb_push_partition``
     - ``PART_W``
     - partition charged (requester of the fill, owner of a walked line,
       writer of a write-around)
   * - ``m_wbb_push_data``
     - 512
     - line, for ``VICTIM``, ``WALK`` and ``AROUND``
   * - ``m_wbb_push_strb``
     - 64
     - strobes, all set except for ``AROUND``
   * - ``m_wbb_push_poison``
     - ``POISON_W``
     - poison bits, for ``VICTIM`` and ``WALK``
   * - ``m_wbb_cancel``
     - 2
     - reservations returned in this cycle (0 to 2)

6.8 Answers and the Response Port
---------------------------------

The miss unit sends the responses it owns to its bank: read targets from
the line buffer (with SLVERR for a poisoned word, or the memory's code
after a failed read), and the B of every write target of an MSHR, the
allocating write and the merged ones, once the fill has ended. The bank drives the response port of section 2.3 from one
register, loaded each cycle from its own response queue or from the answer
bus. Latency-class responses go first, and within a class the bank
alternates between the two sources, so neither can starve the other. A
response of the bank's own pipeline with nothing ahead of it goes straight
into the register in cycle 8, which keeps the hit budget.

.. list-table:: Answers (miss unit to bank)
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``m_answer_valid``
     - 1
     - a response for entry ``m_answer_entry``
   * - ``m_answer_ready``
     - 1
     - taken in this cycle (driven by the bank)
   * - ``m_answer_entry``
     - ``ENTRY_W``
     - request table entry
   * - ``m_answer_resp``
     - 2
     - OKAY, SLVERR or the memory's code
   * - ``m_answer_data``
     - 512
     - read data, ignored for a write
   * - ``m_answer_latency``
     - 1
     - latency class of the requester

At the bank the response port of section 2.3 is ``m_rsp_valid``,
``m_rsp_ready``, ``m_rsp_entry``, ``m_rsp_resp`` and ``m_rsp_data``.

7 Monitors and Allocation
=========================

7.1 Occupancy Events
--------------------

Every tag write of a bank changes at most one way's state or owner, and the
bank reports it in the cycle of the write, from the registers that drive
the tag RAM's write port. Umon updates ``CNT_OCCUPANCY`` in the same cycle,
so the counters are one cycle behind the tag arrays. A valid way is one in
the clean or dirty state, so a pending way counts for no partition. The
initialization walk after reset sends no events.

.. list-table:: Occupancy event (bank b to umon)
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``m_occ_valid[b]``
     - 1
     - a tag write in this cycle
   * - ``m_occ_old_valid``, ``m_occ_old_owner``
     - 1, ``PART_W`` each
     - the way was valid, and its owner
   * - ``m_occ_new_valid``, ``m_occ_new_owner``
     - 1, ``PART_W`` each
     - the way is written valid, and its owner

Umon subtracts one from the old owner and adds one to the new owner when
the respective valid bit is set. Up to ``NUM_BANKS`` events arrive in one
cycle.

7.2 Lookup Counts
-----------------

Each lookup that takes effect is counted once, with the outcome's counted
result of the specification (section 5.4). The bank reports it with the
outcome in cycle 7. ``HIT``, ``MERGE`` and ``WAIT_MSHR`` of a lookup count
as hits and ``ALLOC`` as a miss. Data movements and retries are not
counted. The memory byte counters are fed by the charge events of section
3.5.

.. list-table:: Lookup count (bank b to umon)
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``m_count_valid[b]``
     - 1
     - a lookup of ``m_count_partition`` took effect
   * - ``m_count_partition``
     - ``PART_W`` each
     - requester
   * - ``m_count_miss``
     - 1 each
     - counted as a miss

7.3 Epochs and Snapshots
------------------------

The allocator holds the epoch timer. It pulses ``m_epoch_valid`` in the
last cycle of each epoch. A restart in what would have been the last cycle
moves the epoch end, so the pulse is a register gated by
``m_epoch_restart`` (section 8.1) rather than a register alone. A request reported on ``m_mon_valid`` or
``m_act_valid`` (section 2.5) in that cycle or earlier belongs to the
ending epoch. Umon finishes the accesses of the ending epoch still in its
pipeline, copies every group's live counters to the snapshot registers,
clears the live counters, and pulses ``m_snap_valid`` within 8 cycles of
the epoch pulse (five cycles after it in this design). With the counters it
copies the binding they were counted under, so a rebinding in the epoch's
last cycle cannot pair old counts with a new partition. The activity
record for the allocator is kept in the allocator itself from
``m_act_valid`` of ingress.

.. list-table:: Epoch and snapshot
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``m_epoch_valid``
     - 1
     - allocator to umon and the control unit: last cycle of an epoch
   * - ``m_snap_valid``
     - 1
     - umon to allocator: the snapshot registers hold the ended epoch
   * - ``m_snap_hits``
     - 4 x ``NUM_WAYS`` x 32
     - ``MON_HITS_SNAP(g,k)`` at index g x ``NUM_WAYS`` + k
   * - ``m_snap_enable``
     - 4
     - each group was enabled while it counted
   * - ``m_snap_partition``
     - 4 x ``PART_W``
     - partition each group was bound to while it counted

The snapshot outputs are the snapshot registers themselves and hold their
value until the next ``m_snap_valid``.

7.4 Counter Read Port
---------------------

The control unit reads the counters held in umon for the APB through one
read port. The address is the word offset from 0x2000, which covers the
partition counter table and the monitor group rows (APB address bits 12:2
of 0x2000 to 0x3FFF). Umon registers the request, and the value is valid
from the second cycle after it and held until the next read. Words of
that range that hold no counter read as zero, and ``MON_CTRL`` is held by the
control unit. A read in cycle r returns counts that include every access
reported on ``m_mon_valid`` up to cycle r - 4, every lookup count and charge
up to cycle r - 1 and every occupancy event up to cycle r. The live words of
a group read as zero from its ``s_group_clear`` pulse until the clear has
reached its counters, so a read after a rebinding write never returns
counts of the old binding.

.. list-table:: Counter read (control unit to umon)
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``m_counter_rd_valid``
     - 1
     - read one counter
   * - ``m_counter_rd_addr``
     - 11
     - word offset, ``PADDR[12:2]``
   * - ``m_counter_rd_data``
     - 32
     - counter value, from the second cycle after the request

7.5 Allocator Results
---------------------

A run starts after ``m_snap_valid`` when ``cfg_alloc_enable`` was set at
the epoch end, and ends within 256 cycles of the epoch pulse. Its first
cycle, in which ``m_run_start`` is high, is the cycle after
``m_snap_valid``. The allocator takes ``cfg_part_mask``, ``cfg_floor``,
``cfg_ceiling`` and the snapshot in that cycle, lays out its masks from
them and keeps the masks of the last feasible run in registers, which the
control unit reads for ``ALLOC_RESULT`` and copies for ``ALLOC_APPLY``. In
automatic mode a feasible run also requests an apply, and a run that ends
while an apply waits replaces it, so ``m_result_mask`` always holds the
result the apply will write. The control unit takes the request in a cycle
when no commit is pending and no APB write to ``PART_SHADOW`` or
``MASK_COMMIT`` completes, copies ``m_result_mask`` into every
``PART_SHADOW`` row in that cycle and starts the commit.

``m_running`` is high from the cycle of ``m_run_start`` to the cycle of
``m_run_done``, both included. In the cycle of ``m_run_done`` of a feasible
run, ``m_result_mask`` already holds the new masks, and in automatic mode
``m_apply_valid`` is high. A run in software mode that ends while an
automatic apply still waits withdraws that apply in the cycle of its
``m_run_done``, because its own result must wait for ``ALLOC_APPLY``.

.. list-table:: Allocator to control unit
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``m_run_start``
     - 1
     - a run starts (clears ``RESULT_READY`` and ``INFEASIBLE``)
   * - ``m_run_done``
     - 1
     - the run has ended
   * - ``m_run_infeasible``
     - 1
     - with ``m_run_done``: infeasible, no result
   * - ``m_running``
     - 1
     - ``ALLOC_STATUS.RUNNING``
   * - ``m_result_mask``
     - ``NUM_PARTITIONS`` x ``NUM_WAYS``
     - masks of the last feasible run, partition p at index p
   * - ``m_apply_valid``
     - 1
     - automatic mode: apply ``m_result_mask``, held until taken
   * - ``m_apply_ready``
     - 1
     - the apply is taken (driven by the control unit)

8 Control
=========

8.1 Configuration
-----------------

The control unit drives every setting from its registers. A receiver
samples it every cycle, and a change applies from the cycle after the
register write, except the masks, which change only by a commit (section
8.2), and the MSHR minimum and maximum, whose change admission applies to
its grants within four cycles of the output changing. Until then the old
values are in force for the grant rules. Ingress takes the signals of section 2.6. The others are listed below
with their receivers.

.. list-table:: Configuration outputs
   :header-rows: 1

   * - Signal
     - Width
     - Receivers
     - Meaning
   * - ``cfg_latency_class``
     - ``NUM_PARTITIONS``
     - ingress, admission
     - ``PART_CTRL.LATENCY``
   * - ``cfg_weight``
     - 4 x ``NUM_PARTITIONS``
     - admission
     - ``PART_CTRL.WEIGHT``
   * - ``cfg_mshr_min``, ``cfg_mshr_max``
     - ``COUNT_W`` x ``NUM_PARTITIONS`` each
     - admission
     - ``PART_MSHR.MIN`` and ``MAX``
   * - ``cfg_part_mask``
     - ``NUM_WAYS`` x ``NUM_PARTITIONS``
     - banks, allocator
     - live masks ``PART_MASK``
   * - ``cfg_strict``
     - ``NUM_PARTITIONS``
     - banks
     - ``PART_CTRL.STRICT``, for the sweep rule
   * - ``cfg_bw_min``, ``cfg_bw_max``
     - 9 x ``NUM_PARTITIONS`` each
     - memory port, and ``cfg_bw_min`` also the share unit
     - ``PART_BW.MIN`` and ``MAX``
   * - ``cfg_burst``
     - 8
     - memory port
     - ``REG_BURST``
   * - ``cfg_group_partition``, ``cfg_group_enable``
     - ``PART_W`` x 4, 4
     - ingress, umon
     - ``MON_CTRL``
   * - ``cfg_floor``, ``cfg_ceiling``
     - ``COUNT_W`` x ``NUM_PARTITIONS`` each
     - allocator
     - ``PART_ALLOC.FLOOR`` and ``CEILING``
   * - ``cfg_alloc_enable``, ``cfg_alloc_mode``
     - 1, 1
     - allocator
     - ``ALLOC_CTRL``, sampled at the epoch end
   * - ``cfg_epoch_length``
     - 32
     - allocator
     - ``EPOCH_LENGTH``
   * - ``cfg_init_done``
     - 1
     - admission, umon
     - ``STATUS.INIT_DONE``

Two pulses go with the settings. ``m_epoch_restart`` is asserted to the
allocator in the first cycle of a new ``EPOCH_LENGTH`` value, and the
current epoch then ends that many cycles later. ``m_group_clear[g]`` is
asserted to umon in the first cycle of a ``MON_CTRL(g)`` value that changes
the enable or the binding. Umon clears the live counters of group g and
counts no access of group g reported on ``m_mon_valid`` in that cycle or
the next, which were accepted under the old setting. When the clear
coincides with an epoch end, the snapshot takes the counters before the
clear.

8.2 Mask Commit
---------------

A commit uses a hold and drain handshake with every bank. The control unit
raises ``m_commit_hold`` to all banks, and each bank stops taking ops from
every source (admission, fill, walker). The hold does not stop an op with
``m_op_urgent`` that was presented at the bank input in the first cycle of
the hold or earlier and has stayed presented with the same entry. The bank
takes that op when its window allows. A bank raises ``m_commit_drained``
when it sees the hold, no such urgent op is left untaken, and every op it
took earlier, that urgent op included, has made its last tag write. The
flag is a register of the bank and can stay high for one cycle after the
hold has dropped, so the control unit reads it only while its own hold is
high. In the cycle after all banks show drained under the hold,
``cfg_part_mask`` carries the new masks and the hold is low, both switched
by the same clock edge.
Every op taken afterwards reads the new masks, so each victim choice and
each fill is checked against the mask it writes under.

.. list-table:: Commit (control unit to bank b)
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``m_commit_hold``
     - 1
     - to every bank: take no op at the bank input
   * - ``m_commit_drained``
     - ``NUM_BANKS``
     - driven by the bank from a register: the hold is seen and no op taken
       before it, nor an urgent op excepted from it, has a tag write to
       come (read only under the hold)

``MASK_COMMIT.PENDING`` is set from the commit request to the cycle after
the switch. Ops presented during the hold wait, and none is lost or
reordered.

8.3 Walker Set Ops
------------------

The walker sends one set op per bank at a time and sends the next op of a
bank after the previous one is done. A set op selects ways by the rule and
operands below and handles at most one selected way that changes state or
must be written back, the lowest first. Its done report says whether
selected ways remain, and the walker then sends the same set again. A
cleaning op that was refused its WBB reservation also reports remaining
ways. A set with no selected way takes one op. One way per op keeps each
tag write to a single way (section 7.1) and each op to one WBB entry, and a
full walk stays within the time the memory port needs for the write-backs
anyway.

The operands are common to all banks and stay constant from the first op of
an operation or sweep to its last done report. The rule code extends the
scope codes of ``MAINT_CTRL`` with the sweep rule, whose code is
``HW_L2_SCOPE_SWEEP``.

.. list-table:: Walker rules
   :header-rows: 1

   * - Code
     - Rule
     - A valid way is selected when
   * - 0
     - set and way
     - it is way ``m_walk_way`` (the set is that of the op)
   * - 1
     - range
     - its rebuilt line address lies between ``m_walk_base`` and
       ``m_walk_limit``, both included
   * - 2
     - partition
     - its owner is ``m_walk_partition``
   * - 3
     - sweep
     - its owner has ``cfg_strict`` set and the way is outside the owner's
       ``cfg_part_mask``

The walker bus is listed below.

.. list-table:: Walker (control unit to bank b)
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``m_walk_valid[b]``
     - 1
     - a set op for bank b
   * - ``m_walk_ready[b]``
     - 1
     - taken in this cycle (driven by the bank)
   * - ``m_walk_set``
     - ``SET_W`` each
     - set
   * - ``m_walk_op``
     - ``HW_L2_MAINT_OP_W``
     - ``HW_L2_MAINT_CLEAN``, ``HW_L2_MAINT_INVAL`` or
       ``HW_L2_MAINT_CLEAN_INV``
   * - ``m_walk_rule``
     - 2
     - rule code
   * - ``m_walk_way``
     - ``WAY_W``
     - operand of rule 0
   * - ``m_walk_base``, ``m_walk_limit``
     - ``LINE_W`` each
     - operands of rule 1
   * - ``m_walk_partition``
     - ``PART_W``
     - operand of rule 2
   * - ``m_walk_done_valid[b]``
     - 1
     - driven by the bank: the op has made its last tag write
   * - ``m_walk_done_again``
     - 1 each
     - selected ways remain, send the set again

A dirty line moved by a walker op is pushed with the ``WALK`` kind of
section 6.7, charged to its owner, and the way is then written clean or
invalid. Pending ways are never selected, but a walker op marks their MSHRs
through its CAM request (section 6.1). After refusing a walker op's
reservation the miss unit drains the WBB as in section 3.2, until a later
walker op of the bank gets its reservation or the walk ends.

A sweep runs in passes, and a pass ends when its walk and its completion
(section 8.4) have ended. A commit that removes ways from a partition with
``cfg_strict`` set asks for one more pass when a pass runs, and for a first
pass otherwise. Other commits ask for none. A maintenance operation started
during a pass runs when that pass ends, and a pass asked for before or
during it runs after the operation. The sweep ends with a pass that no
commit has asked to repeat.

8.4 Completion Marks
--------------------

The completion rule of the specification (section 10.3) is kept by the miss
units. When a walk has finished (every bank has reported done without
``again`` for its last set), the control unit pulses ``m_mark_valid`` to
all miss units. Each then marks every outstanding victim record, every MSHR
holding dirty data and every valid WBB entry, and ``m_mark_clean`` tells
whether marked MSHRs holding dirty data must push their line at install.
Marks move with a record on a supersede or a victim copy, and WBB entries
pushed from marked data are marked (section 6.7).

The marks are taken from the state in the cycle of ``m_mark_valid``. A WBB
entry whose B arrives in that cycle is not marked. A victim record that is
pushed, handed on or copied in that cycle, and the line of an MSHR pushed in
it, carry the new mark. A fill op taken in that cycle cleans when
``m_mark_clean`` is set.

A miss unit holds ``m_mark_busy`` high while any marked victim record has
not left its way, any marked MSHR holding dirty data has not finished its
fill, or any marked WBB entry has not received its B. The operation
completes when every bank's ``m_mark_busy`` is low, sampled from the second
cycle after ``m_mark_valid``.

.. list-table:: Completion marks
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``m_mark_valid``
     - 1
     - control unit to every miss unit: the walk has ended, mark now
   * - ``m_mark_clean``
     - 1
     - the operation cleans (clean, clean and invalidate, or a sweep)
   * - ``m_mark_busy``
     - ``NUM_BANKS``
     - driven by each miss unit: marked items remain

8.5 Counter Read Drive
----------------------

The control unit drives ``m_counter_rd_valid`` and ``m_counter_rd_addr``
(section 7.4) from registers in the first access cycle of an APB read, so
umon has a whole cycle for its select. The value umon returns in the next
cycle is registered by the control unit, and the read completes in the
third access cycle.

9 Errors and Initialization
===========================

9.1 Error Reports
-----------------

Each bank reports every data-array line read that found an uncorrectable
word, and every one that corrected a word and found none uncorrectable, in
the second cycle after the SECDED stage, from registers of the report. A
bank reads at most one line per cycle.
The control unit logs the lowest-numbered reporting bank and adds the
number of reports to the counts (Highworth-L2 Interface, section 9.6). The
memory write error of section 3.5 goes to the control unit as well.

.. list-table:: Data error report (bank b to control unit)
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``m_ecc_valid[b]``
     - 1
     - a line read found an uncorrectable word
   * - ``m_ecc_line``
     - ``LINE_W`` each
     - line address of the data read (the request, the victim or the walked
       line)
   * - ``m_ecc_set``, ``m_ecc_way``
     - ``SET_W``, ``WAY_W`` each
     - location of the data slot
   * - ``m_ecc_corr_valid[b]``
     - 1
     - a line read corrected at least one word and found none
       uncorrectable

9.2 Initialization
------------------

After reset each bank clears its tag and replacement arrays and umon clears
its shadow tags. Each raises its init-done signal when its walk has
finished and keeps it high until the next reset. The control unit sets
``STATUS.INIT_DONE`` when all are high and drives ``cfg_init_done``.
Admission dispatches nothing, and umon counts no request, before
``cfg_init_done`` is high. The bank inputs are not ready during the
initialization walk, and the walker starts a pending operation when
``STATUS.INIT_DONE`` is set.

.. list-table:: Initialization done
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``m_bank_init_done``
     - ``NUM_BANKS``
     - driven by each bank: tag and replacement arrays cleared
   * - ``m_umon_init_done``
     - 1
     - driven by umon: shadow tags cleared

During reset every valid and ready signal of sections 4 to 9 is low, every
level signal is at its idle value (no window slot, no port waiting, no
WBB free, not drained, not busy, not done), and the allocator's result
masks are zero.
