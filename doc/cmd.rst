==========================================
dsk_cmd command unit
==========================================

1 Design
========

dsk_cmd holds the registers of the block, fetches descriptors from the
ring, checks and decodes them, and runs each job through start, error
handling and completion. It contains the CSR slave and job sequencer
(``dsk_cmd``), the descriptor decoder with its sequential multiplier
(``dsk_cmd_decode``, ``dsk_cmd_mul``) and the counters
(``dsk_cmd_count``). The registers, descriptor and status word are those
of the interface specification, sections 3 and 4.

A job takes one two-beat descriptor read, the decode, the run and one
single-beat status write. Jobs follow each other without overlap.

2 CSR slave
===========

The ready outputs come from flops, gated only by ``i_rst_n``, so the
slave accepts an access in the first cycle after reset. Write address
and write data are accepted independently into registers, and the write
is done in the cycle after both are held, together with the rise of
BVALID. A new write is accepted after the response has been taken. A
read is accepted while no read response is pending, and its data is
taken from the registers in the cycle of acceptance, so a read accepted
in the cycle of a write handshake returns the old value. The slave
serves one read every two cycles and one write every three cycles at
best.

Offsets outside the register map, including offsets that are not a
multiple of four, answer SLVERR and have no effect. ABORT, RESUME and the
IRQ_STATUS clear act in the cycle the write is done. The PART registers,
PART_MOVE_COST included, drive ``o_part_regs`` directly, so a write
reaches dsk_part in the cycle after it is done. WIN_CTRL, like RING_HEAD,
takes a write only when byte 0 is strobed.

3 Job sequence
==============

The sequencer states are listed in the table.

.. list-table::
   :header-rows: 1

   * - State
     - Action
     - Leaves for
   * - IDLE
     - waits for ENABLE, not HALTED, STATUS.INIT and RING_HEAD /= RING_TAIL
     - FETCH_REQ
   * - FETCH_REQ
     - descriptor read at RING_BASE + 128 x RING_TAIL, ``len`` = 1
     - FETCH_WAIT, or STOP after an abort
   * - FETCH_WAIT
     - stores both beats by beat index
     - DECODE, or STOP on an error beat, an AXI error or an abort
   * - DECODE
     - runs the checks and derived fields
     - RUN (pulse ``job_start``), STATUS_REQ when NNZ = 0, STOP on a
       failed check
   * - RUN
     - ``job_active`` high, waits for ``job_done``
     - STATUS_REQ, or STOP on an error or abort
   * - STOP
     - ``stop`` high for at least three cycles and until ``i_axi_idle``
     - FLUSH
   * - FLUSH
     - one-cycle ``flush``, ``stop`` falls
     - STATUS_REQ, or END after a failed status write
   * - STATUS_REQ
     - status write request and data beat, each held until taken
     - STATUS_WAIT
   * - STATUS_WAIT
     - waits for the write response
     - END, or STOP when the response has ``err``
   * - END
     - advances RING_TAIL, sets IRQ_STATUS.DONE or .ERROR and, after an
       error or an abort taken in STATUS_REQ to END, STATUS.HALTED
     - IDLE

A job starts, as the interface specification defines it in section 3.4,
when the sequencer leaves IDLE for a descriptor. WIN_CTRL.C_LEVEL is
copied in that cycle, with 0 and values above 8 replaced by 8, and the
decoder uses that copy. ``job_start`` is a later pulse that begins the
run of a job with nonzeros once its checks pass. ``cfg`` is valid from
the cycle of ``job_start`` and holds until the next such pulse.
``job_gen`` advances with ``job_start``. ``job_active`` falls when the
status write request has been taken. The status word is written at the
descriptor address with strobes on bytes 12 to 15 (WSTRB 0xF000). ``stop`` and ``flush`` reach every unit, so each leaves a flop of its
own, loaded from the next state, and is high exactly in the STOP and
FLUSH states.

4 Descriptor decode
===================

4.1 Checks
----------

The checks run in the order of the interface specification, section 4.2,
and the first failing check is reported. ORDER, CMASK and EXTENT are
checked first. The products of the contraction and free extents are then
formed mode by mode, from mode ORDER - 1 down to 0, with the place value
of each mode taken before its extent is multiplied in. A running product
of 2^48 or more fails KEYWIDTH at once. K, FORMAT, ALIGN and STRIDE are
checked next. For ADDR the decoder forms (P_c - 1) x B_STRIDE and
(P_f - 1) x C_STRIDE, adds the bases and the row sizes in two registered
steps, and fails when a carry or a product bit reaches 2^64. The index
and value arrays of a job with nonzeros are checked in the same step,
and an empty job has no array to check. OVERLAP compares the two
inclusive byte ranges.

The multiplier is a 64 x 64 shift-add unit that takes 64 cycles per
product. A descriptor that passes every check takes 143 + 65 x ORDER
cycles from the last descriptor beat to the decision (273 cycles at
order 2, 533 at order 6, measured in the testbench).

4.2 Derived fields
------------------

The table lists the fields that the decoder adds to the descriptor.

.. list-table::
   :header-rows: 1

   * - Field
     - Value
   * - place[m]
     - product of the extents of the modes above m in the same key, 0 at
       and above ORDER
   * - val_bytes_log2
     - 2 for FP32, 1 for BF16 and FP16, 0 for FP8 and INT8
   * - prod_log2
     - 0 for FP32, 1 for BF16, FP16 and FP8, 2 for INT8
   * - b_lines
     - ceil(k x bytes / 64)
   * - c_lines
     - ceil(k / 16)
   * - b_rows_cap
     - floor(4096 / b_lines) shifted right by log2(4096 / RC_LINES)
   * - c_rows_cap
     - floor(4096 / c_lines) shifted right by log2(4096 / ACC_LINES)
   * - c_rows_level
     - floor(c_rows_cap x C_LEVEL / 8), per cluster

The capacities use one constant table of floor(4096 / n) for n = 1 to
32. c_rows_level is formed in the two address-sum steps of the decoder:
c_rows_cap is registered in the first, and the shifted copies of it
selected by the bits of C_LEVEL are added and shifted right by three in
the second. Shifting a floor by a power of two gives the floor of the smaller
quotient, so RC_LINES and ACC_LINES must be powers of two up to 4096,
which an elaboration check enforces.

5 Errors and abort
==================

ERR_CAUSE, ERR_ADDR and ERR_NNZ are cleared when the sequencer leaves
IDLE for a descriptor. The first cause of the job is then recorded in
them and in the status word. The table lists the sources and when each
is taken.

.. list-table::
   :header-rows: 1

   * - Cause
     - Taken in
     - Recorded detail
   * - DESC
     - DECODE, failed check
     - field code, descriptor address
   * - INDEX
     - RUN
     - mode, nonzero number
   * - RDERR, WRERR
     - FETCH_REQ to RUN, and STOP
     - stream (writes as 4 + stream), AXI response, burst address
   * - ABORT
     - FETCH_REQ to RUN
     - none
   * - ABORT (late)
     - STATUS_REQ, STATUS_WAIT, END, when the job has no cause
     - none, the status word is kept
   * - WRERR (status)
     - STATUS_WAIT, replaces any earlier cause
     - 5, AXI response, descriptor address

When two sources fire in one cycle, the AXI error is taken before the
index error and the abort. An AXI error that arrives while stop is
already up is recorded only when no cause was recorded, which happens
after a descriptor beat with ``err``: the fetch then goes to STOP at
once, and the master's report follows. If no report has arrived by the
flush, RDERR of the descriptor stream is recorded.

A failed status write passes through STOP and FLUSH before END, so that
the master's single error report is rearmed for the next job. The
status word is then not written, the cause is WRERR with detail 5, and
the ring halts.

The status response carries an error flag only, so SLVERR is recorded
with the failure. The master's error report of the status stream
arrives one cycle after the response, in the first cycle of STOP, and
its response code (SLVERR or DECERR) replaces the recorded one. Without
such a report by the end of STOP, SLVERR stays.

An abort taken in STATUS_REQ, STATUS_WAIT or END sets ``abort_late_r``
and writes ABORT into ERR_CAUSE, but leaves ``cause_valid_r`` low so
that the status word, which is already offered to the master, does not
change. END then sets IRQ_STATUS.DONE and .ERROR together and halts the
ring. An abort in STOP or FLUSH belongs to a job that already has a
cause (or a failed descriptor beat) and changes nothing.

STATUS bits 7:4 hold the cause of the last job that ended with
IRQ_STATUS.ERROR and are not cleared at job start.

6 Counters
==========

The counters clear when the sequencer leaves IDLE for a descriptor and
count from the cycle of the descriptor request to the cycle in which
both the status request and its data have been taken, inclusive. A
status write that fails afterwards adds no further cycles. The
table lists how each counter uses ``i_perf``.
Only the clusters below N_CLUSTERS are counted from ``cl_state``.

.. list-table::
   :header-rows: 1

   * - Counter
     - Increment per cycle
   * - CYCLES
     - 1
   * - ACTIVE
     - loaded at each ``merge_write`` with the cycles since the first
       ``issue`` of the job, both cycles included
   * - LANE_BUSY
     - ``lane_busy``
   * - B_ROWS
     - ``row_fetch``
   * - B_LINES
     - ``line_fetch`` in cycles with ``row_fetch``
   * - WIN_KEYS
     - ``win_keys`` in cycles with ``win_close``
   * - WINDOWS, CLOSE_*
     - ``win_close``, by ``close_cause``
   * - STALL_*
     - the matching stall flag
   * - MERGES
     - ``merge_write``
   * - RD_BEATS
     - ``rd_beat`` (RVALID and RREADY of the AXI4 master port)
   * - IDLE_WINDOW
     - N_CLUSTERS in cycles where every ``cl_state`` is EMPTY, loaded
       like ACTIVE
   * - IDLE_TAIL
     - the clusters in EMPTY in other cycles, loaded like ACTIVE
   * - IDLE_BLINE, IDLE_HOLD, IDLE_DRAIN, IDLE_SLOT
     - the clusters in WAITB, HOLD, DRAIN and SLOT, loaded like ACTIVE
   * - C_EVICT, C_MOVE
     - ``c_evict``, ``c_move``

The six counters loaded like ACTIVE run ahead in their own registers
from the first ``issue`` and are copied out in each cycle with
``merge_write``, that cycle included, so they cover exactly the cycles
of ACTIVE.

A read of CNT_i_LO copies bits 63:32 of counter i into its own capture
register, which CNT_i_HI returns.

7 Verification
==============

``make test-cmd`` runs ``tb_cmd``. The testbench drives the CSR port
through its own AXI4-Lite tasks, serves descriptor reads and status
writes from a memory model with random ready and latency, answers
``job_start`` with ``job_done``, and models ``i_axi_idle`` from its own
outstanding transfers and an optional busy period. The descriptor checks
and derived fields are computed by a model in the testbench written from
the interface specification, with 256-bit arithmetic. The master's
error report after a failed status write is modelled one cycle after
the response, with SLVERR or DECERR. The table lists the check groups.
The last run of ``make test-cmd`` passed all of them (149,748 checks).

.. list-table::
   :header-rows: 1

   * - Group
     - Checks
   * - reset and first-cycle access
     - no ready or valid in reset, a waiting read taken in the first cycle
   * - register reset values
     - every register and counter word, the partition outputs
   * - read/write with byte strobes
     - four random strobed writes per register against a mask model
   * - SLVERR on unmapped offsets
     - reads and writes of eight unmapped offsets, no side effect
   * - same-cycle read and write
     - the read returns the value before the write
   * - good job
     - descriptor address and length, one ``job_start``, status word and
       strobes, RING_TAIL, IRQ and ``o_irq``, ``job_gen``, all 25
       counters against a counter model with random ``i_perf`` (cycles
       with every cluster EMPTY included), and the idle counters plus
       the modelled busy cluster-cycles equal to ACTIVE x N_CLUSTERS
   * - random descriptors
     - 240 descriptors with up to three faults: first failing field, or
       every derived field against the model, c_rows_level at a random
       C_LEVEL of 0 to 15 written before the job and a different one
       written after it starts
   * - row capacities
     - every b_lines and c_lines value for 4-, 2- and 1-byte formats,
       with c_rows_level at a random C_LEVEL
   * - one test per malformed field
     - fields 1 to 10, no ``job_start``, only the descriptor read and
       the status write, HALTED until RESUME
   * - NNZ = 0
     - DONE without ``job_start``
   * - abort
     - stop held while the memory side is busy, one flush after idle,
       ABORT status; abort with no job has no effect
   * - coordinate error
     - INDEX with mode and nonzero number, a later AXI error under stop
       not recorded
   * - AXI error paths
     - merge read, merge write and descriptor read errors, a descriptor
       beat with ``err`` and no master report by the flush (RDERR of the
       descriptor stream, SLVERR, descriptor address), status write
       failure with SLVERR, with DECERR (ERR_CAUSE bits 17:16 read 3)
       and with no master report (SLVERR kept), a good job afterwards
   * - abort at each point
     - descriptor request held, beats outstanding, checks, status
       request held, status response outstanding, the END cycle, after
       the job, during the stop of an index error, and before a failed
       status write; the sequencer state at the abort is checked for
       each, and a job waiting in the ring is not fetched until RESUME
   * - error registers across two failing jobs
     - INDEX then RDERR, registers held through RESUME, cleared at the
       next job start, zero after a good job, STATUS cause kept
   * - W1C of IRQ_STATUS
     - a clear done in the cycle that sets DONE leaves it set
   * - ENABLE gating
     - no fetch while low, a running job finishes after it clears
   * - reset during a CSR write
     - no handshake in reset, reset values afterwards, a waiting write
       taken in the first cycle after reset
   * - reset during a descriptor fetch
     - quiet in reset, first-cycle read after it, a job runs afterwards

A timing estimate was made outside the project flow: Yosys and ABC on
the ASAP7 RVT slow-corner libraries, then OpenROAD buffering and setup
repair with wire-load parasitics, no placement and an ideal clock. At
3.0 ns the worst path arrived at 2.00 ns. ``make synth`` and
``make pnr`` were not run.

8 Storage
=========

dsk_cmd has no RAM. Two register groups hold more than 1,024 bits, and
the table lists them. Neither depends on N_CLUSTERS or WINDOW_NNZ, so
both have the same size in the product (8 clusters, 2,048 nonzeros) and
in the layout configuration (2 clusters, 512 nonzeros).

.. list-table::
   :header-rows: 1

   * - Group
     - Module
     - Bits, product
     - Bits, layout
     - Reason for flops
   * - counters (``count_r``), 26 x 64
     - ``dsk_cmd_count``
     - 1,664
     - 1,664
     - Every counter can advance in the same cycle through its own
       adder, the six span counters are copied into theirs in one cycle
       at each merge write, and all of them clear together when a job
       leaves IDLE. A RAM would take one update per cycle.
   * - job configuration (``cfg_r``, ``dsk_job_cfg_t``)
     - ``dsk_cmd``
     - 1,351
     - 1,351
     - A single register rather than an array. It drives ``o_cfg``,
       whose fields the units read directly in every cycle of the job.

The netlist of ``make synth-dsk_cmd SYNTH_CONFIG=layout`` holds 1,664
flops for the counters and 1,344 for the job configuration, whose
descriptor address has its low seven bits at zero. The largest groups
of 1,024 bits or less are the descriptor register (``desc_r``, 1,024 bits,
968 flops in that netlist) and the capture registers of the counter
high words (``high_r``, 26 x 32 bits).

9 Limitations
=============

* The idle counters rely on ``cl_state`` from dsk_pe, and C_EVICT and
  C_MOVE on pulses from dsk_sched. Until those are wired, dsk_top ties
  them to BUSY and zero, so the counters read zero at the top level and
  are tested only in ``tb_cmd``.
* B_LINES adds ``line_fetch`` only in cycles with ``row_fetch``, which
  assumes the row cache reports a row's line count with its fetch.
