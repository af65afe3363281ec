=====================================
dsk_part partitioner
=====================================

1 Design
========

dsk_part places every output row of a closed window on one cluster with
the partition objective of the architecture. It copies each record and
its chain links from the record tap of dsk_window while the window
fills, copies the window's rows and keys when the window is taken,
places carried and resident rows on the cluster where they sit, grows
regions by breadth-first search from one seed row per empty region,
places the rows that no region reached, refines the placement by
single-vertex moves until its stop, and writes one row list and one
leaving list per cluster for dsk_sched.

One engine walks every chain, one nonzero per cycle. While a seed turn
walks its chains, the row of the next turn is read ahead when the next
turn belongs to another region, because a turn places rows only on its
own region and cannot change whether another region has a turn. In
refinement the walk of one vertex overlaps the gain and commit of the
vertex before. A row walk reads only homes and a key walk reads only
placements, so within a pass no walk depends on the move before it, and
each gain starts after the previous commit. At a pass boundary the walk
waits for the last commit of the pass. The steps below run in the order
given, and each is exact, so a model that runs the same steps in the
same order gets the same placement, except where the stop, PART_BUDGET
or YIELD cut a step short. The phases and their
lengths are listed below, with W nonzeros, R rows and K keys in the
window.

.. list-table::
   :header-rows: 1

   * - Phase
     - Work
     - Cycles
   * - load
     - copy rows (one per cycle) and keys (two per cycle), look up
       affinities, place affinity and seed rows
     - max(R, ceil(K / 2)) + 7
   * - seed
     - breadth-first growth of the regions (section 5)
     - one per chain entry walked, plus 1 per row turn (4 when no other
       region has a turn) and 1 per key expansion, cut at the stop
   * - leftover
     - place every row still unplaced (section 6)
     - U0 + 1 per row still unplaced + 4, with U0 the rows that the
       load left unplaced
   * - refine
     - row and key moves (section 7)
     - max(D(r) + 4, 7) per row and deg(c) + 4 per key evaluated, plus
       about 8 per pass, cut at the stop, at PART_BUDGET and on YIELD
   * - output
     - row lists, leaving lists and the assignment table
     - R + 6

The unit is built from the modules in the table below. dsk_part_engine
steps through the phases and, in each phase, routes the control module
of that phase to the arrays, the chain walker and the placement write.
A control module drives requests only while its own phase is active.

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - dsk_part
     - window intake, load reads through the window ports, directory
       lookups, output pass, lists and assignment table
   * - dsk_part_engine
     - phase sequence, selection of reads, walker starts and writes,
       cluster counters
   * - dsk_part_walk
     - record, row, key, home, placement and queue arrays, chain walker
   * - dsk_part_seed
     - load seed rows (section 4) and seed turns (section 5)
   * - dsk_part_left
     - list of rows left unplaced by the load, leftover pass (section 6)
   * - dsk_part_refine
     - refinement passes, histograms and key targets (section 7)
   * - dsk_part_gain
     - row move gains and best target
   * - dsk_part_argmin
     - least-loaded cluster of a mask
   * - dsk_part_bank2
     - two-bank RAM with two writes per cycle
   * - dsk_part_raddr
     - walker read address of one record or next array

2 Ports
=======

The table lists the port groups. Types are those of ``dsk_pkg``.

.. list-table::
   :header-rows: 1

   * - Group
     - Ports
     - Use
   * - window in
     - i_win_valid, o_win_ready, i_win
     - one closed window at a time, ready only while idle
   * - window reads
     - o_row_rd_*, o_key_rd_*, and their data
     - WIN_RD_LAT = 2, row info on port 0 and keys on both ports, during
       the load only
   * - record tap
     - i_tap_valid, i_tap_buf, i_tap_index, i_tap_row_id, i_tap_key_id,
       i_tap_link, i_tap_tail, i_tap_key_link, i_tap_key_tail
     - one record per cycle from dsk_window, written into the copy of
       either buffer
   * - resident directory
     - o_res_rd_en, o_res_rd_okey, i_res_rd_hit, i_res_rd_cluster
     - one lookup per non-carried row, result RES_RD_LAT = 2 cycles later
   * - window out
     - o_out_valid, i_out_ready, o_out
     - registered, holds until taken
   * - lists
     - i_list_rd_en, i_list_rd, o_list_rd_data
     - any cycle, LIST_RD_LAT = 2, ``leave`` selects the leaving list
   * - control
     - i_cfg, i_regs, i_job_start, i_stop, i_flush, i_compute_waiting
     - cfg and regs are sampled when a window is taken

``o_win_ready`` is low in reset, while ``i_stop`` or ``i_flush`` is high,
and while a window is in progress. ``i_stop`` stops new window reads,
directory lookups and seed turns. Reads already issued return, and a
chain walk in progress and the later passes run on until the flush that
follows a stop. ``i_flush`` returns the unit to idle. ``i_job_start``
forgets the row counts of the previous window, so the first window of a
job has full row room.

The record tap is taken in every cycle out of reset, also while a window
is in progress, because dsk_window fills one buffer while dsk_part
partitions the other. Every record of a window must arrive on the tap
before the window is offered on ``i_win_valid``, and the tap never writes
the buffer of the window in progress (assertion a_tap_buffer). A record
whose row or key already had a record in the window sets the next field
of that earlier record, so the copy holds both chains in index order.

3 Quantities
============

Every quantity of the algorithm is an integer. The weights are the PART
registers as written (unsigned 8.8), so every gain below is an exact
integer in units of 2^-8 of the objective. No term saturates and none is
rounded, because each width holds its extreme value. N is N_CLUSTERS, a
power of two, and NB = log2(N). The table gives the per-window constants,
computed when the window is taken.

.. list-table::
   :header-rows: 1

   * - Name
     - Value
     - Width
   * - EW
     - ALPHA + LAMBDA_CUT
     - 17 bits
   * - SHARE
     - (W + N - 1) >> NB, the work share of a seed region
     - 12 bits
   * - CAPLOAD
     - (PART_CAP x W) >> (8 + NB), the balance cap in nonzeros
     - 20 bits
   * - HUB
     - WINDOW_NNZ >> NB, the largest key degree that is expanded
     - 12 bits
   * - S
     - min(R, N), the number of seed regions
     - 4 bits
   * - ROOM_i
     - c_rows_cap - P_i, where P_i is the number of rows of the previous
       window placed on cluster i (0 for the first window of a job)
     - 10 bits
   * - T
     - 2 x max(W, E) - W - (W >> NB), where
       E = (c_lines x W) >> (NB + prod_log2)
     - 16 bits

The state of a placement is p(r), the cluster of row r or none, h(c), the
home of key c or none, and per cluster the load L_i (nonzeros of its
rows), the row count n_i and the room used U_i. A row r has degree D(r)
and a key c degree deg(c). The affinity a(r) of a carried row is the
cluster of its previous-window row, and that of a non-carried row whose
directory lookup hits is the returned cluster. Other rows have none.

Placing row r on cluster j uses one unit of room unless r is carried and
j = a(r), because a carried row kept on its cluster is already one of
the P_j rows. The placement fits when U_j + use(r, j) <= ROOM_j.

4 Load and seed rows
====================

The load reads the window's rows in row-id order, one per cycle. For
each row r, in that order:

1. A carried row is placed on a(r). It always fits, as it uses no room.
2. A non-carried row with an affinity is placed on a(r) if it fits.
3. Otherwise the row is the seed of the lowest region g < S for which
   n_g = 0, (g x R) >> NB <= r and the row fits on g, if there is one,
   and is placed on g.
4. Otherwise the row stays unplaced.

A placement by steps 1 to 3 adds D(r) to L_j, one to n_j and use(r, j)
to U_j, and appends r to the queue of cluster j. A region with an
affinity row before its seed position takes no seed row, and the seed of
region g is the first row at or after (g x R) >> NB that steps 1 and 2
did not place and that no lower region took. Carried rows are placed whatever the load,
so a cluster can start above SHARE.

5 BFS seed
==========

The regions grow in turns, one row expansion per turn, taken round-robin
over the clusters in index order from cluster 0. Cluster g has a turn
while its queue holds a row it has not expanded, L_g < SHARE and
U_g < ROOM_g. A turn of cluster g takes the next row r of its queue and
walks the chain of r. For each nonzero of r, in chain order, with key c:

* if h(c) is none and deg(c) <= HUB, then h(c) = g and the chain of c is
  walked. Each nonzero of c, in chain order, with row r', places r' on g
  when p(r') is none, L_g + D(r') <= SHARE and r' fits on g. The row is
  appended to the queue of g.
* otherwise the nonzero is passed over. A key above HUB never gets a home
  in the seed, because it spans clusters anyway.

The seed ends when no cluster has a turn or at its stop, whichever comes
first. The stop leaves room for the passes that follow, so that the
result is offered by T (section 10). With U0 the number of rows that the
load left unplaced and U the number of them still unplaced, the seed
stops in the first cycle t, counted from the cycle the window was taken,
in which

   t + U0 + U >= T - R - 16

U0 + U bounds the leftover pass and R + 16 covers the list pass and the
fixed cycles between the phases. At the stop the walk ends at once and
the placements made so far stand.

6 Leftover rows
===============

The load writes every row that it leaves unplaced to a list, in row-id
order. The leftover pass reads that list in order, passes over the rows
that a seed turn has placed since, and places every row r that is still
unplaced on the least-loaded cluster (lowest index on equal loads) of the
first non-empty set of:

1. the clusters j where r fits and L_j + D(r) <= CAPLOAD;
2. the clusters j where r fits;
3. the clusters j with n_j < c_rows_cap.

With C_LEVEL of 4 or less the second set is never empty. The window holds
at most N x c_rows_level rows and the previous window at most as many,
so the room left always covers the rows still to place. With C_LEVEL
above 4 the room rule cannot always hold, and the third set keeps every
row placed within the accumulator. The pass is never cut short, and its
cycles are reserved by the stop of the seed (section 5).

7 Refinement
============

7.1 Moves
---------

Refinement runs passes. A pass evaluates every row in row-id order and
then every key in key-id order. A move is made at once, and later
evaluations see it.

For row r on cluster i, the engine walks the chain of r and counts H_j,
the number of its nonzeros whose key has home j (keys without a home
count nowhere). For every cluster j != i where r fits and
L_j + D(r) <= CAPLOAD:

* gain_j = EW x (H_j - H_i) - 2 x LAMBDA_B x D(r) x (L_j - L_i + D(r))
* eff_j = gain_j - PART_MOVE_COST x ([j != a(r)] - [i != a(r)]) for a
  row with an affinity, and eff_j = gain_j otherwise.

The row moves to the j with the largest eff_j (lowest index on equal
values) when that eff_j is above 0. The move subtracts D(r), one and
use(r, i) from cluster i and adds them to cluster j.

For key c with home i (or none), the engine walks the chain of c and
counts G_j, the number of its nonzeros whose row is on j. With j the
cluster of the largest G_j (lowest index on equal counts), the key moves
to j when EW x (G_j - G_i) > 0, where G_i is 0 for a key without a home.
Key moves change no load.

The gain of a row move is the exact change of the objective for the
current homes, and a key move raises the internal count, so every
accepted move raises F minus PART_MOVE_COST for each row away from its
affinity, and refinement ends.

7.2 Widths
----------

The table gives the width of each signed term. H, G, D and L are 12-bit
counts.

.. list-table::
   :header-rows: 1

   * - Term
     - Width
   * - EW x (H_j - H_i)
     - 30 bits
   * - LAMBDA_B x D(r)
     - 28 bits, unsigned
   * - L_j - L_i + D(r)
     - 14 bits
   * - 2 x LAMBDA_B x D(r) x (L_j - L_i + D(r))
     - 43 bits
   * - gain_j
     - 44 bits
   * - eff_j
     - 45 bits

7.3 Stop
--------

Refinement stops at the first of:

* a whole pass without a move;
* cycle T - R - 16, counted from the cycle the window was taken, which
  leaves the list pass its cycles before T;
* PART_BUDGET cycles after refinement started (a budget of 0 makes no
  evaluation);
* a cycle in which PART_CTRL.YIELD is set and ``i_compute_waiting`` is
  high.

The last three are checked every cycle, and the vertices being walked
and decided are then left as they are. A move whose commit cycle meets a YIELD stop is still
made, because ``i_compute_waiting`` arrives late in the cycle and is kept
out of the placement writes. Such a move is the next move of the
unbudgeted sequence, so the moves made remain a prefix of it. The
reference model has no budget and stops only on the first condition.

8 Lists and row room
====================

The output pass reads the rows in row-id order and appends each row to
one list. The row list of cluster i holds first the rows kept on their
affinity (p(r) = a(r) = i, carried rows and directory hits alike), then
its other rows, each group in row-id order. ``o_out.rows[i]`` is the
list length and ``o_out.carried[i]`` the length of the first group.
dsk_sched looks every row of that group up before it takes a victim on
the cluster, so a resident row of the window is never evicted ahead of
its own use.

A row with an affinity that ends on another cluster (p(r) != a(r)) is a
move. It is appended to the leaving list of cluster a(r), in row-id
order, and ``o_out.leaving[i]`` gives that list's length. dsk_sched drains
the row's old partial on that cluster before the window's first operation
there, under the older window number, and opens a new slot on p(r). A row
whose directory lookup hit is on a leaving list even when the room rule,
not a gain, moved it.

The output pass writes p(r) into the assignment table of the window's
buffer, where the next window reads the clusters of its carried rows.
The row counts n_i become the P_i of the next window of the job.

9 Objective
===========

The objective of a placement is evaluated with each key at its best
home, the cluster holding most of its nonzeros (lowest index on equal
counts). For that placement no other choice of homes scores higher, and
dsk_sched and dsk_rowcache never see the homes. With I the internal count
under those homes, the testbench and the reference model compute the
exact integer

   256 x N x F = N x (ALPHA x I - LAMBDA_CUT x (W - I)) - LAMBDA_B x (N x sum of L_i^2 - W^2)

and compare F_hw with F_model, the model's unbudgeted result.

10 Timing
=========

The table gives the bounds that the RTL asserts, in cycles counted from
the cycle after the window was taken.

.. list-table::
   :header-rows: 1

   * - Event
     - Bound
     - Assertion
   * - end of the load
     - max(R, ceil(K / 2)) + 9
     - a_load_bound
   * - last cycle of the seed
     - max(T, end of the load) + 2
     - a_seed_deadline
   * - refinement cycles
     - none after T, apart from its first cycle
     - a_refine_deadline
   * - result offered on ``o_out``
     - end of refinement + R + 10
     - a_list_bound
   * - result offered on ``o_out``
     - max(T, end of the load + 2 x U0 + R + 16) + 4
     - a_offer_bound

The leftover pass takes at most U0 + U + 4 cycles, with U0 and U as in
section 5 at the seed's stop, and the list pass R + 6. The stops of
sections 5 and 7.3 reserve both, so a window whose load and leftover
list leave room is offered within T + 4 cycles. The testbench checks the
bound of a_offer_bound for every window, with U0 from its own load step
and 2 cycles more for its count from the cycle the window was taken.

The table gives the measured cycle counts of windows at k = 128 in FP32
(``make test-part``, group "cycle counts by window size"), with R near
W / 3, at most 256 rows and 30% carried rows. Up to W = 512 the load,
the leftover list and the list pass alone take longer than T, so the
seed stops in its first cycle and the result is offered at the bound of
a_offer_bound. The two larger windows are offered within T.

.. list-table::
   :header-rows: 1

   * - W
     - Rows
     - Keys
     - T
     - Seed cycles
     - Window taken to result
   * - 64
     - 21
     - 25
     - 56
     - 1
     - 85
   * - 128
     - 42
     - 49
     - 112
     - 1
     - 159
   * - 256
     - 85
     - 96
     - 224
     - 1
     - 321
   * - 512
     - 170
     - 187
     - 448
     - 1
     - 625
   * - 1,024
     - 256
     - 395
     - 896
     - 1
     - 895
   * - 2,048
     - 256
     - 807
     - 1,792
     - 867
     - 1,787

Three paths are cut by registers for the 3.0 ns clock, a fourth is kept
out of the placement writes, and a fifth is split by fanout. The table
lists them with their cost in cycles.

.. list-table::
   :header-rows: 1

   * - Path
     - Change
     - Cost
   * - directory answer into the load placement and the cluster counters
     - the answer, the cluster and the row's seed-position flags are
       registered before the placement decision
     - 1 cycle of load
   * - elapsed-cycle compare into every stop
     - the stop flag is computed one cycle ahead from the next count
     - none
   * - placement read into the list counters and the list writes
     - the read data is registered, then the list and assignment-table
       write addresses
     - 2 cycles of the output pass
   * - ``i_compute_waiting`` into the placement writes
     - a YIELD stop does not hold back the move of its cycle (section 7.3)
     - none
   * - walker read address into the record and next arrays (32 tiles
       each)
     - each array takes its own copy of the address select
       (dsk_part_raddr, hierarchy kept), so no net drives the tiles of
       more than one array
     - none

11 Storage
==========

The arrays are listed below. All sit behind ``dsk_ram_1r1w``. The
assignment table and the lists are placed in dsk_part, the other arrays
in dsk_part_walk. The key and home arrays have two banks by the low bit
of the index, so the load writes two entries per cycle. The record and
next arrays hold both buffers and take one tap record per cycle. The
next field of a chain's last record is left over from an older window,
so the walker ends a chain on the degree of its row or key rather than
on a flag.

.. list-table::
   :header-rows: 1

   * - Array
     - Words x bits (product)
     - Use
   * - records
     - 2 x WINDOW_NNZ x 22
     - row id and key id of both buffers
   * - row next, key next
     - 2 x (2 x WINDOW_NNZ x 11)
     - next record of the same row and of the same key
   * - row info
     - WINDOW_NNZ x 29
     - chain head, degree, carried, affinity
   * - key info
     - WINDOW_NNZ x 23, 2 banks
     - chain head, degree
   * - homes
     - WINDOW_NNZ x 4, 2 banks
     - h(c) with a valid bit
   * - placement
     - WINDOW_NNZ x 4
     - p(r) with a valid bit
   * - unplaced rows
     - WINDOW_NNZ x 11
     - rows that the load left unplaced, in row-id order (dsk_part_left)
   * - queues
     - N x 512 x 11
     - rows in placement order, per cluster
   * - assignment table
     - 2 x WINDOW_NNZ x 3
     - p(r) of both buffers, for carried rows
   * - row lists, leaving lists
     - 2 x 2 x N x 512 x 11
     - read by dsk_sched

A list holds up to min(512, WINDOW_NNZ) rows. The lists of a buffer are
written only while a window of that buffer is partitioned, after
dsk_sched has released the buffer, so list reads never meet a write to
the same buffer.

12 Verification
===============

The testbench (dv/unit/part) models the window buffer behind the read
ports and the resident directory behind its port, writes every record of
a window through the record tap before it offers the window, reads every
list back through the list port, and runs its own implementation of
sections 4 to 7. While a window is partitioned, the tap writes random
records to the other buffer, which must leave the window's result
unchanged. The tap and the handshake delays draw from seeds of their
own, so the windows of a run do not depend on the design's cycle
counts. Every window is checked for: each row on exactly one row list, kept
carried rows at the head and in row order, carried counts and list
lengths equal to ``o_out``, leaving lists equal to the rows placed away
from their affinity, no cluster above its row room, and the cycle bound
of section 10. When the stop did not cut the seed, the placement and
the move count must equal the testbench's reference. A refinement cut by
the stop, the budget or YIELD has made a prefix of the unbudgeted
move sequence, so the reference then stops after the same number of
moves. The test groups are listed below.

.. list-table::
   :header-rows: 1

   * - Group
     - Windows
   * - random windows
     - 24 windows over 4 jobs, carried and resident rows, unbudgeted
       registers at k = 512
   * - single output row
     - one row of WINDOW_NNZ nonzeros on distinct keys, on one key, then a
       carried single row
   * - every nonzero on one key
     - one key above the hub limit, 256 rows
   * - hub keys
     - three keys above WINDOW_NNZ / N_CLUSTERS among thin ones
   * - budget 0
     - no move and at most one refinement cycle
   * - YIELD in mid-refinement
     - refinement stops within two cycles of ``i_compute_waiting``, and
       does not stop without YIELD
   * - every row carried
     - four windows of the same rows
   * - carried rows that move
     - moves at PART_MOVE_COST = 0, none at 0xFFFF
   * - resident rows
     - directory hits from older windows, some evicted
   * - rows at capacity
     - N x c_rows_cap rows for caps 1 to 3, and half that with the room
       rule
   * - light rows with a few heavy ones
     - four heavy rows among 252 light rows at c_rows_cap = 64
   * - register effects
     - ALPHA, LAMBDA_CUT, LAMBDA_B, BUDGET, CAP, MOVE_COST and YIELD each
       change the placement of a window, which for the first five is
       drawn again until the reference's placement changes too
   * - cycle counts
     - W from 64 to WINDOW_NNZ at k = 128
   * - reset and flush
     - reset in mid-window, and stop with flush at a cycle swept across
       the load, the seed and refinement of a full window, then clean
       windows

The table gives the results.

.. list-table::
   :header-rows: 1

   * - Target
     - Result
   * - ``make test-part`` (8 clusters, 2,048 nonzeros)
     - 97,721 checks, no error, 91 windows equal to the reference (1 of
       them converged)
   * - ``make test-part-2cl`` (2 clusters, 512 nonzeros)
     - 24,355 checks, no error, 103 windows equal to the reference (78 of
       them converged)
   * - ``make test-part-uc3`` (reset registers, k = 128)
     - objective met in 1 of 34 throughput-tensor windows, balance met in
       31 of 34 (known issue, section 13)
   * - ``make synth-dsk_part`` (product, slow corner, 3.0 ns, before
       placement)
     - 115,984 cells, 111,479 um2, 352 macro tiles, worst setup slack
       +45 ps, no failing endpoint

The row-ownership proof of the formal proofs document (tasks part:owner
and part:cover) runs on this RTL at a window of 16 nonzeros and two
clusters. The harness fills a buffer through the record tap, one record
per cycle, and offers the window from the cycle after its last record.
The first window is offered at step 21 and its first row-list entry is
read at step 22 (part:cover), so part:owner runs at a depth of 24 to
check the lists of the first window in its last two steps. The owner
task passes at depth 24 (225 s with yices). part:cover reaches
c_out_offered and c_list_live at those steps, but the run was stopped at
step 41 after 28 minutes without reaching c_carry_checked, so the
read-back of a second window's carried row is not covered on this RTL.
The cover run predates the split of the walker's address select into
dsk_part_raddr, which changes no function.

The reference of the testbench and the reference model were written
from this document separately. They have not yet been compared with each
other window by window, because every throughput-tensor window has its
seed cut by its stop.

``make test-part-uc3`` writes the first 12 windows of each of the three
throughput tensors (20,000 nonzeros, C_LEVEL = 4) with part_windows.py,
runs them at the reset register values, and compares each placement's
objective with the reference model's unbudgeted partition of the same
window, with the same carried rows. The reuse tensor closes only 10
windows in 20,000 nonzeros, so 34 windows are compared. The table gives
the result per tensor.

.. list-table::
   :header-rows: 1

   * - Tensor
     - Windows
     - Objective met
     - Balance met
     - Busiest cluster over mean, worst
   * - flat
     - 12
     - 0
     - 12
     - 1.134
   * - full
     - 12
     - 0
     - 12
     - 1.523
   * - reuse
     - 10
     - 1
     - 7
     - 1.250

In 11 windows of the full tensor the busiest cluster is above 1.15 of
the mean, and each of them has a row above the mean, so the balance
target does not apply there.

13 Known limitations
====================

The architecture's seed budget of WINDOW_NNZ / 2 + 64 cycles is not met.
One engine walks one chain entry per cycle, and a seed walks up to
2 x W entries. Rows are loaded, placed and listed one per cycle, so the
load takes max(R, ceil(K / 2)) + 7 cycles and the list pass R + 6. Where
R is near W / 2, as in the 256-row windows of the flat and full tensors
(W of 465 to 793, T of 407 to 694), those two passes alone take longer
than T. The stop of section 5 then ends the seed in its first cycle, the
leftover pass places every row that the load did not, and the window is
offered at the bound of a_offer_bound, 807 to 1,025 cycles after it was
taken (``make test-part-uc3``). The windows of the reuse tensor, about
230 rows in 2,048 nonzeros, are offered within T, 1,367 to 1,787 cycles
after they were taken against deadlines of 1,372 to 1,792.

The use-case-3 targets are missed at the reset register values
(section 12): F_hw reaches F_model - 0.1 x abs(F_model) in 1 of 34
throughput-tensor windows, and the busiest cluster stays within 1.15 of
the mean in 31 of 34. The stop that keeps the result within the window
period leaves the seed few cycles or none, and refinement gets no cycle
in any of these windows. With the record copy and the walker prefetch
but without that stop, the best figures measured were 3 of 34 windows
for the objective and 33 of 34 for the balance, with the flat and full
windows offered 1,050 to 1,393 cycles and the reuse windows up to 2,448
cycles after they were taken. The testbench's own seed, run to its end
without a deadline, reaches 0.73 to 0.94 of the refined reference
objective in the synthetic k = 128 windows of the same run, so a seed
that finishes would not meet the target alone. Meeting it needs rows
loaded and listed several per cycle, so that the passes around the seed
shrink, a seed grown by one walker per region on replicated record
copies, and a refinement that scores several vertices at once. None of
these is built.

With C_LEVEL above 4 the row room cannot always hold, and the third
leftover set places a row on a cluster that may wait for slots.
