==========================================
dsk_acc output accumulators
==========================================

1 Design
========

dsk_acc holds the partial C rows of every cluster. Each cluster has its
own buffer (``dsk_acc_cluster``) of BANKS x BANK_LINES lines of 512 bits
in single-port ``dsk_ram_1rw`` banks, with line a in bank a mod BANKS.
A zero flag per line, kept in flops, marks a line that reads as zero, so
a new slot starts at zero without a write and a flush sets every flag in
one cycle. All buffers share one output stream to dsk_wb.

A cluster port takes one read and one write per cycle. The read owns its
bank in that cycle. A write goes straight to its bank when the bank is
idle, and otherwise into a 12-entry write-back buffer. The buffer holds
at most one entry per line, so a write to a line already held replaces
that entry. Every cycle the buffer retires its lowest-numbered entry
whose bank is idle. Reads look up the buffer and forward its data. A
drain engine reads finished rows through the same banks and the same
forwarding path, using bank cycles that the lane leaves idle.

The buffer data is a flop array of WBB_DEPTH x 512 bits per cluster,
read through three selectors: the retiring entry, the lane read and the
drain read. The retiring entry is selected once and offered to every
bank, and a bank that does not retire takes the direct write data.

In the random tests of section 7 ``o_hold`` was high in at most 0.4% of
cluster-cycles, apart from the tests that place every row in one bank.

1.1 Structure
-------------

The unit is built from three modules, listed in the table below.

.. list-table::
   :header-rows: 1

   * - Module
     - Instances
     - Contents
   * - ``dsk_acc``
     - 1
     - output arbiter with the first-window rule, mark counts, output skid
   * - ``dsk_acc_cluster``
     - N_CLUSTERS
     - bank ports and banks, zero flags, lane and drain read pipelines,
       drain engine, output buffer, hold and slot return
   * - ``dsk_acc_wbb``
     - one per cluster
     - write-back buffer entries, retirement, allocation and forwarding

The write-back buffer takes the banks that the lane read and the drain
read use in the cycle and returns in the same cycle the retiring entry
(its bank, line and data), whether the lane write goes straight to its
bank, and the number of entries held after the cycle, from which
``dsk_acc_cluster`` raises hold. These paths cross the module boundary
without a register, because a register there would delay retirement and
direct writes by a cycle. Synthesized alone in the layout configuration
(``make synth-dsk_acc_wbb SYNTH_CONFIG=layout``), the slowest of them,
from the drain read's bank to the entry count, meets the 1.2 ns that the
port budgets leave a path between two ports with 143 ps to spare. The
line registers of the lane and drain reads are kept inside
``dsk_acc_wbb``, so the forwarded data of the next cycle leaves the
module from its own registers. ``dsk_acc_cluster`` chooses among the
forwarded data, the zero flag and the bank output.

2 Parameters
============

The table lists the parameters and the sizes derived from them.

.. list-table::
   :header-rows: 1

   * - Name
     - Default
     - Meaning
   * - N_CLUSTERS
     - 8
     - clusters, one buffer each
   * - BANKS
     - 4
     - banks per cluster, a power of two
   * - BANK_LINES
     - 128
     - lines per bank
   * - WBB_DEPTH
     - 12
     - write-back buffer entries per cluster (local)
   * - OUT_DEPTH
     - 4
     - drained lines buffered per cluster ahead of the arbiter (local)
   * - HOLD_LEVEL
     - 2
     - WBB_DEPTH - L_ADD_MAX - 2, buffer entries above which hold is raised

3 Ports
=======

The ports are those of the unit boundary in the microarchitecture
specification, section 7. The table summarizes them.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Description
   * - i_cfg
     - in
     - job configuration, only ``c_lines`` is used
   * - i_flush
     - in
     - one-cycle pulse, empties every queue and sets every zero flag
   * - i_rd_valid, i_rd_line
     - in
     - per cluster, one line read per cycle, performed only while
       ``o_hold`` is low
   * - o_rd_data
     - out
     - per cluster, data ACC_RD_LAT = 2 cycles after the read
   * - i_wr_valid, i_wr
     - in
     - per cluster, one line write per cycle
   * - o_hold
     - out
     - per cluster, registered, a read offered while high is not
       performed
   * - i_drain_valid, o_drain_ready, i_drain
     - in/out
     - per cluster, DRAIN and MARK requests in queue order
   * - o_slot_free_valid, o_slot_free
     - out
     - per cluster, one-cycle pulse with the base line of a drained slot
   * - o_drain_busy, o_drain_slot, o_drain_done
     - out
     - per cluster, registered, a DRAIN is being read, its slot and the
       number of its lines read so far
   * - o_wb_valid, i_wb_ready, o_wb
     - out/in
     - drained lines and marks to dsk_wb
   * - o_perf_stall_drain
     - out
     - a drained line or mark waits on ``i_wb_ready``

Valid and ready outputs are forced low while ``i_rst_n`` is low.

4 Lane access
=============

A read issued in cycle t returns its line in cycle t + 2. The line is
taken, in this order of priority, from the write-back buffer, as zero
when the zero flag is set, or from the bank. The buffer is looked up in
cycle t + 1 and already holds a write made in cycle t, so a read returns
the data of every write issued in the same cycle or earlier. A write
made in cycle t + 1 or later is not seen. Writes clear the zero flag of
their line in the cycle they are made.

The lanes forward across their adder pipeline (dsk_pe multiply-accumulate
clusters, section 6), so a line can be read again 5 cycles after its
previous read, while the write of that read is still owed. Such a read
returns the older data, which the lane replaces with its forwarded
result, and the write that follows replaces the buffer entry of its line
or goes to its bank like any other write. At a distance of L_ADD = 7 the read meets the write in
the same cycle and returns the written data. dsk_acc adds no forwarding
of its own across the adder.

``o_hold`` is registered. It is raised for the next cycle when the
buffer will hold more than HOLD_LEVEL entries after the current cycle,
or when the drain engine lost its bank to a lane read in the current
cycle. A read is performed in a cycle where ``i_rd_valid`` is high and
``o_hold`` is low. A read offered while hold is high is not performed.
It takes no bank and no buffer lookup and returns no data
(``o_rd_data`` keeps its value two cycles later), and the lane writes
nothing for it. The lane
keeps such a read and offers it again, so ``i_rd_valid`` does not
depend on ``o_hold`` in the same cycle and the hold reaches only flops
in dsk_pe. While hold is high no read is performed, so the writes still
owed are at most L_ADD_MAX plus the one of the read made in the cycle
the hold was decided. The buffer holds HOLD_LEVEL + 1 + L_ADD_MAX + 1 =
WBB_DEPTH entries, so those writes always find room even when no entry
can retire. Because every lane read is followed by a write to the same
bank, lane traffic that keeps one bank busy fills the buffer with that
bank's lines and raises hold, and the bank then becomes idle for
retirement and for the drain engine.

5 Drains and marks
==================

A two-entry skid buffer takes drain requests, so ``o_drain_ready`` is
registered. The engine handles one request at a time. For a DRAIN it
reads lines slot to slot + c_lines - 1, one per cycle when the line's
bank is not taken by a lane read and there is room in the cluster's
output buffer (OUT_DEPTH lines, counting reads in flight). Each read
sets the line's zero flag in its cycle. In the next cycle the data is
taken through the forwarding path, a buffer entry for the line is
dropped so that it cannot shadow the zero flag, and the line enters
the output buffer with the output key, the window and its index. The
final line carries ``last``. ``o_slot_free_valid`` pulses two cycles
after the final read, and the slot return goes to dsk_sched and to the
cluster in dsk_pe. The engine also gives the slot of the DRAIN it is
reading and the number of its lines read so far (``o_drain_busy``,
``o_drain_slot``, ``o_drain_done``), and the cluster in dsk_pe reads a
line of that slot for the next row only below that number. A lane read
or write of a line of the current DRAIN that the engine has not yet read
is an assertion failure (``a_no_lane_ahead_of_drain``).
A DRAIN can arrive at any time in a window, while lane traffic to other
slots continues. A MARK takes no bank and enters the output buffer
behind the lines of every earlier DRAIN of the cluster.

The output arbiter is round-robin over the clusters and changes cluster
only at the end of a row (a line with ``last``) or after a mark, so the
lines of one row reach dsk_wb back to back. Each drained line carries
the first window of its partial row (``first_window``, taken from the
DRAIN). The arbiter offers the first line of a row with first window f
only after every cluster has passed MARK(f - 1) at the output, and a row
with f = 0 does not wait. An earlier partial of the same row drains
ahead of MARK(f - 1) on its own cluster, so partials of one row reach
dsk_wb in window order. The rule is applied here because a row waiting
at the input of dsk_wb would block the very marks that it waits for,
since they travel behind it on the one stream. A cluster never sends a
row of first window f ahead of its own MARK(f - 1)
(``a_first_after_mark``), otherwise the row could never leave.

Marks are counted per cluster modulo 2^16, the lowest count is
registered, and a row is eligible when f minus that count, taken as a
signed 16-bit number, is zero or less. The counts return to zero once
every cluster has sent its final MARK. The arbiter feeds a skid buffer
that drives ``o_wb``.

6 Flush and reset
=================

Flush and reset empty the request skids, the write-back buffers, the
read pipelines, the output buffers and the output skid, clear the mark
counts and set every zero flag. RAM contents are not cleared and are
never read while their zero flag is set. The first access after reset
ends is taken in that cycle.

7 Verification
==============

The testbench (``dv/unit/acc/tb_acc.sv``, ``make test-acc``) models the
eight lane clusters, the scheduler and the merge unit. Each cluster
opens rows at random free slots and runs read-modify-write operations of
c_lines consecutive lines with its own adder latency (2 to 8 cycles). A
cluster whose latency is 5 or more forwards like the lanes, so it reads
a line again 5 cycles after its previous read with the write still
owed. Others never read a line with a write still in their pipeline.
A lane offers its next read also while hold is high, as dsk_pe does,
and the read data two cycles later must not change. In 4% of operations
a row is evicted in mid-window: its DRAIN goes as soon as no write to its slot is owed,
while traffic to other slots continues, and the slot opens a new row at
once, whose reads wait for the slot return. At each window end the
cluster drains the rows it does not carry and sends the mark. Every
drain carries the first window of its row.

Expected read data, drained lines, marks and slot returns come from the
testbench's own line model. Every transfer at the output is checked for
the cluster's order, whole rows, the first-window rule, and a
round-robin wait of at most N_CLUSTERS - 1 row starts while the cluster
has an eligible row or mark. The stall event is checked every cycle. The
table lists the check groups with the results of the last run (seed 23).

.. list-table::
   :header-rows: 1

   * - Group
     - Stimulus
     - Result
   * - random, k = 128, 16, 48 and 512
     - 6 windows per cluster, carried rows, evictions, 60% output ready
     - pass
   * - bank conflicts, hold and drain steals
     - every row in bank 0, a read every cycle, 30% output ready
     - pass, hold high in 6,276 cluster-cycles, 5,543 reads offered under
       hold and not performed
   * - bank conflicts, short reuse distance
     - every row in bank 0, nine rows, so lines recur at the adder latency
     - pass
   * - round-robin between clusters
     - 40 one-line rows per cluster, output always ready
     - pass
   * - flush in mid-traffic, then traffic
     - flush after 300 cycles, every slot then starts from zero
     - pass
   * - reset in mid-traffic, first-cycle access
     - outputs low in every reset cycle, a read and a mark in the first
       cycle after reset
     - pass
   * - first-window rule, directed
     - a row of first window 1 behind MARK(0) of its own cluster, a row
       of first window 0, then MARK(0) from the other clusters with
       cluster 1 last
     - pass, the row of window 0 leaves at once, the row of window 1
       only after the last MARK(0)
   * - back-to-back reads of one line, slot reuse
     - over all groups, reads of a line 5 to 8 cycles after its previous
       read, and slots reused after a mid-window drain
     - pass, 3,477 reads at distance 5, 1,397 slots reused
   * - reads at write distances 0 to 8
     - over all groups, reads of a line 0 to 8 cycles after its write
     - pass, 3,065 reads in the cycle of the write

The concurrent assertions check that a read offered under hold takes no
bank and loads no read register, that
the buffer never overflows and holds one entry per line, that no held
entry has its zero flag set, that no write meets a drain read of its
line, that a row drains behind its own cluster's MARK(f - 1), and the
handshake rules.

8 Storage
=========

The banks of every cluster (4 x 128 x 512 bits) are RAM macros behind
``dsk_ram_1rw``. Three arrays of more than 1,024 bits per cluster are
kept in flops, and one more is shared by the clusters. The table lists
them with their size per cluster and in total, in the product (8
clusters) and in the layout configuration (2 clusters).

.. list-table::
   :header-rows: 1

   * - Array
     - Module
     - Bits per cluster
     - Bits, product
     - Bits, layout
     - Reason for flops
   * - write-back buffer (``wbb_data_r``, ``wbb_line_r``), 12 x (512 + 9)
     - ``dsk_acc_cluster``
     - 6,252
     - 50,016
     - 12,504
     - Every entry is compared with the line of the write, the lane read
       and the drain read in every cycle, three entries are read in the
       same cycle (the retiring one, the lane read and the drain read),
       and a write goes to any entry.
   * - output buffer (``u_out``), 4 x ``dsk_drain_t`` (602 bits)
     - ``dsk_acc_cluster``
     - 2,408
     - 19,264
     - 4,816
     - A ``dsk_fifo`` below the 4,096-bit threshold of the RAM wrappers,
       whose head the output arbiter reads in the cycle it decides.
   * - output skid (``u_skid``), 2 x 602
     - ``dsk_acc``
     - shared
     - 1,204
     - 1,204
     - ``o_wb`` comes from its output register, and the second entry
       takes the line sent in a cycle where ``i_wb_ready`` is low.

In the netlist of ``make synth-dsk_acc SYNTH_CONFIG=layout`` a cluster
holds 6,144 flops of buffer data and 84 of line tags, its output buffer
2,408, and the output skid 1,204. The zero flags (512 bits per cluster)
are the largest other group.

9 Known limitations
===================

* The hold margin is sized for the worst case, in which the drain engine
  keeps the one bank of every buffered line busy for L_ADD_MAX cycles.
  The tests do not reach that case, and a variant with a margin of two
  entries also passes them.
* Taking a bank from the lane for a waiting drain line is not needed by
  any test: lane traffic that keeps one bank busy always raises hold
  first. A variant without it passes the tests.
* A read whose addend the lane forwards still takes its bank, although
  its data is not used. Suppressing it would free bank cycles for
  retirement and drains, but needs a read-less write path in the hold
  accounting, and is not built.
* The first-window rule relies on the 16-bit mark counts, so a row may
  not wait on a window more than 2^15 windows ahead of the slowest
  cluster. dsk_sched keeps at most two windows on the compute side.
