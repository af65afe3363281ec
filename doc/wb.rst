==========================================
dsk_wb merge unit
==========================================

1 Design
========

dsk_wb merges every drained row into C in memory by read, add and
write. A row is held in one of 64 entries. Entry e owns the c_lines
buffer lines from e x c_lines of a MERGE_LINES-line merge buffer, so
the buffer is shared by line and an entry is usable when
(e + 1) x c_lines is at most MERGE_LINES. At k = 128 all 64 entries are
usable, and at k = 512 sixteen. The buffer is split into eight
``dsk_ram_1r1w`` banks by line, line l in bank l mod 8.

The life of a row is as follows.

1. Its first line allocates the lowest free usable entry, and its lines
   are written into the entry's buffer lines as they arrive. The C row
   address (c_base + okey x c_stride) is formed by a five-stage pipeline
   from 16 x 16 digit products and kept with the entry.
2. After its last line the entry joins the read queue of its window.
   The C read carries the entry number as its tag and c_lines - 1 as its
   length. Responses need no reserved space beyond the entry itself,
   because each beat lands on the buffer line of its own index.
3. Each response beat reads its partial line, sixteen adder lanes add
   the C words to it in three stages, and the sum is written back over
   the partial line four cycles after the beat. The beat with ``last``
   completes the row.
4. Completed rows queue for the write. The write request carries the
   row address, c_lines - 1 as its length and the window number modulo 4
   as its tag. Its beats are read from the buffer in order, and the entry
   is freed when its final beat leaves the buffer.
5. The write response counts the merge as done for its window.

Response beats have priority on the read port of their bank and sums on
the write port, because responses cannot be held back. The write stream
and the arriving lines wait a cycle when they meet them on a bank.
Eight banks keep such meetings rare. With four, the lost cycles of the
arriving lines lowered the measured merge rate by about a tenth, and 64
more entries did not win it back.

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
     - merge buffer lines of 512 bits, a power of two
   * - ENTRIES
     - 64
     - rows held at once (local)
   * - WIN_SLOTS
     - 4
     - windows tracked at once by outstanding counters (local)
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
     - clears the marks, the window counters and the done state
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
     - C row writes, tag = window modulo 4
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

The unit counts the marks of each cluster (modulo 2^16) and registers the
lowest count m, so every cluster has passed MARK(m - 1). A base window
b is kept such that every window below b is complete: all of its rows
have arrived and every merge of it has its write response. Counters for
windows b to b + 3 hold the number of rows accepted and not yet
responded. Window b is complete, and b advances, once m is above b and
its counter is zero. The rules are these.

* The first line of a row of window w is taken only when
  w <= m + 1, that is after every cluster has passed MARK(w - 2), and
  w <= b + 3, so that its window has a counter.
* A row of window w starts its C read only when w <= b + 1, that is when
  every merge of windows up to w - 2 has its write response. Rows of
  windows b and b + 1 wait in separate queues, the older served first,
  so a row of window b + 1 never waits behind one of window b + 2.
* ``o_job_done`` pulses once when every cluster has sent its final MARK
  and b has reached m.

A row present in two consecutive windows is carried, so two merges of
one C row are at least two windows apart, and the second starts its
read only after the first has its write response. Merges into one row
therefore reach memory in window order. Merges of different rows are
free to overtake each other. Window comparisons are taken modulo 2^16.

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
is dropped without a write, its entry is freed and its window counter is
decremented, because the job is failing and its sum is not valid. While
``i_stop`` is high no read or write request is raised. A request already
offered stays valid until taken, read beats still in flight are added,
and a write burst whose request was issued is sent in full. ``i_flush``
clears every queue, entry and counter. The buffer contents are not
cleared.

7 Verification
==============

The testbench (``dv/unit/wb/tb_wb.sv``, ``make test-wb``) plays dsk_acc
and the memory. Its source holds a list of items per cluster (rows, then
the window's mark), offers a row of window w only after every cluster
has sent MARK(w - 2), favours some clusters to skew their backlogs, and
lets rows recur two windows later on another cluster. The memory model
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
   * - FP32 k = 128, skewed clusters, recurring rows
     - 400 rows, 12 windows, 200-cycle latency plus up to 50
     - pass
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
     - pass, see section 8
   * - stop, then flush
     - stop in mid-traffic, outstanding traffic completed, flush, new job
     - pass
   * - reset in mid-traffic
     - outputs low in every reset cycle, job start and first line in the
       first cycle after reset
     - pass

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
     - 67
   * - rows in flight, mean
     - 
     - 57.4
   * - merges per cycle
     - at least 0.09
     - 0.102

The 0.09 merges per cycle is the rate that the design review finds
needed on the reuse-heavy tensors at k = 128. Seeds 1 to 3 gave 0.103,
0.103 and 0.104. The bound set by the memory (one beat per cycle, eight
beats per row) is 0.125. What holds the rate below it was not isolated,
and more entries do not raise it.

9 Known limitations
===================

* The merge buffer is shared in whole entries of c_lines lines, and at
  most 64 rows are held at once, so rows of one line (k at most 16) use
  64 of the 512 lines.
* A row that waits for window w - 2 holds its entry. The rate at
  k = 128 (0.102 to 0.104 merges per cycle against the 0.09 needed) was
  measured on the testbench's traffic only, not on the throughput tensors
  of the requirements.
* The unit takes a row of window w only after MARK(w - 2) of every
  cluster. A row offered earlier blocks the stream, so dsk_acc must offer
  rows in that order, which it does.
