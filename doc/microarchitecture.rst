===========================================
Doeskin-SpTC microarchitecture
===========================================

1 Organization
==============

The engine runs one job at a time on one clock. dsk_cmd decodes the job
and broadcasts a registered configuration (``dsk_job_cfg_t``). dsk_coord
streams nonzeros into dsk_window, which fills one of two buffers while
dsk_part and dsk_sched work on the other. dsk_sched copies each
cluster's operations into that cluster's queue and releases the buffer.
The clusters of dsk_pe read B lines from dsk_rowcache, accumulate into
dsk_acc, and dsk_acc drains finished rows to dsk_wb, which merges them
into C. dsk_axi is the only AXI master. Types, widths and codes are in
``dsk_pkg``.

Every boundary is a valid/ready stream unless stated otherwise. A
transfer happens in a cycle where valid and ready are both high. Valid
does not wait for ready, and once raised, valid and the payload hold
until the transfer. Fixed-latency read ports return data exactly the
stated number of cycles after the cycle of the enable, take a request
every cycle, and have no ready.

2 Job control
=============

The table lists the job control signals of dsk_cmd.

.. list-table::
   :header-rows: 1

   * - Signal
     - Meaning
   * - cfg
     - job configuration, stable from job_start until the next job_start
   * - job_start
     - one-cycle pulse, a job with at least one nonzero begins
   * - job_active
     - high from job_start until the status write of the job
   * - job_gen
     - job generation, advanced at every job_start
   * - stop
     - level, an error or abort is in progress
   * - flush
     - one-cycle pulse, clears every job-scoped state
   * - init_done
     - dsk_window and dsk_rowcache have invalidated their tables after reset

On an error or abort dsk_cmd raises stop. Every unit then stops starting
work: no new AXI request, no new operation issue, no new merge. Units
keep accepting read data and write responses. When dsk_axi reports idle
(no outstanding burst and no buffered write data), dsk_cmd pulses flush
and lowers stop. A unit returns to its post-reset state on flush, apart
from RAM contents and state that only init sweeps touch.

The derived fields of ``dsk_job_cfg_t`` are as follows. ``place[m]`` is
the place value of mode m in its own key (contraction key for modes in
cmask, output key for the others, zero at and above the order), so a
key is the sum of index x place over its modes. ``b_lines`` is
ceil(k x bytes / 64), ``c_lines`` ceil(k / 16), ``b_rows_cap``
floor(RC_LINES / b_lines) and ``c_rows_cap`` floor(ACC_LINES / c_lines).
``prod_log2`` is 0 for FP32, 1 for the 16-bit and FP8 formats and 2 for
INT8.

3 Memory clients
================

dsk_axi serves four read streams (descriptor, coordinate, row, merge
read) and two write streams (merge write, status write).

A read request carries a 64-byte aligned address, ``len`` (beats minus
one, at most 63) and a client tag. A request may cross a 4 KiB boundary,
and dsk_axi splits it. A client raises a request only when it has room
for every beat of the response, because responses have no ready. Each
response beat carries the tag, the beat index within the request, ``err``
and ``last``. Beats of one request may arrive out of order when the
request was split, and beats of different requests interleave. ``last``
marks the final beat delivered for the request.

A write request carries address, ``len`` and tag, and its data beats
follow on the data stream in request order, ``last`` on the final beat.
One response per request carries the tag and ``err``, after every part
of a split burst has its response.

A response with an error status sets ``err`` on the beats or response
concerned, and dsk_axi reports the stream and burst address to dsk_cmd
once per job.

4 Ingest
========

4.1 Nonzero stream
------------------

dsk_coord delivers one ``dsk_nz_t`` per nonzero in array order with the
two keys, the raw value right-aligned and the sequence number. ``last``
marks the final nonzero of the job. On an out-of-range index it reports
the mode and nonzero number and delivers nothing from that nonzero on.

4.2 Windows
-----------

A window holds consecutive nonzeros. dsk_window numbers windows from 0
at each job start, and the window's buffer is ``buf_sel``. It assigns
row ids and key ids from 0 in order of first appearance, and nonzero
indices from 0 in stream order. A window closes when it holds
WINDOW_NNZ nonzeros, when the next nonzero would bring its distinct B
rows above b_rows_cap or its distinct C rows above N_CLUSTERS x
c_rows_level, when a hash set of either table is full, or after the final
nonzero of the job. ``c_rows_level`` is floor(c_rows_cap x C_LEVEL / 8)
(WIN_CTRL, default 4), and dsk_window takes a level of zero as one. The
default leaves half of every accumulator to the other compute-side
window and to rows kept resident from earlier windows, and gives the
partitioner room to balance. The nonzero that caused an early close
opens the next window.

A closed window is offered to dsk_part as ``dsk_win_info_t``. dsk_window
keeps no record array. Each record leaves on the record tap
(``o_tap_valid``, ``o_tap`` of type ``dsk_tap_t``, no ready) in the cycle
it is inserted: buffer, nonzero index, row id, key id, value, the index
of the previous record of its row and of its key when there is one, and
the row's output key, carry flag and previous-window row. Only records
committed to a window appear, once each and in index order. dsk_part and
dsk_sched each build their own copy of the window from the tap, laid out
for the way that unit reads it.

The buffer also keeps a key info table by key id (contraction key and
degree), which dsk_sched reads through a fixed-latency port with
WIN_RD_LAT = 2, two consecutive keys per cycle, for its key list. No row array is
kept, because dsk_part and dsk_sched take the row fields from the tap.

A row carries over when its output key also appears in the window just
before it in the same job. dsk_window looks every new output key up in
the previous window's output-key table while it fills, and sets
``carry`` and ``prev_row``, the row id in that window. To keep that
table readable, a buffer is refilled only after dsk_sched has released
it and the window after it has closed. Carry-over does not depend on how
far the previous window has got through partitioning or scheduling.

5 Partition
===========

dsk_part works on one window at a time in N_CLUSTERS parallel lanes.
While a window fills, it counts row and key degrees from the tap. When
the window is taken, a build engine takes the prefix sums and scatters
the records into row runs and key runs, in a run buffer of the window's
own, also while the lanes still refine the window before it. When the
lanes are free, they run the window's row load, seed one breadth-first
region per lane and refine in rounds of a key pass and a row pass, each
pass reading
N_CLUSTERS run entries per cycle. Every committed move raises the
objective against the loads that the earlier moves of its batch leave,
so every round raises it and the passes end. Refinement stops at the
window's deadline, at PART_BUDGET, on a round without gain, or on
YIELD. The deadline is the time at which the first cluster runs out of
the operations queued for it (counted per cluster from the loads of the
compute-side windows and the products issued by dsk_pe), and never
earlier than the time at which the last cluster finishes the oldest
compute-side window, which is bounded by its queued operations and by
the B lines that dsk_rowcache still owes it, those of its fetches and
those of its rows that a look-ahead probe of the tag table has found
certain to miss. A window that waits for the lanes takes them at the
end of a pass only when it would otherwise be short of its load, seed
and one round before its own deadline. The last window of a job keeps
its deadline and refines past it only while no cluster waits. The
passes, the batch rule of the row pass and the stop rules are specified
in the partitioner's notes.
Every row of the window is
placed on exactly one cluster before the window is offered to dsk_sched.
A carried row starts on the cluster of its previous-window row. Every
other row is looked up by output key in dsk_sched's resident-row
directory (``o_res_rd_en``, ``o_res_rd_okey``, result ``i_res_rd_hit``
and ``i_res_rd_cluster`` RES_RD_LAT = 2 cycles later). A hit is an
affinity only: it reserves nothing, and the schedule walk confirms it.
A carried or resident row placed on a cluster other than the one where
it sits is a move. It is accepted only when its gain exceeds
PART_MOVE_COST, and it is written to the old cluster's leaving list.

The row room of cluster i for window w + 1 is c_rows_cap minus the rows
of window w placed on cluster i, because the rows of window w are the
only ones that cannot be evicted when window w + 1 is scheduled. Rows
that window w + 1 keeps on the same cluster as in window w count once.
No placement step exceeds a cluster's room.

The result is a list of rows per cluster and a leaving list per
cluster, read through one fixed-latency port per cluster
(LIST_RD_LAT = 2) by buffer, list select (``leave``) and index, with the
counts in
``dsk_part_out_t``. Each row list starts with the rows kept on their
affinity cluster (carried rows and directory hits), and ``carried``
counts exactly those. The lists of a buffer stay valid
until dsk_sched releases it.

6 Schedule, resident rows and operation queues
==============================================

dsk_sched takes partitioned windows in order. It starts window w + 2
only after every cluster has reported the end of window w, so at most
two windows are on the compute side. It streams the window's keys in
key-id order to dsk_rowcache (``dsk_win_key_t``, wpar = window bit 0).
Each cluster has its own walker, which reads its list through its own
list port, opens its rows through its own pipeline and bank of the
resident-row key index, walks the rows through the row chains and writes
that cluster's queue. The walkers read dsk_sched's own copy of the window
records and its row table (output key and latest record of each row),
both written from the tap and banked by arrival index or row id, so the
clusters open up to N_CLUSTERS rows per cycle together and walk in
parallel at up to one nonzero per cycle per cluster. A full window at
k = 128 in FP32 must be scheduled within 448 cycles of its acceptance, so
that fill (2,048 cycles), partition and schedule fit in two compute times
(2 x 2,048 cycles). The
buffer is released when every walker has finished.
The clusters' operations of window w are written only after dsk_rowcache
has taken the first key of window w, because row-cache requests name
only the window parity.

A row keeps its accumulator slot after its window. dsk_sched holds, per
cluster, the resident rows with output key, slot, first window (the
window that opened the partial), latest window and a use score. A row of
window w that is resident on its cluster reuses its slot. Otherwise the
walker opens a slot, from the free slots first, else by evicting a
victim. Rows whose latest window is w or w - 1 are never victims. A
cluster's list starts with the rows that may be resident on it (carried
rows and rows placed there by a directory hit), counted in ``carried``,
and no victim is taken on the cluster before each of them has been looked
up, so a row of window w is never evicted ahead of its own open. The
victim order among the others is stated in the scheduler's own notes.
An evicted row is drained before the slot is reused. A row on a leaving
list is drained on its old cluster at the start of that cluster's part
of window w. A row whose key cannot be entered in the directory is
opened unindexed, and drains in the section after its window.

The operation sequence of one cluster for window w is:

1. DRAIN for every row of its leaving list of window w that is resident
   on this cluster, and for every unindexed row of window w - 1;
2. MARK(w - 1) when w > 0;
3. the MAC operations of window w, interleaved over up to eight open
   rows, with the DRAIN of each victim placed before the first operation
   that uses its slot;
4. WEND(w).

After WEND(L) of the final window follow a DRAIN for every row resident
on this cluster and MARK(L) with ``last`` set. Every cluster receives
WEND and MARK for every window, also when it holds no row.

Take a row with an earlier partial on cluster A and a later partial,
first window f, on cluster B (B may be A). The earlier partial's drain
precedes MARK(f - 1) in A's queue in every case. A row of window f that
sits on another cluster is on that cluster's leaving list for f. A row
with no operations in f that is evicted during the walk of window e
gets its next partial no earlier than e + 1. An unindexed row of f - 1
drains before MARK(f - 1).

A MAC operation names the accumulator base line (``slot``) of one output
row, up to 1, 2 or 4 products (by prod_log2) of that row with a valid bit
each, their values packed in ``value`` (FP32 in bits 31:0, 16-bit
product p in bits 16p+15:16p, 8-bit product p in bits 8p+7:8p) and the
key id of each product's B row. An invalid product contributes exactly
+0. A DRAIN names the slot, output key, latest window (``window``) and
first window (``first_window``) of a partial row. Slots are allocated
per row at base lines that are multiples of c_lines and returned by
dsk_acc after the drain. A victim's slot is given to the new row at
once, without waiting for that return.

7 Lanes, row cache and accumulators
===================================

A cluster runs a MAC operation for max(c_lines, lines read) cycles.
Cycle j computes features 16j to 16j + 15 against accumulator line
slot + j. The cluster reads each valid product's B row once, line by
line, through its row-cache port, ``last_use`` set on the final line of
the row, which counts down the row's remaining uses. Row-cache
responses return in request order without backpressure, and a cluster
keeps at most RC_CREDITS requests outstanding.

A cluster pulses ``wend_valid`` when it takes WEND from its queue. It
forwards DRAIN and MARK in queue order to dsk_acc, a DRAIN once no
write of an earlier operation to its slot is in its adder pipeline.
Each cycle it reports its state (``dsk_cl_state_e``) for the lane-idle
counters.

The accumulator read port returns a line ACC_RD_LAT = 2 cycles after the
read. A line never written since its slot was freed reads as zero. A
read issued in the same cycle as a write to the same line, or later,
returns the written data. dsk_acc performs a read only in a cycle where
``hold`` is low. A read offered while ``hold`` is high is not performed
and returns no data, and the cluster keeps it and offers it again.
``hold`` leaves room for L_ADD_MAX writes in flight. An operation on a line whose earlier update is still in the
adder pipeline takes the in-flight result where the addend enters the
adder, and the cluster stalls only below the minimum same-line distance
stated in the lane's notes.

For a DRAIN, dsk_acc reads the row's c_lines lines after every earlier
write, sends them to dsk_wb in order with ``last`` on the final line,
marks them zero and returns the slot (``slot_free``, to dsk_sched and to
the cluster) two cycles after the last read. A MAC operation that
follows a DRAIN of its own slot in the queue adds into the zeroed slot,
because each of its beats waits in the cluster until dsk_acc has read
that line out for the drain (``drain_busy``, ``drain_slot``,
``drain_done``). A MARK passes to
dsk_wb after the cluster's earlier drains. Lines of one row reach dsk_wb consecutively.
dsk_acc offers the first line of a drained row with first window f only
after every cluster has passed MARK(f - 1) (no wait for f = 0). The
clusters share one stream into dsk_wb, so a row held at the head of that
stream would block the marks it waits for.

8 Merge
=======

dsk_wb accepts drained rows in the order dsk_acc offers them. The merge
of a row starts only after every earlier accepted merge of the same
output key has its write response. Because the drain of an earlier
partial of a row precedes MARK(f - 1) on its cluster, and the later
partial is offered only after every cluster has passed MARK(f - 1), two
partials of one row are accepted in window order, and their merges reach
memory in that order. dsk_wb keeps the rule without a search: each row
takes a ticket of an order bucket formed from its output key and starts
when the bucket's head reaches it, and every write response advances
the head of its bucket. Rows of different keys that share a bucket are
serialized too, which only delays them. ``job_done`` pulses when every
cluster's final MARK has arrived and every merge has its write
response.
