=====================================
Doeskin-SpTC formal proofs
=====================================

1 Design
========

Four units carry SymbiYosys proofs at the formal size of the
architecture (a window of 16 nonzeros, two clusters, k = 4, one
accumulator line per row). Each proof has a harness module that
instantiates one unit, drives its inputs from free variables and
restricts them with assumptions to what the neighbouring units and the
memory system may do. The harness keeps a small reference record of
the traffic it has seen and states each property as an immediate
assertion or as a clocked ``assert property`` of one expression, the
forms that Yosys accepts. Yosys reads the design with ``read_slang``.
Every task is a bounded model check or a bounded cover search with the
``smtbmc`` engine and the Yices solver. It starts from an arbitrary
register state with reset asserted in the first cycle and states its
depth. No proof is unbounded.

Each proof lives in its own folder under ``formal/`` with a harness
``fv_<name>.sv`` and a ``<name>.sby`` file. ``make formal`` runs every
task in ``$(BUILD)/formal``, prints one line per task with its mode,
depth and status, and fails when any task does not pass. A task that
times out or ends undecided counts as failed.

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
     - N_CLUSTERS = 2, MERGE_LINES = 16
     - c_lines = 1, k = 4, FP32, C base 0, C stride 64 bytes,
       i_job_start = 0, i_stop = 0, i_flush = 0
   * - fv_part
     - dsk_part
     - N_CLUSTERS = 2, WINDOW_NNZ = 16, N_PORTS = 2
     - c_lines = 1, k = 4, i_stop = 0, i_flush = 0
   * - fv_sched
     - dsk_sched
     - N_CLUSTERS = 2, WINDOW_NNZ = 16, ACC_LINES = 8
     - FP32 (one product per operation), c_lines = 1, k = 4,
       c_rows_cap = 8, i_job_start = 0, i_stop = 0, i_flush = 0

The AXI proofs use eight IDs rather than the four outstanding reads of
the formal size, so the ID pool runs dry later than at that size and
pool exhaustion is reached only near the end of the read proof's
depth, if at all. dsk_wb needs at least 16 merge lines because its
merge buffer has eight banks.

3 Properties and results
========================

The table lists every task with its property, depth and the result as
run. A depth of N checks the assertions in the first N cycles from
reset.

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
     - PASS
   * - axi:write
     - AWVALID and WVALID stay high with a stable payload until READY.
       Every write burst stays in one 4 KiB page with AWLEN 0 to 63,
       its data follows its address, and WLAST is set on the final beat
       only.
     - a_aw_hold, a_w_hold, a_aw_page, a_aw_len, a_aw_size,
       a_w_after_aw, a_w_last
     - smtbmc yices
     - 13
     - PASS
   * - axi:reset
     - Every VALID and READY output of the AXI4 master is low while
       i_rst_n is low, from the first cycle of reset.
     - a_reset_quiet
     - smtbmc yices
     - 4
     - FAIL at step 1 (section 6)
   * - wb:order
     - For two drains of one output row in windows w1 < w2, the write
       request of the w2 merge is not issued before the write response
       of the w1 merge, its C read is not issued before that response,
       and merges of a row are written in window order.
     - a_write_order, a_read_after_write, a_window_order
     - smtbmc yices
     - 16
     - PASS, but no write is reachable within the depth (section 5)
   * - wb:cover
     - A first merge write, and a second merge write of the same row,
       are reachable.
     - c_first_write, c_second_write
     - smtbmc yices
     - 34
     - FAIL: c_first_write reached at step 17, c_second_write not reached in steps 0 to 22, then time-out at step 23
   * - part:owner
     - The cluster row counts add up to the window's row count, every
       list entry is a row of its window, no row sits at two list
       positions (so every row has exactly one owning cluster), and a
       carried row sits on the cluster that held it in the window
       before.
     - a_row_count, a_entry_row, a_one_owner, a_carry_home
     - smtbmc yices
     - 30
     - PASS
   * - part:cover
     - A carried row is read back from a list while the previous
       window's owner of its row is known.
     - c_carry_checked
     - smtbmc yices
     - 30
     - PASS, reached at step 23
   * - sched:once
     - Every MAC operation names one valid nonzero of its window, on
       the cluster that owns the nonzero's row, and no nonzero is
       issued twice. When a cluster's WEND leaves its queue, every
       nonzero of that cluster's rows in the window has issued.
     - a_mac_valid_0/1, a_mac_once_0/1, a_mac_once_x, a_wend_all_0/1
     - smtbmc yices
     - 25
     - PASS
   * - sched:bound
     - With queues and the row cache always ready, every cluster's
       WEND of a window leaves its queue at most 24 + 3 x nnz cycles
       after the window is first offered to dsk_sched, with the
       properties of sched:once also checked.
     - a_issue_bound
     - smtbmc yices
     - 30
     - UNDECIDED: steps 0 to 25 passed, the run was stopped at step 26
   * - sched:cover
     - A first window reaches WEND on both clusters.
     - c_wend_both
     - smtbmc yices
     - 32
     - PASS, reached at step 25

The issue bound of sched:bound is not a figure of the requirements. It
was set from the latency of a one-nonzero window in the sched:cover trace
(22 cycles from offer to the last WEND) with a margin, plus three cycles
per nonzero for the record read that each nonzero of a row waits for.
An offer of window w + 2 is counted from the end of window w, because
both use the same buffer.

4 Environment and omissions
===========================

Every harness assumes reset in the first cycle only, holds i_stop and
i_flush low, and never checks reset in mid-traffic, stop, flush or
abort. No proof is unbounded, so a fault that needs more cycles than
the depth is not found. The table states what each proof assumes of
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
     - Drains carry one line per row, window numbers follow each
       cluster's marks, at most six marks per cluster, and at most
       four output rows. A row is drained at most once per window and
       never in consecutive windows. C reads are answered in any order
       with one beat and no error. C writes are answered in order, each
       after its data beat.
     - Read errors (a poisoned merge is dropped without a write
       response, which the reference record cannot see), final marks
       and job completion, the added data, byte strobes, and more than
       one line per row.
   * - fv_part
     - Windows alternate buffers, have 1 to 16 rows that fit
       N_CLUSTERS x c_rows_cap, every degree is nonzero, and a carried
       row names a distinct row of the window before. Row information
       returns two cycles after the read. c_rows_cap is any constant
       from 1 to 16.
     - Seed and refinement (not built in the unit), the objective and
       balance targets, the key and record ports, and o_out.carried.
   * - fv_sched
     - The window is built from free per-nonzero row numbers and
       per-row clusters, with carried rows first in each cluster's list
       in row order, as dsk_part writes them. Every row has at least
       one nonzero, a cluster holds at most eight rows, and a carried
       row names a distinct row of the window before on the same
       cluster. Window, list and record reads return two cycles after
       the read. WEND and slot frees follow the queue pops in the same
       cycle. No window is offered after a last one.
     - Dot2 and dot4 grouping, key ids and the row-cache key stream,
       slot numbers, drain and mark contents, and windows that take
       longer than the depth.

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
   * - wb: c_first_write
     - step 17
     - No merge write request is issued inside the depth of wb:order,
       so a_write_order and a_window_order are never exercised, and
       a_read_after_write only sees first reads of a row.
   * - wb: c_second_write
     - not reached in steps 0 to 22 (time-out at step 23)
     - The merge order of one row across windows is not verified by
       wb:order at any depth that was run.
   * - part: c_carry_checked
     - step 23
     - part:owner (depth 30) reaches the check of a carried row against
       the window before.
   * - sched: c_wend_both
     - step 25, a one-nonzero window offered at step 1
     - The first MAC operation leaves a queue at about step 21, so
       sched:once checks windows of a few nonzeros only, and
       sched:bound (depth 30) can find a late WEND only for
       one-nonzero windows, whose bound is 27 cycles.

The wb:order task was also run at depth 20. It passed steps 0 to 16 and
then exceeded its time limit, so depth 16 is the depth that passed.
Likewise sched:once was run at depth 28 and passed steps 0 to 24
before it was stopped, so depth 25 is the depth that passed.

6 Findings
==========

The table lists the proofs that do not pass, each reduced to its
shortest case.

.. list-table::
   :header-rows: 1

   * - Task
     - Case
     - Cause
   * - axi:reset
     - a_reset_quiet fails at step 1 of 4. In step 0, i_rst_n is low
       and o_mem_awvalid is high, taken from the power-up value of the
       output register of the write-address skid buffer.
     - ARVALID, AWVALID, WVALID, RREADY and BREADY come straight from
       registers that reset synchronously, so in the first cycle of
       reset they show their power-up state. The Doeskin-SpTC interface
       specification (section 2.2) requires every VALID and READY
       output to be low while i_rst_n is low. Gating these outputs
       with i_rst_n, as the client-side ready outputs already are,
       would meet it.
   * - sched:bound
     - The run did not finish. It passed steps 0 to 25, which also
       check the sched:once assertions under always-ready consumers,
       and was stopped at step 26 of 30 without a failure.
     - Each step past 20 takes the solver several minutes on the
       loaded build machine. An undecided proof counts as failed.
   * - wb:cover
     - c_second_write is not reached in steps 0 to 22, and the search exceeded its time limit at step 23 of 34.
     - A second merge of one row needs the window base to advance past
       the first window, which takes longer than the depth the solver
       finishes.


7 Simulation form
=================

Each harness also states its properties as concurrent SVA in the
branch that is compiled without ``FORMAL``, for a later simulation in
Verilator. That branch has no environment assumptions, so it only
holds under a testbench that keeps the rules of section 4. The
concurrent properties were parsed with ``verilator --lint-only`` and
were not run in Verilator.
