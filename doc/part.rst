=====================================
dsk_part partitioner
=====================================

1 Design
========

dsk_part places every output row of a closed window on one of the
N = N_CLUSTERS clusters with the partition objective of the architecture.
It works in N parallel lanes. While a window fills, the unit keeps its own
copy of the window from the record tap of dsk_window. When the window is
taken, a build engine turns the copy into row runs (the keys of each row,
contiguous) and key runs (the rows of each key, contiguous), and every
pass over edges then reads N consecutive run entries per cycle. Every
pass over rows or keys handles N consecutive rows or keys per cycle.

The build engine works apart from the lanes. A closed window is taken
as soon as the engine is free, also while the lanes still hold the
window before it, and its prefix sums and scatter run into the run
buffer of its own window buffer. The lanes take the window when the
older window's result has been taken on ``o_out``. Only the row load,
the clearing of the home table, the seed and the refinement wait for
the lanes.

The phases of a window run in the order below. W is the window's nonzero
count, R its rows, K its keys, and G = ceil(W / N) the number of edge
groups. The build and scatter rows give the work of the build engine.
The phases build and scatter of ``o_phase`` and of the status count
only the cycles in which the lanes hold the window and wait for that
work, so a window built while another refined shows at most the row
load and the home clear there.

.. list-table::
   :header-rows: 1

   * - Phase
     - Work
     - Cycles (no stop)
   * - build
     - prefix sums of row and key degrees into the start tables
       (section 3.2)
     - one word of N rows and one word of N keys per cycle, together
       ceil(max(R, K) / N) + 2
   * - scatter
     - records into row runs and key runs (section 3.3), and on the
       lanes, alongside, the row load (section 5) with its carried-row
       lookups and top rows, and the clearing of the home table
     - scatter: one record word per cycle while the bank queues accept
       it, plus the cycles that the queues take to drain; row load: one
       word of N rows per cycle plus 4 while every assignment bank keeps
       up with the carried rows that it serves; home clear: one word of N
       keys per cycle
   * - seed
     - seed rows (section 6.1), then levels of one key pass and one row
       pass in seed mode (section 6.2)
     - 5 per seed row placed or moved, 3 per other seed row and 1 per
       empty entry of the top rows, then PASS per pass
   * - leftover
     - every row still unplaced (section 7)
     - 3 per word of N rows, plus two per extra matching step and 1
   * - refine
     - rounds of one key pass and one row pass (section 8)
     - PASS per pass
   * - output
     - row lists, leaving lists, assignment table (section 10)
     - two sweeps over the words of N rows, each word taking 1 cycle
       plus as many as the largest number of its rows bound for one list,
       plus 2

A pass over edges takes PASS = G + 10 cycles, or G + 11 when the last
word of its vertices is partly filled. Placements do not depend
on bank conflicts or on any other cycle count. They depend only on the
window, the registers, the room of section 4 and the number of seed
levels and refinement passes run, which the status output reports
(section 11). A model that follows sections 5 to 8 and runs the same
number of levels and passes reproduces the placement bit for bit.

The unit is built from the modules in the table below.

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - dsk_part
     - lane take, table ports, result
   * - dsk_part_intake
     - window intake and build engine sequence
   * - dsk_part_state
     - per-window constants, cluster loads, rows and room, home table
       clear
   * - dsk_part_stop
     - phase sequence, compute-side queue counters, deadline, stop rules,
       status
   * - dsk_part_seed
     - seed rows (section 6.1)
   * - dsk_part_fill
     - tap intake, record words, row and key words of both buffers
   * - dsk_part_build
     - prefix sums, scatter, row load with carried-row lookups and top
       rows
   * - dsk_part_scatter
     - start table replicas, bank queues and run arrays of one vertex
       kind
   * - dsk_part_pass
     - edge passes: run reads, label lookups, segmented histograms, gain
       pipeline, batch rule with its own copy of the loads and room,
       word assembly
   * - dsk_part_hist
     - segmented histogram of one group of N run entries
   * - dsk_part_gain
     - gain pipeline of one lane (five stages)
   * - dsk_part_tables
     - replicated placement and home tables
   * - dsk_part_out
     - leftover pass, output sweeps, lists and assignment table
   * - dsk_part_pkg
     - status type and shared widths

2 Ports
=======

The table lists the ports. Types are those of ``dsk_pkg`` and
``dsk_part_pkg``.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Use
   * - i_cfg, i_regs
     - in
     - job configuration and PART registers, sampled when a window is
       taken on i_win_valid and o_win_ready
   * - i_job_start
     - in
     - forgets the row counts of the previous window and clears the
       compute-side queue counters
   * - i_stop, i_flush
     - in
     - i_stop holds o_win_ready low and suppresses directory lookups,
       i_flush returns the unit to idle and clears the copy's state; the
       window on the lanes and a window that the build engine holds are
       both dropped and give no result
   * - i_tap_valid, i_tap (dsk_tap_t)
     - in
     - one record per cycle, taken in every cycle out of reset
   * - o_res_rd_en, o_res_rd_okey, i_res_rd_hit, i_res_rd_cluster
     - out/in
     - resident-row directory, one lookup per row-opening record that is
       not carried, sent from a register in the cycle after the record's
       tap, answer RES_RD_LAT = 2 cycles later
   * - i_win_valid, o_win_ready, i_win
     - in/out
     - one closed window at a time, ready from a register while the
       build engine is idle and no taken window waits for the lanes
   * - o_out_valid, i_out_ready, o_out
     - out/in
     - partitioned window, registered, held until taken
   * - o_stat
     - out
     - status of the window on o_out (section 11), valid with o_out_valid
   * - i_list_rd_en[N], i_list_rd[N], o_list_rd_data[N]
     - in/out
     - row and leaving lists, one read per cluster per cycle, each port
       reading its own cluster's lists (the cluster field of
       dsk_list_rd_t is ignored), LIST_RD_LAT = 2
   * - o_phase
     - out
     - live phase (section 11)
   * - i_issue_count[N]
     - in
     - per cluster, the number of valid products (bits of
       dsk_op_t.valid) of the operation that dsk_sched hands to that
       cluster's dsk_pe in this cycle, 0 when no operation is handed
       over
   * - i_owed_lines[2] (dsk_owed_t)
     - in
     - per window parity, the B lines that dsk_rowcache still owes that
       window's fetches (``fetched``) and the B lines of its rows that
       are certain to be fetched later (``ahead``), section 9.1
   * - i_compute_waiting
     - in
     - the compute side waits for a window (YIELD)

dsk_window offers a window on ``i_win_valid`` at the earliest in the
cycle after its last record left the tap, and holds ``i_win`` unchanged
until the window is taken. No record of the offered window's buffer
reaches the tap while the window is offered, because dsk_window refills
a buffer only after dsk_sched has released it. A window is taken while
the build engine is idle and no taken window waits for the lanes,
without ``i_stop`` or ``i_flush``, and once its last record has been
written into the fill arrays (section 3.1).

``o_win_ready`` leaves a register, gated only by ``i_rst_n``, ``i_stop``
and ``i_flush``. The register is set one cycle ahead from the next state
of the engine and from the records that will still be in the fill stages
in the next cycle. While a window is offered only the records of its
buffer count. While none is offered the records of both buffers count,
so a window that arrives while records of the other buffer are still in
the fill stages is taken one cycle later than the rule alone would allow.
Out of reset and after a flush the register is set as soon as the fill
stages are empty. The lanes take the waiting window when they are idle,
that is when the result of the window before it has been taken on
``o_out``.

A record that opens its row (row_link clear) carries the row's okey,
carry flag and previous-window row. The tap never writes the buffer of a
taken window. Records arrive in index order 0, 1, 2 and so on within a
buffer.

3 Graph copy
============

3.1 Fill
--------

For each buffer the unit keeps three arrays of words, each word holding
N consecutive entries. A record with row r and key c is handled in three
stages after the tap, one cycle each, and reaches the arrays at the end
of the third cycle after its tap cycle. The table lists the stages.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - 1
     - a record that opens a row that is not carried sends its
       directory lookup from the stage register (``o_res_rd_en``,
       ``o_res_rd_okey``), unless ``i_stop`` is high
   * - 2
     - the row word of r and the key word of c are read
   * - 3
     - the directory answer arrives and all three words are written

A lookup that ``i_stop`` suppressed, and a carried row, read as a miss.
The write of one record is forwarded to the read of the next, so a row
or key that recurs on consecutive records counts right.

* The record word of index i holds, for each record, r, c, rrank(i)
  (the number of earlier records of r in the window) and krank(i) (the
  same for c).
* The row word of r holds its degree D(r), its carry flag, its previous
  row prev(r) and its directory answer (hit and cluster). The row fields
  are written by the record that opens r, the degree by every record.
* The key word of c holds its degree deg(c).

3.2 Build
---------

When the build engine takes a window, it reads the row words and the key
words of the window's buffer, one word of each per cycle. The prefix
sums give rstart(r), the number of records of rows below r, and
kstart(c), the same for keys. Each word of N starts is written whole
into every replica of the start table (section 3.3).

The row load of section 5 runs after the lanes have taken the window,
because it needs the previous window's assignment table and row counts
and writes the placement table that the lanes of the older window still
read. It reads the row words a second time, one word per cycle, on a
read port of its own, into a queue of four words that wait for their
carried-row lookups. The carried rows are looked up in the assignment
table of the previous window (section 10), with prev(r) as the address.
The table is banked by row mod N, and in each cycle every bank serves
the oldest queued word's lowest-numbered carried row whose prev(r) lies
in it. A word leaves the queue, in row order, one cycle after its last
grant, taking the answers of that grant on the way out, and its load is
computed in the next cycle. A word is read while the queue has room for
it and for the word in flight, so a word whose carried rows share a bank
holds back the reads only when the queue is full. The load keeps its own
count of the room used, because the words finish in consecutive cycles.

3.3 Scatter
-----------

The record words are read one per cycle. Record i with row r and key c
is written to row-run position rstart(r) + rrank(i) as (r, c) and to
key-run position kstart(c) + krank(i) as (c, r). The runs are banked by
position mod N.

Each scatter (row and key) keeps N replicas of its start table, each
holding words of N starts, and lane l of a record word reads replica l.
The start lookups therefore never conflict, and a record computes its
position one cycle after its word is read. The placed word enters a
queue of four words. The head word leaves the queue whole when every
run bank's queue can take the records aimed at it (bank b can take a
records when its count, less the one it writes in this cycle, plus a is
at most 2N). Records of one word aimed at one bank enter its queue in
lane order. Every bank queue writes one record per cycle into its run
bank. A record word is read while the word queue has room for it and
for the two words in flight. Conflicts cost cycles and change nothing
else.

The run arrays hold two buffers, one per window buffer of dsk_window,
the buffer bit above the word address. The scatter writes the buffer of
the window that the engine builds, and the passes read the buffer of the
window on the lanes. The start tables hold one window, because only the
scatter reads them and the engine scatters one window at a time.

A row run thus holds the keys of each row in arrival order, rows in
ascending id, and a key run holds the rows of each key in arrival order,
keys in ascending id. Edge group g is positions gN to gN + N - 1 of a run.

4 Quantities
============

Every quantity is an integer. The weights are the PART registers as
written (unsigned 8.8), so every gain is an exact integer in units of
2^-8 of the objective. No term saturates and none is rounded, because
each width holds its extreme value. NB = log2(N). The table gives the
per-window constants.

.. list-table::
   :header-rows: 1

   * - Name
     - Value
     - Width
   * - EW
     - ALPHA + LAMBDA_CUT
     - 17 bits
   * - LB, MC
     - LAMBDA_BAL, PART_MOVE_COST
     - 16 bits
   * - SHARE
     - (W + N - 1) >> NB, the work share of a seed region
     - 12 bits
   * - CAPLOAD
     - (PART_CAP x W) >> (8 + NB), the balance cap in nonzeros
     - 20 bits
   * - HUB
     - WINDOW_NNZ >> NB, the largest key degree that a seed level
       expands
     - 12 bits
   * - S
     - min(R, N), the number of seed rows
     - 4 bits
   * - ROOM_j
     - c_rows_cap - P_j, where P_j is the number of rows of the previous
       window of the job on cluster j (0 for the first window of a job)
     - 10 bits

The state of a placement is p(r), the cluster of row r or none, h(c),
the home of key c or none, and per cluster the load L_j (nonzeros of its
rows), the row count n_j and the room used U_j. The affinity a(r) of a
carried row is the cluster that the previous window's partition gave
prev(r). That of a row that is not carried and whose directory lookup
hit is the returned cluster. Other rows have none. A row has an
affinity when a(r) is defined.

Placing row r on cluster j uses use(r, j) units of room: 0 when r is
carried and j = a(r), because a carried row kept on its cluster is
already one of the P_j rows, and 1 otherwise. A row fits on j when
U_j + use(r, j) <= ROOM_j.

5 Row load
==========

The load takes the rows in groups of N consecutive ids. A carried row is
placed on a(r): L gains D(r), n gains one, U is unchanged. It always
fits. A row that is not carried and whose directory lookup hit is placed
on a(r) when U_a(r) plus the number of such rows of its group up to and
including it with the same a(r) is at most ROOM_a(r): L gains D(r), n
and U one each. U is the value after the earlier groups. Every other row
stays unplaced, with its affinity recorded.

The load also keeps the S heaviest rows of the window, carried rows
included, ordered by D(r) descending and, on equal degrees, by row id
ascending.

6 Seed
======

6.1 Seed rows
-------------

The seed rows are taken in the order of section 5, heaviest first. For
each one the target is the cluster with the least room left
(ROOM_j - U_j, lowest index on equal values) among the clusters that are
not seeded and where the row fits. A row that the load placed counts as
fitting on its own cluster p(r).

* A row that the load did not place is placed on the target and marks it
  seeded. When there is no target the row stays unplaced.
* A row that the load placed (carried or a directory hit) leaves p(r) for
  the target j when all of these hold: j has less room left than p(r),
  L_j + D(r) <= SHARE, and 2 x LB x D(r) x D(r) > MC. The move subtracts
  D(r), one and use(r, p(r)) from p(r) and adds D(r), one and one to j,
  which is marked seeded. Otherwise the row stays and marks p(r) seeded.

So the heaviest rows take the clusters that are shortest of room, and the
clusters with room take the many light rows in the BFS and the leftover
pass. A carried heavy row left where the previous window put it would
otherwise draw light rows beside it on a cluster with much room, and the
imbalance would flip from window to window (DR-20). The share test keeps
a heavy row off a cluster that the load has already filled with carried
rows. The term 2 x LB x D x D is the balance weight of the row's own
load, so a light seed row, for which it is below the move cost, is not
moved. The target and the room test are registered a cycle before the
decision, from the same state. Each seed row takes three cycles to
decide (the product is pipelined) and two more when it is placed or
moved.

6.2 Seed levels
---------------

The regions then grow by levels, every region at once. A level is a key
pass and a row pass in seed mode (section 8 gives the passes):

* Key pass in seed mode. A cluster j is open while L_j < SHARE and
  U_j < ROOM_j. A key c with deg(c) <= HUB that has no home, or whose
  home is not open, gets the home j with the largest
  G_j x (SHARE - L_j) among the open clusters (lowest index on equal
  values) when that G_j is above 0, where G_j is the number of records
  of c whose row is on j. Other keys keep their home or stay without
  one. A key above HUB is never expanded, because it spans clusters
  anyway. The loads do not change during a key pass, so every key sees
  the state at the start of the pass.
* Row pass in seed mode. An unplaced row r is a candidate for the
  cluster j with the largest H_j > 0 (lowest index on equal counts)
  among the clusters where r fits and L'_j + D(r) <= SHARE, where H_j is
  the number of records of r whose key has home j and L' are the lagged
  loads of section 8.3. The batch rule of section 8.3 with SHARE as the
  limit decides which candidates are placed. Placed rows are not
  candidates.

The first level always runs. Later levels run until a row pass places
no row, every row is placed, or a stop of section 9 holds at the level's
start.

A key is homed only on a cluster that can still take rows, and among
those it is drawn to the clusters with the most load left, so its rows
can follow it. Homed by G_j alone, most keys went to the clusters that
the carried rows had nearly filled, which reached SHARE during the row
pass, and the rows of those keys went to the leftover pass. After one
level the leftover pass then placed 61 to 187 of the 256 rows of each
flat and full window of ``make test-part-uc3``, against 45 to 125 with
the weight (``part_windows.py rounds``, column left). A key homed
on a cluster that has since reached its share is taken again by an open
cluster that holds one of its rows, so the rows of that key can still
follow it there. Without this rule most keys get their home from the
carried rows in the first level, on clusters that fill up, and later
levels place almost nothing. Their rows then reach the leftover pass,
which does not look at keys. In the model's sequential seed, likewise,
a region that has reached its share stops expanding, so it homes no more
keys and leaves them to the other regions.

7 Leftover
==========

The leftover pass takes the rows in groups of N consecutive ids and
places every row still unplaced. In each cycle the unplaced rows of the
current group, in row order, are matched with the eligible clusters in
ascending order of L_j (lowest index on equal loads): the k-th row goes
to the k-th cluster. The eligible clusters are the first non-empty set
of the three below.

#. Clusters with U_j < ROOM_j and L_j < SHARE.
#. Clusters with U_j < ROOM_j.
#. Clusters with n_j < c_rows_cap.

Rows left over when the eligible clusters run out wait for the next
step, with the loads updated. The leftover rows are not carried, so
each uses one unit of room. The first set keeps light rows off the
clusters that already hold their share, so that the clusters short of
load fill first rather than every cluster taking one row per cycle.

With C_LEVEL of 4 or less the room rule always holds, because the window
holds at most N x c_rows_level rows and the previous window at most as
many. With C_LEVEL above 4 the second set keeps every row within the
accumulator, and the cluster may wait for slots.

A matching step takes two cycles. The pass copies L_j, n_j and U_j from
dsk_part when it starts. In the first cycle of a step the matching is
registered. In the second its sums are added to the copy and leave
through registers, and dsk_part adds them at the next edge, so no path
runs from the cluster state through the matching back into it. Only the
leftover pass changes the state while it runs, which dsk_part_out
asserts.

8 Passes over edges
===================

8.1 Structure
-------------

A key pass reads the key runs and a row pass the row runs, one group of
N entries per cycle, groups 0 to G - 1 in order, without stalls. Lane l
looks up the label of its entry's other vertex (p(r) in a key pass, h(c)
in a row pass) and the state of its own vertex. Each lane reads its own
replica of the placement table and of the home table.

A segmented histogram counts, for each vertex, the labels of its
entries: H_j (row pass) or G_j (key pass) for every cluster j, and the
vertex degree. A vertex whose entries end in group g belongs to batch g.
The vertices of a batch are consecutive ids, at most N of them, and a
group can hold none. Each vertex is in exactly one batch of a pass.

8.2 Key pass in refinement
--------------------------

Key c with home i (or none) moves to the cluster j with the largest G_j
(lowest index on equal counts) when EW x (G_j - G_i) > 0, where G_i is 0
for a key without a home. Key moves change no load, so all keys of a
pass are decided independently.

8.3 Row pass in refinement and the batch rule
---------------------------------------------

For row r on cluster i with degree D, and every cluster j != i where r
fits and L'_j + D <= CAPLOAD:

* gain_j = EW x (H_j - H_i) - 2 x LB x D x (L'_j - L'_i + D)
* eff_j = gain_j - MC x ([j != a(r)] - [i != a(r)]) for a row with an
  affinity, and eff_j = gain_j otherwise.

The row is a candidate for the j with the largest eff_j (lowest index on
equal values) when that eff_j is above 0. Keys without a home count in
no H_j.

The lagged state L', U' used for the gains and for the candidate filter
of batch g is the state after the commits of batches 0 to g - 6 of the
same pass, or the state at the start of the pass for g < 6. It is lagged
because the gain pipeline is five cycles deep.

The batch rule decides the candidates of batch g against the exact
state after batch g - 1. Candidate k of the batch (in row order) with
target j is accepted when all of these hold:

* S_k = L_j + the sum of D over the candidates of the batch up to and
  including k with target j, and S_k <= LIMIT
* U_j + the sum of use(r, j) over the same candidates <= ROOM_j
* in refinement only, S_k - (L_i - E_k) <= L'_j - L'_i + D + X_k, where
  i is the row's cluster, E_k is the sum of D over the candidates of the
  batch before k whose row is on i, and X_k is the slack of the row's
  lagged gain (below)

LIMIT is CAPLOAD in refinement and SHARE in a seed level. A rejected
candidate still counts in the sums of the later candidates, so a batch
never sends a cluster above its limit or its room in total. An accepted
move from i to j subtracts D, one and use(r, i) from L_i, n_i and U_i
and adds D, one and use(r, j) to L_j, n_j and U_j. A placement in a seed
level only adds.

The third condition counts every earlier candidate of the batch into j
and out of i as committed, whether it is accepted or not. Whichever of
them are accepted, the lead L_j - L_i + D against the loads that they
leave then exceeds the lagged lead by at most X_k. The slack is

   X_k = min((eff_j - 1) >> s, 8191)

where 2^s is the least power of two at or above 2 x LB x D (s = 0 when
LB x D = 0). A lead x above the lagged lead lowers the gain by
2 x LB x D x x <= 2^s x x <= eff_j - 1, so the move still gains at least
1. The homes do not change during a row pass, so the edge term is exact.
Every committed move therefore raises the objective of section 8.6
against the loads left by the moves committed before it (design review
DR-26). A rule that decides a batch against the loads at its start can
move two rows off one cluster and back again in every round. The cap of
8191 lies above any lead that a window can reach, so it decides nothing.

Without the slack (X_k = 0) the lead condition alone refused 402 of the
796 row candidates of the first refinement round in the flat windows of
``make test-part-uc3`` and 342 of 718 in the full windows (``part_windows.py
rounds`` on the results of the tree before the slack), because the
target's load had risen in the six batches since the lagged loads. A
candidate's lagged gain is mostly edge weight (EW = 512 per edge against
2 x LB x D = 8 per nonzero of lead for a row of one nonzero at the reset
weights), so it pays for a rise of the lead of tens of nonzeros.

Lane k forms two prefix sums, over the candidates up to k that share its
target and over the candidates before k that share its source, and
compares them with the headroom and the lead of its target. No batch is
held back, so a pass commits a group of N run entries in every cycle.

8.4 State at the boundary of dsk_part_pass
------------------------------------------

dsk_part_pass is laid out alone with the port budgets of the other
units, so no path may run from one of its inputs to one of its outputs.
Its changes of L_j, n_j and U_j and its commit count leave through
registers, and dsk_part adds them to its own registers at the next edge,
so it sees every move exactly once. The inputs L_j and U_j therefore lack
the batch of the previous cycle, which is still in the output registers.
The batch rule adds it back. Base registers hold the inputs plus the
batch before it, and the rule adds the pending batch from the output
registers. Every batch is thus decided against the exact state after the
batch before it, and no batch is held back. The table below lists the
base registers.

.. list-table::
   :header-rows: 1

   * - Register
     - Value, the pending batch excluded
     - Used by
   * - load_base_r[j]
     - L_j
     - gain pipeline, lead condition of refinement
   * - used_base_r[j]
     - U_j
     - gain pipeline
   * - load_left_base_r[j]
     - LIMIT - L_j
     - limit condition
   * - room_left_base_r[j]
     - ROOM_j - U_j
     - room condition

Only the pass changes L_j and U_j while it runs, which dsk_part asserts.
Between passes the base registers follow dsk_part one cycle late, and the
first batch of a pass commits nine cycles after its start. The last batch
reaches dsk_part in the cycle that the pass reports done, so dsk_part
sums its row counts for the end of a seed level without a register. The
gain pipeline reads the same state, the pending batch included, into its
first register stage, LIMIT and ROOM_j from the inputs, and the weights
EW, LB and MC from registers at the boundary. The table
reads of a pass are addressed by dsk_part from the run entries, and the
done output is formed from registers only.

8.5 Gain pipeline
-----------------

Each lane of ``dsk_part_gain`` decides one vertex in five register
stages. The products that do not depend on the target are formed once per
vertex, so each target takes two multipliers (the edge term and the
balance term), 16 per lane and 128 at N = 8, against three per target
before. The table lists the stages.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - A
     - H_j - H_i, L'_j - L'_i + D and the fit of every target, LB x D,
       the open clusters of a seed key pass
   * - B
     - EW x (H_j - H_i) and (LB x D) x (L'_j - L'_i + D) for every target,
       or G_j x (SHARE - L_j) on the balance multiplier in a seed key
       pass, and the shift s of the slack
   * - C
     - the edge term less twice the balance term
   * - E
     - eff_j, or the value that a seed level and a key pass maximize
   * - F
     - best target, lowest index on equal values, the decision and the
       slack X_k of section 8.3

Every term is an exact integer at the width of section 8.7, so the
factoring loses no precision and every decision is the same as before.

8.6 Objective and convergence
-----------------------------

Refinement raises

   Phi = 256 x F_h - MC x (rows with an affinity placed off it)

where F_h is the objective of the architecture with every key at its
present home (a key without a home counts as cut). A key move raises Phi
by EW x (G_j - G_i) > 0. A row move raises it by its gain against the
loads that it is committed on, which is above 0 by the batch rule of
section 8.3. Phi therefore rises with every commit and never falls within
a pass or a round. It takes finitely many values, so refinement without
a budget ends with a round that moves nothing. ``dsk_part_pass`` asserts
that every committed refinement move has a positive gain against the
loads that the earlier commits of its batch leave (a_commit_gains), and
that the sum of the commits' gains in a pass never falls
(a_objective_rises). The pass reference checks the same at every commit,
and compares Phi at the end of every refinement pass with the sum of its
commits' gains.

8.7 Widths
----------

The table gives the width of each signed term. H, G, D and L are 12-bit
counts.

.. list-table::
   :header-rows: 1

   * - Term
     - Width
   * - EW x (H_j - H_i)
     - 30 bits
   * - L'_j - L'_i + D
     - 14 bits
   * - LB x D
     - 28 bits
   * - (LB x D) x (L'_j - L'_i + D)
     - 42 bits
   * - 2 x LB x D x (L'_j - L'_i + D)
     - 43 bits
   * - eff_j
     - 45 bits
   * - X_k (unsigned)
     - 13 bits

9 Stop rules
============

The unit stops only at pass boundaries. Before every seed level after
the first, and before every refinement pass, it evaluates the stops
below. Refinement runs in rounds of a key pass followed by a row pass,
and the first pass of refinement is a key pass.

.. list-table::
   :header-rows: 1

   * - Stop
     - Condition
     - Applies to
   * - budget
     - the refinement passes run so far took PART_BUDGET cycles or more
       (PASS each); with PART_BUDGET = 0 no refinement pass runs
     - every refinement pass
   * - no gain
     - the last whole round moved no key and no row
     - refinement, at a round boundary
   * - deadline
     - E + 1 + PMAX > TD before a refinement pass, or E + 1 + 4 x PMAX
       > TD before a seed level, where E is the number of cycles since
       the lanes took the window, PMAX = G + 11 and TD is given in
       section 9.1; for the last window of its job, only while a cluster
       waits (section 9.3)
     - seed levels after the first, refinement passes after the first
       round
   * - hand-over
     - a next window waits (taken by the build engine, or offered on
       i_win_valid) and is short of time (section 9.2); never for the
       last window of its job
     - as deadline
   * - YIELD
     - PART_CTRL.YIELD is set and i_compute_waiting is high
     - as deadline

A stop at a pass boundary leaves the placements of the passes run so far
as they are. The first seed level and the first refinement round always
run (subject to the budget), which is the floor of the deadline.

9.1 Deadline
------------

The deadline TD is the number of cycles after the window is taken at
which the first cluster will need it, less the window's own output and
schedule time. The unit keeps the compute side's queue per cluster in
valid products and counts the windows there, at most two. The counters
are listed below.

.. list-table::
   :header-rows: 1

   * - Counter
     - Source
     - Meaning
   * - Q1_c
     - loads L_c of o_out when it is taken, less i_issue_count[c]
     - products of the oldest compute-side window not yet issued on
       cluster c
   * - Q2_c
     - as Q1_c
     - products of the younger compute-side window not yet issued on
       cluster c
   * - n_w
     - o_out taken, and every Q1_c reaching zero
     - compute-side windows, 0 to 2
   * - O
     - i_owed_lines[p].fetched + i_owed_lines[p].ahead, p being bit 0 of
       the taken window's number
     - B lines that the read port must still deliver to the oldest window
       when n_w is 2

A window taken from o_out enters the first free slot (dsk_sched admits
none while two are there, and where an environment does, the third joins
the younger slot). A cluster issues its windows in order, so the
products of i_issue_count[c] come off Q1_c and, once Q1_c is zero, off
Q2_c. When every Q1_c is zero the oldest
window leaves, and the younger one moves into the first slot. The
counters are cleared at i_job_start, at i_flush and in reset. They are
sampled in the cycle in which the window is taken, and

   C_c = ((Q1_c + Q2_c) x c_lines) >> prod_log2

   F = max(max over c of ((Q1_c x c_lines) >> prod_log2), O) when n_w = 2, else 0

   TD = max(min over c of C_c, F) - RES

where RES = 2 x ceil(R / N) + ceil(max(W, R) / N) + 16 covers the
output sweeps and the schedule stage, and TD is 0 when the difference is
negative. The deadline reported in ``o_stat`` is TD.

C_c is the compute bound of cluster c. Each queued operation holds at
least one and at most 2^prod_log2 valid products and runs c_lines =
ceil(k / 16) cycles, so the cluster cannot run out of work before C_c
cycles have passed. The first cluster to run out needs the window, so
min over c of C_c bounds that time from below. The first term of F is
the time before which the last cluster cannot have issued the oldest of
two compute-side windows, and dsk_sched admits a third window only after
that, so the window is not needed before it either. The later of two lower bounds is a
lower bound, and a window is never handed over after a cluster needs it
on account of these counters. A cluster that has nothing queued gives
C_c = 0, so a window taken while a cluster is idle gets the floor of
the deadline.

O is the read-port part of the floor. When two windows are on the
compute side, the window taken is two behind the oldest of them and has
its parity, so O counts two sets of that window's B lines.

* ``fetched`` counts the lines of its fetches that have not yet arrived
  (dsk_rowcache notes, section 8.1).
* ``ahead`` counts the lines of its rows that are neither resident nor in
  flight and that dsk_rowcache has found certain to miss. A probe looks
  the keys of the window up in a copy of the tag table ahead of the
  allocation walk, at a time when no other window can allocate before
  it, so a probe miss is a row that the walk will fetch. The count covers
  the probe misses that the walk has not yet decided (dsk_rowcache notes,
  section 8.2).

O is a lower bound on the lines that the port must still deliver to the
oldest window. Every row that the count covers is one of that window's
rows and is fetched once, for that window. A row shared with the younger
window is assigned to the oldest first, so it is counted there and never
for the younger window. A row is in at most one of the two sets in any
cycle, because the miss decision that moves it between them changes both
counts on the same clock edge, and ``ahead`` undercounts wherever the
probe has not reached or has skipped a key. dsk_sched admits the taken
window only after the oldest window's WEND has reached the issue stage
of every cluster, which is after the lanes have run all of that window's
operations and so after every one of its B lines has arrived. The port
returns at most one line per cycle, so the window is not needed before
O cycles have passed either, and the later of these lower bounds is a
lower bound.

The read-port bound of the architecture also counts, per cluster, the
missing rows of the younger compute-side window that the cluster's
queued operations need. That part is not built, for three reasons.

* Residency. The probe reaches the younger window only when the older
  window has a slot for every row, because until then the older window
  can still fetch a row that the younger one shares. When a window is
  taken behind two compute-side windows, the older one is usually still
  assigning, so the younger window's count is zero at the take.
* Attribution. Which clusters need a row follows from the younger
  window's partition (the clusters of the rows on its key run), but
  dsk_rowcache, where the probe result is, sees a row's cluster only when
  the request arrives, after the operation has left the queue that C_c
  counts.
* The oldest window gains nothing from a per-cluster split. The lines
  R_c of its rows that cluster c needs can never exceed O, so
  max(min over c of C_c, F) is already at least min over c of
  max(C_c, R_c).

C-merge reads are left out. On a tensor bound by the read port the
deadline is therefore still earlier than the clusters need the window
when the younger window's missing rows hold the first cluster to run
out, which costs refinement time but never hands a window over late.

9.2 Hand-over
-------------

A window that closes while the lanes refine the one before is taken by
the build engine (section 1) and waits for the lanes. The older window keeps the lanes until its own deadline or
until a round moves nothing, and hands them over at the end of a pass
only when the waiting window would otherwise be short of time. The
waiting window is needed when the first cluster runs out of its queue
and of this window's loads, and no earlier than every cluster has issued
the windows ahead of this one:

   A = max(min over c of (((Q1_c + Q2_c + L_c) x c_lines) >> prod_log2), F')

where F' is the largest ((Q1_c + [n_w = 2] x Q2_c) x c_lines) >>
prod_log2 when n_w is at least 1, and 0 otherwise. It is short of time
when

   A < 7 x ceil(R' / N) + 5 x ceil(max(W', R') / N) + E' + 2 x ceil(R / N)
   + 5 x N + 64

where W' and R' are the waiting window's nonzeros and rows (from the
window held by the build engine, or from i_win while none is held), R is
this window's row count, and E' is the build engine's work on the waiting
window that is still ahead. E' counts ceil(max(W', R') / N) until the
prefix sums of the held window are done and as much again until its
scatter is done, so it is 0 for a window that the engine has built and
scattered while this window refined, and twice that figure for a window
that is only offered on i_win_valid. The right side covers this window's
output sweeps, then what is left of the waiting window's build and
scatter, its row load, seed rows, one seed level and one refinement
round (four passes), leftover, output and schedule. The test runs on
counters and engine state at most four cycles old.

9.3 Last window of a job
------------------------

The last window of a job (i_win.last) keeps its deadline, and refines
past it only while no cluster waits. A cluster waits when both its
queue counters are zero. Past TD the window stops at the next pass
boundary at which a cluster waits, with the deadline code. Otherwise it
refines until a round moves nothing or PART_BUDGET. It never hands the
lanes over.

10 Output
=========

The output runs two sweeps over the rows in groups of N consecutive
ids. The first writes every row kept on its affinity (p(r) = a(r),
carried rows and directory hits alike) to the row list of p(r). The
second writes every other row to the row list of p(r), and every row
with an affinity that ends elsewhere (p(r) != a(r)) to the leaving list
of a(r). Within a list the rows are in row-id order. Each list takes one
write per cycle, so a group takes as many cycles as the largest number
of its rows bound for one list.

``o_out.rows[j]`` is the length of the row list of j, ``o_out.carried[j]``
the number of kept rows at its head, and ``o_out.leaving[j]`` the length
of the leaving list of j. dsk_sched looks every kept row up before it
takes a victim on the cluster, drains a leaving row's old partial before
the window's first operation there, and opens a new slot on p(r).

The first sweep writes p(r) into the assignment table of the window's
buffer, where the next window looks up its carried rows. The row counts
n_j become the P_j of the next window of the job, and the loads L_j
enter the compute-side queue counters of section 9.1 when o_out is
taken.

11 Status
=========

``o_stat`` describes the window on o_out. The testbench runs its
reference with the same number of seed levels and refinement passes.
The table lists the fields.

.. list-table::
   :header-rows: 1

   * - Field
     - Meaning
   * - build_cycles, scatter_cycles, seed_cycles, left_cycles,
       refine_cycles, out_cycles
     - cycles of each phase
   * - pass_cycles
     - cycles of one pass over edges (PASS)
   * - seed_levels
     - seed levels run
   * - refine_passes
     - refinement passes run (key passes and row passes, alternating)
   * - row_moves, key_moves
     - moves made by refinement
   * - edges
     - run entries read by all passes of the window
   * - deadline
     - TD
   * - stop
     - the stop that ended refinement, as a code of the table below

The lanes' edges per cycle are edges over the cycles of the passes,
pass_cycles x (2 x seed_levels + refine_passes). The table gives the
stop codes.

.. list-table::
   :header-rows: 1

   * - Code
     - Stop
   * - 0
     - none (not yet ended)
   * - 1
     - budget, including PART_BUDGET = 0
   * - 2
     - no gain in a whole round
   * - 3
     - deadline
   * - 4
     - hand-over to a waiting window
   * - 5
     - YIELD
   * - 6
     - flush or i_stop

When several stops hold at one boundary, the lowest code is reported.

``o_phase`` gives the phase in every cycle: 0 idle, 1 build, 2 scatter,
3 seed rows, 4 seed key pass, 5 seed row pass, 6 leftover, 7 refinement
key pass, 8 refinement row pass, 9 output, 10 offer (o_out valid).

12 Storage
==========

The arrays are listed below with their size at N = 8 and WINDOW_NNZ =
2,048. All sit behind ``dsk_ram_1r1w``, which keeps arrays up to 4,096
bits in flops and builds larger ones from fakeregfile tiles. An
assignment bank holds 1,536 bits and is flops, because each bank takes
its own random read in every cycle of the row load.

.. list-table::
   :header-rows: 1

   * - Array
     - Bits (product)
     - Why
   * - record words, 2 buffers
     - 2 x 256 x 8 x 44 = 180,224
     - r, c and both ranks of each record, so the scatter needs no
       counting
   * - row words, 2 buffers
     - 2 x 256 x 8 x 28 = 114,688
     - degree, carry, prev(r), directory answer, counted while the other
       buffer is partitioned
   * - key words, 2 buffers
     - 2 x 256 x 8 x 12 = 49,152
     - key degrees, as row words
   * - row and key start tables, N replicas each
     - 2 x 8 x 256 x 8 x 11 = 360,448
     - one random read per lane per cycle in the scatter; one window,
       because only the scatter reads them and the engine scatters one
       window at a time
   * - row runs, key runs, 2 buffers, N banks each
     - 2 x 2 x 8 x 256 x 22 = 180,224
     - N consecutive reads per cycle in every pass; the second buffer
       (90,112 bits) takes the scatter of the newer window while the
       lanes read the older one
   * - scatter word queues (flops)
     - 2 x 4 x 8 x 34 = 2,176
     - valid bit, position and entry of each record of four words
   * - scatter bank queues (flops)
     - 2 x 8 x 16 x 30 = 7,680
     - word address and entry of 2N records per run bank, so that a word
       leaves whole while the banks write one record each per cycle
   * - row load word queue (flops)
     - 4 x (8 + 8 x 33) = 1,088
     - row word, waiting lookups and answers of four words, so that a
       word whose carried rows share a bank does not hold back the
       lookups of the next
   * - placement replicas
     - 8 x 256 x 8 x 9 = 147,456
     - one random read per lane per cycle in a key pass; p(r), a(r) and
       the carry flag per row
   * - home replicas
     - 8 x 256 x 8 x 4 = 65,536
     - one random read per lane per cycle in a row pass
   * - assignment table, 2 buffers, N banks (flops)
     - 8 x 2 x 256 x 3 = 12,288
     - p(r) of the previous window for carried rows, one random read
       per bank per cycle in the build
   * - row lists, leaving lists
     - 2 x 2 x 8 x 512 x 11 = 180,224
     - read by dsk_sched while the next window is partitioned

A replicated table is written one word of N entries per cycle, which is
why every pass commits its vertices in id order: the vertices of a batch
are consecutive, so at most one word completes per cycle. The start
tables are written the same way, one word of N starts per prefix cycle.

The overlap of section 1 adds only the second run buffer (90,112 bits,
22,528 in the layout configuration) and the registered window of the
engine. The record, row and key words already hold one copy per window
buffer, because a window fills while the one before is partitioned, and
the engine reads them for the newer window while the output sweeps read
the row words of the older one, on separate read ports. The placement
and home replicas, the assignment table, the top rows and the cluster
state keep one copy, because only the lanes write them, after they have
taken the window.

12.1 Arrays in flops
--------------------

The table lists every array and register group of more than 1,024 bits
that is kept in flops, in the product (N = 8, WINDOW_NNZ = 2,048) and in
the layout configuration (N = 2, WINDOW_NNZ = 512). WINDOW_NNZ / N is
256 in both, so a bank or replica keeps its depth and the number of
banks follows N.

.. list-table::
   :header-rows: 1

   * - Array
     - Module
     - Bits, product
     - Bits, layout
     - Reason for flops
   * - assignment table, N banks of 512 x 3
     - ``dsk_part_out``
     - 8 x 1,536 = 12,288
     - 2 x 1,536 = 3,072
     - One random read per bank per cycle in the row load, and a bank of
       1,536 bits is below the threshold.
   * - home replicas, N copies of 256 x 4N
     - ``dsk_part_tables``
     - none (8 x 8,192 in RAM macros)
     - 2 x 2,048 = 4,096
     - A replica of 2,048 bits is below the threshold at the layout size.
   * - scatter bank queues, N banks x 2N x 30 per scatter
     - ``dsk_part_scatter``
     - 2 x 3,840 = 7,680
     - 2 x 240 = 480
     - A bank queue takes up to N records in one cycle and writes one,
       which a one-port tile cannot do.
   * - scatter word queues, 4 words x N x 34 per scatter
     - ``dsk_part_scatter``
     - 2 x 1,088 = 2,176
     - 2 x 272 = 544
     - The head word is read whole in the cycle that it leaves, and the
       queue is written in the same cycle.
   * - row load word queue, 4 words x (8 + N x 33)
     - ``dsk_part_build``
     - 1,088
     - 296
     - Every bank grants from all four words in every cycle, and the
       answers are written into any of them.

The netlist of ``make synth-dsk_part SYNTH_CONFIG=layout`` on the RTL
before the replicated start tables held 2,304 flops per start-table bank
(9,216 in all), 1,536 per assignment bank and 2,048 for both home
replicas, because synthesis merges the identical flops of the two
copies. That run has not been repeated. The start replicas of the
present RTL (5,632 bits each in the layout configuration) are above the
threshold and sit in fakeregfile tiles.

13 Verification
===============

The unit testbench (dv/unit/part) writes every record through the tap
before it offers the window, reads every list back, and runs its own
model of sections 5 to 10 with the seed levels and refinement passes of
``o_stat``. The top-level tests run the unit in both builds. The table
gives the results measured on the present rules, at the reset registers
unless a case writes them.

.. list-table::
   :header-rows: 1

   * - Target
     - Result
   * - ``make test-part``
     - 157 of 157 directed and random windows (165 played, two end in
       the reset and stop sweeps and six are dropped by the held stop,
       flush and reset cases) and the 6 windows of the CI share of use
       case 3 placed exactly as the reference, with the deadline of every
       window equal to that of section 9.1 and every pass end with a
       waiting window (35) consistent with the hand-over test of section
       9.2, 0 errors
   * - ``make test-part-2cl``
     - 157 of 157 directed and random windows of the two-cluster build
       placed exactly, every deadline equal, 71 pass ends with a waiting
       window consistent with the hand-over test, 0 errors
   * - ``make test-part-uc3`` (known issue)
     - 40 of 40 windows placed exactly as the reference, every deadline
       equal to that of section 9.1. Objective met in 28 of 34 windows
       (flat 9 of 12, full 10 of 12, reuse 9 of 10), balance in 22 of the
       22 windows where it applies (flat 12 of 12, worst 1.147; reuse 10
       of 10, worst 1.105; every full window has a row above the mean).
       DR-20 windows: objective 6 of 6, balance 1 of 6 (worst 1.180).
       Every window stops on its deadline after one round, 38 of the 40
       after one seed level. Before the slack of section 8.3 and the seed
       key weight of section 6.2: objective 20 of 34 (flat 5, full 7,
       reuse 8), balance 21 of 22 (flat worst 1.289), DR-20 windows
       objective 5 of 6 and balance 6 of 6 (worst 1.117)
   * - ``make top-NAME``, product build, cases fp32_order3_c0_k16_heavyrows,
       fp32_order3_c1_k128_backlog, fp32_order3_c0_k16_cancel,
       fp16_order4_c01_k128_cin, e5m2_order6_c012_k128_cin,
       fp32_order4_c12_k128_onerow, bf16_order3_c02_k512_zero,
       int8_order6_c034_k20_zero, rows_light_k128 and resident_moved_row
     - all 10 pass on the present RTL, and so does heavy_row_window_k128
       (design review DR-23)
   * - moved-row and resident-row cases of the small CI subset, two
       moved-row cases outside it, and the cases level8_fp32_k64_w12,
       level7_int8_k200_w20 and win_ctrl_levels, two-cluster build
       (``make top-small-NAME``)
     - all pass on the present RTL (``make top-small-all``); C_MOVE in the
       table below
   * - ``make uc3-report`` (the runs of perf_zipf_full_200k,
       perf_zipf_flat_200k and perf_zipf_reuse_200k)
     - Commit 99cf13e: objective met in 229 of 269 full, 310 of 413 flat
       and 97 of 98 reuse windows, balance in 306 of 398 flat (worst
       1.393) and 98 of 98 reuse windows (worst 1.125), every window
       stopped on its deadline or on no gain. MAC busy 0.464, 0.287 and
       0.925 (read-port ceilings of the model 0.477, 0.336 and 1.0),
       IDLE_WINDOW 670, 678 and 691 cycles per cluster, C merges 31,486,
       55,271 and 1,237 (model 31,480, 53,817 and 1,790). Commit 17fd49a,
       before the floor of section 9.1 counted the B lines still to
       fetch: objective in 232, 330 and 95 windows, balance in 295 and 97
       windows. Use case 3 in the test plan, section 6.4
   * - ``make synth-dsk_part`` (product, 3.0 ns)
     - commit 04a14bc: 812,044 cells, 194,973 um2, 352 macros, worst
       setup slack +705 ps (registered load outputs of dsk_part_pass
       through the batch rule to o_load_sub, 57 levels), no failing
       endpoint, 22 min 35 s, 3.2 GB. Commit b5706cb, with the seed
       target of section 6.1 found by a chain of eight compares: 807,865
       cells, 194,568 um2, +408 ps (room-used registers through the seed
       target to seed_fewer_r, 83 levels), no failing endpoint, 25 min,
       2.5 GB. RTL before the read-port floor and the split into
       dsk_part_intake and dsk_part_state: 800,047 cells, 193,647 um2, 352 macros, worst setup
       slack +477 ps (room-used registers through the seed-row choice,
       83 levels), no failing endpoint, 25 min, 3.2 GB. Before the slack
       of section 8.3 and the seed key weight of section 6.2: 780,280
       cells, 191,591 um2, +495 ps on the same path (85 levels), 26 min,
       3.2 GB. With the prefix
       sums of the build engine still a serial chain of N adds (before
       their log2(N)-level tree and the lane masks registered a cycle
       ahead): 777,743 cells, -3,140 ps with 1,286 failing endpoints,
       every reported path through that chain into key_base_r, row_base_r
       and the start-table copies (36 levels), 37 min 45 s. On
       the RTL before the graph-copy overlap and the pass changes of
       sections 6.2, 8.3 and 8.5: 962,851 cells, 193,999 um2, 256 macros, worst setup slack +488 ps
       (room-used registers through the seed-row choice), no failing
       endpoint, 26 min 52 s. Before the queue counters and hand-over
       test of section 9, 930,750 cells and +498 ps. Before section 7
       registered the leftover step, -692 ps with 232 failing endpoints
       through the leftover pass, and two runs before that -1,307 and
       -651 ps on paths through the same pass
   * - ``make synth-dsk_part_stop`` (product, 3.0 ns, alone, ports at
       30% of the period each)
     - commits b5706cb, with the read-port floor (2 min 33 s), and
       01da665 (3 min 21 s): 33,129 cells, 4,012 um2, worst setup slack
       +723 ps (i_load into the waiting window's bound, 31 levels), no
       failing endpoint. With the build
       stage of the waiting window in its hand-over test, before the
       floor: 32,856 cells, 3,998 um2, +659 ps on the same path (29
       levels). Earlier RTL: 33,961 cells, 4,108 um2, +680 ps
   * - ``make synth-dsk_part_stop SYNTH_CONFIG=layout`` (two clusters,
       3.0 ns, alone, ports at 30% of the period each)
     - commits 420bbdc and 01da665: 11,130 cells, 1,406 um2, worst
       setup slack +849 ps (i_next_rows into the waiting window's time
       estimate, 28 levels), no failing endpoint
   * - ``make synth-dsk_part_seed`` (product, 3.0 ns, alone, ports at
       30% of the period each)
     - commits 04a14bc and 01da665, every pair of clusters compared at
       once: 6,359 cells, 777 um2, worst setup slack +949 ps (i_lambda into the
       balance product, 26 levels), no failing endpoint. Commit b5706cb,
       a chain of eight compares through the running best: 6,404 cells,
       783 um2, -33 ps at one failing endpoint (i_room to seed_fewer_r,
       50 levels)
   * - ``make synth-dsk_part_seed SYNTH_CONFIG=layout`` (two clusters,
       512 nonzeros, 3.0 ns, alone, ports at 30% of the period each)
     - commits 04a14bc and 01da665: 3,704 cells, 452 um2, worst setup
       slack +1,005 ps (i_lambda into the balance product), no failing
       endpoint
   * - ``make synth-dsk_part_pass SYNTH_CONFIG=layout`` (two clusters,
       512 nonzeros, 3.0 ns, alone, ports at 30% of the period each)
     - commits b5706cb (2 min 1 s) and 01da665 (3 min 12 s), with the
       registered outputs of section 8.4: 29,644 cells, 3,853 um2, worst
       setup slack +932 ps (i_load into load_left_base_r, 29 levels), no
       failing endpoint.
       With the copy of section 8.4 taking the changes in the same edge
       and outputs without registers: 29,737 cells, 3,860 um2, worst
       setup slack +388 ps (i_lambda to the balance product of lane 0),
       no failing endpoint, and none of the 40 reported paths runs from
       an input port to an output port. Before section 8.4: 29,149
       cells, 3,771 um2, -344 ps with 58 failing endpoints, worst from
       i_load to o_load_sub
   * - ``make synth-dsk_part_pass`` (product, 3.0 ns, alone, ports at
       30% of the period each)
     - commits d680400, whose dsk_part_pass, dsk_part_gain and
       dsk_part_hist are those of 04a14bc, and 01da665 (51 minutes on a
       loaded machine): 374,148 cells, 48,016 um2,
       worst setup slack +583
       ps, no failing endpoint, worst path from the pending-batch
       registers (o_load_add) through the batch rule with the slack of
       section 8.3 to o_load_sub (51 levels), none of the 40 reported
       paths from an input port (33 minutes, 2.1 GB). Before the slack
       and the seed key weight of section 6.2: 349,620 cells, 45,601 um2,
       +698 ps, the same worst path in 50 levels (35 minutes). With the gain
       pipeline of section 8.5 but before the batch rule and the seed key
       rule of sections 8.3 and 6.2: 350,517 cells, 45,680 um2, +776 ps,
       the same worst path in 48 levels. With three products per lane and
       target and the weights taken straight from the inputs: 439,008
       cells, 55,617 um2, -83 ps with 139 failing endpoints, all from
       i_lambda to the balance products
   * - ``make synth-dsk_part_hist`` (product, 3.0 ns, alone, ports at
       30% of the period each)
     - worst setup slack +374 ps, no failing endpoint
   * - ``make synth-dsk_part_build`` (product, 3.0 ns, alone, ports at
       30% of the period each)
     - worst setup slack +348 ps, no failing endpoint (worst path from
       i_nkeys through the key prefix sum) on the RTL before the replicated start
       tables and the bank queues; not run since
   * - ``make synth-dsk_part_build SYNTH_CONFIG=layout`` (two clusters,
       512 nonzeros, 3.0 ns, alone, ports at 30% of the period each)
     - with the replicated start tables, bank queues, both run buffers
       and the row load queue: 12,402 cells, 8,196 um2, 24
       fakeregfile_128x64 tiles (8 for the start replicas, 16 for the
       run banks of both buffers), worst setup slack +637 ps (i_load_nrows
       to o_load_rd_en, an input-to-output path of 13 levels), no failing
       endpoint; the worst path to a register has +1,211 ps (i_nrows into
       the row prefix sum). On the RTL before them: 58,545 cells, 8
       tiles, +591 ps
   * - ``make synth-dsk_part SYNTH_CONFIG=layout`` (two clusters, 512
       nonzeros, 3.0 ns, slow corner, before placement, port delays of
       syn/dsk.sdc)
     - 98,977 cells, 33,828 um2, 76 fakeregfile_128x64 tiles, worst
       setup slack +191 ps (i_flush to o_win_ready, 3 levels), no failing
       endpoint, 3 min 44 s. No path runs from an input other than
       i_rst_n, i_stop and i_flush to an output. With the reset paths
       timed as the layout flow times them, o_res_rd_en has +172 ps
       behind i_rst_n. The worst path into a register has +572 ps (i_win
       into the waiting window's time estimate of section 9.2, 33 levels)

The directed windows of the deadline and hand-over rules (design review
DR-23 to DR-25) are listed below with their results in ``make
test-part``, two-cluster figures in parentheses. Every deadline equals
that of section 9.1, computed by the check from the products that the
testbench had issued to each cluster and the B lines owed on
``i_owed_lines`` when the window was taken. The testbench's port model
owes a window the lines that its script names from the cycle its result
is taken, shows the lines of rows that would hold one of 32 MSHRs as
``fetched`` and the others as ``ahead``, as the row cache does once its
probe has passed every key, returns one line per cycle to the oldest
window first, and holds every cluster's issue while a line is missing.

.. list-table::
   :header-rows: 1

   * - Windows
     - Case
     - Result
   * - dr23_heavy_0 to 2
     - k = 128 with one operation every eight cycles per cluster, a row
       of 600 nonzeros in each window of 2,048 (150 of 512)
     - deadline 746 and 1,570 cycles for the second and third window,
       against 3,914 and 4,362 from the busiest cluster (1,554 and 2,074
       against 1,874 and 2,170)
   * - dr24_long_0, dr24_short_0, dr24_long_1, dr24_short_1
     - k = 256, a long window of 2,048 nonzeros behind two full windows,
       followed by a short one of 384 that closes while it refines
     - no hand-over; the long windows run 4 and 6 refinement passes and
       stop on no gain and on the deadline (4 and 8 passes, no gain),
       and the short ones finish 4,265 and 3,248 cycles before their
       deadlines (5,817 and 3,977)
   * - dr24_last_held
     - last window of a job behind a window of 64 nonzeros that the
       held compute side keeps queued
     - deadline 0, 14 refinement passes (6), stop no gain, offered
       3,519 cycles after it was taken (2,055)
   * - dr24_last_waits
     - last window of a job on an empty compute side
     - 2 refinement passes, stop deadline with every cluster waiting
       (the same)
   * - dr24_hand_early_older, dr24_hand_early_waiting
     - k = 128, every row of the older window (2,048 nonzeros and 48
       rows, 512 and 12) a directory hit on cluster 0 with LAMBDA_BAL at
       0, behind a held row of 270 products on cluster 0 (265); the
       waiting window (896 nonzeros and 256 rows, 224 and 64) is built
       and scattered before the older window's first round ends
     - hand-over after 2 refinement passes, A 744 to 752 against a need
       of 900 (728 against 870), waiting window built and scattered
   * - dr24_hand_built_older, dr24_hand_built_waiting
     - as above, behind 305 products (297)
     - after pass 2 A is 1,040 against a need of 900 (992 to 1,000
       against 870), so the lanes stay, where counting the held window's
       finished build and scatter (1,124, and 1,094) would have handed
       them over; hand-over after pass 3, A 768 to 776 (728)
   * - dr25_shared_0, dr25_shared_1, dr25_port
     - k = 128, two windows of 350 distinct keys, 200 of them shared and
       none resident, so that the first owes 350 rows of 8 lines and the
       second 150, then a window taken while both are queued
     - dr25_port: deadline 2,311 cycles from the 256 lines fetched and
       2,123 still to fetch for the first window, against 620 from the
       compute bound alone and 620 with the fetched lines alone. A floor
       that also counted the second window's missing rows would add 2,800
       lines (1,200 with the shared rows once), which the oldest window
       does not wait for. At two clusters the compute bound is the later one
       (2,601 cycles, against 256 fetched and 1,382 still to fetch), and
       the check only compares the deadline with its reference

The check recomputes the hand-over test of section 9.2 at every pass end
after the first round. The testbench reports the waiting window's size,
whether the build engine holds it and how far its build and scatter
have gone, and the products issued per cluster, one and seven cycles
before the phase change, and the loads before and after the pass come
from the pass reference. Where every combination of these gives the
same answer, a pass end after which refinement went on must not meet
the test, and a hand-over stop must meet it. No pass end of the present
runs falls between the two. The older window's time to the end of its
first round is set by the RTL's phase cycles, so the held products of
the two cases were chosen from a run and will need to be chosen again
if those cycles move by more than about 80 cycles. On the RTL before
the present rule, dr24_hand_built_older is handed over after pass 2 and
the check fails on it (A 1,040 not below the need of 900).

The stop and flush cases of the table below drop a window that the
build engine holds, built and scattered, while the lanes refine the one
before it (the sequence of dr24_hand_early). The testbench checks that
the engine holds the window and the lanes refine when the event arrives,
that no result is offered, and that the unit is idle with
``o_win_ready`` high after it and stays idle for 2,000 cycles. The check requires both
windows to be reported dropped and the two windows of the next job to be
placed exactly. The cover points cp_part_stop_held, cp_part_flush_held
and cp_part_reset_held of the testbench mark the state.

.. list-table::
   :header-rows: 1

   * - Windows
     - Event
     - Result
   * - stop_held_older, stop_held_waiting
     - i_stop 5 cycles into the first refinement pass, held for 24
       cycles, then i_flush
     - no lookup, no window taken and no result while stopped; both
       dropped, after_stop_held_0 and 1 placed exactly
   * - flush_held_older, flush_held_waiting
     - i_flush alone 150 cycles into refinement
     - both dropped, after_flush_held_0 and 1 placed exactly
   * - reset_held_older, reset_held_waiting
     - reset for 2 cycles, 300 cycles into refinement
     - no transfer accepted in reset, a window taken in the first cycle
       after it; both dropped, after_reset_held_0 and 1 placed exactly

In both builds only dr24_hand_early_older and dr24_hand_built_older are
handed over to a waiting window.


13.1 Passes without a budget against the model
----------------------------------------------

A budget or a deadline can only lower the objective, so the passes run
without one must reach the objective target of use case 3 against the
model's sequential refinement. ``python3 dv/unit/part/part_windows.py
uc3ref`` runs the pass reference on the use-case-3 sample as the last
window of a job without a budget, each window from the reference's own
placement of the window before, and prints F_pass, F_model and the
objective of the model's seed (F_mseed) per window. It fails when a
window's passes do not end or its objective falls in a refinement pass,
and the reference self-test of ``make test-part`` runs the same check.
The table gives the result on the present rules.

.. list-table::
   :header-rows: 1

   * - Windows
     - Objective met
     - Balance met where it applies
     - Passes to no gain
   * - flat, 12
     - 11 (flat_w06 missed, F_pass 1.1 against F_model 22.7)
     - 12 of 12, worst 1.147
     - 4 to 10
   * - full, 12
     - 12
     - none applies
     - 6 to 12
   * - reuse, 10
     - 10
     - 10 of 10, worst 1.098
     - 6 to 14
   * - sample, 34
     - 33
     - 22 of 22
     - every window ends, and the objective never falls

Before the slack of section 8.3 and the seed key weight of section 6.2
the passes met the objective in 32 of the 34 windows (flat_w09 and
full_w01 missed) and took 4 to 22 passes to no gain. On the first 40
windows of each throughput tensor (``compare --windows 40``) they meet
it in 38 flat, 36 full and 40 reuse windows, against 38, 38 and 40
before. Before the rules of
sections 6.2 and 8.3 took their earlier form they met it in 26
(``part_windows.py compare --windows 12 --nnz 20000`` on that tree: flat
8, full 8, reuse 10). No window is placed identically by the passes and
the model.

A window is refined without a budget only as the last of its job. Every
other window stops on its deadline, and on the sample every window stops
after the floor of section 9, one seed level and one refinement round
(section 14). The table gives the windows that meet the objective with
the seed levels and refinement passes capped, each window started from
the capped run's placement of the window before: ``uc3ref --levels L
--passes P`` on the sample, and ``compare --windows 40 --levels L
--passes P`` on the first 40 windows of each throughput tensor of the
top-level runs (200,000 nonzeros). The rules before are selected with
``--change no_slack --change seed_most_rows``, the slack alone with
``--change seed_most_rows``.

.. list-table::
   :header-rows: 1

   * - Rules
     - Sample, floor (L = 1, P = 2)
     - Sample, L = 2, P = 4
     - 40 windows per tensor, floor, flat / full / reuse
     - 40 windows per tensor, L = 2, P = 4
   * - before
     - 19 of 34
     - 27 of 34
     - 15 / 25 / 38
     - 29 / 34 / 40
   * - slack of section 8.3
     - 27 of 34
     - 31 of 34
     - 21 / 33 / 40
     - 39 / 36 / 39
   * - slack and seed key weight (present)
     - 28 of 34
     - 34 of 34
     - 34 / 33 / 39
     - 40 / 40 / 40

The causes were found by replacing one rule of the passes at a time by
the model's (``part_windows.py causes``, with ``--seed-homes-once`` for
the rules before section 6.2 took its first form). Every variant sees
the carried rows and room of the unchanged reference's placements, so
F_model is the same for all of them. The model's seed with sequential
moves and the row pass first reproduces the model in all 34 windows,
which checks the method. The table lists the windows that each
replacement brings to the target among those that the passes missed, and
those that it loses. The middle column is of the rules before the slack
and the seed key weight.

.. list-table::
   :header-rows: 1

   * - Rule replaced
     - Before section 6.2 (missed flat_w01, w02, w04, w07, w11, full_w00,
       w04, w06)
     - Open clusters only (missed flat_w09, full_w01)
     - Present rules (missed flat_w06)
   * - seed key rule: a key homed once, on any cluster, against homes on
       open clusters only
     - brings 6 (all but flat_w04 and full_w06)
     - loses flat_w06, w07, w08, full_w00
     - loses flat_w09, w10, w11, full_w00, w01, w03, w05, w06, w07, w09
   * - seed: the model's seed placement and homes
     - brings flat_w02, w04, w11, full_w04, loses flat_w03, w09, w10,
       full_w09
     - brings full_w01, loses flat_w08, w10, full_w00, reuse_w02
     - loses flat_w02, w05, w08, w10, full_w00, w05
   * - carried rows: no seed row leaves its cluster
     - brings flat_w02, full_w06, loses flat_w10, full_w03
     - brings both
     - brings flat_w06
   * - hub keys: seed levels expand every key
     - none
     - none
     - none
   * - loads of the gains: the state after the batch before, not six
       batches old
     - none, loses flat_w00
     - none
     - none
   * - commit order: single-row moves against exact loads
     - none, loses flat_w09
     - brings full_w01
     - none
   * - pass order: each round's row pass before its key pass
     - brings full_w00, loses flat_w03, flat_w09
     - none
     - brings flat_w06, loses full_w00

The seed was the main cause. Most keys got their home in the first seed
level from the carried rows, on clusters that had already reached their
share, so later levels placed almost no rows, and 92 to 206 of the 256
rows of a flat or full window went to the leftover pass, which ignores
keys (column left of ``uc3ref --change seed_homes_once``). Homing keys on
open clusters only (section 6.2) left 25 to 53 rows to the leftover
pass and brought 6 of the 8 windows to the target. The loads of the
gains, the commit order and the pass order each move single windows
either way, and the hub keys none.

Three attempts were made at the seed key rule. The first homed on open
clusters only the keys without a home and met the target in 25 of 34
windows, measured on a version of the reference that was not kept,
because keys homed in the first level stayed on clusters that then
filled. The second also took keys whose home has closed and met 32 of
34. The third, the present rule, weights each open cluster's rows of the
key by the load that the cluster has left to SHARE, and with the slack
of section 8.3 meets 33 of 34. Its gain is mostly under a deadline
(table above). In flat_w06, the window left, the seed rule of section
6.1 moves carried seed rows to the clusters with the least room, and the
passes end 21.6 below F_model. Keeping carried seed rows on their
cluster meets it in the table above, but as the rule of the passes it
meets 32 of 34 without a budget (``uc3ref --change carried_stay``) and
27 of 34 at the floor, so it was not taken. Single-row moves meet 34 of
34 (``uc3ref --change sequential``) and cannot be built at N rows per
cycle.

The same weight in the seed row pass (a row goes to the cluster with the
largest H_j x (SHARE - L'_j), ``--change seed_row_weight``) meets 34 of
34 without a budget, 30 of 34 at the floor and 36 / 35 / 39 on the 40
windows per tensor at the floor (40 / 37 / 40 with two levels and four
passes). It was built and placed every window of ``make test-part`` and
``make test-part-2cl`` exactly, but the two-cluster DR-23 check failed,
because the deadline of dr23_heavy_2 equalled the busiest cluster's
(2,122 cycles). The heavy row of that case (150 of 512 nonzeros) lies
below the mean load, so the case shows the rule only while the partition
leaves the clusters unequal. With a heavy row of 320 the deadline of
dr23_heavy_2 again equalled the busiest cluster's (2,510 cycles), and
the cause was not examined further. The weight was not kept, so that the
directed case stays as it is.

The table below gives C_MOVE for the moved-row cases on the present RTL.

.. list-table::
   :header-rows: 1

   * - Case (``make top-small-NAME``)
     - C_MOVE
     - Model moves
     - Check
   * - move_fp32_k511_ccap_lowbal_seed1
     - 23
     - 23
     - bounds (3 of 6 windows exactly predicted)
   * - move_fp32_k511_mixed_lowbal_seed1
     - 12
     - 12
     - bounds (2 of 6 windows exactly predicted)
   * - move_fp32_k511_ccap_bounce_seed1
     - 16
     - 16
     - bounds (1 of 6 windows exactly predicted)
   * - move_fp32_k511_ccap_lowcap_seed1
     - 0
     - 0
     - exact
   * - move_fp32_k511_ccap_budget0_seed1
     - 0
     - 0
     - exact

The synthesis row of dsk_part_pass at the layout size is of earlier RTL,
as the row says, and has not been repeated.

The table below gives the mean phase cycles per window of the
``make test-part-uc3`` sample, before the scatter lane queues, the
banked assignment table, the seed and leftover rules and the deadline
test of section 9, after them, and now, with the bank-queue scatter, the
row load queue, the overlap of section 1 and the deadline and hand-over
rules of section 9. The build and scatter
columns count the cycles in which the lanes wait (section 1). Taken to
offer counts from the lanes' take before the overlap and from the
engine's intake now. The leftover column now includes the registered
sums of ``dsk_part_out``.

.. list-table::
   :header-rows: 1

   * - Windows
     - Build
     - Scatter
     - Seed
     - Leftover
     - Refine
     - Output
     - Taken to offer
     - TD
   * - flat, before
     - 172
     - 223
     - 158
     - 69
     - 146
     - 163
     - 933
     - 392
   * - flat, after
     - 132
     - 124
     - 179
     - 78
     - 146
     - 167
     - 828
     - 393
   * - full, before
     - 191
     - 333
     - 373
     - 69
     - 206
     - 163
     - 1,336
     - 791
   * - full, after
     - 138
     - 184
     - 273
     - 81
     - 206
     - 170
     - 1,053
     - 775
   * - reuse, before
     - 273
     - 971
     - 792
     - 61
     - 524
     - 160
     - 2,782
     - 1,668
   * - reuse, after
     - 151
     - 513
     - 593
     - 64
     - 524
     - 162
     - 2,008
     - 1,496
   * - DR-20, before
     - 73
     - 492
     - 722
     - 76
     - 279
     - 152
     - 1,795
     - 1,065
   * - DR-20, after
     - 71
     - 262
     - 322
     - 104
     - 279
     - 181
     - 1,221
     - 764
   * - flat, now
     - 10
     - 58
     - 179
     - 119
     - 146
     - 167
     - 741
     - 259
   * - full, now
     - 22
     - 82
     - 270
     - 125
     - 206
     - 170
     - 927
     - 481
   * - reuse, now
     - 33
     - 269
     - 593
     - 95
     - 524
     - 162
     - 1,679
     - 941
   * - DR-20, now
     - 36
     - 147
     - 322
     - 171
     - 279
     - 181
     - 1,139
     - 567

The table below gives the mean work of the build engine and of the row
load per window of the same run, against the figures of section 5 of the
architecture (``make test-part-uc3``, lines of the testbench log). Of
the 40 windows, 18 are taken while the lanes hold the window before. In
the other 20, and in the reuse windows, the window before has left the
lanes by the time the testbench has filled the next one.

.. list-table::
   :header-rows: 1

   * - Windows
     - Prefix sums
     - ceil(max(R, K) / N)
     - Scatter
     - ceil(W / N)
     - Row load
     - ceil(R / N)
   * - flat
     - 34
     - 32
     - 72.5 (10 to 12 above)
     - 61.8
     - 42.3 (36 to 44)
     - 32
   * - full
     - 34
     - 32
     - 102.9 (10 to 14 above)
     - 91.3
     - 44.2 (36 to 48)
     - 32
   * - reuse
     - 31.1
     - 29
     - 267.4 (15 to 20 above)
     - 250
     - 48.8 (33 to 54)
     - 28.8
   * - DR-20
     - 34
     - 32
     - 145.3 (14 to 21 above)
     - 128
     - 36.8
     - 32

14 Known limitations
====================

Every window of the flat, full and reuse tensors ends refinement on the
deadline after the floor round (``make test-part-uc3`` prints the phase
cycles, rounds, deadline and stop code of every window). Build, scatter,
seed and leftover take 326 to 1,197 cycles, against deadlines of 224 to
1,634 (0 for the first window of a job), so no window of the sample has
time for a second round before TD. The deadline of section 9.1 is taken
from the first cluster to run out of work, so it is earlier than the
busiest cluster's. The passes meet the objective in 33 of the 34 windows
without a budget (section 13.1) and in 28 under the deadline.
``part_windows.py rounds`` on the results of ``make test-part-uc3``
gives the objective of the unit's seed and of one to three rounds from
it per window. Of the six windows missed, flat_w07 needs a second round,
full_w00 and reuse_w00 (the first windows of their jobs, deadline 0)
need three and two, and flat_w04, flat_w09 and full_w01 do not reach the
target in ten rounds from their one-level seed.

The row load takes R / N plus 4 to 25 cycles on the windows of
``make test-part-uc3``, the most on the reuse windows, whose words carry
up to N carried rows each. Each assignment bank serves one lookup per
cycle, so a run of words whose carried rows crowd into a few banks fills
the queue of four words and holds back the reads. An assignment table
replicated per lane (98,304 bits of flops at N = 8, against 12,288
banked) would remove the wait. The row load follows the lanes' take, so
these cycles are not hidden by the overlap.

The scatter takes W / N plus 10 to 21 cycles on those windows. The bank
queues of 2N records fill when the positions of a few words crowd into
one bank, and the last words drain after the record reads end. The
start replicas cost 360,448 bits of RAM at N = 8, eight times the
banked tables that they replace. ``dsk_part_build`` has been
synthesized with them only in the layout configuration (section 13).

Each seed level still costs two passes. The key pass of the next level
and the row pass of the current one could run together only with a
second pass engine.

The gain pipeline still has two multipliers per lane and target (128 at
N = 8, section 8.5), which makes the unit large.

The lanes take a waiting window only when the older window's result has
been taken on ``o_out``, which is the hand-over of the present stop
rules. The engine's work is hidden only when the older window leaves
the lanes later than the newer window's scatter ends.

The row-pass gains use loads six batches old (section 8.3). The slack
lets a move commit while the loads stay within what its lagged gain pays
for, but a row whose best target changed in the meantime is still sent
to its lagged best target, where the model would have chosen another.
The passes without a budget miss the objective target in 1 of the 34
sample windows (section 13.1).

The balance limit holds in 1 of the 6 DR-20 windows of ``make
test-part-uc3`` (worst 1.180), against 6 of 6 (worst 1.117) before the
slack and the seed key weight, while the objective now holds in all 6.
The first window, hot_rows_0, reaches F = 41.7 against -74.0 before, its
round moving light rows onto the clusters of their hot rows up to
CAPLOAD. It leaves 13 to 22 rows of room in the next window on the
clusters that the hot rows then move to, against 6 to 14 before. The 256
rows of each later window fill the row room of every cluster exactly, so
the leftover pass gives those clusters that many light rows beside their
hot row, and they end 9 to 18% above the mean. At the reset weights no
refinement move of a light row off them gains (no candidate in the
round), because it cuts more edge weight than it gains in balance.

On the full and flat tensors, whose MAC busy is bound by the read port,
MAC busy follows the C merges that the partition causes. Earlier rule
changes of this unit moved it from 0.486 and 0.304 to 0.471 and 0.296,
the graph-copy overlap and the deadline rules to 0.467 and 0.293, and
the slack and the seed key weight to 0.463 and 0.291 with 436 and 410
more C merges (``make uc3-report``). The hardware moves about twice as many rows as the model
(C_MOVE 682 and 967 against 335 and 402). On the sample of
``make test-part-uc3``, run with one seed level and one refinement
round, the seed rule of section 6.1 moves 28 carried seed rows in the 12
flat windows and 38 in the 12 full ones, against none when carried seed
rows stay, so that rule adds most of the moves. With carried seed rows
kept, the reference at the same floor meets the objective in 9 flat and
9 full windows, against 9 and 10 (``uc3ref --levels 1 --passes 2``,
with and without ``--change carried_stay``).

The top-level testbench does not report the phase cycles of dsk_part,
so the phases of the reuse tensor's windows at the top level were
measured in the unit testbench only.
