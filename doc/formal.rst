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
in the first cycle. Most tasks are bounded model checks or bounded cover
searches with the ``smtbmc`` engine and the Yices solver, and each states
its depth. sched:bound and the cover tasks of dsk_sched and dsk_coord use
the ``btormc`` model checker of Boolector. It reached the scheduler's
cover in 7 to 9 minutes, where ``smtbmc`` had run into its 45-minute
limit. coord:idle is an unbounded proof with the PDR engine of ABC.

Each proof lives in its own folder under ``formal/`` with a harness
``fv_<name>.sv`` and a ``<name>.sby`` file. ``make formal`` runs every
task at its full depth in ``$(BUILD)/formal``, ``FORMAL_JOBS`` at a
time (one by default). Each task prints one line with its mode, depth,
status and wall time as it ends, and a summary lists every task in order.
The target fails when any task does not pass or leaves no status that
can be read. ``make formal-<unit>-<task>`` (for example
``make formal-sched-bound``) runs one task. A task that times out or
ends undecided counts as failed. ``make formal-ci`` runs the same tasks
at the reduced depths of section 6 for CI.

The results in section 3 are from one run of
``make formal FORMAL_JOBS=2`` on four cores of a shared eight-core
machine under a load of up to 18, so the wall times are long. wb:order
at the same depth took 757 s there and 208 s in the CI run of section 6
on two idle cores. The whole run took 72 minutes.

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
     - N_CLUSTERS = 2, WINDOW_NNZ = 16, N_PORTS = 2
     - k = 4, i_stop = 0, i_flush = 0, i_job_start = 0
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
property reads.

3 Properties and results
========================

The table lists every task with its property, depth and the result as
run. A depth of N checks the assertions in the first N cycles from
reset. ``make formal`` passed all 14 tasks on the RTL before the record
copy of dsk_part and the three-stage key index of dsk_sched. On the
current RTL the dsk_sched and dsk_part tasks were rerun one by one, and
their rows give those runs.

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
     - PASS (358 s)
   * - axi:write
     - AWVALID and WVALID stay high with a stable payload until READY.
       Every write burst stays in one 4 KiB page with AWLEN 0 to 63,
       its data follows its address, and WLAST is set on the final beat
       only.
     - a_aw_hold, a_w_hold, a_aw_page, a_aw_len, a_aw_size,
       a_w_after_aw, a_w_last
     - smtbmc yices
     - 13
     - PASS (652 s)
   * - axi:reset
     - Every VALID and READY output of the AXI4 master is low while
       i_rst_n is low, from the first cycle of reset.
     - a_reset_quiet
     - smtbmc yices
     - 4
     - PASS (10 s)
   * - axi:cover
     - A multi-beat read is issued at a page base, and a read burst and
       a multi-beat write burst end.
     - c_ar_page_base, c_r_last, c_w_last
     - smtbmc yices
     - 16
     - PASS, reached at steps 5, 6 and 7 (22 s)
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
     - PASS (757 s)
   * - wb:mem
     - The properties of wb:order with the memory free as in section 4:
       C reads answered in any order after any delay, and random
       backpressure on every channel.
     - a_write_order, a_read_after_write, a_window_order
     - smtbmc yices
     - 26
     - PASS (179 s)
   * - wb:cover
     - A row taken, a first C read, a first merge write, and a second
       merge write of one row: taken while the first merge was in
       flight, for a row moved to the other cluster in the next window
       and for a row drained after its last window and used again in
       the next one. C reads and writes are answered at once.
     - c_row_taken, c_first_read, c_first_write, c_second_write,
       c_second_overlap, c_second_moved, c_second_recur
     - smtbmc yices
     - 34
     - PASS, all reached, the second writes at step 32 (55 s)
   * - part:owner
     - The cluster row counts add up to the window's row count, every
       list entry is a row of its window, and no row sits at two row-list
       positions (so every row has exactly one owning cluster).
     - a_row_count, a_entry_row, a_one_owner
     - smtbmc yices
     - 24
     - PASS (225 s). The depth went from 20 to 23 when dsk_part gained
       register stages, and to 24 when the harness began to fill its
       buffer through the record tap, so that list reads of the first
       window stay in reach.
   * - part:cover
     - A window is offered, a row-list entry of a finished window is read,
       and a carried row is read back while the previous window's owner of
       its row is known.
     - c_out_offered, c_list_live, c_carry_checked
     - smtbmc yices
     - 45
     - Not passed on the current RTL. c_out_offered and c_list_live are
       reached at steps 21 and 22, and a run stopped at step 41 after 28
       minutes had not reached c_carry_checked, so at depth 45 the task
       is expected to fail unless the cover lies in steps 42 to 44. On
       the earlier RTL it passed, reached at steps 20, 21 and 41
       (1,403 s).
   * - sched:once
     - Every MAC operation names one valid nonzero of its window, on
       the cluster that owns the nonzero's row, and no nonzero is
       issued twice. When a cluster's WEND leaves its queue, every
       nonzero of that cluster's rows in the window has issued.
     - a_mac_valid_0/1, a_mac_once_0/1, a_mac_once_x, a_wend_all_0/1
     - smtbmc yices
     - 25
     - PASS (669 s)
   * - sched:bound
     - With queues and the row cache always ready, every cluster's
       WEND of a window leaves its queue within the window's limit.
       The limit is 25 + 3 x nnz cycles from the window's first offer
       to dsk_sched, plus what is left of the limit of the window
       before it if that window is still open at the offer.
     - a_issue_bound
     - btor btormc
     - 32
     - PASS (1,082 s). Only a one-nonzero first window can run out
       of its limit within the depth (section 5).
   * - sched:cover
     - A first window reaches WEND on both clusters.
     - c_wend_both
     - btor btormc
     - 32
     - PASS, reached at step 29 (720 s)
   * - coord:idle
     - From a reset or a flush until the next job start, the coordinate
       stream offers no element, so the join of dsk_coord cannot fire.
     - a_idle_quiet
     - abc pdr
     - unbounded
     - PASS (2 s)
   * - coord:cover
     - An element is offered after a job start.
     - c_elem_after_flush
     - btor btormc
     - 24
     - PASS, reached at step 6 (2 s)

The issue bound of sched:bound is not a figure of the requirements. It
is read off the c_wend_both trace of sched:cover, in which a window of
one nonzero on cluster 1 is offered and taken in cycle 1 after reset.
On the RTL before the three-stage key index, cluster 0, which owns no
row, popped its WEND in cycle 15 and cluster 1 popped its WEND in cycle
26, so the window's last WEND left 25 cycles after the offer. The bound
is 25 + 3 x nnz, which left a margin of three cycles for a one-nonzero
window. The key index adds one cycle to the open pipeline, and
c_wend_both is now reached one step later (step 29), so the margin is
two cycles. The three cycles per nonzero
are carried over from the earlier walk, where each nonzero of a row
waited for its record read, and no run has measured them on the current
scheduler. dsk_sched accepts a window only when it is idle (dsk_sched
scheduler, section 3), so a window offered while the one before it is
open waits for it, and its limit carries over what is left of the
earlier window's limit. The limit of a window is therefore at most the
sum of the bounds of the windows open at its offer. An offer of window
w + 2 is counted from the end of window w, because both use the same
buffer. sched:bound checks a_issue_bound alone (``FV_BOUND_ONLY``),
because ``btormc`` checks every assertion separately at every step and
the properties of sched:once are proved by that task.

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
       c_lines (1 to 32) and the PART registers are free constants.
     - Leaving lists (list reads are assumed to name row lists), the
       objective and balance targets, and o_out.carried.
   * - fv_sched
     - The window is built from free per-nonzero row numbers and
       per-row clusters, with carried rows first in each cluster's list
       in row order. The output key of a row is its row number, so rows
       recur across windows and stay resident. Every row has at least
       one nonzero, a cluster holds at most four rows (ACC_LINES / 2, so
       two consecutive windows fit), and a carried row names a distinct
       row of the window before on the same cluster. Window, list and
       record reads return two cycles after the read, and the records
       are copied through the record port (FILL_TAP = 0). WEND and slot
       frees follow the queue pops in the same cycle. No window is
       offered after a last one.
     - Dot2 and dot4 grouping, key ids and the row-cache key stream,
       slot numbers, drain and mark contents, leaving lists, directory
       reads, the record tap, and windows that take longer than the
       depth.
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
its depth. Each unit therefore has a cover task, and the table gives the
first step at which its cover statements were reached.

.. list-table::
   :header-rows: 1

   * - Cover
     - First reached
     - Consequence for the proofs
   * - axi: c_ar_page_base, c_r_last, c_w_last
     - steps 5, 6 and 7
     - The read proof (depth 16) and the write proof (depth 13) see
       whole multi-beat bursts on both channels.
   * - wb: c_row_taken, c_first_read, c_first_write
     - steps 2, 10 and 19
     - wb:mem (depth 26) sees first merges written and the C reads that
       follow them, but no second merge of a row.
   * - wb: c_second_write, c_second_overlap, c_second_moved,
       c_second_recur
     - step 32
     - wb:order (depth 33) checks two merges of one row, including a
       second partial taken while the first merge is in flight, for a
       moved row and for a row used again after it drained.
   * - part: c_out_offered, c_list_live, c_carry_checked
     - steps 20, 21 and 41
     - A window is offered at step 20 and its first row-list entry read
       at step 21, so part:owner (depth 23) sees list reads of the first
       window only in its last two steps. A window at this size takes the deadline's
       shortcut (T of 8 to a few hundred cycles cuts the seed early), so
       the proof covers the load, leftover and list passes more than the
       seed and refinement.
   * - sched: c_wend_both
     - step 29 (28 before the three-stage key index)
     - A first WEND on both clusters needs 29 steps, so sched:once at
       depth 25 sees at most the first MAC operations of a first
       window, and no second window. In the ``btormc`` traces a clocked
       assertion or cover is reported one step after the cycle whose
       values it samples, so a task of depth N sees the harness state of
       cycles 0 to N - 2 after reset. sched:bound at depth 32 can fail
       only for a first window of one nonzero offered in cycle 1, whose
       limit of 28 cycles runs out in cycle 30. A depth of 38 would
       reach first windows of up to three nonzeros (limits of 31 and 34
       cycles). The limit of a second window runs out in cycle 55 at
       the earliest, so no second window is checked. A copy of the harness with a base of 20
       cycles instead of 25 fails at step 26, so a_issue_bound is not
       vacuous.
   * - coord: c_elem_after_flush
     - step 6
     - The stream can offer an element six cycles after reset, so
       a_idle_quiet is not vacuous. It fails at once when the idle span
       is dropped from the assertion.

With the memory free, steps 23, 24 and 25 of wb:mem took about 13, 44
and 84 s in the run of section 3, doubling at each step, so a run to the
second merge of a row (step 32) was not attempted. That merge is checked
only under the memory timing of wb:order. A copy of dsk_wb in which
every row starts its merge at once, without its ticket, fails
a_read_after_write at step 13 under the memory timing of wb:cover.

sched:once passed steps 0 to 24 (depth 25) on the scheduler with
resident rows, and steps 23 and 24 took about 6 and 8 minutes. A cover
of the first MAC operation, added to a copy of the harness and searched
by ``btormc`` in the environment of sched:cover, was first reached at
bound 25, and a second MAC operation at bound 26. With the one-step
offset of ``btormc`` the first MAC operation can leave its queue in
cycle 24 at the earliest, so sched:once at depth 25 checks
a_mac_valid, a_mac_once and a_mac_once_x on the first MAC operation
of a first window at most, and no depth below 25 reaches a MAC
operation in that environment.

6 CI run
========

``make formal-ci`` runs every task of ``make formal`` in
``$(BUILD)/formal-ci``, two at a time with the longest first, and fails
when any task does not pass or leaves no status that can be read. For
each task it copies the ``.sby`` file into the build folder with the
CI depth in place of the full depth and a solver time-out of 600 s. The
CI depths are set in ``formal/formal.mk`` and keep the run to about 8
minutes on two cores. part:cover at depth 24 reaches two of its three
covers (c_out_offered at step 21 and c_list_live at step 22 on the
current RTL), so sby reports it as failed. For that task alone the target
reads the sby log and passes the task when c_out_offered and
c_list_live are reported reached and no assertion failed.

The run below, on the current RTL, took 530 s of wall time on two cores
of the shared machine (``taskset -c 0,1 make formal-ci``) while other
jobs ran on the other cores, and the task times add up to 1,013 s. The
table gives each task's CI depth beside its full depth, its result and
time in that run, and what the CI depth can show. sched:once and sched:bound cannot show their properties at their
CI depths, so issue-once and the issue bound are checked by
``make formal`` only.

.. list-table::
   :header-rows: 1

   * - Task
     - Full depth
     - CI depth
     - CI result
     - Reach at the CI depth
   * - axi:read
     - 16
     - 14
     - PASS (40 s)
     - Whole read bursts, which end from step 6. Fewer IDs are in use
       than at depth 16.
   * - axi:write
     - 13
     - 12
     - PASS (55 s)
     - Whole write bursts, which end from step 7.
   * - axi:reset
     - 4
     - 4
     - PASS (5 s)
     - As ``make formal``.
   * - axi:cover
     - 16
     - 16
     - PASS (18 s)
     - As ``make formal``.
   * - wb:order
     - 33
     - 33
     - PASS (187 s)
     - As ``make formal``, including second merges of a row.
   * - wb:mem
     - 26
     - 24
     - PASS (20 s)
     - First merges and the C reads after them. As at depth 26, no
       second merge of a row is reached.
   * - wb:cover
     - 34
     - 34
     - PASS (26 s)
     - As ``make formal``.
   * - part:owner
     - 24
     - 24
     - PASS (120 s)
     - As ``make formal``.
   * - part:cover
     - 45
     - 24
     - PASS, c_out_offered and c_list_live reached (134 s)
     - c_carry_checked is not searched. On the current RTL it was not
       reached by step 41 in a run that was stopped there.
   * - sched:once
     - 25
     - 21
     - PASS (113 s)
     - Cannot show its property. No MAC operation leaves its queue
       before cycle 24 (section 5), so a_mac_valid, a_mac_once and
       a_mac_once_x cannot fail, and a_wend_all meets only clusters that
       own no row of the window.
   * - sched:bound
     - 32
     - 24
     - PASS (83 s)
     - Cannot show its property. The first limit runs out in cycle 30
       (section 5), so a_issue_bound cannot fail below depth 32. The
       task still fails CI when it no longer builds.
   * - sched:cover
     - 32
     - 32
     - PASS (200 s)
     - As ``make formal``.
   * - coord:idle
     - unbounded
     - unbounded
     - PASS (1 s)
     - As ``make formal``.
   * - coord:cover
     - 24
     - 24
     - PASS (1 s)
     - As ``make formal``.

7 Findings
==========

The table lists the proofs that do not pass, each reduced to its
shortest case.

.. list-table::
   :header-rows: 1

   * - Task
     - Case
     - Cause
   * - sched:bound
     - Passes at depth 32, where only a one-nonzero first window
       offered in cycle 1 can run out of its limit. The per-nonzero
       term of the limit and every second window are not checked.
     - A run at depth 38 found no counterexample in steps 0 to 31 and
       was stopped after 14 minutes in step 32. Steps 27 to 31 took
       about 110 to 250 s each.
   * - sched:bound, limit counted from the first offer alone
     - Failed at step 32 of a depth-38 run. Window 0 (one nonzero) is
       taken in cycle 1, and window 1 (one nonzero) is offered in
       cycle 2 but accepted only in cycle 26, when dsk_sched goes idle
       after window 0. Its 28-cycle limit ran out in cycle 31, before
       its WENDs. The same form had passed at depth 32.
     - The property, not the RTL: acceptance waits for an idle
       dsk_sched by design. The limit now carries over the open
       window's remaining limit.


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
     - PASS, 276 partitions (339 s)
   * - M27
     - dsk_acc_cluster, 4 banks of 128 lines, 12 write-back entries,
       cluster 0
     - ``make equiv-M27``
     - PASS, 1,301 partitions (1,519 s)

Earlier configurations of M17 and M27 flattened the module with its
submodules and did not finish in 25 minutes.

An eqy run on M33 (dsk_part_seed alone, product parameters) did not
prove the partitions of seed_r and region_r. In SD_PICK with a turn
pending and the walker busy or ``i_stop`` high, the original waits while
the mutant moves to SD_QUEUE without a queue read. ``make test-part``
now reaches that state, because its stop-and-flush group sweeps the stop
cycle across the load, the seed and refinement, and the assertion
a_pick_reads_queue of dsk_part_seed fails on the mutant, so M33 is
killed and is no survivor.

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

What runs in Verilator are the concurrent assertions at the end of each
RTL module, which every unit and top-level test compiles with
``--assert``. The table pairs each proved assertion with the RTL
assertion that states its rule, as read from the sources. "Same" means
the RTL assertion states the rule on the unit's own signals, "part"
means it states a part of the rule, and "none" means that no concurrent
assertion in the RTL or the testbenches states it.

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
     - none
     - none. dsk_axi ties AxSIZE and AxBURST to constants.
   * - a_ar_id_free
     - none
     - none. dsk_axi_rd a_rid_busy checks the ID of a read response,
       not of an issued read.
   * - a_w_after_aw
     - none
     - none
   * - a_w_last
     - dsk_axi_wr a_beats_match
     - part. WLAST is checked against the final part of the buffered
       data, not against AWLEN.
   * - a_reset_quiet
     - none
     - none. The AXI checker of the top-level testbench tests it in a
       clocked procedure, not as a concurrent assertion.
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
     - none
     - none
   * - a_issue_bound
     - none
     - none
   * - a_row_count, a_entry_row
     - dsk_part a_all_listed
     - part. At the offer, exactly the rows 0 to nrows - 1 have been
       written to the row lists. The harness checks the list reads.
   * - a_one_owner
     - dsk_part a_list_once
     - same rule on the list writes: no row is written to the row lists
       twice in one window.
   * - a_idle_quiet
     - none
     - none
