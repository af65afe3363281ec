========================================
Doeskin-SpTC interface specification
========================================

1 Function
==========

Doeskin-SpTC computes one sparse tensor contraction per job::

    C[f, j] = C_in[f, j] + sum over nonzeros n with output key f of  A_n x B[c_n, j]

for every feature j below k. A is a coordinate list of order 2 to 6. A
subset of one to three of its modes is contracted. The contraction
indices of nonzero n form the contraction key c_n, which selects a row
of the dense operand B, and its free indices form the output key f,
which selects a row of C. C is updated in place, so the C buffer holds
C_in when the job starts. Duplicate coordinates add.

Software writes descriptors into a 64-entry ring in memory and advances
the ring head. The block fetches each descriptor, checks it, streams the
coordinate list, and writes the job status back into the descriptor.

2 Ports
=======

Every port is synchronous to ``i_clk``. The table lists the ports of
``dsk_top``.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - i_clk
     - in
     - 1
     - clock, 333 MHz target
   * - i_rst_n
     - in
     - 1
     - synchronous active-low reset
   * - i_csr_aw*, i_csr_w*, o_csr_b*, i_csr_ar*, o_csr_r*
     - 
     - 
     - AXI4-Lite slave: 12-bit address, 32-bit data, write strobes, OKAY or SLVERR
   * - o_mem_aw*, o_mem_w*, i_mem_b*
     - 
     - 
     - AXI4 write channels: 6-bit ID, 64-bit address, 512-bit data, 64-bit strobe
   * - o_mem_ar*, i_mem_r*
     - 
     - 
     - AXI4 read channels: 6-bit ID, 64-bit address, 512-bit data
   * - o_irq
     - out
     - 1
     - level interrupt, OR of the enabled interrupt status bits

The AXI4-Lite slave has no PROT inputs. The AXI4 master has no LOCK,
CACHE, PROT, QOS, REGION or USER signals. An integrator ties the
interconnect's inputs for these to zero.

2.1 AXI4 master behaviour
-------------------------

The master issues INCR bursts of 64-byte beats (AxSIZE = 6) of 1 to 64
beats, and no burst crosses a 4 KiB boundary. Up to 64 read bursts are
outstanding, each with its own ID. Read data is accepted out of order
and interleaved across IDs, and RREADY is held high except during reset.
BREADY is held high except during reset. Write data is never
interleaved. A write address is issued only when the whole burst is
buffered, and its data beats follow in order without gaps caused by the
block. The delay from the AW handshake to the first W beat of its burst
is free. WSTRB has every byte of a beat set except on beats that cover a
partial C row or the descriptor status word.

A response of SLVERR or DECERR on any read or write is an error of the
job (section 7).

2.2 Reset
---------

The block has one clock and one reset domain, and the reset is
synchronous. From the first rising edge of ``i_clk`` at which ``i_rst_n``
is low until reset ends, every VALID and READY output is low, so no port
accepts a transfer, and ``o_irq`` is low. Before that first edge the
outputs are undefined. Control state is reset. Reset does not clear RAM
contents, so after reset ends the block invalidates its key and tag
tables before it starts a job. STATUS.INIT reads 1 when that is done,
at most 4,200 cycles after reset ends. CSR accesses are accepted from
the first cycle after reset, and a job found in the ring waits for
STATUS.INIT.

The memory system on the far side of the AXI4 port is outside the
block's reset. ``i_rst_n`` may be asserted while AXI transactions are
outstanding only when the interconnect and memory are reset with it, or
when an isolator between them completes every outstanding transaction
and discards its response. Otherwise an old response could be taken as
a new one, and the behaviour is undefined.

2.3 Port timing
---------------

The block is timed for a 3.0 ns clock with the budgets in the table,
each measured from the rising edge of ``i_clk`` at the block's boundary.
``i_rst_n`` gates the READY outputs of both AXI ports on its
way out, so it must arrive earlier than the other inputs.

.. list-table::
   :header-rows: 1

   * - Ports
     - Latest arrival or settling
     - Earliest change
   * - inputs other than ``i_clk`` and ``i_rst_n``
     - 900 ps (30% of the period)
     - 150 ps
   * - ``i_rst_n``
     - 600 ps (20% of the period)
     - 150 ps
   * - outputs
     - 900 ps
     - 150 ps

3 Registers
===========

Every register is 32 bits wide at a 4-byte aligned offset. Bits outside
the listed fields read as zero, and writes to them are ignored. An
access to an offset not listed below returns SLVERR, and a write to it
has no effect. A write to a read-only register returns OKAY and has no
effect. Byte strobes are honoured on read-write registers. A write to
IRQ_STATUS clears bits only when byte 0 is strobed. The table lists the
registers.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Description
   * - 0x000
     - ID
     - RO
     - 0x44534B54
     - block identifier
   * - 0x004
     - VERSION
     - RO
     - 0x00010000
     - register map version
   * - 0x008
     - CTRL
     - RW
     - 0x0
     - bit 0 ENABLE, bit 1 ABORT, bit 2 RESUME
   * - 0x00C
     - STATUS
     - RO
     - 0x0
     - bit 0 BUSY, 1 while a job is in progress (section 7.1), bit 1
       HALTED, bit 2 INIT, bits 7:4 cause of the last error
   * - 0x010
     - RING_BASE_LO
     - RW
     - 0x0
     - ring base address bits 31:0, bits 6:0 read as zero
   * - 0x014
     - RING_BASE_HI
     - RW
     - 0x0
     - ring base address bits 63:32
   * - 0x018
     - RING_HEAD
     - RW
     - 0x0
     - bits 5:0, index of the next entry software will fill
   * - 0x01C
     - RING_TAIL
     - RO
     - 0x0
     - bits 5:0, index of the next entry the block will run
   * - 0x020
     - IRQ_STATUS
     - W1C
     - 0x0
     - bit 0 DONE, bit 1 ERROR
   * - 0x024
     - IRQ_ENABLE
     - RW
     - 0x0
     - bit 0 DONE, bit 1 ERROR
   * - 0x030
     - ERR_CAUSE
     - RO
     - 0x0
     - bits 3:0 cause, bits 15:8 detail, bits 17:16 AXI response
   * - 0x034
     - ERR_ADDR_LO
     - RO
     - 0x0
     - error address bits 31:0
   * - 0x038
     - ERR_ADDR_HI
     - RO
     - 0x0
     - error address bits 63:32
   * - 0x03C
     - ERR_NNZ
     - RO
     - 0x0
     - nonzero number of an out-of-range index
   * - 0x040
     - PART_ALPHA
     - RW
     - 0x0100
     - bits 15:0, internal edge weight ALPHA, unsigned 8.8
   * - 0x044
     - PART_LAMBDA_CUT
     - RW
     - 0x0100
     - bits 15:0, cut edge weight LAMBDA_CUT, unsigned 8.8
   * - 0x048
     - PART_LAMBDA_B
     - RW
     - 0x0004
     - bits 15:0, balance weight LAMBDA_B, unsigned 8.8
   * - 0x04C
     - PART_BUDGET
     - RW
     - 0x2000
     - bits 15:0, refinement budget in cycles per window. Refinement
       ends at the first pass boundary after the budget is spent, at the
       window's deadline (for the last window of a job only while a
       cluster waits) or after a round without gain, whichever comes
       first, and 0 runs no refinement pass
   * - 0x050
     - PART_CAP
     - RW
     - 0x0126
     - bits 15:0, balance cap as a multiple of the mean load, unsigned 8.8
   * - 0x054
     - PART_CTRL
     - RW
     - 0x0
     - bit 0 YIELD. While it is set and the compute side waits for a
       window, the partition of the window in progress ends at the next pass
       boundary, once its first seed level and first refinement round
       have run
   * - 0x058
     - PART_MOVE_COST
     - RW
     - 0x0400
     - bits 15:0, gain a carried or resident row's move must exceed,
       unsigned 8.8 in objective units
   * - 0x05C
     - WIN_CTRL
     - RW
     - 0x4
     - bits 3:0 C_LEVEL, the window's C-row level in eighths of the
       accumulator rows
   * - 0x100 + 8 x i
     - CNT_i_LO
     - RO
     - 0x0
     - counter i bits 31:0; the read also captures bits 63:32
   * - 0x104 + 8 x i
     - CNT_i_HI
     - RO
     - 0x0
     - bits 63:32 of counter i as captured by the last read of CNT_i_LO

3.1 Control
-----------

ENABLE lets the block fetch descriptors. The block runs jobs while
ENABLE is 1, STATUS.HALTED is 0, STATUS.INIT is 1 and RING_HEAD differs
from RING_TAIL. Clearing ENABLE during a job lets that job finish and
fetches no further descriptor.

ABORT and RESUME read as 0. Writing 1 to ABORT while a job is in
progress ends or halts it as section 7.2 states, and has no effect with
no job in progress. Writing 1 to RESUME clears STATUS.HALTED, and has no
effect while the block is not halted.

3.2 Ring
--------

Entry i of the ring is the 128-byte descriptor at RING_BASE + 128 x i.
The ring is empty when RING_HEAD equals RING_TAIL, so it holds at most
63 waiting jobs. Software fills the entry at RING_HEAD and then writes
RING_HEAD + 1 modulo 64. The block advances RING_TAIL by one when it has
written the status of a job, after every memory write of that job has
its response. A write to RING_HEAD takes effect in the cycle after its
response, and the block samples it only between jobs.

3.3 Interrupts
--------------

IRQ_STATUS.DONE is set when a job completes without error and
IRQ_STATUS.ERROR when a job ends in error or abort. Both are set in the
same cycle as the RING_TAIL advance. Writing 1 to a bit clears it. When
the block sets a bit in the cycle of a clearing write, the bit stays
set. ``o_irq`` is the OR of IRQ_STATUS and IRQ_ENABLE bit by bit,
registered.

3.4 Counters
------------

A job starts in the cycle in which the block leaves idle to fetch its
descriptor (section 7.1). Each counter is 64 bits wide, clears when a
job starts and then counts until the next job starts, so it holds the
figures of the last job. The table lists the counters.

.. list-table::
   :header-rows: 1

   * - i
     - Name
     - Counts
   * - 0
     - CYCLES
     - cycles from job start to status write
   * - 1
     - ACTIVE
     - cycles from the first MAC issue to the last C write response
   * - 2
     - LANE_BUSY
     - lane-cycles in which a lane computed at least one product, a lane
       that computes two or four products in one cycle counting once
   * - 3
     - B_ROWS
     - B rows fetched from memory
   * - 4
     - B_LINES
     - 64-byte lines fetched for B rows
   * - 5
     - WIN_KEYS
     - sum over windows of the distinct contraction keys
   * - 6
     - WINDOWS
     - windows closed
   * - 7
     - CLOSE_NNZ
     - windows closed at the nonzero limit
   * - 8
     - CLOSE_BCAP
     - windows closed early on B-row capacity
   * - 9
     - CLOSE_CCAP
     - windows closed early on C-row capacity
   * - 10
     - CLOSE_HASH
     - windows closed early on a full hash set
   * - 11
     - STALL_COORD
     - cycles in which a window waited for a nonzero
   * - 12
     - STALL_QUEUE
     - cycles in which scheduling waited on a full operation queue
   * - 13
     - STALL_SLOT
     - cycles in which scheduling waited for an accumulator slot
   * - 14
     - STALL_ROW
     - cycles in which a cluster waited for row-cache data
   * - 15
     - STALL_DRAIN
     - cycles in which a drained row waited for the merge unit
   * - 16
     - MERGES
     - C rows merged
   * - 17
     - RD_BEATS
     - read data beats taken on the AXI4 master port
   * - 18
     - IDLE_WINDOW
     - cluster-cycles with an empty operation queue while every cluster's
       queue is empty (waiting for fill, partition or schedule)
   * - 19
     - IDLE_TAIL
     - cluster-cycles with an empty operation queue while another cluster
       still has work (imbalance at a window's tail)
   * - 20
     - IDLE_BLINE
     - cluster-cycles in which the operation at the head waits for a B line
   * - 21
     - IDLE_HOLD
     - cluster-cycles in which the MAC operation at the head waits on the
       accumulator (hold or same-line distance) or on stop
   * - 22
     - IDLE_DRAIN
     - cluster-cycles in which a DRAIN or MARK at the head waits on the
       accumulator's drain path or the merge unit
   * - 23
     - C_EVICT
     - resident C rows drained to free a slot for a later window
   * - 24
     - C_MOVE
     - partial rows drained because their row moved to another cluster
   * - 25
     - IDLE_SLOT
     - cluster-cycles in which a cluster waits for the read-out of a
       DRAIN of a slot that its next operations use: a beat held in the
       lanes for the drain, or an operation buffer that holds nothing but
       a WEND while operations are parked

MAC busy is LANE_BUSY / (ACTIVE x 16 x N_CLUSTERS). Counters 18 to 22
and 25 count only cycles from the first MAC issue to the last C write
response, and each cluster is counted in exactly one of BUSY (a MAC
operation computing), IDLE_WINDOW, IDLE_TAIL, IDLE_BLINE, IDLE_HOLD,
IDLE_DRAIN and IDLE_SLOT in every such cycle, so their sum with the busy
cluster-cycles is ACTIVE x N_CLUSTERS. IDLE_SLOT takes precedence over
IDLE_HOLD when both causes hold. Read-port utilization is RD_BEATS /
ACTIVE.

4 Descriptor
============

A descriptor is 128 bytes, little-endian, at a 128-byte aligned address.
The table gives its fields. Reserved bytes are ignored on read.

.. list-table::
   :header-rows: 1

   * - Offset
     - Size
     - Field
     - Description
   * - 0x00
     - 1
     - ORDER
     - tensor order, 2 to 6
   * - 0x01
     - 1
     - FORMAT
     - input format code (section 5)
   * - 0x02
     - 1
     - CMASK
     - contraction modes, bit m for mode m, 1 to 3 bits set, all below ORDER
   * - 0x04
     - 2
     - K
     - feature length, 1 to 512
   * - 0x08
     - 4
     - NNZ
     - nonzero count, 0 to 2^32 - 1
   * - 0x0C
     - 4
     - STATUS
     - written by the block when the job ends
   * - 0x10
     - 24
     - EXTENT[0..5]
     - 32-bit extent of each mode, used below ORDER
   * - 0x28
     - 8
     - VAL_BASE
     - value array base
   * - 0x30
     - 8
     - B_BASE
     - B base
   * - 0x38
     - 8
     - B_STRIDE
     - B row stride in bytes
   * - 0x40
     - 8
     - C_BASE
     - C base
   * - 0x48
     - 8
     - C_STRIDE
     - C row stride in bytes
   * - 0x50
     - 48
     - IDX_BASE[0..5]
     - index array base of each mode, used below ORDER

4.1 Arrays and keys
-------------------

The index of mode m of nonzero n is the unsigned 32-bit word at
IDX_BASE[m] + 4n, and its value is the element at VAL_BASE + n x bytes
in the job's format. The contraction key is the mixed-radix number of
the contraction indices in ascending mode order, with the lowest
contracted mode most significant and the extents as radices. For
contraction modes a < b < c it is ((i_a x E_b) + i_b) x E_c + i_c, which
is NumPy's ``ravel_multi_index`` over those modes. The output key is
formed the same way from the free modes, and is 0 when every mode is
contracted.

Element j of B row c is at B_BASE + c x B_STRIDE + j x bytes. Element j
of C row f is the 32-bit word at C_BASE + f x C_STRIDE + 4j. The block
writes exactly the first k elements of a C row. Its merge read covers
the ceil(k / 16) lines from the row start, so it may read padding in the
line that holds element k - 1, and it never reads or writes beyond that
line. C is FP32 for the float formats and INT32 for INT8.

4.2 Checks
----------

The block checks a descriptor in the order of the table before any
other memory traffic of the job, and reports the first failing check as
the detail of cause DESC. Products of extents are taken over the modes
below ORDER. P_c is the product of the contraction extents and P_f the
product of the free extents (1 when every mode is contracted).

.. list-table::
   :header-rows: 1

   * - Detail
     - Field
     - Fails when
   * - 1
     - ORDER
     - ORDER is not 2 to 6
   * - 2
     - CMASK
     - CMASK has no bit, more than three bits, or a bit at or above ORDER
   * - 3
     - EXTENT
     - an extent below ORDER is zero
   * - 4
     - KEYWIDTH
     - P_c or P_f is 2^48 or more
   * - 5
     - K
     - K is 0 or above 512
   * - 6
     - FORMAT
     - FORMAT is above 5
   * - 7
     - ALIGN
     - VAL_BASE, B_BASE, C_BASE or an IDX_BASE below ORDER is not a multiple of 64
   * - 8
     - STRIDE
     - B_STRIDE or C_STRIDE is not a multiple of 64, or is below the row size (k x bytes for B, 4k for C)
   * - 9
     - ADDR
     - the last byte of an index array, the value array, B (row P_c - 1) or C (row P_f - 1) is above 2^64 - 1
   * - 10
     - OVERLAP
     - the byte ranges [B_BASE, end of B] and [C_BASE, end of C] intersect

With NNZ = 0 the checks run, and a job that passes them writes its
status without any other memory traffic.

4.3 Status word
---------------

The block writes the STATUS word with a one-beat write whose strobes
cover bytes 0x0C to 0x0F of the descriptor only. Bit 0 is DONE, bit 1
ERROR, bits 7:4 the cause and bits 15:8 the detail, as in ERR_CAUSE.
The other bits are zero.

5 Formats
=========

The input format applies to the values of A and to B. The table gives
the codes.

.. list-table::
   :header-rows: 1

   * - Code
     - Format
     - Bytes
     - Accumulation
   * - 0
     - FP32
     - 4
     - FP32
   * - 1
     - BF16
     - 2
     - FP32
   * - 2
     - FP16
     - 2
     - FP32
   * - 3
     - FP8 E4M3 (ml-dtypes float8_e4m3fn)
     - 1
     - FP32
   * - 4
     - FP8 E5M2
     - 1
     - FP32
   * - 5
     - INT8, two's complement
     - 1
     - INT32

Products are exact and only accumulation rounds, to nearest even with
subnormals kept on input and output. A NaN operand of a product gives a
NaN, infinity minus infinity gives a NaN, and overflow gives infinity.
E4M3 has no infinity, and its codes S.1111.111 are NaN. INT8 products
and INT32 sums wrap in two's complement. The order in which the terms of
one element are added is free. For a float element whose n - 1 terms
are C_in and the products a x b, the result is within
gamma_n x (abs(C_in) + sum of abs(a x b)) of the exact sum, where
gamma_n = n u / (1 - n u) and u = 2^-24. Where the exact sum lies below
the smallest FP32 normal number (2^-126) in magnitude the bound is
relaxed by 2^-150 per term, because results in the subnormal range carry
an absolute rather than a relative rounding error. The bound assumes
that no partial sum overflows. Where a sum of some of an element's terms
exceeds the FP32 range, the result may be an infinity or a NaN. INT32
results are exact.

6 Ordering
==========

Wherever two requests meet on one address or resource, the outcome is
as follows.

* A CSR write and a CSR read accepted in the same cycle: the read
  returns the value before the write.
* Software may change RING_HEAD at any time. The block compares it with
  RING_TAIL only between jobs.
* Writes to the PART registers during a job take effect from the next
  window that starts partitioning. WIN_CTRL is sampled when a job
  starts (section 3.4). C_LEVEL values 1 to 8 are used as written, and
  0 and values above 8 act as 8.
* Merges of different C rows reach memory in any order. Merges into one
  C row reach memory in window order, each after the write response of
  the one before.
* Every C write of a job has its response before the status write of
  that job is issued, and the status write has its response before the
  RING_TAIL advance and the interrupt.
* The block never writes B, the index arrays, the value array or any
  byte of a C row beyond element k - 1. Software must not place C over
  the index or value arrays.

7 Errors and abort
==================

The table lists the causes. Cause and detail appear in ERR_CAUSE and in
the descriptor STATUS word, and STATUS bits 7:4 hold the cause.

.. list-table::
   :header-rows: 1

   * - Cause
     - Code
     - Detail
     - ERR_ADDR
     - ERR_NNZ
   * - DESC
     - 1
     - failing check (section 4.2)
     - descriptor address
     - 0
   * - INDEX
     - 2
     - mode
     - 0
     - nonzero number of the first out-of-range index to arrive (the
       lowest one within a read beat)
   * - RDERR
     - 3
     - read stream: 0 descriptor, 1 coordinate, 2 row, 3 merge read
     - burst address
     - 0
   * - WRERR
     - 4
     - write stream: 4 merge write, 5 status write
     - burst address
     - 0
   * - ABORT
     - 5
     - 0
     - 0
     - 0

On any of them the block stops issuing MAC operations and new AXI
requests within 2,000 cycles, counted from the abort write, the
descriptor's last read beat, the read beat that carries the out-of-range
index, or the error response. It then completes every outstanding AXI
transaction (it takes all read data and write responses, and finishes
every write burst whose address was issued), clears its job state,
writes the STATUS word, advances RING_TAIL, sets IRQ_STATUS.ERROR and
sets STATUS.HALTED. C may hold some merged windows of the failed job.
A failed status write itself leaves the STATUS word unwritten and is
reported with cause WRERR. The next job after RESUME runs as if the
failed job had not been started.

7.1 Error registers
-------------------

A job is in progress from the cycle in which the block leaves idle to
fetch its descriptor up to the cycle in which RING_TAIL advances past
it. ERR_CAUSE, ERR_ADDR_LO, ERR_ADDR_HI and ERR_NNZ are cleared to zero
when a job's descriptor fetch starts, and then record the first cause
of that job. A later cause of the same job does not replace it, with
one exception: a failed status write replaces any earlier cause with
WRERR and detail 5, because the STATUS word that would carry the
earlier cause was not written. The registers hold their values after
the job ends and through RESUME until the next job's descriptor fetch
starts, so they read zero after a job that ended without error. Because
the ring halts on every error, software can read them before the next
job starts.

When causes arise in the same cycle, an AXI error is taken before an
index error, an index error before an abort, and an abort before a
failed descriptor check. Of two causes whose events reach the ports
within 8 cycles of each other, either may be recorded. An abort that
acts between the last descriptor beat and the status write of a
descriptor that fails a check is reported as ABORT or as DESC.

STATUS bits 7:4 are not cleared at job start. They hold the cause of
the last job that ended with IRQ_STATUS.ERROR and keep it until another
job does.

7.2 Abort
---------

An abort is a write of 1 to CTRL.ABORT. It acts in the cycle in which
the block raises BVALID for that write, and it is taken at every point
of a job in progress. The table gives the outcome at each point.

.. list-table::
   :header-rows: 1

   * - Point at which the abort acts
     - Memory traffic after the abort
     - STATUS word
     - ERR_CAUSE
     - IRQ_STATUS bits set
   * - No job in progress (idle, or a job waiting for ENABLE, STATUS.INIT
       or RESUME)
     - unchanged
     - not written
     - unchanged
     - none
   * - Descriptor read requested, before its last beat
     - the read completes and its data is discarded, then the status
       write
     - ABORT
     - ABORT
     - ERROR
   * - Descriptor checks
     - the status write only
     - ABORT
     - ABORT
     - ERROR
   * - After the descriptor checks, up to the status write (fill,
       partition, compute, merges, and the cycles after the last merge
       response)
     - issue stops within 2,000 cycles, outstanding transactions
       complete, then the status write
     - ABORT
     - ABORT
     - ERROR
   * - Status write, from its issue up to the RING_TAIL advance
     - the status write completes as issued
     - as issued (DONE, or the cause of the job)
     - ABORT if the job had no cause, otherwise the job's cause
     - DONE if the word is DONE, and ERROR
   * - Job already ending on another cause
     - as for that cause
     - that cause
     - that cause
     - ERROR

In every row but the first, RING_TAIL advances by one and STATUS.HALTED
is set, both in the cycle of the interrupt. An abort taken during the
status write therefore leaves the finished job as it is and halts the
ring before the next job. An abort that acts while RING_TAIL still reads
the job's entry belongs to that job. Once RING_TAIL has advanced, a new
abort belongs to the next job if the block has started to fetch its
descriptor, and otherwise has no effect.

The block decides the STATUS word when it hands the status write to its
AXI master, up to 16 cycles before AWVALID of that write rises. An
abort that acts in those cycles can take either of the two outcomes on
either side of that boundary. The STATUS word shows which one was taken,
and both leave ERR_CAUSE at ABORT, IRQ_STATUS.ERROR set and the ring
halted.
