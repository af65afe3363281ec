==========================================
dsk_axi memory master
==========================================

1 Design
========

dsk_axi is the only AXI4 master of the block. It serves four read
streams (descriptor, coordinate, row, merge read) and two write streams
(merge write, status write). The read side takes every burst's ID from a
pool of N_IDS identifiers and routes read data back by ID. The write side
buffers the data of each request before it issues the address. Every
AXI output but RREADY and BREADY comes from a register. RREADY and
BREADY follow ``i_rst_n``, so they are high from the first cycle after
reset.

The unit can issue one AR and one AW per cycle, route one read beat per
cycle and send one write beat per cycle. The testbench measured 200 ARs
and 200 read beats in 200 cycles for single-beat row requests, and 397
write beats in 400 cycles for back-to-back 16-beat merge writes, with
every channel ready (section 7).

The unit is split into a read side (``dsk_axi_rd``), a write side
(``dsk_axi_wr``) with its data buffers (``dsk_axi_wbuf``), and the top,
which merges the error reports and forms ``o_idle``.

2 Parameters
============

The table lists the parameters and the per-stream ID budget derived from
them. S is N_IDS - ROW_MIN_IDS, the IDs outside the row reserve.

.. list-table::
   :header-rows: 1

   * - Name
     - Default
     - Meaning
   * - N_IDS
     - 64
     - read IDs, a power of two from 4 to 64
   * - ROW_MIN_IDS
     - 32
     - IDs that only the row stream can take
   * - MERGE_DATA_LINES
     - 128
     - merge write buffer, two full bursts
   * - MERGE_OUT_BURSTS
     - 32
     - merge write requests issued and awaiting their response

3 Read path
===========

3.1 Requests and split
----------------------

Each read stream has a two-entry skid buffer and a current-request
register. A request that crosses a 4 KiB page is split into two bursts
when it enters the register: the first ends at the page boundary and the
second starts there. The split is worked out once, so the issue stage
only selects between the two parts. The second part of a split request
issues after the first, and each part takes its own ID.

3.2 Priority and ID budget
--------------------------

Streams are served by fixed priority, the descriptor stream first, then
coordinate, row and merge read. A stream may take an ID only when its
count of outstanding IDs is below its quota and when the free IDs exceed
the sum of what the other streams still lack of their reserves. Every
stream can therefore always reach its reserve, whatever the others do,
and the row stream always keeps ROW_MIN_IDS IDs available to it. The
table gives the budget at the default sizes.

.. list-table::
   :header-rows: 1

   * - Stream
     - Reserve
     - Quota (64 IDs, ROW_MIN_IDS = 32)
   * - 0 descriptor
     - 1
     - 2
   * - 1 coordinate
     - S / 4 = 8
     - S - 1 - S / 4 = 23
   * - 2 row
     - ROW_MIN_IDS = 32
     - N_IDS - 1 - S / 2 = 47
   * - 3 merge read
     - S / 4 = 8
     - S - 1 - S / 4 = 23

The budget test is registered so that its adders stay off the grant
path. A stream is eligible when it had room for two more IDs in the
previous cycle, or room for one and no ID was granted then. This admits
exactly the grants that the budget allows at the time of the grant, and
it can hold a stream off for one cycle when it is one ID from a limit.
Each quota is what the other streams' reserves leave (two for the
descriptor stream), so the quota check mostly makes the limit visible.
A build with fewer than ROW_MIN_IDS + 4 IDs, such as the formal size,
keeps one ID for each other stream and cuts the row reserve to
N_IDS - 3, with a warning at elaboration. A grant takes the lowest free
ID of ``dsk_freelist`` and writes the ID table and the AR skid buffer in
the same cycle. Under ``i_stop`` no stream is eligible.

3.3 ID table
------------

The per-ID table is held in flops and written at issue. The table lists
its fields. The burst address is kept in a ``dsk_ram_1r1w`` wrapper and
read only for an error report.

.. list-table::
   :header-rows: 1

   * - Field
     - Bits
     - Use
   * - stream
     - 2
     - client that receives the beats
   * - tag
     - 8
     - client tag
   * - offset
     - 6
     - beat index of the burst's first beat within the request
   * - count
     - 6
     - beats received so far
   * - open
     - 1
     - the other part of a split request has not completed
   * - linked, partner
     - 1 + 6
     - ID of the other part, valid once both parts are issued
   * - address
     - 64
     - burst address, for the error report

The ``open`` flag of a first part is set at issue. When the second part
issues, it copies whether the first part is still open, and the two IDs
are linked. When either part completes while the other is open, its
last beat is delivered without ``last`` and the partner's flag clears,
so ``last`` marks the final beat delivered for the request whichever
part ends last. A first part that completes before the second part
issues clears a flag in the stream's current-request register instead.

3.4 Responses
-------------

R beats are registered on entry. In the next cycle the table is read by
ID, the beat index is the offset plus the count, the count is updated
and, on RLAST, the ID is freed and the stream's count drops. The
response leaves from a register one cycle later, so a beat reaches its
client two cycles after its R handshake. ``err`` is set on beats whose
RRESP is SLVERR or DECERR.

4 Write path
============

Each write stream has a four-entry request FIFO, a data buffer and a
FIFO of requests awaiting their response. The merge data buffer holds
MERGE_DATA_LINES lines in a ``dsk_ram_1r1w`` wrapper with a three-line
output stage, which keeps one beat per cycle despite the RAM latency.
The status buffer holds two lines. A counter per stream counts whole
bursts in the buffer, incremented by each data beat with ``last`` and
decremented when the request's final part issues.

A request issues its AW only when its whole burst is buffered. The
status stream is served before the merge stream. The AW ID is the
stream number, so responses of one stream return in issue order and are
matched to the head of that stream's response FIFO. Each AW also
enters an eight-entry order queue, from which the W side sends the bursts
in address order, one beat per cycle, with WLAST at the end of each
part. The first beat of a burst waits until its AW has been accepted on
the bus, so W never leads AW.

A split write gives two AW bursts with the same ID. The client receives
one response after the second B, with ``err`` set if either part
failed.

5 Errors
========

``o_err`` reports the first SLVERR or DECERR after reset or after the
last flush, with the stream, the write flag, the response and the
address of the burst concerned (the second part's address for the
second part of a split request). Later errors set ``err`` on their beats
or responses but are not reported again until the next flush. When a
read and a write error arrive in the same cycle, the read is reported.

6 Stop, idle and flush
======================

Under ``i_stop`` no new AR or AW is issued. Bursts already in the AR or
AW registers still leave, and write bursts whose AW was issued are
finished. The second part of a split write is issued even under stop, so
that its request still receives its single response. Client requests
that reach the intake under stop are taken and dropped, because only the
flush that follows can remove them, and the current request of each
stream stays in place. Buffered write data whose AW was not issued stays
in its buffer.

``o_idle`` is registered. It is high when no read ID is taken, no write
burst awaits its response or data, and no split write awaits its second
part, and, while ``i_stop`` is low, when no request or write data is
buffered either. ``i_flush`` must only be given while ``o_idle`` is
high under stop. It clears the intake buffers, the current requests, the
write request FIFOs, the write data buffers and the error report flag.

7 Verification
==============

``make test-axi`` runs ``tb_axi``, which connects the unit to an AXI
memory model of its own. The memory returns read bursts after a random
latency, interleaves beats of different IDs at random, keeps B
responses of one ID in order, and applies random backpressure on every
channel. Each client uses its own address region, so the bus monitor
can tell streams apart and count their outstanding bursts. Expected
read data comes from the memory model, and written lines are compared
with a model of the byte strobes. The table lists the check groups and
the result of the last run (all passed, 685,698 checks).

.. list-table::
   :header-rows: 1

   * - Group
     - Checks
   * - reset
     - outputs quiet in reset, idle with RREADY and BREADY high after it
   * - random traffic
     - every beat to the right client with tag, beat index, data and
       ``last``; one response per write with data and strobes in memory
   * - backpressure
     - the same with 60% ready on every channel and latency up to 120
   * - 4 KiB split
     - one AR or AW per request plus one per page crossing, no burst
       crosses a page, data lands at the right lines
   * - ID quotas and row reserve
     - with read data held back, no stream above its quota, the row
       stream at ROW_MIN_IDS or more, every stream at its reserve and all
       64 IDs in use
   * - ID reuse
     - no AR with an ID still outstanding, IDs reused many times
   * - error responses
     - ``err`` on exactly the beats with an error response, one ``o_err``
       per flush, stream and burst address for row reads and merge
       writes
   * - o_idle
     - low with a read outstanding, high after it completes
   * - stop
     - at most the registered ARs and AWs leave after stop, every burst
       completes before idle, nothing issues while stopped, traffic
       resumes after the flush
   * - throughput
     - at least 190 ARs and 190 read beats in 200 cycles, at least 380
       write beats in 400 cycles
   * - reset in mid-traffic
     - quiet in the first cycle after reset, traffic runs afterwards

The AXI monitors also check that AR, AW and W hold their payload while
stalled, that every burst stays inside a 4 KiB page, that WLAST falls on
the last beat and that a started write burst has no gaps.

A timing estimate was made outside the project flow: Yosys and ABC on
the ASAP7 RVT slow-corner libraries, then OpenROAD buffering and setup
repair with wire-load parasitics, no placement and an ideal clock. At
3.0 ns the worst path of the read side arrived at 1.26 ns and that of
the whole unit at 1.83 ns, with the data buffers synthesized as flops.
``make synth`` and ``make pnr`` were not run.

8 Storage
=========

The merge data buffer (128 x 577 bits) is the only array of the unit in
RAM macros. Seven arrays and register groups of more than 1,024 bits are
kept in flops, and the table lists them. The parameters of dsk_axi do
not change with the configuration, so the product (8 clusters, 2,048
nonzeros) and the layout configuration (2 clusters, 512 nonzeros) have
the same sizes.

.. list-table::
   :header-rows: 1

   * - Array
     - Module
     - Bits, product
     - Bits, layout
     - Reason for flops
   * - burst address table (``u_addr``), 64 x 64
     - ``dsk_axi_rd``
     - 4,096
     - 4,096
     - ``dsk_ram_1r1w`` keeps arrays of up to 4,096 bits in flops, and
       this one has exactly 4,096.
   * - ID table (``tab_*``), 64 x 30
     - ``dsk_axi_rd``
     - 1,920
     - 1,920
     - In one cycle the count of the responding ID is read, incremented
       and written, the issuing ID is written, and the partner fields of
       both are written at two more IDs. Reset clears the count, open and
       linked fields of every ID at once.
   * - merge data output stage (``u_dat.u_out``), 4 x 577
     - ``dsk_axi_wbuf``
     - 2,308
     - 2,308
     - A ``dsk_fifo`` behind the RAM, whose head is the next W beat. It
       holds the lines read ahead of the RAM latency, at most three of
       its four entries.
   * - status data buffer (``u_dat.u_ram``), 2 x 577
     - ``dsk_axi_wbuf``
     - 1,154
     - 1,154
     - Below the 4,096-bit threshold of ``dsk_ram_1r1w``.
   * - status data output stage (``u_dat.u_out``), 4 x 577
     - ``dsk_axi_wbuf``
     - 2,308
     - 2,308
     - As the merge data output stage.
   * - merge response queue (``u_out``), 32 x 73
     - ``dsk_axi_wr``
     - 2,336
     - 2,336
     - A ``dsk_fifo`` below the threshold, whose head is read in the
       cycle after each B handshake of the merge stream.
   * - W skid buffer (``u_w``), 2 x 577
     - ``dsk_axi_wr``
     - 1,154
     - 1,154
     - WDATA comes from its output register, and the second entry takes
       the beat sent in a cycle where WREADY is low.

In the netlist that ``make pnr-dsk_axi_rd`` synthesizes, the burst
address table is 4,096 flops and the ID table 1,920. No netlist of the
write side was read, so the sizes of the other five rows are those of
the RTL.

9 Limitations
=============

* The common ``dsk_skid`` and ``dsk_fifo`` hold assertions are disabled
  only in the flush cycle itself, so they fire when a client drops its
  valid in the cycle after a flush. The intake drains under stop to
  avoid that case. A client that is flushed while a full write data
  buffer holds it off is covered only by the buffer's own assertion.
* The write side uses fixed AW IDs per stream, so a memory system that
  serializes equal IDs orders all merge writes.
* The status stream assumes single-beat requests, which an assertion
  checks.
