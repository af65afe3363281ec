==========================================
dsk_wb merge unit
==========================================

1 Design
========

dsk_wb merges every drained row into C in memory by read, add and
write. A row is held in one of ENTRIES entries (64). Entry e owns the
c_lines buffer lines from e x c_lines of a MERGE_LINES-line merge
buffer, so the buffer is shared by line and an entry is usable when
(e + 1) x c_lines is at most MERGE_LINES. At k = 128 all 64 entries are
usable, and at k = 512 sixteen. The buffer is split into eight
``dsk_ram_1r1w`` banks by line, line l in bank l mod 8.

The life of a row is as follows.

1. Its first line allocates the lowest free usable entry and draws a
   ticket of the row's order bucket (section 4). Its lines are written
   into the entry's buffer lines as they arrive. The C row address
   (c_base + okey x c_stride) is formed by a five-stage pipeline from
   16 x 16 digit products and kept with the entry.
2. Once its last line is in and its ticket is at the head of its
   bucket, the entry joins a start queue. The C read carries the entry
   number as its tag and c_lines - 1 as its length. Responses need no
   reserved space beyond the entry itself, because each beat lands on
   the buffer line of its own index.
3. Each response beat reads its partial line, sixteen adder lanes add
   the C words to it in three stages, and the sum is written back over
   the partial line four cycles after the beat. The beat with ``last``
   completes the row.
4. Completed rows queue for the write. The write request carries the
   row address, c_lines - 1 as its length and the row's order bucket as
   its tag. Its beats are read from the buffer in order, and the entry
   is freed when its final beat leaves the buffer.
5. The write response advances the head of the bucket named by its tag,
   which lets the next row of that bucket start.

Response beats have priority on the read port of their bank and sums on
the write port, because responses cannot be held back. The write stream
and the arriving lines wait a cycle when they meet them on a bank.
Eight banks keep such meetings rare. With four, the lost cycles of the
arriving lines lowered the measured merge rate by about a tenth, and 64
more entries did not win it back.

1.1 Structure
-------------

dsk_wb itself holds the drain input skid, the per-entry state (busy,
usable, read error and address ready), the allocation of entries, the
row fill control, the final marks and the C read and write requests.
Everything else is in submodules, each of which has its own layout
configuration. The table lists the instances.

.. list-table::
   :header-rows: 1

   * - Instance
     - Module
     - Contents
   * - ``u_addr``
     - ``dsk_wb_addr``
     - C row address pipeline, c_base + okey x c_stride in five stages
   * - ``u_table``
     - ``dsk_wb_table``
     - C row address of every entry (ENTRIES x 64 bits in flops), read
       at the start entry and at the head of the done queue
   * - ``u_order``
     - ``dsk_wb_order``
     - order buckets, tickets and the ready and wake queues (section 4)
   * - ``u_buf``
     - ``dsk_wb_buf``
     - the eight merge-buffer banks and the selection of their ports,
       the read-add pipeline registers, the queue of completed rows,
       the write beat stream and the four-beat write data queue
   * - ``g_lane[w].u_fadd``
     - ``dsk_wb_fadd``
     - adder lane w of sixteen, three stages

The adder lanes are instanced in dsk_wb between the operand and sum
ports of dsk_wb_buf, so each lane is laid out alone and dsk_wb_buf stays
small enough for one layout run. dsk_wb_buf reads the partial line in
the cycle of the response beat and registers the C data, gives both to
the lanes at stage 1 and writes their sums back at stage 4.

Two paths run from an input port to an output port of a submodule, so
each must fit the 1.2 ns that the port budgets leave of the period. In
dsk_wb_buf a response beat on the bank of the next write beat holds that
beat back, so ``o_free_valid`` follows ``i_rsp_valid``, ``i_rsp_entry``
and ``i_rsp_beat`` in the same cycle. The two read ports of dsk_wb_table
are combinational from entry to address. Registering either path would
delay the freeing of an entry or a C request by a cycle.

2 Parameters
============

The table lists the parameters and local sizes.

.. list-table::
   :header-rows: 1

   * - Name
     - Default
     - Meaning
   * - N_CLUSTERS
     - 8
     - clusters that send marks
   * - MERGE_LINES
     - 512
     - merge buffer lines of 512 bits, a power of two, at least 16
   * - ENTRIES
     - 64
     - rows held at once, a power of two
   * - ORDER_BUCKETS
     - 256
     - order buckets, a power of two, at most 256 (the write tag)
   * - MAX_ROWS
     - 2 x ENTRIES
     - rows taken and not yet answered (local)
   * - MBANKS
     - 8
     - merge buffer banks (local)

3 Ports
=======

The ports are those of the unit boundary in the microarchitecture
specification, sections 3 and 8. The table summarizes their use.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Description
   * - i_cfg
     - in
     - ``k``, ``fmt``, ``c_lines``, ``c_base`` and ``c_stride`` are used
   * - i_job_start
     - in
     - clears the final marks and the done state
   * - i_stop
     - in
     - no new C read or write request is raised while high
   * - i_flush
     - in
     - returns the unit to its state after reset
   * - i_drain_valid, o_drain_ready, i_drain
     - in/out
     - drained lines and marks from dsk_acc, through a skid buffer
   * - o_rd_req_valid, i_rd_req_ready, o_rd_req
     - out/in
     - C row reads, tag = entry
   * - i_rd_rsp_valid, i_rd_rsp
     - in
     - read data beats, any order, no ready
   * - o_wr_req_valid, i_wr_req_ready, o_wr_req
     - out/in
     - C row writes, tag = order bucket
   * - o_wr_dat_valid, i_wr_dat_ready, o_wr_dat
     - out/in
     - write beats in request order, with byte strobes
   * - i_wr_rsp_valid, i_wr_rsp
     - in
     - one write response per request, ``err`` is not used
   * - o_job_done
     - out
     - one-cycle pulse, the job's merges are all in memory
   * - o_perf_merge_write
     - out
     - one-cycle pulse per write response

Valid and ready outputs are forced low while ``i_rst_n`` is low.

4 Ordering
==========

Rows are taken in the order dsk_acc offers them, with no wait on window
marks. The merge of a row starts only after every merge of the same
output key taken before it has its write response. dsk_acc and the
schedule make the order in which the partials of one row are offered
their window order, so same-row merges reach memory in window order.

The check uses no search. The output key is folded into an order bucket
(bit i of the bucket is the XOR of key bits b with b mod log2(ORDER_BUCKETS)
= i), and each bucket has a tail and a head ticket of
log2(MAX_ROWS) + 1 bits. The rules are these.

* A row taken into bucket b draws ticket tail[b], and tail[b] advances.
* The row may start its C read when its ticket equals head[b]. Rows of
  one bucket therefore start one at a time and in the order taken.
* A write response carries bucket b in its tag and advances head[b] one
  cycle later. A row dropped after a read error advances it in the same
  way. In that cycle the waiting row with ticket head[b] + 1, if any, is
  woken by comparing every entry's bucket and ticket with the new head,
  an equality check over registers.
* A row whose ticket is already at the head when its last line arrives
  joins the ready queue. A row woken after its last line arrived joins
  the wake queue, which is served first. Both queues are FIFOs, so no
  row is passed over indefinitely.
* At most MAX_ROWS rows are taken and not yet answered, so the tickets
  of one bucket never wrap onto a live ticket.

Two keys that share a bucket are serialized although they need not be.
Such a bucket hit only delays the later row by one merge. A row waits
only for rows taken before it, which need nothing from it, so the wait
always ends. With 256 buckets and about 35 rows in flight (section 8), a
row finds another key in its bucket with probability
1 - (255/256)^34, about one in eight. This is an estimate, not a
measurement. Merges of different rows are free to overtake each other.

``o_job_done`` pulses once when every cluster has sent its final MARK
and every row taken has its write response or was dropped.

The design asserts the rule in simulation: a row never starts while
another row of its bucket has started and has no write response, its
ticket equals the head when it starts, at most one entry is woken per
cycle, and the row count stays within MAX_ROWS.

5 Arithmetic
============

For the float formats the unit adds FP32 words with round to nearest
even. Subnormal inputs and results are kept. A NaN input gives the
quiet NaN 0x7FC00000, infinity minus infinity gives that NaN, an
infinity otherwise passes through, and overflow gives an infinity. An
exact zero sum is +0 unless both inputs are -0. For INT8 jobs the words
are INT32 and wrap. Each word of a merge is rounded once.

Beat j of a write covers words 16j to 16j + 15. Every strobe is set on
beats below c_lines - 1. The final beat has strobes for words below
k - 16 x (c_lines - 1) only, so no byte past word k - 1 of the row is
written.

6 Errors, stop and flush
========================

A read beat with ``err`` marks its entry. When such a row completes, it
is dropped without a write and its entry is freed, because the job is
failing and its sum is not valid. The drop advances the head of the
row's order bucket like a write response, and it waits a cycle when a
write response arrives in the same cycle. While
``i_stop`` is high no read or write request is raised. A request already
offered stays valid until taken, read beats still in flight are added,
and a write burst whose request was issued is sent in full. ``i_flush``
clears every queue, entry and counter. The buffer contents are not
cleared.

7 Verification
==============

The testbench (``dv/unit/wb/tb_wb.sv``, ``make test-wb``) plays dsk_acc
and the memory. Its source builds each cluster's list by the schedule's
rules: per window s, the drains placed before MARK(s), then MARK(s). A
row kept on its cluster extends its partial. A moved row drains its old
partial before MARK(w - 1) on the old cluster and opens a partial with
first window w on another cluster. A row idle in windows w - 1 and w can
be evicted in window w and used again from w + 1. The source offers a
row with first window f only after every cluster has sent MARK(f - 1),
as dsk_acc does, and favours some clusters to skew their backlogs. It
counts the rows taken while an earlier partial of the same row was
still without its write response, and the groups marked below require
at least one. The memory model
accepts reads after a random or fixed latency, returns beats out of
order and interleaved across reads, applies random backpressure on
every channel and returns write responses out of order. Expected C
values come from a model in the testbench that adds FP32 values in
double precision and rounds the result to FP32 with its own rounding
routine. Each write is checked against the model's value of the row
after the merges up to its window, so same-row merges must reach memory
in window order. Each C read is checked to follow the write response of
the row's previous merge. Strobes are checked beat by beat, and the row
padding holds guard values that must survive. The table lists the check
groups with the results of the last run (seed 17).

.. list-table::
   :header-rows: 1

   * - Group
     - Stimulus
     - Result
   * - row address
     - 5,000 random keys and strides against base + key x stride
     - pass
   * - adder lane
     - special values and 20,000 random pairs against the model
       (``+lane_pairs=N`` sets the count, and one run of 1,000,000 pairs
       with seed 99 also passed)
     - pass
   * - moved rows, skewed clusters (overlap required)
     - FP32 k = 128, 120 rows, 16 windows, 60% of reused rows moved,
       200-cycle latency plus up to 50, 4 fast and 4 slow clusters
     - pass, 188 merges, 86 taken during an earlier merge of the row
   * - evicted rows recurring (overlap required)
     - as above with 90% of idle rows evicted and used again
     - pass, 130 merges, 24 overlapping
   * - one-line rows, slow write responses (overlap required)
     - FP32 and INT32 k = 16, 60 rows, 20 windows, write responses up to
       200 cycles late
     - pass, 232 and 269 merges, 123 and 155 overlapping
   * - FP32 k = 1, FP32 k = 20, INT32 k = 20, INT32 k = 1
     - guard words in the padding, latency 20 to 320 cycles
     - pass
   * - FP32 k = 512 and k = 17
     - 32-line rows and a partial last beat
     - pass
   * - read errors drop their rows
     - ``err`` on one beat of 4% of reads
     - pass
   * - throughput at k = 128
     - 200-cycle latency, no backpressure, 12 windows of up to 320 rows
       from 2,048 rows
     - pass, see section 8
   * - stop, then flush
     - stop in mid-traffic, outstanding traffic completed, flush, new job
     - pass
   * - reset in mid-traffic
     - outputs low in every reset cycle, job start and first line in the
       first cycle after reset
     - pass

The run totals 116,916 checks with no failure.

A copy of the unit in which every row starts its merge at once, without
its ticket, and with the design's assertions left out, fails the
testbench's check that a C read follows the write response of the row's
earlier merge, in the first group with overlapping partials.

8 Measured results
==================

The throughput group offers rows as fast as the drain stream allows
(one line per cycle) from eight clusters, with a 200-cycle read latency
and one read beat per cycle at most. Rows in flight are the rows whose
first line was taken and whose write response has not arrived. The table
gives the figures of the last run.

.. list-table::
   :header-rows: 1

   * - Figure
     - Required
     - Measured
   * - rows in flight, maximum
     - at least 32
     - 39
   * - rows in flight, mean
     - 
     - 34.0
   * - merges per cycle
     - at least 0.09
     - 0.110

The 0.09 merges per cycle is the rate that the design review finds
needed on the reuse-heavy tensors at k = 128. Seeds 1 to 3
(``+seed=N``) gave 0.109, 0.109 and 0.108 merges per cycle with at most
37, 41 and 38 rows in flight. The bound set by the
memory (one beat per cycle, eight beats per row) is 0.125. Rows are no
longer held for window marks, so the rows in flight are those that the
memory latency needs at this rate, well below the 64 entries.

9 Storage
=========

The merge buffer (eight banks of 64 x 512 bits) is built of RAM macros
behind ``dsk_ram_1r1w``. Five arrays and register groups of more than
1,024 bits are kept in flops, and the table lists them. N_CLUSTERS does
not change them, so the product (8 clusters, 2,048 nonzeros) and the
layout configuration (2 clusters, 512 nonzeros) have the same sizes.

.. list-table::
   :header-rows: 1

   * - Array
     - Module
     - Bits, product
     - Bits, layout
     - Reason for flops
   * - row address table (``addr_r``), ENTRIES x 64
     - ``dsk_wb_table``
     - 4,096
     - 4,096
     - Read at two entries in every cycle, the start entry for the C read
       and the head of the done queue for the write. At exactly 4,096
       bits a RAM wrapper would keep it in flops too.
   * - write data queue (``u_out``), 4 x ``dsk_wdat_t`` (577 bits)
     - ``dsk_wb_buf``
     - 2,308
     - 2,308
     - A ``dsk_fifo`` below the 4,096-bit threshold of the RAM wrappers,
       whose head drives ``o_wr_dat``.
   * - bucket heads (``head_r``), ORDER_BUCKETS x 8
     - ``dsk_wb_order``
     - 2,048
     - 2,048
     - Read at two buckets in every cycle (that of the arriving row and
       that of the retiring merge) and written at one. Reset and flush
       clear every head at once.
   * - bucket tails (``tail_r``), ORDER_BUCKETS x 8
     - ``dsk_wb_order``
     - 2,048
     - 2,048
     - Read, advanced and written at the bucket of the arriving row in
       the cycle the row is taken. Reset and flush clear every tail at
       once.
   * - input skid (``u_in``), 2 x ``dsk_drain_t`` (602 bits)
     - ``dsk_wb``
     - 1,204
     - 1,204
     - ``o_drain_ready`` comes from a register, and the second entry
       takes the line sent in the cycle the unit stops taking lines.

The netlist of ``make synth-dsk_wb SYNTH_CONFIG=layout`` holds 4,096,
2,116, 2,048, 2,048 and 1,136 flops for these rows. The write data queue
keeps one flop per word for its strobes. The input skid drops the two
window fields, which the unit does not read, and the cluster bits that
two clusters leave unused. The largest group of 1,024 bits or less is
the bucket and ticket of every entry (64 x 16 bits), which is compared
with the new head whenever a merge retires.

10 Known limitations
====================

* The merge buffer is shared in whole entries of c_lines lines, and at
  most 64 rows are held at once, so rows of one line (k at most 16) use
  64 of the 512 lines.
* A row that waits on its order bucket holds its entry. The rate at
  k = 128 was measured on the testbench's traffic only, not on the
  throughput tensors of the requirements.
* Merge order across windows rests on the order in which dsk_acc offers
  partials of one row (section 4). The unit cannot check that order
  itself, and its testbench and proof assume it.
* Rows of different keys that share an order bucket are serialized. The
  share of rows delayed this way has not been measured.
* Timing at 3.0 ns has not been signed off. ``make synth-dsk_wb``
  (product size, ASAP7 RVT slow corner, unplaced, no wires) gives a
  worst slack of +497 ps with no failing endpoint on commit 01da665. The
  ten worst paths run from the read pointer of the write-beat queue to
  ``o_wr_dat`` (9 levels), which must settle 900 ps after the edge. The
  layout flow has not been run for this unit.
