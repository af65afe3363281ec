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
c_rows_cap, when a hash set of either table is full, or after the final
nonzero of the job. The nonzero that caused an early close opens the
next window.

A closed window is offered to dsk_part as ``dsk_win_info_t``. The
buffer's contents are read through fixed-latency ports with
WIN_RD_LAT = 2:

* row info by row id: output key, degree, head of the row chain, and the
  carry fields;
* key info by key id: contraction key, degree, head of the key chain;
* record by nonzero index: row id, key id, value, next nonzero of the
  same row and of the same key, each with an end flag.

Chains list the nonzeros of a row or key in stream order. dsk_part and
dsk_sched never read the same buffer in the same cycle.

A row carries over when its output key also appears in the window just
before it in the same job. dsk_window looks every new output key up in
the previous window's output-key table while it fills, and sets
``carry`` and ``prev_row``, the row id in that window. To keep that
table readable, a buffer is refilled only after dsk_sched has released
it and the window after it has closed. Carry-over does not depend on how
far the previous window has got through partitioning or scheduling.

5 Partition
===========

dsk_part takes one closed window at a time. Every row of the window is
placed on exactly one cluster before the window is offered to dsk_sched.
A carried row is placed on the cluster of its previous-window row. A
cluster receives at most c_rows_cap rows. The result is a list of rows
per cluster, carried rows first, read through a fixed-latency port
(LIST_RD_LAT = 2) by buffer, cluster and index, with the counts in
``dsk_part_out_t``. The lists of a buffer stay valid until dsk_sched
releases it.

6 Schedule and operation queues
===============================

dsk_sched takes partitioned windows in order. It starts window w + 2
only after every cluster has reported the end of window w, so at most
two windows are on the compute side. It streams the window's keys in
key-id order to dsk_rowcache (``dsk_win_key_t``, wpar = window bit 0),
writes each cluster's operations into that cluster's queue, and then
releases the buffer. The clusters' operations of window w are written only
after dsk_rowcache has taken the first key of window w, because row-cache
requests name only the window parity.

The operation sequence of one cluster is, for windows w = 0 to L:

1. when w > 0, a DRAIN for every row of window w - 1 on this cluster
   that is not carried into w, then MARK(w - 1);
2. the MAC operations of window w;
3. WEND(w).

After WEND(L) of the final window follow a DRAIN for every row of
window L on this cluster and MARK(L) with ``last`` set. Every cluster
receives WEND and MARK for every window, also when it holds no row.

A MAC operation names the accumulator base line (``slot``) of one output
row, up to 1, 2 or 4 products (by prod_log2) of that row with a valid bit
each, their values packed in ``value`` (FP32 in bits 31:0, 16-bit
product p in bits 16p+15:16p, 8-bit product p in bits 8p+7:8p) and the
key id of each product's B row. An invalid product contributes exactly
+0. A DRAIN names the slot, output key and window of a row, where the
window is the latest window in which the row had operations. Slots are
allocated per row at base lines that are multiples of c_lines and
returned by dsk_acc after the drain.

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
forwards DRAIN and MARK in queue order to dsk_acc once no write of an
earlier operation is in its adder pipeline.

The accumulator read port returns a line ACC_RD_LAT = 2 cycles after the
read. A line never written since its slot was freed reads as zero. A
read issued in the same cycle as a write to the same line, or later,
returns the written data. The cluster issues no read in a cycle where
``hold`` is high, and ``hold`` leaves room for L_ADD_MAX writes in
flight. The cluster never reads a line while a write to it is still in
its adder pipeline.

For a DRAIN, dsk_acc reads the row's c_lines lines after every earlier
write, sends them to dsk_wb in order with ``last`` on the final line,
marks them zero and returns the slot. A MARK passes to dsk_wb after the
cluster's earlier drains. Lines of one row reach dsk_wb consecutively.
dsk_acc offers the first line of a row of window w only after every
cluster has passed MARK(w - 2). The clusters share one stream into
dsk_wb, so a row held at the head of that stream would block the marks
it waits for.

8 Merge
=======

dsk_wb accepts a drain of window w only after every cluster has passed
MARK(w - 2), and starts the merge of a row of window w only after every
merge of windows up to w - 2 has its write response. A row present in
two consecutive windows is carried, so two merges of one row are at
least two windows apart, and merges of one row reach memory in window
order. ``job_done`` pulses when every cluster's final MARK has arrived
and every merge has its write response.
