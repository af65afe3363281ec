=====================================
dsk_pe multiply-accumulate clusters
=====================================

1 Design
========

dsk_pe holds N_CLUSTERS identical clusters (``dsk_pe_cluster``), each
with 16 lanes (``dsk_pe_lane``, whose stages r8 to r12 form the
accumulate adder ``dsk_pe_lane_add``). A cluster takes operations from its
queue in dsk_sched, reads the B lines of every valid product through
its own row-cache port, and accumulates into its own accumulator in
dsk_acc. Lane l of a cluster always computes feature 16j + l in cycle j
of an operation, against word l of accumulator line slot + j. The
clusters share nothing but the job configuration and the counter sums.

Every lane holds one multiplier array of four 12 x 12 unsigned blocks.
FP32 uses all four blocks for one 24 x 24 significand product. The
16-bit and FP8 formats use the two diagonal blocks for two products
(dot2), and INT8 uses the four blocks for four 8 x 8 magnitude products
(dot4). The adder behind the array is shared by all float formats.

2 Ports
=======

The ports are those of the unit boundary in the microarchitecture
specification. The table summarizes how dsk_pe drives them.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Behaviour
   * - i_op_valid, o_op_ready, i_op
     - in, out, in
     - one operation per cluster per cycle at most. Ready is a register
       formed a cycle ahead (section 5.1) and gated only by i_rst_n and
       i_stop, so no other input reaches it
   * - o_wend_valid
     - out
     - one-cycle pulse when WEND reaches the issue stage
   * - o_rc_req_valid, i_rc_req_ready, o_rc_req
     - out, in, out
     - one request per B line, registered, held until taken
   * - i_rc_rsp_valid, i_rc_rsp_data
     - in
     - one line per cycle in request order, never refused
   * - o_acc_rd_valid, o_acc_rd_line
     - out
     - read of one accumulator line, offered from registers and performed
       in a cycle where i_acc_hold is low, data expected ACC_RD_LAT = 2
       cycles later on i_acc_rd_data
   * - o_acc_wr_valid, o_acc_wr
     - out
     - result line, L_ADD = 7 cycles after its read
   * - i_acc_hold
     - in
     - a read offered while hold is high is not performed and returns no
       data, and the beat stays in r5 until its read is performed
   * - o_drain_valid, i_drain_ready, o_drain
     - out, in, out
     - DRAIN and MARK in queue order, registered, held until taken
   * - i_slot_free_valid, i_slot_free
     - in
     - slot return of dsk_acc, one pulse per DRAIN after its last line
       was read
   * - i_drain_busy, i_drain_slot, i_drain_done
     - in
     - the DRAIN that dsk_acc is reading, its slot and its lines read so
       far
   * - o_perf_issue, o_perf_lane_busy, o_perf_stall_row
     - out
     - counter events, registered twice (section 8)
   * - o_cl_state
     - out
     - state of each cluster (``dsk_cl_state_e``), registered twice
       (section 8)

3 Lane datapath
===============

A lane is a 12-stage pipeline. Stages r1 to r5 advance together only
when the beat in r5 can read the accumulator, and stages r6 to r12 never
stall because the accumulator data arrives at a fixed time. The table
lists the stages and the main logic of each.

.. list-table::
   :header-rows: 1

   * - Stage
     - FP32
     - Dot2 (BF16, FP16, E4M3, E5M2)
     - Dot4 (INT8)
   * - r1
     - unpack, normalize subnormal significands, split into 12-bit halves
     - unpack both products, normalize to an 11-bit significand
     - magnitudes and product signs
   * - r2
     - four 12 x 12 blocks
     - blocks LL and HH
     - four blocks
   * - r3
     - sum of the four blocks, 48-bit product
     - normalize each 22-bit product to bit 21
     - signed sum of four products
   * - r4
     - 1-bit product normalization
     - swap and align in a 28-bit window with sticky bit
     - pass
   * - r5 (accumulator read)
     - pass
     - add, both differences in parallel
     - pass
   * - r6
     - pass
     - leading-zero count and shift
     - pass
   * - r7 (accumulator data arrives)
     - pass
     - round to 24 bits, unbounded exponent
     - pass
   * - r8 (addend select)
     - unpack accumulator, compare exponents
     - as FP32
     - INT32 add with wrap
   * - r9
     - align in a 52-bit window with sticky bit
     - as FP32
     - pass
   * - r10
     - add, both differences in parallel
     - as FP32
     - pass
   * - r11
     - leading-zero count and shift, limited to the subnormal grid
     - as FP32
     - pass
   * - r12 (accumulator write)
     - round to nearest even, overflow, special values
     - as FP32
     - select

The stages are sized for the 3.0 ns clock with a 32-bit add of about
1.1 ns and a 16 x 16 multiply of about 1.5 ns at the slow corner. No
stage holds more than one carry-propagate adder of up to 53 bits or one
leading-zero count with its shifter. The addend select of section 6 adds
a 3-input word multiplexer in front of r8, with registered selects.

4 Formats and rounding
======================

Products are exact. Exponents are carried in 12-bit signed fields, so no
product or partial sum overflows or underflows before the final
rounding. The rounding sequence of each mode is fixed as follows.

.. list-table::
   :header-rows: 1

   * - Mode
     - Result
     - Roundings
   * - FP32
     - RN32(acc + a x b)
     - one
   * - Dot2
     - RN32(acc + RN24(a1 x b1 + a2 x b2))
     - two
   * - Dot4
     - acc + a1 x b1 + a2 x b2 + a3 x b3 + a4 x b4 modulo 2^32
     - none

RN24 rounds to a 24-bit significand to nearest even with an unbounded
exponent. RN32 rounds to FP32 to nearest even with subnormal results and
overflow to infinity. A sum that is exactly zero is +0 unless both
addends are -0. A NaN operand of a valid product, zero times infinity,
and infinities of opposite sign give the quiet NaN 0x7FC00000. E4M3
codes S.1111.111 are NaN and E4M3 has no infinity. An invalid product
and every product of a feature at or above k are forced to +0 before the
multiplier, so they never carry a NaN or an infinity from B into the
accumulator, and accumulator words above k stay +0.

5 Cluster front end
===================

An accepted operation enters a 16-entry operation buffer at once, and a
MAC operation with valid products also enters a 2-entry request queue.
The request generator takes the next entry of that queue in the cycle
it forms the last request of the previous one, so back-to-back
operations of one line each get one request per cycle. Ready requires
room in both queues (section 5.1). The generator forms one row-cache
request per cycle, line by line and within a line in product order,
with ``last_use`` on the final line of each product's row. A request is formed only when the B line buffer has
a free entry for its response. The buffer holds RC_CREDITS (8) lines, so
at most 8 requests are outstanding. Each entry is tagged with the
product of its line and whether the line ends its group.

Lines leave the buffer one per cycle into four staging registers, one
per product, and the buffer entry is free again in the same cycle. A
group is complete when its last line has been staged. The issue stage
runs a MAC operation for max(c_lines, n x b_lines) cycles, where n is
its number of valid products. Cycles from c_lines on are empty and only
pace the row-cache reads. At the first cycle of each B line (every cycle
in FP32, every second cycle for 16-bit data and every fourth for 8-bit
data) the stage moves the staged group into the four line registers that
feed the lanes, and stalls while the group is incomplete. An operation
with no valid product reads no row and adds +0 to its c_lines lines.

With an operation always offered, no hold and no row conflict in the
adder pipeline, the issue stage loses no cycle for a row-cache response
that arrives up to 6 cycles after the request is accepted, in every
format. dsk_rowcache answers a hit in 5 cycles.

5.1 Parking queue
-----------------

A slot is owed from the cycle its DRAIN enters the operation buffer
until dsk_acc returns it (i_slot_free_valid). An accepted operation that
must wait for an owed slot, or must stay behind one that does, enters an
8-entry parking queue (``dsk_pe_park``) instead of the operation buffer,
and the row requests of a parked MAC operation are formed only when it
leaves the parking queue. Owed slots are kept as one flag per
accumulator line address, set by the DRAIN and cleared by the slot
return. The table gives the rule for each kind of operation.

.. list-table::
   :header-rows: 1

   * - Kind
     - Parked when
   * - MAC
     - its slot is owed, or a parked MAC or DRAIN has its slot
   * - DRAIN
     - its slot is owed, a parked MAC or DRAIN has its slot, or a DRAIN or
       MARK is parked
   * - MARK
     - a DRAIN or MARK is parked
   * - WEND
     - any operation is parked

The head of the parking queue moves to the operation buffer and the
request queue once its slot is no longer owed, or at once for a MARK or
WEND, when both have room and stop is low. The operation buffer takes
one operation per cycle, so o_op_ready is low in the cycle of such a
release.

o_op_ready is a register of ``dsk_pe_park`` (``in_ready_r``), gated only
by i_rst_n and i_stop. It is formed in the cycle before from the state
after that cycle's transfers: the counts of the operation buffer, the
request queue and the parking queue with their pushes and pops, and
the kind and owed flag of the parking queue's next head, with the DRAIN
leaving and the slot return of that cycle. The register is high when
the operation buffer and the request queue will both have room, the
parking queue will not be full, and it will be empty or its head
blocked on an owed slot. Stop is left out, because it blocks both the
release and the intake. Ready is therefore the same as if it were
formed in its own cycle from the queue counts and the release, so it
never accepts into a full queue and loses no cycle where the queues
have room. The assertion ``a_ready_exact`` checks this in every cycle
without stop.

Operations on other slots therefore reach the lanes while a drain is
read out. The rule keeps the operations of one slot in queue order and
the DRAINs and MARKs of the cluster in queue order, so dsk_acc sees the
same drain sequence and the window order of the merges is unchanged. At
most one DRAIN per slot is owed. A WEND leaves behind every operation
that was accepted before it. Operations accepted after a parked WEND may
issue ahead of it, because the WEND only has to follow the operations of
its own window. A parked MAC operation re-enters behind the operations
buffered meanwhile, so it starts after the whole drain of its slot
instead of following the drain line by line.

The top-level testbench counts, in each cluster, the cycles in which a
beat waits in r5 for the drain of its slot and, of those, the cycles in
which a MAC operation on another slot with no drain owed sits in the
operation buffer (``tb_hol_check``, printed as ``HOL CHECK`` at the end
of a run). The table gives both as shares of ACTIVE x N_CLUSTERS, with
MAC busy and IDLE_SLOT, for the RTL without the parking queue and with
it (``make top-perf_zipf_full_200k``, ``make top-perf_zipf_flat_200k``).

.. list-table::
   :header-rows: 1

   * - Figure
     - Full, without
     - Full, with
     - Flat, without
     - Flat, with
   * - beat waiting in r5 for its slot's drain
     - 0.282
     - 0.000
     - 0.402
     - 0.000
   * - of which another slot's MAC operation was waiting behind it
     - 0.276
     - 0.000
     - 0.389
     - 0.000
   * - IDLE_SLOT
     - 0.282
     - 0.013
     - 0.402
     - 0.028
   * - IDLE_DRAIN
     - 0.093
     - 0.342
     - 0.134
     - 0.484
   * - MAC busy
     - 0.472
     - 0.473
     - 0.292
     - 0.294
   * - read port, beats per cycle
     - 0.978
     - 0.978
     - 0.882
     - 0.882

MAC busy does not move, because the read port limits both tensors. The
cluster-cycles that IDLE_SLOT loses reappear in IDLE_DRAIN, where a
DRAIN at the head waits on the drain path and the merges behind it,
which share the read port.

5.2 Storage
-----------

dsk_pe has no RAM. Each cluster keeps five arrays or register groups of
more than 1,024 bits in flops, and the lanes keep none. The table lists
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
   * - B line buffer (``b_mem_r``), RC_CREDITS x 512
     - ``dsk_pe_cluster``
     - 4,096
     - 32,768
     - 8,192
     - Written by row-cache responses, which cannot be refused. A line
       is copied to the staging registers in the cycle it is selected,
       and its entry is free again in that cycle. At exactly 4,096 bits
       a RAM wrapper would keep it in flops too.
   * - staging registers (``next_line_r``), 4 x 512
     - ``dsk_pe_cluster``
     - 2,048
     - 16,384
     - 4,096
     - One line per product, written by the product tag of each line and
       copied whole into the line registers when a group starts.
   * - line registers (``cur_line_r``), 4 x 512
     - ``dsk_pe_cluster``
     - 2,048
     - 16,384
     - 4,096
     - Read whole in every cycle, because each lane takes its word, its
       two halfwords or its four bytes from all four lines.
   * - operation buffer (``u_opq``), 16 x ``issue_op_t`` (139 bits)
     - ``dsk_pe_cluster``
     - 2,224
     - 17,792
     - 4,448
     - A ``dsk_fifo`` below the 4,096-bit threshold of the RAM wrappers,
       whose head the issue stage decodes in every cycle.
   * - parking queue (``park_op_r``, ``park_job_r``), 8 x (139 + 49)
     - ``dsk_pe_park``
     - 1,504
     - 12,032
     - 3,008
     - The kind and slot of every entry are compared with the arriving
       operation in every cycle, and the head leaves in the cycle it is
       released.

The owed flags of the parking queue (one per accumulator line, 512 bits
per cluster) are the largest other group. The pipeline registers of the
lanes hold one beat per stage and are not counted as arrays. The netlist
of ``make synth-dsk_pe_cluster``, which takes no configuration
parameter, holds 4,096, 2,048, 2,048, 2,224 and 1,472 flops for these
rows in one cluster.

6 Accumulator forwarding
========================

A beat reads its line while in r5 and writes it from r12, so
L_ADD = 7 cycles lie between the read and the write. The addend enters
the adder at r8, two cycles after the read, and the adder takes five
more cycles to its result. An earlier beat on the same line that is
still in the adder hands its result over at r8, so two reads of one line
need only SAME_LINE_DIST = 5 cycles between them, measured at r5. The
table gives the source of the addend for each distance d between the
read of a beat and the previous read of its line.

.. list-table::
   :header-rows: 1

   * - d (cycles)
     - Addend at r8
   * - 1 to 4
     - not allowed, the read waits in r5
   * - 5
     - result register r12 of the earlier beat (forwarding tap 0)
   * - 6
     - that result one cycle later (forwarding tap 1)
   * - 7 (L_ADD)
     - accumulator data, because dsk_acc returns a write made in the
       cycle of the read
   * - 8 or more
     - accumulator data

The tap is chosen at r5 by comparing the line of the reading beat with
the lines of r10 and r11 in the control pipeline, and travels with the
beat to r7, so the select of the word multiplexer is a flop. The
nearest tap wins, and at most one can match because of the distance
rule. Forwarding changes only where the addend comes from. The rounding
sequence of section 4 is unchanged, and the forwarded word is the same
FP32 or INT32 word that is written to dsk_acc.

The read in r5 is held while i_acc_hold is high or while a beat in r6 to
r9 has the same line. The line compare for the beat that sits in r5 in
the next cycle is made one cycle early into a flop, so the stall of r0
to r5 is formed from i_acc_hold, that flop and the valid bit of r5.
o_acc_rd_valid is the valid bit of r5 with that flop and the drain
check of section 7, without i_acc_hold. A read offered while i_acc_hold
is high is not performed by dsk_acc, and the beat stays in r5 and
offers it again. A read is therefore performed exactly in the cycles
where o_acc_rd_valid is high and i_acc_hold is low, which are the cycles
where r5 advances (``a_read_taken``), and a beat whose read was refused
keeps its line (``a_held_read_kept``). The assertion
``a_same_line_distance`` checks at the read port that no two performed
reads of one line are closer than SAME_LINE_DIST, and
``a_conflict_early`` checks the early compare against the direct one.

A cluster that runs operations of one line each on one row therefore
issues one operation every 5 cycles, and on r rows in turn r every 5
cycles up to one per cycle at r = 5. dsk_sched interleaves open rows so
that such streams are rare.

7 Drain, mark and window end
============================

DRAIN and MARK leave the issue stage in queue order and go to a
registered output that holds until i_drain_ready. A DRAIN leaves once no
beat in r0 to r11 belongs to its slot, so every write of an earlier
operation to that slot has been issued. A MARK does not wait for the
adder pipeline. MAC operations that follow may issue while the output
waits.

A DRAIN that leaves also enters a 4-entry list of drains awaiting
read-out, which dsk_acc empties in order with its slot return
(i_slot_free_valid, two cycles after the last line of the drain was
read). A DRAIN waits while the list is full or already holds its slot.
Work on a slot in that list is parked (section 5.1), so a MAC operation
normally reaches the issue stage only after the slot has returned. The
read stage still guards the slot: a beat on a listed slot waits in r5
until dsk_acc has read that line for the drain, so an operation that
reuses a drained slot adds into zeros line by line.
dsk_acc gives the progress of the DRAIN it is reading
(i_drain_busy, i_drain_slot and i_drain_done, the lines read so far). A
line of a listed slot may be read once it lies below i_drain_done of
that slot, or once the slot returns. The check is made one cycle early
into a flop, like the same-line check of section 6, from the progress of
that cycle, so a beat is at most held one cycle longer than needed.

WEND pulses o_wend_valid when it reaches the issue stage, which is
after every earlier MAC operation has received its B lines. Under i_stop no operation is
accepted, no request is formed, and the issue stage starts nothing, while
beats already in the lanes complete. i_flush returns every control
register and buffer to its reset state. Ready and every valid output are
gated by the reset, so nothing is offered or taken in any cycle of a
reset, and an operation can be taken in the first cycle after it.

The format is read from the job configuration by every lane stage, so it
must not change while beats are in the lanes. Jobs never overlap, so it
does not.

8 Counters
==========

The counter outputs are registered in the cluster and again after the
sum over clusters, and o_cl_state is registered in the same way. The
table gives their meaning.

.. list-table::
   :header-rows: 1

   * - Output
     - Meaning
   * - o_perf_issue
     - some cluster issued a MAC cycle below c_lines
   * - o_perf_lane_busy
     - sum over clusters of the lanes of an issued cycle whose feature is
       below k, in operations with at least one valid product
   * - o_perf_stall_row
     - some cluster waits at a line boundary for B lines
   * - o_cl_state[c]
     - state of cluster c in the cycle, one of the values below

Every cluster reports exactly one state in every cycle. The table lists
the states and the conditions at the head of the operation buffer.

.. list-table::
   :header-rows: 1

   * - State
     - Condition
   * - CL_BUSY
     - a MAC operation steps one cycle, including the cycles from
       c_lines on that pace the row-cache reads
   * - CL_WAITB
     - the MAC operation waits at a line boundary for its B lines
   * - CL_HOLD
     - the MAC operation waits on i_acc_hold, on the same-line distance,
       or on stop
   * - CL_SLOT
     - a beat waits in r5 for the read-out of a DRAIN of its slot, whatever
       the head holds, or the buffer is empty or a WEND leaves while
       operations are parked (section 5.1)
   * - CL_DRAIN
     - a DRAIN or MARK is at the head, waiting or leaving
   * - CL_EMPTY
     - the buffer is empty, or a WEND leaves, and no operation is parked

9 Verification
==============

Both tests take their expected values from a Python numerics model that
evaluates each lane with exact rational arithmetic and the format
decoding of ml-dtypes. The table lists the tests and the results of the
latest run.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus and checks
     - Result
   * - ``make test-pe-lane``
     - every pair of codes of both FP8 formats against a fixed set of
       accumulators; 12,000 random and directed vectors each of BF16, FP16
       and FP32 (subnormals, NaN, infinity, overflow, cancellation, ties)
       with exact ties in the final rounding and in the dot2 pre-add;
       12,002 INT8 vectors with extremes and wrap. Every result is
       compared bit for bit with the model of the rounding sequence, then
       every float result is checked against the error bound of the
       interface specification
     - 179,148 vectors, no mismatch, no bound failure, 836 subnormal-range
       misses (section 10)
   * - ``make test-pe-cluster``
     - two clusters with a behavioral queue, an in-order row cache with
       random latency and backpressure, and an accumulator model with
       zero lines that returns the older data to a read whose write is
       still owed, so a result is right only if the lanes forward, and
       that performs no read offered under hold. 54
       random jobs cover every format and k of 1, 15, 16, 17, 20, 33,
       100, 257 and 512 with repeated lines at distances of 1 to 8
       operations, invalid products pointing at rows of infinities,
       random hold, drain backpressure, a stop in mid-job and, in 6% of
       operations, a victim DRAIN in mid-window whose slot the next MAC
       operation reuses at once. Every valid product of a MAC operation on
       a slot drained earlier in the job reads a row of its own. 12 jobs run without random delays and a
       row-cache response 5 cycles after acceptance. Two jobs are cut by
       a reset and two by stop and flush, each followed by a normal job.
       One job holds each cluster state in turn (section 8). 42 jobs
       sweep back-to-back operations of one line each on 1 to 7 rows in
       turn in every format at k = 16.
       The test checks every row-cache request (in queue order, except
       that those of a MAC operation on a drained slot may come later, and
       the requests of one operation back to back), every drained line and
       its first window against the model, that no write to a slot is
       owed when its DRAIN is offered, that no read or write touches a
       slot between its DRAIN and its slot return, that no line is read
       again within SAME_LINE_DIST cycles, that a read refused under hold
       is offered again before any other line, the WEND count, the lane-busy
       total, the CL_BUSY count (the sum of the operation lengths), the
       read span of the jobs without delays, the exact read span of the
       sweep, that nothing is offered or taken in reset, that an
       operation is taken in the first cycle after reset, and that
       nothing is offered after a flush
     - 43,085 checks in 117 jobs, no error; 3,021 reads refused under
       hold; reads at distances 5, 6 and 7 from the previous read of the
       line: 7,021, 1,510 and 1,950

The sweep takes its expected read span from a timing model in
``gen_cluster.py`` in which a beat reads no earlier than one cycle after
the previous beat and SAME_LINE_DIST cycles after the previous read of
its line. The table gives the issue rate of 60 operations measured by
``make test-pe-cluster``, equal in all six formats.

.. list-table::
   :header-rows: 1

   * - Rows in turn
     - Same-line distance (cycles)
     - Read span (cycles)
     - Operations per cycle
   * - 1
     - 1
     - 296
     - 0.203
   * - 2
     - 2
     - 147
     - 0.408
   * - 3
     - 3
     - 98
     - 0.612
   * - 4
     - 4
     - 74
     - 0.811
   * - 5 to 7
     - 5 to 7
     - 60
     - 1.000

With the jobs without delays alone, 200 operations each, the read span
stayed at its ideal for row-cache responses up to 6 cycles after
acceptance in every format, and grew by about 12% at 7 cycles. That
sweep was run once, before forwarding was built, and is not part of
``make test-pe-cluster``.

10 Known issues
===============

The relative error bound of the interface specification cannot be met by
a correctly rounded result whose exact value lies in the FP32 subnormal
range, because the subnormal spacing of 2^-149 exceeds gamma_n times the
terms there. The specification relaxes the bound only for exact values
below the smallest subnormal. The lane test reports such results as
subnormal-range misses, and ``check_lane.py --strict`` fails on them. All
836 of them in the latest run are bit exact against the model.

A cluster with fewer open rows than SAME_LINE_DIST / c_lines still loses
cycles, down to one operation every 5 cycles on a single row of one
line. Going below 5 would mean forwarding the rounded result of r12
combinationally into r8, a path of a 31-bit increment followed by the
exponent compare and the INT32 add, which does not fit the clock.

A MAC operation that reuses a drained slot waits in r5 only while its
line has not yet been read out for the drain, and the operations behind
it wait in order for that time. The wait is counted as CL_SLOT. dsk_acc
reads a drain one line per cycle only while the bank is free and its
output buffer of OUT_DEPTH (4) lines has room. On the full and flat
throughput tensors that buffer is usually full, because dsk_wb takes one
line per cycle for all clusters and its merge reads share the read
port, which is 97% and 89% busy there. The drain then reads a line only
as the arbiter takes one, and the beat waits for it. Waiting for the slot
return cost 34% and 44% of cluster-cycles on those tensors, and the
per-line wait costs 32% and 42% (``make top-perf_zipf_full_200k``,
``make top-perf_zipf_flat_200k``). The wait is the read-port limit
showing at the drain: a copy of the RTL with a 16-line output buffer per
cluster gave the same figures on the full tensor (MAC busy 0.459, the
wait 32%, ``make top-perf_zipf_full_200k``), and MAC busy there is 96%
of the model's read-port ceiling.

The row-cache responses of requests still outstanding at a flush are
assumed to be dropped by dsk_rowcache.

``make synth-dsk_pe_lane`` (product, slow corner, no wires) gives the
lane 13,971 cells and a worst slack of +851 ps, on the path from the
forwarding select (a port there, with 0.9 ns of input delay) through the
addend select to the r8 alignment shift. ``make synth-dsk_pe_cluster
SYNTH_CONFIG=layout``, which is also the product cluster because the
cluster takes no configuration parameter, gives one cluster with its 16
lanes 278,255 cells (36,368 um^2) and a worst slack of +222.9 ps under
the port budgets of the interface specification, on the path from
i_stop through the gate of o_op_ready. The worst path into a register,
from i_acc_rd_data through the addend select and the INT32 add into r8,
has +732.4 ps. The slacks are before placement and wires, so they are
optimistic.

Every output of the cluster comes from a register through at most a
few gates, and only i_rst_n and i_stop reach an output from an input.
o_op_ready is the ready register gated by i_rst_n and i_stop, and
o_acc_rd_valid is the valid bit of r5 gated by two flops (+467.7 ps
from the clock in the same run). The stall of r0 to r5 is formed from
i_acc_hold, a flop and the valid bit of r5, and fans out to the enables
of about 8,000 flops per cluster.
