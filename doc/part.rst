=====================================
dsk_part partitioner
=====================================

1 Design
========

dsk_part places every output row of a closed window on one cluster and
writes one row list per cluster for dsk_sched. This version places rows
by load alone. A row carried over from the previous window stays on the
cluster of its previous-window row, and every other row goes to the
least-loaded cluster that still has accumulator room. The load of a
cluster is the number of nonzeros of the rows it holds, and its room is
cfg.c_rows_cap rows, carried rows included.

The BFS seed, the budgeted single-vertex refinement and the fixed-point
scoring of the partition objective (internal edge weight, cut weight and
load imbalance, weighted by the PART registers) are not built yet. Their
ports are in place: the key and record read ports, ``i_regs`` with the
weights, budget, cap and YIELD, and ``i_compute_waiting``. The key and
record read enables are held low, and ``i_regs``, ``i_compute_waiting``
and ``i_job_start`` are not used. PART_CAP is not applied, so balance
comes only from the least-loaded choice.

2 Ports
=======

The table lists the port groups. Types are those of ``dsk_pkg``.

.. list-table::
   :header-rows: 1

   * - Group
     - Ports
     - Use in this version
   * - window in
     - i_win_valid, o_win_ready, i_win
     - one closed window at a time, ready only while idle
   * - row info reads
     - o_row_rd_en, o_row_rd, i_row_rd_data
     - port 0 only, WIN_RD_LAT = 2
   * - key and record reads
     - o_key_rd_*, o_rec_rd_*
     - enables held low
   * - window out
     - o_out_valid, i_out_ready, o_out
     - registered, holds until taken
   * - row lists
     - i_list_rd_en, i_list_rd, o_list_rd_data
     - any cycle, LIST_RD_LAT = 2
   * - control
     - i_cfg, i_job_start, i_stop, i_flush
     - c_rows_cap is sampled when a window is taken

``o_win_ready`` is low in reset, while ``i_stop`` or ``i_flush`` is high,
and while a window is being placed. ``i_stop`` stops row reads and
placements. ``i_flush`` returns the unit to idle and drops the window in
progress and an untaken result.

3 Placement
===========

A window is placed in two passes over its rows in row-id order.

1. The carry pass reads each row's info. A carried row reads the cluster
   of ``prev_row`` from the assignment table of the other buffer and is
   placed there at once. Every other row is written to a pending list.
2. The placement pass takes the pending rows in row-id order. A row goes
   to the cluster with the smallest load among the clusters with room,
   leaving out the cluster that took the previous row of this pass. Equal
   loads go to the lower cluster index. When no other cluster has room
   the row goes to the previous row's cluster.

The left-out cluster is the price of a pipelined choice. The comparator
tree reads registered loads, and the placement in the commit register is
not in them yet, so the previous row's cluster is the only one whose load
may be stale. Because the window closes before N_CLUSTERS x c_rows_cap
rows, a row always finds a cluster with room. The rule is exact, so the
testbench recomputes every list from it.

Each placement appends the row to its cluster's list, so every list
holds its carried rows first, in row-id order, then the placed rows in
row-id order. ``o_out.rows[c]`` and ``o_out.carried[c]`` give the list
length and the number of carried rows at its head.

4 Storage
=========

The arrays are listed below. All sit behind ``dsk_ram_1r1w``.

.. list-table::
   :header-rows: 1

   * - Array
     - Words x bits (product)
     - Written
     - Read
   * - assignment table
     - 2 x WINDOW_NNZ x 3
     - every placement, at {buffer, row}
     - carry pass, at {other buffer, prev_row}
   * - pending rows
     - WINDOW_NNZ x 23
     - carry pass, rows not carried
     - placement pass
   * - row lists
     - 2 x N_CLUSTERS x 512 x 11
     - every placement, at {buffer, cluster, index}
     - list port

A cluster list holds up to min(512, WINDOW_NNZ) rows. The lists of a
buffer are written only while a window of that buffer is placed, which
happens only after dsk_sched has released the buffer, so list reads never
meet a write to the same buffer.

5 Timing
========

The carry pass issues one row read per cycle, and the placement pass
places one row per cycle. The comparator tree spans the loads of all
clusters in one stage and the load update takes the next, so the
tree and the adder are never in one cycle. A window of R rows of which P
are carried is offered on ``o_out`` about R + (R - P) + 10 cycles after it
was taken. The testbench bounds it by R + (R - P) + 16.

6 Verification
==============

The testbench (dv/unit/part) drives windows from a window-buffer model
behind the row read port and reads every list back through the list
port. It runs with 8 clusters and a 2,048-nonzero window (``make
test-part``) and with 2 clusters and a 512-nonzero window (``make
test-part-2cl``). The check groups are listed below.

.. list-table::
   :header-rows: 1

   * - Group
     - Windows
   * - random windows
     - 48 windows over 6 jobs, random caps, light and heavy rows, 40% carried
   * - single output row
     - one row of WINDOW_NNZ nonzeros, then one carried row
   * - heavy rows above the cap
     - N_CLUSTERS + 1 rows of equal weight, and 12 heavy rows among light ones
   * - rows at c_rows_cap
     - caps of 1 to 3 rows with every cluster full, and WINDOW_NNZ rows at cap 256
   * - carried rows pinned
     - seven windows in which every row is carried
   * - reset mid-window
     - reset during the carry pass, then clean windows
   * - stop and flush
     - stop and flush during a window, then clean windows

Every window is checked for: each row placed exactly once, no cluster
above c_rows_cap, carried rows on the cluster of their previous-window
row and at the head of the list, carried counts and list lengths equal to
``o_out``, every list equal to the reference placement of section 3, and
the cycle bound of section 5. The RTL asserts that no row is placed twice,
that every row is placed before the result is offered, and that no
placement exceeds the cap.
