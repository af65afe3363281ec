=====================================
Doeskin-SpTC verification test plan
=====================================

1 Method
========

The block is verified against one transaction-level reference model in
Python (NumPy and ml-dtypes), written from the interface and
microarchitecture specifications without reference to the RTL. The model
builds each top-level case: the jobs, their descriptors and memory
placement, the memory image, the testbench script and the expected
results. The SystemVerilog testbench runs the script against ``dsk_top``
in Verilator and dumps the memory regions the case names. The checker
then compares every dumped word with the model and reads the counters
from the simulation log.

The model sits in ``dv/model``. The table lists its commands.

.. list-table::
   :header-rows: 1

   * - Command
     - Result
   * - ``python3 dv/model/gen_cases.py --out build/top --case NAME``
     - writes ``build/top/NAME`` (``mem.hex``, ``script.txt``,
       ``expect.json``, ``expect_j*.npz``)
   * - ``python3 dv/model/gen_cases.py --list [--ci] [--small]``
     - every case name, or the CI subset of the product or the two-cluster
       build, one per line
   * - ``python3 dv/model/gen_cases.py --list --profiles [--ci] [--small]``
     - the same names, each followed by its write response profile
       (section 3.2) or ``-``
   * - ``python3 dv/model/gen_cases.py --stats NAME``
     - window and partition figures of the case's last job
   * - ``python3 dv/model/check.py build/top/NAME``
     - prints each miss, the measured figures, then ``CHECK PASS`` (exit 0)
       or ``CHECK FAIL n misses`` (exit 1)
   * - ``python3 dv/model/selftest.py [--throughput]``
     - self-test of the model and the checker, non-zero exit on failure,
       with the traffic figures of the three throughput tensors on request
   * - ``python3 dv/model/uc3_report.py [--compare] FOLDER...``
     - per-window partition report of recorded top-level runs (section
       6.4), exit 1 on a missed target or a failed check
   * - ``python3 dv/model/uc3_report.py --idle FOLDER``
     - cycles of ACTIVE per cluster and state of a recorded run (section
       6.5)
   * - ``make top-NAME``, ``make top-small-NAME``
     - generates, simulates and checks one case in the product
       configuration, or in the two-cluster, 512-nonzero build
   * - ``make test``
     - runs the CI subset among the other tests

Every case has a fixed seed, the CRC-32 of its name, so a case folder is
the same on every run with the same NumPy and ml-dtypes versions. Cases
are built for the product configuration (8 clusters, 2,048-nonzero
windows), or with ``--small`` for the build with ``-GN_CLUSTERS=2
-GWINDOW_NNZ=512``, and ``expect.json`` records which. Window sizes,
capacity closes and cluster counts of a case come from that
configuration, so the same case name exercises the same situation in
both builds.

2 Model
=======

2.1 Formats and keys
--------------------

Values are converted to and from raw bits with NumPy (FP32, FP16, INT8)
and ml-dtypes (``bfloat16``, ``float8_e4m3fn``, ``float8_e5m2``), with
rounding to nearest even. Random operands are drawn exactly
representable in their format, nonzero and finite, with magnitudes that
keep every FP32 partial sum far from overflow. Contraction and output
keys are the mixed-radix numbers of the interface specification, section
4.1, formed by multiply-add in unsigned 64-bit arithmetic.

2.2 Jobs and placement
----------------------

A job holds the order, contraction mask, extents, k, format, the index
and value arrays, B rows for every contraction key that occurs (every
row when P_c is at most 256) and C_in rows for every output row reached
plus a sample of rows that no nonzero reaches (every row when P_f is at
most 256). Bases are 64-byte aligned. Strides cover a row rounded up to
64 bytes plus zero to two lines of padding, and the padding of every B
and C row written holds random guard bytes. Spans above 64 MiB are
placed from 2^36 upward. The descriptor STATUS word starts as
0x5A5A5A5A, so a write of the whole word is visible. In cases with an
odd seed the reserved descriptor bytes, and the extent and index-base
fields at and above the order, hold random bytes (index bases odd, so an
ALIGN check that looked at them would fail). The failing jobs of the
descriptor and index error cases keep these bytes zero.

2.3 Expected C
--------------

For INT8 the model adds the exact products to C_in in 64-bit integers
and wraps the sum to INT32. For the float formats it adds the products,
each exact in float64, to C_in in float64. NaN and infinities follow
from float64 arithmetic: a NaN operand or 0 x infinity gives NaN,
infinity minus infinity gives NaN, and a single signed infinity is kept.

Each finite element is accepted when
abs(actual - exact) <= gamma_n x (abs(C_in) + sum of abs(a x b)), with
n the number of products plus two (C_in counts as a term and the
requirement adds one) and gamma_n = n u / (1 - n u), u = 2^-24. Where the
exact value lies below the smallest FP32 normal (2^-126) in magnitude the
bound grows by 2^-150 for each of the n - 1 terms (section 4, decision
1). An element whose exact value plus bound reaches the FP32 overflow
threshold may also read as the infinity of its sign. INT32 elements must
match bit for bit.

2.4 Windows
-----------

The window model follows the microarchitecture specification, section
4.2. A window closes when it holds WINDOW_NNZ nonzeros, when the next
nonzero would bring its distinct B rows above floor(4096 / ceil(k x bytes
/ 64)) or its distinct C rows above N_CLUSTERS x floor(R x C_LEVEL / 8)
with R = floor(512 / ceil(k / 16)) and C_LEVEL the value the job starts
with (4 unless the case writes WIN_CTRL, 0 and values above 8 taken as
8), or after the final nonzero. The nonzero that causes an early close
opens the next window. A row carries over when its output key occurs in
the window just before. The model leaves a close on a full hash set out
(section 4, decision 5). The cases of section 5.10 instead replay the
d-left insertion of the window notes (section 5) on every window of
their jobs and are built so that no key meets two full sets.

The model gives per window the nonzero count, distinct keys, distinct
rows, carried rows and close cause, and per job the sum of window
distinct keys (WIN_KEYS). Which resident rows leave the accumulators is
the scheduler's choice, so the merge count is a range: at least one
merge per distinct row of the job and at most one per row of each
window (section 4, decision 13). The traffic model of section 6.1 gives
its own merge, eviction and move estimate beside the measured counters.

2.5 Partition
-------------

The co-occurrence graph of a window has its rows and keys as vertices
and one edge per nonzero. The objective is

    F = ALPHA x internal - LAMBDA_CUT x cut - LAMBDA_B x sum over i of (L_i - W / N_CLUSTERS)^2

with the weights read as unsigned 8.8 values (reset values ALPHA = 1,
LAMBDA_CUT = 1, LAMBDA_B = 1/64, PART_CAP = 1.1484375). The scorer
(``dsk_model.partition.score``, with ``Graph.of_window`` for a window of
the model) accepts any row placement, with or without key homes. Without homes each
key is placed on the cluster that holds most of its edges, lowest index
first on a tie, which is the best home for that row placement.

The model runs the dsk_part algorithm of the partitioner's specification
(load with affinity and seed rows, BFS seed, leftover rows, refinement)
with every step run to completion, so refinement ends only after a
whole pass without a move. It keeps that specification's integer
quantities (SHARE, CAPLOAD, HUB, ROOM_i, PART_MOVE_COST), and it reports
the objective as the exact integer 256 x N_CLUSTERS x F with each key at
its best home. ``dsk_model.partition.place_window`` takes one window
(row id and key id per nonzero, carried flags, affinities and the
previous window's rows per cluster) and returns the placement, the row
and leaving lists, F_model and the balance figures. The module also reads
windows as JSON lines from the command line. Over a job,
``partition_job`` gives carried rows the previous window's cluster and
other rows the cluster where the traffic model of section 6.1 holds them
resident. The per-window balance check reports busiest over mean load
and whether the 1.15 target applies (no row above the mean).

3 Case folder and checks
========================

The case folder follows the top-level test file format shared with the
testbench: ``mem.hex``, ``script.txt`` and the files the checker needs.
The hand-written cases, the only test inputs that the repository keeps,
are written by the project and sit in ``tests/cases``, and no file is
taken from elsewhere, so there is no ``tests/fixtures`` folder.
Every script starts with ``mem mem.hex``. Scripts read every counter
(LO then HI) with mask 0 after the last job, so the log holds a
``CSR OFS DATA`` line for each.

The checker rebuilds the initial memory from ``mem.hex`` and every
``mem`` command of the script, loads the dump files and then applies the
checks below. A missing dump file, a line absent from a dump, a missing
``sim.log`` or a counter absent from it is a miss.

.. list-table::
   :header-rows: 1

   * - Check
     - Rule
   * - C elements
     - every element of every reached row, as in section 2.3
   * - Untouched memory
     - every other dumped byte equals the initial image: row padding,
       rows no nonzero reaches, B, index and value arrays, descriptors
   * - STATUS word
     - one of the values allowed for the job (DONE = 0x1, or
       0x2 | cause << 4 | detail << 8, or the initial value)
   * - Window counters
     - WINDOWS and WIN_KEYS equal the model, MERGES and CLOSE_NNZ,
       CLOSE_BCAP and CLOSE_CCAP lie in the model's range, when CLOSE_HASH
       is 0
   * - Row counters
     - B_ROWS is at least the distinct keys of the job and at most
       WIN_KEYS, B_LINES equals B_ROWS x ceil(k x bytes / 64)
   * - LANE_BUSY
     - exactly NNZ x k for FP32, between the model's operation count x k
       and NNZ x k for dot2 and dot4, at most ACTIVE x 16 x N_CLUSTERS,
       and at most 16 x the busy cluster-cycles (ACTIVE x N_CLUSTERS
       minus the six idle counters)
   * - RD_BEATS
     - at least the descriptor's two lines, every line of the index and
       value arrays, B_LINES and c_lines per merge
   * - Counters that cannot read zero
     - after a job with nonzeros, ACTIVE, RD_BEATS, MERGES and IDLE_WINDOW
       (the last merge's response follows the last queue entry), and
       C_EVICT + C_MOVE when the job's distinct rows exceed the
       accumulator rows (N_CLUSTERS x R)
   * - Merge order
     - in cases that trace C writes, each write of the first line of a
       traced row holds C_in plus that row's products of every window up
       to some window, within the bound of section 2.3, that window grows
       from write to write, and the last write holds the whole sum
   * - ERR_ADDR
     - for a read or write error injected on a range, a 64-byte aligned
       burst start that can reach the range
   * - Targets
     - MAC busy and B reads of section 6, judged on the full throughput
       tensors and reported elsewhere

Each miss is printed on one line with the case, job, row, feature,
expected value, actual value and bound. The checker also counts the
elements that pass only through the 2^-150 relaxation, and how many of
them lie above the smallest subnormal, so the effect of decision 1 is
visible in every run.

Jobs that end in an error or abort are checked loosely: C rows reached
by nonzeros before the failure point may hold any value, because C may
hold some merged windows, and every other dumped byte must be unchanged.
After a malformed descriptor or a failed descriptor read the whole of C
must be unchanged.

3.1 Testbench script
--------------------

``mem.hex`` holds one 64-byte line per text line, ``ADDR DATA``, with ADDR
as 16 hex digits and DATA as 128 hex digits whose two rightmost digits are
byte 0 of the line. Lines not listed read as zero. The testbench loads
``mem.hex`` at start. ``script.txt`` holds one command per line, with
numbers in hex unless the table says decimal, and ``#`` starting a comment.
The table lists the commands.

.. list-table::
   :header-rows: 1

   * - Command
     - Action
   * - ``mem FILE``
     - load or overwrite lines from FILE
   * - ``csr_wr OFS DATA``, ``csr_wr_err OFS DATA``
     - AXI4-Lite write, response OKAY or SLVERR required
   * - ``csr_rd OFS EXPECT MASK``, ``csr_rd_err OFS``
     - AXI4-Lite read, fails unless (data & MASK) equals (EXPECT & MASK)
       with OKAY, or unless the response is SLVERR; each read prints
       ``CSR OFS DATA``
   * - ``wait_irq MAXCYC``
     - wait for ``o_irq``, fail after MAXCYC (decimal) cycles
   * - ``wait_done MAXCYC``
     - poll until RING_TAIL equals the last RING_HEAD written and
       STATUS.BUSY is 0, fail after MAXCYC (decimal) cycles
   * - ``wait CYC``
     - wait CYC (decimal) cycles
   * - ``watchdog CYC``
     - fail when a wait sees no AXI or CSR activity for CYC (decimal)
       cycles; 200,000 until set
   * - ``dump ADDR BYTES FILE``
     - write whole lines of [ADDR, ADDR + BYTES) to FILE in the
       ``mem.hex`` format
   * - ``mem_cfg LATMIN LATMAX BEATS BP REORDER``
     - memory model settings, decimal: read latency range from the AR
       handshake, read beats per cycle, percentage of cycles in which each
       ready or valid of the model is withheld, and 1 to return read
       bursts out of order with interleaved beats
   * - ``wr_cfg LATMIN LATMAX HOLD HOLDMAX REORDER``
     - write response settings, decimal: latency range from the last data
       beat of a burst (1 to 4 until set), responses held until HOLD of
       them wait or the oldest has waited HOLDMAX cycles (0 for no hold),
       and 1 to return responses of different IDs out of order
   * - ``err_rd LO HI RESP``, ``err_wr LO HI RESP``, ``err_clear``
     - every read (write) burst meeting [LO, HI) gets RESP (2 SLVERR,
       3 DECERR) on all its beats (its B response); ``err_clear`` removes
       all ranges
   * - ``reset CYC``
     - hold ``i_rst_n`` low for CYC (decimal) rising edges; the memory
       model's isolator completes outstanding transactions and drops their
       responses
   * - ``expect_quiet MAXCYC``
     - fail unless the last AR or AW handshake comes within MAXCYC
       (decimal) cycles, none follows for 10,000 cycles, and every
       outstanding transaction completes
   * - ``abort``
     - write CTRL with ABORT and ENABLE set
   * - ``end``
     - finish with ``TB PASS`` (exit 0) or ``TB FAIL reason`` (exit 1)

The commands below reach the phases of a job from the port and measure
the stop after an error. A beat counts toward ``wait_rd`` and
``wait_wr`` when its burst's address lies in the range, and toward
``wait_beat`` when the R beat itself carries a line of the range.

.. list-table::
   :header-rows: 1

   * - Command
     - Action
   * - ``wait_rd LO HI COUNT MAXCYC``, ``wait_wr ...``, ``wait_beat ...``
     - wait until COUNT (decimal) beats in [LO, HI) have been requested on
       AR, requested on AW, or taken on R since the command started, fail
       after MAXCYC cycles
   * - ``wait_part_held MAXCYC``
     - wait until dsk_part holds a closed window behind the window that
       its lanes refine, seen at dsk_part's ports (two windows taken and
       not handed over, phase a refinement pass), fail after MAXCYC cycles
   * - ``arm error|abort LO HI``, ``arm line LO HI ADDR``
     - set the trigger to the first R or B response with SLVERR or
       DECERR, to the next ``abort`` command, or to the R beat of line
       ADDR; AR and AW requests in [LO, HI) (the ring) are left out of the
       stop measurement
   * - ``expect_armed``
     - fail if the trigger has already fired
   * - ``wait_trigger OFFSET MAXCYC``
     - wait until OFFSET (decimal) cycles after the trigger
   * - ``expect_stop LIMIT MAXCYC``
     - wait until the port has been quiet outside the ring for 10,000
       cycles with nothing outstanding, then fail unless the last AR or AW
       request outside the ring came at most LIMIT cycles after the
       trigger; prints ``STOP trigger T issue_stop N last AR|AW ADDR outstanding M``
   * - ``snap OFS``, ``snap_same OFS``
     - read a register and keep it, or fail unless it still reads the kept
       value
   * - ``wr_delay LO HI CYC``
     - write bursts starting in [LO, HI) get their response CYC (decimal)
       cycles late
   * - ``trace_wr LO HI``
     - print a ``MEMWR ADDR DATA STRB`` line for every beat written in
       [LO, HI), in the order the beats reach memory

The testbench also fails on an assertion, on an AXI or AXI4-Lite
protocol violation, on a port rule of section 3.2, and on its watchdog
(200,000 cycles without AXI or CSR activity while a wait is pending),
and prints ``MEMSTAT`` lines at the end.

3.2 Port rules
--------------

The checker ``tb_mem_rules`` in ``dv/tb`` applies five rules of the
interface specification to every transaction on the memory port, in
every case of both builds. It follows each job from the two ports alone.
RING_BASE is taken from the CSR writes, and a read of a 128-byte aligned
entry of the ring opens a job. The checker then reads that descriptor,
and the job's index arrays as far as the reads and writes need them,
through the memory model's backdoor. The table gives the rules.

.. list-table::
   :header-rows: 1

   * - Rule
     - Checked at
     - Passes when
     - Specification
   * - order
     - the first cycle of every AWVALID and ARVALID
     - no line of the burst has a write outstanding, that is a write
       burst issued whose B response has not been taken, and no C line
       of a read burst has an open merge. A merge of a line opens at the
       C read of the line and closes at the B response of the next write
       to it, at an error response on that read, or when the job's status
       write is issued. A response taken in the same cycle counts as
       earlier
     - section 6, merges into one C row reach memory each after the write
       response of the one before. A merge reads, adds and writes its row
       (dsk_wb notes, section 1)
   * - response
     - the first cycle of AWVALID of the job's status write
     - every C write burst of the job has its B response
     - section 6
   * - address
     - every W beat
     - the beat is on line j below c_lines = ceil(k / 16) of a C row that
       a nonzero of the job reaches, with every strobe set for j below
       c_lines - 1 and the strobes of words below k - 16 x (c_lines - 1)
       only on the last line, or it is the single beat of the job's
       status write at the descriptor's first line with WSTRB
       0x000000000000F000
     - sections 4.1, 4.3 and 6
   * - read
     - the first cycle of every ARVALID
     - the burst is 64-byte aligned, of 1 to 64 beats and inside one 4 KiB
       page, and every line of it lies in the footprint of the open job:
       the 128-byte descriptor, a line of an index array of a mode below
       ORDER or of the value array (the first NNZ elements), line j below
       b_lines = ceil(k x bytes / 64) of a B row whose key a nonzero of the
       job reaches, or a C line that the address rule allows. A job that
       must not run (below) reads its descriptor only, and no read is
       allowed from a status write to the next descriptor read
     - sections 2.1, 4.1, 4.2, 6 and 7
   * - merge
     - the first cycle of AWVALID of the job's status write
     - every C line read for a merge has been written since its read,
       unless the job saw an error response, an abort or an index out of
       range, after which a merge may end without a write (section 7)
     - section 6 and dsk_wb notes, section 1

The footprint of a job follows from the specification as below.

* A row is reached when a nonzero whose every index lies below its
  extent has that output key (section 4.1), and a B row when such a
  nonzero has that contraction key. A nonzero with an index out of range
  reaches no row of C or B.
* A job has no C rows when its descriptor fails one of the checks of
  section 4.2 (the checker holds its own copy of the ten checks), when
  NNZ is 0, when a beat of the descriptor read has an error response, or
  when an ABORT write is answered before the last descriptor beat or
  during the descriptor checks. In each of these the specification
  allows the status write only (sections 4.2, 7 and 7.2). The checks of
  a descriptor that passes them end 143 + 65 x ORDER cycles after its
  last beat (dsk_cmd notes, section 4.1). An abort whose response comes
  more than 16 cycles before that point, with no read of the job's data
  yet, is taken as one in the checks, and any later abort as one after
  job start, so the rule does not depend on the exact decision cycle.
  No generated case aborts in the checks. Copies of abort_traffic with
  the abort moved to 20, 100 and 200 cycles after the descriptor's last
  beat (order 4, checks of 403 cycles) were run outside the registry
  and passed, with the status write as the job's only traffic after
  its descriptor.
* After an error or an abort, C may hold some merged windows of the job
  (section 7). Those are rows the job reaches, so the address rule is
  the same as for a job that ends DONE.
* No write is allowed from a job's status write to the next descriptor
  read, and none before the first one. A second status write is such a
  write.
* A reset ends the job and clears every outstanding transaction, because
  the memory model's isolator completes them (section 2.2).
* A merge whose read has an error response is dropped without a write
  (dsk_wb notes, section 6), and after an error or an abort a merge that
  has read its row can end without a write when the block stops. Its
  line therefore stays open only up to the status write. The merge rule
  takes a job's causes from the port: an R or B response other than
  OKAY, an ABORT write answered during the job, or a nonzero of the job
  with an index out of range, which the checker finds by scanning the
  index arrays.
* Reads after an error or an abort are held to the same footprint.
  Section 7 lets issue go on for up to 2,000 cycles, which the stop
  measurement of section 5.4 checks, and the status write then ends the
  job for reads as for writes.

A violation fails the case with ``TB FAIL rule NAME, case CASE:``
followed by the address, the expected and the actual, and the
simulation stops. At the end of a run that passes, the checker prints
``RULES jobs J c_beats N c_read_lines L status_writes S reads R rows W
keys K b_read_lines B array_read_lines A``, with the C beats and C lines
read that passed, the read bursts, the rows and B keys found to be
reached, and the B and array lines read that passed. The rules say
nothing about values, so the window order of the merges of one row is
still checked by value in the traced cases only (section 3, merge
order).

``make tb-rules-selftest``, which ``make test`` runs, drives planted
traffic into the checker alone, in 32 scenarios. In each one a given
rule must fire, or, for legal traffic (a response in the cycle of the
next write to its line, a merge read after a dropped merge, writes open
across a reset, reads of every part of a job's footprint, a read after
an abort past the descriptor checks, merge reads left unwritten after
an abort, a write error or an index out of range), none may. The read
rule is shown to fire on a B row of an unreached key, a padding line of
a B row, index and value lines past the last nonzero, a C row that no
nonzero reaches, a read after the status write, a data read of a job
with K = 513, a descriptor read past its entry, a burst of 65 beats and
a read after an abort in the descriptor checks, and the merge rule on a
merge read without a write in a job with no cause.

The memory model answers a write 1 to 4 cycles after its last beat,
plus its backpressure, unless the script sets a write response profile
with ``wr_cfg`` (section 3.1) or a ``wr_delay`` range. Every generated
case whose seed modulo 8 is below 3 sets one of the three profiles in
the table, in the order of their names, except the throughput tensors
and heavy_row_window_k128, whose figures are measured with short
responses. ``gen_cases.py --list --profiles`` prints each case's
profile. The table gives the profiles.

.. list-table::
   :header-rows: 1

   * - Profile
     - wr_cfg
     - Responses
   * - wr_fixed_300
     - 300 300 0 0 0
     - every response 300 cycles after the last beat, in order
   * - wr_held_12
     - 1 4 12 1500 1
     - held until 12 wait or the oldest has waited 1,500 cycles, then
       released together, IDs out of order
   * - wr_random_20_700
     - 20 700 0 0 1
     - 20 to 700 cycles after the last beat, uniform, IDs out of order

The profiles reach 128 of the 321 generated cases, 38 of the 80 product
CI cases and 22 of the 41 two-cluster CI cases, so the order and
response rules meet write responses held for hundreds of cycles while
later merges wait behind them. The block gives every merge write the
same ID and its status write another (dsk_axi notes, section 4), and
issues the status write only after every merge response, so reordering
across IDs had nothing to reorder: ``MEMSTAT wr_resp_passed`` was 0 in
every run. ``MEMSTAT wr_profile``, ``wr_held_releases`` and
``wr_resp_max_wait`` show the profile that a run used, how often held
responses were released and the longest wait of a response.

The profiles lengthen the CI cases that carry them from 110 to 197
seconds of simulation on the product build (38 cases) and from 25 to 33
seconds on the two-cluster build (22 cases), as measured by Verilator's
wall time of each run of both forms of the same case on one machine.
The 65 generated error, abort, reset and buffer-release cases were also
run on the product build with wr_fixed_300 and with wr_held_12 in place
of their own profile, outside the registry, and all 130 runs passed.
On the product coverage build, the 38 profiled product CI cases reach
the same 43 of the 73 cover points of the testbench with and without
their profiles, and so do the five profiled cases of TOP_COVER_CASES
(``make coverage`` itself was not run with the profiles).

3.3 Deliberate faults of the port rules
---------------------------------------

Each rule was shown to stop a case on a planted bug. The faults are
deliberate test bugs, listed in ``dv/tb/faults.tsv``. Each is a one-line
change, which ``dv/tb/fault.py`` applies to a copy of the tree in
``BUILD/tb-fault/ID``, never to the product, and the copy then runs one
top-level case. The faults of the first three rules change the RTL. The
faults of the read and merge rules change what the block receives at its
read port in ``tb_top``, so that the block itself reads or drops lines
as a faulty one would, while the memory model and the checker see the
port unchanged. The fault of the deadline check of section 3.4 forces
the issue counts that dsk_part receives at its port to zero, so that
the unit itself computes its deadlines from queue counters that never
drain. ``make tb-fault-ID`` passes when the case stops and its first
failure is the fault's rule. ``make tb-faults`` runs all seven, and CI
runs neither. The table gives the faults.

.. list-table::
   :header-rows: 1

   * - Fault
     - Rule
     - Change
     - Case
   * - wb_bucket_entry
     - order
     - dsk_wb_order folds the entry number into the order bucket of a
       row, so two partials of one row in different entries do not wait
       for each other
     - move_fp32_k511_ccap_lowbal_seed1
   * - wb_done_early
     - response
     - dsk_wb signals the end of the job's merges without waiting for
       their write responses
     - fp16_order4_c01_k128_cin
   * - wb_strobe_word
     - address
     - dsk_wb_buf strobes one word more than k - 16 x (c_lines - 1) on
       the last beat of a row
     - e5m2_order5_c4_k17_cin
   * - desc_b_base_line
     - read
     - bit 6 of B_BASE is inverted in the descriptor beat that the block
       receives, so every B row is fetched one line off
     - fp32_order3_c1_k20_guard
   * - desc_c_base_line
     - read
     - bit 6 of C_BASE is inverted in the same way, so every merge reads
       its C row one line off
     - fp32_order3_c1_k20_guard
   * - merge_read_dropped
     - merge
     - every beat of a C read reaches the block as SLVERR, so the block
       drops the merge and stops, while the port shows OKAY
     - fp16_order4_c01_k128_cin
   * - part_issue_count_lost
     - deadline
     - ``i_issue_count`` of dsk_part is forced to zero from ``tb_top``, so
       Q1_c and Q2_c only grow and TD overstates the clusters' backlog
     - rows_light_k128, two-cluster build

The table gives the last run of each, with the first failure that the
simulation printed. The simulation stops there, so the model checker
does not run.

.. list-table::
   :header-rows: 1

   * - Make target
     - Result
   * - ``make tb-fault-wb_bucket_entry``
     - caught, cycle 13,834 (profile wr_held_12): read of line 0x1239c0
       while the write burst to it issued at cycle 12,721 has no response
   * - ``make tb-fault-wb_done_early``
     - caught, cycle 2,941: status write at 0x10000 issued with 1 C
       write burst of the job without a response
   * - ``make tb-fault-wb_strobe_word``
     - caught, at the first C write of the job: beat at 0x110e40 (row
       488, line 1, k = 17) with strobes 0xff against 0xf
   * - ``make tb-fault-desc_b_base_line``
     - caught, cycle 2,063: read burst at 0x100dc0 of 2 beats, whose
       line 0x100e00 is line 2 of B row 4 (B_BASE 0x100980, stride 256,
       b_lines 2)
   * - ``make tb-fault-desc_c_base_line``
     - caught, cycle 2,215: read burst at 0x105440, line 2 of C row 72
       (C_BASE 0x101dc0, stride 192, c_lines 2)
   * - ``make tb-fault-merge_read_dropped``
     - caught, cycle 2,794: status write with 80 C lines read for a
       merge and not written, the first 0x103c00 read at cycle 2,635
   * - ``make tb-fault-part_issue_count_lost``
     - caught, window 3 of the job: taken at cycle 2,965 (lanes 3,551),
       TD 984 + RES 128 gives 4,663, and cluster 1 needs it at cycle
       4,129, 534 cycles early

``make tb-faults`` ran the first six in turn and passed, before the
deadline fault was added. That fault was run on its own with its make
target. No other check of the testbench had failed before the rule in
any of the seven runs.

Before the write response profiles, the order fault was also run in its
copy on level8_fp32_k64_w12, resident_moved_row, win_ctrl_levels,
resident_evict_return_k512, slverr_wr_merge_phase_last and
rows_light_k128, and passed every check there, because no two merges of
one row met in time. With their profiles (wr_held_12 and
wr_random_20_700), rows_light_k128 and resident_moved_row still pass
every check with the fault in place. A first form of the order rule, which held a read
back only behind an outstanding write of its line, let the fault pass
move_fp32_k511_ccap_lowbal_seed1 in the simulation. The model checker
then failed the case on 512 C elements and on the merge order of a
traced row, because the second merge had read the row before the first
one wrote it.

3.4 Partition deadline
----------------------

The deadline TD of a window (partitioner notes, section 9.1) is a lower
bound, less RES, of the cycles from the lanes' take of the window to the
cycle in which the first cluster needs it. The architecture's stop rule
and design reviews DR-23 and DR-25 rest on it, because a window refined up to
its deadline is then never handed over after a cluster needs it. The
checker ``tb_deadline_check``, bound to the ports of dsk_part, tests the
bound against the clusters' real progress in every case of both builds.
``tb_need_record``, bound to the ports of dsk_pe, supplies that progress
through ``tb_need_pkg``. The table lists the signals used.

.. list-table::
   :header-rows: 1

   * - Signal
     - Unit
     - Used for
   * - ``i_win_valid``, ``o_win_ready``, ``i_win``
     - dsk_part
     - take of window N, with its window number, W (nnz) and R (nrows)
   * - ``o_out_valid``, ``i_out_ready``, ``o_out.win``, ``o_stat``
     - dsk_part
     - hand-over of window N, with TD (``deadline``) and the stop code
   * - ``i_job_start``, ``i_flush``, ``i_stop``, ``i_rst_n``
     - dsk_part
     - end of a job, and jobs that are stopped, flushed or reset
   * - ``i_op_valid``, ``o_op_ready``, ``i_op`` per cluster
     - dsk_pe
     - window number of every WEND taken, and the last cycle in which a
       MAC operation of a window with valid products is taken
   * - ``o_wend_valid`` per cluster
     - dsk_pe
     - cycle in which the cluster's WEND of a window reaches the issue
       stage

A WEND pulses ``o_wend_valid`` when it reaches the issue stage, which is
after every operation taken before it has left the issue stage (dsk_pe
notes, sections 5.1 and 7). Every cluster receives WEND(w) as the last
operation of window w, also when it holds no row of w (Doeskin-SpTC
microarchitecture, section 6). The pulse of WEND(N - 1) on cluster c is
therefore the cycle from which c has finished every operation of the
windows before N and has none of them queued, that is the cycle from
which it needs window N, whether or not the operations of N are already
in its queue. WENDs keep their order within a cluster, parked or not, so
each pulse is matched to the oldest WEND taken and not yet pulsed.
``o_cl_state`` was not used, because it is registered twice and shows
an empty queue only where window N has not yet arrived.

For every window N with TD > 0 the checker forms the figures below, in
one cycle count shared by both bound modules.

.. list-table::
   :header-rows: 1

   * - Figure
     - Definition
   * - take(N)
     - the later of the cycle in which dsk_part took N on its window
       input and the cycle in which window N - 1 was taken on ``o_out``
       (partitioner notes, section 1). The lanes take the window, sample
       the deadline's counters and start E in the cycle after, so the
       bound is checked one cycle earlier than the rule states it
   * - RES(N)
     - 2 x ceil(R / N_CLUSTERS) + ceil(max(W, R) / N_CLUSTERS) + 16, from
       the window taken
   * - first(N)
     - the first pulse of WEND(N - 1) over the clusters, the cycle in
       which the first cluster ran dry of the windows before N
   * - need(N)
     - first(N), or the last pulse of WEND(N - 2) over the clusters where
       that is later and window N - 2 still had product operations to
       hand to dsk_pe at take(N)
   * - slack(N)
     - need(N) - take(N) - TD(N) - RES(N)

The check passes when slack(N) >= 0, that is when take(N) + TD(N) +
RES(N) is no later than need(N). This is the rule of the partitioner
notes, section 9.1, and of design review DR-23: the window is needed
when the first cluster runs out of queued work, but not before the last
cluster has finished the oldest compute-side window. The second term of
need(N) is the admission rule of dsk_sched, which takes a third window
only once every cluster has taken WEND of the oldest one (dsk_sched
notes, section 3), and on which the term F and the read-port floor O of
the deadline rest. It applies when two windows were on the compute side
at take(N), and the checker counts a window as such when a product
operation of N - 2 was taken up to two cycles before take(N), because
the notes do not say whether the counters sampled in that cycle see it.
A violation stops the case with a line of the form below, naming the
job, the window, the cycles and the figures::

  TB FAIL rule deadline, job 0 window 3 taken at cycle 2965 (lanes 3551): TD 984 + RES 128 gives 4663, but cluster 1 needs it at cycle 4129, 534 cycles early

Every decided window prints a ``DEADLINE WINDOW`` line, and the end of
the run prints the windows taken, checked and in violation
(``DEADLINE CHECK``), the slack minimum, median and maximum
(``DEADLINE SLACK``), the excluded windows by reason
(``DEADLINE EXCLUDED``), the stop codes of the checked windows with the
number whose need was set by the admission term (``DEADLINE STOPS``),
and the windows in which first(N) came before the bound, which only the
admission term kept from failing (``DEADLINE DRY``). A window of a job
that ends normally and is still undecided at the next job start fails
the case. A window still undecided when the simulation ends is counted
as open and does not fail it. The table gives the windows that the check
leaves out and why.

.. list-table::
   :header-rows: 1

   * - Exclusion
     - Reason
   * - first window of a job
     - no window is ahead of it, so no WEND marks the cycle from which a
       cluster needs it, and the counters cleared by i_job_start give
       TD = 0
   * - TD = 0
     - the formula's maximum is then anywhere from 0 to RES, so the
       reported figure bounds nothing
   * - stop code 6 (flush or i_stop)
     - the window is dropped by i_flush or ends under i_stop, while the
       clusters start nothing, and the partitioner notes state no bound
       for it
   * - window of a job stopped, flushed or reset before its need was
       seen
     - issue stops and the queues are emptied, so the clusters never
       need the window in the sense of the deadline. Windows of such a
       job decided before the stop are checked

The check tests the TD that ``o_stat`` reports, so it covers every term
of section 9.1 at once (the compute bound, F, O and the floor) and says
nothing of which term set it. The following are not checked here.

* TD is not recomputed from the queue counters, and a TD earlier than
  the rule gives passes. How much refinement time a deadline gives away
  is measured by ``make uc3-idle`` (section 6.5), and ``make test-part``
  compares every deadline of its windows with the reference of its own
  testbench.
* The stop rule itself is not checked: the check does not compare the
  cycle of the hand-over on ``o_out`` with the bound, nor the refinement
  of the last window of a job past its deadline (section 9.3 of the
  partitioner notes).
* A window in which the first cluster runs dry before the bound while
  the admission term holds the window back passes, as the rule allows,
  and is only counted in ``DEADLINE DRY``.
* The read-port bound of the architecture beyond O, and C-merge reads,
  are not in TD (section 9.1 of the partitioner notes), so the check
  cannot show that the deadline holds them.
* The take is one cycle early (above), and the two-window test of the
  admission term has a margin of two cycles, so a deadline up to about
  three cycles late can pass in the windows where that term applies.

The table gives the runs of the check on this RTL. Every case of every row passed its make target, except
perf_zipf_full_200k and perf_zipf_flat_200k, which fail only on the
MAC-busy target of use case 2, and no other check failed. The slack figures pool the checked windows of every case of the
row.

.. list-table::
   :header-rows: 1

   * - Cases
     - Windows taken
     - Checked
     - Violations
     - Slack min / median / max (cycles)
     - Excluded (first, TD = 0, stopped job)
     - First cluster dry before the bound
   * - 41 two-cluster CI cases (``--list --ci --small``, ``make top-small-NAME``)
     - 259
     - 195
     - 0
     - 33 / 471 / 5,825
     - 47, 16, 1
     - 1 window (onerow_window_nnz_bf16_k20, 559 cycles)
   * - 14 further two-cluster CI cases (``TOP_RANDOM_CI`` and ``TOP_SMALL_COVER_CASES``)
     - 172
     - 84
     - 0
     - 35 / 225 / 4,554
     - 33, 53, 2
     - 4 windows (rand_fp32_o2_k298_3jobs_regs_brisk_lantern, up to 5,524 cycles)
   * - 80 product CI cases (``--list --ci``, ``make top-NAME``)
     - 214
     - 82
     - 0
     - 35 / 686 / 13,529
     - 108, 20, 4
     - 4 windows (move_fp32_k511_ccap_lowbal_seed1, up to 1,998 cycles)
   * - 16 further product CI cases (``TOP_COVER_CASES``)
     - 89
     - 2
     - 0
     - 125 and 640 (two windows)
     - 86, 0, 1
     - none
   * - heavy_row_window_k128 (``make uc3-idle``)
     - 8
     - 7
     - 0
     - 31 / 44 / 1,588
     - 1, 0, 0
     - 4 windows, up to 1,655 cycles
   * - perf_zipf_full_200k (``make perf``, commit 99cf13e)
     - 269
     - 268
     - 0
     - 188 / 925 / 1,739
     - 1, 0, 0
     - none
   * - perf_zipf_flat_200k (``make perf``, commit 99cf13e)
     - 413
     - 412
     - 0
     - 122 / 1,252 / 2,466
     - 1, 0, 0
     - none
   * - perf_zipf_reuse_200k (``make perf``, commit 99cf13e)
     - 98
     - 97
     - 0
     - 27 / 32 / 1,545
     - 1, 0, 0
     - none

No checked window stopped with code 6, and no window was left open. The
checked windows stopped on the budget (15), on no gain (170) and on the
deadline (185). The admission term set need(N) in 29 windows. The
throughput tensors of 200,000 nonzeros (last three rows) were run with
the check on commit 99cf13e, which has the victim queue of dsk_sched.
Their checked windows stopped on the deadline (268, 411 and 96) and on
no gain (0, 1 and 1), and the admission term set need(N) in 145, 367 and
0 of them. heavy_row_window_k128 gave the figures of its row again on
that commit.

In every window counted as dry the admission term applied. In
heavy_row_window_k128 the first cluster finished window N - 1 before the
bound in windows 2, 3, 4 and 6, by 1,655, 83, 1,145 and 1,144 cycles.
Cluster 2 finished window 1 at cycle 10,745, while the bound of window 2
was cycle 12,400 and the cluster of the heavy row took WEND(0) at cycle
12,431, before which dsk_sched cannot take window 2. The four windows
pass by 31 to 44 cycles on the admission term. The light clusters' wait is the IDLE_TAIL of section
6.5, and no earlier deadline would have shortened it. The dry windows of
rand_fp32_o2_k298_3jobs_regs_brisk_lantern (windows 2 to 5) and of
move_fp32_k511_ccap_lowbal_seed1 (windows 2 to 5) are of the same kind,
with need(N) set by the last cluster's WEND(N - 2).

4 Decisions
===========

The specification leaves the points below open or states them in a way
that a correct design cannot meet. The model and checker take the
following decisions.

1. The 2^-150 relaxation of the error bound applies where the exact value
   lies below the smallest FP32 normal, not only below the smallest
   subnormal. A single product of 1.25 x 2^-149 rounds to 2^-149 with an
   error of 2^-151, far above gamma_n times its magnitude, so the literal
   rule fails a correctly rounded result. The checker run on
   correctly rounded dumps of bf16_order3_c0_k16_underflow needs the
   relaxation for 861 elements, 733 of them above the smallest subnormal.
2. n in gamma_n is the product count plus two: C_in is one term and the
   requirement adds one to the term count.
3. When the hardware's row placement is scored without key homes, each
   key takes its majority cluster.
4. The seed order, region cap (W / N_CLUSTERS) and the order of
   refinement moves are as described in section 2.5. Only the resulting
   objective is compared with the hardware, never the assignment.
5. Hash-set fullness is left out of the window model. When CLOSE_HASH is
   not 0 the window counters are not compared and the B-read ratio uses
   the WIN_KEYS counter.
6. A window that reaches WINDOW_NNZ on the final nonzero may count as
   CLOSE_NNZ or not, and a nonzero that would overflow both capacities
   may count as CLOSE_BCAP or CLOSE_CCAP.
7. LANE_BUSY counts lane-cycles on features below k only, so an FP32
   nonzero counts k.
8. STATUS.BUSY reads 0 once the block has halted after an error or
   abort.
9. In abort_traffic and abort_traffic_full the script allows 2,000 +
   64 x 64 + 2 x LAT_MAX + 100 cycles to the last AR or AW handshake,
   because the status write follows the drain of every outstanding
   burst. The phase cases of section 5.4 measure the 2,000-cycle stop
   itself, with the ring left out (decision 15).
10. A reset during a job leaves that job's STATUS word either unwritten
    or DONE, and its reached C rows free.
11. After a failed status write, C must be complete and exact, and the
    STATUS word keeps its initial value.
12. Register bits above the documented fields are not checked, nor are
    ERR_CAUSE bits 17:16 for causes other than RDERR and WRERR.
13. MERGES lies between the distinct rows of the job and the sum over
    windows of their distinct rows. A row merges once per partial, a
    partial starts in a window that holds the row, and one cluster owns
    a row per window, so no window starts two partials of one row.
14. The phases of a job are reached from the port as follows. Fill is
    the first R beat of the mode-0 index array. Partition is 8 cycles
    after the R beat of the value line holding the first nonzero of
    window 1, which closes window 0, except for the reset, which waits
    for the AR request of the first value burst that starts within
    eight lines after the value line 512 nonzeros past the first of
    window 1. The value stream holds four bursts of 128 values, so that
    request needs the join past the first nonzero of window 1, while
    the beat of that nonzero itself can arrive before window 0 closes.
    Compute is 16 cycles after the first R beat of B. Merges in flight
    is the first AW request in C.
    The last merge is the AW request that brings the C write beats to
    c_lines x (rows - 1), in a job where every row merges exactly once.
    An out-of-range index cannot be placed in time: the script waits for
    the phase and then requires that the line holding the bad index has
    not yet arrived (``expect_armed``).
15. Issue stop is measured at the AXI port, from the trigger to the last
    AR or AW request outside the descriptor ring, so the status write
    is left out. The trigger is the R or B response that carries the
    error, the R beat of the line with the bad index or of the
    descriptor's last line, or the cycle in which the testbench takes
    the response of the ABORT write, at most a few cycles after the
    block raises BVALID. The interface gives one observable for
    operation issue, LANE_BUSY, and it is read 2,100 cycles after the
    trigger and again after the halt, and must not change. The 100
    cycles cover an operation issued at the 2,000-cycle limit that is
    still computing (32 cycles at k = 512 plus the adder pipeline).
16. In abort_status_write_* the response of the status write is held for
    300 cycles and ABORT is written after the status write's AW request,
    so the abort acts between AWVALID and the RING_TAIL advance, which is
    the status-write row of the interface specification's abort table.
    The 16-cycle window before AWVALID, where either outcome is allowed,
    is not exercised.
17. Which rows the partitioner moves is fixed by the window, the
    registers, the room and the number of seed levels and refinement
    passes it runs (partitioner notes, section 1). The model places every
    window with the reference of the unit's passes and decides from the
    stop rules of section 9 of the partitioner notes whether those counts
    are known. The first window of a job sees an empty compute side, so
    its deadline is 0 and every cluster waits, and it stops after the
    first seed level and the first refinement round, or earlier on
    PART_BUDGET or no gain, whether or not it is also the last. Any other
    window, the last of a job included, can stop after any seed level of
    its full seed and at any pass boundary from the end of its first
    round to the end it reaches by itself, and it is known only when all
    of these stop points give the same placement. A margin of the
    partition cycles against the deadline TD is not used, because the
    deadline, the hand-over and the waiting clusters that end a last
    window follow the compute work ahead, which the model does not time. A window is exactly predicted when its
    counts are known, every earlier window is exactly predicted and no row
    has been evicted before it (victims are the scheduler's choice). In
    the first window that is not exactly predicted, a row with an
    affinity that is off it at every stop point counts as a settled move.
    In the cases of section 5.6 the checker requires C_MOVE of at least 1
    when the moves of exactly predicted windows and the settled moves are
    not zero, C_MOVE equal to the model's moves when every window is
    exactly predicted, and C_MOVE at most the number of rows of each
    window that an earlier window held, summed over windows. Otherwise
    C_MOVE is reported beside the model's count. Before the lane-parallel
    partitioner, windows were judged by a cycle estimate of the
    sequential placer with a margin of 5/4 against TD, under which every
    window of move_fp32_k511_ccap_lowbal_seed1 and
    move_fp32_k511_ccap_bounce_seed1 in the two-cluster build was exactly
    predicted. Under the present rule their middle windows can stop at
    placements that differ, so both cases are now checked against the
    bounds only. This is a weaker check, taken because the model cannot
    show which passes the hardware ran there.

5 Case matrix
=============

5.1 Use case 1
--------------

The matrix covers every contraction set of one to three modes for orders
2 to 6 (90 sets). Formats, k and C_in rotate over the sets, so every
format, every k of 1, 2, 15, 16, 17, 20, 128 and 512 and both kinds of
C_in occur many times, and every seventh set is in the CI subset, which
then holds every format and every k. Extents are drawn from 2 to a
limit that shrinks with the order (40, 24, 12, 9 and 7). The table lists
the matrix.

==========================  =====  ==========  ======  ===  ======  ===  ===
Case                        Order  Contracted  Format  k    C_in    NNZ  CI
==========================  =====  ==========  ======  ===  ======  ===  ===
fp32_order2_c0_k1_cin       2      0           FP32    1    random  240  yes
bf16_order2_c1_k2_zero      2      1           BF16    2    zero    240
fp16_order2_c01_k15_cin     2      0,1         FP16    15   random  240
e4m3_order3_c0_k16_zero     3      0           E4M3    16   zero    240
e5m2_order3_c1_k17_cin      3      1           E5M2    17   random  240
int8_order3_c2_k20_zero     3      2           INT8    20   zero    240
fp32_order3_c01_k128_cin    3      0,1         FP32    128  random  240
bf16_order3_c02_k512_zero   3      0,2         BF16    512  zero    125  yes
fp16_order3_c12_k1_cin      3      1,2         FP16    1    random  240
e4m3_order3_c012_k2_zero    3      0,1,2       E4M3    2    zero    240
e5m2_order4_c0_k15_cin      4      0           E5M2    15   random  240
int8_order4_c1_k16_zero     4      1           INT8    16   zero    240
fp32_order4_c2_k17_cin      4      2           FP32    17   random  240
bf16_order4_c3_k20_zero     4      3           BF16    20   zero    240
fp16_order4_c01_k128_cin    4      0,1         FP16    128  random  240  yes
e4m3_order4_c02_k512_zero   4      0,2         E4M3    512  zero    125
e5m2_order4_c03_k1_cin      4      0,3         E5M2    1    random  240
int8_order4_c12_k2_zero     4      1,2         INT8    2    zero    240
fp32_order4_c13_k15_cin     4      1,3         FP32    15   random  240
bf16_order4_c23_k16_zero    4      2,3         BF16    16   zero    240
fp16_order4_c012_k17_cin    4      0,1,2       FP16    17   random  240
e4m3_order4_c013_k20_zero   4      0,1,3       E4M3    20   zero    240  yes
e5m2_order4_c023_k128_cin   4      0,2,3       E5M2    128  random  240
int8_order4_c123_k512_zero  4      1,2,3       INT8    512  zero    125
fp32_order5_c0_k1_cin       5      0           FP32    1    random  240
bf16_order5_c1_k2_zero      5      1           BF16    2    zero    240
fp16_order5_c2_k15_cin      5      2           FP16    15   random  240
e4m3_order5_c3_k16_zero     5      3           E4M3    16   zero    240
e5m2_order5_c4_k17_cin      5      4           E5M2    17   random  240  yes
int8_order5_c01_k20_zero    5      0,1         INT8    20   zero    240
fp32_order5_c02_k128_cin    5      0,2         FP32    128  random  240
bf16_order5_c03_k512_zero   5      0,3         BF16    512  zero    125
fp16_order5_c04_k1_cin      5      0,4         FP16    1    random  240
e4m3_order5_c12_k2_zero     5      1,2         E4M3    2    zero    240
e5m2_order5_c13_k15_cin     5      1,3         E5M2    15   random  240
int8_order5_c14_k16_zero    5      1,4         INT8    16   zero    240  yes
fp32_order5_c23_k17_cin     5      2,3         FP32    17   random  240
bf16_order5_c24_k20_zero    5      2,4         BF16    20   zero    240
fp16_order5_c34_k128_cin    5      3,4         FP16    128  random  240
e4m3_order5_c012_k512_zero  5      0,1,2       E4M3    512  zero    125
e5m2_order5_c013_k1_cin     5      0,1,3       E5M2    1    random  240
int8_order5_c014_k2_zero    5      0,1,4       INT8    2    zero    240
fp32_order5_c023_k15_cin    5      0,2,3       FP32    15   random  240  yes
bf16_order5_c024_k16_zero   5      0,2,4       BF16    16   zero    240
fp16_order5_c034_k17_cin    5      0,3,4       FP16    17   random  240
e4m3_order5_c123_k20_zero   5      1,2,3       E4M3    20   zero    240
e5m2_order5_c124_k128_cin   5      1,2,4       E5M2    128  random  240
int8_order5_c134_k512_zero  5      1,3,4       INT8    512  zero    125
fp32_order5_c234_k1_cin     5      2,3,4       FP32    1    random  240
bf16_order6_c0_k2_zero      6      0           BF16    2    zero    240  yes
fp16_order6_c1_k15_cin      6      1           FP16    15   random  240
e4m3_order6_c2_k16_zero     6      2           E4M3    16   zero    240
e5m2_order6_c3_k17_cin      6      3           E5M2    17   random  240
int8_order6_c4_k20_zero     6      4           INT8    20   zero    240
fp32_order6_c5_k128_cin     6      5           FP32    128  random  240
bf16_order6_c01_k512_zero   6      0,1         BF16    512  zero    125
fp16_order6_c02_k1_cin      6      0,2         FP16    1    random  240  yes
e4m3_order6_c03_k2_zero     6      0,3         E4M3    2    zero    240
e5m2_order6_c04_k15_cin     6      0,4         E5M2    15   random  240
int8_order6_c05_k16_zero    6      0,5         INT8    16   zero    240
fp32_order6_c12_k17_cin     6      1,2         FP32    17   random  240
bf16_order6_c13_k20_zero    6      1,3         BF16    20   zero    240
fp16_order6_c14_k128_cin    6      1,4         FP16    128  random  240
e4m3_order6_c15_k512_zero   6      1,5         E4M3    512  zero    125  yes
e5m2_order6_c23_k1_cin      6      2,3         E5M2    1    random  240
int8_order6_c24_k2_zero     6      2,4         INT8    2    zero    240
fp32_order6_c25_k15_cin     6      2,5         FP32    15   random  240
bf16_order6_c34_k16_zero    6      3,4         BF16    16   zero    240
fp16_order6_c35_k17_cin     6      3,5         FP16    17   random  240
e4m3_order6_c45_k20_zero    6      4,5         E4M3    20   zero    240
e5m2_order6_c012_k128_cin   6      0,1,2       E5M2    128  random  240  yes
int8_order6_c013_k512_zero  6      0,1,3       INT8    512  zero    125
fp32_order6_c014_k1_cin     6      0,1,4       FP32    1    random  240
bf16_order6_c015_k2_zero    6      0,1,5       BF16    2    zero    240
fp16_order6_c023_k15_cin    6      0,2,3       FP16    15   random  240
e4m3_order6_c024_k16_zero   6      0,2,4       E4M3    16   zero    240
e5m2_order6_c025_k17_cin    6      0,2,5       E5M2    17   random  240
int8_order6_c034_k20_zero   6      0,3,4       INT8    20   zero    240  yes
fp32_order6_c035_k128_cin   6      0,3,5       FP32    128  random  240
bf16_order6_c045_k512_zero  6      0,4,5       BF16    512  zero    125
fp16_order6_c123_k1_cin     6      1,2,3       FP16    1    random  240
e4m3_order6_c124_k2_zero    6      1,2,4       E4M3    2    zero    240
e5m2_order6_c125_k15_cin    6      1,2,5       E5M2    15   random  240
int8_order6_c134_k16_zero   6      1,3,4       INT8    16   zero    240
fp32_order6_c135_k17_cin    6      1,3,5       FP32    17   random  240  yes
bf16_order6_c145_k20_zero   6      1,4,5       BF16    20   zero    240
fp16_order6_c234_k128_cin   6      2,3,4       FP16    128  random  240
e4m3_order6_c235_k512_zero  6      2,3,5       E4M3    512  zero    125
e5m2_order6_c245_k1_cin     6      2,4,5       E5M2    1    random  240
int8_order6_c345_k2_zero    6      3,4,5       INT8    2    zero    240
==========================  =====  ==========  ======  ===  ======  ===  ===

A sweep of every format against every k (48 cases named
``FMT_order3_c0_kK_sweep``, outside CI) complements the matrix.

5.2 Corner cases
----------------

The table lists the directed cases. Each runs with a random memory
setting (latency 1 to 160 cycles, backpressure 0 to 25 percent, read
reordering on or off) unless stated.

.. list-table::
   :header-rows: 1

   * - Case
     - CI
     - Content
   * - fp32_order3_c1_k16_dup, int8_order4_c13_k20_dup
     - first
     - 160 nonzeros drawn from 40 coordinates, so duplicates add
   * - int8_order4_c13_k17_bigext, fp32_order5_c024_k16_bigext
     - first
     - P_c and P_f above 2^32, indices at the top of every extent
   * - fp16_order3_c0_k16_maxidx
     - no
     - extents 2^32 - 1, 2^32 - 2^16 + 1 and 2^16 - 1, so the output key
       of the top indices, P_f - 1, has bit 47 set
   * - bf16_order3_c0_k20_onekey
     - yes
     - every nonzero on one contraction key
   * - fp32_order4_c12_k128_onerow, int8_order4_c12_k1_onerow
     - first
     - every nonzero in one output row, a row above the balance cap
   * - fp32_order3_c1_k1_guard, fp32_order3_c1_k20_guard, e4m3_order3_c1_k1_guard
     - first two
     - k = 1 and k = 20 with one or two lines of guarded padding
   * - fp32_order3_c2_k512_bcap
     - yes
     - k = 512 FP32, 200 distinct keys: the window closes on B-row
       capacity (128 rows)
   * - fp32_order3_c0_k512_ccap
     - yes
     - k = 512 FP32, 200 distinct rows: the window closes on C-row
       capacity (128 rows)
   * - fp32_order3_c0_k512_altkeys
     - yes
     - four capacity-closed windows with key sets A, B, A, B
   * - fp32_order3_c1_k512_recur
     - yes
     - rows recurring every other window, windows closed on C-row
       capacity (4 x 128 nonzeros)
   * - fp32_order3_c1_k16_recur_full
     - no
     - rows recurring every other full window (5 x 2,048 nonzeros)
   * - fp32_order3_c1_k128_backlog
     - yes
     - two windows at k = 128, the first closing on C-row capacity, with
       memory latency 200 to 300 cycles, 30 percent backpressure and
       reordering, so drains queue while the next window fills
   * - fp32_order3_c0_k16_heavyrows
     - no
     - nine rows of 226 nonzeros in one 2,048-nonzero window (three rows
       of 170 in the two-cluster build), so one heavy row fits under no cap
   * - fp32_order3_c0_k20_naninf, fp16_order3_c0_k16_naninf
     - first
     - NaN, +infinity and -infinity in B
   * - bf16, e5m2, e4m3 and int8 ``_order3_c0_k17_special_odd``
     - bf16, int8
     - infinities (NaN for E4M3, -128 and 127 for INT8) in B with every
       row degree 1, 3 or 5
   * - bf16_order3_c0_k16_underflow, fp32_order3_c0_k16_subnormal
     - first
     - products below and inside the FP32 subnormal range
   * - fp32_order3_c0_k16_cancel
     - yes
     - pairs of products that cancel exactly
   * - ring_zero_nnz
     - yes
     - a zero-nonzero job, then a BF16 job
   * - ring_mixed_shared_keys
     - yes
     - four back-to-back jobs (FP32 k = 128, BF16 k = 20, INT8 k = 17,
       E5M2 k = 1) with their own B sharing keys, ring above 4 GiB
   * - ring_wrap_66
     - no
     - 66 jobs, so RING_HEAD and RING_TAIL wrap

5.3 Errors, abort and reset
---------------------------

Every error case runs a failing job and then a good job from the same
ring after RESUME, and the good job must match the model. The script
checks STATUS, ERR_CAUSE, ERR_ADDR, ERR_NNZ, RING_TAIL and IRQ_STATUS
after the error interrupt.

.. list-table::
   :header-rows: 1

   * - Case
     - CI
     - Content
   * - desc_err_order, _cmask, _extent, _keywidth, _k, _format, _align,
       _stride, _addr, _overlap
     - yes
     - one descriptor check failing, details 1 to 10, C untouched
   * - index_err_mode2, index_err_mode0_max
     - first
     - index equal to its extent at nonzero 77, index 2^32 - 1 at nonzero 3
   * - slverr_rd_desc, _rd_coord, _rd_row, _rd_merge, _wr_merge, _wr_status
     - yes
     - SLVERR on one line of each stream's addresses
   * - decerr_rd_row, decerr_wr_merge
     - no
     - DECERR
   * - abort_traffic, abort_traffic_full
     - first
     - ABORT 300 cycles into a 600-nonzero job (latency 50 to 150), and
       3,000 cycles into a 6,000-nonzero job (latency 200), then
       ``expect_quiet``
   * - reset_traffic
     - yes
     - reset 500 cycles into a job, a read of ID in the first cycle after
       reset, then a good job from a second ring
   * - csr_reset_values
     - yes
     - every register and counter at its reset value, the first read in
       the first cycle after reset, SLVERR on unlisted offsets, writes to
       read-only registers, RING_BASE_LO low bits, W1C, ABORT and RESUME
       with no job, INIT within 4,300 cycles, reset values after a
       second reset

5.4 Errors, abort and reset by phase
------------------------------------

Each cause is raised at each phase of a job where it can occur, with the
memory model at full backpressure (latency 150 to 250 cycles, every
ready and valid of the model withheld in half the cycles, reordered
read data). The failing job is an FP32 job at k = 128 of four windows
that close on C-row capacity (ten for the index and coordinate-stream
cases, because coordinate reads run far ahead of the windows), with
rows and keys that never recur across windows, so every row merges exactly once and from the third
window on rows of the first are evicted while later windows fill and
fetch B rows. Each case checks the four outcomes of the requirements:
the stop of section 4, decision 15 (``expect_stop 2000`` and LANE_BUSY
unchanged from 2,100 cycles after the trigger), every AXI transaction
complete, the cause in STATUS, ERR_CAUSE, ERR_ADDR and ERR_NNZ, and a
good job after RESUME that matches the model. The phases are those of
decision 14. Merge-stream errors are injected over the whole C range
when the phase is reached, so the next merge burst fails. Coordinate and
row reads may be requested long before their data is used, so their
errors sit from the start on one line that belongs to the phase (a
coordinate line of window 0, 1 or 6, the first B row of window 0 or of
the last window), and ``expect_armed`` shows that the error has not
arrived before the phase point.

.. list-table::
   :header-rows: 1

   * - Case
     - CI
     - Phases
   * - abort_phase_PHASE
     - merge
     - fill, partition, compute, merge, last
   * - slverr_rd_coord_phase_PHASE
     - no
     - fill, partition, compute
   * - slverr_rd_row_phase_PHASE, decerr_rd_row_phase_compute
     - no
     - compute, merge
   * - slverr_rd_merge_phase_merge
     - no
     - merge
   * - slverr_wr_merge_phase_PHASE, decerr_wr_merge_phase_last
     - last
     - merge, last
   * - index_err_phase_PHASE
     - compute
     - fill, partition, compute, merge
   * - desc_err_phase_fetch
     - no
     - descriptor checks, stop measured from the descriptor's last beat
   * - reset_phase_PHASE
     - compute
     - fill, partition, compute, merge, last, each followed by reads of
       ID, STATUS, RING_TAIL, CTRL and IRQ_STATUS from the first cycle
       after reset and a good job from a second ring
   * - abort_phase_held, reset_phase_held
     - two-cluster build
     - a job of ten windows, aborted or reset in the first cycle in which
       the testbench sees at dsk_part's ports a closed window waiting
       behind the window that the lanes refine (``wait_part_held``), the
       reset case followed by the reads and the good job of
       reset_phase_PHASE
   * - err_regs_sequence
     - yes
     - an index error, a row-stream SLVERR, a malformed descriptor and an
       abort in four consecutive jobs, each checked in the error
       registers, then a good job after which ERR_CAUSE, ERR_ADDR and
       ERR_NNZ read zero and STATUS keeps cause ABORT
   * - abort_status_write_done, abort_status_write_failed
     - first
     - ABORT during the status write of a job that completes (STATUS word
       DONE, ERR_CAUSE ABORT, IRQ_STATUS DONE and ERROR, ring halted) and
       of a job that failed on a row read (its own cause kept)

Some pairs cannot occur and have no case. Coordinate reads end before
the merges of the last windows, so the coordinate stream has no merge
or last-merge phase. Row reads start at the compute phase, and an error
injected earlier lands there. Merge reads run ahead of merge writes by
up to the merge buffer, so none is left at the last merge. Every
coordinate has been read before the last merge, so an index error cannot
arrive there. Descriptor checks precede all data traffic, so a malformed
descriptor has the fetch phase only, and the status write has only its
own (slverr_wr_status).

5.5 Resident and moved rows
---------------------------

These cases follow the resident-row rules of the microarchitecture
specification, sections 5 to 8. Each is checked on C contents and
counters. The cases marked traced also record every C write and check
the merge order of 24 rows (section 3), because the interface
specification fixes that merges into one C row reach memory in window
order and the written data shows which windows a merge holds.

.. list-table::
   :header-rows: 1

   * - Case
     - CI
     - Content
   * - resident_evict_return_k512 (traced)
     - yes, both builds
     - row sets A, B, C, A, B, C in windows closing at the C-row level.
       Two compute-side windows fill every accumulator slot, so each
       window evicts the set of the window two before, and the next
       window brings that set back. The window that brings a set back
       fills while the window before it evicts the set, which is the
       fill-time lookup of a row that then leaves (design review DR-14)
   * - resident_evict_return_k128 (traced)
     - no
     - the same with three rounds at k = 128
   * - resident_moved_row (traced)
     - yes, both builds
     - every window holds the same rows in groups with their own keys, and
       from window 1 two rows take six of seven nonzeros on the next
       group's keys, so moving them gains far more than PART_MOVE_COST.
       Windows close on B-row capacity with no new row, so no cluster
       needs a slot after the move and the old partial drains only
       because its window leaves the compute side (DR-15). Whether the
       partitioner moves a row is not visible at the port, so C_MOVE is
       reported, not required
   * - resident_own_rows_k1
     - two-cluster build
     - k = 1, every nonzero in its own row over three full windows, so the
       resident-row index holds two windows of distinct rows and every
       later window evicts a whole window (DR-17)

5.6 Moved rows and partition registers
--------------------------------------

These cases make recurring rows change cluster often, so that the move
path of the microarchitecture specification, section 5, runs under
traffic: a carried or resident row is placed on a new cluster, its old
partial drains under the older window number while the new slot opens,
and merges of the row reach memory in window order. Every case traces
the C writes of up to 24 rows (section 3), the rows the model moves
first, and unless stated runs with random memory latency (a minimum of 1 to 59 cycles and a range
of 20 to 239 more), 10 to 50 percent backpressure, and reordered read
data in about three of four cases. The PART registers are written and
read back before the ring starts.

Every window holds one key group per cluster. The first window holds
whole groups of equal load in group order, so the seed grows each group
on its own cluster. In every later window a share of the recurring rows
takes its nonzeros from another group, with 80 or 90 percent of each
row's nonzeros on its group's keys, so moving those rows gains. In the
cases that close on C-row capacity, three quarters of each window's
rows recur in every window and the other quarter alternates between two
sets, which the resident-row directory finds again two windows later.
Each window holds exactly the C-row level, and the next one starts with
a row of the other set. In the cases that close on B-row capacity,
every window uses a fresh pool of exactly the B-row capacity in keys,
with four recurring rows and one alternating row per cluster. In the
evicting family half of each window's rows are new, so the job's rows
exceed the accumulator rows and later windows evict. The mixed family
alternates the two closes: its even windows hold the C-row level on a
fixed set of key groups, and its odd windows hold the recurring rows and
half of the next even window's set on a fresh pool of exactly the B-row
capacity in keys. In the bounce and slowmem families half of the
recurring rows flip between their group and a partner group in every
window, so a row returns to the cluster it left one window before while
its partial there may still wait to drain. The slowmem family adds a
memory with 200 to 400 cycles of read latency, 50 percent backpressure
and reordering, so drains queue behind merges.

The table lists the families. Each runs under the seed names listed
(``_seed1`` to ``_seed3`` appended to the family name), and the case
seed is the CRC-32 of the whole name as everywhere else. LAMBDA_B,
PART_CAP, PART_MOVE_COST and PART_BUDGET are given as written.

.. list-table::
   :header-rows: 1

   * - Family
     - Close
     - Windows
     - Registers
     - Rows moved to another group
     - Seeds
   * - move_fp32_k511_ccap_lowbal
     - C-row level
     - 6
     - 0x0001, 0x0200, 0, 0xFFFF
     - 25%
     - 3
   * - move_fp32_k511_ccap_highbal
     - C-row level
     - 5
     - 0x0010, 0x0200, 0, 0xFFFF
     - 50%
     - 2
   * - move_fp32_k511_ccap_lowcap
     - C-row level
     - 5
     - 0x0001, 0x0110, 0, 0xFFFF
     - 50%
     - 1
   * - move_fp32_k511_bcap_lowbal
     - B-row capacity
     - 5
     - 0x0001, 0x0200, 0, 0xFFFF
     - 50%
     - 2
   * - move_fp32_k511_mixed_lowbal
     - C-row level and B-row capacity in turn
     - 6
     - 0x0001, 0x0200, 0, 0xFFFF
     - 30%
     - 2
   * - move_fp32_k511_ccap_bounce
     - C-row level
     - 6
     - 0x0001, 0x0200, 0, 0xFFFF
     - 50%, flipping between two groups
     - 2
   * - move_fp32_k511_ccap_slowmem
     - C-row level, latency 200 to 400 cycles, 50% backpressure
     - 6
     - 0x0001, 0x0200, 0, 0xFFFF
     - 50%, flipping between two groups
     - 1
   * - move_fp32_k511_ccap_budget0
     - C-row level
     - 5
     - 0x0001, 0x0200, 0, 0
     - 50%
     - 1
   * - move_fp32_k511_ccap_regwrites
     - C-row level
     - 6
     - 0x0010, 0x0200, 0xFFFF, 0xFFFF, then written during the job
     - 50%
     - 2
   * - move_fp32_k511_ccap_yield
     - C-row level
     - 6
     - 0x0001, 0x0200, 0, 0xFFFF, PART_CTRL.YIELD set
     - 50%
     - 1
   * - move_fp32_k497_ccap_evict
     - C-row level, rows evicted
     - 6
     - 0x0001, 0x0200, 0, 0xFFFF
     - 30%
     - 2
   * - move_fp32_k511_ccap_resetregs
     - C-row level
     - 5
     - reset values
     - 50%
     - 2
   * - move_bf16_k383_bcap_lowbal
     - B-row capacity
     - 4
     - 0x0001, 0x0200, 0, 0xFFFF
     - 50%
     - 2
   * - move_fp16_k129_ccap_highbal
     - C-row level
     - 4
     - 0x0010, 0x0200, 0, 0xFFFF
     - 30%
     - 2
   * - move_e4m3_k33_ccap_lowbal
     - C-row level
     - 4
     - 0x0001, 0x0200, 0, 0xFFFF
     - 30%
     - 2
   * - move_e5m2_k511_ccap_lowbal
     - C-row level
     - 4
     - 0x0001, 0x0200, 0, 0xFFFF
     - 30%
     - 2
   * - move_int8_k255_ccap_highbal
     - C-row level
     - 4
     - 0x0010, 0x0200, 0, 0xFFFF
     - 30%
     - 2

The regwrites family starts at a PART_MOVE_COST that no gain exceeds
and writes the PART registers while the job runs (interface
specification, section 6): 2,000 cycles after RING_HEAD the low-balance
set with PART_MOVE_COST 0, then every 4,000 cycles the high-balance set,
the low-cap set, PART_BUDGET 0 and the low-balance set again, each read
back. Which window each write reaches first is not visible at the port,
so C_MOVE is only bounded there, and the model's figure refers to the
registers written before the job. The yield case sets PART_CTRL.YIELD,
which stops a refinement whenever the compute side waits, so its C_MOVE
is also only bounded.

C_MOVE is checked as decision 17 states. Every drain ends one partial,
as a victim (C_EVICT), a move (C_MOVE) or at the end of the job, and a
row has at most one partial left at the end, so these cases also require
MERGES - C_EVICT - C_MOVE to lie between the job's distinct rows minus
C_EVICT and the job's distinct rows. The low cap of
move_fp32_k511_ccap_lowcap keeps most clusters below the load a move
would need, and PART_BUDGET = 0 in move_fp32_k511_ccap_budget0 allows
no refinement (the model then stops after the leftover pass). In the
two-cluster build the model moves 2 rows in the first and none in the
second, and both are exactly predicted in every window, so C_MOVE must
read those counts.

5.7 Two-cluster build
---------------------

``gen_cases.py --small`` builds every case for the build with
N_CLUSTERS = 2 and WINDOW_NNZ = 512 (``make top-small-NAME``). Its CI
subset (``--list --ci --small``, 41 cases) holds the CI sets of the
matrix (every format, orders 2 to 6, every k including 1 and 512),
fp32_order3_c1_k1_guard, both capacity closes, fp32_order3_c1_k512_recur,
the three residency cases above, and move_fp32_k511_ccap_lowbal_seed1,
move_fp32_k511_mixed_lowbal_seed1 and move_fp32_k511_ccap_bounce_seed1,
and the cases of sections 5.9 (eleven) and 5.10 (seven) marked for it.
The matrix jobs fit one window in both builds. The window, residency and phase cases take their sizes
from the configuration, so they close windows the same way in both.

The CI subset of the product build holds 80 of the 320 cases, with
85,697 nonzeros in total and at most 18,372 in one case
(level8_fp32_k64_w12). Its moved-row cases are
move_fp32_k511_ccap_lowbal_seed1, move_fp32_k511_bcap_lowbal_seed2 and
move_fp32_k511_ccap_budget0_seed1, which take 23, 30 and 12 seconds of
make target each when run alone. The moved-row cases of the two-cluster
CI subset take 8, 9 and 8 seconds.

5.8 dsk_part unit testbench
---------------------------

The dsk_part testbench (``dv/unit/part``) plays window scripts that
``part_windows.py`` writes, and the same script then checks the results
against a reference of the unit's passes (``dv/model/dsk_model/part_ref.py``),
which the top-level model also uses for its placements. A script is
a list of jobs (k, c_lines, c_rows_cap, c_rows_level), PART register
settings, resident-row directory contents, a compute mode and windows.
Each window gives its nonzeros as (row id, key id) in arrival order, the
output key, carry flag and previous-window row of every row, the last-
window flag, whether it fills as soon as the window before it was taken
or only after that window's lists were read, and an optional event.

The testbench writes every record of a window through the record tap
into the window's buffer, with one cycle in eight idle, and offers the
window in the cycle after its last record, as dsk_window does. With the
overlapped fill a window fills while the one before is partitioned. The
directory model answers every lookup from the script's contents. The
compute model adds each window's loads to per-cluster queues when its
result is taken and issues one operation per cycle (mode 0) or one per
c_lines cycles (mode 1) on ``i_issue_count``, and ``i_compute_waiting``
is high while every queue is empty and a window is in progress. All
N_CLUSTERS list ports are read at once, with random gaps. The tap and
the handshakes draw from seeds of their own, so a script plays the same
stimulus whatever the unit's cycle counts.

For every window the testbench checks that every row is on exactly one
row list, that the kept rows (placed on their affinity) head each list
in row order, the list lengths and kept counts against ``o_out``, the
leaving lists against the rows placed away from their affinity, that
``o_out`` holds until taken, and the window's number and buffer. It
writes each row's cluster and the ``o_stat`` fields to a results file.
The checker then runs the reference with the seed levels and refinement
passes that ``o_stat`` reports and requires:

* every row on the reference's cluster, and row_moves, key_moves,
  seed_levels, refine_passes and edges equal to the reference;
* no seed level after the seed has ended by itself, no refinement pass
  after the budget or no-gain stop holds, the stop code of the
  specification where budget or no gain holds, and otherwise a deadline,
  hand-over or YIELD code after at least one whole round (only YIELD for
  the last window of a job);
* no cluster above its row room (c_rows_cap less the previous window's
  rows there) where C_LEVEL is 4 or less.

Then it scores the placement (section 2.5) against the model's
unbudgeted refinement of the same window with the same carried rows,
affinities and room, and prints one line per window: F_hw, F_model,
their ratio and the gap (F_hw - F_model) / abs(F_model), busiest over
mean load, whether a single row exceeds the mean, the seed levels,
refinement passes and stop code, the cycles of each phase, the cycles
from taking the window to offering it, the deadline TD, and the lanes'
edges per cycle (edges over the cycles of the passes over edges). The
table lists the directed windows of ``make test-part``. The two-cluster
build (``make test-part-2cl``) plays the same script at its sizes.

.. list-table::
   :header-rows: 1

   * - Windows
     - Stimulus
   * - single_row_keys, single_row_one_key, single_row_carried
     - one row of WINDOW_NNZ nonzeros on distinct keys, the same on one
       key, then the row carried with 17 nonzeros
   * - one_key
     - every nonzero on one key, N_CLUSTERS x 32 rows
   * - hub_keys_0 to 2
     - three keys above WINDOW_NNZ / N_CLUSTERS take three quarters of
       the nonzeros, overlapped fill
   * - one_nz_rows
     - WINDOW_NNZ rows of one nonzero at k = 16
   * - hot_rows_0 to 5
     - design review DR-20 at k = 128: four rows of 120 nonzeros recur in
       every window of 1,024 nonzeros with 252 new light rows, so the
       room of each cluster alternates, at the reset registers and
       timed compute
   * - backlog_0 to 2, long_short_0 to 3, last_of_job
     - design review DR-21: three full windows build a compute backlog,
       so that the deadline lies far ahead, then windows of WINDOW_NNZ / 2
       and 3 x WINDOW_NNZ / 16 nonzeros alternate with overlapped fill and
       timed compute, then the last window of the job, which must stop on
       no gain, the budget or, with a cluster waiting, the deadline; the
       short windows long_short_1 and long_short_3 must be taken while the
       long window before them refines and be scattered before it is
       offered
   * - yield_0 to 3, yield_off
     - PART_CTRL.YIELD with the compute side waiting from 1, 7, 20 and 45
       cycles into refinement (stop code 5 required), and the compute side
       waiting without YIELD (code 5 not allowed); they are last windows,
       each behind a window of its own job that the held compute side keeps
       queued, so that no cluster waits and the deadline, whose code is
       lower, does not hold at the same pass boundary
   * - budget0_0 to 2
     - PART_BUDGET = 0: no refinement pass, stop code 1
   * - carried_base, all_carried_0 to 2
     - every row of a window carried into the next three
   * - move_base, move_cost0_0 to 2, move_costmax_0 and 1
     - every row carried with keys that favour other clusters, at
       PART_MOVE_COST = 0 (at least one carried row must leave) and
       0xFFFF
   * - resident_0 to 3
     - a quarter of each window's rows come from earlier windows, and the
       directory holds half of the earlier rows on random clusters
   * - room_cap1 to 3, room_level
     - c_rows_cap of 1 to 3 at C_LEVEL = 8 with N_CLUSTERS x cap rows, and
       half the rows at c_rows_cap = 4
   * - heavy_light_0 to 2
     - four rows of WINDOW_NNZ / 16 nonzeros among light rows, reset
       registers, overlapped fill
   * - stop_sweep, reset_sweep, after_*
     - ``i_stop`` then ``i_flush``, or a reset, in the first and the fourth
       cycle of every phase of ``o_phase`` (build to offer) of one window,
       each followed by a new job; while stopped no lookup, no window
       taken and no result, idle after the flush, and the window taken in
       the first cycle after a reset; two windows follow
   * - random_0 to 3
     - four jobs of six windows of random size, rows and key skew,
       c_rows_cap 64, 512, 16 and 32, part of the rows from the window
       before, both fill modes and both compute modes
   * - reg_NAME_base, reg_NAME_set (each after a window _prev)
     - every PART register (ALPHA, LAMBDA_CUT, LAMBDA_B, PART_BUDGET,
       PART_CAP, PART_MOVE_COST, PART_CTRL.YIELD) written to a non-default
       value on a window whose reference placement it changes, drawn
       again until it does; both windows are last windows of a job whose
       compute side is held, so the _prev window stops on its deadline
       after one seed level and one round, and no gain and the budget stop
       the second; the placement under the written value must differ from
       the one under the reset values
   * - dr23_heavy_0 to 2
     - design review DR-23 at k = 128 with timed compute: a row of 600
       nonzeros in each window of 2,048; the deadline of the second and
       third window must lie before the one of the busiest cluster
   * - dr24_queue_0 and 1, dr24_long_0 and 1, dr24_short_0 and 1
     - design review DR-24 at k = 256 with timed compute: two full windows
       queue work, then long windows of WINDOW_NNZ nonzeros alternate with
       short ones of 3 x WINDOW_NNZ / 16 that close while the long ones
       refine; a long window must not hand the lanes over, and must run
       more than one round or end on no gain
   * - dr24_last_queue, dr24_last_held, dr24_last_waits
     - design review DR-24, the last window of a job: behind a small window
       that the held compute side keeps queued it must end on no gain or
       the budget after its deadline, and on an empty compute side it must
       end after one round on the deadline or no gain
   * - dr24_hand_early_*, dr24_hand_built_*
     - design review DR-24, hand-over stop at k = 128: a held row on
       cluster 0 gives the older window its deadline, every row of the
       older window is a directory hit on cluster 0 with LAMBDA_B = 0, and
       the waiting window is built and scattered before the older one's
       first round ends; the older window must stop on the hand-over
       after 2 refinement passes (early) and after 3 (built), and in the
       built case after pass 2 the test must fail without the held
       window's finished build and scatter and hold with them
   * - stop_held_*, flush_held_*, reset_held_*, after_*_held_0 and 1
     - the sequence of dr24_hand_early with ``i_stop`` then ``i_flush``,
       ``i_flush`` alone, or a reset while the build engine holds the
       waiting window and the lanes refine the older one; no result for
       either window, idle for 2,000 cycles after the event, and the two
       windows of the next job placed exactly
   * - dr25_shared_0, dr25_shared_1, dr25_port
     - design review DR-25 at k = 128: two windows of 350 distinct keys,
       200 of them shared and none resident, miss 350 and 150 rows (a
       shared row once), and the clusters issue nothing while a line is
       missing; above two clusters the deadline of dr25_port must be set
       by the lines still to fetch for the first window, later than the
       compute bound and than the bound of the fetched lines alone

Every pass end after the first refinement round must agree with the
hand-over test of the partitioner notes, section 9.2, recomputed from the
waiting window and the products issued that the testbench reports there.

Every window's deadline must equal the one that the check computes from
the partitioner notes, section 9.1, the products that the testbench had
issued to each cluster and the B lines that its port model owed the
window's parity when the window was taken, fetched or still to fetch. The testbench's
compute side admits a result only while at most one other window has
products left to issue, drains before each job, and can be held (compute
mode 2) so that it issues nothing until the job ends.

The make targets are listed below.

.. list-table::
   :header-rows: 1

   * - Target
     - Runs
   * - ``make test-part``
     - the directed script, then the first two windows of each
       throughput tensor of the use-case-3 sample (section 6.2) against
       the reference, without judging the targets
   * - ``make test-part-2cl``
     - the directed script at N_CLUSTERS = 2 and WINDOW_NNZ = 512
   * - ``make test-part-uc3``
     - the whole use-case-3 sample and the DR-20 windows, against the
       reference and judged on both targets of use case 3 (a known-issue
       test while the targets are missed)

5.9 Review and ordering cases
-----------------------------

These cases take the failing cases of the design review (DR-19 to DR-23)
to the top level and exercise the ordering and abort rules of the
interface specification, sections 3, 6 and 7, that no case above
reaches. Each is checked on C contents and counters against the model,
and the traced cases also check the merge order of their traced rows
(section 3). Sizes scale with the configuration, so the same name
builds the same situation in both builds. The CI column names the
builds whose CI subset holds the case.

.. list-table::
   :header-rows: 1

   * - Case
     - CI
     - Content
   * - rows_one_nnz_k1, rows_one_nnz_k16
     - two-cluster
     - four full windows in which every nonzero has its own output row,
       FP32 at k = 1 and k = 16, so rows open at one nonzero each and
       every later window evicts a whole window (DR-19, DR-17)
   * - rows_light_k128
     - both
     - five windows at k = 128 that close at the C-row level on new rows
       of one or two nonzeros (384 nonzeros on 256 rows in the product
       build), the 256-row windows of DR-19
   * - hot_rows_k128 (traced)
     - two-cluster
     - six windows at k = 128, each with four hot rows of 120 nonzeros
       (30 in the two-cluster build) on their own keys, carried from
       window to window, and new light rows up to the C-row level
       (1,024 nonzeros per product window), so the room of the clusters
       alternates as in DR-20
   * - long_short_k128 (traced)
     - two-cluster
     - a full window, then windows of 1,024, 384, 1,024 and 384
       nonzeros (scaled by N_CLUSTERS / 8) closing at the C-row level,
       half of each window's rows carried from the window before; the
       last window of the job is short (DR-21)
   * - onerow_window_nnz_k16, onerow_window_nnz_bf16_k20
     - both (k = 16), two-cluster (BF16)
     - WINDOW_NNZ nonzeros on one output row in FP32 at k = 16, and in
       BF16 at k = 20 with 700 more nonzeros of the same row in the next
       window (DR-22)
   * - rows_one_nnz_int8_k1, rows_one_nnz_bf16_k16
     - no
     - three full windows of one-nonzero rows in INT8 at k = 1 and BF16 at
       k = 16, so every dot4 or dot2 group holds one valid product
   * - hot_rows_k128_slowmem, long_short_k128_slowmem (traced)
     - no
     - hot_rows_k128 and long_short_k128 with 200 to 400 cycles of read
       latency, 50 percent backpressure and reordered read data, so
       drains queue behind merges
   * - onerow_window_nnz_int8_k512
     - no
     - WINDOW_NNZ + 5 INT8 nonzeros on one output row at k = 512 on 400
       keys
   * - win_ctrl_levels
     - both
     - four jobs at k = 512 with C_LEVEL 2, 0, 9 and 4, each level written
       while the job before it reads B. WINDOWS, WIN_KEYS and the close
       counters of the first three jobs must equal the model's at the
       level each job started with (0 and 9 act as 8), and CLOSE_HASH
       must read 0
   * - win_ctrl_level0, win_ctrl_level1, win_ctrl_level4 to
       win_ctrl_level8, win_ctrl_level8_k128
     - no
     - one job at k = 512 (k = 128 for the last) with C_LEVEL written
       before the ring starts, checked as above, then a job at the reset
       level
   * - abort_win_ctrl_level8
     - no
     - ABORT of a k = 512 job at C_LEVEL 8 once the job reads B, then a
       job at the reset level
   * - ring_head_moves
     - product
     - RING_HEAD written from 1 to 3 while job 0 reads B, so jobs 1 and 2
       follow; then written to 4, back to 3 and to 4 again while job 3
       runs, after which the ring stays at 4 for 3,000 cycles until
       RING_HEAD 5
   * - zero_nnz_rules
     - product
     - a zero-nonzero job whose array, B and C ranges answer DECERR to
       any read or write must end DONE, and a zero-nonzero job with K =
       513 must end on descriptor check 5 (interface specification,
       section 4.2), then a good job
   * - status_after_responses
     - both
     - the C write responses of a one-window job held back 3,000 cycles:
       once every C write is requested, RING_TAIL, IRQ_STATUS and
       STATUS.BUSY must not change for 2,500 cycles; then the status
       write response of the next job held back 2,000 cycles: RING_TAIL
       and IRQ_STATUS must not change for 1,500 cycles after its request
       (interface specification, section 6)
   * - enable_cleared_mid_job
     - product
     - three jobs in the ring and ENABLE cleared while job 0 reads B: job
       0 completes, RING_TAIL stays at 1 for 3,000 cycles, and the other
       jobs run when ENABLE is set again
   * - abort_desc_read
     - product
     - ABORT once the descriptor read is requested, with 300 to 400
       cycles of read latency: STATUS word ABORT, C untouched, ring
       halted, then a good job
   * - abort_no_job
     - product
     - ABORT while a job waits for STATUS.INIT (right after a reset),
       ABORT written alone while ENABLE is 0, and ABORT while the ring is
       halted after a malformed descriptor: none sets an IRQ_STATUS bit,
       moves RING_TAIL or changes ERR_CAUSE, and each waiting job then
       runs as usual
   * - wrerr_status_after_rderr, wrerr_status_after_abort
     - product
     - a row-read SLVERR, or an ABORT during compute, followed by a
       SLVERR on the status write: ERR_CAUSE reads WRERR with detail 5
       and the STATUS word keeps its initial value
   * - abort_after_rderr
     - product
     - ABORT 20 cycles after a row-read SLVERR, while the job drains its
       outstanding transactions: ERR_CAUSE and the STATUS word keep
       RDERR (abort table, last row)
   * - keys_repeat_distance
     - both
     - output and contraction keys that recur at every distance from 1
       to 8 nonzeros, three times each, so an id given twice to one key
       shows as WIN_KEYS above the model or MERGES above the window rows
       (DR-04)
   * - reset_during_init
     - both
     - a job at k = 128, a reset while its DONE interrupt is raised, a
       second reset 1,000 cycles later
       during the table sweep, and a job on the same keys and rows in
       BF16 at k = 20 with other B data from a ring above 4 GiB (R-02),
       with reads in the first cycle after each reset
   * - heavy_row_window_k128
     - no
     - eight full windows at k = 128 in FP32 behind the 200-cycle memory
       of the throughput tensors, each with one new row of 600 nonzeros
       (150 in the two-cluster build) and 1,448 nonzeros on 192 light
       rows drawn from a pool of 768, so one cluster holds the heavy
       row and the others finish each window early (DR-23). ``make
       uc3-idle`` prints the cycles of ACTIVE per cluster and state
       (section 6.5)

5.10 Long jobs, wide key lists and errors at a buffer release
--------------------------------------------------------------

These cases run jobs of many windows in the three situations below, and
check them on C contents and counters against the model. They are
defined in ``dv/model/dsk_model/long_jobs.py``.

* C-row level above half a cluster's rows. WIN_CTRL is written before
  the ring starts, and every window closes exactly at the level. Half of
  each window's rows recur in every window, a quarter alternate between
  two sets, so they return two windows later, and a quarter are new.
  Keys form one group per cluster, and in every window a quarter of the
  recurring rows take 85 percent of their nonzeros from another group,
  so the partitioner has rows to move. The merges of 24 rows are traced
  (section 3). WINDOWS, WIN_KEYS and the close counters follow the
  model at the job's level, and MERGES - C_EVICT - C_MOVE and C_MOVE
  are bounded as in section 5.6, with no move required.
* Wide key lists. Every window is full and holds 0.9 x WINDOW_NNZ
  distinct keys that no other window holds, on rows of one to three
  nonzeros, so the key list of a window is several times longer than its
  walk. In the product build two such windows at k = 1 or k = 16 take
  3,686 of the 4,096 row-cache slots, so from the third window on every
  key takes a victim, and in keys_wide_fp32_k1_w8 every nonzero has a key
  of its own, so two windows take all 4,096 and each window's key list
  waits for the deaths of the window two before. Because every key is new to its
  window, B_ROWS must equal WIN_KEYS, and the script reads WINDOWS,
  WIN_KEYS, the close counters, CLOSE_HASH = 0, B_ROWS, B_LINES and
  LANE_BUSY (FP32) for their exact values after each job.
* Errors at a buffer release. The job is the wide-key job at k = 16
  over six windows, and the point is the AR request of the B row of
  the last key of window 2, which the row cache fetches as the key list
  of that window ends, when dsk_sched releases the buffer and window 4
  starts to fill it. Each case checks the four outcomes of use case 4
  as the phase cases of section 5.4 do (``expect_stop 2000`` with
  LANE_BUSY unchanged from 2,100 cycles after the trigger, every AXI
  transaction complete, the cause in STATUS and ERR_CAUSE, and a good
  job after RESUME or from a second ring that matches the model).

The table lists the cases. Sizes scale with the configuration, so the
same name builds the same situation in both builds. A case that fails is
kept in the CI subset of its build and listed in ``TOP_KNOWN_ISSUES``
(``dv/tb/top.mk``), so it runs and is reported without failing the
suite.

.. list-table::
   :header-rows: 1

   * - Case
     - CI
     - Content
   * - level8_fp32_k512_w24
     - two-cluster (known issue)
     - 24 windows at C_LEVEL 8, FP32, k = 512 (16 rows per cluster,
       every slot of a cluster in each window), random memory
   * - level6_int8_k256_w16
     - no
     - 16 windows at C_LEVEL 6, INT8, k = 256 (24 of 32 rows per cluster)
   * - level5_fp32_k128_slowmem_w12
     - no
     - 12 windows at C_LEVEL 5, FP32, k = 128 (40 of 64 rows per
       cluster), memory latency 200 to 400 cycles, 50 percent
       backpressure and reordering, so drains queue behind merges
   * - level7_fp32_k384_slowmem_w32
     - no
     - 32 windows at C_LEVEL 7, FP32, k = 384 (18 of 21 rows per
       cluster), slow memory as above
   * - level8_int8_k512_slowmem_w10
     - two-cluster
     - 10 windows at C_LEVEL 8, INT8, k = 512, slow memory as above
   * - level8_fp32_k512_slowmem_w40
     - two-cluster
     - 40 windows at C_LEVEL 8, FP32, k = 512, half of the recurring rows
       moved to another key group in every window, slow memory as above
   * - level8_fp32_k128_w16
     - no
     - 16 windows at C_LEVEL 8, FP32, k = 128 (64 rows per cluster)
   * - level15_fp32_k256_w20
     - no
     - 20 windows with C_LEVEL written as 15, which acts as 8, FP32,
       k = 256 (32 rows per cluster)
   * - level8_fp32_k512_wrdelay_w16
     - no
     - 16 windows at C_LEVEL 8, FP32, k = 512, slow memory as above and
       every C write response 1,500 cycles late, so each merge of a row
       waits for the response of the one before and drains back up
   * - level6_int8_k128_wrdelay_w20
     - no
     - 20 windows at C_LEVEL 6, INT8, k = 128, random memory with every C
       write response 800 cycles late
   * - level8_fp32_k64_w12
     - both (known issue in the two-cluster build)
     - 12 windows at C_LEVEL 8, FP32, k = 64 (128 rows per cluster, 1,024
       rows per product window), rows of one or two nonzeros, so slots
       and not the walk limit each window
   * - level5_fp32_k64_w12
     - no
     - the same at C_LEVEL 5 (80 rows per cluster, 640 rows per product
       window)
   * - level7_int8_k200_w20
     - both
     - 20 windows at C_LEVEL 7, INT8, k = 200 (34 of 39 rows per cluster)
   * - zipf_flat_level8_k128, zipf_full_level6_k128
     - no
     - the first 24,000 nonzeros (6,000 in the two-cluster build) of the
       flat and full throughput tensors of section 6 at C_LEVEL 8 and 6,
       random memory: windows close on C rows at irregular sizes, hot rows
       recur and cold rows are evicted. The hash sets are not replayed, so
       a close on a full set leaves the window counters uncompared
       (decision 5)
   * - keys_wide_fp32_k1_w8, keys_wide_bf16_k16_w8
     - two-cluster (keys_wide_fp32_k1_w8)
     - eight wide-key windows, FP32 at k = 1 (a key per nonzero) and BF16
       at k = 16, rows drawn from a pool of three windows of rows, random
       memory
   * - keys_wide_fp32_k16_slowmem
     - no
     - six wide-key windows, FP32 at k = 16, slow memory as above, so the
       key list waits on the MSHRs
   * - keys_wide_ring_k512
     - no
     - five jobs in one ring: wide-key jobs of three windows (FP32 at
       k = 16, INT8 at k = 1, BF16 at k = 16) between jobs of four
       windows at k = 512 (FP32 and BF16) that each hold exactly the
       B-row capacity in new keys and close on it, every row new in its
       window, counters read after every job
   * - release_slverr_rd_row
     - no
     - SLVERR on the B row of the release point, the trigger its error
       response, ``expect_armed`` at its AR request
   * - release_abort
     - no
     - ABORT at the AR request of the release point
   * - release_reset
     - no
     - reset for 16 cycles at the AR request of the release point, reads
       of ID, STATUS, RING_TAIL, CTRL and IRQ_STATUS from the first cycle
       after reset, then a good job from a second ring
   * - release_abort_level8, release_slverr_rd_row_level8
     - two-cluster (release_abort_level8)
     - ABORT, or SLVERR on the row, in a 12-window job at C_LEVEL 8, FP32,
       k = 512, behind the slow memory, at the AR request of the B row of
       the last key of window 6 (each window of this job takes its key
       groups from keys of its own), then a job at the reset level after
       RESUME
   * - release_reset_level8
     - no
     - reset at the same point, reads from the first cycle after reset
       including WIN_CTRL at its reset value 4, then an INT8 job at k = 128
       from a second ring

5.11 Random jobs
----------------

The fixed cases above each hold one job or one short ring chosen by
hand, so a fault that needs a combination that none of them holds is
left to the random sweep. Each drawn case is a ring of one to four jobs
whose every parameter comes from a seed name of two words, one of 40
adjectives and one of 40 nouns (``dsk_model/cases_random.py``). Draw i
takes adjective i mod 40 and noun (i div 40 + i) mod 40, so the first
1,600 draws have distinct names and neighbouring draws differ in both
words. The draw is seeded by the CRC-32 of ``random`` and the seed name.
The case name starts with ``rand_`` and gives the format, order and k
of the first job, the job count when above one, ``regs`` when PART or
WIN_CTRL registers are written, the event, and the seed name, for
example ``rand_e4m3_o2_k497_4jobs_abort_gentle_grove``. The generator
finds a drawn case from the seed name at the end of its name and
rejects the name unless the draw gives the same one, so
``make top-small-NAME`` and ``make top-NAME`` run any drawn case.

Sizes are drawn as fractions of WINDOW_NNZ and pools as fractions of the
nonzero count, so a name builds the same situation in both builds. The
table lists what is drawn per job.

.. list-table::
   :header-rows: 1

   * - Quantity
     - Drawn from
   * - Order and contraction set
     - order 2 to 6, one to min(3, order) contracted modes, every mode
       contracted allowed
   * - Extents
     - each mode 1 (one in ten) or log-uniform from 2 to 300, 64, 24, 14
       or 10 for orders 2 to 6; in one job in eight each mode log-uniform
       up to 2^32 - 1, halved until P_c and P_f are below 2^47
   * - k
     - one of 24 edge values (1, 2, 3, 7, 15 to 17, 31 to 33, 48, 63 to
       65, 127 to 129, 255 to 257, 383, 496, 511, 512) in 40% of jobs,
       otherwise uniform from 1 to 512
   * - Format and C_in
     - the six formats uniformly, C_in nonzero in 60% of jobs
   * - Nonzeros
     - 1 to 13 (12%), one to three whole windows (10%), otherwise
       log-uniform from 0.02 to 4 windows, with windows x ceil(k / 16) at
       most 72 per job and 110 per ring; a job that is not the last of
       its ring has no nonzero with probability 0.08
   * - Rows and keys
     - distinct pools of log-uniform 0.002 to 1.5 times the nonzero count,
       each drawn uniformly (50%), by Zipf weights with exponent 0.6 to
       2.2 (40%) or as one row or key (10%); in 15% of jobs many keys
       (0.5 to 1.5 times the count) on few rows at k from 129 to 512 in
       FP32, BF16 or FP16, so windows close on B-row capacity
   * - Duplicates and order
     - in one job in four, 10% to 90% of the nonzeros repeat an earlier
       coordinate; nonzeros sorted by row in one job in five and by key
       in another one in five
   * - Special values
     - NaN and infinities (NaN only in E4M3) in 0.5% of the B elements
       of one float job in ten
   * - Padding and descriptor
     - zero to two lines of B and C row padding; reserved descriptor
       bytes random in half of the cases
   * - Shared coordinates
     - one job in five after the first reuses the coordinates of the job
       before, shuffled, with its own k, format, B and C
   * - Registers
     - in half of the cases the six PART registers (each the reset value,
       0, 1, 0xFFFF or a random 16-bit value), YIELD and C_LEVEL 0 to 15
       are written before the ring starts and read back; in 30% of the
       cases without an event the PART registers are written again while
       the first job reads B
   * - Memory
     - the random settings of the other cases (85%), latency 200 to 400
       cycles with 50% backpressure (10%), or latency 1 to 4 without
       backpressure (5%)

In 30% of the cases one job of the ring meets an event, and the table
lists the events with the expected results, which are those of sections
5.3 and 5.4. Every event is followed by the rest of the ring, or by one
FP32 job at k = 24 where the event hit the last job, and that job must
match the model.

.. list-table::
   :header-rows: 1

   * - Event
     - Share
     - Planted and expected
   * - Index error
     - 20%
     - one index of a random nonzero and mode set to its extent or above;
       INDEX with the mode, ERR_NNZ that nonzero, C loose up to it
   * - AXI error
     - 30%
     - SLVERR or DECERR (one in three) on one line of a random stream:
       the descriptor, a line of an index or value array, a line of the B
       row of a random nonzero, a line of the C row of a random nonzero
       (merge read or write), or the status write; cause and detail of
       section 7 of the interface specification, ERR_ADDR a burst that
       can reach the line
   * - Descriptor error
     - 15%
     - one of the ten checks failed as in desc_err_*, falling back to
       ORDER where the job cannot fail the drawn check; C untouched
   * - Abort
     - 20%
     - ABORT up to 100 cycles after the first index read of the job or
       after up to half of its B lines have been requested, in a job
       drawn at 0.4 windows or more. The STATUS word reads ABORT or DONE
       (the status-write row of the abort table), and C is checked
       loosely
   * - Reset
     - 15%
     - reset for 1 to 19 cycles at the same points, reads of ID, STATUS,
       RING_TAIL, CTRL and IRQ_STATUS from the first cycle after reset,
       then the rest of the ring from a second ring at the reset
       registers. The STATUS word is unwritten or DONE, and C is checked
       loosely

Every case is checked as the other generated cases are (section 3),
including the counters of its last job and ERR_CAUSE reading zero after
it. ``make top-random RANDOM_COUNT=N RANDOM_BUILD=small|product
RANDOM_START=M`` generates and runs draws M to M + N - 1 (defaults 50,
small and 0, and M + N at most 1,600) through ``scripts/run_tests.sh``, prints a ``RANDOM FAIL``
line with the first miss or testbench failure of each failed case, then
the counts, and fails when a case fails or does not run. A failing draw
is reduced by hand to the smallest job that still fails: jobs, events
and register writes are removed and the nonzeros cut to a prefix while
the failure stays the same, and the reduced draw is kept in the
registry under a name of its own (``REDUCED`` in
``cases_random.py``), listed by ``--list`` with the other generated
cases.

The two-cluster CI set runs ten drawn cases and the two reduced cases
below besides the generated CI subset (``TOP_RANDOM_CI`` in ``dv/tb/top.mk``): an abort and a reset in
three-job rings, SLVERR on a coordinate line and on a B row, DECERR on a
merge write, an index error and a descriptor error in four-job rings, a
three-job ring that closes windows on B-row capacity, one with a
zero-nonzero job and PART writes during the first job, and a four-job
INT8 ring. Run one at a time with ``make top-small-NAME`` they took 47 s
together, 3 to 8 s each, and all pass.

The table lists the runs of the sweep. The first two rows are on the
tree of commit 1f42d53, whose RTL last changed in 55fdd50, and every
case of them ran the partition deadline check of section 3.4. The third row is
on the RTL of commit 5ebc117, before dsk_cmd recorded the response of a
failed status write and before the later dsk_part and dsk_rowcache
changes, and its draws 300 to 599 have not been run since. A failure is
given as the first failed check, and each failure is reduced to the case
named beside it.

.. list-table::
   :header-rows: 1

   * - Run
     - Result
   * - ``make top-random RANDOM_COUNT=800 RANDOM_START=0`` and ``make
       top-random RANDOM_COUNT=800 RANDOM_START=800``, two-cluster
       build, draws 0 to 1,599, RTL of 1f42d53
     - 1,600 pass (22 and 17 minutes two cases at a time, the first
       with the testbench build, 1 to 9 s each, 4,539 s in all). The
       nine rings with DECERR on a status write and
       rand_e4m3_o4_k256_3jobs_regs_young_island, which failed on the
       RTL of 5ebc117, pass. Of 8,741 windows taken, the deadline check
       checked 4,132 with no violation (slack 21 / 146 / 13,029 cycles),
       leaving out 2,982 first windows, 1,531 with TD = 0 and 96 of
       stopped jobs. In 382 windows of 99 cases the first cluster ran
       dry before the bound, by up to 11,691 cycles, while the admission
       term held the window
   * - ``make top-random RANDOM_BUILD=product RANDOM_COUNT=100`` with
       ``RANDOM_START`` of 0, 100 and 200, product build, draws 0 to
       299, RTL of 1f42d53
     - 300 pass (9, 6 and 6 minutes two cases at a time, 2 to 39 s each,
       2,281 s in all), rand_fp16_o6_k358_regs_decerr_wr_status_icy_orchid
       among them. Of 1,144 windows taken, the deadline check checked 374
       with no violation (slack 25 / 498 / 12,780 cycles), leaving out
       550 first windows, 210 with TD = 0 and 10 of stopped jobs. In 166
       windows of 17 cases the first cluster ran dry before the bound,
       by up to 12,830 cycles, while the admission term held the window
   * - ``make top-random RANDOM_BUILD=product`` with ``RANDOM_COUNT``
       and ``RANDOM_START`` of 20 and 0, 180 and 20, 150 and 200, and 250
       and 350, product build, draws 0 to 599, RTL of 5ebc117
     - 595 pass (2 to 58 s each, 5,344 s in all). The five rings of
       these draws with DECERR on a status write fail on ERR_CAUSE as
       the two-cluster rings did (below), and
       rand_e4m3_o4_k256_3jobs_regs_young_island passes
   * - ``make top-small-rand_min_fp32_o2_k16_decerr_wr_status_icy_orchid``
     - reduced from the nine rings with DECERR on a status write that
       failed in the two-cluster sweep of draws 0 to 1,599 on the RTL of
       5ebc117 (1,590 of 1,600 passed). They failed on ERR_CAUSE bits
       17:16, which read 2 (SLVERR) where the response was 3 (DECERR),
       while cause WRERR, detail 5, ERR_ADDR, the STATUS word left
       unwritten and the good job after RESUME were right (checked on a
       copy of the reduced case with the response field masked). The
       reduced case is one FP32 nonzero at k = 16, order 2, DECERR on the
       status write, then a good job. It failed in both builds until
       dsk_cmd recorded the response of the master's error report, and
       passes in both on the RTL of 1f42d53 (``make top-small-NAME`` and
       ``make top-NAME``)
   * - ``make top-small-rand_min_fp32_o4_k256_level1_issue_bound_young_island``
     - reduced from rand_e4m3_o4_k256_3jobs_regs_young_island, which
       failed in the same sweep on sva_issue_bound (formal proofs
       document, section 9.1), a window of eight nonzeros open 50
       counted cycles against its limit of 49. The reduced case is the
       first 80 nonzeros of its first job in FP32 at k = 256 and C_LEVEL
       1 with the other registers at reset, so that ten windows of eight
       one-nonzero rows on one key close on C-row capacity. It failed on
       sva_issue_bound, open 50 cycles against 49, and passes (least
       slack 19) since the checker leaves out the cycles in which a row
       waits for a slot (formal proofs document, section 9.1). It
       passes with 72 nonzeros and at k = 128, the whole first job
       passes with every register at reset, and the case passes on the
       product build, whose windows at C_LEVEL 1 hold 32 rows. Both
       builds pass on the RTL of 1f42d53 (least slack 19 and 37, 33 and
       0 cycles of slot wait)

In the abort and reset cases of the runs on the RTL of 1f42d53 the
failing job's STATUS word read ABORT (87 two-cluster and 14 product
cases) or stayed unwritten (72 and 11 cases), never DONE, so each event
met a job in progress. The words were read from each case's memory
dump after the runs by a short script outside the repository, not by a
make target.

6 Throughput tensors
====================

The throughput and partition targets are measured on three order-4 FP32
tensors of 200,000 nonzeros at k = 128, with modes 1 and 3 contracted.
Each mode index is drawn independently from a Zipf distribution over
its extent, P(rank r) proportional to 1 / r^s for r = 1 to E, and the
ranks are relabelled by a fixed random permutation per mode. The table
gives the parameters, which are fixed and are not changed after RTL
measurements.

.. list-table::
   :header-rows: 1

   * - Tensor
     - Extents
     - Exponents s
     - Index seed
     - Cases
   * - full
     - 128, 1024, 128, 1024
     - 1.5, 1.8, 1.5, 1.8
     - 0x5A11
     - perf_zipf_full_200k, perf_zipf_full_20k, perf_zipf_full_600 (CI)
   * - flat
     - 128, 1024, 128, 1024
     - 1.3, 1.8, 1.3, 1.8
     - 0xF1A7
     - perf_zipf_flat_200k
   * - reuse
     - 16, 32, 16, 16
     - 1.0, 1.5, 1.0, 1.5
     - 0x4E05
     - perf_zipf_reuse_200k

The reuse tensor is reuse-heavy in the engine's own terms, by the
following rule. The product of its free-mode extents (256) is at most
the C-row level of a window at the reset C_LEVEL, N_CLUSTERS x floor(R x
4 / 8) = 256 rows at k = 128, so no window closes on C-row capacity and
every output row of the job can stay resident. The product of its
contraction extents (512) is at most the row-cache capacity floor(4096 /
ceil(k x 4 / 64)) = 512 rows, so every B row of the job can stay cached.
The free-mode exponent of 1.0 keeps the heaviest row of a full window
below the mean load, so the balance target applies to its windows. The
full and flat tensors break both halves of the rule.

The reduced variants use the first 20,000 and 600 nonzeros of the full
tensor. C_in is random and the memory model returns data after 200
cycles at one 64-byte beat per cycle without backpressure.

6.1 Model figures
-----------------

The traffic model (``dsk_model.traffic``) replays the windows of a job
at the window level. Windows close at the C-row level of the reset
C_LEVEL, and every window is placed by the model partition of section
2.5. Output rows stay resident in their cluster's R accumulator slots
after their window. Rows of the two compute-side windows are never
victims, and a row resident from an older window is the partition's
affinity for that row (the resident-row directory after the previous
window was scheduled). B rows stay in the 4,096-line row cache. The keys
of a window are assigned in key-id order, as dsk_rowcache assigns them,
so a hit is claimed only when its key is reached, and the keys of the
older compute-side window and the keys of the current window reached so
far are never victims. A row's class is the number of windows that used
it since its slot opened, saturating at 4. The row cache takes victims
from per-class FIFO queues: a row enters the queue of its class when it
stops being protected, and the victim is the head of the lowest
non-empty class. The accumulator slots take victims in the order of
dsk_sched (``Policy("ring")`` of the traffic model): every resident row
sits once in the queue of its class, entered at class 0 when its slot
opens, and the search passes the classes from the lowest, sending a row
used in the current or previous window, or one whose class has risen,
to the tail of its class and taking the first other row.

The read beats of a job are its coordinate beats (ceil(W x 20 / 64) for
an order-4 FP32 job), b_lines per B row fetched and c_lines per C row
merged. The compute time is the sum over MAC operations of max(c_lines,
lines read) cycles divided by N_CLUSTERS, which is 200,000 cycles for
all three tensors. The MAC-busy ceiling is the compute time over the
read beats, at most 1. The table gives the model's figures for the
product configuration at the reset register values (``selftest.py
--throughput``, which calls ``traffic.job_figures``).

.. list-table::
   :header-rows: 1

   * - Figure
     - full
     - flat
     - reuse
   * - Distinct keys, distinct rows in the job
     - 5,560, 5,603
     - 5,516, 8,443
     - 512, 256
   * - Windows
     - 269
     - 413
     - 98
   * - Close causes
     - 268 C-row level, 1 end
     - 412 C-row level, 1 end
     - 97 NNZ, 1 end
   * - Nonzeros per window (min, mean, max)
     - 548, 743.5, 896
     - 111, 484.3, 564
     - 1,344, 2,040.8, 2,048
   * - Distinct keys per window (min, mean, max)
     - 134, 167.6, 207
     - 47, 125.0, 147
     - 188, 226.3, 243
   * - Distinct rows per window (min, mean, max)
     - 209, 255.8, 256
     - 78, 255.6, 256
     - 213, 227.7, 242
   * - Carried rows per window (min, mean, max)
     - 0, 101.1, 117
     - 0, 81.3, 99
     - 0, 205.2, 217
   * - Sum of window distinct keys
     - 45,074
     - 51,616
     - 22,174
   * - B rows fetched (over the sum of window keys)
     - 13,139 (0.29)
     - 12,684 (0.25)
     - 512 (0.02)
   * - C rows merged (of them, moved rows)
     - 31,480 (335)
     - 53,817 (402)
     - 1,790 (1,534)
   * - Read beats
     - 419,452
     - 594,508
     - 80,916
   * - MAC-busy ceiling
     - 0.477
     - 0.336
     - 1.0 (compute over reads 2.47)
   * - Model F after refinement (min, mean, max)
     - -243.7, -150.3, -34.5
     - -91.4, -14.4, 115.9
     - -979.0, -878.3, -513.1
   * - Refinement moves per window (mean, max)
     - 102.3, 259
     - 98.4, 172
     - 145.9, 325
   * - Windows where the balance target applies
     - 0
     - 398
     - 98
   * - Of them, busiest over mean above 1.15
     - none
     - 92
     - 0
   * - Busiest over mean load (min, mean, max)
     - 1.09, 1.35, 1.71
     - 1.06, 1.16, 1.43
     - 1.02, 1.06, 1.13

The full and flat tensors cannot reach 0.65 MAC busy at one read beat
per cycle. Their ceilings are reported beside the measured figures and
the target is judged on all three tensors. The reduced variant of 20,000
nonzeros gives 28 windows with 45 to 192 distinct keys (4,493 in
total). The CI variant of 600 nonzeros is one window of 134 keys and
224 rows.

6.2 Use-case-3 sample
---------------------

The unit testbench checks the partition targets on a fixed sample of
windows, as the fast check of the top-level acceptance of section 6.4:
those of the first 20,000 nonzeros of each tensor at the reset C_LEVEL, the first
12 of the flat and full tensors and all 10 of the reuse tensor, 34
windows. The windows are the first windows of the 200,000-nonzero
tensors, because the reduced tensor is a prefix. The unit places them in
tensor order at the reset registers with overlapped fill and the timed
compute model of section 5.8, with no directory hits. A carried row
takes the cluster that the unit gave it in the window before, and the
model is given the same carried rows, clusters and room. F_model is the
model's unbudgeted refinement (section 2.5) from the heaviest seed rows
(``seed="heaviest"``). Per window the objective target is F_hw >=
F_model - 0.1 x abs(F_model), and the balance target is busiest <= 1.15
x mean load where no single row exceeds the mean.

The table gives the result of ``make test-part-uc3``, where every
window's placement equals the pass reference. It was measured before the
load placed directory-hit rows on their resident cluster, a change that
leaves windows without directory hits, such as these, as they were, and
was not rerun after it. The DR-20 windows of section 5.8 run in the same
target and are listed beside the sample.

.. list-table::
   :header-rows: 1

   * - Windows
     - Objective met
     - Balance met where it applies
     - Busiest over mean, worst where it applies
     - Stop of refinement
   * - flat, 12
     - 0
     - 9 of 12
     - 1.226
     - deadline after the first round
   * - full, 12
     - 3
     - none applies (a row above the mean in every window)
     - none
     - deadline after the first round
   * - reuse, 10
     - 8
     - 10 of 10
     - 1.113
     - PART_BUDGET after the first round (9), deadline (1)
   * - sample, 34
     - 11
     - 19 of 22
     - 1.226
     -
   * - DR-20 windows, 6
     - 1
     - 0 of 6
     - 1.508
     - deadline after the first round

The flat and full windows are offered 867 to 1,478 cycles after they
are taken against deadlines TD of 0 to 1,116 cycles. Build, scatter,
seed and leftover take 538 to 640 cycles in a flat window and 714 to
1,090 in a full one before refinement starts, so refinement gets only
the round that the floor of the deadline allows. A pass over a
2,048-nonzero reuse window takes 266 cycles, so the reset PART_BUDGET
of 512 cycles allows one round. The lanes read 6.7 to 7.7 edges per
cycle in the passes over edges.

6.3 Pass reference and model compared
-------------------------------------

The unit testbench's reference follows the unit's passes and batch rule,
and the model refines by sequential single-vertex moves. Both were run
on the same windows, each window started from the pass reference's
placement of the window before (``part_windows.py compare``). The pass
reference ran once as the last window of a job without a budget, to a
round without a move (every window converged within 400 passes), and
once within the reset PART_BUDGET of 512 cycles. The table gives, per
tensor, the windows whose placements are equal, the windows where the
pass reference meets the objective target against the model, and the
gap (F_pass - F_model) / abs(F_model), on the use-case-3 sample and on
the first 100 windows of each 200,000-nonzero tensor (98 for the reuse
tensor, which has no more).

.. list-table::
   :header-rows: 1

   * - Tensor
     - Windows
     - Pass reference
     - Equal placements
     - Within 10% of F_model
     - Gap min, median, max
   * - flat
     - 12
     - no budget
     - 0
     - 4
     - -1.960, -0.467, 6.054
   * - flat
     - 12
     - PART_BUDGET 512
     - 0
     - 3
     - -2.243, -0.497, 2.922
   * - full
     - 12
     - no budget
     - 0
     - 4
     - -2.436, -0.148, 1.178
   * - full
     - 12
     - PART_BUDGET 512
     - 0
     - 2
     - -2.529, -0.172, 0.163
   * - reuse
     - 10
     - no budget
     - 0
     - 10
     - -0.063, -0.009, 0.043
   * - reuse
     - 10
     - PART_BUDGET 512
     - 0
     - 9
     - -0.237, -0.051, 0.004
   * - flat
     - 100
     - no budget
     - 0
     - 43
     - -38.442, -0.293, 73.199
   * - flat
     - 100
     - PART_BUDGET 512
     - 0
     - 35
     - -58.234, -0.540, 72.609
   * - full
     - 100
     - no budget
     - 0
     - 55
     - -2.436, -0.052, 1.251
   * - full
     - 100
     - PART_BUDGET 512
     - 0
     - 45
     - -2.529, -0.125, 0.488
   * - reuse
     - 98
     - no budget
     - 0
     - 98
     - -0.082, -0.006, 0.053
   * - reuse
     - 98
     - PART_BUDGET 512
     - 0
     - 95
     - -0.237, -0.037, 0.031

No window is placed identically, because the seeds differ (the pass
reference grows all regions by levels, the model one row expansion at a
time) and the refinements take their moves in a different order. On the
reuse tensor the two agree within a few percent. On the flat tensor F
lies near zero, so differences of a few nonzeros of cut give relative
gaps far beyond 0.1 either way. On the full tensor the pass reference
falls short of the model in most sample windows even without a budget:
without a budget it meets the objective target against the model in 18
of the 34 sample windows. At the reset PART_BUDGET a pass over a full
window takes G + 10 = 266 cycles, so a 2,048-nonzero window gets only
one round.

6.4 Use case 3 at the top level
-------------------------------

The partition targets are accepted on every window of the top-level runs
of the three 200,000-nonzero tensors in the product build at the reset
registers (``make top-perf_zipf_full_200k`` and the other two). The unit
sample of section 6.2 is the fast check only.

Every run of ``make top-NAME`` and ``make top-small-NAME`` passes
``+part_record`` to the testbench, and ``tb_part_record``, bound to the
ports of dsk_part, writes ``part_record.txt`` into the case folder. The
table lists what it records, all of it at ports whose meaning the
partitioner notes (section 2) and the window notes (section 10) state.

.. list-table::
   :header-rows: 1

   * - Event
     - Recorded
   * - tap record
     - buffer, index, row id and key id, and for a record that opens its
       row the output key, carry flag and previous-window row
   * - directory answer
     - output key of the lookup, hit and cluster, RES_RD_LAT cycles after
       the lookup
   * - window taken (i_win_valid and o_win_ready)
     - buffer, window number, nonzeros, rows, keys, close cause, last
       flag, c_rows_cap and the PART registers sampled with it
   * - hand-over (o_out_valid and i_out_ready)
     - rows, carried and leaving list lengths per cluster, and the stop
       code, seed levels, refinement passes and deadline of ``o_stat``
   * - list read of dsk_sched
     - cluster, buffer, row or leaving list, index, and the row id
       returned LIST_RD_LAT cycles later
   * - job start, flush, reset
     - a marker each

``dv/model/uc3_report.py`` rebuilds each window from the record. Its
graph has one edge per tap record. Its hardware placement is the row
lists as dsk_sched read them. Its context is the one that dsk_part had: a
carried row takes the cluster that the hardware gave its previous-window
row, a row whose directory lookup hit takes the returned cluster as its
affinity, and the room follows from the previous window's row lengths
per cluster and c_rows_cap. F_hw is the scorer of section 2.5 on the
hardware placement (each key at its best home), F_model the model's
unbudgeted refinement from the heaviest seed rows in that context
(``place_window``, ``seed="heaviest"``), and F_seed the objective of the
model's own seed, printed so that windows with F_model near zero or
dominated by the balance term of a heavy row are visible (DR-27). A
window meets the objective target when F_hw >= F_model - 0.1 x
abs(F_model). The balance target, busiest cluster at most 1.15 x the
mean load, applies where no row exceeds the mean load. The targets are
not rescored or waived for any window.

The report also fails on each of the following, because a partition
that cannot be rebuilt exactly must not be scored:

* a run without ``TB PASS``, or a record that is missing, unparsed or not
  closed at the end of the simulation
* a tap whose indices, rows or keys do not match the window's counts, a
  list entry never read, or a row in no list or in two
* a window that differs from the model's window split of section 2.4
  (nonzero count, row and key of every nonzero by first appearance,
  output keys and carried rows; ``--compare``)
* kept rows that are not exactly the rows left on their affinity at the
  head of each row list, or a leaving list that does not hold exactly
  the rows that left that cluster (partitioner notes, section 10)

The table lists the make targets.

.. list-table::
   :header-rows: 1

   * - Target
     - Runs
     - Fails on
   * - ``make uc3-report``
     - the three tensors, each reused when its ``sim.log`` holds
       ``TB PASS`` and its record is newer than the testbench, otherwise
       run again two at a time; the report goes to
       ``BUILD/uc3/report.txt`` and ``BUILD/uc3/report.json``
     - any window that misses either target, and every check above
   * - ``make uc3-check``
     - rows_light_k128, fp32_order3_c1_k512_recur and
       perf_zipf_full_600, all of the product CI subset, with the
       targets printed but not judged
     - every check above
   * - ``make uc3-idle``
     - heavy_row_window_k128 (section 6.5)
     - per-cluster counts that do not add up to ACTIVE, or whose sums
       differ from the counters read by the script

The make target of each tensor's run fails on its MAC-busy target on the
full and flat tensors (known issues), which does not stop the report.

The record adds no measurable time to a run. On perf_zipf_full_20k,
two runs with the record and two without, side by side in pairs, took
22.8 and 25.3 s and 22.3 and 27.3 s of user time, a spread set by the
load of the machine. A record of perf_zipf_full_200k holds 6.3 MB.

The table gives the result of ``make uc3-report`` on the product build
at the reset registers on commit 99cf13e, which reused the runs of
``make perf``. MAC busy, B_ROWS, MERGES and C_MOVE of the three runs are
the figures of section 9, and every element of C matches the model.

.. list-table::
   :header-rows: 1

   * - Tensor
     - Windows
     - Objective met
     - Worst gap (window: F_hw, F_model)
     - Balance met where it applies
     - Worst busiest over mean
   * - perf_zipf_full_200k
     - 269
     - 229
     - -0.973 (0: 0.8, 27.7)
     - none applies (a row above the mean load in every window)
     - none
   * - perf_zipf_flat_200k
     - 413
     - 310
     - -244.6 (79: -30.2, -0.12)
     - 306 of 398
     - 1.393 (window 93)
   * - perf_zipf_reuse_200k
     - 98
     - 97
     - -0.189 (0: -708.5, -596.1)
     - 98 of 98
     - 1.125 (window 60)

Every window of the three runs equals the model's window split, every
row list and leaving list agrees with the affinities, and the report
fails only on the targets. Refinement ends on the deadline (stop code 3)
in 269 full, 412 flat and 97 reuse windows and on no gain (code 2) in
the last window of the flat and reuse jobs. No window hands the lanes
over (code 4). Every window but four ends after one refinement round
(two passes): the last window of each job and reuse window 2, which
got two rounds. The first window of the job has a deadline of 0 and
gets only the floor round, and it misses the objective on all three
tensors.

The median gap is +0.057 on the full tensor, +0.477 on the flat and
-0.012 on the reuse tensor. On the flat tensor F_model lies within 20
objective units of zero in 60 of the 103 windows that miss, so a few
cut edges decide them (DR-27), and F_hw lies below F_seed, the objective
of the model's seed alone, in 16 windows. In the same context the
model's unbudgeted refinement itself exceeds 1.15 in 116 of the 398
flat windows where the balance target applies (worst 1.393), because
carried rows stay on their clusters at the reset PART_MOVE_COST and
balance weight. The hardware misses the balance target in 9 windows
where the model's refinement meets it. Both targets stand as the
requirements state them.

Before the read-port floor of the deadline, the look-ahead probe of
dsk_rowcache and the victim queue of dsk_sched, the same runs met the
objective in 232, 330 and 95 windows and the balance target in 295 of
the 398 flat (worst 1.367) and 97 of the 98 reuse windows (worst
1.152). Before the lead slack of the batch rule and the load-weighted
seed key rule they met the objective in 213, 197 and 96 windows and the
balance target in 281 flat (worst 1.503) and 98 reuse windows. Before
the partitioner's graph-copy overlap, DR-26 batch rule, seed key rule
and first-cluster deadline, the same runs met the objective in 193,
145 and 97 windows and the balance target in 204 of the 398 flat
windows (worst 1.575).

6.5 Idle time per cluster
-------------------------

``tb_idle_record``, bound to dsk_cmd, applies the counter rules of the
command unit notes (section 6) to ``cl_state`` of each cluster and
prints, per cluster, the cycles of ACTIVE in each state
(``IDLE_CLUSTER`` lines of ``sim.log``). ``make uc3-idle`` runs
heavy_row_window_k128 (section 5.9) and prints the table. It fails when
a cluster's states do not add up to ACTIVE, or when their sums over the
clusters differ from ACTIVE and the idle counters read by the script.
IDLE_WINDOW counts only cycles in which every cluster is empty, so it
is the same on every cluster. The clusters that finish a window before
the cluster of its heavy row count the wait as IDLE_TAIL.

The baseline was taken on the RTL before the deadline of section 9.1 of
the partitioner's notes, when the deadline of a window came from the
busiest cluster: ACTIVE 39,427 cycles, MAC busy 0.416, IDLE_WINDOW
2,474 on every cluster and IDLE_TAIL 10,133 to 16,062. The table gives
commit 99cf13e, where the deadline is taken from the first cluster to
run out of work: ACTIVE 27,930 cycles and MAC busy 0.587. IDLE_WINDOW
fell to 690 on every cluster, so no cluster's IDLE_WINDOW rose, and
IDLE_TAIL lies between 1,435 and 5,915. Before the lead slack and the
seed key weight of dsk_part the case gave ACTIVE 28,857, MAC busy 0.568
and IDLE_WINDOW 715, and before the victim queue of dsk_sched MAC busy
0.589 and IDLE_WINDOW 778.

.. list-table::
   :header-rows: 1

   * - Cluster
     - BUSY
     - IDLE_WINDOW
     - IDLE_TAIL
     - IDLE_BLINE
     - IDLE_HOLD
     - IDLE_DRAIN
     - IDLE_SLOT
   * - 0
     - 19,560
     - 690
     - 2,175
     - 2,223
     - 91
     - 3,172
     - 19
   * - 1
     - 13,608
     - 690
     - 5,558
     - 3,193
     - 218
     - 4,663
     - 0
   * - 2
     - 16,344
     - 690
     - 5,516
     - 2,596
     - 216
     - 2,568
     - 0
   * - 3
     - 16,312
     - 690
     - 3,298
     - 2,452
     - 228
     - 4,950
     - 0
   * - 4
     - 19,456
     - 690
     - 1,435
     - 2,014
     - 88
     - 4,247
     - 0
   * - 5
     - 16,248
     - 690
     - 3,314
     - 2,622
     - 142
     - 4,914
     - 0
   * - 6
     - 16,408
     - 690
     - 4,151
     - 2,315
     - 141
     - 4,225
     - 0
   * - 7
     - 13,136
     - 690
     - 5,915
     - 3,215
     - 314
     - 4,660
     - 0

In the baseline run the eight windows of the case met the objective
target (worst gap -0.056), the heavy row put every window above the
mean load on one cluster (busiest over mean 2.344), and the deadlines of
windows 1 to 7 were 4,430 to 4,478 cycles. The deadlines of the present
run pass the check of section 3.4, and its objective was not scored.

The same lines of the throughput tensors show where the cycles go. On
perf_zipf_full_200k the heaviest row of every window was a carried row
on cluster 0 in the recorded placement of an earlier RTL, where cluster
0 carried a median 1.42 times the mean load. On commit 99cf13e
(``make perf``) cluster 0 is busy in 277,824 of the 431,061 cycles of
ACTIVE, against 184,712 to 192,912 on the other clusters, which spend
most of the difference in IDLE_DRAIN.

7 Targets and measurement
=========================

The targets are those of the requirements. The table states how each is
measured and by which target of the Makefile.

.. list-table::
   :header-rows: 1

   * - Target
     - Figure
     - Measured as
     - Run
   * - Exactness
     - INT32 bit exact, float within the bound of section 2.3
     - every element of every case
     - ``make test`` (CI subset), ``make top-NAME`` (others)
   * - MAC busy
     - at least 0.65
     - LANE_BUSY / (ACTIVE x 16 x N_CLUSTERS) from the log
     - ``make top-perf_zipf_full_200k``, ``make top-perf_zipf_flat_200k``,
       ``make top-perf_zipf_reuse_200k``
   * - B reads
     - at most 1.15
     - B_ROWS over the model's sum of window distinct keys
     - same cases
   * - Partition
     - F_hw at least F_model - 0.1 x abs(F_model) per window
     - scorer of section 2.5 on the hardware's placement, every window of
       the top-level runs of the three throughput tensors (section 6.4)
     - ``make uc3-report``, with ``make test-part-uc3`` as the fast check
   * - Balance
     - busiest cluster at most 1.15 x mean load
     - per window where no row exceeds the mean, same runs
     - ``make uc3-report``, with ``make test-part-uc3`` as the fast check
   * - Error stop
     - issue stops within 2,000 cycles
     - ``expect_stop 2000`` at the AXI port and LANE_BUSY unchanged after
       2,100 cycles (decision 15), each cause at each phase of section 5.4
     - ``make top-NAME`` for the cases of section 5.4 (``abort_phase_merge``,
       ``slverr_wr_merge_phase_last``, ``index_err_phase_compute`` in CI)

The reduced throughput cases report MAC busy and B reads without judging
them, because the targets are stated for the full tensors. The three
200,000-nonzero tensors run outside CI, each with ``make top-NAME``, and
the checker asserts both targets on each.
For every throughput case the checker prints, from the counters read
after the job, MAC busy, read-port utilization (RD_BEATS / ACTIVE), the
five idle counters as fractions of ACTIVE x N_CLUSTERS, B_ROWS over
WIN_KEYS and over the model's window keys, MERGES, C_EVICT and C_MOVE,
and beside them the model's MAC-busy ceiling with its read beats, merge,
eviction, move and B-fetch estimate (section 6.1).

8 Coverage
==========

8.1 Lines and branches
----------------------

``make coverage`` runs the targets of ``make test`` once, on builds made
with Verilator's ``--coverage-line`` and ``--coverage-user`` in
``BUILD/coverage``, and then judges the data. The suite passes or fails
exactly as under ``make test``, and its logs go to the same folder. Every
simulation writes its points to ``BUILD/coverage/data/TARGET.dat``.
``dv/coverage/report.py`` drops the hierarchy from every point, so each
instance and each configuration of a source line count as one point,
merges the files with ``verilator_coverage --write`` and takes every figure
from the ``verilator_coverage`` summary, once for the RTL files of
``rtl/dsk_top.f`` together and once per file. Testbench files are not
counted. The annotated sources are written to
``BUILD/coverage/annotated``.

Verilator gives a line point to each block of statements and to each case
arm, and a branch point to each arm of an ``if`` (an implied ``else``
included) and of a conditional operator. The target is 90% of the line
points and 90% of the branch points of the RTL. The report fails below
either figure, when a target of the suite left no coverage file (the
known-issue tests excepted), when a line of a coverage file cannot be
parsed and when an exclusion no longer holds the text it names.

Exclusions are ``coverage_off`` lines of ``dv/coverage/exclude.vlt``,
which every coverage build reads. Each follows a comment that gives its
reason and, in quotes, a text that the first excluded line must hold.
The report drops the points of the excluded lines from the data as well,
so data built before a change of the file is judged by the current one.
The table lists the exclusions.

.. list-table::
   :header-rows: 1

   * - File
     - Excluded
     - Reason
   * - ``rtl/common/dsk_ram_1rw_macro.sv``,
       ``rtl/common/dsk_ram_1r1w_macro.sv``
     - function ``tile_kind``
     - evaluated for a localparam at elaboration, never during simulation
   * - ``rtl/cmd/dsk_cmd_decode.sv``
     - ``default`` arm of the ``state_r`` case
     - every state has its own arm and reset sets ``D_IDLE``, so only an
       illegal code would take it
   * - ``rtl/cmd/dsk_cmd.sv``
     - ``default`` arm of the ``state_r`` case of the job sequence
     - every state of ``job_state_e`` has its own arm and reset sets
       ``J_IDLE``, so only an illegal code would take it
   * - ``rtl/sched/dsk_sched.sv``
     - ``default`` arm of the ``state_r`` case
     - ``state_r`` has one bit and an arm for each of ``T_IDLE`` and
       ``T_BUSY``, so no code takes it
   * - ``rtl/sched/dsk_sched_cluster.sv``
     - ``default`` arm of the ``phase_r`` case
     - every state of ``phase_e`` has its own arm and reset sets
       ``P_IDLE``, so only an illegal code would take it
   * - ``rtl/part/dsk_part_stop.sv``
     - ``default`` arm of the ``phase_r`` case
     - every state of ``dsk_part_phase_e`` has its own arm and reset sets
       ``PH_IDLE``, so only an illegal code would take it
   * - ``rtl/part/dsk_part_out.sv``
     - ``default`` arm of the ``state_r`` case
     - ``state_r`` has two bits and an arm for each of its four codes, so
       no code takes it

No other state case of the RTL has a ``default`` arm that only an
illegal code reaches. The other ``default``
arms (format, request kind, decoder multiplier operands) are taken by
legal codes. In a simulation the ``default`` arm of a state case is
counted when the register starts at a random illegal code before reset,
so a count there does not show a legal path.

Verilator 5.052 does not count a line point for a block that ends in an
early ``return`` inside a function, and it counts the final ``return``
on every call. The RTL functions are therefore written with one
``return``.

8.2 Cover points
----------------

The cover points are cover properties of ``tb_cover`` (``dv/tb``), which
the top-level testbench instantiates in both builds. They watch the ports
and the nets of ``dsk_top`` between its units, and the window tracker of
``tb_cover`` rebuilds each window from the nonzeros that enter
``dsk_window`` and the nonzero count of its hand-over. The report prints a
line per point and fails when a point was not reached in any run, unless
the point is listed in ``COV_KNOWN_MISSES`` of the Makefile.
``dv/coverage/points.txt`` holds the labels and their meaning. The table
lists the cover points, their properties and the cases meant to reach
them.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Properties
     - Reached by
   * - every format with k where ceil(k x bytes / 64) changes (k = 15, 16, 17)
     - ``cp_k15_*``, ``cp_k16_*``, ``cp_k17_*``, one per format
     - matrix, sweep
   * - odd row degree in dot2 and dot4 modes with special B values
     - ``cp_dot2_odd_special``, ``cp_dot4_odd_special``
     - ``*_special_odd``
   * - window closes on NNZ, B-row capacity, C-row capacity, end of job
     - ``cp_close_nnz``, ``cp_close_bcap``, ``cp_close_ccap``, ``cp_close_end``
     - perf, ``*_k512_bcap``, ``*_k512_ccap``, every case
   * - row carried into the next window
     - ``cp_row_carried``
     - perf, ``*_recur``, matrix
   * - row recurring two windows later
     - ``cp_row_recur2``
     - ``fp32_order3_c1_k512_recur``, ``fp32_order3_c1_k16_recur_full``
   * - row above the mean load and above the balance cap
     - ``cp_row_above_mean``, ``cp_row_above_cap``
     - ``*_onerow``, ``*_heavyrows``
   * - key above WINDOW_NNZ / N_CLUSTERS (not expanded by the seed)
     - ``cp_key_above_share``
     - ``*_onekey``, perf
   * - every descriptor check detail, 1 to 10
     - ``cp_desc_*``, one per detail
     - ``desc_err_*``
   * - every error cause and read and write stream detail, SLVERR and DECERR
     - ``cp_cause_index``, ``cp_rderr_*``, ``cp_wrerr_*``,
       ``cp_cause_abort``, ``cp_resp_slverr``, ``cp_resp_decerr``
     - ``index_err_*``, ``slverr_*``, ``decerr_*``, ``abort_*``
   * - zero-nonzero job, back-to-back jobs, ring wrap, ring above 4 GiB
     - ``cp_job_zero_nnz``, ``cp_job_back_to_back``, ``cp_ring_wrap``,
       ``cp_ring_above_4g``
     - ``ring_*``
   * - reset under traffic and a CSR access in the first cycle after reset
     - ``cp_reset_traffic``, ``cp_csr_first_cycle``
     - ``reset_traffic``, ``csr_reset_values``
   * - 48-bit keys and extent products above 2^32
     - ``cp_key_above_32``, ``cp_key_bit_47``
     - ``*_bigext`` and ``*_maxidx``, ``fp16_order3_c0_k16_maxidx`` for bit 47
   * - each error cause and abort at fill, partition, compute, merges in
       flight and the last merge, at full backpressure
     - ``cp_stop_fill``, ``cp_stop_partition``, ``cp_stop_compute``,
       ``cp_stop_merge``
     - ``*_phase_*`` (section 5.4)
   * - reset at each phase, with the memory behind the isolator
     - ``cp_reset_fill``, ``cp_reset_partition``, ``cp_reset_compute``,
       ``cp_reset_merge``
     - ``reset_phase_*``
   * - abort, reset, stop or flush while dsk_part holds a window behind
       the lanes, and while the lanes refine
     - ``cp_part_stop_held``, ``cp_part_flush_held``,
       ``cp_part_reset_held``, ``cp_part_event_held_refining``
     - ``abort_phase_held``, ``reset_phase_held`` and the phase cases
   * - abort during the status write, with and without an earlier cause
     - ``cp_abort_status``, ``cp_abort_status_cause``
     - ``abort_status_write_*``
   * - error registers over consecutive failing jobs and cleared at the
       next job
     - ``cp_err_two_jobs``, ``cp_err_cleared``
     - ``err_regs_sequence``
   * - row evicted and touched again in the next window, row found
       resident at fill and evicted before its walk
     - ``cp_evict_return``
     - ``resident_evict_return_*``
   * - carried row moved to another cluster, no later slot demand on the
       old cluster
     - ``cp_row_moved``
     - ``resident_moved_row`` (C_MOVE reported)
   * - carried and resident rows moved in most windows, C_MOVE required
       where the model predicts the placement (decision 17)
     - ``cp_row_moved``
     - ``move_*`` (section 5.6)
   * - row moved back to the cluster it left one window before
     - ``cp_row_moved``
     - ``move_fp32_k511_ccap_bounce_*``, ``move_fp32_k511_ccap_slowmem_seed1``
   * - moves in windows closing on C-row and B-row capacity in one job,
       and moves with evictions
     - ``cp_row_moved``
     - ``move_fp32_k511_mixed_lowbal_*``, ``move_fp32_k497_ccap_evict_*``
   * - PART_MOVE_COST 0 with low and high LAMBDA_B, a low PART_CAP, and
       PART_BUDGET 0 and at its reset value
     - ``cp_row_moved``
     - ``move_*`` (section 5.6)
   * - k = 1 with two compute-side windows of distinct rows in every slot
     - ``cp_k1_two_windows``
     - ``resident_own_rows_k1``
   * - merges of one row reach memory in window order
     - ``cp_merge_in_order``
     - traced cases of section 5.5

Some properties are weaker than their cover point, because the port and
the nets between units do not show the whole situation. A job with
NNZ = 0 passes its checks and writes its status with no job start
(interface specification, section 4.2), so ``cp_job_zero_nnz`` sees it
as a status write with no cause and no job start since the previous
status write. The phase
properties take the phase from the first window hand-over, the first
operation and the first merge write of the job. They do not separate the
last merge from the merges in flight and do not look at the memory
model's backpressure. ``cp_evict_return`` sees a row drained in one window
and operated on in the next, and no property sees a row found resident at
fill and evicted before its walk, or the slot demand on the old cluster
after a move. ``cp_k1_two_windows`` sees a cluster of a k = 1 job take
operations of a second window, and not that every slot holds rows of two
windows. ``cp_merge_in_order`` sees a row drained again in a later window,
while the order in memory is checked by the checker of section 3.

8.3 Results
-----------

The figures below come from one run of ``make coverage`` with JOBS=2,
pinned to two cores, in a fresh clone of the tree before the latest
dsk_part and dsk_sched changes. The ``make test`` suite passed on the
coverage builds (140 targets pass, and the two known-issue tests fail as
listed), and the report read 129 coverage files and passed. The table
gives the line and branch points per unit, summed over the unit's files
from the per-file figures of the report, with the four exclusions that
the file held then.

.. list-table::
   :header-rows: 1

   * - Unit
     - Line points
     - Branch points
   * - dsk_cmd
     - 147 of 147 (100%)
     - 201 of 202 (99.5%)
   * - dsk_axi
     - 39 of 39 (100%)
     - 88 of 88 (100%)
   * - dsk_coord
     - 53 of 53 (100%)
     - 64 of 64 (100%)
   * - dsk_window
     - 60 of 60 (100%)
     - 100 of 100 (100%)
   * - dsk_part
     - 223 of 225 (99.1%)
     - 356 of 360 (98.9%)
   * - dsk_sched
     - 130 of 132 (98.5%)
     - 214 of 214 (100%)
   * - dsk_rowcache
     - 104 of 104 (100%)
     - 166 of 166 (100%)
   * - dsk_pe
     - 121 of 121 (100%)
     - 182 of 182 (100%)
   * - dsk_acc
     - 56 of 56 (100%)
     - 78 of 78 (100%)
   * - dsk_wb
     - 57 of 57 (100%)
     - 125 of 128 (97.7%)
   * - common blocks and ``dsk_top``
     - 38 of 38 (100%)
     - 70 of 70 (100%)
   * - whole RTL (target 90%)
     - 1,028 of 1,032 (99.6%)
     - 1,644 of 1,652 (99.5%)

The four line points that the run missed are the ``default`` arms of the
state cases of ``dsk_sched``, ``dsk_sched_cluster``, ``dsk_part`` and
``dsk_part_out``. They are now excluded (section 8.1), and
``make coverage-report`` on the same data with those four exclusions
added gives 1,028 of 1,028 line points. The eight branch points that
the run missed are listed below. None is excluded.

* The ``else`` of the byte-0 strobe test in the CTRL arm of the CSR
  write decoder of ``dsk_cmd``. No test writes CTRL with byte 0 disabled.
* The ``if`` arms of the three early returns of the ``beats`` function of
  ``dsk_part_build``. They run, but Verilator does not count a block
  that ends in an early ``return`` (section 8.1), and this function
  still has four.
* The saturation of ``elapsed_r`` in ``dsk_part``, which no window keeps
  open long enough to reach.
* The disabled branch of the three ``i_en`` stages of ``dsk_wb_fadd``.

The holes of earlier runs are closed as follows, each seen in the data of
this run.

* The ``take_fetch_fallback`` cause of ``dsk_cmd`` is taken once by
  ``make test-cmd``, with a descriptor beat that carries ``err`` while
  the master sends no report.
* The three arms of ``row_ready`` in ``dsk_rowcache_port`` and the pointer
  wrap of ``ptr_inc`` in ``dsk_fifo``, which earlier ended in early
  returns that Verilator did not count, are reached since both functions
  have one ``return``.
* The ``err_hit`` branch of the index-error capture of ``dsk_coord``
  cannot be reached, because a nonzero reaches the key-forming check no
  earlier than one cycle after the arrival check has reported its index
  (dsk_coord notes, section 5). The branch was removed, the key-forming
  check still drops the nonzero, and ``a_range_on_arrival`` asserts that
  ``err_hit`` comes only after the report.

All 73 cover points were reached. An earlier run missed three of them
for the reasons below, and each has been fixed.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Why it missed
     - Fix
   * - ``cp_job_zero_nnz``
     - the property waited for ``job_start`` with NNZ = 0, which never
       comes, because a job with NNZ = 0 writes its status without a
       job start
     - the property looks for a clean status write with no job start
       since the previous one
   * - ``cp_key_bit_47``
     - fp16_order3_c0_k16_maxidx had free extents 2^32 - 2^16 + 1 and 3,
       so its largest output key was below 2^34, and the ``*_bigext``
       cases stay below 2^43
     - the free extents are now 2^32 - 2^16 + 1 and 2^16 - 1, so P_f is
       2^48 - 2^33 + 2^17 - 1 and the key of the top indices has bit 47
       set
   * - ``cp_reset_partition``
     - reset_phase_partition reset the block 8 cycles after the value
       beat of the first nonzero of window 1, which is read ahead and
       arrives while window 0 still fills, so the reset fell in fill
     - the reset now follows the read request of the value burst 512
       nonzeros further on, which the stream can issue only after the
       first nonzero of window 1 has joined and closed window 0
       (section 4, decision 14)

The three cases were run on the product coverage build
(``make top-ring_zero_nnz COVERAGE=1``,
``make top-fp16_order3_c0_k16_maxidx COVERAGE=1`` and
``make top-reset_phase_partition COVERAGE=1``), and each passes.
``dv/coverage/report.py``, given their three coverage files, reports
``cp_job_zero_nnz`` hit once, ``cp_key_bit_47`` 75 times and
``cp_reset_partition`` once, and ``COV_KNOWN_MISSES`` is empty. On the
same build the two cases as they were before the fix reach
``cp_reset_fill`` instead of ``cp_reset_partition``, and
``cp_key_above_32`` but not ``cp_key_bit_47``.

Fifteen generated cases outside the CI subset
(``TOP_COVER_CASES`` of ``dv/tb/top.mk``: the k = 15, 16 and 17 sweeps
that the subset lacks, ``decerr_rd_row``, ``ring_wrap_66``,
``fp16_order3_c0_k16_maxidx``, ``reset_phase_partition``,
``reset_phase_merge`` and ``abort_status_write_failed``) were added to
``make test`` for the cover points.

9 Status and open items
=======================

The model self-test (``selftest.py``) runs 124 unit checks and then one
check per case: format decoding of every 8-bit and 16-bit code and
200,000 FP32 codes against an independent bit-field decoder, with round
trips through ml-dtypes; keys of 300 random jobs against
``numpy.ravel_multi_index``; descriptor layout and each descriptor
check; the bound, including a planted error one ulp beyond it on either
side; expected C against per-element ``math.fsum`` sums; window closes
on a hand example; the partition scorer on a hand-computed example; the
partition model on hand-computed seeds, affinities, row room and lists,
on disjoint components whose optimum is known (confirmed by brute force
where small), on the gain of a row move against a recomputed objective,
on refinement ending where no move of the partitioner's rules gains, and
through its command line; the traffic model on hand victim sequences,
the baseline merge count, a fully resident job and the reuse-heavy
tensor rule; and the checker on
correctly rounded dumps made by the model, with planted errors (one ulp
beyond the bound, an INT32 element off by one, a guard word, a status
word, a descriptor byte, a finite value where NaN or infinity is
expected, a wrong counter, a missing log, a missing dump, a dot2
lane that pads an odd row with 0 x infinity, RD_BEATS and IDLE_WINDOW
read as zero, a merge of an earlier window written after the whole
sum, C_MOVE read as zero where a move is required, above its bound and
different from an exact prediction of no move, and MERGES one above the
rows left at the end of a job). The per-case checks build
each CI case (every case with ``--all-cases``) and require the checker
to pass it on model-made dumps. The last run passed 188 checks by
default.

The CI subset and the other cases of sections 5.4 and 5.5 and the
throughput tensors were run against the RTL in the product build, and
the CI subset of the two-cluster build in that build, one case at a
time (generate, simulate, check, as ``make top-NAME`` does). The other
generated cases were not rerun after the model changes of this
revision. The table gives the results.

.. list-table::
   :header-rows: 1

   * - Cases
     - Build
     - Result
   * - CI subset of section 5.7 (20 cases)
     - two-cluster
     - all pass
   * - CI subset (60 cases) and the rest of sections 5.4 and 5.5
       (24 cases)
     - product
     - all pass
   * - index_err_phase_compute, index_err_phase_merge
     - product
     - pass since indices are checked on arrival. Before that change
       issue continued 3,469 and 4,454 cycles after the line with the
       bad index arrived (limit 2,000).
   * - perf_zipf_full_200k, perf_zipf_flat_200k, perf_zipf_reuse_200k
     - product
     - C and counters pass. MAC busy misses 0.65 on the full and flat
       tensors and meets it on the reuse tensor (table below). B reads
       meet 1.15 on all three. Known issue.
   * - section 5.10 (25 cases, ``make top-NAME`` and ``make
       top-small-NAME``)
     - both
     - Written from the specification. On the tree before the key index
       fix, level8_fp32_k64_w12 (both builds), level8_fp32_k512_w24 and
       level8_fp32_k512_slowmem_w40 (two clusters), and
       level7_int8_k200_w20 (product) stopped on the key index assertion
       ``a_lk_one_hit`` of dsk_sched, which then also held in cycles with
       no lookup. With the assertion held in lookup cycles, the three
       two-cluster cases pass (``make top-small-NAME``), and the CI subsets
       run the cases marked for them. The other cases were last run on the
       tree before that fix (24 of 25 two-cluster and 22 of 25 product
       cases passed, the misses on that assertion)

Every generated case was then run on the current RTL, two at a time,
by ``make top-small-all`` and by the runner of ``make top-all`` with the
cases outside the CI subset first. In the two-cluster build 316 of the
317 cases run passed at once, and fp32_order3_c0_k16_heavyrows, which
could not be generated for 512-nonzero windows, passes since its rows
are sized from the configuration. In the product build 291 of the 320
cases ran and passed, every case outside the CI subset and the cover
cases among them. The 200,000-nonzero tensors were not run in either
build, nor 26 cases of the product CI subset, which ``make test`` runs.

The port rules of section 3.2 were then run on the top-level targets of
``make test``, one case at a time with ``scripts/run_tests.sh``. In the
product build the 80 cases of ``--list --ci``, the 16 cover cases and
the 11 hand-written cases passed (107 of 107), and in the two-cluster
build the 41 cases of ``--list --ci --small`` and the 11 hand-written
cases (52 of 52). No case broke a rule. The rules checked 216 jobs,
192,430 C write beats, 193,013 C lines read and 212 status writes in the
product build, and 47 jobs, 101,264 beats, 101,424 lines read and 47
status writes in the two-cluster build. ``make tb-rules-selftest`` passed
its 15 scenarios of planted port traffic, in which each rule fires and
legal traffic passes. Outside the CI subsets, level8_fp32_k512_wrdelay_w16
and level6_int8_k128_wrdelay_w20 (both builds), hot_rows_k128_slowmem and
long_short_k128_slowmem, and 26 error, abort and reset cases of the
product build (decerr_wr_merge, abort_traffic_full, the abort, stream
error, index error and reset phase cases not in CI, desc_err_phase_fetch,
abort_win_ctrl_level8 and the five release cases) passed with the rules
too. The other generated cases have not been run with the port rules.

The table lists the figures of the throughput tensors (``make perf``,
which runs ``make top-perf_zipf_*_200k``, product build, reset
registers) on commit 99cf13e. On the RTL with the parking queue of each
cluster, the two-key key list, the use-class victim orders and the
registered ports of the row-cache slot manager, before the partitioner's
graph-copy overlap, deadline and pass rework, MAC busy was 0.471, 0.295
and 0.855.

.. list-table::
   :header-rows: 1

   * - Figure
     - full
     - flat
     - reuse
   * - MAC busy (target 0.65)
     - 0.464
     - 0.287
     - 0.925
   * - Model read-port ceiling
     - 0.477
     - 0.336
     - 1.0
   * - B_ROWS over window keys (target 1.15)
     - 0.288
     - 0.245
     - 0.023
   * - B_ROWS, model B fetches
     - 12,977, 13,139
     - 12,648, 12,684
     - 512, 512
   * - Read port, beats per cycle
     - 0.970
     - 0.871
     - 0.354
   * - IDLE_WINDOW, TAIL, BLINE, HOLD, DRAIN, SLOT
     - 0.002, 0.021, 0.134, 0.007, 0.368, 0.005
     - 0.001, 0.090, 0.092, 0.004, 0.510, 0.015
     - 0.003, 0.014, 0.049, 0.000, 0.010, 0.000
   * - IDLE_WINDOW on every cluster, cycles
     - 670
     - 678
     - 691
   * - MERGES, C_EVICT, C_MOVE
     - 31,486, 30,296, 683
     - 55,271, 53,793, 967
     - 1,237, 4, 977
   * - Model merges, evictions, moves
     - 31,480, 30,676, 335
     - 53,817, 52,903, 402
     - 1,790, 0, 1,534

C merges are 0.02% and 2.7% above the model on the full and flat
tensors. On the reuse tensor four rows are evicted, and the difference
in merges follows the difference in moved rows, because the hardware's
refinement stops at each window's deadline (known issues).

The table below was measured with the earlier rule of decision 17,
which judged windows by a cycle estimate of the sequential placer, and
the two-cluster figures of the first rows no longer hold. Under the
present rule, only the moved-row cases of the two-cluster CI subset,
move_fp32_k511_ccap_lowcap_seed1 and move_fp32_k511_ccap_budget0_seed1
were run again (partitioner notes, section 13). With the earlier rule
the moved-row cases of section 5.6 were run, all 31 in both builds, one
case at a time (``make top-NAME`` and ``make top-small-NAME``), and all
passed: C, the untouched memory, the counters, the merge order of the
traced rows and the C_MOVE rule of decision 17. The table gives C_MOVE,
the model's moves and the moves it predicts (exactly predicted windows
plus settled moves, or "bound" where only the bound applies), and the
wall time of the make target (generate, simulate, check) with up to two
simulations sharing the machine.

.. list-table::
   :header-rows: 1

   * - Case
     - Two-cluster: C_MOVE, model, predicted
     - Time (s)
     - Product: C_MOVE, model, predicted
     - Time (s)
   * - move_fp32_k511_ccap_lowbal_seed1
     - 52, 52, 52
     - 12
     - 210, 187, 21
     - 40
   * - move_fp32_k511_ccap_lowbal_seed2
     - 51, 51, 51
     - 11
     - 187, 192, 23
     - 32
   * - move_fp32_k511_ccap_lowbal_seed3
     - 32, 32, 32
     - 12
     - 184, 186, 30
     - 39
   * - move_fp32_k511_ccap_highbal_seed1
     - 23, 23, 23
     - 12
     - 87, 149, 10
     - 45
   * - move_fp32_k511_ccap_highbal_seed2
     - 26, 26, 26
     - 11
     - 101, 152, 9
     - 47
   * - move_fp32_k511_ccap_lowcap_seed1
     - 0, 0, 0
     - 12
     - 0, 0, 0
     - 49
   * - move_fp32_k511_bcap_lowbal_seed1
     - 15, 15, 15
     - 16
     - 102, 98, 16
     - 51
   * - move_fp32_k511_bcap_lowbal_seed2
     - 11, 11, 11
     - 17
     - 84, 88, 14
     - 34
   * - move_fp32_k511_mixed_lowbal_seed1
     - 28, 28, 23
     - 22
     - 167, 192, 19
     - 59
   * - move_fp32_k511_mixed_lowbal_seed2
     - 39, 40, 14
     - 15
     - 177, 188, 21
     - 73
   * - move_fp32_k511_ccap_bounce_seed1
     - 38, 38, 38
     - 11
     - 220, 220, 29
     - 50
   * - move_fp32_k511_ccap_bounce_seed2
     - 32, 32, 32
     - 16
     - 199, 206, 25
     - 51
   * - move_fp32_k511_ccap_slowmem_seed1
     - 45, 45, 45
     - 13
     - 195, 205, 32
     - 49
   * - move_fp32_k511_ccap_budget0_seed1
     - 0, 0, 0
     - 15
     - 0, 0, 0
     - 30
   * - move_fp32_k511_ccap_regwrites_seed1
     - 26, 0, bound
     - 16
     - 201, 0, bound
     - 48
   * - move_fp32_k511_ccap_regwrites_seed2
     - 24, 0, bound
     - 18
     - 59, 0, bound
     - 46
   * - move_fp32_k511_ccap_yield_seed1
     - 47, 47, bound
     - 21
     - 195, 213, bound
     - 24
   * - move_fp32_k497_ccap_evict_seed1
     - 20, 20, 11
     - 14
     - 115, 101, 15
     - 51
   * - move_fp32_k497_ccap_evict_seed2
     - 26, 26, 14
     - 14
     - 98, 90, 13
     - 47
   * - move_fp32_k511_ccap_resetregs_seed1
     - 7, 12, 3
     - 12
     - 30, 145, 0
     - 34
   * - move_fp32_k511_ccap_resetregs_seed2
     - 6, 18, 2
     - 12
     - 22, 142, 0
     - 31
   * - move_bf16_k383_bcap_lowbal_seed1
     - 2, 2, 0
     - 17
     - 0, 50, 0
     - 26
   * - move_bf16_k383_bcap_lowbal_seed2
     - 2, 2, 0
     - 22
     - 0, 36, 0
     - 16
   * - move_fp16_k129_ccap_highbal_seed1
     - 7, 58, 1
     - 11
     - 0, 361, 0
     - 12
   * - move_fp16_k129_ccap_highbal_seed2
     - 13, 68, 0
     - 12
     - 0, 370, 0
     - 13
   * - move_e4m3_k33_ccap_lowbal_seed1
     - 0, 202, 0
     - 11
     - 0, 1184, 0
     - 21
   * - move_e4m3_k33_ccap_lowbal_seed2
     - 0, 181, 0
     - 9
     - 0, 1441, 0
     - 26
   * - move_e5m2_k511_ccap_lowbal_seed1
     - 25, 25, 25
     - 13
     - 55, 117, 0
     - 13
   * - move_e5m2_k511_ccap_lowbal_seed2
     - 26, 26, 26
     - 11
     - 52, 117, 0
     - 13
   * - move_int8_k255_ccap_highbal_seed1
     - 0, 33, 0
     - 11
     - 0, 195, 0
     - 10
   * - move_int8_k255_ccap_highbal_seed2
     - 0, 17, 0
     - 11
     - 0, 217, 0
     - 11

Five further seed names (seed4 to seed8) of move_fp32_k511_ccap_lowbal,
_ccap_bounce, _mixed_lowbal, _bcap_lowbal, move_fp32_k497_ccap_evict and
move_e5m2_k511_ccap_lowbal in the two-cluster build, and three (seed4 to
seed6) of the first three and the evicting family in the product build,
were run once from the same generator and all passed. They are not in
the case list.

Under the earlier rule, in the product build the deadline cut the
refinement of every window after the first in the FP32 families at k =
511 that move rows, so
C_MOVE there was checked against the settled moves of the second window.
Only move_fp32_k511_ccap_lowcap_seed1 and move_fp32_k511_ccap_budget0_seed1,
where nothing moved, were exactly predicted in every window. In the other
families no window was exactly predicted in the product build (PART_BUDGET
at its reset value in move_fp32_k511_ccap_resetregs, a shorter deadline
for dot2 and dot4 formats and smaller k elsewhere), and C_MOVE was
reported. The product build was not rerun under the present rule. The families at k of 383 or less in the product build
(BF16, FP16, E4M3, INT8) and at k = 255 or less in the two-cluster build
(E4M3, INT8) read C_MOVE 0 where the model moves 17 to 1,441 rows: the
seed is cut and refinement gets no cycles (partitioner notes, section
13), so their move path is not exercised by these cases.

The items below are not covered yet or are known issues.

* The model's own partition misses the balance target on the flat tensor
  at the reset registers in 76 of the 398 windows where it applies
  (busiest over mean up to 1.36). In those windows most of the busiest
  cluster's load is carried rows, which the load step places whatever
  the load, and the balance gain of moving one rarely exceeds
  PART_MOVE_COST plus its cut. The target stands.
* The full and flat tensors have MAC-busy ceilings of 0.478 and 0.337
  in the traffic model (section 6.1), so they cannot meet 0.65 at one
  read beat per cycle under any victim order measured. The target
  stands and is reported for all three tensors.
* The partition and balance targets are missed at the top level
  (``make uc3-report`` on commit 99cf13e, section 6.4). The objective is
  met in 229 of 269 full, 310 of 413 flat and 97 of 98 reuse windows,
  and the balance in 306 of the 398 flat (worst 1.393) and 98 of the 98
  reuse windows where it applies. The unit testbench's sample misses
  them as well (``make test-part-uc3``, a known-issue test, on the same
  commit): the objective is met in 28 of 34 windows, the balance in all
  22 where it applies, and the balance in 1 of the six DR-20 windows
  (worst 1.180). Without a deadline or a budget
  the unit's passes would meet the objective against the model in only
  18 of the 34 sample windows (section 6.3).
* The model still takes its seed rows by position by default.
  ``place_window(..., seed="heaviest")`` takes them as the lane-parallel
  partitioner does and is the F_model of the unit testbench. The
  top-level cases and the traffic model were not rerun with it.
* The top-level model follows the unit's passes, but a window that is
  not the first or last of its job and whose stop points give different
  placements is not exactly predicted (decision 17), because the model
  does not time the hand-over. In the two-cluster build
  move_fp32_k511_ccap_lowcap_seed1 and move_fp32_k511_ccap_budget0_seed1
  are exactly predicted, while the three moved-row cases of the CI subset
  are checked against the bounds only. The other cases of section 5.6
  were not regenerated under this rule.
* The stop of a window by the deadline, the hand-over or YIELD depends on
  cycle counts, which the reference does not model. For those codes the
  reference follows the seed levels and refinement passes that the unit
  reports and checks only that budget and no gain did not hold earlier.
* The issue stop of the phase cases is measured from a trigger the
  testbench sees at the port (decision 15). Which internal event a
  phase corresponds to is inferred from port traffic (decision 14), and
  an out-of-range index or a stream error placed by address can reach
  the block before its phase on a different implementation, in which
  case ``expect_armed`` or the phase wait fails and names the trigger
  cycle.
* Whether a row was moved between clusters, and which rows were evicted,
  is not visible at the port. resident_moved_row reports C_MOVE and
  does not require it. The cases of section 5.6 check C_MOVE against
  the model only as decision 17 allows.
* Window counters are not compared when a window closes on a full hash
  set (decision 5).
* Values are compared in the dumped regions only. B and the arrays are
  dumped only when small (B up to 256 KiB whole or 16,384 lines of
  rows, arrays up to 256 KiB), and the checker prints a note when B is
  skipped. A write outside the job's C rows and status word fails the
  address rule of section 3.2 wherever it lands.
* Reads are checked for their order against writes (section 3.2) but
  not for their address, so a read outside the job's arrays, B rows and
  C rows is not seen.
* Not exercised: CSR byte strobes, a CSR read and write in one cycle,
  an interrupt bit set in the cycle of its clearing write, and causes
  that arise in the same cycle (interface specification, section 7.1),
  because the testbench's AXI4-Lite master runs one access at a time
  and a script cannot place an event in a given cycle. ENABLE cleared
  during a job, RING_HEAD written during a job, reset during the INIT
  sweep and an error during the status write of an aborted job are
  exercised by the cases of section 5.9.
* PART register writes during a job and PART_CTRL.YIELD
  are exercised by move_fp32_k511_ccap_regwrites_* and
  move_fp32_k511_ccap_yield_seed1 (section 5.6), where the window that
  each write reaches first and the refinement cycles that YIELD removes
  are not checked.

10 Gate-level checks
====================

Two checks run on the synthesized netlists of the two-cluster,
512-nonzero configuration, as ``make synth-UNIT SYNTH_CONFIG=layout``
writes them to the build folder. They are not part of CI. A unit whose
netlist is missing, or a missing simulator, fails the check.

10.1 Reset from X
-----------------

``make gls-reset`` simulates each unit netlist in Icarus Verilog with the
platform's ASAP7 RVT cell models, which are UDP tables without delays, and
with the fakeram and fakeregfile models of ``rtl/common``. The testbench
of each unit is written by ``syn/gls/gls_reset_tb.py`` from the port list
of the netlist. Nothing has an initial value, so every flop and RAM word
starts at X. The clock runs at 333 MHz. Reset is held low for 16 rising
edges, and the unit then runs 4,500 cycles, past the 4,200-cycle bound on
STATUS.INIT, so the table sweeps after reset are inside the check. Every
input stays at its idle value throughout: ready inputs and idle flags at
1, every other input at 0. ``make gls-reset`` runs JOBS units at a time,
each in its own Icarus process, and prints the output of each unit in
list order when all have ended.

Outputs are classed by name. An output is a control output when a word of
its name after ``o_`` (split at the underscores) is valid, ready, en,
irq, idle, done, start, active, stop, flush, hold, waiting, busy or state,
or ends in valid or ready (awready, rvalid). The performance outputs
(``o_perf_*``) are control outputs too, because the counters add them
every cycle without a qualifier. Every other output is a data output.

A unit passes when no bit of a control output is X or Z at any falling
edge from the last reset cycle to the end of the run. The log also gives,
per control output, the bits that were X before the first edge, the reset
edge after which it stayed known, and its final value, and per data
output the number of cycles with an X bit. Data outputs do not fail the
check, because a payload may stay X while its valid is low.

dsk_pe_lane is not run on its own. It has no reset and no control output,
and its 16 copies are inside the dsk_pe_cluster netlist.

10.2 Top-level case on a netlist
--------------------------------

``make gls-top GLS_UNIT=UNIT`` builds the two-cluster top-level testbench
in Verilator with the layout-configuration netlist of one unit in place of
its RTL, runs one generated case (``GLS_TOP_CASE``, fp32_order2_c0_k1_cin
unless set) and checks it with the model's checker. GLS_UNIT is dsk_cmd
unless set. The rest of the top level is RTL, built as the two-cluster
testbench is, except that the C++ is compiled without optimization
(``GLS_TOP_OPT``), because the cases are short. ``make gls-top-cases``
runs the hand-written cases of ``tests/cases`` on the same build, with the
pass rule of the RTL runs. Among them, csr_reset_values reads the CSR
reset values and csr_first_cycle makes CSR accesses in the first cycle
after each of several resets.

The netlist is the one of ``make synth-UNIT SYNTH_CONFIG=layout``, which
the target runs first when it is missing. ``syn/gls/gls_wrap.py`` renames
every module of the netlist, the top to UNIT_netlist and the submodules of
a hierarchical netlist (dsk_sched, dsk_acc) to UNIT_netlist_NAME, so none
can clash with an RTL module. It then writes a shell into the build folder
that carries the module name and the header of the RTL (packages,
parameters and ports) and connects every port by name to the netlist.
Synthesis flattens packed struct and packed array ports into vectors of
the same width, which connect directly, and enum outputs are cast. The
script fails when the port names or directions of the RTL and the netlist
differ, and the build fails on a width warning at the shell. The shell
stops elaboration when a parameter differs from the value that
``syn/pnr/config.mk`` gave synthesis, or, for a parameter not set there,
from its RTL default. The netlist instantiates the fakeram and fakeregfile
macros directly, and they are simulated by the models of ``rtl/common``,
which the top-level file list already holds. The build leaves out only the
source file of the replaced module, so the unit's submodules stay in the
list without being elaborated.

The netlist of dsk_pe is that of its cluster (``GLS_UNIT=dsk_pe``). Both
instances of dsk_pe_cluster take the dsk_pe_cluster netlist, which holds
its 16 lanes, and the counter sums of dsk_pe itself stay RTL, because
dsk_pe is not synthesized as a unit. ``GLS_UNIT=dsk_pe_lane`` puts the
lane netlist in place of each of the 32 lanes instead, inside the
hierarchical block that the lane is compiled as. Neither module has a
parameter, so their layout and product netlists are the same.

The testbench reads a few names inside units. The shell of dsk_cmd ties
the three error registers that cover points read (err_cause_r,
err_detail_r and err_resp_r) to no error, and the build of dsk_pe leaves
out the head-of-line report of ``tb_hol_check``, which reads the queue of
dsk_pe_cluster (define GLS_NETLIST_dsk_pe_cluster). The bound checkers
of dsk_sched and dsk_coord read ports only and bind to the shell.

The gates are simulated by the platform's ASAP7 RVT cell models, whose
UDP tables Verilator accepts while ignoring their specify blocks (zero
delays and timing checks). The only flop cell of the netlists,
DFFHQx4_ASAP7_75t_R, is taken from ``syn/gls/cells_seq.sv`` instead, a
model with a nonblocking update. The platform's flop is a UDP table
clocked through the delayed clock of its $setuphold, and in the full
top-level build Verilator let readers on the same clock edge see its new
output. Small tests of the same cells kept their cycle, so the fault needs
the full netlist. The Icarus checks keep the platform's flop. Verilator
has two states, so this check does not see X, and flops start at random
values as in the RTL builds. The assertions inside the replaced unit are not in the
netlist, while those of the other units and the AXI and AXI4-Lite
checkers of the testbench still run.

With ``GLS_SHADOW=1`` the build also holds the RTL of the unit, renamed
UNIT_rtl, driven by the same inputs as the netlist. Each output that
differs from the RTL copy after reset is printed (``GLS SHADOW``) in a
cycle where either side changes, so a payload that differs while its
valid is low is not reported, and nothing fails on it. The shell also
writes every input and both sets of outputs per cycle to ``trace.txt`` in
the case folder. ``make gls-replay GLS_UNIT=UNIT GLS_SHADOW=1`` then
drives the netlist in Icarus from that trace (testbench written by
``syn/gls/gls_replay.py``) and fails when a known output bit differs from
the RTL copy. Differences from the netlist under Verilator are printed
only.

The table lists the runs of ``make gls-top GLS_UNIT=UNIT`` on a tree
whose ``rtl/`` (tree c6f5895) is that of commit dcf801d. Every netlist was
written from it in the same build folder by ``make synth-UNIT
SYNTH_CONFIG=layout``, one synthesis at a time, and the cell counts and
slacks are those of its synthesis report (slow corner, 3.0 ns, with the
port budgets before the present SDC, which gave unit outputs until
2,100 ps). dsk_part
is being reworked, and its netlist is of the RTL named here. The
testbenches were built one at a time with JOBS=2 while other jobs kept
the eight cores at a load average of 6 to 21. Build figures are the wall
time of Verilator and of the C++ compile (without optimization) and the
largest process of the two (GNU time). Run times are of the simulation
alone. Every unit runs the same two cases: fp32_order2_c0_k1_cin
and hot_rows_k128, which holds six windows of 1,536 nonzeros at k = 128
with hot rows carried from window to window (section 5.9), so it works
every unit of the path.

.. list-table::
   :header-rows: 1

   * - Unit
     - Netlist
     - Build
     - fp32_order2_c0_k1_cin
     - hot_rows_k128
   * - dsk_cmd
     - 42,713 cells, no macro, +901 ps
     - 90 s and 47 s, 0.9 GB
     - passes, 39 C elements, 3 s
     - passes, 46,592 C elements, 7 s
   * - dsk_axi
     - 95,056 cells, 10 macros, +1,280 ps
     - 364 s and 51 s, 1.8 GB
     - passes, 39 C elements, 5 s
     - passes, 46,592 C elements, 10 s
   * - dsk_coord
     - 97,776 cells, 84 macros, +705 ps
     - 195 s and 75 s, 2.1 GB
     - passes, 39 C elements, 4 s
     - passes, 46,592 C elements, 13 s
   * - dsk_window
     - 41,431 cells, 56 macros, +1,430 ps
     - 78 s and 51 s, 0.9 GB
     - passes, 39 C elements, 3 s
     - passes, 46,592 C elements, 10 s
   * - dsk_part
     - 137,022 cells, 60 macros, +884 ps
     - 552 s and 71 s, 2.6 GB
     - passes, 39 C elements, 4 s
     - passes, 46,592 C elements, 9 s
   * - dsk_sched
     - 137,454 cells, 152 macros, +1,023 ps
     - 250 s and 70 s, 2.8 GB
     - passes, 39 C elements, 3 s
     - passes, 46,592 C elements, 10 s
   * - dsk_rowcache
     - 117,712 cells, 280 macros, +434 ps
     - 238 s and 71 s, 2.4 GB
     - passes, 39 C elements, 5 s
     - passes, 46,592 C elements, 16 s
   * - dsk_acc
     - 173,501 cells, 64 macros, +529 ps
     - 1,174 s with the first case, 3.3 GB
     - passes, 39 C elements
     - passes, 46,592 C elements
   * - dsk_wb
     - 155,500 cells, 64 macros, +598 ps
     - 716 s with the first case, 3.0 GB
     - passes, 39 C elements
     - passes, 46,592 C elements
   * - dsk_pe (dsk_pe_cluster, both clusters)
     - 277,554 cells, no macro, +775 ps
     - not built
     - not run
     - not run
   * - dsk_pe_lane (all 32 lanes)
     - 13,971 cells, no macro, +851 ps
     - 41 s and 39 s, 1.3 GB
     - passes, 39 C elements, 5 s
     - passes, 46,592 C elements, 19 s

The layout syntheses took 116 s (dsk_cmd) to 1,301 s (dsk_pe_cluster),
with no process above 1.4 GB. No gate-level build came near the memory of
the machine. The testbenches of dsk_acc and dsk_wb were built later in
the same folder, on the same RTL, with build and first run timed together
(GNU time of the make target). A unit marked not built was left for lack
of time, not for a failed build.

The first runs used the platform's flop model. They failed with the
dsk_window, dsk_axi and dsk_pe_lane netlists and passed with dsk_cmd.
With the dsk_window netlist the run
stopped on a_hit_unclaimed of dsk_rowcache_slots (at 5,345 ns of
fp32_order2_c0_k1_cin and 4,407 ns of hot_rows_k128), with dsk_axi on
TB FAIL AXI RLAST wrong on ID 0 (2,197 ns, first read burst), and with
dsk_pe_lane every one of the 39 C elements of fp32_order2_c0_k1_cin
missed (row 0 expected 6.4269369, read -574.468811). dsk_cmd passed both
cases (Verilator 160 s at 1.2 GB, C++ 439 s with -O1). A shadow run of
dsk_window showed the netlist's record tap leading the RTL copy by one
cycle from cycle 1,474 after reset in the row fields that come from the
output-key table (okey 0x13 against 0xa at cycle 1,480, where the RTL copy
shows 0x13 one cycle later). Its first window then closed at cycle 1,625
on a full hash set (cause 3, 120 keys), and the RTL copy's at cycle 1,724
at the job end (cause 4, 23 keys). ``make gls-replay`` drove the same
netlist in Icarus with the inputs of that run for all 2,672 cycles, and
every known output bit equalled the RTL copy, while 1,177 cycles differed
from the netlist under Verilator. The dsk_axi replay equalled both on all
1,099 cycles. The shadow and the trace sample at the falling edge, so a
difference there can only have lain within the rising edge, where the
testbench's AXI checker and memory model read the outputs. A planted
change of one expected value in a copy of the dsk_window trace (o_nz_ready
at cycle 1,599) made the replay fail. The flop model of
``syn/gls/cells_seq.sv`` was then added, and the runs of the table use it.

10.3 Results
------------

The table lists the reset check per unit (``make gls-reset-UNIT``).
Every control output listed was known from the first reset edge to the
end of the run. The X counts before the first edge show that the check
sees X on these outputs, except in dsk_wb, dsk_acc and dsk_pe_cluster,
whose control outputs are gated by the reset input.

.. list-table::
   :header-rows: 1

   * - Unit
     - Control outputs
     - Control bits X before the first edge
     - Control bits X after reset
     - Data outputs with X after reset
     - Simulation time
   * - dsk_cmd
     - o_csr_awready, o_csr_wready, o_csr_bvalid, o_csr_arready,
       o_csr_rvalid, o_desc_req_valid, o_stat_req_valid, o_stat_dat_valid,
       o_job_start, o_job_active, o_stop, o_flush, o_irq
     - 10 of 13
     - 0
     - none of 9
     - 211 s
   * - dsk_part
     - o_win_ready, o_row_rd_en, o_key_rd_en, o_res_rd_en, o_out_valid
     - 5 of 7
     - 0
     - o_row_rd, o_key_rd, o_out, o_list_rd_data (4 of 5)
     - 25 s
   * - dsk_sched
     - o_part_ready, o_list_rd_en, o_compute_waiting, o_row_rd_en,
       o_key_rd_en, o_rec_rd_en, o_release_valid, o_key_valid, o_op_valid,
       o_perf_stall_queue, o_perf_stall_slot, o_perf_c_evict,
       o_perf_c_move
     - 12 of 14
     - 0
     - o_list_rd, o_row_rd, o_key_rd, o_rec_rd, o_release_buf, o_key, o_op
       (7 of 9)
     - 381 s
   * - dsk_window
     - o_init_done, o_nz_ready, o_win_valid, o_tap_valid, o_perf_close,
       o_perf_close_cause, o_perf_win_keys, o_perf_stall_coord
     - 20 of 21
     - 0
     - o_win, the six read-data outputs, o_tap_key_id, o_tap_value,
       o_tap_link, o_tap_tail (11 of 13)
     - 196 s
   * - dsk_axi
     - o_idle, o_rd_req_ready, o_rd_rsp_valid, o_wr_req_ready,
       o_wr_dat_ready, o_wr_rsp_valid, o_err_valid, o_mem_awvalid,
       o_mem_wvalid, o_mem_bready, o_mem_arvalid, o_mem_rready
     - 11 of 21
     - 0
     - o_rd_rsp, o_wr_rsp, o_err, o_mem_awaddr, o_mem_awlen, o_mem_wdata,
       o_mem_wstrb, o_mem_wlast, o_mem_araddr, o_mem_arlen (10 of 16)
     - 338 s
   * - dsk_coord
     - o_rd_req_valid, o_nz_valid, o_err_valid
     - 3 of 3
     - 0
     - o_rd_req, o_nz (2 of 4)
     - 224 s
   * - dsk_wb
     - o_drain_ready, o_rd_req_valid, o_wr_req_valid, o_wr_dat_valid,
       o_job_done, o_perf_merge_write
     - 0 of 6 (each is gated by the reset input)
     - 0
     - o_rd_req, o_wr_req, o_wr_dat (3 of 3)
     - 360 s
   * - dsk_acc
     - o_hold, o_drain_ready, o_slot_free_valid, o_wb_valid,
       o_perf_stall_drain
     - 0 of 8 (each is gated by the reset input)
     - 0
     - o_rd_data, o_slot_free, o_wb (3 of 3)
     - 377 s
   * - dsk_pe_cluster
     - o_op_ready, o_wend_valid, o_rc_req_valid, o_acc_rd_valid,
       o_acc_wr_valid, o_drain_valid, o_perf_issue, o_perf_lane_busy,
       o_perf_stall_row, o_cl_state
     - 0 of 16 (each is gated by the reset input)
     - 0
     - o_acc_rd_line, o_acc_wr (2 of 4)
     - 313 s
   * - dsk_rowcache
     - o_init_done, o_key_ready, o_req_ready, o_rsp_valid,
       o_rd_req_valid, o_perf_row_fetch, o_perf_line_fetch
     - 11 of 14
     - 0
     - o_rsp_data, o_rd_req (2 of 2)
     - 791 s (under the load given below)

The first table gives the output lists. Its rows other than
dsk_rowcache come from earlier runs, the dsk_part and dsk_sched rows on
the RTL of the previous revision and the others on older RTL. The check
was rerun per unit on the current RTL in a fresh clone of the tree, with the netlists of
``make synth-UNIT SYNTH_CONFIG=layout``, while other jobs kept the
machine's eight cores at a load average of about 25, so the times are
several times those above. The table lists these runs. The netlists of
dsk_part, dsk_window and dsk_axi were synthesized from the same RTL in
another build folder and copied in (dsk_part before the ``dsk_fifo``
pointer function was rewritten with one ``return``, which does not
change its logic). The others were synthesized in the clone.

The table lists the reset checks on the current RTL (``make gls-reset-UNIT``).

.. list-table::
   :header-rows: 1

   * - Unit
     - Result
     - Control bits X before the first edge
     - Simulation time
   * - dsk_cmd
     - PASS
     - 10
     - 391 s
   * - dsk_part
     - PASS
     - 5
     - 364 s
   * - dsk_axi
     - PASS
     - 11
     - 1,623 s
   * - dsk_window
     - PASS
     - 20
     - 227 s
   * - dsk_rowcache
     - PASS
     - 11
     - 791 s
   * - dsk_coord
     - PASS
     - 3
     - 122 s
   * - dsk_acc
     - PASS
     - 0
     - 249 s
   * - dsk_sched
     - not run
     - none
     - none
   * - dsk_wb
     - not run
     - none
     - none
   * - dsk_pe_cluster
     - not run
     - none
     - none

dsk_rowcache, the unit whose netlist was missing before, passes. Its
layout-configuration synthesis took 1,488 s and was run with no other
synthesis of this tree beside it. dsk_sched, dsk_wb and dsk_pe_cluster
were not rerun on the current RTL, because their
netlists were not finished in the time available, so
``make gls-reset`` as one target has not been run on this tree. Their
rows in the first table are of the earlier RTL named above.

With ``GLS_RESET_CYCLES=0`` the check fails on dsk_part, whose six
control outputs then stay X for the whole run, and the target exits with
an error.

The simulation times of the first table are wall-clock times on one
core while a synthesis run shared the same four cores.

The table lists earlier top-level runs with the dsk_cmd netlist, made
through a hand-written dsk_cmd shell before the shell was generated,
with the netlist of ``make synth-dsk_cmd SYNTH_CONFIG=layout`` of the
same dsk_cmd RTL (42,713 cells, +901 ps at the slow corner) and the rest
of the top level on the RTL before the last changes to dsk_part_pass, the
row-cache slot manager, dsk_wb and dsk_acc. The
runs went two at a time while other jobs kept the eight cores at a load
average of 12 to 22, and building the testbench took about 1,440 s with
two compile jobs.

.. list-table::
   :header-rows: 1

   * - Run
     - Cases
     - Result
     - Time per case
   * - ``make gls-top``
     - fp32_order2_c0_k1_cin
     - passes, 39 C elements checked
     - 19 s
   * - ``make gls-top GLS_TOP_CASE=NAME`` for each case of
       ``gen_cases.py --list --ci --small``
     - 41 of the 41 listed
     - 41 pass
     - 16 s to 230 s (level8_fp32_k512_slowmem_w40), 1,929 s in all
   * - ``make gls-top-cases``
     - 11 hand-written, 6 of them expected to fail
     - 11 pass (the six xfail cases end in their expected TB FAIL reason)
     - 115 s for all 11
