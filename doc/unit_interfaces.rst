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
on ``clk`` and are reset by the synchronous, active-low ``rst_n``.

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
entry has no older outstanding response of the same ID and channel and the
channel register is free in that cycle, otherwise into the response buffer.
A response taken in cycle 8 of the hit budget is on R in cycle 9.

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
is charged to and its charge class. A bank whose fill waits for a WBB entry
while its WBB is full asserts ``s_wr_force`` with its oldest entry, which
the memory port then issues ahead of the others.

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
   * - ``s_wr_force``
     - ``NUM_BANKS``
     - forced drain of ``s_wr_force_entry``
   * - ``s_wr_force_entry``
     - ``WBB_W`` each
     - oldest pending entry of the bank
   * - ``m_wr_issue_valid``
     - 1
     - entry ``m_wr_issue_entry`` in bank ``m_wr_issue_bank`` is picked, and its AW will be issued
   * - ``m_wr_issue_bank``, ``m_wr_issue_entry``
     - ``BANK_W``, ``WBB_W``
     - candidate issued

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

4 Units to come
===============

Admission, bank, miss handling, the monitors, the allocator and the control
unit join with the main path. The buses of sections 2 and 3 are their ends
of ingress and the memory port and will not change. The bank-side buses
(dispatch to a bank, window export, grants, fills and walker ops, tag write
events for occupancy) are added here with those units.
