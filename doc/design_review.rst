====================================
Doeskin-SpTC design review findings
====================================

1 Findings
==========

The plan of the architecture was reviewed against the requirements before
design work began, by working concrete cases through it: operations that
meet on one piece of state, full queues, errors and resets in mid-operation,
and the stage budgets. A second review of the plan followed with the cases
R-01 to R-05, and a review of the revised plan (resident rows, C-row
level, movable carried rows, per-cluster walks, forwarding across the
adder) with the cases DR-14 to DR-18, and a review of the parallel
partitioner (lanes on a graph copy, no record array in dsk_window, layout
by unit and submodule) with the cases DR-19 to DR-22, and a review of
the partitioner's deadline and hand-over (a read-port bound, build
overlapped with refinement, passes that reach the model without a
budget) with the cases DR-23 to DR-27. The table lists every finding with
its severity, the fix adopted (or the reason there is none) and the test
or run that covers it, by its make target. A figure is of the present
RTL unless the row names another. A row whose covering test does not
exist yet says so.

.. list-table::
   :header-rows: 1
   :widths: 6 34 10 28 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-01
     - Job 1 (FP32, k = 128) leaves contraction key 7 in the row-cache tags.
       Job 2 (BF16, k = 20, another B) hits it and reads the old row with the
       old slot size. The same happens to the output-key probe and to
       coordinate read-ahead left over from an abort.
     - Data corruption
     - The row-cache tags carry the job generation, which advances at every
       job start. The window key tables carry a per-window epoch, which also
       separates jobs, and dsk_sched empties its resident rows and key index
       at job start and flush. Everything else that belongs to a job is
       flushed at job start and after an error or abort.
     - ``make test-rowcache``, group back-to-back jobs (new k, format and B
       base, reused generation); top-level cases ring_mixed_shared_keys
       (back-to-back jobs with different k, format and B base sharing keys)
       and abort_traffic (abort, resume, a job that must match the model),
       both ``make top-NAME`` in ``make test``.
   * - DR-02
     - A window buffer is released and refilled while a cluster still has
       rows of that window waiting to drain. The drain looks its output key
       up by row id in the reused buffer and merges into the wrong C row.
     - Data corruption
     - Nothing reads a released buffer. Every DRAIN operation carries its
       output key and window number from the scheduler's resident-row table.
     - ``make test-sched``, which checks that every DRAIN carries the output
       key and latest window of its row; top-level case
       fp32_order3_c1_k128_backlog (several windows at k = 128 behind a slow
       memory, ``make top-NAME`` in ``make test``).
   * - DR-03
     - Row r is in windows 1 and 3 on different clusters. The drain of
       window 3 merges before the drain of window 1, or their read-add-write
       sequences overlap and one update is lost.
     - Data corruption
     - Every drain carries the first window f of its partial row, and
       dsk_acc offers it to dsk_wb only after every cluster has passed
       MARK(f - 1). The drain of an earlier partial always precedes
       MARK(f - 1) on its cluster. dsk_wb takes drains in that order and
       starts a row's merge only after every earlier merge of the same
       output key has its write response, by tickets per hashed order
       bucket.
     - ``make test-wb``: moved and evicted rows, skewed clusters and
       200-cycle memory, 188 and 130 merges of which 86 and 24 overlap an
       earlier merge of their row, 0 errors. ``make test-acc``, group
       first-window rule. Bounded proofs ``make formal-wb-order`` (depth 33,
       the second merge write of a row reached at step 32 by its reach task,
       outside ``make formal-ci``) and ``make formal-wb-mem`` (depth 26, and
       24 in ``make formal-ci``). Top-level cases fp32_order3_c1_k512_recur
       and fp32_order3_c1_k128_backlog in ``make test``, and the traced
       resident cases, whose every C write must hold C_in plus a growing
       prefix of window sums.
   * - DR-04
     - Single-port key and slot arrays cannot take one lookup, one insert and
       the use count-down in one cycle. A key repeated two cycles later misses
       the pending insert and gets a second id, which splits one C row over
       two clusters.
     - Wrong results
     - Hash sub-tables are 1R1W with forwarding over the whole lookup-to-write
       depth. Slot state is 1R1W and banked. Remaining uses are counted down
       through per-cluster event queues. Victims come from a queue in death
       order.
     - ``make test-window``, group keys repeated at distance 1 to 8; ``make
       test-rowcache``, group use counting (last uses of every cluster in one
       cycle); top-level case keys_repeat_distance in ``make test`` (both
       builds); bounded proof ``make formal-part-owner`` (one owner per row,
       depth 79).
   * - DR-05
     - A dot2 or dot4 group padded with a zero value multiplies 0 by an
       infinite B element, so 2 x inf + 0 x inf gives NaN where the reference
       gives inf.
     - Wrong results
     - Every operation carries a valid bit per product, and an invalid product
       contributes exactly +0 and reads no B row.
     - ``make test-pe-cluster``, whose invalid products point at a B row of
       infinities; top-level cases bf16_order3_c0_k17_special_odd and
       int8_order3_c0_k17_special_odd in ``make test``, and
       e4m3_order3_c0_k17_special_odd and e5m2_order3_c0_k17_special_odd by
       ``make top-NAME`` outside it.
   * - DR-06
     - At k = 512 in FP32, windows of 128 B rows each: W1 uses rows 0 to 127,
       W2 rows 128 to 255, W3 rows 0 to 127. W3 pins the resident rows of W1,
       W2 finds no victim, and clusters waiting on W2 never free anything.
     - Deadlock
     - Slots go to the oldest window first. A younger window starts to claim
       slots only when the oldest window has a slot for every row, so the
       oldest window never waits on a younger window's claim. The rule that
       lets the oldest window evict a row claimed by a younger window is not
       built, because no such claim exists while the oldest window still
       needs slots (dsk_rowcache notes, section 4).
     - ``make test-rowcache``, group capacity k=512 (alternating row sets, no
       deadlock); top-level case fp32_order3_c0_k512_altkeys in ``make
       test``.
   * - DR-07
     - Nine heavy rows and a balance cap that only eight fit under: the ninth
       row is never placed and its nonzeros never issue. A window with one
       output row cannot supply eight seed rows.
     - Hang or lost data
     - Every row is placed. The cap is a goal, and a row that fits under no
       cap goes to the least-loaded cluster with accumulator room. The seed
       uses min(rows, N_CLUSTERS) seed rows.
     - ``make test-part`` and ``make test-part-2cl``: windows
       single_row_keys, single_row_one_key and single_row_carried (one row
       that fits under no cap), dr23_heavy_0 to dr23_heavy_2 (a row of 600
       nonzeros in 2,048, against a cap of 294) and heavy_light_0 to
       heavy_light_2, every row checked to have a cluster and placed as the
       pass reference; the assertion a_all_placed of dsk_part; bounded proof
       ``make formal-part-owner`` at depth 79 (passed with its reach task on
       the present dsk_part, outside ``make formal-ci``).
   * - DR-08
     - With two buffers busy through compute, the window period is
       (fill + partition + compute) / 2, which caps MAC busy near 72% for full
       windows at k = 128 and near 58% for early-closing windows.
     - Missed target
     - Scheduling copies each cluster's operations into its own queue and
       releases the buffer. At most two windows are on the compute side.
     - ``make perf`` on the three throughput tensors, reported with the idle
       split and, per window, the window sizes of ``make uc3-report``. MAC
       busy 0.464, 0.287 and 0.925 on commit 99cf13e, with IDLE_WINDOW of
       670, 678 and 691 cycles per cluster, a small part of each run, so
       the period is not set by the window pipeline (0.463, 0.291 and
       0.926 in commit 17fd49a).
   * - DR-09
     - A BFS seed over a full window walks 4,096 chain entries with one read
       per cycle, and a hub key of about 1,200 nonzeros alone takes 1,200
       cycles.
     - Missed budget
     - dsk_part works in N_CLUSTERS lanes on its own copy of the window, kept
       as row runs and key runs, and every pass over edges reads N_CLUSTERS
       run entries per cycle through replicated placement and home tables,
       one read per lane per cycle. A seed level is one key pass and one row
       pass of ceil(W / N_CLUSTERS) + 10 or 11 cycles each. Keys of degree
       above WINDOW_NNZ / N_CLUSTERS are not expanded.
     - ``make test-part``: windows hub_keys_0 to hub_keys_2 (three keys above
       WINDOW_NNZ / N_CLUSTERS carry three quarters of 2,048 nonzeros) placed
       exactly as the pass reference, which does not expand those keys, with
       a seed phase of 577 and 578 cycles for one level at 7.70 edges per
       cycle. The cycle counts are printed for every window and checked
       against no bound, because the seed now ends by the deadline of DR-23.
   * - DR-10
     - Eight merge-buffer rows, each held about 226 cycles, give 0.035 rows
       per cycle against about 0.09 needed, capping MAC busy near 25%.
     - Missed target
     - A 512-line merge buffer allocated by line, an entry freed when its
       write burst has been sent.
     - ``make test-wb`` at k = 128 and 200-cycle latency: at most 39 rows in
       flight (mean 34.0) and 0.110 merges per cycle, against at least 32 and
       0.09.
   * - DR-11
     - The two-cluster layout configuration is about 290,000 cells, which
       needs far more than 24 GB and ten hours to route whole.
     - Layout cannot finish
     - The layout runs unit by unit from one config and SDC, with dsk_pe laid
       out as its lane and its cluster front end.
     - ``make pnr-UNIT`` per unit or submodule (layout table of the README).
       dsk_cmd and dsk_pe_lane met every layout figure on earlier RTL, and
       dsk_axi_rd, dsk_coord_mul, dsk_coord_sum, dsk_part_build,
       dsk_part_pass (on the first form of its boundary fix), dsk_part_hist,
       dsk_part_tables, dsk_sched_keys and dsk_wb_fadd met them.
       dsk_part_fill missed BC hold by 0.1 ps, dsk_window, dsk_window_table,
       dsk_part_out and dsk_rowcache_slots missed after two attempts, and the
       other submodules, the cluster front end of dsk_pe among them, were not
       laid out (known issue).
   * - DR-12
     - Full write strobes at k = 1 overwrite 15 words of row padding.
     - Data corruption outside C
     - Byte strobes on partial beats, so writes cover exactly k words.
     - ``make test-wb``, jobs FP32 k=1, FP32 k=20 and INT32 k=20 with guard
       words in the row padding; top-level cases fp32_order3_c1_k1_guard
       (both builds) and fp32_order3_c1_k20_guard in ``make test``.
   * - DR-13
     - A product below the smallest FP32 subnormal (2^-80 x 2^-80 in BF16)
       rounds to 0, and no FP32 result can meet a purely relative bound.
     - Requirements conflict
     - Known issue. For elements whose exact value lies below the smallest
       FP32 normal number only, the check allows 2^-150 per rounding. A
       threshold at the smallest subnormal is too narrow, because a correctly
       rounded result in the subnormal range has an absolute error of up to
       2^-150 and fails a relative bound.
     - ``make model-selftest`` (207 checks, among them that the bound of a
       product of 2^-160 x 2^-160 allows 2^-150 per term); top-level case
       bf16_order3_c0_k16_underflow in ``make test`` and
       fp32_order3_c0_k16_subnormal by ``make top-NAME``.
   * - R-01
     - Row R is in windows w and w + 1. Window w + 1 fills while w is still
       partitioning, so a lookup in the scheduler's resident-row table misses
       and R is placed on another cluster as a new row. Both partial rows
       drain, and the merge of w + 1 can reach memory before that of w.
     - Data corruption (order)
     - Fixed in the plan: during fill, every new output key is looked up in
       the previous window's own output-key table, which stays readable
       because a buffer is refilled only after the window after it has
       closed. Carry-over no longer depends on partition or schedule progress.
     - dsk_window unit test of carry flags with early and late release;
       dsk_sched unit test of carried rows keeping their slot.
   * - R-02
     - After reset, or after the generation tag wraps, a table entry written
       long ago carries a tag value that is current again, so a stale B row
       or row id is used.
     - Data corruption
     - Tag-carrying tables are swept after reset before the first job
       (STATUS.INIT), and a tag value is never reused while a stale entry with
       it can remain.
     - dsk_window unit test with a narrow tag and wrap; dsk_rowcache unit
       test of reset with changed B data; top-level reset case.
   * - R-03
     - With 128 output rows recurring in every window, every row is pinned
       after the first window, and load variation alone exceeds the 1.15
       balance limit in a few windows of a throughput tensor.
     - Missed target
     - Carried and resident rows may move when the gain exceeds
       PART_MOVE_COST. The old partial drains from the old cluster's
       leaving list, and the first-window rule of DR-03 keeps the merges in
       order. The balance limit is still missed in some windows at the
       reset registers, by the model too (known issue).
     - dsk_part unit test group "carried rows that move"; top-level case
       resident_moved_row; test-part-uc3 (known issue).
   * - R-04
     - A buffer stays busy through fill, partition and schedule. With
       scheduling at one nonzero per cycle, a full window at k = 128 gives a
       period of (2048 + 1600 + 2048) / 2 = 2848 cycles for 2048 cycles of
       compute, a ceiling of 72% MAC busy before memory stalls, and about 64%
       for windows closing at 1,400 nonzeros.
     - Missed target
     - dsk_sched keeps a banked copy of the window records, filled from a
       tap of dsk_window's record writes during fill, and walks every
       cluster's rows in parallel at up to one nonzero per cycle each.
     - dsk_sched unit test test-sched-throughput; IDLE_WINDOW on the
       throughput tensors.
   * - R-05
     - Only the engine is reset while 64 reads and half a write burst are
       outstanding. A late response with a reused ID is taken as new data,
       and the memory waits for the rest of the old burst.
     - Undefined behaviour at the port
     - The interface specification now states that i_rst_n may be asserted
       with AXI transactions outstanding only when the interconnect is reset
       with it or an isolator completes and drops the old transactions.
     - Top-level case reset_traffic, with the memory model behind an
       isolator.
   * - DR-14
     - Row X, last used two windows back, is found resident on cluster 3
       slot 17 while window N + 1 fills. Window N is scheduled later and
       evicts X to open row Y in slot 17, and the operations of N + 1 for X
       add into Y. In the mirror case a row of N and N + 1 is not allocated
       yet when N + 1 fills, so it gets two untracked partials.
     - Data corruption
     - A lookup at partition time is an affinity only and reserves nothing.
       Rows of the previous window are carried by its partition. The
       schedule walk confirms residency by output key at slot allocation
       and opens a new slot when the row has gone.
     - ``make test-sched``, job eviction, which fails unless a row found
       resident at partition has been evicted before its walk, and checks in
       every job that no slot is owned by two live rows; top-level cases
       resident_evict_return_k512 (both builds, in ``make test``) and
       resident_evict_return_k128 (traced, ``make top-NAME``).
   * - DR-15
     - Window N + 1 moves carried row X from cluster 0 to 1. The old partial
       drains only on slot demand, cluster 0 never needs a slot, and the new
       partial's drain waits on it forever.
     - Hang
     - A moved row is written to the old cluster's leaving list and drains
       at the start of that cluster's section of N + 1, ahead of
       MARK(N).
     - ``make test-part`` (leaving lists read back in every window); ``make
       test-sched``, which checks that a leaving row drains before MARK;
       top-level case resident_moved_row in ``make test`` (both builds).
   * - DR-16
     - At k = 128 (R = 64) a seed region capped only by its work share takes
       about 210 light rows onto one cluster, and the walk waits for slots
       held by the same compute-side window forever.
     - Hang
     - Every placement step, seed regions included, respects each cluster's
       row room, c_rows_cap minus the rows of the previous window on that
       cluster.
     - ``make test-part`` and ``make test-part-2cl``: windows heavy_light_0
       to heavy_light_2 and hot_rows_0 to hot_rows_5, and the check of every
       window that no cluster takes more rows than its room; the assertion
       a_room of dsk_part_state; top-level cases rows_light_k128 (``make
       top-NAME``) and hot_rows_k128 (``make top-small-NAME``), both in
       ``make test``.
   * - DR-17
     - At k = 1 (R = 512) two compute-side windows of 2,048 distinct rows fill
       every slot, and a resident-row index with one entry per slot has a
       full set for some key, so allocation waits forever or overwrites a
       live entry.
     - Hang or data corruption
     - The resident-row index of each cluster has twice as many entries as
       slots, d-left hashed. A row whose key finds a full set is opened
       unindexed and drains in the section after its window, so allocation
       never waits on the index.
     - ``make test-sched``, job one index set (output keys forced into one
       set pair); top-level case resident_own_rows_k1 (``make
       top-small-NAME`` in ``make test``).
   * - DR-18
     - A window closing on C rows after 384 nonzeros needs 384 + 256 + 512 +
       48 = 1,200 cycles of fill, seed, refinement and schedule against two
       compute times of 768, capping MAC busy near 64% from that alone.
     - Missed target
     - Built as revised by DR-21 and DR-23. A seed level after the first and
       a refinement pass start only when they can end by the window's
       deadline TD, which comes from the work queued per cluster (dsk_part
       notes, section 9), and PART_BUDGET only caps the refinement. The first
       seed level and the first round always run.
     - ``make test-part`` checks every window's TD against the reference of
       the notes' formula and its stop code against the pass reference, and
       prints each window's phase cycles. On the 40 windows of ``make
       test-part-uc3`` build, scatter, seed and leftover take 326 to 1,197
       cycles against TD of 224 to 1,634 (0 for the first window of a job),
       so every window stops on its deadline after the first round. Every
       top-level case checks that TD is a lower bound on the clusters' need.
       No test checks that a deadline stop comes at the first pass end where
       the rule holds, because the check takes a deadline code at any pass
       end after the first round (known issue).
   * - DR-19
     - k = 128 FP32, a window of 384 nonzeros on 256 rows. The resident-row
       key index opens one row per cycle for all clusters, so the schedule
       takes at least 256 cycles instead of 48, and with load, scatter, seed
       and output the window overruns its allowance before any refinement.
       At k = 16 with 2,048 distinct rows the schedule alone takes 2,048
       cycles.
     - Missed target
     - Rows open at up to N_CLUSTERS per cycle. Each cluster reads its own
       list port of dsk_part, reads the row's output key and latest record
       from dsk_sched's own row table (written from the tap, banked by row
       id, two lanes per cluster) and looks the row up in its own bank of
       the resident-row key index. The index is banked by cluster instead
       of by key hash, so no bank is shared between walkers, and the
       directory reads a second copy of each bank. dsk_window's row-info
       port is removed. The key list reads two keys per cycle and the row
       cache keeps its own copy of it, so the release no longer waits on
       slot allocation and the key list of K keys ends after about
       K / 2 + 5 cycles.
     - ``make test-sched-rows`` on the present RTL: windows of 2,048
       one-nonzero rows at k = 1 and k = 16 are released after 283 cycles,
       the 256-row windows of 2,048 and 384 nonzeros after 288 and 78, 2,048
       rows dealt to the clusters at random after 295 and a window of 512
       keys at k = 128 after 288, against targets of 304, 304, 304, 96, 304
       and 304. Top-level cases rows_one_nnz_k1 and rows_one_nnz_k16 (``make
       top-small-NAME`` in ``make test``), rows_one_nnz_int8_k1 and
       rows_one_nnz_bf16_k16 (``make top-NAME``) check the results of
       consecutive full windows of one-nonzero rows.
   * - DR-20
     - k = 128 (64 rows per cluster), four hot rows of 120 nonzeros recur
       in every window with 252 light rows. The light clusters of the
       previous window have little room, the hot rows stay on their
       clusters, the light rows pile beside them (about 1.77 x mean), and
       the pattern flips each window.
     - Missed target
     - Seed rows are the heaviest rows, carried rows included, and take
       the clusters with the least room. A carried or directory-hit seed
       row leaves its cluster for that target when the target has less
       room left, stays within the work share with the row, and
       2 x LAMBDA_B x D x D exceeds PART_MOVE_COST. The leftover pass
       fills clusters below the work share first, so light rows no longer
       go one to every cluster.
     - ``make test-part``: windows hot_rows_0 to hot_rows_5, placed exactly
       as the pass reference, busiest cluster 1.102 to 1.148 of the mean.
       ``make test-part-uc3`` (known issue) on the present RTL: objective in
       6 of the 6 DR-20 windows, balance in 1 of 6 (worst 1.180). Top-level
       cases hot_rows_k128 (``make top-small-NAME`` in ``make test``) and
       hot_rows_k128_slowmem check the results of six such windows.
   * - DR-21
     - Window N closes at 1,024 nonzeros and N + 1 at 384. A deadline taken
       from N's own size holds the lanes until about 770 cycles after N + 1
       opens, so N + 1 gets no seed and no refinement although the clusters
       need it about 2,000 cycles later. The last window of a job is
       starved the same way.
     - Missed target
     - Built as revised by DR-23 and DR-24. The deadline comes from the
       compute work queued ahead, counted per cluster from the operations
       handed to dsk_pe. A closed window is built and scattered while the
       older window refines, and the older window keeps the lanes until its
       deadline or a round without gain, handing them over at a pass end only
       when the waiting window would otherwise be short of time. The last
       window of a job keeps its deadline and refines past it only while no
       cluster waits.
     - ``make test-part``: windows backlog_0 to backlog_2, long_short_0 to
       long_short_3 and last_of_job. The long windows keep the lanes to their
       deadline, the short windows long_short_1 and long_short_3 still get 6
       and 5 seed levels and one round, and last_of_job stops on its deadline
       after one round with a cluster waiting. Top-level cases
       long_short_k128 (``make top-small-NAME`` in ``make test``) and
       long_short_k128_slowmem check the results of such a job.
   * - DR-22
     - The schedule record copy was to be banked by cluster, but a record's
       cluster is unknown when the tap writes it, and 2,048 nonzeros on one
       row would overflow a cluster bank.
     - Cannot be built
     - dsk_sched banks its record copy by arrival index (2 x N_CLUSTERS
       banks), writes each record once with the link to the previous
       record of its row and a mark on the row's first record, and walks
       each row from its latest record to the marked one, with two record
       read ports per cluster. The row table of DR-19 is banked by row id
       for the same reason.
     - ``make test-sched``, job one output row: windows of 2,048 nonzeros on
       one row at product size, each nonzero issued exactly once, scheduled
       in 6,165 to 6,167 cycles; top-level cases onerow_window_nnz_k16 (both
       builds, in ``make test``), onerow_window_nnz_bf16_k20 and
       onerow_window_nnz_int8_k512.
   * - DR-23
     - k = 128 FP32, window N has a 600-nonzero row on cluster 0 and about
       207 nonzeros on each other cluster. A deadline taken from the
       busiest cluster lets window N + 1 refine until about 4,480 cycles
       after N - 1 ends, while clusters 1 to 7 finish N after 1,656 cycles
       and then idle for about 2,800 cycles each.
     - Missed target (MAC busy)
     - The deadline is the time at which the first cluster runs out of queued
       work, and never earlier than the time at which the last cluster
       finishes the oldest compute-side window. dsk_part keeps the products
       queued per cluster for each compute-side window from its own loads and
       the issue counts of dsk_pe (dsk_part notes, section 9.1). Each
       cluster's bound is its compute bound. The read port enters only
       through the floor of the B lines owed to the oldest window (DR-25),
       and no per-cluster read-port bound is built.
     - ``make test-part``: windows dr23_heavy_1 and dr23_heavy_2 get
       deadlines of 746 and 1,570 cycles against 3,914 and 4,362 from the
       busiest cluster, each equal to the reference of the notes' formula
       (two-cluster build, ``make test-part-2cl``: 1,554 and 2,074).
       Top-level case heavy_row_window_k128 (``make uc3-idle``) prints the
       active cycles of each cluster by state, 778 cycles of IDLE_WINDOW on
       every cluster against 2,474 with the busiest cluster's deadline, on
       the RTL before the victim queue of dsk_sched.
   * - DR-24
     - Steady state at k = 128: window N closes about 3,700 cycles before
       the clusters need it and N + 1 closes about 550 cycles later. Under
       the hand-over rule N stops at the end of its scatter or seed and is
       handed over unrefined, although N + 1 cannot be scheduled before N.
       The last window of a job refined past its deadline while every
       cluster waited.
     - Missed target
     - The older window keeps the lanes until its deadline or a round
       without gain, and hands them over at the end of a pass only when
       the waiting window would otherwise be short of its load, seed and
       one round. The last window of a job keeps its deadline and refines
       past it only while no cluster waits. A closed window's build and
       scatter run in the second buffer of the graph copy while the older
       window refines, and the hand-over test counts only the part of that
       work that the build engine has not yet done.
     - dsk_part unit windows dr24_long_0 and dr24_long_1 (no hand-over
       while the short window has time), dr24_short_0 and dr24_short_1,
       dr24_last_queue, dr24_last_held (refines past its deadline while no
       cluster waits) and dr24_last_waits (stops at the deadline with every
       cluster waiting) in ``make test-part``, with rounds and stop codes.
       dr24_hand_early_older (hand-over after the first round) and
       dr24_hand_built_older (keeps the lanes while the held window, built
       and scattered, still has time, hand-over one pass later) in
       ``make test-part`` and ``make test-part-2cl``, with the hand-over
       test recomputed by the check at every pass end that has a waiting
       window. stop_held, flush_held and reset_held drop a held window and
       the refining one before it. long_short_1 and long_short_3 exercise
       the build of a short window during the long window's refinement.
   * - DR-25
     - Windows N - 1 and N each have 350 distinct keys, 200 of them shared
       and not resident. A bound that counts each window's missing keys
       counts 4,800 beats where the port carries 3,200, so the deadline is
       about 700 cycles late. Merge reads that dsk_wb's merge buffer
       absorbs hold no cluster back.
     - Missed target
     - In the plan: the read-port bound counts each B row once across the
       windows ahead and only rows neither resident nor in flight, and
       C-merge reads are left out. Built: the floor of the deadline waits
       for the B lines that dsk_rowcache still owes the oldest
       compute-side window, those of its fetches and those of its rows
       that a probe of a tag-table copy, run ahead of the allocation walk
       once no other window can allocate first, has found certain to
       miss. A shared row is counted once, for the oldest window (dsk_part
       notes, section 9.1, dsk_rowcache notes, section 8.2). Not built:
       the per-cluster bound from the younger window's missing rows,
       which the probe reaches only once the older window has a slot for
       every row and which dsk_rowcache cannot attribute to clusters
       (known issue).
     - ``make test-part``: windows dr25_shared_0, dr25_shared_1 and dr25_port
       (350 keys per window, 200 shared, k = 128). The deadline of dr25_port
       is 2,311 cycles, set by the 256 lines fetched and 2,123 still to fetch
       for the first window, against 620 from the compute bound alone, and
       equals the check's reference; ``make test-part-2cl`` compares it with
       the reference only. ``make test-rowcache`` and ``make
       test-rowcache-2cl``, group lines still to fetch (the same sharing,
       each row once and only rows neither resident nor in flight, largest
       counts 2,608 and 648 lines in ``make test-rowcache``), and the check
       in every group that the count never exceeds the lines fetched later.
       IDLE_WINDOW per cluster by ``make uc3-idle`` and ``make perf``, equal
       with and without the floor on heavy_row_window_k128 and the three
       throughput tensors (the run without it on a copy with the owed lines
       tied to zero). The part that is not built has no test.
   * - DR-26
     - Loads 276 and 236, rows r1 and r2 of 24 nonzeros on the heavier
       cluster, neutral in cut. A batch decided against its starting loads
       moves both rows (loads 228 and 284), the next round moves both
       back, and no round is ever without gain.
     - Missed target, no termination
     - Every committed move raises the objective against the loads left
       by the earlier moves of its batch, so every round raises F and the
       passes end (dsk_part notes, section 8.3). dsk_part_pass asserts
       that no committed move has a non-positive gain.
     - ``make test-part`` and ``make test-part-2cl``: window dr26_neutral
       ends on no gain after four passes with one row moved. The reference
       check fails a window whose objective falls in a pass, and the
       reference self-test of ``make test-part`` runs the passes without a
       budget on every window of the use-case-3 sample, each of which ends
       (33 of 34 meet the objective).
   * - DR-27
     - F_model = 2 with 1,030 edges internal and 1,018 cut: one more cut
       edge fails the 90% target. A window with a 1,500-nonzero row has
       F_model near -25,600, and the 10% tolerance lets the hardware cut
       1,000 more edges.
     - Ill-conditioned acceptance
     - None in the target, which is the requirements' figure. The
       partition report prints F_hw, F_model and the objective of the
       model's own seed for every window, so these windows are visible.
     - ``make uc3-report`` on the three throughput tensors prints F_hw,
       F_model and F_seed per window (636 of 780 windows meet the objective
       on commit 99cf13e, known issue); ``make uc3-check`` runs
       the same report on three short cases.
