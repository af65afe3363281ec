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

A buffer holds its own pair of key tables and a key info table. Records
and rows are not stored. Each record leaves on the record tap in the
cycle in which it is committed (section 10), with the fields of its row,
and dsk_part and dsk_sched build their own copies of the window from the
tap, each laid out for the way that unit reads it. While one buffer
fills, dsk_sched reads the key info of the other through a
fixed-latency port (section 9). The fill takes one nonzero per cycle.
Each window close costs about six cycles, because the nonzeros already
in the lookup pipeline are replayed into the next window. The fill test
measured 0.998 nonzeros per cycle over four windows of 2,048 nonzeros
(section 12).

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
   * - i_sched_key_rd_en, i_sched_key_rd, o_sched_key_rd_data
     - in, in, out
     - key info read port of dsk_sched, two consecutive keys from an even
       id per read (``dsk_key_info_t``, section 9)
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
     - key info written, record presented on the tap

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
key, its id and the tail of its chain. Contraction-key slots also hold
the key's degree, and output-key slots hold the carry flag and the
previous-window row id instead. A row's degree is not kept, because
nothing reads it from dsk_window.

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

The key info table carries no tag. Entry k is written by every record
of key k, and dsk_sched addresses only the keys that the window's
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

9 Key port
==========

Each buffer has one key info table, written by the fill at the record's
key id with the key's ckey and its degree so far, so the entry holds the
final degree once the window has closed. dsk_sched reads it by key id
for its key list (``dsk_key_info_t``: ckey and degree). The port never
reads the buffer being filled, so reads and fill writes never share a
RAM port, and the rule is asserted. The port takes a request every cycle
and returns the data WIN_RD_LAT = 2 cycles after the enable.

Each key info table is split into two banks by key-id parity, WINDOW_NNZ / 2
entries each, so the banks hold the same bits as one table. The port
addresses an even key id and reads both banks at one address, which
returns KEY_LANES = 2 consecutive keys per read. Lane 1 of a read whose
id is the window's last key holds no key.

There is no row port. dsk_part and dsk_sched take the row fields they
use (output key, carry, prev_row) from the tap, and dsk_part counts row
and key degrees there, so dsk_window keeps no row array.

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
macros. Each array is kept because a unit of the product reads it: the
key-table sets are read by every lookup of the fill (stage B), and the
output-key sets of the other buffer also by the carry lookup of section
7, while the key info table is read by dsk_sched for its key list. The
table gives the arrays with EPOCH_W = 12, in the product (N_CLUSTERS = 8,
WINDOW_NNZ = 2048) and in the layout configuration (N_CLUSTERS = 2,
WINDOW_NNZ = 512). N_CLUSTERS does not change the storage.

.. list-table::
   :header-rows: 1

   * - Array
     - Instances
     - Depth x width, product
     - Bits, product
     - Bits, layout
   * - contraction-key sub-table (95-bit slot: valid, epoch, key, id,
       tail, degree)
     - 2 buffers x 2
     - 512 x 380
     - 778,240
     - 194,560
   * - output-key sub-table (95-bit slot: valid, epoch, key, id, tail,
       carry, prev_row)
     - 2 buffers x 2
     - 512 x 380
     - 778,240
     - 194,560
   * - key info (ckey, degree)
     - 2 buffers x 2 banks
     - 1024 x 60
     - 245,760
     - 61,440
   * - total
     -
     -
     - 1,802,240
     - 450,560

In a slot, the key is compared by the lookup, the id and the tail leave
on the tap (``row_id`` or ``key_id``, ``row_tail`` or ``key_tail``), and
the valid bit and the epoch serve the invalidation of section 8. The
degree is kept in the contraction-key slot because each hit adds one to
it and the key info entry takes its value from there. The carry fields
are kept in the output-key slot because every record of a row carries
them on the tap. The key info table repeats the ckey and degree of the
contraction-key slots by key id, because dsk_sched reads the keys in id
order and a hash table cannot be read by id.

The replay buffer is the only array of more than 1,024 bits in flops,
and the table gives its size, which is the same in both configurations.

.. list-table::
   :header-rows: 1

   * - Array
     - Module
     - Bits, product
     - Bits, layout
     - Reason for flops
   * - replay buffer (``rb_mem_r``), 8 x ``dsk_nz_t`` (161 bits)
     - ``dsk_window``
     - 1,288
     - 1,288
     - Read at two addresses in every cycle, the keys at the issue
       pointer and the value at the commit pointer, and the commit read
       is combinational. It is also below the 4,096-bit threshold of
       ``dsk_ram_1r1w``.

Only 129 bits of an entry are read, because the sequence number is not
used, and the netlist of ``make synth-dsk_window SYNTH_CONFIG=layout``
holds 1,032 flops for the buffer (8 x 129). The other flops of the unit
are pipeline registers, the largest being the two sets held for a lookup
at each of stages D and E of a key table (856 bits in the RTL, 760 flops
in that netlist).

12 Verification
===============

The testbench (dv/unit/window) drives nonzeros with random gaps and
takes each window with random ready. Expected windows come from a model
in the testbench written from this document and the microarchitecture
specification, including the hash functions of section 5. When a window
is taken, every tap record of its buffer is compared with the model:
buffer, index, row id, key id and value, the previous record of its row
and of its key (``row_link``, ``row_tail``, ``key_link``,
``key_tail``), and the row's okey, carry and prev_row. The window's rows
and key degrees are then rebuilt from its taps alone. A row or key id
opens on the record whose link bit is clear and must be the next id in
order, and every later record of a row must repeat the okey, carry and
prev_row of the row's first record. Each rebuilt row (okey, degree, first
record, carry, prev_row) and each rebuilt key (degree, first record) is
compared with the model. A schedule-side process then reads every key
through the key port while the next window fills, compares its ckey and
degree with the model and with the degree counted from the taps, and
releases the buffer after a random delay. For every job the nonzeros
rebuilt from the taps (ckey read for the record's key id, okey of the
rebuilt row, value) must equal the input stream, so no nonzero is lost
or duplicated across a window boundary.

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
   * - both
     - every row and key degree of every window rebuilt from the taps,
       and every key read through the key port, against the model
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
     - key port reading one buffer in the cycles in which the other fills
     - pass, 6,145 cycles (small) and 17,881 cycles (product)

The run totals 157,212 checks in the small build and 375,785 in the
product build, with no failure.

Six single-line faults were applied to copies of this RTL and run
against the small build, and each one failed the run: the key info
degree written one high, the key port returning buffer 0 whatever buffer
was read, the carry flag dropped from the stored output-key slot, the
degree dropped from the stored contraction-key slot, ``okey`` of the tap
taken from the key's entry, and the key info ckey taken from the row's
entry. Mutants M10, M11 and M12 of ``dv/mutants/mutants.tsv`` also fail
the run. Earlier faults (``key_tail`` of the tap taken from the row's
tail, ``key_link`` from the row hit, carry of the tap forced to zero, no
stage C forwarding, no D-to-E set update, no same-key compare in D, ties
of the insertion rule sent to sub-table 1, and the scrubber stopped after
the init sweep) failed the run on RTL that still had the part read
ports, and were not run again.

13 Limitations
==============

The following points are known.

* Timing at 3.0 ns has not been signed off, and the layout flow has not
  been run on this RTL. Stage E holds the way selection, the entry
  update, the set write and the close decision in one cycle. The table
  gives the synthesis results on commit 01da665 (ASAP7 RVT slow corner,
  unplaced, no wires, port budgets of the interface specification,
  section 2.3). In both configurations the worst path runs from a
  register through 8 logic levels to ``o_nz_ready``, and the 40 worst
  paths all end at outputs, which settle 900 ps after the edge. The
  layout netlist
  leaves reset with every control output known
  (``make gls-reset-dsk_window``).

  .. list-table::
     :header-rows: 1

     * - Make target
       - Cells
       - Area (um2)
       - Macros
       - Worst setup slack
     * - ``make synth-dsk_window``
       - 63,731
       - 69,184
       - 224
       - +507 ps
     * - ``make synth-dsk_window SYNTH_CONFIG=layout``
       - 41,431
       - 21,004
       - 56
       - +507 ps
* The window number is WIN_W = 16 bits and wraps in jobs of more than
  65,536 windows. Carry-over does not depend on it, but no test reaches
  the wrap.
* ``i_job_gen`` is not used (section 8).
