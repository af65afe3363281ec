==========================================
dsk_window reorder windows
==========================================

1 Design
========

dsk_window collects consecutive nonzeros into windows and stores each
window in one of two buffers. For every nonzero it finds the key id of
its contraction key and the row id of its output key in two hash
tables, assigns new ids in order of first appearance, and links the
nonzero into the chain of its row and the chain of its key. Windows are
numbered from 0 at each job start, and window w always uses buffer
w mod 2, so ``buf_sel`` equals the window's wpar.

A buffer holds the nonzero records, the row and key chains, the row
info and key info arrays and its own pair of key tables. While one
buffer fills, dsk_part and dsk_sched read the other through
fixed-latency ports. The fill takes one nonzero per cycle. Each window
close costs about six cycles, because the nonzeros already in the
lookup pipeline are replayed into the next window. The fill test
measured 0.998 nonzeros per cycle over four windows of 2,048 nonzeros
(section 11).

2 Parameters
============

The table lists the parameters.

.. list-table::
   :header-rows: 1

   * - Name
     - Default
     - Meaning
   * - N_CLUSTERS
     - 8
     - clusters, multiplies c_rows_level into the window's C-row limit
   * - WINDOW_NNZ
     - 2048
     - nonzeros per window, a power of two, at least 16
   * - N_PORTS
     - 2
     - part read ports per array, each served by its own copy
   * - EPOCH_W
     - 12
     - epoch width, 2^EPOCH_W must be at least WINDOW_NNZ

3 Fill pipeline
===============

Arriving nonzeros enter an 8-entry replay buffer. An entry leaves the
buffer only when its nonzero is committed to a window, so a close can
send the nonzeros behind it through the pipeline again. Both tables run
the same stages in parallel, and the pipeline never stalls. The table
gives the stages.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - A
     - nonzero issued from the replay buffer, hash indices computed
   * - B
     - one set read in each sub-table of the filling buffer, and for the
       output-key table also in the other buffer
   * - C
     - forwarding of the two set writes the read did not see
   * - D
     - eight-way compare in the own table and in the previous window's
       output-key table, key compared with the nonzero in E
   * - E
     - hit or insertion, close decision, set written back
   * - F
     - record, row info, key info and chain links written

The RAM returns the old contents when it is written in the cycle of the
read, so stage C replaces a set read in cycle t by the write of cycle t
or t + 1 when either targets the same set. The write made in cycle
t + 2, by the nonzero directly ahead, is taken into the set copy as it
moves from D to E, and that nonzero's key is compared in D, so a key
repeated at any distance gets the id it was given first.

4 Key tables
============

Each buffer has a contraction-key table and an output-key table. A table
is d-left with two 1R1W sub-tables of WINDOW_NNZ / 4 sets of four ways,
2 x WINDOW_NNZ slots in all. A slot holds a valid bit, the epoch, the
key, its id, the head and tail of its chain and its degree. Output-key
slots also hold the carry flag and the previous-window row id.

The set index has S = log2(WINDOW_NNZ / 4) bits. With fold(x) the S-bit
value whose bit i is the XOR of all bits b of x with b mod S = i, the
indices of a 48-bit key are as follows.

.. list-table::
   :header-rows: 1

   * - Sub-table
     - Set index
   * - 0
     - fold(key)
   * - 1
     - fold(rotl48(key, 5) XOR (key >> 3))

A way is live when its valid bit is set and its epoch equals the
buffer's epoch. A key that is not found goes to the sub-table whose set
has fewer live ways, sub-table 0 on a tie, in the lowest free way. A
set is full when all four ways are live, and a new key whose two sets
are both full cannot be placed.

5 Window close
==============

A window closes for one of the causes below. The first three are
checked before a nonzero is taken, in the order of the table, and the
nonzero that caused the close opens the next window. The last two are
checked after it is taken.

.. list-table::
   :header-rows: 1

   * - Cause
     - Code
     - Condition
   * - BCAP
     - 1
     - new contraction key and the window already has b_rows_cap keys
   * - CCAP
     - 2
     - new output key and the window already has N_CLUSTERS x c_rows_level
       rows
   * - HASH
     - 3
     - new key of either table whose two sets are full
   * - NNZ
     - 0
     - the window holds WINDOW_NNZ nonzeros
   * - END
     - 4
     - the nonzero carries ``last``

The C-row limit is sampled at job start from ``c_rows_level`` of the job
configuration, which dsk_cmd forms as floor(c_rows_cap x C_LEVEL / 8).
A level of zero is taken as one, because a limit of zero rows would
close every window before its first nonzero. A window that reaches
WINDOW_NNZ with the last nonzero of the job reports NNZ with ``last``
set. The closed window is pushed into a
two-entry queue toward dsk_part as ``dsk_win_info_t``, with
``has_prev`` set for every window but the first of the job. The
nonzero counts, row and key counts include the closing nonzero when
it was taken.

6 Buffers and carry-over
========================

Each buffer is in one of the states of the table.

.. list-table::
   :header-rows: 1

   * - State
     - Meaning
     - Leaves when
   * - FREE
     - contents dead, scrubbed one address per cycle
     - the next window of this parity opens
   * - FILL
     - the current window
     - the window closes
   * - HELD
     - closed, read by dsk_part and dsk_sched
     - released by dsk_sched and the next window has closed, or released
       when the window was the last of its job

A window opens only in a buffer that was FREE in an earlier cycle, so
every buffer spends at least one cycle FREE between two fills. While
window w fills, each new output key is looked up in the output-key
table of window w - 1, which is still HELD in the other buffer whatever
dsk_part and dsk_sched have done with it. A hit sets ``carry`` and
``prev_row``. The lookup is off for the first window of a job.

7 Invalidation
==============

The RAMs start with unknown contents, and nothing in the fill path
clears them. Every RAM that carries a tag (the four sub-tables and the
chain links of each buffer) is invalidated by an epoch instead. Each
buffer has an EPOCH_W-bit epoch that advances when a window opens in
it, and a slot or link is valid only when its epoch equals the
buffer's. The epoch changes at every window, including the first of a
job, so it also separates jobs, and the job generation is not needed.
The epochs are reset by ``i_rst_n`` and kept across ``i_flush``.

A scrubber per buffer writes zero to one address per cycle while the
buffer is FREE: link entry p and set p mod (WINDOW_NNZ / 4) of each
sub-table, where p counts modulo WINDOW_NNZ. After reset both buffers
are FREE, so the first WINDOW_NNZ cycles sweep every address, and
``o_init_done`` rises WINDOW_NNZ + 2 cycles after reset ends (2,050 at
the product size, against a limit of 4,200). No nonzero is accepted
before.

The rule is 2^EPOCH_W >= WINDOW_NNZ. An entry written in fill f of a
buffer can match again only in fill f + 2^EPOCH_W. Between the two
there are 2^EPOCH_W FREE periods of at least one cycle, so the scrubber
writes at least WINDOW_NNZ consecutive addresses and the entry is
cleared before its epoch value comes back.

8 Read ports
============

Every array of a buffer is kept in N_PORTS copies, all written by the
fill. Part port p reads copy p and the sched port reads copy 0. The
part ports and the sched port never address the same buffer in one
cycle, and no port reads the buffer being filled, so reads and fill
writes never share a RAM port. Each port takes a request every cycle
and returns the data WIN_RD_LAT = 2 cycles after the enable. A record
read also reads both link copies at the same address, and a chain ends
where the link is not valid for the buffer's epoch.

9 Record tap
============

Every record written in stage F is also presented on the tap outputs in
the same cycle, so that dsk_sched and dsk_part can build their own
copies of the window during the fill. The tap has no ready and carries
only committed records, once each and in index order within a buffer.
The table lists the outputs.

.. list-table::
   :header-rows: 1

   * - Output
     - Meaning
   * - o_tap_valid
     - a record is written, low in reset and after a flush
   * - o_tap_buf
     - buffer of the record
   * - o_tap_index
     - nonzero index within the window
   * - o_tap_key_id
     - key id of the record
   * - o_tap_value
     - raw value
   * - o_tap_link
     - the record's row already had a record in this window
   * - o_tap_tail
     - that earlier record, whose next nonzero of the same row is now
       o_tap_index
   * - o_tap_row_id
     - row id of the record
   * - o_tap_key_link
     - the record's key already had a record in this window
   * - o_tap_key_tail
     - that earlier record, whose next nonzero of the same key is now
       o_tap_index

10 Counters and storage
=======================

The counter outputs are registered. ``o_perf_close`` pulses once per
closed window with the cause and the window's distinct contraction
keys. ``o_perf_stall_coord`` is high in each cycle in which a window is
open, no stop is pending, and the replay buffer holds no nonzero to
issue.

The arrays sit behind ``dsk_ram_1r1w``. The table gives their sizes at
WINDOW_NNZ = 2048, N_PORTS = 2 and EPOCH_W = 12.

.. list-table::
   :header-rows: 1

   * - Array
     - Instances
     - Depth x width
   * - key-table sub-table
     - 2 buffers x 2 tables x 2
     - 512 x 472
   * - row info
     - 2 buffers x N_PORTS
     - 2048 x 83
   * - key info
     - 2 buffers x N_PORTS
     - 2048 x 71
   * - record (row id, key id, value)
     - 2 buffers x N_PORTS
     - 2048 x 54
   * - row link, key link
     - 2 buffers x N_PORTS each
     - 2048 x 24

11 Verification
===============

The testbench (dv/unit/window) drives nonzeros with random gaps and
takes each window with random ready. A partition-side process reads
every row, key and record back through the part ports and hands the
window to a schedule-side process, which reads it again through the
sched port while the next window is read through the part ports, and
releases the buffer after a random delay. Expected windows come from a model in the testbench
written from this document and the microarchitecture specification,
including the hash functions of section 4. For every job the nonzeros
rebuilt from the read-back (key of the record's key id, output key of
its row id, value) must equal the input stream, so no nonzero is lost
or duplicated across a window boundary. The record tap of every window
is compared with the model when the window is taken. ``make test-window`` runs a
small build (WINDOW_NNZ = 32, N_CLUSTERS = 2, EPOCH_W = 5) and a
product build (WINDOW_NNZ = 2048, N_CLUSTERS = 8, EPOCH_W = 12). The
table gives the results of that run.

.. list-table::
   :header-rows: 1

   * - Build
     - Check group
     - Result
   * - both
     - init sweep within 4,200 cycles, no nonzero accepted before
     - pass
   * - small
     - nonzero limit, job ending mid-window, job of one nonzero
     - pass
   * - small
     - C-capacity and B-capacity closes
     - pass
   * - small
     - C-row level with C_LEVEL 1, 4 and 8, C_LEVEL 3 of 12 rows and
       C_LEVEL 5 of 13 rows (floor not a multiple of the level), and a
       level of zero rows (C_LEVEL 1 of 3 rows)
     - pass
   * - product
     - C-row level at 64 rows (k = 128) with C_LEVEL 1, 4, 8 and 3, and
       C_LEVEL 5 of 21 rows
     - pass
   * - both
     - record tap of every window against the model
     - pass
   * - small
     - hash-set overflow by colliding contraction keys and by colliding
       output keys, and by key pools on two sets of each sub-table, where
       the insertion rule decides when a set overflows
     - pass
   * - small
     - keys repeated at every distance from 1 to 8 nonzeros
     - pass
   * - both
     - every nonzero on one contraction key, every nonzero in one row
     - pass
   * - both
     - carry and prev_row with the previous window released early and late
     - pass
   * - small
     - epoch wrap: over 100 fills per buffer with changing keys, 40
       one-nonzero jobs
     - pass
   * - small
     - reset between jobs with changed keys
     - pass
   * - small
     - stop and flush in mid-window, then a clean job
     - pass
   * - small
     - reset in mid-traffic, job start and nonzero offered in the first
       cycle after reset
     - pass
   * - small
     - coordinate stall counter with no nonzero offered and with a full
       stream
     - pass
   * - product
     - k = 512 FP32 closing on 128 B rows
     - pass
   * - product
     - fill rate, four 2,048-nonzero windows, prompt release
     - 0.998 nonzeros per cycle, pass
   * - both
     - part and sched ports reading the two buffers in the same cycles
     - pass

The run totals 120,817 checks in the small build and 249,805 in the
product build, with no failure. Six single-line faults were applied to
copies of the RTL and run against the small build: no stage C
forwarding, no D-to-E set update, no same-key compare in D, the
scrubber stopped after the init sweep, carry forced to zero, and ties
of the insertion rule sent to sub-table 1. Each one failed the run,
the first and third through the design's one-hit assertion.

12 Limitations
==============

The following points are known.

* Timing at 3.0 ns has not been signed off. Stage E holds the way
  selection, the entry update, the set write and the close decision in
  one cycle. ``make synth-dsk_window`` (product size, ASAP7 RVT slow
  corner, unplaced, no wires) gave a worst slack of +257 ps, and all 40
  worst paths run from the schedule's record read address into the
  record store macros, so stage E is not among them. That run was made
  before the record tap was added. The layout flow has not been run.
* The window number is WIN_W = 16 bits and wraps in jobs of more than
  65,536 windows. Carry-over does not depend on it, but no test reaches
  the wrap.
* The contraction-key table stores carry and prev_row bits that it never
  uses, about 2.5% of its width.
* ``i_job_gen`` is not used (section 7).
