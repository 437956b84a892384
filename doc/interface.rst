=======================
Highworth-L2 Interface
=======================

1 Overview
==========

Highworth-L2 is a shared, non-inclusive L2 cache of 4 MiB with 16 ways in
four banks and 64 partitions. It sits between the coherence unit of an
eight-core cluster and the DDR controller. Requests arrive on a 512-bit
AXI4 slave that carries one 64-byte line per beat, and lines leave on a
256-bit AXI4 master. Masks, quotas, shares, counters and maintenance are
reached through a 32-bit APB3 slave, and a level interrupt reports
completed maintenance and uncorrectable errors. The block has one clock
(``clk``) and one synchronous, active-low reset (``rst_n``).

This document specifies what is seen at the ports and in the registers.
The behaviour behind them is given in the Highworth-L2 Specification.

2 Parameters
============

The top-level module ``hw_l2_top`` has the parameters below. The default
build is 4 MiB with 64-byte lines.

+--------------------+-----------+-------------------------+-----------------------------------------+
| Parameter          | Default   | Range                   | Meaning                                 |
+====================+===========+=========================+=========================================+
| ``NUM_BANKS``      | 4         | 1, 2, 4                 | bank pipelines                          |
+--------------------+-----------+-------------------------+-----------------------------------------+
| ``NUM_WAYS``       | 16        | 8 to 16                 | ways per set                            |
+--------------------+-----------+-------------------------+-----------------------------------------+
| ``SETS_PER_BANK``  | 1024      | power of two, 4 to 4096 | sets in each bank                       |
+--------------------+-----------+-------------------------+-----------------------------------------+
| ``NUM_PARTITIONS`` | 64        | 8 to 64                 | partition IDs accepted from AxUSER[5:0] |
+--------------------+-----------+-------------------------+-----------------------------------------+
| ``SAMPLED_SETS``   | 32        | 16, 32, 64              | sampled sets of each monitor group      |
+--------------------+-----------+-------------------------+-----------------------------------------+
| ``MSHRS_PER_BANK`` | 16        | 4 to 16                 | miss slots per bank                     |
+--------------------+-----------+-------------------------+-----------------------------------------+
| ``MSHR_TARGETS``   | 4         | 2 to 4                  | read and write targets of one MSHR      |
+--------------------+-----------+-------------------------+-----------------------------------------+
| ``WBB_ENTRIES``    | 16        | 4 to 16                 | write-back buffer entries per bank      |
+--------------------+-----------+-------------------------+-----------------------------------------+
| ``REQ_ENTRIES``    | 128       | 8 to 128, power of two  | request table entries                   |
+--------------------+-----------+-------------------------+-----------------------------------------+
| ``ADDR_WIDTH``     | 40        | 33 to 48                | byte address width of both AXI ports    |
+--------------------+-----------+-------------------------+-----------------------------------------+
| ``EPOCH_CYCLES``   | 1,048,576 | 256 to 2^32 - 1         | reset value of ``EPOCH_LENGTH``         |
+--------------------+-----------+-------------------------+-----------------------------------------+

The ranges of ``MSHRS_PER_BANK``, ``MSHR_TARGETS``, ``WBB_ENTRIES``,
``REQ_ENTRIES`` and ``ADDR_WIDTH`` are elaboration ranges, and products use
their defaults (Highworth-L2 Specification, section 2). Register fields
are sized for the largest build, and the bits a smaller build does not use
are reserved.

3 Ports
=======

3.1 Clock, Reset and Interrupt
------------------------------

The clock, reset and interrupt ports are listed below.

+-----------+-----------+-------+-----------------------------------------------------+
| Name      | Direction | Width | Description                                         |
+===========+===========+=======+=====================================================+
| ``clk``   | input     | 1     | clock, every port is synchronous to its rising edge |
+-----------+-----------+-------+-----------------------------------------------------+
| ``rst_n`` | input     | 1     | synchronous reset, active low                       |
+-----------+-----------+-------+-----------------------------------------------------+
| ``irq``   | output    | 1     | interrupt, level, active high (section 6.2)         |
+-----------+-----------+-------+-----------------------------------------------------+

3.2 AXI4 Slave
--------------

The slave port faces the coherence unit. Its ports are listed below.

+---------------------+-----------+----------------+----------------------------------------------------+
| Name                | Direction | Width          | Description                                        |
+=====================+===========+================+====================================================+
| ``s_axi_awvalid``   | input     | 1              | write address valid                                |
+---------------------+-----------+----------------+----------------------------------------------------+
| ``s_axi_awready``   | output    | 1              | write address ready                                |
+---------------------+-----------+----------------+----------------------------------------------------+
| ``s_axi_awid``      | input     | 8              | write ID                                           |
+---------------------+-----------+----------------+----------------------------------------------------+
| ``s_axi_awaddr``    | input     | ADDR_WIDTH     | byte address, bits 5:0 ignored                     |
+---------------------+-----------+----------------+----------------------------------------------------+
| ``s_axi_awlen``     | input     | 8              | burst length, 0 supported                          |
+---------------------+-----------+----------------+----------------------------------------------------+
| ``s_axi_awsize``    | input     | 3              | beat size, 6 (64 bytes) supported                  |
+---------------------+-----------+----------------+----------------------------------------------------+
| ``s_axi_awburst``   | input     | 2              | INCR or WRAP supported                             |
+---------------------+-----------+----------------+----------------------------------------------------+
| ``s_axi_awlock``    | input     | 1              | exclusive access, performed as a normal access     |
+---------------------+-----------+----------------+----------------------------------------------------+
| ``s_axi_awcache``   | input     | 4              | ignored                                            |
+---------------------+-----------+----------------+----------------------------------------------------+
| ``s_axi_awprot``    | input     | 3              | ignored                                            |
+---------------------+-----------+----------------+----------------------------------------------------+
| ``s_axi_awqos``     | input     | 4              | ignored                                            |
+---------------------+-----------+----------------+----------------------------------------------------+
| ``s_axi_awuser``    | input     | 8              | [5:0] partition, [7:6] monitor group               |
+---------------------+-----------+----------------+----------------------------------------------------+
| ``s_axi_wvalid``    | input     | 1              | write data valid                                   |
+---------------------+-----------+----------------+----------------------------------------------------+
| ``s_axi_wready``    | output    | 1              | write data ready                                   |
+---------------------+-----------+----------------+----------------------------------------------------+
| ``s_axi_wdata``     | input     | 512            | one line, byte i of the line in bits 8i+7:8i       |
+---------------------+-----------+----------------+----------------------------------------------------+
| ``s_axi_wstrb``     | input     | 64             | byte strobes                                       |
+---------------------+-----------+----------------+----------------------------------------------------+
| ``s_axi_wlast``     | input     | 1              | last beat, not checked                             |
+---------------------+-----------+----------------+----------------------------------------------------+
| ``s_axi_bvalid``    | output    | 1              | write response valid                               |
+---------------------+-----------+----------------+----------------------------------------------------+
| ``s_axi_bready``    | input     | 1              | write response ready                               |
+---------------------+-----------+----------------+----------------------------------------------------+
| ``s_axi_bid``       | output    | 8              | write ID                                           |
+---------------------+-----------+----------------+----------------------------------------------------+
| ``s_axi_bresp``     | output    | 2              | write response                                     |
+---------------------+-----------+----------------+----------------------------------------------------+
| ``s_axi_arvalid``   | input     | 1              | read address valid                                 |
+---------------------+-----------+----------------+----------------------------------------------------+
| ``s_axi_arready``   | output    | 1              | read address ready                                 |
+---------------------+-----------+----------------+----------------------------------------------------+
| ``s_axi_arid``      | input     | 8              | read ID                                            |
+---------------------+-----------+----------------+----------------------------------------------------+
| ``s_axi_araddr``    | input     | ADDR_WIDTH     | byte address, bits 5:0 ignored                     |
+---------------------+-----------+----------------+----------------------------------------------------+
| ``s_axi_arlen``     | input     | 8              | burst length, 0 supported                          |
+---------------------+-----------+----------------+----------------------------------------------------+
| ``s_axi_arsize``    | input     | 3              | beat size, 6 (64 bytes) supported                  |
+---------------------+-----------+----------------+----------------------------------------------------+
| ``s_axi_arburst``   | input     | 2              | INCR or WRAP supported                             |
+---------------------+-----------+----------------+----------------------------------------------------+
| ``s_axi_arlock``    | input     | 1              | exclusive access, performed as a normal access     |
+---------------------+-----------+----------------+----------------------------------------------------+
| ``s_axi_arcache``   | input     | 4              | ignored                                            |
+---------------------+-----------+----------------+----------------------------------------------------+
| ``s_axi_arprot``    | input     | 3              | ignored                                            |
+---------------------+-----------+----------------+----------------------------------------------------+
| ``s_axi_arqos``     | input     | 4              | ignored                                            |
+---------------------+-----------+----------------+----------------------------------------------------+
| ``s_axi_aruser``    | input     | 8              | [5:0] partition, [7:6] monitor group               |
+---------------------+-----------+----------------+----------------------------------------------------+
| ``s_axi_rvalid``    | output    | 1              | read data valid                                    |
+---------------------+-----------+----------------+----------------------------------------------------+
| ``s_axi_rready``    | input     | 1              | read data ready                                    |
+---------------------+-----------+----------------+----------------------------------------------------+
| ``s_axi_rid``       | output    | 8              | read ID                                            |
+---------------------+-----------+----------------+----------------------------------------------------+
| ``s_axi_rdata``     | output    | 512            | one line, byte i of the line in bits 8i+7:8i       |
+---------------------+-----------+----------------+----------------------------------------------------+
| ``s_axi_rresp``     | output    | 2              | read response                                      |
+---------------------+-----------+----------------+----------------------------------------------------+
| ``s_axi_rlast``     | output    | 1              | last beat of the response                          |
+---------------------+-----------+----------------+----------------------------------------------------+
| ``s_axi_part_full`` | output    | NUM_PARTITIONS | bit p asks the coherence unit to hold new requests |
|                     |           |                | of partition p (section 4.6)                       |
+---------------------+-----------+----------------+----------------------------------------------------+

3.3 AXI4 Master
---------------

The master port faces the DDR controller. Its ports are listed below. The
values of the constant fields are given in section 5.1.

+-------------------+-----------+------------+--------------------------------------------+
| Name              | Direction | Width      | Description                                |
+===================+===========+============+============================================+
| ``m_axi_awvalid`` | output    | 1          | write address valid                        |
+-------------------+-----------+------------+--------------------------------------------+
| ``m_axi_awready`` | input     | 1          | write address ready                        |
+-------------------+-----------+------------+--------------------------------------------+
| ``m_axi_awid``    | output    | 6          | {bank, WBB entry}                          |
+-------------------+-----------+------------+--------------------------------------------+
| ``m_axi_awaddr``  | output    | ADDR_WIDTH | line address, bits 5:0 zero                |
+-------------------+-----------+------------+--------------------------------------------+
| ``m_axi_awlen``   | output    | 8          | 1                                          |
+-------------------+-----------+------------+--------------------------------------------+
| ``m_axi_awsize``  | output    | 3          | 5 (32 bytes)                               |
+-------------------+-----------+------------+--------------------------------------------+
| ``m_axi_awburst`` | output    | 2          | INCR                                       |
+-------------------+-----------+------------+--------------------------------------------+
| ``m_axi_awlock``  | output    | 1          | 0                                          |
+-------------------+-----------+------------+--------------------------------------------+
| ``m_axi_awcache`` | output    | 4          | 4'b0011                                    |
+-------------------+-----------+------------+--------------------------------------------+
| ``m_axi_awprot``  | output    | 3          | 0                                          |
+-------------------+-----------+------------+--------------------------------------------+
| ``m_axi_awqos``   | output    | 4          | 0                                          |
+-------------------+-----------+------------+--------------------------------------------+
| ``m_axi_wvalid``  | output    | 1          | write data valid                           |
+-------------------+-----------+------------+--------------------------------------------+
| ``m_axi_wready``  | input     | 1          | write data ready                           |
+-------------------+-----------+------------+--------------------------------------------+
| ``m_axi_wdata``   | output    | 256        | half line, bytes 0 to 31 in the first beat |
+-------------------+-----------+------------+--------------------------------------------+
| ``m_axi_wstrb``   | output    | 32         | byte strobes                               |
+-------------------+-----------+------------+--------------------------------------------+
| ``m_axi_wlast``   | output    | 1          | second beat                                |
+-------------------+-----------+------------+--------------------------------------------+
| ``m_axi_bvalid``  | input     | 1          | write response valid                       |
+-------------------+-----------+------------+--------------------------------------------+
| ``m_axi_bready``  | output    | 1          | 1 outside reset                            |
+-------------------+-----------+------------+--------------------------------------------+
| ``m_axi_bid``     | input     | 6          | write ID                                   |
+-------------------+-----------+------------+--------------------------------------------+
| ``m_axi_bresp``   | input     | 2          | write response                             |
+-------------------+-----------+------------+--------------------------------------------+
| ``m_axi_arvalid`` | output    | 1          | read address valid                         |
+-------------------+-----------+------------+--------------------------------------------+
| ``m_axi_arready`` | input     | 1          | read address ready                         |
+-------------------+-----------+------------+--------------------------------------------+
| ``m_axi_arid``    | output    | 6          | {bank, MSHR}                               |
+-------------------+-----------+------------+--------------------------------------------+
| ``m_axi_araddr``  | output    | ADDR_WIDTH | line address, bits 5:0 zero                |
+-------------------+-----------+------------+--------------------------------------------+
| ``m_axi_arlen``   | output    | 8          | 1                                          |
+-------------------+-----------+------------+--------------------------------------------+
| ``m_axi_arsize``  | output    | 3          | 5 (32 bytes)                               |
+-------------------+-----------+------------+--------------------------------------------+
| ``m_axi_arburst`` | output    | 2          | INCR                                       |
+-------------------+-----------+------------+--------------------------------------------+
| ``m_axi_arlock``  | output    | 1          | 0                                          |
+-------------------+-----------+------------+--------------------------------------------+
| ``m_axi_arcache`` | output    | 4          | 4'b0011                                    |
+-------------------+-----------+------------+--------------------------------------------+
| ``m_axi_arprot``  | output    | 3          | 0                                          |
+-------------------+-----------+------------+--------------------------------------------+
| ``m_axi_arqos``   | output    | 4          | 0                                          |
+-------------------+-----------+------------+--------------------------------------------+
| ``m_axi_rvalid``  | input     | 1          | read data valid                            |
+-------------------+-----------+------------+--------------------------------------------+
| ``m_axi_rready``  | output    | 1          | 1 outside reset                            |
+-------------------+-----------+------------+--------------------------------------------+
| ``m_axi_rid``     | input     | 6          | read ID                                    |
+-------------------+-----------+------------+--------------------------------------------+
| ``m_axi_rdata``   | input     | 256        | half line                                  |
+-------------------+-----------+------------+--------------------------------------------+
| ``m_axi_rresp``   | input     | 2          | read response                              |
+-------------------+-----------+------------+--------------------------------------------+
| ``m_axi_rlast``   | input     | 1          | last beat, not checked                     |
+-------------------+-----------+------------+--------------------------------------------+

3.4 APB Slave
-------------

The register port is listed below.

+-------------------+-----------+-------+-----------------------------------------------------+
| Name              | Direction | Width | Description                                         |
+===================+===========+=======+=====================================================+
| ``s_apb_psel``    | input     | 1     | select                                              |
+-------------------+-----------+-------+-----------------------------------------------------+
| ``s_apb_penable`` | input     | 1     | access phase                                        |
+-------------------+-----------+-------+-----------------------------------------------------+
| ``s_apb_pwrite``  | input     | 1     | write                                               |
+-------------------+-----------+-------+-----------------------------------------------------+
| ``s_apb_paddr``   | input     | 16    | byte address                                        |
+-------------------+-----------+-------+-----------------------------------------------------+
| ``s_apb_pwdata``  | input     | 32    | write data                                          |
+-------------------+-----------+-------+-----------------------------------------------------+
| ``s_apb_prdata``  | output    | 32    | read data, valid while ``s_apb_pready`` is high     |
+-------------------+-----------+-------+-----------------------------------------------------+
| ``s_apb_pready``  | output    | 1     | access complete                                     |
+-------------------+-----------+-------+-----------------------------------------------------+
| ``s_apb_pslverr`` | output    | 1     | access failed, valid while ``s_apb_pready`` is high |
+-------------------+-----------+-------+-----------------------------------------------------+

4 AXI4 Slave Port
=================

4.1 Transfers
-------------

Every supported transfer moves one line in one 64-byte beat. A request is
supported when AxLEN is 0, AxSIZE is 6 and AxBURST is INCR (1) or WRAP (2).
AxADDR bits 5:0 are ignored. A read returns the whole line, and a write
changes the bytes whose WSTRB bit is set. A write with WSTRB zero changes
no data and is otherwise handled as a partial write. AxCACHE, AxPROT and
AxQOS are ignored. An exclusive access (AxLOCK 1) is performed as a normal
access and answered OKAY, never EXOKAY, since exclusives are resolved above
the L2.

AxUSER[5:0] is the partition of the request and AxUSER[7:6] its monitor
group. Both are taken from the address channel, and the W channel carries
none.

4.2 Acceptance
--------------

The L2 accepts at most one request per cycle on AR and AW together, and the
order of the AR and AW handshakes is the acceptance order of the whole
block. One of the two address channels has the turn, and only its ready
can be high. The turn is decided at each clock edge from the cycle before:

* After an AR handshake it passes to AW if AWVALID was high, and after an
  AW handshake it passes to AR if ARVALID was high.
* In a cycle without a handshake it moves to the channel whose valid was
  high, if only one was.
* Otherwise it stays. AR has it after reset.

Both channels valid together are therefore taken in turn, and a request on
the channel without the turn is taken no earlier than the cycle after it
is first presented. ARREADY and AWREADY are driven from registers, apart
from the reset gate, and depend only on reset, a free entry in the request
table and the turn. They never depend on ARVALID or AWVALID in the same
cycle, on the partition of the request or on the state of the caches.

An accepted request holds its request table entry until its response has
left: the B handshake for a write, the handshake of the last R beat for a
read. Every accepted request takes an entry, including those answered with
a protocol error. An entry freed by a response handshake can take a request
in the next cycle.

A W beat is never taken before the AW of its write has been accepted, so
the coherence unit must not make AWVALID wait for WREADY. W beats are taken
in AW order. WLAST is not checked, and the number of
beats of a write is AxLEN + 1.

4.3 Response Order
------------------

R responses are returned in acceptance order per ARID, and B responses in
acceptance order per AWID. Responses of different IDs, and R against B, may
be returned in any order. A supported read has one R beat with RLAST set. The
beats of a multi-beat error response are sent in consecutive R handshakes,
with no beat of another response between them.

4.4 Write Completion
--------------------

The B response of a performed write is sent only after the written bytes
are held in the data array of the write's bank, or in a write-back buffer
entry of that bank, where every later lookup of the line finds them. It is
never sent while the bytes are held only in the write data buffer or in an
MSHR. The table below gives the point after which B is sent for each
outcome of a write. The outcomes are defined in the Highworth-L2
Specification, section 5.4.

+------------------------------------+--------------------------------------------------------+
| Outcome                            | B is sent after                                        |
+====================================+========================================================+
| tag hit                            | the merged line has been written to the data array     |
+------------------------------------+--------------------------------------------------------+
| miss that allocates an MSHR, line  | the fill has written the line, with the write's bytes  |
| installed                          | merged, to the data array                              |
+------------------------------------+--------------------------------------------------------+
| miss whose line is not installed   | the line, or the written bytes with their strobes, has |
| (superseded MSHR, way removed from | been written to a write-back buffer entry              |
| the mask before the fill, bypass   |                                                        |
| mode, failed memory read)          |                                                        |
+------------------------------------+--------------------------------------------------------+
| write whose line is pending in an  | the fill of that MSHR has written the line, with the   |
| MSHR (merged as a target)          | write's bytes merged, to the data array, or written    |
|                                    | the line or the written bytes to a write-back buffer   |
|                                    | entry                                                  |
+------------------------------------+--------------------------------------------------------+
| write that waits on an MSHR whose  | its data movement has merged the bytes into the line   |
| targets are all taken              | or an MSHR, as in the rows above, or written them to a |
|                                    | write-back buffer entry                                |
+------------------------------------+--------------------------------------------------------+
| protocol error (section 4.5)       | the last of its AxLEN + 1 W beats has been accepted    |
+------------------------------------+--------------------------------------------------------+

The memory's write response never reaches the upstream B channel. A write
that the memory answers with an error after its B has been sent is logged
(section 5.3).

4.5 Response Codes and Protocol Errors
--------------------------------------

The response codes are listed below.

+------------------------------------------+--------------+---------------------------------------+
| Case                                     | Code         | Data and beats                        |
+==========================================+==============+=======================================+
| supported request, no error              | OKAY         | one beat, the line                    |
+------------------------------------------+--------------+---------------------------------------+
| read whose line held an uncorrectable    | SLVERR       | one beat, the line as read with every |
| data error where it was read             |              | correctable word corrected            |
+------------------------------------------+--------------+---------------------------------------+
| read whose memory read got a response    | the memory's | one beat, data not specified          |
| other than OKAY                          | RRESP        |                                       |
+------------------------------------------+--------------+---------------------------------------+
| AxLEN other than 0, AxSIZE other than 6, | SLVERR       | reads AxLEN + 1 beats of zero data,   |
| AxBURST FIXED (0) or reserved (3), or    |              | writes one B after AxLEN + 1 W beats  |
| AxUSER[5:0] at or above                  |              |                                       |
| ``NUM_PARTITIONS``                       |              |                                       |
+------------------------------------------+--------------+---------------------------------------+

A request with a protocol error is answered inside ingress. It never reaches
a bank, a monitor or the partition counters of section 9.10, and its W beats
are discarded. It holds a request table entry until its response has left,
and that entry counts against its partition's limit of section 4.6 when the
partition field is below ``NUM_PARTITIONS``. It keeps its place in the
response order of its ID. A memory read that
fails is answered to every read merged on it with the RRESP of the first
beat that was not OKAY.

4.6 Partition Flow Control
--------------------------

Ingress counts the request table entries held by each partition, from the
AR or AW handshake to the release of section 4.2. Bit p of
``s_axi_part_full`` is driven from a register and is set in a cycle when,
after the handshakes of the previous cycle, either of these holds:

* partition p holds ``PART_REQ_LIMIT(p)`` - 2 or more entries
* partition p is not latency-class and the free entries number
  ``REQ_RESERVE`` + 2 or fewer

The coherence unit must not present a new request of partition p on AR or
AW while bit p is set. A request already presented stays presented, as AXI
requires, and is accepted normally. The margin of two covers the registered
flag and one presented request on each channel. A coherence unit that keeps
this rule never lets a partition exceed its limit and never takes the last
``REQ_RESERVE`` entries for a partition that is not latency-class. A
request whose partition field is at or above ``NUM_PARTITIONS`` counts
against no partition but holds an entry.

5 AXI4 Master Port
==================

5.1 Transfers
-------------

Every memory access is one 64-byte line in two 32-byte beats, with AxLEN 1,
AxSIZE 5, AxBURST INCR, AxCACHE 4'b0011, AxPROT 0, AxLOCK 0 and AxQOS 0.
The address is line-aligned. The first beat carries bytes 0 to 31 of the
line and the second bytes 32 to 63 with WLAST set. A write-back of a line
has every strobe set. A write that carries only written bytes (a write
around the cache, or a line left with partial strobes) has the strobes of
those bytes, and one of its beats may have WSTRB zero.

ARID is {bank, MSHR} and AWID is {bank, write-back buffer entry}, with the
bank in bits 5:4. Bank bits above the bank count are zero when
``NUM_BANKS`` is below 4. The W beats of a write may be presented before,
with or after its AW handshake, and the L2 never waits for AWREADY before
presenting them. W beats follow AW order.

5.2 Outstanding Requests
------------------------

Each ARID and each AWID has at most one request outstanding, so the memory
may return responses out of order across IDs, and the two R beats of one
read arrive in order. A read is never issued for a line while a write of
that line is outstanding, a write is never issued for a line while a read
of that line is outstanding, and two writes of one line are never
outstanding together, so the memory needs no ordering between IDs. RREADY and BREADY
are held high outside reset. R beats are routed by RID to their MSHR and
counted there, and RLAST is not checked.

5.3 Errors
----------

A read whose beats are not both OKAY is treated as failed. The line is not
installed, and the upstream reads waiting on it are answered as in section
4.5. A memory that follows AXI4 never returns EXOKAY, since every request
is a normal access.

A write answered with a BRESP other than OKAY cannot be reported to the
writer, whose B has already been sent. Its line address and BRESP are
logged in ``MEM_WERR_ADDR_L``, ``MEM_WERR_ADDR_H`` and ``MEM_WERR_RESP``,
``MEM_WERR_COUNT`` is raised and ``STATUS.UNCORR_ERR`` is set. The
write-back buffer entry is freed as on an OKAY response.

6 APB Port and Interrupt
========================

6.1 APB
-------

The register port is an APB3 slave without PPROT or PSTRB. Every access
is a 32-bit word, and the register map is given in section 9. PREADY is
asserted in the first cycle of the access phase or up to three cycles
later, and the APB master must accept any number of wait states. A write
completes in the first cycle of its access phase, a read or a
``PART_MSHR`` write in the second, and a read of a partition counter or a
monitor counter in the third. PSLVERR is given in the cases of section
9.1, and a read that gets PSLVERR returns zero data.

6.2 Interrupt
-------------

``irq`` is a level interrupt, driven from a register. In each cycle it is
set to the OR of ``STATUS.MAINT_DONE`` and ``STATUS.UNCORR_ERR``, each under
its bit of ``IRQ_ENABLE``, as they were held in the previous cycle. A write
of 1 to the status bit clears the interrupt, and an event in the same cycle
keeps it.

7 Reset
=======

``rst_n`` resets the whole block at once. There is one clock and one reset,
so no part of the block is reset alone. Every request outstanding at reset
is discarded and never answered, so the coherence unit, the APB master and
the DDR controller must be reset together with the L2.

While ``rst_n`` is low, the outputs are held at the values below.

+-----------------------------------------+-------+
| Outputs                                 | Value |
+=========================================+=======+
| every ready output (``s_axi_awready``,  | 0     |
| ``s_axi_wready``, ``s_axi_arready``,    |       |
| ``m_axi_rready``, ``m_axi_bready``,     |       |
| ``s_apb_pready``)                       |       |
+-----------------------------------------+-------+
| every valid output (``s_axi_bvalid``,   | 0     |
| ``s_axi_rvalid``, ``m_axi_awvalid``,    |       |
| ``m_axi_wvalid``, ``m_axi_arvalid``)    |       |
+-----------------------------------------+-------+
| ``s_axi_part_full``, ``s_apb_pslverr``, | 0     |
| ``irq``                                 |       |
+-----------------------------------------+-------+

A request presented in the first cycle with ``rst_n`` high is accepted in
that cycle (the AR when both are presented). An APB transfer whose setup
phase falls in that cycle completes normally in the next, because the APB
master is reset with the block and cannot be in its access phase earlier. Registers hold their reset
values, the contents of the cache are lost and every line reads from
memory.

After reset each bank clears its tag and replacement arrays, one set per
cycle, and the monitors clear their shadow tags. Requests are accepted into
the request table during this time, and dispatch to the banks starts when
it ends, so no response other than a protocol-error response and no memory
request is issued before then. The end is shown by ``STATUS.INIT_DONE``,
which is set no later than ``SETS_PER_BANK`` + 4 x ``SAMPLED_SETS`` + 16
cycles after reset. If
the request table fills first, ARREADY and AWREADY stay low until then.

8 Requests That Meet
====================

This section gives the outcome wherever requests can meet on one address or
resource. Two requests are outstanding together when the second is
accepted before, or in the same cycle as, the handshake of the first one's
response (the B, or the last R beat). Where an order is free, the reference
model must accept each of the orders named and no other.

8.1 Requests on the AXI4 Slave Port
-----------------------------------

The cases below involve only requests from the coherence unit.

+----------------------------------------+--------------------------------------------------------------+
| Case                                   | Outcome                                                      |
+========================================+==============================================================+
| two requests with the same ID on the   | performed in acceptance order, responses in acceptance order |
| same channel, to the same line         |                                                              |
+----------------------------------------+--------------------------------------------------------------+
| two requests with the same ID on the   | responses in acceptance order. The lookups may complete out  |
| same channel, to different lines       | of order, and a hit waits for an older miss of its ID.       |
+----------------------------------------+--------------------------------------------------------------+
| two requests to one line outstanding   | performed in either order, each atomically for the whole     |
| together with different IDs, or one on | line. A read returns the line wholly before or wholly after  |
| AR and one on AW (whatever their IDs)  | a write, and two writes leave the line as one of the two     |
|                                        | orders gives.                                                |
+----------------------------------------+--------------------------------------------------------------+
| read accepted after the B handshake of | returns the bytes of that write, or of a later write         |
| a write to its line                    |                                                              |
+----------------------------------------+--------------------------------------------------------------+
| write accepted after the last R        | has no effect on that read                                   |
| handshake of a read of its line        |                                                              |
+----------------------------------------+--------------------------------------------------------------+
| request of partition p to a set, after | takes effect (hit or miss, replacement update, monitor       |
| an older request of p to the same bank | access) after the older one, in acceptance order             |
| and set                                |                                                              |
+----------------------------------------+--------------------------------------------------------------+
| requests of different partitions to    | take effect in either order. Under the conditions of the     |
| one set                                | Highworth-L2 Specification, section 5.11 (disjoint masks and |
|                                        | lines, every line in its owner's mask), neither changes the  |
|                                        | other's hit and miss sequence.                               |
+----------------------------------------+--------------------------------------------------------------+
| request of partition q that hits a     | a hit for q. The owner stays p and ``CNT_OCCUPANCY`` does    |
| line owned by partition p              | not change. The way's replacement state is updated only when |
|                                        | the way is in q's mask.                                      |
+----------------------------------------+--------------------------------------------------------------+
| read of a line that is a victim        | returns that data, the latest value of the line, and is      |
| waiting in a write-back buffer entry   | counted as a miss                                            |
| or in a pending way's data slot        |                                                              |
+----------------------------------------+--------------------------------------------------------------+
| request of a partition whose mask is   | hits lines present in the cache as usual. A miss installs    |
| empty                                  | nothing. A read is answered from memory, and a write goes to |
|                                        | memory through a write-back buffer entry.                    |
+----------------------------------------+--------------------------------------------------------------+
| miss with no MSHR grant for its        | retried inside the L2 and never refused. Only its latency    |
| partition in the bank                  | changes.                                                     |
+----------------------------------------+--------------------------------------------------------------+
| request table full                     | ARREADY and AWREADY stay low until an entry is released      |
+----------------------------------------+--------------------------------------------------------------+
| request with a protocol error among    | keeps its place in the response order of that ID             |
| requests of its ID                     |                                                              |
+----------------------------------------+--------------------------------------------------------------+
| request presented while its bit of     | accepted normally                                            |
| ``s_axi_part_full`` rises              |                                                              |
+----------------------------------------+--------------------------------------------------------------+

8.2 Configuration Changes Under Traffic
---------------------------------------

A register write takes effect in the cycle after its access phase
completes. The table below gives the outcome when a write meets requests
that are in flight.

+---------------------------------------+--------------------------------------------------------------+
| Case                                  | Outcome                                                      |
+=======================================+==============================================================+
| ``PART_MSHR`` written while partition | applies to new grants only. Held MSHRs drain normally, so p  |
| p holds MSHRs                         | may hold more than a lowered ``MAX`` until they free, and no |
|                                       | grant is made while p's held plus granted MSHRs in the bank  |
|                                       | are at or above ``MAX``. A raised ``MIN`` is honoured as     |
|                                       | MSHRs of the bank become free.                               |
+---------------------------------------+--------------------------------------------------------------+
| ``PART_REQ_LIMIT`` lowered below the  | ``s_axi_part_full`` follows the new values from the next     |
| entries p holds, or ``REQ_RESERVE``   | register update. Held entries drain normally, and no         |
| raised                                | presented request is refused.                                |
+---------------------------------------+--------------------------------------------------------------+
| ``PART_CTRL.LATENCY`` changed while p | decisions from the next cycle use the new value, so a        |
| has requests in the table             | request already in the table may be served in either class.  |
|                                       | Responses keep the order of section 4.3.                     |
+---------------------------------------+--------------------------------------------------------------+
| ``PART_CTRL.WEIGHT``, ``PART_BW`` or  | applies from the next arbitration round or bucket update. A  |
| ``REG_BURST`` changed                 | new ``PART_BW.MIN`` applies from the next issue. Bucket      |
|                                       | contents are kept, clipped to the new limits.                |
+---------------------------------------+--------------------------------------------------------------+
| ``PART_SHADOW`` written               | no effect on lookups or fills until a commit                 |
+---------------------------------------+--------------------------------------------------------------+
| commit (``MASK_COMMIT`` or an         | the bank inputs hold until every op that read the old masks  |
| allocator apply) while lookups and    | has made its last tag write, then every ``PART_MASK``        |
| fills are in flight                   | switches in one cycle. Every victim choice and every fill is |
|                                       | checked against the mask in force at its tag write. No       |
|                                       | request is lost or reordered. A fill whose way has left the  |
|                                       | mask installs nothing, and its line is written back when it  |
|                                       | holds written data.                                          |
+---------------------------------------+--------------------------------------------------------------+
| ``MASK_COMMIT`` or ``PART_SHADOW``    | PSLVERR, nothing changes                                     |
| written while ``MASK_COMMIT.PENDING`` |                                                              |
| is set                                |                                                              |
+---------------------------------------+--------------------------------------------------------------+
| automatic allocator apply while a     | waits until that commit has switched, then writes every      |
| commit is pending                     | ``PART_SHADOW`` row and commits. A run that ends meanwhile   |
|                                       | replaces the waiting result with its own.                    |
+---------------------------------------+--------------------------------------------------------------+
| software ``PART_SHADOW`` or           | OKAY. The automatic apply is never taken in the cycle such a |
| ``MASK_COMMIT`` write when an         | write completes, so the write is performed first and the     |
| automatic apply is ready              | apply then overwrites every shadow row, and the allocator's  |
|                                       | value is kept.                                               |
+---------------------------------------+--------------------------------------------------------------+
| commit that removes ways from a       | starts a sweep (section 8.3). A partition without ``STRICT`` |
| partition with ``STRICT`` set         | keeps its lines in removed ways until they are evicted, and  |
|                                       | they still hit.                                              |
+---------------------------------------+--------------------------------------------------------------+
| ``ALLOC_APPLY`` with ``APPLY`` 1      | PSLVERR, because ``RESULT_READY`` is clear during a run      |
| while the allocator runs              |                                                              |
+---------------------------------------+--------------------------------------------------------------+
| ``MON_CTRL(g)`` changed in mid-epoch  | the live counters of g are cleared by the write and then     |
|                                       | count only requests accepted after the write. The shadow     |
|                                       | tags are kept.                                               |
+---------------------------------------+--------------------------------------------------------------+
| epoch end while monitor accesses are  | each access is counted in the epoch in which its request was |
| in flight                             | accepted, except that a request accepted in an epoch's last  |
|                                       | cycle is counted in the next epoch. The allocator's activity |
|                                       | record follows the same rule.                                |
+---------------------------------------+--------------------------------------------------------------+
| epoch end in the cycle a ``MON_CTRL`` | the snapshot takes the values before the clear               |
| write clears the live counters        |                                                              |
+---------------------------------------+--------------------------------------------------------------+
| ``EPOCH_LENGTH`` written              | restarts the epoch timer. Monitor counters are not cleared.  |
+---------------------------------------+--------------------------------------------------------------+
| status event in the cycle a W1C write | the bit stays set                                            |
| clears its bit                        |                                                              |
+---------------------------------------+--------------------------------------------------------------+

8.3 Maintenance and Sweeps
--------------------------

Maintenance operations and sweeps run while requests continue. Each bank
gives the walker an input slot in every eight cycles, which an urgent lookup
of another set may take ahead of it once, so a walk progresses under
saturating traffic. The cases are listed below.

+---------------------------------------+--------------------------------------------------------------+
| Case                                  | Outcome                                                      |
+=======================================+==============================================================+
| clean or clean and invalidate, any    | when ``STATUS.MAINT_DONE`` is set, memory holds, for every   |
| scope                                 | line in scope, the value the line had when the operation     |
|                                       | started or a later value. Every write whose B handshake came |
|                                       | before the ``MAINT_CTRL`` access that started the operation  |
|                                       | is therefore in memory.                                      |
+---------------------------------------+--------------------------------------------------------------+
| invalidate, any scope                 | dirty data of lines in scope is dropped. A model treats      |
|                                       | every byte of a line in scope as unknown from the start of   |
|                                       | the operation until a write accepted after                   |
|                                       | ``STATUS.MAINT_DONE`` is set. A line pending when the walk   |
|                                       | passes it is installed normally.                             |
+---------------------------------------+--------------------------------------------------------------+
| request to a line in scope,           | served normally. Its effect may come before or after the     |
| outstanding while the operation runs  | walk passes the line.                                        |
+---------------------------------------+--------------------------------------------------------------+
| scope of a partition operation        | every line whose owner is ``MAINT_PART``. A model that does  |
|                                       | not track owners treats every line the partition has         |
|                                       | accessed as possibly in scope.                               |
+---------------------------------------+--------------------------------------------------------------+
| scope of a set and way operation      | the line held in that way. A model that does not track       |
|                                       | placement treats every line that maps to the bank and set as |
|                                       | possibly in scope.                                           |
+---------------------------------------+--------------------------------------------------------------+
| ``MAINT_CTRL`` with ``START``, or any | PSLVERR, nothing changes                                     |
| maintenance register, written while   |                                                              |
| ``MAINT_STATUS.BUSY`` is set          |                                                              |
+---------------------------------------+--------------------------------------------------------------+
| operation started while a sweep runs  | ``BUSY`` is set at once and the operation runs after the     |
| or waits                              | sweep pass                                                   |
+---------------------------------------+--------------------------------------------------------------+
| sweep requested while an operation    | the sweep runs after the operation                           |
| runs                                  |                                                              |
+---------------------------------------+--------------------------------------------------------------+
| commit that removes ways from a       | one more full pass runs after the current one, and after a   |
| partition with ``STRICT`` set while a | maintenance operation that waits for the current one. Other  |
| sweep pass runs                       | commits do not extend the sweep.                             |
+---------------------------------------+--------------------------------------------------------------+
| sweep pass                            | every valid line whose owner has ``STRICT`` set and whose    |
|                                       | way is outside that owner's live mask is cleaned and         |
|                                       | invalidated. Data seen at the ports does not change, and     |
|                                       | later accesses to those lines miss. A fill checked against   |
|                                       | the mask at its tag write never lands behind the sweep in a  |
|                                       | lost way.                                                    |
+---------------------------------------+--------------------------------------------------------------+

8.4 Errors
----------

The cases below involve error responses from the memory or the data array.

+---------------------------------------+--------------------------------------------------------------+
| Case                                  | Outcome                                                      |
+=======================================+==============================================================+
| several reads of one line outstanding | each read gets the memory's code or, if it was not merged on |
| together when its memory read fails   | the failed read, the result of a new memory read of the      |
|                                       | line. The memory may therefore see the line read again.      |
+---------------------------------------+--------------------------------------------------------------+
| write merged on a line whose memory   | performed by writing its bytes with their strobes to memory  |
| read fails                            | through a write-back buffer entry, and answered OKAY         |
+---------------------------------------+--------------------------------------------------------------+
| memory write error                    | logged (section 5.3). A model treats the bytes that write    |
|                                       | carried as unknown from then on, each until it is written    |
|                                       | again.                                                       |
+---------------------------------------+--------------------------------------------------------------+
| clean whose write-back gets a memory  | the operation completes and sets ``STATUS.MAINT_DONE``. The  |
| write error                           | error is logged as any memory write error.                   |
+---------------------------------------+--------------------------------------------------------------+
| read hit on a line with an            | SLVERR with the data as read, logged in ``ECC_ERR_*``        |
| uncorrectable word                    |                                                              |
+---------------------------------------+--------------------------------------------------------------+
| line with an uncorrectable word       | the word is written to memory as read. A later read of the   |
| written back to memory                | line from memory returns OKAY, and a model treats that       |
|                                       | word's bytes as unknown until they are written again.        |
+---------------------------------------+--------------------------------------------------------------+
| partial write to a line with an       | performed and answered OKAY. The word stays uncorrectable    |
| uncorrectable word                    | unless the write covers all of its bytes.                    |
+---------------------------------------+--------------------------------------------------------------+

9 Register Map
==============

9.1 Conventions
---------------

Every register is 32 bits wide at a word-aligned offset of the APB space.
The access types are RW (read and write), RO (read only), W1C (reads the
bit, a write of 1 clears it and a write of 0 has no effect) and WO (write
only, reads as 0). Reserved bits read as 0 and writes to them are ignored.
Reset values are those of the default build. A reset value or field width
that depends on a parameter is given by the parameter's name.

A write takes effect in the cycle after its access phase completes. A read
returns the value held in the first cycle of its access phase. A write
that gets PSLVERR changes no field of the register.
PSLVERR is given in exactly these cases:

* an unaligned address (PADDR[1:0] other than 0)
* an unmapped address, including the gaps between registers, the table
  rows of partitions at or above ``NUM_PARTITIONS`` and the monitor
  positions at or above ``NUM_WAYS``
* a write to a register whose fields are all RO
* a write of a field value outside the range given for that field
* a write that breaks a rule stated for the register, for example a
  ``PART_MSHR`` write that would raise the sum of every partition's
  minimum above ``MSHRS_PER_BANK``

A read that gets PSLVERR returns 0.

Reads never have side effects. Every counter is 32 bits. Counters of the
partition table wrap, monitor counters saturate at 2^32 - 1, and every
counter reads as 0 after reset.

9.2 Address Map
---------------

The APB space is divided into the blocks listed below.

+---------------+-------------------------+-------------------------------------+
| Offset        | Block                   | Contents                            |
+===============+=========================+=====================================+
| 0x0000-0x01FF | global registers        | identity, build parameters, status, |
|               |                         | maintenance, error logs, reserves,  |
|               |                         | epoch, allocator, mask commit       |
+---------------+-------------------------+-------------------------------------+
| 0x0400-0x04FC | allocator results       | one row of 4 bytes per partition    |
+---------------+-------------------------+-------------------------------------+
| 0x1000-0x17FF | partition configuration | one row of 0x20 bytes per partition |
+---------------+-------------------------+-------------------------------------+
| 0x2000-0x23FF | partition counters      | one row of 0x10 bytes per partition |
+---------------+-------------------------+-------------------------------------+
| 0x3000-0x33FF | monitor groups          | one row of 0x100 bytes per group    |
+---------------+-------------------------+-------------------------------------+

The next table lists every register. A register of a table is named with
its index, p for a partition, g for a monitor group and k for an LRU
position. The status column gives the state of the register in the current
RTL. A planned register is decoded and read through the control unit, but
the unit that holds it is not yet connected.

+----------------------+--------------------------+--------+---------+-----------------------------------------+
| Offset               | Register                 | Access | Status  | Purpose                                 |
+======================+==========================+========+=========+=========================================+
| 0x0000               | ``ID``                   | RO     | built   | block identifier                        |
+----------------------+--------------------------+--------+---------+-----------------------------------------+
| 0x0004               | ``VERSION``              | RO     | built   | register map version                    |
+----------------------+--------------------------+--------+---------+-----------------------------------------+
| 0x0008               | ``PARAM_CACHE``          | RO     | built   | banks, ways, partitions, sampled sets   |
+----------------------+--------------------------+--------+---------+-----------------------------------------+
| 0x000C               | ``PARAM_MISS``           | RO     | built   | sets, MSHRs, targets, WBB entries       |
+----------------------+--------------------------+--------+---------+-----------------------------------------+
| 0x0010               | ``PARAM_PORT``           | RO     | built   | request entries, address width, groups  |
+----------------------+--------------------------+--------+---------+-----------------------------------------+
| 0x0014               | ``PARAM_EPOCH``          | RO     | built   | ``EPOCH_CYCLES``                        |
+----------------------+--------------------------+--------+---------+-----------------------------------------+
| 0x0020               | ``STATUS``               | W1C,   | built   | sticky events, initialization done      |
|                      |                          | RO     |         |                                         |
+----------------------+--------------------------+--------+---------+-----------------------------------------+
| 0x0024               | ``IRQ_ENABLE``           | RW     | built   | interrupt enables                       |
+----------------------+--------------------------+--------+---------+-----------------------------------------+
| 0x0040               | ``MAINT_CTRL``           | RW, WO | built   | maintenance operation, scope and start  |
+----------------------+--------------------------+--------+---------+-----------------------------------------+
| 0x0044               | ``MAINT_STATUS``         | RO     | built   | maintenance and sweep busy              |
+----------------------+--------------------------+--------+---------+-----------------------------------------+
| 0x0048               | ``MAINT_SET``            | RW     | built   | bank and set of a set/way operation     |
+----------------------+--------------------------+--------+---------+-----------------------------------------+
| 0x004C               | ``MAINT_WAY``            | RW     | built   | way of a set/way operation              |
+----------------------+--------------------------+--------+---------+-----------------------------------------+
| 0x0050               | ``MAINT_BASE_L``         | RW     | built   | first address of a range, bits 31:6     |
+----------------------+--------------------------+--------+---------+-----------------------------------------+
| 0x0054               | ``MAINT_BASE_H``         | RW     | built   | first address of a range, upper bits    |
+----------------------+--------------------------+--------+---------+-----------------------------------------+
| 0x0058               | ``MAINT_LIMIT_L``        | RW     | built   | last address of a range, bits 31:6      |
+----------------------+--------------------------+--------+---------+-----------------------------------------+
| 0x005C               | ``MAINT_LIMIT_H``        | RW     | built   | last address of a range, upper bits     |
+----------------------+--------------------------+--------+---------+-----------------------------------------+
| 0x0060               | ``MAINT_PART``           | RW     | built   | partition of a partition operation      |
+----------------------+--------------------------+--------+---------+-----------------------------------------+
| 0x0080               | ``ECC_ERR_ADDR_L``       | RO     | built   | last uncorrectable error, address bits  |
|                      |                          |        |         | 31:6                                    |
+----------------------+--------------------------+--------+---------+-----------------------------------------+
| 0x0084               | ``ECC_ERR_ADDR_H``       | RO     | built   | last uncorrectable error, upper address |
|                      |                          |        |         | bits                                    |
+----------------------+--------------------------+--------+---------+-----------------------------------------+
| 0x0088               | ``ECC_ERR_LOC``          | RO     | built   | last uncorrectable error, bank, set and |
|                      |                          |        |         | way                                     |
+----------------------+--------------------------+--------+---------+-----------------------------------------+
| 0x008C               | ``ECC_ERR_COUNT``        | RO     | built   | uncorrectable errors                    |
+----------------------+--------------------------+--------+---------+-----------------------------------------+
| 0x0090               | ``ECC_CORR_COUNT``       | RO     | built   | corrected errors                        |
+----------------------+--------------------------+--------+---------+-----------------------------------------+
| 0x00A0               | ``MEM_WERR_ADDR_L``      | RO     | built   | last memory write error, address bits   |
|                      |                          |        |         | 31:6                                    |
+----------------------+--------------------------+--------+---------+-----------------------------------------+
| 0x00A4               | ``MEM_WERR_ADDR_H``      | RO     | built   | last memory write error, upper address  |
|                      |                          |        |         | bits                                    |
+----------------------+--------------------------+--------+---------+-----------------------------------------+
| 0x00A8               | ``MEM_WERR_RESP``        | RO     | built   | last memory write error, BRESP          |
+----------------------+--------------------------+--------+---------+-----------------------------------------+
| 0x00AC               | ``MEM_WERR_COUNT``       | RO     | built   | memory write errors                     |
+----------------------+--------------------------+--------+---------+-----------------------------------------+
| 0x00C0               | ``REQ_RESERVE``          | RW     | built   | request entries kept for latency-class  |
|                      |                          |        |         | partitions                              |
+----------------------+--------------------------+--------+---------+-----------------------------------------+
| 0x00C4               | ``REG_BURST``            | RW     | built   | token bucket depth of the regulator     |
+----------------------+--------------------------+--------+---------+-----------------------------------------+
| 0x00C8               | ``EPOCH_LENGTH``         | RW     | built   | epoch length in cycles                  |
+----------------------+--------------------------+--------+---------+-----------------------------------------+
| 0x00CC               | ``EPOCH_COUNT``          | RO     | built   | epochs ended since reset                |
+----------------------+--------------------------+--------+---------+-----------------------------------------+
| 0x0100               | ``ALLOC_CTRL``           | RW     | built   | allocator enable and mode               |
+----------------------+--------------------------+--------+---------+-----------------------------------------+
| 0x0104               | ``ALLOC_STATUS``         | RO     | built   | allocator running, result ready,        |
|                      |                          |        |         | infeasible                              |
+----------------------+--------------------------+--------+---------+-----------------------------------------+
| 0x0108               | ``ALLOC_APPLY``          | WO     | built   | apply the held result                   |
+----------------------+--------------------------+--------+---------+-----------------------------------------+
| 0x0110               | ``MASK_COMMIT``          | WO, RO | built   | commit the shadow masks                 |
+----------------------+--------------------------+--------+---------+-----------------------------------------+
| 0x0400 + 4p          | ``ALLOC_RESULT(p)``      | RO     | built   | mask computed for partition p           |
+----------------------+--------------------------+--------+---------+-----------------------------------------+
| 0x1000 + 0x20p       | ``PART_MASK(p)``         | RO     | built   | live way mask                           |
+----------------------+--------------------------+--------+---------+-----------------------------------------+
| 0x1004 + 0x20p       | ``PART_SHADOW(p)``       | RW     | built   | shadow way mask                         |
+----------------------+--------------------------+--------+---------+-----------------------------------------+
| 0x1008 + 0x20p       | ``PART_CTRL(p)``         | RW     | built   | latency class, strict isolation, weight |
+----------------------+--------------------------+--------+---------+-----------------------------------------+
| 0x100C + 0x20p       | ``PART_MSHR(p)``         | RW     | built   | MSHR minimum and maximum per bank       |
+----------------------+--------------------------+--------+---------+-----------------------------------------+
| 0x1010 + 0x20p       | ``PART_REQ_LIMIT(p)``    | RW     | built   | request table entries, REQ_LIMIT        |
+----------------------+--------------------------+--------+---------+-----------------------------------------+
| 0x1014 + 0x20p       | ``PART_BW(p)``           | RW     | built   | memory bandwidth minimum and maximum    |
|                      |                          |        |         | share                                   |
+----------------------+--------------------------+--------+---------+-----------------------------------------+
| 0x1018 + 0x20p       | ``PART_ALLOC(p)``        | RW     | built   | allocator floor and ceiling             |
+----------------------+--------------------------+--------+---------+-----------------------------------------+
| 0x2000 + 0x10p       | ``CNT_OCCUPANCY(p)``     | RO     | built   | valid lines owned                       |
+----------------------+--------------------------+--------+---------+-----------------------------------------+
| 0x2004 + 0x10p       | ``CNT_ACCESSES(p)``      | RO     | built   | lookups that took effect                |
+----------------------+--------------------------+--------+---------+-----------------------------------------+
| 0x2008 + 0x10p       | ``CNT_MISSES(p)``        | RO     | built   | lookups counted as misses               |
+----------------------+--------------------------+--------+---------+-----------------------------------------+
| 0x200C + 0x10p       | ``CNT_MEM_BYTES(p)``     | RO     | built   | memory bytes charged                    |
+----------------------+--------------------------+--------+---------+-----------------------------------------+
| 0x3000 + 0x100g      | ``MON_CTRL(g)``          | RW     | built   | partition binding and enable            |
+----------------------+--------------------------+--------+---------+-----------------------------------------+
| 0x3004 + 0x100g      | ``MON_ACCESSES(g)``      | RO     | built   | sampled accesses, live                  |
+----------------------+--------------------------+--------+---------+-----------------------------------------+
| 0x3008 + 0x100g      | ``MON_ACCESSES_SNAP(g)`` | RO     | built   | sampled accesses, last epoch            |
+----------------------+--------------------------+--------+---------+-----------------------------------------+
| 0x3040 + 0x100g + 4k | ``MON_HITS(g,k)``        | RO     | built   | hits at LRU position k, live            |
+----------------------+--------------------------+--------+---------+-----------------------------------------+
| 0x3080 + 0x100g + 4k | ``MON_HITS_SNAP(g,k)``   | RO     | built   | hits at LRU position k, last epoch      |
+----------------------+--------------------------+--------+---------+-----------------------------------------+

9.3 Identity and Build Parameters
---------------------------------

The identity and parameter registers below are constant. Their reset values
are those of the default build, and the counts are plain binary values.

+-----------------+------------------+-------+--------+-------------+--------------------------------------+
| Register        | Field            | Bits  | Access | Reset       | Description                          |
+=================+==================+=======+========+=============+======================================+
| ``ID``          | ``VALUE``        | 31:0  | RO     | 0x4857_4C32 | ASCII "HWL2"                         |
+-----------------+------------------+-------+--------+-------------+--------------------------------------+
| ``VERSION``     | ``MAJOR``        | 15:8  | RO     | 0x01        | incremented when a register changes  |
|                 |                  |       |        |             | incompatibly                         |
+-----------------+------------------+-------+--------+-------------+--------------------------------------+
|                 | ``MINOR``        | 7:0   | RO     | 0x00        | incremented when registers are added |
+-----------------+------------------+-------+--------+-------------+--------------------------------------+
| ``PARAM_CACHE`` | ``BANKS``        | 7:0   | RO     | 4           | ``NUM_BANKS``                        |
+-----------------+------------------+-------+--------+-------------+--------------------------------------+
|                 | ``WAYS``         | 15:8  | RO     | 16          | ``NUM_WAYS``                         |
+-----------------+------------------+-------+--------+-------------+--------------------------------------+
|                 | ``PARTITIONS``   | 23:16 | RO     | 64          | ``NUM_PARTITIONS``                   |
+-----------------+------------------+-------+--------+-------------+--------------------------------------+
|                 | ``SAMPLED_SETS`` | 31:24 | RO     | 32          | ``SAMPLED_SETS``                     |
+-----------------+------------------+-------+--------+-------------+--------------------------------------+
| ``PARAM_MISS``  | ``SET_BITS``     | 7:0   | RO     | 10          | log2(``SETS_PER_BANK``)              |
+-----------------+------------------+-------+--------+-------------+--------------------------------------+
|                 | ``MSHRS``        | 15:8  | RO     | 16          | ``MSHRS_PER_BANK``                   |
+-----------------+------------------+-------+--------+-------------+--------------------------------------+
|                 | ``TARGETS``      | 23:16 | RO     | 4           | ``MSHR_TARGETS``                     |
+-----------------+------------------+-------+--------+-------------+--------------------------------------+
|                 | ``WBB``          | 31:24 | RO     | 16          | ``WBB_ENTRIES``                      |
+-----------------+------------------+-------+--------+-------------+--------------------------------------+
| ``PARAM_PORT``  | ``REQ_ENTRIES``  | 15:0  | RO     | 128         | ``REQ_ENTRIES``                      |
+-----------------+------------------+-------+--------+-------------+--------------------------------------+
|                 | ``ADDR_WIDTH``   | 23:16 | RO     | 40          | ``ADDR_WIDTH``                       |
+-----------------+------------------+-------+--------+-------------+--------------------------------------+
|                 | ``GROUPS``       | 31:24 | RO     | 4           | monitor groups                       |
+-----------------+------------------+-------+--------+-------------+--------------------------------------+
| ``PARAM_EPOCH`` | ``CYCLES``       | 31:0  | RO     | 0x0010_0000 | ``EPOCH_CYCLES``, the reset value of |
|                 |                  |       |        |             | ``EPOCH_LENGTH``                     |
+-----------------+------------------+-------+--------+-------------+--------------------------------------+

9.4 Status and Interrupt
------------------------

The status register holds the two sticky events that drive ``irq`` and the
end of the initialization that follows reset.

+----------------+----------------+------+--------+-------+-------------------------------------------------+
| Register       | Field          | Bits | Access | Reset | Description                                     |
+================+================+======+========+=======+=================================================+
| ``STATUS``     | ``MAINT_DONE`` | 0    | W1C    | 0     | set when a maintenance operation started by     |
|                |                |      |        |       | ``MAINT_CTRL`` completes                        |
+----------------+----------------+------+--------+-------+-------------------------------------------------+
|                | ``UNCORR_ERR`` | 1    | W1C    | 0     | set by an uncorrectable data error or a memory  |
|                |                |      |        |       | write error (section 9.6)                       |
+----------------+----------------+------+--------+-------+-------------------------------------------------+
|                | ``INIT_DONE``  | 8    | RO     | 0     | the tag, replacement and shadow tag arrays have |
|                |                |      |        |       | been cleared after reset and dispatch has       |
|                |                |      |        |       | started                                         |
+----------------+----------------+------+--------+-------+-------------------------------------------------+
| ``IRQ_ENABLE`` | ``MAINT_DONE`` | 0    | RW     | 0     | enables ``STATUS.MAINT_DONE`` onto ``irq``      |
+----------------+----------------+------+--------+-------+-------------------------------------------------+
|                | ``UNCORR_ERR`` | 1    | RW     | 0     | enables ``STATUS.UNCORR_ERR`` onto ``irq``      |
+----------------+----------------+------+--------+-------+-------------------------------------------------+

When an event sets a status bit in the same cycle as a write of 1 clears
it, the bit stays set.

9.5 Maintenance
---------------

A maintenance operation is described by the operand registers and started
by a write to ``MAINT_CTRL`` with ``START`` set. Its behaviour is specified
in the Highworth-L2 Specification, section 10. While
``MAINT_STATUS.BUSY`` is set, a write to any register of this section gets
PSLVERR. The operand registers are listed below.

+-------------------+----------------+-----------------+--------+-------+----------------------------------------------------+
| Register          | Field          | Bits            | Access | Reset | Description                                        |
+===================+================+=================+========+=======+====================================================+
| ``MAINT_CTRL``    | ``OP``         | 1:0             | RW     | 0     | 1 clean, 2 invalidate, 3 clean and invalidate. A   |
|                   |                |                 |        |       | write of ``START`` with ``OP`` 0 gets PSLVERR.     |
+-------------------+----------------+-----------------+--------+-------+----------------------------------------------------+
|                   | ``SCOPE``      | 5:4             | RW     | 0     | 0 one set and way, 1 address range, 2 partition.   |
|                   |                |                 |        |       | Value 3 gets PSLVERR.                              |
+-------------------+----------------+-----------------+--------+-------+----------------------------------------------------+
|                   | ``START``      | 31              | WO     | 0     | 1 starts the operation with the fields written in  |
|                   |                |                 |        |       | the same access                                    |
+-------------------+----------------+-----------------+--------+-------+----------------------------------------------------+
| ``MAINT_STATUS``  | ``BUSY``       | 0               | RO     | 0     | set from the start to the cycle                    |
|                   |                |                 |        |       | ``STATUS.MAINT_DONE`` is set                       |
+-------------------+----------------+-----------------+--------+-------+----------------------------------------------------+
|                   | ``SWEEP_BUSY`` | 1               | RO     | 0     | a sweep (Highworth-L2 Specification, section 10.4) |
|                   |                |                 |        |       | is running or waiting                              |
+-------------------+----------------+-----------------+--------+-------+----------------------------------------------------+
| ``MAINT_SET``     | ``SET``        | 15:0            | RW     | 0     | set within the bank, below ``SETS_PER_BANK``       |
+-------------------+----------------+-----------------+--------+-------+----------------------------------------------------+
|                   | ``BANK``       | 17:16           | RW     | 0     | bank, below ``NUM_BANKS``                          |
+-------------------+----------------+-----------------+--------+-------+----------------------------------------------------+
| ``MAINT_WAY``     | ``WAY``        | 3:0             | RW     | 0     | way, below ``NUM_WAYS``                            |
+-------------------+----------------+-----------------+--------+-------+----------------------------------------------------+
| ``MAINT_BASE_L``  | ``ADDR``       | 31:6            | RW     | 0     | address bits 31:6 of the first line of the range   |
+-------------------+----------------+-----------------+--------+-------+----------------------------------------------------+
| ``MAINT_BASE_H``  | ``ADDR``       | ADDR_WIDTH-33:0 | RW     | 0     | address bits ``ADDR_WIDTH``-1:32 of the first line |
+-------------------+----------------+-----------------+--------+-------+----------------------------------------------------+
| ``MAINT_LIMIT_L`` | ``ADDR``       | 31:6            | RW     | 0     | address bits 31:6 of the last line of the range    |
+-------------------+----------------+-----------------+--------+-------+----------------------------------------------------+
| ``MAINT_LIMIT_H`` | ``ADDR``       | ADDR_WIDTH-33:0 | RW     | 0     | address bits ``ADDR_WIDTH``-1:32 of the last line  |
+-------------------+----------------+-----------------+--------+-------+----------------------------------------------------+
| ``MAINT_PART``    | ``PART``       | 5:0             | RW     | 0     | partition, below ``NUM_PARTITIONS``                |
+-------------------+----------------+-----------------+--------+-------+----------------------------------------------------+

The set and way scope applies to whatever line the given way holds when the
walk reaches it. The address range scope applies to every line whose line
address lies between those of ``MAINT_BASE`` and ``MAINT_LIMIT``, both
included, and a base above the limit selects no line. The partition scope
applies to every line whose owner is ``MAINT_PART``. An operation that
selects no line still completes and sets ``STATUS.MAINT_DONE``.

A start while a sweep is running or waiting is accepted. ``BUSY`` is set at
once and the operation runs when the sweep pass ends. ``SWEEP_BUSY`` is set
two cycles after the switch of a commit that asks for a pass, and it stays
set until the last pass has completed.

9.6 Error Logs
--------------

Each log below holds the most recent event of its kind. When several banks
report an event in one cycle, the log takes the lowest-numbered bank and the
count is raised by the number of events.

+---------------------+-----------+-----------------+--------+-------+----------------------------------------------------+
| Register            | Field     | Bits            | Access | Reset | Description                                        |
+=====================+===========+=================+========+=======+====================================================+
| ``ECC_ERR_ADDR_L``  | ``ADDR``  | 31:6            | RO     | 0     | address bits 31:6 of the line with an              |
|                     |           |                 |        |       | uncorrectable data error                           |
+---------------------+-----------+-----------------+--------+-------+----------------------------------------------------+
| ``ECC_ERR_ADDR_H``  | ``ADDR``  | ADDR_WIDTH-33:0 | RO     | 0     | address bits ``ADDR_WIDTH``-1:32 of that line      |
+---------------------+-----------+-----------------+--------+-------+----------------------------------------------------+
| ``ECC_ERR_LOC``     | ``SET``   | 15:0            | RO     | 0     | set within the bank                                |
+---------------------+-----------+-----------------+--------+-------+----------------------------------------------------+
|                     | ``BANK``  | 17:16           | RO     | 0     | bank                                               |
+---------------------+-----------+-----------------+--------+-------+----------------------------------------------------+
|                     | ``WAY``   | 27:24           | RO     | 0     | way                                                |
+---------------------+-----------+-----------------+--------+-------+----------------------------------------------------+
| ``ECC_ERR_COUNT``   | ``COUNT`` | 31:0            | RO     | 0     | line reads from the data array that found at least |
|                     |           |                 |        |       | one uncorrectable word                             |
+---------------------+-----------+-----------------+--------+-------+----------------------------------------------------+
| ``ECC_CORR_COUNT``  | ``COUNT`` | 31:0            | RO     | 0     | line reads from the data array that corrected at   |
|                     |           |                 |        |       | least one word and found no uncorrectable word     |
+---------------------+-----------+-----------------+--------+-------+----------------------------------------------------+
| ``MEM_WERR_ADDR_L`` | ``ADDR``  | 31:6            | RO     | 0     | address bits 31:6 of the line of a write that got  |
|                     |           |                 |        |       | BRESP other than OKAY                              |
+---------------------+-----------+-----------------+--------+-------+----------------------------------------------------+
| ``MEM_WERR_ADDR_H`` | ``ADDR``  | ADDR_WIDTH-33:0 | RO     | 0     | address bits ``ADDR_WIDTH``-1:32 of that line      |
+---------------------+-----------+-----------------+--------+-------+----------------------------------------------------+
| ``MEM_WERR_RESP``   | ``RESP``  | 1:0             | RO     | 0     | BRESP of that write                                |
+---------------------+-----------+-----------------+--------+-------+----------------------------------------------------+
| ``MEM_WERR_COUNT``  | ``COUNT`` | 31:0            | RO     | 0     | memory write responses other than OKAY             |
+---------------------+-----------+-----------------+--------+-------+----------------------------------------------------+

Every event counted by ``ECC_ERR_COUNT`` or ``MEM_WERR_COUNT`` also sets
``STATUS.UNCORR_ERR``. The data-array reads that are checked are listed in
the Highworth-L2 Specification, section 4.4.

9.7 Request Reserve, Regulator and Epoch
----------------------------------------

The registers below hold global settings of ingress, the memory port and
the epoch timer.

+------------------+-------------+------+--------+------------------+-----------------------------------------------------+
| Register         | Field       | Bits | Access | Reset            | Description                                         |
+==================+=============+======+========+==================+=====================================================+
| ``REQ_RESERVE``  | ``ENTRIES`` | 7:0  | RW     | 8                | request table entries kept free for latency-class   |
|                  |             |      |        |                  | partitions, 0 to ``REQ_ENTRIES`` - 3. The reset     |
|                  |             |      |        |                  | value is min(8, ``REQ_ENTRIES`` / 4), 8 in the      |
|                  |             |      |        |                  | default build.                                      |
+------------------+-------------+------+--------+------------------+-----------------------------------------------------+
| ``REG_BURST``    | ``LINES``   | 7:0  | RW     | 8                | depth of every token bucket in 64-byte lines, 1 to  |
|                  |             |      |        |                  | 255. A depth below 4 acts as 4.                     |
+------------------+-------------+------+--------+------------------+-----------------------------------------------------+
| ``EPOCH_LENGTH`` | ``CYCLES``  | 31:0 | RW     | ``EPOCH_CYCLES`` | epoch length in cycles, 256 or more. A write        |
|                  |             |      |        |                  | restarts the epoch timer, and the epoch's last      |
|                  |             |      |        |                  | cycle is then the ``CYCLES``-th cycle after the one |
|                  |             |      |        |                  | in which the write's access phase completes.        |
+------------------+-------------+------+--------+------------------+-----------------------------------------------------+
| ``EPOCH_COUNT``  | ``COUNT``   | 31:0 | RO     | 0                | epochs ended since reset, wrapping                  |
+------------------+-------------+------+--------+------------------+-----------------------------------------------------+

The last cycle of the first epoch is the ``EPOCH_LENGTH``-th cycle with
``rst_n`` high, and ``EPOCH_COUNT`` counts each epoch from the second cycle
after its last cycle. A lower
``REG_BURST`` clips every bucket to the new depth within two cycles.

9.8 Allocator and Mask Commit
-----------------------------

The allocator runs at each epoch end while ``ALLOC_CTRL.ENABLE`` is set,
following the Highworth-L2 Specification, sections 9.3 to 9.5. ``ENABLE``
and ``MODE`` are sampled at the epoch end, so a write during a run applies
from the next epoch. The control, status and commit registers are listed
below.

+---------------------+------------------+--------------+--------+-------+------------------------------------------------------+
| Register            | Field            | Bits         | Access | Reset | Description                                          |
+=====================+==================+==============+========+=======+======================================================+
| ``ALLOC_CTRL``      | ``ENABLE``       | 0            | RW     | 0     | run the allocator at every epoch end                 |
+---------------------+------------------+--------------+--------+-------+------------------------------------------------------+
|                     | ``MODE``         | 1            | RW     | 0     | 0 software (the result waits for ``ALLOC_APPLY``), 1 |
|                     |                  |              |        |       | automatic (the result is applied when the run ends)  |
+---------------------+------------------+--------------+--------+-------+------------------------------------------------------+
| ``ALLOC_STATUS``    | ``RESULT_READY`` | 0            | RO     | 0     | a result is held in ``ALLOC_RESULT`` and has not     |
|                     |                  |              |        |       | been applied                                         |
+---------------------+------------------+--------------+--------+-------+------------------------------------------------------+
|                     | ``INFEASIBLE``   | 1            | RO     | 0     | the last run found more active partitions, or a      |
|                     |                  |              |        |       | larger sum of floors, than ``NUM_WAYS`` and produced |
|                     |                  |              |        |       | no result                                            |
+---------------------+------------------+--------------+--------+-------+------------------------------------------------------+
|                     | ``RUNNING``      | 2            | RO     | 0     | a run is in progress                                 |
+---------------------+------------------+--------------+--------+-------+------------------------------------------------------+
| ``ALLOC_APPLY``     | ``APPLY``        | 0            | WO     | 0     | 1 copies every ``ALLOC_RESULT`` row into             |
|                     |                  |              |        |       | ``PART_SHADOW`` and commits. PSLVERR when            |
|                     |                  |              |        |       | ``RESULT_READY`` is 0 or ``MASK_COMMIT.PENDING`` is  |
|                     |                  |              |        |       | 1. A write with ``APPLY`` 0 changes nothing and gets |
|                     |                  |              |        |       | OKAY.                                                |
+---------------------+------------------+--------------+--------+-------+------------------------------------------------------+
| ``MASK_COMMIT``     | ``COMMIT``       | 0            | WO     | 0     | 1 commits the shadow masks. PSLVERR when ``PENDING`` |
|                     |                  |              |        |       | is 1.                                                |
+---------------------+------------------+--------------+--------+-------+------------------------------------------------------+
|                     | ``PENDING``      | 1            | RO     | 0     | a commit waits for the bank inputs to drain          |
+---------------------+------------------+--------------+--------+-------+------------------------------------------------------+
| ``ALLOC_RESULT(p)`` | ``MASK``         | NUM_WAYS-1:0 | RO     | 0     | mask computed for partition p by the last feasible   |
|                     |                  |              |        |       | run                                                  |
+---------------------+------------------+--------------+--------+-------+------------------------------------------------------+

A run clears ``RESULT_READY`` and ``INFEASIBLE`` when it starts and sets
exactly one of them when it ends, except in automatic mode, where a
feasible result is applied at once and ``RESULT_READY`` stays clear. An
infeasible run leaves ``ALLOC_RESULT`` unchanged. ``RESULT_READY`` is
cleared by ``ALLOC_APPLY``. An automatic apply that finds
``MASK_COMMIT.PENDING`` set waits until that commit has switched.

A commit copies every ``PART_SHADOW`` row into ``PART_MASK`` in one cycle,
after the bank inputs have drained as described in the Highworth-L2
Specification, section 6.5. ``PENDING`` is set from the commit write (or
the apply) to the cycle after the switch, and a write to any
``PART_SHADOW`` row while it is set gets PSLVERR. A commit that removes
ways from a partition with ``PART_CTRL.STRICT`` set starts a sweep.

9.9 Partition Configuration Table
---------------------------------

Partition p has one row of eight words at 0x1000 + 0x20p. The word at
offset 0x1C of each row is unmapped. The fields of a row are listed below.

+-----------------------+-------------+--------------+--------+--------------------+------------------------------------------------+
| Register              | Field       | Bits         | Access | Reset              | Description                                    |
+=======================+=============+==============+========+====================+================================================+
| ``PART_MASK(p)``      | ``MASK``    | NUM_WAYS-1:0 | RO     | all ways           | live way mask. Bit w enables way w for fills   |
|                       |             |              |        | (0xFFFF)           | of partition p.                                |
+-----------------------+-------------+--------------+--------+--------------------+------------------------------------------------+
| ``PART_SHADOW(p)``    | ``MASK``    | NUM_WAYS-1:0 | RW     | all ways           | shadow way mask, copied to ``PART_MASK`` by a  |
|                       |             |              |        | (0xFFFF)           | commit. An empty mask is allowed and puts the  |
|                       |             |              |        |                    | partition in bypass mode.                      |
+-----------------------+-------------+--------------+--------+--------------------+------------------------------------------------+
| ``PART_CTRL(p)``      | ``LATENCY`` | 0            | RW     | 0                  | latency class. Urgent at admission, first at   |
|                       |             |              |        |                    | the responses, may use the ``REQ_RESERVE``     |
|                       |             |              |        |                    | entries.                                       |
+-----------------------+-------------+--------------+--------+--------------------+------------------------------------------------+
|                       | ``STRICT``  | 1            | RW     | 0                  | strict isolation. Ways removed by a commit are |
|                       |             |              |        |                    | swept.                                         |
+-----------------------+-------------+--------------+--------+--------------------+------------------------------------------------+
|                       | ``WEIGHT``  | 11:8         | RW     | 1                  | weighted round-robin weight, 1 to 15           |
+-----------------------+-------------+--------------+--------+--------------------+------------------------------------------------+
| ``PART_MSHR(p)``      | ``MIN``     | 7:0          | RW     | 0                  | reserved minimum of MSHRs in each bank, 0 to   |
|                       |             |              |        |                    | ``MAX``. PSLVERR if the sum of ``MIN`` over    |
|                       |             |              |        |                    | every partition would exceed                   |
|                       |             |              |        |                    | ``MSHRS_PER_BANK``.                            |
+-----------------------+-------------+--------------+--------+--------------------+------------------------------------------------+
|                       | ``MAX``     | 15:8         | RW     | ``MSHRS_PER_BANK`` | maximum MSHRs in each bank, 1 to               |
|                       |             |              |        |                    | ``MSHRS_PER_BANK``                             |
+-----------------------+-------------+--------------+--------+--------------------+------------------------------------------------+
| ``PART_REQ_LIMIT(p)`` | ``LIMIT``   | 7:0          | RW     | ``REQ_ENTRIES``    | REQ_LIMIT, the most request table entries      |
|                       |             |              |        |                    | partition p may hold, 3 to ``REQ_ENTRIES``     |
+-----------------------+-------------+--------------+--------+--------------------+------------------------------------------------+
| ``PART_BW(p)``        | ``MIN``     | 8:0          | RW     | 0                  | minimum share of the bytes that the memory     |
|                       |             |              |        |                    | port issues, in 1/256, 0 to ``MAX``            |
+-----------------------+-------------+--------------+--------+--------------------+------------------------------------------------+
|                       | ``MAX``     | 24:16        | RW     | 256                | maximum share of the port's 32 bytes per       |
|                       |             |              |        |                    | cycle, in 1/256, 1 to 256                      |
+-----------------------+-------------+--------------+--------+--------------------+------------------------------------------------+
| ``PART_ALLOC(p)``     | ``FLOOR``   | 4:0          | RW     | 0                  | fewest ways the allocator gives, 0 to          |
|                       |             |              |        |                    | ``CEILING``                                    |
+-----------------------+-------------+--------------+--------+--------------------+------------------------------------------------+
|                       | ``CEILING`` | 12:8         | RW     | ``NUM_WAYS``       | most ways the allocator gives, 1 to            |
|                       |             |              |        |                    | ``NUM_WAYS``                                   |
+-----------------------+-------------+--------------+--------+--------------------+------------------------------------------------+

Every field of one register is checked against the values written in the
same access, so ``MIN`` and ``MAX`` can be raised together. The sum of
``PART_BW.MIN`` over the partitions is not checked. Above 256 the minimum
shares cannot all be met, and the port is shared as the Highworth-L2
Specification, section 8.6, gives. A change of ``PART_MSHR``,
``PART_REQ_LIMIT`` or ``PART_BW`` while the partition holds resources
follows section 8.

9.10 Partition Counters
-----------------------

Partition p has one row of four counters at 0x2000 + 0x10p. They are
listed below and wrap at 2^32.

+----------------------+-----------+------+--------+-------+-------------------------------------------------------+
| Register             | Field     | Bits | Access | Reset | Description                                           |
+======================+===========+======+========+=======+=======================================================+
| ``CNT_OCCUPANCY(p)`` | ``COUNT`` | 31:0 | RO     | 0     | lines in clean or dirty state whose owner is p, over  |
|                      |           |      |        |       | every bank, exact one cycle after each tag write      |
+----------------------+-----------+------+--------+-------+-------------------------------------------------------+
| ``CNT_ACCESSES(p)``  | ``COUNT`` | 31:0 | RO     | 0     | lookups of p that took effect (counted as hit or      |
|                      |           |      |        |       | miss). Retried lookups and requests answered with a   |
|                      |           |      |        |       | protocol error are not counted.                       |
+----------------------+-----------+------+--------+-------+-------------------------------------------------------+
| ``CNT_MISSES(p)``    | ``COUNT`` | 31:0 | RO     | 0     | lookups of p counted as misses                        |
+----------------------+-----------+------+--------+-------+-------------------------------------------------------+
| ``CNT_MEM_BYTES(p)`` | ``COUNT`` | 31:0 | RO     | 0     | bytes charged to p by the regulator, 64 per line read |
|                      |           |      |        |       | or written                                            |
+----------------------+-----------+------+--------+-------+-------------------------------------------------------+

The counted outcome of a lookup is defined in the Highworth-L2
Specification, section 5.4.

9.11 Monitor Groups
-------------------

Monitor group g has one row at 0x3000 + 0x100g. Group g observes an
accepted request when ``ENABLE`` is set, AxUSER[7:6] equals g and
AxUSER[5:0] equals ``PART``. The registers of a row are listed below.

+--------------------------+------------+------+--------+-------+------------------------------------------------+
| Register                 | Field      | Bits | Access | Reset | Description                                    |
+==========================+============+======+========+=======+================================================+
| ``MON_CTRL(g)``          | ``ENABLE`` | 0    | RW     | 0     | the group observes requests                    |
+--------------------------+------------+------+--------+-------+------------------------------------------------+
|                          | ``PART``   | 13:8 | RW     | 0     | bound partition, below ``NUM_PARTITIONS``      |
+--------------------------+------------+------+--------+-------+------------------------------------------------+
| ``MON_ACCESSES(g)``      | ``COUNT``  | 31:0 | RO     | 0     | sampled accesses in the current epoch          |
+--------------------------+------------+------+--------+-------+------------------------------------------------+
| ``MON_ACCESSES_SNAP(g)`` | ``COUNT``  | 31:0 | RO     | 0     | ``MON_ACCESSES`` at the last epoch end         |
+--------------------------+------------+------+--------+-------+------------------------------------------------+
| ``MON_HITS(g,k)``        | ``COUNT``  | 31:0 | RO     | 0     | sampled accesses that hit at LRU position k (0 |
|                          |            |      |        |       | most recent) in the current epoch, k below     |
|                          |            |      |        |       | ``NUM_WAYS``                                   |
+--------------------------+------------+------+--------+-------+------------------------------------------------+
| ``MON_HITS_SNAP(g,k)``   | ``COUNT``  | 31:0 | RO     | 0     | ``MON_HITS(g,k)`` at the last epoch end        |
+--------------------------+------------+------+--------+-------+------------------------------------------------+

At every epoch end each group's live counters are copied to its snapshot
registers and cleared in one cycle, whether the group is enabled or not. A
write to ``MON_CTRL`` that changes ``ENABLE`` or ``PART`` clears the live
counters of that group and keeps its shadow tags. A write that changes
nothing clears nothing. A partition bound to more than one enabled group is
sized by the allocator from the lowest-numbered of them.
