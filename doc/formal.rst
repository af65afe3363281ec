=====================================
Doeskin-SpTC formal proofs
=====================================

1 Design
========

Five units carry SymbiYosys proofs. Four are run at the formal size of
the architecture (a window of 16 nonzeros, two clusters, k = 4, one
accumulator line per row), and the coordinate stream of dsk_coord, which
has no window, is run at product parameters. Each proof has a harness
module that instantiates one unit, drives its inputs from free variables and
restricts them with assumptions to what the neighbouring units and the
memory system may do. The harness keeps a small reference record of
the traffic it has seen and states each property as an immediate
assertion or as a clocked ``assert property`` of one expression, the
forms that Yosys accepts. Yosys reads the design with ``read_slang``.
Every task starts from an arbitrary register state with reset asserted
in the first cycle. Every bounded task states its depth. A depth of N
checks steps 0 to N - 1. ``bmc3`` and ``btormc`` report a clocked
assertion or cover one step after the cycle whose values it samples,
with cycle 0 the reset cycle, so a depth of N checks the values of
cycles 0 to N - 2. This was seen by comparing their traces with a
Verilator simulation of the harness. ``smtbmc`` adds the step as
well: carry_reach reached c_carry_checked at step 131, and the
simulation has the read in cycle 130. The depths of dsk_part are set
with the step added. Step numbers in this document are those that sby
reports.

The engines are chosen per task. The proofs of dsk_axi and dsk_wb and
the cover tasks of those units use the ``smtbmc`` engine with the Yices
solver. The bounded proofs of dsk_part and dsk_sched use the ``bmc3``
engine of ABC on the bit-level model, which checked dsk_part to depth 70
in 571 s under load, where ``smtbmc`` stalled for more than 5 minutes
at a single step in the sixties. Before ABC the dsk_sched
script maps memories and cells and replaces undefined bits by free
inputs (``setundef -anyseq``), because the AIGER model takes no
undefined bits. This only adds behaviour. The reach tasks of dsk_part
use ``smtbmc`` with Yices on the word-level model. Their script maps
memories to registers and gives every register a zero initial value
(``memory_map`` and ``setundef -zero -init``), and their harness holds
every input that no cover needs free at one value (``FV_PIN``), so the
solver follows a single path. A zero state is one of the initial states
that the proofs start from, so a cover reached from it is reached in the
proof's environment. In this form carry_reach reached its cover at step
131 in about two minutes. The earlier free search, on a gate-level
model that took 17 minutes to build, had not finished step 131 after
42 minutes. The reach tasks of dsk_sched use ``btormc`` on
the word-level model. sched:cover and coord:cover use the
``btormc`` model checker of Boolector, and coord:idle is an unbounded
proof with the PDR engine of ABC.

A bounded proof can pass only because its depth ends before anything
that an assertion checks has happened. Every bounded proof therefore
names a reach task in ``formal/formal.mk``, a cover task of the same
``.sby`` file whose covers are the triggers of the proof's assertions
(for example a MAC operation leaving its queue for the issue-once rules).
The reach task runs after the proof at the proof's own depth, and sby
passes a cover task only when every cover is reached. The proof passes
only when both pass, and its result line names the reach task and its
status. No result is read from a log.

A reach task only has to show that its covers can be reached within the
depth, so it may search a narrower input space than its proof. The
reach tasks of dsk_part fix the PART registers other than PART_BUDGET
at their reset values (``FV_SHORT``) and follow one path
(``FV_PIN``): each buffer is filled once from the first cycle after
reset, every window is offered and its result taken at once, the row
capacity and c_lines are 1, no directory lookup hits, YIELD is clear,
and position 0 of a row list is read in every cycle with the first live
read kept. count_reach offers a window of one nonzero and reads cluster
0. owner_reach offers windows of two nonzeros in two rows, which the
seed places one on each cluster, and reads the clusters in turn
(``FV_PAIR``). carry_reach offers two windows of one nonzero, the
second carrying its row, and reads cluster 0 of the first window until
a read is kept and of the second after it (``FV_CARRY``). The cover
tasks of dsk_sched offer a first window of one or two nonzeros from the
first cycle after reset,
with every consumer ready (``FV_SHORT``). reach, bound_reach and
sched:cover offer no second window (``FV_ONE_WINDOW``), and second_reach
offers a second window of one nonzero as soon as the first is taken
(``FV_TWO_WINDOWS``).
The reach tasks of dsk_part and dsk_sched start their search at a later
step with the sby option ``skip``, because no cover lies before it and
the solver spends most of its time there. A step given for such a task
is the first step at or after the skip at which the cover was reached,
and the cover can lie earlier.

Each proof lives in its own folder under ``formal/`` with a harness
``fv_<name>.sv`` and a ``<name>.sby`` file. ``make formal`` runs every
task at its full depth in ``$(BUILD)/formal``, ``FORMAL_JOBS`` at a
time (one by default), the longest first. Each
task prints one line with its mode, depth, status and wall time as it
ends, and a summary lists every task in order. The target fails when
any task does not pass or leaves no status that can be read.
``make formal-<unit>-<task>`` (for example ``make formal-sched-bound``)
runs one task with its reach task. A task that times out or ends
undecided counts as failed. ``make formal-ci`` runs the tasks of
section 6 at their CI depths for CI.

2 Configurations
================

The table gives the parameters of each harness.

.. list-table::
   :header-rows: 1

   * - Harness
     - Unit
     - Parameters
     - Fixed inputs
   * - fv_axi
     - dsk_axi
     - N_IDS = 8, ROW_MIN_IDS = 2
     - i_stop = 0, i_flush = 0
   * - fv_wb
     - dsk_wb
     - N_CLUSTERS = 2, MERGE_LINES = 16, ENTRIES = 2,
       ORDER_BUCKETS = 2
     - c_lines = 1, k = 4, INT8 (INT32 merges), C base 0, C stride 64
       bytes, i_job_start = 0, i_stop = 0, i_flush = 0
   * - fv_part
     - dsk_part
     - N_CLUSTERS = 2, WINDOW_NNZ = 16
     - k = 4, PART_BUDGET = 0, i_issue_count = 0, i_owed_lines = 0,
       i_stop = 0, i_flush = 0, i_job_start = 0
   * - fv_sched
     - dsk_sched
     - N_CLUSTERS = 2, WINDOW_NNZ = 16, ACC_LINES = 8
     - FP32 (one product per operation), c_lines = 1, k = 4,
       c_rows_cap = 8, i_job_start = 0, i_stop = 0, i_flush = 0
   * - fv_coord
     - dsk_coord_stream
     - BEATS = 32, REQ_BEATS = 8 (the product stream of dsk_coord)
     - none

The AXI proofs use eight IDs rather than the four outstanding reads of
the formal size, so the ID pool runs dry later than at that size and
pool exhaustion is reached only near the end of the read proof's
depth, if at all. dsk_wb needs at least 16 merge lines because its
merge buffer has eight banks. The wb harness reads C as zero, so each
INT32 merge writes its partial back unchanged, and the partial carries
its first window in word 0. Its script maps the design to single-bit
cells before the proof, which removes the 15 data lanes that no
property reads. The fv_part harness holds PART_BUDGET at zero, so a
window goes from its leftover pass to its output without refinement
(section 5).

3 Properties and results
========================

The table lists every task with its property, depth and its latest
result. The dsk_axi, wb:order, wb:mem and coord results are of one
earlier run of ``make formal FORMAL_JOBS=2`` or of the CI run of
section 6, on RTL of those units unchanged since. The dsk_sched rows
are of the current dsk_sched (two keys per cycle in the key list, the
resident-row use word in RAM), run task by task with ``sby`` on the
task alone, at most two at a time, before the depth changes that each
row names. The results at the depths of the table are those of the
``make formal`` run of section 3.1. The runs were made on a shared
eight-core machine under a load of 13 to 15 (earlier runs saw 12 to
31), so the wall times are several times those of an idle machine.

.. list-table::
   :header-rows: 1

   * - Task
     - Property
     - Harness assertions
     - Engine
     - Depth
     - Result as run
   * - axi:read
     - ARVALID stays high with a stable payload until ARREADY. Every
       read burst stays in one 4 KiB page, has ARLEN 0 to 63, AxSIZE 6
       and INCR. A read ID is never reissued while its burst is
       outstanding.
     - a_ar_hold, a_ar_page, a_ar_len, a_ar_size, a_ar_id_free
     - smtbmc yices
     - 16
     - Not run in this run. Earlier run PASS (358 s), on RTL of dsk_axi unchanged since.
   * - axi:write
     - AWVALID and WVALID stay high with a stable payload until READY.
       Every write burst stays in one 4 KiB page with AWLEN 0 to 63,
       its data follows its address, and WLAST is set on the final beat
       only.
     - a_aw_hold, a_w_hold, a_aw_page, a_aw_len, a_aw_size,
       a_w_after_aw, a_w_last
     - smtbmc yices
     - 13
     - Not run in this run. Earlier run PASS (652 s), on RTL of dsk_axi unchanged since.
   * - axi:reset
     - Every VALID and READY output of the AXI4 master is low while
       i_rst_n is low, from the first cycle of reset.
     - a_reset_quiet
     - smtbmc yices
     - 4
     - Not run in this run. Earlier run PASS (10 s), on RTL of dsk_axi unchanged since.
   * - axi:cover
     - A multi-beat read is issued at a page base, and a read burst and
       a multi-beat write burst end.
     - c_ar_page_base, c_r_last, c_w_last
     - smtbmc yices
     - 16
     - Not run in this run. Earlier run PASS, reached at steps 5, 6 and 7 (22 s).
   * - wb:order
     - Merges of one output row reach memory in the order of their
       partials' first windows, each with its own data. The C read and
       the write request of a merge of a row wait for the write response
       of the merge of that row before it. C reads and write beats are
       taken at once and answered in the next cycle, and write responses
       come at any time after their beat.
     - a_write_order, a_read_after_write, a_window_order
     - smtbmc yices
     - 33
     - Not run in this run. Earlier run PASS (757 s), on RTL of dsk_wb unchanged since.
   * - wb:mem
     - The properties of wb:order with the memory free as in section 4:
       C reads answered in any order after any delay, and random
       backpressure on every channel.
     - a_write_order, a_read_after_write, a_window_order
     - smtbmc yices
     - 26
     - Not run in this run. Earlier run PASS (179 s), on RTL of dsk_wb unchanged since.
   * - wb:latency
     - The properties of wb:order under the latency responder of
       section 4, which answers every channel after a latency of 0 or 2
       cycles chosen per run, with C reads that can return out of
       order. Drains are offered in the first ten cycles.
     - a_write_order, a_read_after_write, a_window_order
     - smtbmc yices
     - 33
     - Not run in this run. Run alone with ``sby`` at depth 34: PASS (665 s). Its reach task latency_reach, run alone with ``sby`` at depth 33 under the latencies of 0 or 2 cycles: PASS, every cover reached by step 32 (232 s).
   * - wb:cover
     - A row taken, a first C read, a first merge write, and a second
       merge write of one row: taken while the first merge was in
       flight, for a row moved to the other cluster in the next window
       and for a row drained after its last window and used again in
       the next one. C reads and writes are answered at once. This is
       the reach task of wb:order and runs at its depth.
     - c_row_taken, c_first_read, c_first_write, c_second_write,
       c_second_overlap, c_second_moved, c_second_recur
     - smtbmc yices
     - 33
     - Run as the reach task of wb:order.
   * - part:count
     - The cluster row counts add up to the window's row count, and
       every list entry is a row of its window.
     - a_row_count, a_entry_row
     - abc bmc3
     - 73
     - PASS with count_reach on b5706cb (``make formal-part-count``,
       550 s, section 3.2), the dsk_part with the read-port floor and
       the lines still to fetch. At depth 73 on 24bbb03: PASS with
       count_reach (452 s). At depth 72 on d026a14: PASS with
       count_reach (558 s). At depth 71 on an earlier dsk_part: PASS
       (2,211 s, section 3.1). Each depth reaches the first list
       read of its RTL only (section 5).
   * - part:owner
     - The properties of part:count, and no row sits at two row-list
       positions (so every row has exactly one owning cluster), for
       windows of one or two nonzeros, each filled, offered and taken
       as early as it can be (``FV_EARLY``).
     - a_row_count, a_entry_row, a_one_owner
     - abc bmc3
     - 79
     - PASS with owner_reach on b5706cb (``make formal-part-owner``,
       454 s, section 3.2), c_list_pair at step 78. At depth 79 on
       24bbb03: PASS with owner_reach (668 s). At depth 77 on
       dcf801d: PASS with owner_reach (638 s). The planted fault row_id_word is caught
       (section 10). With the timing of the windows free, the proof had
       checked frames 0 to 70 after 931 s and was stopped.
   * - part:carry
     - A carried row read back while the kept read of the window
       before names its previous row is listed on the cluster of that
       row, unless 2 x LAMBDA_B x D x D exceeds the move cost, for two
       windows of one nonzero, each filled, offered and taken as early
       as it can be, under the reset weights (``FV_CARRY``).
     - a_carry_owner
     - abc bmc3
     - 136
     - PASS with carry_reach on b5706cb (``make formal-part-carry``,
       862 s, section 3.2), c_carry_checked at step 135. Frame 133,
       the first at which a carried row can be read back, took 6
       minutes of ABC time, as it did on 24bbb03 (PASS, 1,061 s). At depth 132 on dcf801d: PASS (1,081 s)
       and carry_reach PASS at step 131 (114 s), each run with ``sby``
       on the task. The planted fault carry_aff_zero is caught (section
       10).
   * - sched:once
     - Every MAC operation names one valid nonzero of its window, on
       the cluster that owns the nonzero's row, and no nonzero is
       issued twice. When a cluster's WEND leaves its queue, every
       nonzero of that cluster's rows in the window has issued.
     - a_issue_once, the conjunction of the rules
     - abc bmc3
     - 31
     - At depth 30, run alone with ``sby``: proof PASS (614 s), and
       reach PASS (893 s) with every cover reached by step 28
       (section 5). The planted fault walk_stuck was not caught at
       depth 30 (section 10), because the second MAC operation of a
       row lies at step 30, so the depth is now 31 and reach covers
       that operation. At depth 31 in ``make formal``: PASS with its
       reach task (1,045 s, section 3.1).
   * - sched:bound
     - With queues and the row cache always ready, every cluster's
       WEND of a window leaves its queue within the window's limit.
       The limit is 25 + 3 x nnz cycles from the window's first offer
       to dsk_sched, plus what is left of the limit of the window
       before it if that window is still open at the offer.
     - a_issue_bound
     - abc bmc3
     - 37
     - At depth 60, run alone with ``sby``: stopped after 935 s with
       frames 0 to 36 checked and no counterexample. Frame 36 alone
       took 268 s, four times frame 32, so depth 60 does not finish in
       50 minutes. The task now runs to depth 37, which checks the whole
       limit of the first windows listed in section 5 and no other
       window. At depth 37 in ``make formal``: proof PASS (560 s), the
       task not finished by the cut-off (section 3.1). bound_reach alone
       at depth 37: PASS (430 s). The planted fault wend_held is caught
       at depth 37 (section 10).
   * - sched:second
     - The rule of sched:bound for a first window of one nonzero, a
       second window of one or two nonzeros and no third window
       (``FV_SECOND``), so that the limit of a second window offered
       while the first is open runs out within the depth.
     - a_issue_bound
     - abc bmc3
     - 61
     - PASS with second_reach (``make formal-sched-second``, 2,452 s,
       section 3.2). The earlier PASS at depth 60 (1,988 s) ended one
       step before the inherited limit of a one-nonzero second window
       runs out (step 60, section 5).
   * - sched:cover
     - A first window reaches WEND on both clusters.
     - c_wend_both
     - btor btormc
     - 30
     - PASS in the CI run of section 6 (247 s), c_wend_both at step 29.
       See also section 3.1.
   * - coord:idle
     - From a reset or a flush until the next job start, the coordinate
       stream offers no element, so the join of dsk_coord cannot fire.
     - a_idle_quiet
     - abc pdr
     - unbounded
     - Not run in this run. Earlier run PASS (2 s).
   * - coord:cover
     - An element is offered after a job start.
     - c_elem_after_flush
     - btor btormc
     - 24
     - Not run in this run. Earlier run PASS, reached at step 6 (2 s).

The issue bound of sched:bound is not a figure of the requirements. It
was read off the c_wend_both trace of sched:cover on an earlier
dsk_sched, where a one-nonzero window offered in cycle 1 had its last
WEND 25 cycles later. Three cycles per nonzero is the spacing of the
MAC operations of one row in the simulation of section 5, which gives
the figures of the current dsk_sched. dsk_sched accepts a window only when it is idle (dsk_sched
scheduler, section 3), so a window offered while the one before it is
open waits for it, and its limit carries over what is left of the
earlier window's limit. The limit of a window is therefore at most the
sum of the bounds of the windows open at its offer. An offer of window
w + 2 is counted from the end of window w, because both use the same
buffer. sched:once states its rules as one assertion (``FV_ONCE_ONE``)
and sched:bound checks a_issue_bound alone (``FV_BOUND_ONLY``), so that
each proof reads one property.

3.1 Run of make formal
----------------------

``make formal BUILD=build FORMAL_JOBS=2`` was started as one target at
20:50 UTC on commit 216f717 of this tree, under ``taskset -c 2-7`` on
the shared eight-core machine, which ran at a load of 19 to 22 with a
layout run, synthesis runs and other simulations beside it. The run was
stopped at 22:00 UTC, so the target did not complete and gives no
summary. The runs of section 3.2 replace its rows of part:count,
part:owner, part:carry and sched:second. The table gives each task as
it stood at 22:00. A time is the
wall time of the task with its reach task. A task still running is not
finished, whatever its partial state, and a task not started has no
result.

.. list-table::
   :header-rows: 1

   * - Task
     - Depth
     - Engine
     - Wall time
     - Result
   * - part:carry
     - 132
     - smtbmc yices, gate level
     - 3,602 s
     - TIMEOUT, c_carry_checked not reached. The gate-level model took
       17 minutes to build and the 131 skipped steps 27 s, and the
       search of step 131 was still open after 42 minutes when the
       task's limit of 3,600 s ran out.
   * - part:count
     - 71
     - abc bmc3, reach smtbmc yices
     - 2,211 s
     - PASS. Proof 703 s. count_reach PASS (1,506 s, of which the
       gate-level model took 17 minutes), c_out_offered and
       c_list_live reached at step 69, the first step searched.
   * - sched:once
     - 31
     - abc bmc3, reach btor btormc
     - 1,045 s
     - PASS. Proof 457 s. reach PASS (586 s): c_mac_0 and c_mac_1 at
       step 26, c_mac_both at 27, c_mac_again, c_wend_owner_0 and
       c_wend_owner_1 at 28, c_mac_row_again at 30.
   * - sched:bound
     - 37
     - abc bmc3, reach btor btormc
     - 939 s at 22:00
     - Not finished at 22:00. The proof passed at 21:53 (560 s).
       bound_reach had reached c_limit_out at step 32 and
       c_limit_out_multi at step 36 by 21:59:58, and sby reported PASS
       at 22:00:04, after the cut-off, so the task is not counted as
       passed in this run. The earlier bound_reach run of section 5
       passed alone.
   * - part:owner
     - 77
     - abc bmc3, reach smtbmc yices
     - 593 s at 22:00
     - Not finished. The proof had checked frames 0 to 69 with no
       counterexample when the run was stopped, and owner_reach did
       not start.
   * - sched:second
     - 61
     - abc bmc3, reach btor btormc
     - none
     - Not started.
   * - wb:latency, wb:order, sched:cover, axi:read, axi:write,
       axi:reset, axi:cover, wb:mem, coord:idle, coord:cover
     - as in section 3
     - as in section 3
     - none
     - Not started. The results of sections 3 and 6 stand for these
       tasks.

3.2 Task runs on this tree
--------------------------

The tasks below were run one at a time, at most two at once, on the
shared eight-core machine at a load of 4 to 20. The RTL column gives
the commit whose ``rtl/`` the task read (section 5 describes the
three commits of dsk_part). A time is the wall time of the task with its reach task.

.. list-table::
   :header-rows: 1

   * - Task
     - Command
     - Depth
     - RTL
     - Wall time
     - Result
     - Reach result
   * - sched:second
     - ``make formal-sched-second``
     - 61
     - dcf801d
     - 2,452 s
     - PASS (proof 1,694 s)
     - second_reach PASS, c_wend_second at step 55,
       c_limit_out_inherit at step 60 (757 s)
   * - part:owner
     - ``make formal-part-owner``
     - 77
     - dcf801d
     - 638 s
     - PASS (proof 571 s)
     - owner_reach PASS, c_list_pair at step 76 (66 s)
   * - part:owner
     - ``make formal-part-owner``
     - 79
     - 24bbb03
     - 668 s
     - PASS (proof 608 s)
     - owner_reach PASS, c_list_pair at step 78 (58 s)
   * - part:carry
     - ``sby -f formal/part/part.sby carry``, then ``carry_reach``
     - 132
     - dcf801d
     - 1,195 s
     - PASS (proof 1,081 s)
     - carry_reach PASS, c_carry_checked at step 131 (114 s)
   * - part:carry
     - ``make formal-part-carry``
     - 136
     - 24bbb03
     - 1,061 s
     - PASS (proof 940 s)
     - carry_reach PASS, c_carry_checked at step 135 (119 s)
   * - part:count
     - ``make formal-part-count``
     - 72
     - d026a14
     - 558 s
     - PASS (proof 492 s)
     - count_reach PASS, c_out_offered at step 70, c_list_live at step
       71 (64 s)
   * - part:count
     - ``make formal-part-count``
     - 73
     - 24bbb03
     - 452 s
     - PASS (proof 373 s)
     - count_reach PASS, c_out_offered at step 71, c_list_live at step
       72 (78 s)
   * - part:count
     - ``make formal-part-count``
     - 73
     - 25f2fd6
     - 501 s
     - PASS
     - count_reach PASS
   * - part:owner
     - ``make formal-part-owner``
     - 79
     - 25f2fd6
     - 792 s
     - PASS
     - owner_reach PASS
   * - part:carry
     - ``make formal-part-carry``
     - 136
     - 25f2fd6
     - 1,403 s
     - PASS
     - carry_reach PASS
   * - part:count
     - ``make formal-part-count``
     - 73
     - b5706cb
     - 550 s
     - PASS (proof 489 s)
     - count_reach PASS, c_out_offered at step 71, c_list_live at step
       72 (61 s)
   * - part:owner
     - ``make formal-part-owner``
     - 79
     - b5706cb
     - 454 s
     - PASS (proof 404 s)
     - owner_reach PASS, c_list_pair at step 78 (49 s)
   * - part:carry
     - ``make formal-part-carry``
     - 136
     - b5706cb
     - 862 s
     - PASS (proof 775 s)
     - carry_reach PASS, c_carry_checked at step 135 (87 s)

Commit 25f2fd6 holds the passes of the partitioner's notes, sections
6.2, 8.3 and 8.5 (DR-26 batch rule, seed key rule, gain pipeline) on
top of 24bbb03. Commit b5706cb adds to it the tree form of the prefix
sums of dsk_part_build, the lead slack of refinement moves, the split
of the window intake into dsk_part_intake and dsk_part_state, the
hand-over counts of dsk_part_stop, and the read-port floor of the
deadline, which adds the B lines that the row cache owes a window and
those it has still to fetch (``i_owed_lines``). The harness drives
``i_owed_lines`` at zero, so the floor is not checked by these proofs
(section 4). The three tasks on b5706cb were run with
``BUILD=build_formal`` one after the other, from 17:26 to 17:58 UTC,
at loads of 2 to 15 on the shared eight-core machine. Beside part:count
ran the unit tests of dsk_part and dsk_rowcache with two compile jobs,
beside part:owner the dsk_part and dsk_rowcache mutants on two cores
and then the planted faults of section 10 one at a time, and beside
part:carry the planted faults.
Each task reached its trigger at the depth of the ``.sby`` file, so no
depth was changed.

Two earlier attempts, stopped to free their solver slot, are listed in
section 7: part:carry with the PART registers free and the count
properties in the task, and part:owner with the timing of the windows
free. sched:bound and sched:once were not rerun on this tree.

4 Environment and omissions
===========================

Every harness except fv_coord assumes reset in the first cycle only,
holds i_stop and i_flush low, and never checks reset in mid-traffic,
stop, flush or abort. Every proof except coord:idle is bounded, so a
fault that needs more cycles than the depth is not found. The table
states what each proof assumes of
its environment and what it leaves out.

.. list-table::
   :header-rows: 1

   * - Harness
     - Environment assumed
     - Left out
   * - fv_axi
     - Clients hold a request or data beat until it is taken, send
       64-byte aligned addresses below 64 KiB, send exactly the beats
       of the write requests they have made with ``last`` on the final
       one, and status writes have one beat. Memory holds RVALID and
       BVALID until taken, returns read data only for an outstanding
       ID with RLAST on the final beat, returns a write response only
       for a completed burst of that ID, and accepts at most three
       write addresses ahead of their data.
     - Write data is restricted to its low 8 bits and strobes to their
       low 8 bits, and read data is zero. The read and write proofs
       each hold the other side idle. Client-side responses, error
       reporting, ID quotas and o_idle are not checked.
   * - fv_wb
     - Drains carry one line per row, three output keys (keys 1 and 2
       share an order bucket), at most three marks per cluster and
       windows 0 to 3. A partial [first, latest] of cluster c is drained
       between MARK(s - 1) and MARK(s) of c with latest <= s, and is
       offered only once both clusters have passed MARK(first - 1). The
       next partial of the same row has a first window above s, so a
       moved row (first windows f and f + 1 on different clusters) and a
       row drained after its last window and used again are both
       allowed. C reads return zero, one beat, no error. C writes are
       answered in order, each after its data beat. wb:order and
       wb:cover also fix the memory timing as stated in section 3.
       wb:latency answers from a responder with latencies that are free
       constants of the run, each 0 or 2 cycles: one for READY of C
       reads, one per read tag for its response (so reads can return
       out of order), one each for READY of write requests and write
       data, and one for each write response after the one before it
       or after its beat. Its drains are offered in the first ten
       cycles only.
     - Read errors (a poisoned merge is dropped without a write
       response, which the reference record cannot see), final marks
       and job completion, the FP32 adder, byte strobes, lanes other
       than lane 0, more than one line per row, and the order in which
       dsk_acc offers the partials of one row, which is assumed.
   * - fv_part
     - Windows alternate buffers and have 1 to 16 nonzeros, free row and
       key ids per nonzero with every row and key below the window's
       counts present, and at most as many rows as fit N_CLUSTERS x
       c_rows_cap. Degrees, chain heads and chain links follow from the
       ids. A carried row names a distinct row of the window before. Row,
       key and record reads return two cycles after the read, and the
       directory answers any hit and cluster. c_rows_cap (1 to 16),
       c_lines (1 to 32) and the PART registers other than PART_BUDGET
       are free constants, and PART_BUDGET is zero. part:owner fills
       each buffer once from the first cycle after reset with one or two
       nonzeros and offers and takes every window at once
       (``FV_EARLY``). part:carry offers two windows of one nonzero
       each at the same timing, holds the PART registers at their reset
       values, and sets has_prev on the second window only, as
       dsk_window does (``FV_CARRY``).
     - Refinement passes (PART_BUDGET above zero), compute backlog
       (i_issue_count is zero), the read-port floor of the deadline
       (i_owed_lines is zero), leaving lists (list reads are assumed
       to name row lists), the objective and balance targets, and
       o_out.carried. part:owner and part:carry leave out later fills,
       offers and takes and windows of more nonzeros, and part:carry
       also leaves out weights other than the reset values and a third
       window.
   * - fv_sched
     - The window is built from free per-nonzero row numbers and
       per-row clusters, with carried rows first in each cluster's list
       in row order. The output key of a row is its row number, so rows
       recur across windows and stay resident. Every row has at least
       one nonzero, a cluster holds at most four rows (ACC_LINES / 2, so
       two consecutive windows fit), and a carried row names a distinct
       row of the window before on the same cluster. List reads on the
       port of each cluster return two cycles after the read, and the
       records of each window arrive on the tap before the window is
       offered. WEND and slot
       frees follow the queue pops in the same cycle. No window is
       offered after a last one.
     - Dot2 and dot4 grouping, key ids and the row-cache key stream,
       slot numbers, drain and mark contents, leaving lists, directory
       reads, and windows that take longer than the depth.
   * - fv_coord
     - Every input is free after the reset of the first cycle, including
       flushes, job starts, pops and read responses that no request
       asked for.
     - Everything but o_elem_valid. The proof holds for the value
       stream and for the six index streams alike, because they are
       the same module with the same parameters.

5 Reach of the bounded proofs
=============================

A bounded proof says nothing about behaviour that first appears after
its depth. The table gives, for each bounded proof, its reach task, the
covers of that task and the step at which each was reached.

.. list-table::
   :header-rows: 1

   * - Proof
     - Reach task and covers
     - Reached
   * - axi:read
     - read_reach: a held ARVALID of a multi-beat read (c_ar_held), a
       read issued while another ID owes beats (c_ar_while_owed), and a
       last read beat while a request is held (c_r_last_owed)
     - steps 6, 6 and 7
   * - axi:write
     - write_reach: held AWVALID and WVALID (c_aw_held, c_w_held), the
       last beat of a multi-beat burst (c_w_multi_last)
     - steps 6, 8 and 9
   * - axi:reset
     - reset_reach: reset held for a second cycle (c_reset_held)
     - step 2
   * - wb:order
     - cover, the covers of wb:cover, under the memory timing of
       wb:cover
     - steps 2, 10 and 19, the second writes at step 32
   * - wb:mem
     - mem_reach: a later partial of a row held while its earlier merge
       is open (c_held_behind_merge), a merge write while a later
       partial of its row is pending (c_write_with_later), and the C
       read of a second merge of a row (c_second_read), with the memory
       free
     - steps 11, 19 and 23
   * - wb:latency
     - latency_reach: the covers of mem_reach, a C read answered while
       an older read is still open (c_read_overtaken), and the write of
       a second merge of a row (c_second_write), under the latency
       responder
     - c_held_behind_merge at step 11, c_read_overtaken at step 12, c_write_with_later at step 19, c_second_read at step 23 and c_second_write at step 32, with latencies of 0 or 2 cycles
   * - part:count
     - count_reach: a window offered (c_out_offered), a row-list entry
       of a finished window read (c_list_live), searched from the
       second-last step
     - At depth 73 on b5706cb: PASS, c_out_offered at step 71 and
       c_list_live at step 72 (61 s). The same steps on 24bbb03
       (78 s). At depth 72 on d026a14: steps 70
       and 71 (64 s).
   * - part:owner
     - owner_reach: a second list position of a window read while
       another one is kept (c_list_pair), searched at the last step
       only. A live read needs an offered window, and a second position
       needs a live read kept one step or more before, so this cover
       alone stands for all three triggers.
     - At depth 79 on b5706cb: PASS, c_list_pair at step 78 (49 s).
       The same step on 24bbb03 (58 s).
       At depth 77 on dcf801d: step 76 (66 s).
   * - part:carry
     - carry_reach: a carried row read back while the kept read of the
       window before names its previous row (c_carry_checked), the
       trigger of a_carry_owner, searched from the second-last step
     - At depth 136 on b5706cb: PASS, c_carry_checked at step 135
       (87 s). The same step on 24bbb03 (119 s). At depth 132 on dcf801d: step 131 (114 s).
   * - sched:once
     - reach: a MAC operation leaving each cluster's queue (c_mac_0,
       c_mac_1), two in one cycle (c_mac_both), a MAC operation of a
       window with a nonzero already issued (c_mac_again), a second
       MAC operation of one row (c_mac_row_again), and a WEND of a
       cluster that owns a nonzero of its window (c_wend_owner_0,
       c_wend_owner_1)
     - At depth 31 in ``make formal``: steps 26, 26, 27, 28, 28 and 28
       in the order listed, and c_mac_row_again at step 30 (586 s).
       At depth 30, without c_mac_row_again, the same steps (893 s).
   * - sched:bound
     - bound_reach: the limit of a first window runs out (c_limit_out),
       and the limit of a window of two nonzeros runs out
       (c_limit_out_multi), each whether or not the window has ended
     - Run alone with ``sby`` at depth 37: PASS, c_limit_out at step 32
       and c_limit_out_multi at step 36 (430 s).
   * - sched:second
     - second_reach: the limit of a window offered while the window
       before it is open runs out (c_limit_out_inherit), and the second
       window ends on both clusters (c_wend_second), searched from step
       53
     - At depth 61: PASS, c_wend_second at step 55 and
       c_limit_out_inherit at step 60 (757 s).

The AXI proofs see whole multi-beat bursts on both channels from step 9.
The wb properties can fail only once a later merge of a row is waiting
for an earlier one. Under free memory timing that state is reached at
step 11, and the C read of a second merge at step 23, so wb:mem at its
CI depth of 24 checks both. The write of a second merge lies at step 32
with every request answered at once, and with the memory free the solver
time of wb:mem doubled at each step past 23, so no run of wb:mem reaches
it. wb:latency therefore keeps the memory timing free only in its
choice of latencies and offers its drains in the first ten cycles, so
that the search past them runs over the latencies alone. It reaches the
write of a second merge at step 32 and checks it at depth 33, with C
reads that return out of order and with backpressure on every request
channel. Late drains are checked by wb:mem to depth 26 and by wb:order
to depth 33. A copy of dsk_wb in which every row starts its merge at
once, without its ticket, fails a_read_after_write at step 13 under the
memory timing of wb:cover.

A window of dsk_part passes through the build, the scatter, the seed
rows, a seed key pass and a seed row pass, the leftover pass and the
output sweeps before it is offered, and every pass over the edges has
a fixed pipeline length. With PART_BUDGET at its earlier reset value of
512 and YIELD asserted, one refinement round of two 13-cycle passes ran
before the output in an earlier simulation, and without YIELD
refinement runs until its deadline or its gain stops. That is why the
first list read lay past 130 cycles with the PART registers free. The
harness holds PART_BUDGET at zero, which the PART registers allow, and
the triggers then lie within a depth that ABC reaches.

The depths of dsk_part are set from a Verilator simulation of fv_part
(a testbench that drives the harness inputs along the pinned paths of
section 1, kept outside the repository), with the reset weights,
PART_BUDGET of zero, c_lines of 1 and c_rows_cap of 1. The table gives
the cycles of the simulation on three RTL commits: dcf801d, on which
part:owner and part:carry were run (section 3.2), d026a14, which has
the seed rows and stops of dsk_part in dsk_part_seed and
dsk_part_stop, and 24bbb03, the dsk_part before the pass changes of
25f2fd6 (section 3.2), which also runs the
row load beside the scatter and takes the next window before the one
ahead of it is offered (in cycle 20 of the simulation).

.. list-table::
   :header-rows: 1

   * - Event
     - dcf801d
     - d026a14
     - 24bbb03
   * - One-nonzero window taken, offered
     - 6, 68
     - 6, 69
     - 6, 70
   * - Its first list read live
     - 69
     - 70
     - 71
   * - Two-row window taken, offered
     - 7, 73
     - 7, 74
     - 7, 75
   * - Its second list position read
     - 75
     - 76
     - 77
   * - Second one-nonzero window taken, offered
     - 69, 129
     - 70, 131
     - 20, 133
   * - Its carried row read back against the kept read
     - 130
     - 132
     - 134

A cover is reported one step after its cycle, so the depths of
part:count, part:owner and part:carry are 71, 77 and 132 on dcf801d,
72, 78 and 134 on d026a14, and 73, 79 and 136 on 24bbb03, and their
reach tasks search the last two steps (the last step for owner_reach).
The simulation was not repeated on b5706cb. There the three reach
tasks reached their covers at the steps of 24bbb03 at the same depths
(section 3.2), so those depths were kept. Because a reach task starts
its search at its ``skip`` step, a cover that now lies earlier would
still be reported at that step. Refinement moves are not checked
by any proof (section 7). A window of three nonzeros in two rows was
offered in cycle 77 on dcf801d, and a window of 16 nonzeros 83 cycles after its
take in an earlier simulation, so the proofs check windows of a few
nonzeros only. The free environment of part:owner reaches a second list
position as early as step 70 (the planted fault row_id_word), six steps
before the pinned path, so the pinned path is not the fastest one.

The steps of dsk_sched come from a Verilator simulation of fv_sched in
the same way, with every consumer ready. A one-nonzero window offered
in cycle 2 is taken at once, its MAC operation leaves its queue in
cycle 25 (step 26), and its last WEND follows in cycle 27. A window of
two nonzeros of one row offered in cycle 3 issues its MAC operations in
cycles 26 and 29, so the second MAC operation of a row lies at step 30
and sched:once runs to depth 31. A copy with the fault walk_stuck
issued the same nonzero again in cycle 29. A window of 16 nonzeros of
one row, offered in cycle 17 of an earlier simulation, issued a MAC
operation every third cycle from cycle 40 and had its last WEND 70
cycles after its offer, against a limit of 25 + 3 x 16 = 73.

A window offered in cycle t with a limit of L cycles is late from cycle
t + L + 1, which ``bmc3`` reports at step t + L + 2. A proof of depth D
therefore checks the whole limit of every window with t + L <= D - 3,
and no other window, because a window whose limit runs out later cannot
be late within the depth. A first window of n nonzeros has L = 25 + 3n
and is offered no earlier than cycle n + 1, after its n records have
passed the tap. Within its depth of 37 (t + L <= 34), sched:bound
checks exactly these windows:

* a first window of one nonzero offered in cycles 2 to 6, late at the
  earliest at steps 32 to 36,
* a first window of two nonzeros offered in cycle 3, late at the
  earliest at step 36.

So the per-nonzero term is checked for one and two nonzeros. Depth 60,
which would check first windows of up to seven nonzeros, did not finish
within 50 minutes (section 3). sched:second (depth 61, t + L <= 58),
with a first window of one nonzero and a second of one or two, checks
exactly these windows:

* a first window offered in cycles 2 to 30,
* a second window of one nonzero offered while a first window offered
  in cycle 2 is open. Its limit is 28 plus what is left of the first
  window's limit, t + L = 58, and it is late at the earliest at step 60.
* a second window of one nonzero offered after the first window has
  ended, in cycles up to 30 (L = 28).

A second window of two nonzeros has t + L of at least 61 if it is
offered while the first is open, and at least 59 otherwise because the
first window ends no earlier than cycle 27 in the simulation. No proof
checks it, so the limit of a second window is checked with the
per-nonzero term of one nonzero only. The second window's last WEND
lies at step 54 in the simulation, and second_reach reached it
(c_wend_second) at step 55. Windows after the second are not checked by
any proof. The issue bound is not
a figure of the requirements. It is the bound that dsk_sched keeps at
the formal size with every consumer ready, and the simulation form of
section 9 checks it with its per-nonzero term on every window of every
top-level case, leaving out the cycles in which a row waits for a slot
(section 9.1).

coord:idle is unbounded. coord:cover reaches c_elem_after_flush at step
6, so the stream can offer an element six cycles after reset, and
a_idle_quiet fails at once when the idle span is dropped from the
assertion.

6 CI run
========

``make formal-ci`` runs the tasks of the table below in
``$(BUILD)/formal-ci``, two at a time with the longest first, each
followed by its reach task at the same depth. It fails when a task or
its reach task does not pass or leaves no status that can be read. For
each task it copies the ``.sby`` file into the build folder with the CI
depth in place of the full depth and a solver time-out of 1,500 s. The CI
depths are set in ``formal/formal.mk``.

A CI run must end within 10 minutes on two cores. Eight tasks are
left out of CI (``FORMAL_CI_SKIP``) and run in ``make formal`` only,
because with their reach tasks they take longer than that at a depth
that reaches their triggers (times of sections 3 and 3.1):

- wb:order, whose second merge writes lie at step 32. It ran 416 s in
  an earlier CI run of the main tree and timed out at 1,500 s in
  another. In CI the order properties are checked by wb:mem at depth 24.
- wb:latency, whose second merge write lies at step 32.
- part:count and part:owner, whose first list read and second list
  position lie at steps 72 and 78 on the present dsk_part. Their proofs
  took 373 s and 608 s in the runs of section 3.2.
- part:carry, whose trigger needs two windows and a depth of 136.
- sched:once, whose proof took 614 s and reach task 893 s at depth 30.
- sched:bound, whose frame 36 alone took 268 s of ABC time, and
  sched:second, which took 2,452 s with its reach task at depth 61.

The solver time-out of a CI task stays at 1,500 s, above the 10
minutes of the whole run, because sched:cover alone has taken from 200
to 1,436 s depending on the load of the machine and the environment of
its window.

So ownership, issue-once and the issue bound are checked by
``make formal`` only (with the gaps of section 7), and in CI they are
checked by the simulation forms of section 9, which run in every
top-level case, and by the dsk_part unit testbench.

The table gives each task's CI depth beside its full depth, and the
result and time of one run of ``taskset -c 1,4 make formal-ci`` with two
jobs on commit 24bbb03 of this tree. Cores 1 and 4 were the least
loaded at the start, when the shared eight-core machine ran at a load
of 8 to 11. The run passed, 8 of 8 tasks, and took 146 s of wall time. An
earlier run on commit 6b29f2c at a load of 13 to 15 took 333 s. Neither
headroom covers any of the sched or part proofs above with its reach
task, so none of them was added to CI.

.. list-table::
   :header-rows: 1

   * - Task
     - Full depth
     - CI depth
     - CI result
     - Reach at the CI depth
   * - sched:cover
     - 30
     - 30
     - PASS (129 s)
     - Its own cover, c_wend_both, reached at step 29
   * - axi:write
     - 13
     - 12
     - PASS (65 s)
     - write_reach PASS
   * - axi:read
     - 16
     - 14
     - PASS (41 s)
     - read_reach PASS
   * - wb:mem
     - 26
     - 24
     - PASS (27 s)
     - mem_reach PASS
   * - axi:reset
     - 4
     - 4
     - PASS (8 s)
     - reset_reach PASS
   * - axi:cover
     - 16
     - 16
     - PASS (13 s)
     - Its own covers
   * - coord:idle
     - unbounded
     - unbounded
     - PASS (1 s)
     - None needed
   * - coord:cover
     - 24
     - 24
     - PASS (1 s)
     - Its own cover

7 Findings
==========

The table lists what the proofs do not check at their depths and the
cases found on the way, each reduced to its shortest case.

.. list-table::
   :header-rows: 1

   * - Task
     - Case
     - Cause
   * - sched:once at depth 30
     - The planted fault walk_stuck, which issues the latest record of
       a row again, was not caught (PASS at depth 30). The repeated
       nonzero leaves its queue at step 30, one step after the depth,
       and the reach task had no cover of a second MAC operation of
       one row, so it passed.
     - Depth. The task now runs to depth 31, and its reach task covers
       a second MAC operation of one row (c_mac_row_again).
   * - part:count at depth 69, part:owner at depth 70
     - On dcf801d a window is offered at step 69, its first list read
       lies at step 70, and a two-row window has its second list
       position read at step 76. At the earlier depths a_entry_row and
       a_one_owner were never triggered, and owner_reach was decided
       unreachable at step 69.
     - The depths were set on an older dsk_part. Every change of
       dsk_part since has moved these steps later (section 5), and the
       depths follow the simulation of the present RTL. A reach task
       fails when its depth falls short.
   * - part:carry, first runs
     - c_carry_checked was not reached while the reach task searched a
       free environment: at depth 132 the search of step 131 on the
       gate-level model was still open after 42 minutes, and the task
       timed out at 3,600 s. The first proof of a_carry_owner, with
       free weights and the count properties in the same task, checked
       frames 0 to 128 in 904 s of ABC time, and frame 129 was still
       open after 29 more minutes when it was stopped. With the timing
       of the windows free as well, ABC spent about 100 s on each frame
       past 68.
     - Solver time. carry_reach now follows one pinned path from a zero
       state (section 1), and part:carry holds the windows at their
       earliest timing and the PART registers at their reset values,
       and checks a_carry_owner alone.
   * - sched:second at depth 60
     - The inherited limit of a one-nonzero second window runs out at
       step 60, one step after the depth, so the passing run at depth
       60 did not check that limit to its end.
     - Depth. The task now runs to depth 61.
   * - sched:bound
     - Depth 60 did not finish in 50 minutes (frame 36 took 268 s). At
       depth 37 the whole limit is checked for first windows of one and
       two nonzeros only, and the limit of a second window by
       sched:second.
     - Solver time. The simulation form of section 9 checks the limit
       of every window of the top-level cases.
   * - sched:second
     - A second window of two nonzeros, and every window after the
       second, has its limit run out after the depth.
     - Bounded depth.
   * - proofs of dsk_part and dsk_sched with ``abc bmc3``
     - When ABC finds a counterexample, sby replays it with smtbmc on
       the word-level model to write a trace, and that replay stalled
       for more than 8 minutes at step 68 of a planted fault.
     - The fault copies replay traces by simulation (``vcd_sim on``).
       The ``.sby`` files of the product keep the smtbmc replay, so a
       failing proof of dsk_part can take long to report its step.
   * - part:count, part:owner
     - No refinement move is checked. With PART_BUDGET above zero every
       refinement round adds two passes of at least 13 cycles before
       the output (section 5).
     - The harness holds PART_BUDGET at zero. Moves are checked in
       simulation only (the dsk_part unit testbench checks every row of
       every window against its reference).
   * - part:count, part:owner
     - Windows of many nonzeros are offered after the depth (a window of
       16 nonzeros 83 cycles after its take).
     - Bounded depth. The proofs check windows of a few nonzeros.
   * - wb:mem
     - Reaches the C read of a second merge of a row (step 23) but not
       its write (step 32).
     - Solver time doubles with each step past 23 under free memory
       timing. wb:latency checks the second write under fixed
       latencies.
   * - reach tasks of dsk_part, in the first harness of this RTL
     - ``smtbmc`` with the Yices solver on the word-level model stayed
       for more than 5 minutes on step 62, and for more than 4 minutes
       on step 64 with the window held to two nonzeros. The gate-level
       model that replaced it took 17 to 30 minutes to build.
     - Solver. The reach tasks now follow one pinned path from a zero
       state on the word-level model (section 1) and search the last
       steps of their depth only (section 5).
   * - part:owner
     - With the timing of the windows free the proof was stopped after
       931 s with frames 0 to 70 checked, and an earlier run was
       stopped with frames 0 to 69 checked.
     - Solver time. The proof now holds the windows at their earliest
       timing with one or two nonzeros (``FV_EARLY``), so later
       offers and takes are not checked by it.
   * - part:owner, part:carry
     - A proof whose windows are held at their earliest timing checks
       the data of the windows on that timing only. The planted fault
       row_id_word is still caught under it, at step 72 on b5706cb.
     - Narrowed environment, stated in section 4.
   * - part:carry, planted fault carry_aff_zero
     - From commit 5ebdb8c to b5706cb the original text of the fault was
       not in dsk_part_build, so ``make formal-fault-carry_aff_zero``
       stopped before its proof and a_carry_owner had no fault shown
       to fail it on 24bbb03 and 25f2fd6.
     - The fault line was not moved with the RTL. It now plants the
       fault in ``fin_aff_r`` and is caught at step 133 (section 10).
   * - part:count, part:owner, part:carry
     - The deadline floor of the B lines owed by the row cache, fetched
       and still to fetch, is not checked. The harness drives
       ``i_owed_lines`` at zero.
     - Environment (section 4). The floor is checked in simulation by
       ``make test-part``. Its window dr25_port failed on the deadline
       in a copy whose floor takes the lines still to fetch off
       instead of adding them, a fault run outside the mutant table.


8 Mutant equivalence proofs
===========================

A mutant that survives its unit test is retired by an equivalence proof
where eqy can give one. Each proof reads the module that holds the
mutated line at product parameters, once from ``rtl/`` as gold and once
with the fault applied as gate. ``dv/mutants/equiv/apply.py`` writes the
mutated copy, finding the drawn line by its text as the mutant run does.
After elaboration every submodule instance is turned into a black box
with the ``blackbox`` pass, so each instance keeps its own ports and
parameters. The black boxes hold the same source on both sides, and eqy
proves every input of every instance equal, so the hidden logic cannot
tell the two designs apart. Every partition is proved with the ``sat``
strategy (temporal induction to depth 5). ``make equiv-<id>`` runs one
proof in ``$(BUILD)/equiv/<id>`` and fails unless eqy ends with PASS.
The times below were measured with ``EQUIV_JOBS=1`` except M27, which
ran two partitions at a time.

The table lists the surviving mutants and the result of each proof as
run.

.. list-table::
   :header-rows: 1

   * - Mutant
     - Module and parameters
     - Command
     - Result as run
   * - M06
     - dsk_axi_rd, product, submodules flattened
     - ``make equiv-M06``
     - PASS, 2,539 partitions (2,304 s)
   * - M07
     - dsk_coord
     - ``make formal-coord-idle``
     - Not run in eqy. eqy compares the two designs from any matched
       state rather than from reset, and the two registers that M07
       leaves uncleared differ after a reset, so their partitions would
       not match. The waiver rests
       on coord:idle (section 3) and on the reading that the registers
       are used only by the join and under it.
   * - M17
     - dsk_sched_cluster, 8 clusters, 2,048 nonzeros, 512 lines,
       8 open rows
     - ``make equiv-M17``
     - PASS (345 s) on the cluster that walked the record copy built
       from the tap. Not rerun on the per-cluster row opening, which
       rewrote dsk_sched_cluster and moved the drawn line.
   * - M27
     - dsk_acc_wbb (the write-back buffer of dsk_acc_cluster, which
       holds the drawn line), 4 banks, 12 write-back entries
     - ``make equiv-M27``
     - PASS (156 s with ``EQUIV_JOBS=2`` on a loaded machine). The
       earlier proof on dsk_acc_cluster, before the buffer became its
       own module, passed with 1,301 partitions (1,519 s)

Earlier configurations of M17 and M27 flattened the module with its
submodules and did not finish in 25 minutes.

An eqy run on M33 (dsk_part_seed alone, product parameters) did not
prove the partitions of seed_r and region_r. In SD_PICK with a turn
pending and the walker busy or ``i_stop`` high, the original waits while
the mutant moves to SD_QUEUE without a queue read. ``make test-part``
now reaches that state, because its stop-and-flush group sweeps the stop
cycle across the load, the seed and refinement, and the assertion
a_pick_reads_queue of dsk_part_seed fails on the mutant, so M33 was
killed and was no survivor. M33 has since left the table, because the
lane-parallel dsk_part has no dsk_part_seed.

9 Simulation form
=================

Each harness also states its properties as concurrent SVA in the
branch that is compiled without ``FORMAL``. That branch has no
environment assumptions, so it only holds under a testbench that keeps
the rules of section 4. No testbench instantiates a harness, so these
forms are not run in Verilator. They were parsed with
``verilator --lint-only``, where fv_coord passes ``-Wall`` without a
warning and fv_sched gives one warning of its own (PROCASSINIT on
``started_r``).

9.1 Checkers of the top-level testbench
---------------------------------------

The proved rules that no RTL assertion states are checked in every
top-level case by three checkers under ``dv/tb``, which ``tb_top`` binds
to dsk_top, dsk_sched and dsk_coord. Each checker reads the ports of its
unit and keeps its own record of the traffic. The slot-wait count of
tb_sched_check is the one exception (see below). A failing assertion
calls the testbench's failure routine with the assertion's name, so the
case ends in ``TB FAIL`` with that name as its reason. The properties
use implication and ``disable iff`` only, without ``or``, ``within`` or
``[->N]``, which Verilator accepts but does not check.

The table lists the checkers and the ports that each relies on.

.. list-table::
   :header-rows: 1

   * - Checker
     - Bound to
     - Ports read
   * - tb_axi_sva
     - dsk_top
     - The AW, W, AR and R handshakes, AWID, AWSIZE, AWBURST, WLAST,
       BREADY, ARID, ARLEN, ARSIZE, ARBURST, RID, ``i_rst_n``
   * - tb_sched_check
     - dsk_sched
     - ``i_job_start``, ``i_stop``, ``i_flush``, the window hand-over
       (``i_part_valid``, ``o_part_ready``, ``i_part.win.window``,
       ``i_part.win.nnz``), the operation queues (``o_op_valid``,
       ``i_op_ready``, ``o_op.kind``, ``wpar``, ``window``, ``valid``),
       ``o_key_valid``, ``i_key_ready``, ``i_wend_valid``,
       ``o_perf_stall_queue``, ``o_perf_stall_slot``, and in each
       cluster ``inst_row``, ``inst_ok`` and ``ev_retry``
   * - tb_coord_check
     - dsk_coord
     - ``i_job_start``, ``i_flush``, ``o_nz_valid``, ``i_rst_n``

The table lists each property with the proved assertion whose rule it
states.

.. list-table::
   :header-rows: 1

   * - Assertion
     - Rule
     - Proved by
   * - sva_reset_quiet
     - From the second cycle of reset, ARVALID, AWVALID, WVALID, RREADY
       and BREADY are low.
     - a_reset_quiet
   * - sva_ar_id_free
     - ARVALID never names an ID that still owes read beats.
     - a_ar_id_free
   * - sva_ar_size, sva_aw_size
     - Every AR and AW request has AxSIZE 6 and INCR bursts.
     - a_ar_size, a_aw_size
   * - sva_w_after_aw
     - WVALID is high only while an accepted write address is ahead of
       the burst's last beat.
     - a_w_after_aw
   * - sva_mac_window
     - A MAC operation leaving a queue belongs to a window that
       dsk_sched has taken and whose WENDs have not all left.
     - a_mac_valid_0/1
   * - sva_issue_once
     - The products of a window's MAC operations (one per set bit of
       ``valid``) never exceed the window's nonzero count.
     - a_mac_once_0/1, a_mac_once_x
   * - sva_mac_after_wend
     - No MAC operation of a window leaves a cluster's queue after that
       cluster's WEND of the window.
     - a_wend_all_0/1
   * - sva_wend_all
     - When the last WEND of a window leaves, exactly the window's
       nonzero count of products has left.
     - a_wend_all_0/1, with sva_issue_once
   * - sva_issue_bound
     - The last WEND of a window leaves within 25 + 3 x nnz counted
       cycles of the window's first offer, plus what is left of the
       limit of the other window if it is still open, as in
       sched:bound.
     - a_issue_bound
   * - sva_idle_quiet
     - From a reset or a flush until the next job start, ``o_nz_valid``
       is low.
     - a_idle_quiet

The simulation forms of the issue rules are weaker than the proofs in
one respect. The ports carry no nonzero index, and a window can hold two
nonzeros with the same keys and value, so issue-once is checked as a
count. A nonzero issued twice while another is never issued is caught
only by the proof. The WEND rule is checked per window, with every
cluster's WEND, and per cluster as the absence of MAC operations after
its WEND.

The issue bound holds in the proof with every consumer always ready and
a free slot for every row, and at the top level the row cache, the
clusters and the accumulators hold dsk_sched back. The checker therefore
counts a window's age only in cycles in which no queue output and no
window key waits for its consumer, neither stall report is high, no WEND
that has left its queue is still to come back on ``i_wend_valid``, and
no row waits for a slot. A row waits for a slot from the install that
rejects its open until the install of its retry, and while its lookup is
held because no slot is on hand (dsk_sched notes, section 4), which
``o_perf_stall_slot`` reports. No port shows a retry, so the count of
rejected rows is read from the install stage of each cluster, and it is
the one place where tb_sched_check reads inside dsk_sched. The check
stops at ``i_stop`` until the next flush or job start, because a stopped
window never ends. As each window ends, the checker prints its number,
its slack against its limit and the cycles from its offer to its last
WEND in which a row waited for a slot. Two open windows both count a
cycle in which a row waits. At the end of a case it prints the windows
and products it has seen, the least slack of any window against its
limit and the cycles in which a row waited for a slot (``SCHED
CHECK``).

The slot waits are left out because no proof has them. The harness
limits each window to ACC_LINES / 2 rows per cluster at one line per
row, so the first two windows always find a never-used slot, and a
victim (a row of window w - 2 or older) cannot exist before the third
window. From the third window on, a window whose rows find neither a
never-used nor a returned slot takes a victim per row. Up to four
victims wait in the victim queue, and further rows open at the rate of
the victim search (dsk_sched notes, sections 6 and 7). The bound
therefore covers the walk, and the time that rows wait for slots,
whether from dsk_acc or from the victim search, is not bounded by the
issue bound. ``make test-sched-victims`` holds windows whose rows take
victims to the rate of the rows cases.

9.2 Faults that fire the checkers
---------------------------------

Each property was shown to fail on one deliberate fault. The fault was
applied as a one-line change to a copy of the tree in the build folder,
the two-cluster top-level testbench was built from the copy, and one
top-level case was run (``make top-small-<case>``). The table gives the
fault, the case and the assertion that ended the run. The unmodified
tree passes the same cases (section 9.3).

.. list-table::
   :header-rows: 1

   * - Fault (file, new line)
     - Case
     - Assertion fired, ``TB FAIL`` reason
   * - ``rtl/axi/dsk_axi.sv``, ``assign o_mem_arsize = 3'd5;`` in place
       of ``SIZE_64B``
     - fp32_order2_c0_k1_cin
     - sva_ar_size, ``AXI sva_ar_size: ARSIZE 5 ARBURST 1``
   * - ``rtl/axi/dsk_axi_rd.sv``, ``assign o_rready = 1'b1;`` in place
       of ``i_rst_n``
     - fp32_order2_c0_k1_cin
     - sva_reset_quiet, ``AXI sva_reset_quiet: master VALID or READY
       high in reset``
   * - ``rtl/axi/dsk_axi_rd.sv``, every read issued with ID 0
       (``ar_push.id = '0;`` in place of ``new_id``), in the
       three-fault copy below
     - fp32_order2_c0_k1_cin
     - sva_ar_id_free, ``AXI sva_ar_id_free: read ID 0 reused while
       outstanding``
   * - ``rtl/axi/dsk_axi_wr.sv``, the first beat of a burst no longer
       waits for its address credit (``&& 1'b1;`` in place of
       ``&& (mid_r || (aw_credit_r != '0));``)
     - fp32_order3_c1_k128_backlog
     - sva_w_after_aw, ``AXI sva_w_after_aw: WVALID with no write
       address ahead``
   * - ``rtl/sched/dsk_sched_cluster.sv``, a context stays full after
       its group is pushed (``grp_full_r[cand] <= 1'b1;``)
     - fp32_order2_c0_k1_cin
     - sva_issue_bound, ``sched sva_issue_bound: window parity 0 open
       746 cycles, limit 745``. The context never asks for its next
       record, so its row never ends.
   * - ``rtl/sched/dsk_sched_cluster.sv``, a pushed group keeps its valid
       bits (``grp_valid_r[cand] <= grp_valid_r[cand];`` in place of
       ``'0``), in the three-fault copy
     - int8_order5_c14_k16_zero
     - sva_issue_once, ``sched sva_issue_once: window 0 issued 242 of
       240 products``
   * - ``rtl/sched/dsk_sched_cluster.sv``, the last group of a row leaves
       as a WEND (``mac_op.kind = ctx_end_r[cand] ? OP_WEND : OP_MAC;``),
       in the three-fault copy
     - fp32_order2_c0_k1_cin
     - sva_mac_after_wend, ``sched sva_mac_after_wend: cluster 0 MAC of
       window 0 after WEND``
   * - ``rtl/coord/dsk_coord.sv``, the join stage always valid
       (``valid_r[0] <= 1'b1;`` in place of ``join_fire``)
     - fp32_order2_c0_k1_cin
     - sva_idle_quiet, ``coord sva_idle_quiet: nonzero offered before
       the job start``

Three first attempts did not reach the checker and are kept here
because they show where the RTL's own assertions already stand:

- ``.i_take (1'b0)`` on the read ID pool of dsk_axi_rd. The pool never
  marked an ID busy, and a_rid_busy of dsk_axi_rd fired at the first
  read response, before any ID was offered again.
- ``mac_done`` without ``!cand_any`` in dsk_sched_cluster, so that WEND
  could leave with groups still to issue. a_next_on_active of
  dsk_sched_cluster fired first.
- The address-credit fault above on fp32_order2_c0_k1_cin, which
  passed, because no write address there was held long enough for a
  beat to overtake it. fp32_order3_c1_k128_backlog, with 30%
  backpressure, fired.

The fault meant for issue-once, a context that stays full after its
group is pushed, hung the row instead, so it is listed as the issue
bound's fault. The ID, issue-once and WEND faults were built into one
copy to save two builds. Each fault line there is guarded by its own
plusarg (for example ``$test$plusargs("fault_once") ? grp_valid_r[cand]
: '0``), each case was run with one plusarg, and the same copy passed
fp32_order2_c0_k1_cin with none. sva_aw_size, sva_mac_window and
sva_wend_all were not shown firing on a fault of their own.

9.3 Unmodified tree
-------------------

The copy of the unmodified tree that the faults were applied to was
built the same way, and these cases passed on it with every checker in
place. The ``SCHED CHECK`` line gives the windows that ended, the
products issued and the least slack of any window against its limit, in
counted cycles.

.. list-table::
   :header-rows: 1

   * - Case
     - Windows
     - Products
     - Least slack
   * - fp32_order2_c0_k1_cin
     - 1
     - 240
     - 537
   * - fp32_order3_c1_k128_backlog
     - 11
     - 700
     - 130
   * - int8_order5_c14_k16_zero
     - 1
     - 240
     - 671
   * - bf16_order3_c02_k512_zero
     - 3
     - 125
     - 168
   * - fp16_order4_c01_k128_cin
     - 1
     - 240
     - 695
   * - e4m3_order4_c013_k20_zero
     - 1
     - 240
     - 359
   * - e5m2_order5_c4_k17_cin
     - 1
     - 240
     - 363
   * - fp32_order6_c135_k17_cin
     - 1
     - 240
     - 686
   * - fp32_order3_c1_k512_recur
     - 4
     - 512
     - 375
   * - resident_evict_return_k512
     - 6
     - 192
     - 87
   * - resident_moved_row
     - 4
     - 537
     - 378
   * - move_fp32_k511_ccap_lowbal_seed1
     - 6
     - 1,152
     - 567
   * - reset_phase_partition
     - 1
     - 150
     - 420
   * - reset_phase_merge
     - 3
     - 416
     - 367
   * - abort_traffic_full
     - 4
     - 356
     - 162
   * - index_err_mode2
     - 1
     - 120
     - 232
   * - slverr_rd_coord
     - 1
     - 120
     - 205

The hand-written cases script_smoke and csr_first_cycle also passed
(``make tb-small-case-<case>``). Before the report line was added, the
main tree passed fp32_order2_c0_k1_cin, int8_order5_c14_k16_zero,
fp16_order4_c01_k128_cin, resident_moved_row, fp32_order3_c0_k512_ccap,
reset_phase_partition, abort_status_write_failed and
e4m3_order4_c013_k20_zero with the same assertions. The rest of the
top-level suite and the product build (eight clusters, 2,048 nonzeros)
were not run with the checkers. The least slack of 87 counted cycles
(resident_evict_return_k512) is the closest any window came to its
limit, so the limit of 25 + 3 x nnz held with room in every window of
these cases. These cases were run on the dsk_sched before its
per-cluster row opening and were not rerun with the checkers since.

9.4 Proved rules and RTL assertions
-----------------------------------

The concurrent assertions at the end of each RTL module also run in
Verilator, in every unit and top-level test compiled with ``--assert``.
The table pairs each proved assertion with the RTL assertion or checker
that states its rule, as read from the sources. "Same" means the
assertion states the rule on the unit's own signals, and "part" means it
states a part of the rule.

.. list-table::
   :header-rows: 1

   * - Harness assertion
     - RTL assertion
     - Match
   * - a_ar_hold
     - dsk_axi_rd a_ar_hold
     - same
   * - a_aw_hold, a_w_hold
     - dsk_axi_wr a_aw_hold, a_w_hold
     - same
   * - a_ar_page, a_aw_page
     - dsk_axi a_page, a_page_w
     - same
   * - a_ar_len, a_aw_len
     - dsk_axi a_page, a_page_w
     - part. The page sums take the length modulo 128, so a length of
       128 or more is not caught.
   * - a_ar_size, a_aw_size
     - tb_axi_sva sva_ar_size, sva_aw_size
     - same
   * - a_ar_id_free
     - tb_axi_sva sva_ar_id_free
     - same
   * - a_w_after_aw
     - tb_axi_sva sva_w_after_aw
     - same
   * - a_w_last
     - dsk_axi_wr a_beats_match
     - part. WLAST is checked against the final part of the buffered
       data, not against AWLEN.
   * - a_reset_quiet
     - tb_axi_sva sva_reset_quiet
     - same
   * - a_write_order, a_read_after_write
     - dsk_wb_order a_start_serial, a_start_ticket
     - part. A merge of an order bucket, which holds every merge of its
       row, starts only after the write response or drop of the merge
       before it. The harness checks the requests at the memory side.
   * - a_window_order
     - dsk_wb_order a_start_ticket
     - part. Merges of a bucket start in ticket order, which is the
       order in which their partials arrive. That partials arrive in
       the order of their first windows is not asserted.
   * - a_mac_valid_0/1, a_mac_once_0/1, a_mac_once_x, a_wend_all_0/1
     - tb_sched_check sva_mac_window, sva_issue_once,
       sva_mac_after_wend, sva_wend_all
     - part. Issue-once is a count (section 9.1), and a MAC's row and
       cluster are not checked.
   * - a_issue_bound
     - tb_sched_check sva_issue_bound
     - same rule, with the cycles in which a consumer holds dsk_sched
       left out
   * - a_row_count, a_entry_row
     - dsk_part a_all_placed, a_listed_rows
     - part. Every row is placed when the output sweep starts, and at
       the offer each cluster has listed as many rows as it counts. The
       harness checks the list reads.
   * - a_one_owner
     - none
     - No RTL assertion states that a row is listed once.
   * - a_carry_owner
     - none
     - No RTL assertion compares a carried row's cluster with that of
       its previous row.
   * - a_idle_quiet
     - tb_coord_check sva_idle_quiet
     - same rule on the output of dsk_coord rather than on each
       coordinate stream

10 Planted faults under the proofs
==================================

A bounded proof that cannot fail says nothing, so each assertion of the
dsk_part and dsk_sched harnesses is paired with one planted fault that
should make its proof fail. The faults are deliberate test bugs, kept
in ``formal/faults.tsv`` as the original text and the faulty text of one
line of the RTL. ``formal/fault.py`` copies ``rtl/`` and ``formal/``
into ``$(BUILD)/formal-fault/<fault>``, applies the fault to the copy
(it stops when the original text is not found exactly once) and runs
the fault's task from the copy at the task's full depth, with the
task's own engine. ``make formal-fault-<fault>`` runs one fault and
``make formal-faults`` runs them all, one at a time. A fault counts as
caught only when sby ends with FAIL and names the fault's assertion in
a counterexample. The product tree is never changed.

The assertions of the RTL modules are not part of the proof models
(only the harness assertions are read into them), so a fault is caught
by the harness or not at all.


The table gives each fault, its task and the result as run with
``make formal-fault-<fault>`` (``formal/fault.py``). The four faults
of dsk_part were last run on RTL b5706cb at the depths of section 3,
one at a time beside the proofs of section 3.2. The sched faults were
run on earlier RTL, one or two at a time, at the depth that the task
had when each was run, under a load of 13 to 20 (wend_held on RTL
dcf801d). A step is the step of the failing assertion in the
counterexample. The original text of carry_aff_zero left
dsk_part_build with commit 5ebdb8c, which pipelined its row load, so
the fault could not be applied to any RTL from then on, 24bbb03 and
25f2fd6 included, and ``formal/fault.py`` stopped on it on b5706cb.
The fault was moved to the register that now holds the affinity of a
carried row (``fin_aff_r``). Every other original text of the table
was found exactly once in RTL b5706cb.

.. list-table::
   :header-rows: 1

   * - Fault
     - Change (file, new line)
     - Task and assertion
     - Result as run
   * - row_uncounted
     - ``rtl/part/dsk_part_out.sv``, the list counter skips the entry of
       row 0 (``if (list_we[c] && (list_row[c] != '0)) begin``), so the
       next row of that cluster overwrites it and the cluster's count
       is one short
     - part:count, a_row_count
     - Caught at depth 73 on b5706cb. FAIL, a_row_count at step 69
       (168 s). At depth 69 on an earlier dsk_part: step 67, the offer
       of the first window (909 s).
   * - row_id_plus
     - ``rtl/part/dsk_part_out.sv``, every list entry names the next
       row (``list_row[c] = ID_W'(32'(word_r) * N + s + 1);``)
     - part:count, a_entry_row
     - Caught at depth 73 on b5706cb. FAIL, a_entry_row at step 70
       (201 s). At depth 69 on an earlier dsk_part: step 68, the first
       list read (1,471 s to ABC's counterexample). That run was made before the fault
       copies replayed traces by simulation, and the smtbmc replay of
       sby was stopped after 8 minutes. The trace was then replayed with
       the ``sim`` command of Yosys on the run's own model, which named
       a_entry_row at step 68.
   * - row_id_word
     - ``rtl/part/dsk_part_out.sv``, every row of a placement word is
       listed as the word's first row (``list_row[c] =
       ID_W'(32'(word_r) * N);``), so in a window of two rows row 0
       sits at two list positions
     - part:owner, a_one_owner
     - Caught at depth 79 on b5706cb. FAIL, a_one_owner at step 72
       (236 s). Caught at depth 77 with the windows at their earliest
       timing (``FV_EARLY``, RTL dcf801d), at step 70 (270 s). The environment of the proof offers a two-row window earlier
       than the pinned path of section 5. Caught before at step 70 with
       the timing free (900 s).
   * - mac_window
     - ``rtl/sched/dsk_sched_cluster.sv``, MAC operations carry the
       next window number (``mac_op.window = window_r + 1'b1;``)
     - sched:once, a_issue_once (a MAC names a valid nonzero of its
       window)
     - Caught at depth 30. FAIL, a_issue_once at step 26, the first MAC
       operation (283 s).
   * - walk_stuck
     - ``rtl/sched/dsk_sched_cluster.sv``, the record walk of a row
       does not advance (``ctx_next_r[rec_ctx[p]] <=
       ctx_next_r[rec_ctx[p]];``), so the latest record of a row of
       two nonzeros issues again
     - sched:once, a_issue_once (no nonzero issues twice)
     - Not caught at depth 30: PASS (460 s). The nonzero issues again
       at step 30, after the depth (section 7). At the new depth of 31:
       caught, FAIL, a_issue_once at step 30 (636 s).
   * - wend_early
     - ``rtl/sched/dsk_sched_cluster.sv``, the MAC phase ends while
       open rows still hold groups (``assign mac_done =
       !rows_pending && !drain_valid;``)
     - sched:once, a_issue_once (every nonzero has issued at the WEND)
     - Caught at depth 30. FAIL, a_issue_once at step 24, a WEND of a
       cluster with a nonzero not yet issued (321 s).
   * - wend_held
     - ``rtl/sched/dsk_sched_cluster.sv``, the WEND is never pushed
       (``push_valid = 1'b0;`` in the P_WEND arm)
     - sched:bound, a_issue_bound
     - Caught at depth 37 (``make formal-fault-wend_held``, RTL
       dcf801d). FAIL, a_issue_bound at step 32, where the limit of a
       one-nonzero first window runs out (243 s). At the earlier depth
       of 36: caught at step 32 (207 s).
   * - carry_aff_zero
     - ``rtl/part/dsk_part_build.sv``, every carried row takes cluster 0
       as its affinity (``fin_aff_r  <= '0;``, on dcf801d
       ``hold_aff_r[s] <= '0;``), so a row carried from cluster 1 is
       placed on cluster 0
     - part:carry, a_carry_owner
     - Caught at depth 136 on b5706cb. FAIL, a_carry_owner at step
       133, the first step at which a carried row can be read back
       (727 s). At depth 132 on dcf801d: step 129 (745 s).
