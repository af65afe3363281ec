==========================================
dsk_window reorder windows
==========================================

1 Design
========

dsk_window collects consecutive nonzeros into windows and stores each
window in one of two buffers. For every nonzero it finds the key id of
its contraction key and the row id of its output key in two hash
tables, assigns new ids in order of first appearance, and links the
nonzero to the previous record of its row and of its key. Windows are
numbered from 0 at each job start, and window w always uses buffer
w mod 2, so ``buf_sel`` equals the window's wpar.

A buffer holds its own pair of key tables and the row info and key info
arrays (the id tables). Records are not stored. Each record leaves on
the record tap in the cycle in which it is committed (section 10), and
dsk_part and dsk_sched build their own copies of the window from the
tap, each laid out for the way that unit reads it. While one buffer
fills, the id tables of the other are read through fixed-latency ports.
The fill takes one nonzero per cycle. Each window close costs about six
cycles, because the nonzeros already in the lookup pipeline are replayed
into the next window. The fill test measured 0.998 nonzeros per cycle
over four windows of 2,048 nonzeros (section 12).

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
     - part read ports per id table, each served by its own copy
   * - EPOCH_W
     - 12
     - epoch width, 2^EPOCH_W must be at least WINDOW_NNZ / 4

3 Ports
=======

The ports are listed below. No port accepts a transfer while ``i_rst_n``
is low, and every valid output is low then.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Description
   * - i_cfg, i_job_start
     - in
     - job configuration (b_rows_cap and c_rows_level are used) and
       start pulse
   * - i_job_gen
     - in
     - job generation, not used (section 8)
   * - i_stop, i_flush
     - in
     - stop issuing nonzeros, and clear every job-scoped state
   * - o_init_done
     - out
     - the scrub sweep after reset is complete
   * - i_nz_valid, o_nz_ready, i_nz
     - in, out, in
     - nonzero stream from dsk_coord (``dsk_nz_t``)
   * - o_win_valid, i_win_ready, o_win
     - out, in, out
     - closed window toward dsk_part (``dsk_win_info_t``)
   * - i_release_valid, i_release_buf
     - in
     - buffer released after scheduling
   * - i_part_row_rd_en, i_part_row_rd, o_part_row_rd_data
     - in, in, out
     - N_PORTS row info read ports (``dsk_row_info_t``)
   * - i_part_key_rd_en, i_part_key_rd, o_part_key_rd_data
     - in, in, out
     - N_PORTS key info read ports (``dsk_key_info_t``)
   * - i_sched_key_rd_en, i_sched_key_rd, o_sched_key_rd_data
     - in, in, out
     - key info read port of dsk_sched, two consecutive keys from an even
       id per read
   * - o_tap_valid, o_tap
     - out
     - record tap (``dsk_tap_t``), one record per cycle, no ready
   * - o_perf_close, o_perf_close_cause, o_perf_win_keys,
       o_perf_stall_coord
     - out
     - counter events (section 11)

4 Fill pipeline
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
     - row info and key info written, record presented on the tap

The RAM returns the old contents when it is written in the cycle of the
read, so stage C replaces a set read in cycle t by the write of cycle t
or t + 1 when either targets the same set. The write made in cycle
t + 2, by the nonzero directly ahead, is taken into the set copy as it
moves from D to E, and that nonzero's key is compared in D, so a key
repeated at any distance gets the id it was given first.

5 Key tables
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

6 Window close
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

7 Buffers and carry-over
========================

Each buffer is in one of the states of the table.

.. list-table::
   :header-rows: 1

   * - State
     - Meaning
     - Leaves when
   * - FREE
     - contents dead, key tables scrubbed one set per cycle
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

8 Invalidation
==============

The RAMs start with unknown contents, and nothing in the fill path
clears them. The four sub-tables of each buffer carry a tag and are
invalidated by an epoch instead. Each buffer has an EPOCH_W-bit epoch
that advances when a window opens in it, and a slot is valid only when
its epoch equals the buffer's. The epoch changes at every window,
including the first of a job, so it also separates jobs, and the job
generation is not needed. The epochs are reset by ``i_rst_n`` and kept
across ``i_flush``.

The id tables carry no tag. Row info entry r is written by every record
of row r, and a window's readers address only the rows and keys that its
``dsk_win_info_t`` counts, so a stale entry is never read.

A scrubber per buffer writes zero to one set of each sub-table per cycle
while the buffer is FREE, set p mod (WINDOW_NNZ / 4) in cycle p. After
reset both buffers are FREE, so the first WINDOW_NNZ / 4 cycles sweep
every set, and ``o_init_done`` rises WINDOW_NNZ / 4 + 2 cycles after
reset ends (514 at the product size, against a limit of 4,200). No
nonzero is accepted before.

The rule is 2^EPOCH_W >= WINDOW_NNZ / 4. A slot written in fill f of a
buffer can match again only in fill f + 2^EPOCH_W. Between the two
there are 2^EPOCH_W FREE periods of at least one cycle, so the scrubber
writes at least WINDOW_NNZ / 4 consecutive sets and the slot is cleared
before its epoch value comes back.

9 Read ports
============

Each id table of a buffer is kept in N_PORTS copies, all written by the
fill. Part port p reads copy p and the sched port, which reads key info
only, reads key copy 0. The part key ports and the sched port never
address the same buffer in one cycle, and no port reads the buffer being
filled, so reads and fill writes never share a RAM port. Both rules are
asserted. Each port takes a request every cycle and returns the data
WIN_RD_LAT = 2 cycles after the enable.

Each key table is split into two banks by key-id parity, WINDOW_NNZ / 2
entries each, so the banks hold the same bits as one table. The sched
port addresses an even key id and reads both banks at one address, which
returns KEY_LANES = 2 consecutive keys per read. Lane 1 of a read whose
id is the window's last key holds no key. A part key port reads the bank
of its key id.

dsk_sched has no row info port. It opens up to N_CLUSTERS rows per
cycle, which one port of one row per cycle cannot serve, so it takes each
row's output key and latest record from the tap into its own row table.
In the product the row info arrays are therefore read by nothing: dsk_part
builds its copy from the tap, and dsk_top ties the part ports off. The
arrays and the part row ports remain because the window testbench reads
every row back through them (section 12), and section 13 lists them.

10 Record tap
=============

Every record committed in stage F is presented on the tap in the same
cycle. The tap has no ready and carries only committed records, once
each and in index order within a buffer. ``o_tap_valid`` is low in
reset and after a flush. The table lists the fields of ``dsk_tap_t``.

.. list-table::
   :header-rows: 1

   * - Field
     - Meaning
   * - buf_sel
     - buffer of the record
   * - index
     - nonzero index within the window
   * - row_id, key_id
     - row id and key id of the record
   * - value
     - raw value
   * - row_link
     - the record's row already had a record in this window
   * - row_tail
     - that earlier record, whose next record of the same row is now
       ``index``
   * - key_link
     - the record's key already had a record in this window
   * - key_tail
     - that earlier record, whose next record of the same key is now
       ``index``
   * - okey
     - output key of the record's row
   * - carry, prev_row
     - the row carries over, and its row id in the previous window
       (valid when carry is set)

The row fields are given on every record, so a reader can take them
from the record that opens the row (``row_link`` clear).

11 Counters and storage
=======================

The counter outputs are registered. ``o_perf_close`` pulses once per
closed window with the cause and the window's distinct contraction
keys. ``o_perf_stall_coord`` is high in each cycle in which a window is
open, no stop is pending, and the replay buffer holds no nonzero to
issue.

Every array sits behind ``dsk_ram_1r1w`` and is above the wrapper's
4,096-bit threshold in both configurations, so all of them are RAM
macros. The table gives the arrays with N_PORTS = 2 and EPOCH_W = 12, in
the product (WINDOW_NNZ = 2048) and in the layout configuration
(WINDOW_NNZ = 512).

.. list-table::
   :header-rows: 1

   * - Array
     - Instances
     - Depth x width, product
     - Bits, product
     - Bits, layout
   * - key-table sub-table
     - 2 buffers x 2 tables x 2
     - 512 x 472
     - 1,933,312
     - 483,328
   * - row info
     - 2 buffers x N_PORTS
     - 2048 x 83
     - 679,936
     - 169,984
   * - key info
     - 2 buffers x N_PORTS
     - 2048 x 71
     - 581,632
     - 145,408
   * - total
     -
     -
     - 3,194,880
     - 798,720

The replay buffer is kept in flops. It holds 8 nonzeros of 161 bits,
of which the 129 bits other than the sequence number are read, because
it is read at two addresses in one cycle (issue and commit) and the
commit read is combinational.

12 Verification
===============

The testbench (dv/unit/window) drives nonzeros with random gaps and
takes each window with random ready. Expected windows come from a model
in the testbench written from this document and the microarchitecture
specification, including the hash functions of section 5. When a window
is taken, every tap record of its buffer is compared with the model:
buffer, index, row id, key id and value, the previous record of its row
and of its key (``row_link``, ``row_tail``, ``key_link``,
``key_tail``), and the row's okey, carry and prev_row. A partition-side
process then reads every row and key back through the part ports and
hands the window to a schedule-side process, which reads every key again
through the sched port while the next window is read through the part
ports, and releases the buffer after a random delay. For every job the
nonzeros rebuilt from the taps and the read-back (key of the record's
key id, output key of its row id, value) must equal the input stream,
so no nonzero is lost or duplicated across a window boundary.

``make test-window`` runs a small build (WINDOW_NNZ = 32,
N_CLUSTERS = 2, EPOCH_W = 5) and a product build (WINDOW_NNZ = 2048,
N_CLUSTERS = 8, EPOCH_W = 12). The table gives the results of that run.

.. list-table::
   :header-rows: 1

   * - Build
     - Check group
     - Result
   * - both
     - init sweep within 4,200 cycles, no nonzero accepted before
     - pass, 10 cycles (small) and 514 cycles (product)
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
     - every tap record of every window against the model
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

The run totals 109,829 checks in the small build and 243,292 in the
product build, with no failure. The totals fell from 120,833 and 264,559
when the sched row info port was removed, because the schedule-side
process now reads the keys only.

Five single-line faults were applied to copies of the RTL and run
against the small build: ``key_tail`` of the tap taken from the row's
tail, ``key_link`` from the row hit, ``okey`` from the key's entry,
``carry`` of the tap forced to zero, and the scrubber stopped after the
init sweep. Each one failed the run. Six earlier faults (no stage C
forwarding, no D-to-E set update, no same-key compare in D, carry forced
to zero in the table, ties of the insertion rule sent to sub-table 1,
and the scrubber fault) failed the run on the RTL that still had the
record arrays, and were not run again.

13 Limitations
==============

The following points are known.

* Timing at 3.0 ns has not been signed off, and the layout flow has not
  been run on this RTL. Stage E holds the way selection, the entry
  update, the set write and the close decision in one cycle. The table
  gives the synthesis results (ASAP7 RVT slow corner, unplaced, no
  wires). In the product the worst paths end at the write address of
  the output-key sub-tables (stage E, 25 logic levels). In the layout
  configuration they run from ``i_flush`` to the write enables of the
  contraction-key sub-tables.

  .. list-table::
     :header-rows: 1

     * - Make target
       - Cells
       - Area (um2)
       - Macros
       - Worst setup slack
     * - ``make synth-dsk_window``
       - 93,960
       - 151,340
       - 512
       - +686 ps
     * - ``make synth-dsk_window SYNTH_CONFIG=layout``
       - 52,938
       - 42,180
       - 128
       - +1,239 ps
* The window number is WIN_W = 16 bits and wraps in jobs of more than
  65,536 windows. Carry-over does not depend on it, but no test reaches
  the wrap.
* The contraction-key table stores carry and prev_row bits that it never
  uses, about 2.5% of its width.
* ``i_job_gen`` is not used (section 8).
* The row info arrays (679,936 bits in the product, 169,984 in the layout
  configuration) are read in the product by nothing, because dsk_part and
  dsk_sched take the row fields from the tap and dsk_top ties the part
  ports off (section 9). They stay until the testbench checks the row
  fields from the tap alone. The key info copies other than copy 0 are
  likewise read only by the testbench.
