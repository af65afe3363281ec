=====================================
dsk_sched scheduler
=====================================

1 Design
========

dsk_sched turns a partitioned window into operations in the queue of each
cluster. It walks the row chains of the window buffer, groups the
nonzeros of one output row into MAC operations, allocates an accumulator
slot to every row, drains the rows that leave the accumulators, and
streams the window's keys to the row cache. Each cluster has its own
walk, slot allocator, resident-row table and operation queue. The
clusters share one list port, one row-info port and one record port, and
a cluster that waits on a full queue or a slot does not hold the others.

Windows are scheduled one at a time, in order. The buffer of a window is
released when every cluster has written its last operation of the window
and every key of the window has been sent.

2 Ports
=======

The table lists the port groups. Types are those of ``dsk_pkg``.

.. list-table::
   :header-rows: 1

   * - Group
     - Ports
     - Behaviour
   * - window in
     - i_part_valid, o_part_ready, i_part
     - ready while idle and the two-window limit allows
   * - row lists
     - o_list_rd_en, o_list_rd, i_list_rd_data
     - one read per cycle, LIST_RD_LAT = 2
   * - window buffer reads
     - o_row_rd_*, o_key_rd_*, o_rec_rd_*
     - one read per port per cycle, WIN_RD_LAT = 2
   * - release
     - o_release_valid, o_release_buf
     - one-cycle pulse per window
   * - keys
     - o_key_valid, i_key_ready, o_key
     - every key of the window in key-id order
   * - queues
     - o_op_valid, i_op_ready, o_op
     - one valid/ready stream per cluster
   * - progress
     - i_wend_valid, i_slot_free_valid, i_slot_free
     - one pulse per WEND taken, one per freed slot
   * - hint and counters
     - o_compute_waiting, o_perf_stall_queue, o_perf_stall_slot
     - registered levels

``o_part_ready`` is low in reset, and from the first clock edge of reset
no read enable or valid is high. ``i_stop`` stops window acceptance, new
buffer reads and new queue writes. Reads and drains already in the
pipeline when ``i_stop`` rises finish within five cycles. ``i_flush`` empties the queues and the key
list and returns every state machine to idle.

3 Window flow
=============

A window is accepted when dsk_sched is idle and every cluster has taken
WEND of the window two before it, so at most two windows are on the
compute side. A per-cluster count of accepted windows minus WENDs taken
enforces the limit. On acceptance the key list starts (``wpar`` is bit 0
of the window number, ``last`` on the final key) and every cluster starts
its sequence.

The operations of one cluster follow the sequence given in Doeskin-SpTC
microarchitecture, section 6. The phases below produce it.

.. list-table::
   :header-rows: 1

   * - Phase
     - Work
   * - CARRY
     - for each carried row, read its list entry and row info, take the
       slot of ``prev_row`` from the row-to-slot table of the other
       buffer, and record it in this buffer's table, the resident table
       and this window's slot list
   * - DRAIN
     - walk the previous window's slot list and push DRAIN for every row
       whose latest window is not the current one
   * - MARK
     - push MARK(w - 1)
   * - MAC
     - open rows, walk their chains and push MAC operations
   * - WEND
     - push WEND(w)
   * - FLUSH, MARK_LAST
     - after the final window, push DRAIN for every row of the window,
       then MARK(w) with ``last``

A carried row has its latest window moved to the current one during
CARRY, so the drain walk skips it and the row keeps its slot. Every DRAIN
carries the slot, the output key and the latest window from the resident
table, so nothing is read from a released buffer. Rows of window w are
opened and fetched during DRAIN and MARK, but MAC operations are pushed
only after MARK.

4 Row opening
=============

Rows are opened through one pipeline shared by all clusters, one row
per cycle. Requests of clusters in their MAC phase go first in
round-robin order. Carry requests are served by fixed priority, so the
carry passes finish one cluster after another. A request reserves a free
context and, for a row that is not carried, an accumulator slot, so the
pipeline never stalls. The table gives the stages.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Action
   * - 0
     - grant, list read at {buffer, cluster, index}
   * - 2
     - row info read at the row id
   * - 4
     - row-to-slot read, at {other buffer, prev_row} for a carry pass or
       {buffer, row} for a carried row being opened
   * - 5
     - slot known, tables written, context installed

5 Walk, grouping and spacing
============================

Each cluster has eight contexts, one per open row. A context fetches the
nonzeros of its row along the row chain, one record at a time, until it
holds a group of 1, 2 or 4 nonzeros (prod_log2 = 0, 1, 2) or reaches the
end of the row. The record port takes one read per cycle, chosen in
round-robin order over clusters and over the contexts of a cluster. A
context issues its next read three cycles after the previous one.

A MAC operation carries one group: the slot, the key id and value of each
product, and a valid bit per product. Values are packed as given in
Doeskin-SpTC microarchitecture, section 6, and an unused product has its
valid bit, key id and value field at zero. Groups never mix rows, so only
the last group of a row can be partial.

Operations are pushed in strict rotation over the eight contexts. The
rotation waits at a context that has no complete group, and waits at a
free context while rows remain to be opened. It skips a free context only
once every row of the window has been opened. Two operations of one row
are therefore at least eight queue entries apart, so at least 8 cycles
(L_ADD_MAX) apart at the cluster, unless fewer than eight rows of the
cluster are still unfinished.

6 Slots and resident rows
=========================

A slot is the accumulator base line of a row, a multiple of c_lines. A
cluster hands out never-used slots first (0, c_lines, 2 x c_lines, up to
c_rows_cap of them), then slots returned on ``i_slot_free``, from a FIFO.
Both are reset at job start, so no initialisation loop is needed. A row
that is not carried takes a slot when it is opened. If none is free the
cluster waits and ``o_perf_stall_slot`` is high.

The tables are listed below.

.. list-table::
   :header-rows: 1

   * - Table
     - Words x bits (product)
     - Index
     - Content
   * - row-to-slot
     - 2 x WINDOW_NNZ x 9
     - {buffer, row id}
     - slot of the row
   * - resident rows, per cluster
     - ACC_LINES x 64
     - slot
     - output key, latest window
   * - slot lists, per cluster
     - 2 x 512 x 9
     - {window bit 0, index}
     - slots of the window's rows
   * - free slots, per cluster
     - ACC_LINES x 9
     - FIFO
     - returned slots
   * - operation queue, per cluster
     - (2 x WINDOW_NNZ / N_CLUSTERS) x 157
     - FIFO
     - ``dsk_op_t``

No table is searched. A drain walk reads one slot-list entry and one
resident entry per cycle.

7 Rates
=======

The record port sets the schedule rate at one nonzero per cycle. The
table gives the rates measured by ``make test-sched-throughput`` (8
clusters, 2,048-nonzero windows of 400 rows over 300 keys, FP32, queues
always ready).

.. list-table::
   :header-rows: 1

   * - Measurement
     - Target
     - Measured
   * - one window, first to last record read
     - 1 nonzero per cycle
     - 2,048 in 2,065 cycles (0.992)
   * - eight windows, 40% of rows carried, first offer to end of job
     - 1 nonzero per cycle
     - 16,384 in 17,138 cycles (0.956)

Both fall short. Inside a window the record port is busy in every cycle.
The last nonzeros of a window belong to few rows, and a single row chain
advances one record every three cycles. Between windows the port also
idles while the carry passes run and while the next window starts,
because windows are scheduled one at a time.

8 Verification
==============

The testbench (dv/unit/sched) models the window buffer and dsk_part at
the inputs and the clusters at the queues. Cluster models pop with random
stalls, pulse ``i_wend_valid`` when they take WEND and return each
drained slot after a random delay. Every nonzero has a per-key serial
number in its low value bits, so every product identifies one nonzero.
``make test-sched`` runs 8 clusters and a 2,048-nonzero window, ``make
test-sched-2cl`` 2 clusters and a 512-nonzero window, and ``make
test-sched-throughput`` the measurements of section 7.

The check groups are listed below.

.. list-table::
   :header-rows: 1

   * - Group
     - Checks
   * - MAC products
     - each nonzero in exactly one product, with its value and key id, on
       the cluster of its row, every nonzero of a row before its WEND
   * - grouping
     - products of one operation from one row, valid bits a prefix of the
       group size, invalid products empty, one partial group per row
   * - slots
     - slot a multiple of c_lines below the cap, one slot per row, no slot
       held by two live rows until its return
   * - carried rows
     - carried rows keep the slot of their previous-window row
   * - sequence, final flush
     - DRAIN for exactly the rows not carried, then MARK(w - 1), MACs,
       WEND(w), and after the final window DRAINs and MARK with ``last``
   * - drain key
     - output key and latest window of every DRAIN
   * - spacing
     - two operations of one row closer than 8 entries only when fewer
       than 8 rows of the cluster had operations still to come
   * - two-window limit
     - window w + 2 accepted only after every cluster took WEND(w), and a
       slow-cluster job in which the limit holds a window back
   * - key list, buffer release
     - keys in order with degree and parity, released buffers never read,
       releases in window order after the window's keys
   * - reset, stop and flush
     - no ready or read during reset or stop, clean jobs afterwards

The jobs cover FP32, BF16 and INT8 grouping, caps of 16 to 512 rows with
slow slot return, a window with one output row, a window with one key,
all rows on one cluster, and a single-window job.
