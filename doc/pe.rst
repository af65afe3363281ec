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
     - one operation per cluster per cycle at most; ready is low in reset,
       under stop, when the cluster's operation buffer is full, or while
       the row requests of the previous MAC operation are still being
       formed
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
     - read of one accumulator line, data expected ACC_RD_LAT = 2 cycles
       later on i_acc_rd_data
   * - o_acc_wr_valid, o_acc_wr
     - out
     - result line, L_ADD = 7 cycles after its read
   * - i_acc_hold
     - in
     - no read is issued in a cycle where hold is high
   * - o_drain_valid, i_drain_ready, o_drain
     - out, in, out
     - DRAIN and MARK in queue order, registered, held until taken
   * - o_perf_issue, o_perf_lane_busy, o_perf_stall_row
     - out
     - counter events, registered twice (section 8)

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
   * - r8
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
leading-zero count with its shifter. The timing has not yet been checked
by synthesis.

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
MAC operation with valid products also starts the request generator.
The generator forms one row-cache request per cycle, line by line and
within a line in product order, with ``last_use`` on the final line of
each product's row. A request is formed only when the B line buffer has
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

6 Accumulator interlock
=======================

A beat reads its line while in r5 and writes it from r12, so
L_ADD = 7 cycles including the read latency. The read is held while
i_acc_hold is high or while the same line is held by a beat in r6 to
r11. A read in the cycle of the write to its line is allowed because
dsk_acc returns the written data. The line address of every stage is
kept in the cluster's control pipeline, which is what forwarding at
distance L_ADD will compare against. Forwarding itself is not built, so
two operations on one line run L_ADD cycles apart at best.

7 Drain, mark and window end
============================

DRAIN and MARK leave the issue stage in queue order once no beat is in
r0 to r11, so every write of an earlier operation has been issued. They
go to a registered output that holds until i_drain_ready. MAC operations
that follow may issue while the output waits. WEND pulses o_wend_valid
when it reaches the issue stage, which is after every earlier MAC
operation has received its B lines. Under i_stop no operation is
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
sum over clusters. The table gives their meaning.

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
       zero lines and the read-after-write rule. 54 random jobs cover
       every format and k of 1, 15, 16, 17, 20, 33, 100, 257 and 512 with
       repeated lines at distances of 1 to 8 operations, invalid products
       pointing at rows of infinities, random hold, drain backpressure and
       a stop in mid-job. 12 jobs run without random delays and a
       row-cache response 5 cycles after acceptance. Two jobs are cut by
       a reset and two by stop and flush, each followed by a normal job.
       The test checks every row-cache request, every drained line against
       the model, the write count at each DRAIN and MARK, the WEND count,
       the lane-busy total, the read span of the jobs without delays,
       that nothing is offered or taken in reset, that an operation is
       taken in the first cycle after reset, and that nothing is offered
       after a flush
     - 32,097 checks in 74 jobs, no error

With the jobs without delays alone, 200 operations each, the read span
stayed at its ideal for row-cache responses up to 6 cycles after
acceptance in every format, and grew by about 12% at 7 cycles. That
sweep was run once and is not part of ``make test-pe-cluster``.

10 Known issues
===============

The relative error bound of the interface specification cannot be met by
a correctly rounded result whose exact value lies in the FP32 subnormal
range, because the subnormal spacing of 2^-149 exceeds gamma_n times the
terms there. The specification relaxes the bound only for exact values
below the smallest subnormal. The lane test reports such results as
subnormal-range misses, and ``check_lane.py --strict`` fails on them. All
836 of them in the latest run are bit exact against the model.

Forwarding across the adder pipeline is not built. Operations on one line
closer than L_ADD cycles wait, so a cluster whose open rows are fewer
than L_ADD / c_lines loses cycles.

The row-cache responses of requests still outstanding at a flush are
assumed to be dropped by dsk_rowcache.

The design has not been synthesized, so the stage timing of section 3
and the area are estimates. The stall of r0 to r5 is one signal from
i_acc_hold and the line compare that fans out to the enables of about
8,000 flops per cluster. i_acc_hold and i_rc_req_ready reach o_op_ready
and o_acc_rd_valid through logic without a register.
