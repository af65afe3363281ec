==========================================
dsk_coord coordinate reader
==========================================

1 Design
========

dsk_coord reads the coordinate list of A from memory and delivers one
``dsk_nz_t`` per nonzero, in array order, to dsk_window. Each of the
seven arrays (the index arrays of modes 0 to 5 and the value array) has
its own stream with a read-ahead buffer behind a ``dsk_ram_1r1w``
wrapper. Index arrays of modes at and above the order are not read. A
join takes one element from every array in use, and a seven-stage
pipeline checks the indices against their extents and forms the two
keys. The result enters a 16-entry output queue.

The unit sustains one nonzero per cycle when memory returns the data.
The throughput test measured exactly one nonzero per cycle over 20,000
nonzeros of an order-6 FP32 job with a 200-cycle memory returning one
64-byte beat per cycle (section 6).

2 Parameters
============

The table lists the parameters and the sizes derived from them.

.. list-table::
   :header-rows: 1

   * - Name
     - Default
     - Meaning
   * - READ_AHEAD_BEATS
     - 256
     - read-ahead in 64-byte beats, cut into eight equal shares
   * - beats per array
     - 32
     - READ_AHEAD_BEATS / 8, one share per array, a power of two
   * - REQ_BEATS
     - 8
     - beats per request (512 bytes)
   * - request slots per array
     - 4
     - beats per array / REQ_BEATS
   * - output queue
     - 16
     - nonzeros, space reserved at the join

One share of 32 beats holds 512 indices, 512 FP32 values, 1,024 16-bit
values or 2,048 8-bit values. An index array consumes one beat every
16 nonzeros at full rate, so 24 beats in flight cover 384 cycles of
latency, which is above the required 200.

3 Memory requests
=================

Each stream owns its buffer as four slots of REQ_BEATS beats. A stream
asks for a request while it has beats left to read and a free slot, and
the slot is reserved when the request is granted, so every beat of the
response has room before the request leaves. Requests are granted round
robin over the seven streams into a one-entry output register that
holds valid and payload until ``i_rd_req_ready``. The final request of
an array may be shorter than REQ_BEATS beats.

The request tag names the array and the slot as follows.

.. list-table::
   :header-rows: 1

   * - Tag bits
     - Field
   * - 1:0
     - slot within the array buffer
   * - 4:2
     - array, 0 to 5 for index arrays and 6 for the value array
   * - 7:5
     - zero

A response beat is written at slot x REQ_BEATS + beat and marks that
buffer entry valid, so beats may arrive in any order and interleaved
across requests. The stream reads its buffer in order and issues one
RAM read per element, taking the element at byte offset (n x bytes) mod
64 from the beat. A slot is freed when its last beat has been read.

The beat count of each array is formed in the cycle after
``i_job_start``, so the first request leaves two cycles after it. The
request address is kept as two 32-bit halves, and the increment of the
upper half is computed a cycle ahead, to keep a 64-bit carry chain out
of the request path.

4 Nonzero pipeline
==================

The join fires when every used array has an element, no element comes
from a beat returned with ``err``, no stop or error is pending, and the
output queue has room for every nonzero in the pipeline plus one. The
pipeline never stalls after the join. The table gives the stages.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - 0
     - joined indices, value, sequence number and last flag registered
   * - 1
     - range check of every mode below the order, five 16 x 16 partial products per mode
   * - 2
     - two 48-bit partial sums per mode
   * - 3
     - product index x place per mode, low 48 bits
   * - 4
     - six terms of each key reduced to two vectors by carry-save adders
   * - 5
     - low 24 bits of each key added, carry out registered
   * - 6
     - high 24 bits added with that carry, ckey and okey pushed into the
       output queue

A term enters ckey when its mode is in cmask and okey when it is a free
mode below the order, so okey is 0 when every mode is contracted. The
32 x 48 product is split at 16 bits. Only the partial products at
weights 2^0, 2^16 and 2^32 are kept, and those at 2^32 contribute their
low 16 bits, because the key is taken modulo 2^48 and a valid key is
below 2^48.

5 Errors, stop and flush
========================

Every index is checked twice. The first check runs on arrival: each
beat of an index array is compared against the mode's extent, element by
element, in a three-stage pipeline beside the read-ahead buffer (compare,
mask the padding past the last nonzero, pick the lowest failing element).
It does not wait for the beat to be consumed, because the read-ahead can
hold a beat for thousands of cycles while both windows are busy, and the
error must stop issue within 2,000 cycles of the data reaching the port.
The second check runs in stage 1 of the key pipeline and drops a nonzero
with a bad index that passed the join in the cycle of its arrival
report, so that it never leaves the unit.

Only the arrival check reports. A beat written in cycle t can be read
into the output queue of its stream at t + 1 and joined at t + 3, which
is the cycle of its arrival report, so ``err_r`` is set at t + 4 and the
nonzero reaches stage 1 at t + 5 at the earliest. The second check
therefore never finds an index that the arrival check has not reported,
and the assertion ``a_range_on_arrival`` checks this in every simulation.
The margin is one cycle. In a copy of the RTL with the arrival report
delayed by 64 cycles, ``make test-coord`` stops on ``a_range_on_arrival``
in its out-of-range group. A shorter delay was not tried.

The arrival check pulses ``o_err_valid`` for one cycle with
``o_err_mode`` set to the failing mode and ``o_err_nnz`` set to the
zero-based nonzero number. Later failures are not reported. The lowest
failing element of a beat is reported, and where several beats hold bad
indices the first to arrive wins. After the report the join stops, no stream
asks for another request, and nothing from the failing nonzero on is
delivered. Nonzeros ahead of it may or may not be delivered. A request
already held in the output register keeps its valid until it is taken,
as the stream protocol requires, so at most one request can transfer
after the error.

While ``i_stop`` is high no request is granted and the join does not
fire. Response beats are still written into the buffers. ``i_flush``
returns every stream, the pipeline and both queues to the post-reset
state. A new ``i_job_start`` also restarts every stream, so read-ahead
from an earlier job is never delivered.

A beat returned with ``err`` marks its buffer entry. An element from
such a beat stops the join without an INDEX report, because dsk_axi
reports the read error and dsk_cmd raises stop.

6 Verification
==============

The testbench (dv/unit/coord) has its own memory responder and a model
of the arrays and keys written from the interface specification. The
responder takes requests at random, returns each beat after a random
latency of 5 to 120 cycles, out of order and interleaved across
requests, and the sink applies random backpressure. Every test below
was run with ``make test-coord``, and the table gives the results of
that run.

.. list-table::
   :header-rows: 1

   * - Check group
     - What is checked
     - Result
   * - orders 2 to 6, 90 contraction sets
     - every contraction set of one to three modes below each order, every
       mode contracted for orders 2 and 3, formats in rotation, keys,
       value, sequence number and last of every nonzero
     - pass
   * - every value format
     - all six formats at order 4, contraction extent product above 2^32
     - pass
   * - arrays across a 4 GiB boundary
     - a crossing in the first request of every array and in mid-array
     - pass
   * - out-of-range index in each mode
     - one error pulse, mode, nonzero number, only nonzeros before it
       delivered and in order, at most one request transfer after the error
     - pass
   * - stop, flush and the next job
     - no request after stop, outstanding beats drained, clean next job
     - pass
   * - read error on a beat
     - delivery stops before the first element of the failed beat, no
       INDEX report, clean next job after stop and flush
     - pass
   * - reset in mid-traffic
     - outputs low in reset, a job started in the first cycle after reset
     - pass
   * - rate
     - order 6, FP32, 20,000 nonzeros, 200-cycle latency, one beat per cycle
     - 1.000 nonzeros per cycle, pass

The run totals 42,587 checks with no failure. Three single-line faults
were applied to copies of the RTL and each failed the run: the partial
product at weight 2^32 from the upper index half dropped, the carry
between the two halves of the key sum dropped, and the range check
changed from at-or-above the extent to above it.

7 Storage
=========

The read-ahead buffers of the seven arrays (32 x 512 bits each) are RAM
macros behind ``dsk_ram_1r1w``. One array of more than 1,024 bits is kept
in flops, and the table gives it. The parameters of dsk_coord do not
change with the configuration, so its size is the same in the product
(8 clusters, 2,048 nonzeros) and in the layout configuration (2
clusters, 512 nonzeros).

.. list-table::
   :header-rows: 1

   * - Array
     - Module
     - Bits, product
     - Bits, layout
     - Reason for flops
   * - output queue (``u_out``), 16 x ``dsk_nz_t`` (161 bits)
     - ``dsk_coord``
     - 2,576
     - 2,576
     - A ``dsk_fifo``, whose head drives ``o_nz`` directly. At 2,576
       bits it is below the 4,096-bit threshold of the RAM wrappers.

The next largest groups are the element queues of the streams (4 x 33
bits each, 924 bits over the seven arrays). These sizes are those of the
RTL, because no netlist of the present RTL was read for this section.

8 Limitations
=============

The following points are known and not covered by the unit test.

* Timing at 3.0 ns has not been signed off. A Yosys and ABC mapping to
  the ASAP7 RVT slow-corner cells, with flops in place of the RAMs and
  no wires (READ_AHEAD_BEATS = 64), gave a worst register-to-register
  delay of 2.04 ns in ABC, on the beat count formed in the cycle after
  the job start. The layout flow has not been run.
* The output is the read port of a flop FIFO, which is a multiplexer
  of registers rather than a single register.
