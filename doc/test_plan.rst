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
   * - ``python3 dv/model/gen_cases.py --list [--ci]``
     - every case name, or the CI subset, one per line
   * - ``python3 dv/model/gen_cases.py --stats NAME``
     - window and partition figures of the case's last job
   * - ``python3 dv/model/check.py build/top/NAME``
     - prints each miss, the measured figures, then ``CHECK PASS`` (exit 0)
       or ``CHECK FAIL n misses`` (exit 1)
   * - ``python3 dv/model/selftest.py``
     - self-test of the model and the checker, non-zero exit on failure
   * - ``make top-NAME``
     - generates, simulates and checks one case in the product
       configuration
   * - ``make test``
     - runs the CI subset among the other tests

Every case has a fixed seed, the CRC-32 of its name, so a case folder is
the same on every run with the same NumPy and ml-dtypes versions. Cases target the product configuration (8
clusters, 2,048-nonzero windows), which ``expect.json`` records.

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
/ 64)) or its distinct C rows above N_CLUSTERS x floor(512 / ceil(k /
16)), or after the final nonzero. The nonzero that causes an early close
opens the next window. A row carries over when its output key occurs in
the window just before. A window that closes on a full hash set cannot
be predicted, because the hash function is the implementation's own, so
the model leaves that cause out (section 4, decision 5).

The model gives per window the nonzero count, distinct keys, distinct
rows, carried rows and close cause, and per job the sum of window
distinct keys (WIN_KEYS) and the merge count (one per run of consecutive
windows that hold a row).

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

The seed is a BFS grown in parallel from min(rows, N_CLUSTERS) seed
rows. Rows carried from the previous window are pinned to their cluster
and act as that cluster's seeds. The other seeds are the heaviest
unpinned rows. In each round every region takes one row from its queue,
admits it when its load stays at most W / N_CLUSTERS and the cluster has
row room, and then queues the rows of the row's keys, except keys of
degree above WINDOW_NNZ / N_CLUSTERS. Rows left over go, heaviest first,
to the least-loaded cluster with row room. Refinement then moves single
vertices without a budget: each unpinned row to its best gaining
cluster (a move is rejected above PART_CAP x W / N_CLUSTERS load or at
the row capacity), then each key to its majority cluster, until a pass
makes no move. The per-window balance check reports busiest over mean
load and whether the 1.15 target applies (no row above the mean).

3 Case folder and checks
========================

The case folder follows the top-level test file format shared with the
testbench: ``mem.hex``, ``script.txt`` and the files the checker needs.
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
     - WINDOWS, WIN_KEYS and MERGES equal the model, CLOSE_NNZ,
       CLOSE_BCAP and CLOSE_CCAP lie in the model's range, when CLOSE_HASH
       is 0
   * - Row counters
     - B_ROWS is at least the distinct keys of the job, B_LINES equals
       B_ROWS x ceil(k x bytes / 64)
   * - LANE_BUSY
     - exactly NNZ x k for FP32, between the model's operation count x k
       and NNZ x k for dot2 and dot4, at most ACTIVE x 16 x N_CLUSTERS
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
   * - ``dump ADDR BYTES FILE``
     - write whole lines of [ADDR, ADDR + BYTES) to FILE in the
       ``mem.hex`` format
   * - ``mem_cfg LATMIN LATMAX BEATS BP REORDER``
     - memory model settings, decimal: read latency range from the AR
       handshake, read beats per cycle, percentage of cycles in which each
       ready or valid of the model is withheld, and 1 to return read
       bursts out of order with interleaved beats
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

The testbench also fails on an assertion, on an AXI or AXI4-Lite
protocol violation, and on its watchdog (200,000 cycles without AXI or
CSR activity while a wait is pending), and prints ``MEMSTAT`` lines at
the end.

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
9. After an abort the script allows 2,000 + 64 x 64 + 2 x LAT_MAX + 100
   cycles to the last AR or AW handshake, because the status write
   follows the drain of every outstanding burst. The 2,000-cycle stop of
   issue alone is not measured by the script (section 8).
10. A reset during a job leaves that job's STATUS word either unwritten
    or DONE, and its reached C rows free.
11. After a failed status write, C must be complete and exact, and the
    STATUS word keeps its initial value.
12. Register bits above the documented fields are not checked, nor are
    ERR_CAUSE bits 17:16 for causes other than RDERR and WRERR.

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
     - extents 2^32 - 1 and 2^32 - 2^16 + 1, 48-bit keys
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
     - nine rows of 226 nonzeros in one 2,048-nonzero window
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

The CI subset holds 52 of the 196 cases, with 13,536 nonzeros in total
and at most 750 in one case.

6 Throughput tensors
====================

The throughput and partition targets are measured on two order-4 FP32
tensors of 200,000 nonzeros at k = 128, with modes 1 and 3 contracted.
Each mode index is drawn independently from a Zipf distribution over
its extent, P(rank r) proportional to 1 / r^s for r = 1 to E, and the
ranks are relabelled by a fixed random permutation per mode. The
parameters below are fixed and are not changed after RTL measurements.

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

The reduced variants use the first 20,000 and 600 nonzeros of the full
tensor. C_in is random and the memory model returns data after 200
cycles at one 64-byte beat per cycle without backpressure. The table
gives the model's figures for the product configuration at the reset
register values (``gen_cases.py --stats``).

.. list-table::
   :header-rows: 1

   * - Figure
     - full
     - flat
   * - Distinct keys, distinct rows in the job
     - 5,560, 5,603
     - 5,516, 8,443
   * - Windows
     - 99
     - 162
   * - Close causes
     - 64 NNZ, 34 C-row capacity, 1 end
     - 161 C-row capacity, 1 end
   * - Nonzeros per window (min, mean, max)
     - 1,501, 2,020, 2,048
     - 869, 1,235, 1,370
   * - Distinct keys per window (min, mean, max)
     - 253, 326.8, 361
     - 196, 234.6, 269
   * - Distinct rows per window (min, mean, max)
     - 411, 501.7, 512
     - 397, 511.3, 512
   * - Carried rows per window (min, mean, max)
     - 0, 225.6, 246
     - 0, 195.3, 221
   * - Sum of window distinct keys
     - 32,355
     - 38,011
   * - C row merges
     - 27,328
     - 51,188
   * - Model F after refinement (min, mean, max)
     - -1,567.7, -1,193.9, -594.3
     - -354.1, -243.0, -64.3
   * - Refinement moves per window (mean, max)
     - 0.18, 18
     - 0.24, 39
   * - Windows where the balance target applies
     - 0
     - 162
   * - Busiest over mean load (min, mean, max)
     - 1.42, 1.59, 1.83
     - 1.14, 1.35, 1.54

The reduced variant of 20,000 nonzeros gives 10 windows with 291 to 341
distinct keys (3,202 in total). The CI variant of 600 nonzeros is one
window of 134 keys and 224 rows.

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
     - ``make top-perf_zipf_full_200k``, ``make top-perf_zipf_flat_200k``
   * - B reads
     - at most 1.15
     - B_ROWS over the model's sum of window distinct keys
     - same cases
   * - Partition
     - F_hw at least F_model - 0.1 x abs(F_model) per window
     - scorer of section 2.5 on the hardware's placement
     - dsk_part testbench (not yet connected, section 8)
   * - Balance
     - busiest cluster at most 1.15 x mean load
     - per window where no row exceeds the mean
     - dsk_part testbench (not yet connected, section 8)
   * - Error stop
     - issue stops within 2,000 cycles
     - ``expect_quiet`` after ABORT, allowance of decision 9
     - abort_traffic, abort_traffic_full

The reduced throughput cases report MAC busy and B reads without judging
them, because the targets are stated for the full tensors.

8 Cover points
==============

The table lists the cover points of the top-level cases and the cases
that reach them by construction.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Reached by
   * - every format with k where ceil(k x bytes / 64) changes (k = 15, 16, 17)
     - matrix, sweep
   * - odd row degree in dot2 and dot4 modes with special B values
     - ``*_special_odd``
   * - window closes on NNZ, B-row capacity, C-row capacity, end of job
     - perf, ``*_k512_bcap``, ``*_k512_ccap``, every case
   * - row carried into the next window
     - perf, ``*_recur``, matrix
   * - row recurring two windows later
     - ``fp32_order3_c1_k512_recur``, ``fp32_order3_c1_k16_recur_full``
   * - row above the mean load and above the balance cap
     - ``*_onerow``, ``*_heavyrows``
   * - key above WINDOW_NNZ / N_CLUSTERS (not expanded by the seed)
     - ``*_onekey``, perf
   * - every descriptor check detail, 1 to 10
     - ``desc_err_*``
   * - every error cause and read and write stream detail, SLVERR and DECERR
     - ``index_err_*``, ``slverr_*``, ``decerr_*``, ``abort_*``
   * - zero-nonzero job, back-to-back jobs, ring wrap, ring above 4 GiB
     - ``ring_*``
   * - reset under traffic and a CSR access in the first cycle after reset
     - ``reset_traffic``, ``csr_reset_values``
   * - 48-bit keys and extent products above 2^32
     - ``*_bigext``, ``*_maxidx``

9 Status and open items
=======================

The model self-test (``selftest.py``) runs 88 unit checks and then one
check per case: format decoding of every 8-bit and 16-bit code and
200,000 FP32 codes against an independent bit-field decoder, with round
trips through ml-dtypes; keys of 300 random jobs against
``numpy.ravel_multi_index``; descriptor layout and each descriptor
check; the bound, including a planted error one ulp beyond it on either
side; expected C against per-element ``math.fsum`` sums; window closes
on a hand example; the partition scorer on a hand-computed example and
refinement ending where no single move gains; and the checker on
correctly rounded dumps made by the model, with planted errors (one ulp
beyond the bound, an INT32 element off by one, a guard word, a status
word, a descriptor byte, a finite value where NaN or infinity is
expected, a wrong counter, a missing log, a missing dump, and a dot2
lane that pads an odd row with 0 x infinity). The per-case checks build
each CI case (every case with ``--all-cases``) and require the checker
to pass it on model-made dumps. The last run passed 140 checks by
default and 284 with ``--all-cases``. No case has yet run against the
RTL.

The items below are not covered yet or are known issues.

* The model's own partition misses the balance target on the flat tensor
  in 161 of its 162 windows (busiest over mean up to 1.54). Those
  windows close on C-row capacity, so nearly all of them hold 512 rows
  and every cluster is at its limit of 64 rows at k = 128. Pinned
  carried rows fix about 40 percent of the rows, and a single-vertex
  move then always meets a full cluster. A heaviest-first greedy
  placement under the same pins and row limit reaches only 1.19 to 1.44
  on the first twelve windows. The target stands. Meeting it needs
  either swaps in refinement or windows that close below the C-row
  capacity.
* The partition and balance targets need the hardware's placement per
  window, which the top level does not expose. The scorer exists but no
  testbench feeds it yet.
* The 2,000-cycle issue stop is not measured apart from the drain and
  status write (decision 9).
* Window counters are not compared when a window closes on a full hash
  set (decision 5).
* Writes outside the dumped regions are not seen. B and the arrays are
  dumped only when small (B up to 256 KiB whole or 16,384 lines of
  rows, arrays up to 256 KiB), and the checker prints a note when B is
  skipped.
* Cases are generated for the product configuration only. The
  two-cluster, 512-nonzero build would need its own window figures.
* Not exercised: CSR byte strobes, a CSR read and write in one cycle,
  PART register writes during a job, PART_CTRL.YIELD, ENABLE cleared
  during a job, RING_HEAD written during a job, an interrupt bit set in
  the cycle of its clearing write, reset during the INIT sweep, and an
  error during the status write of an aborted job.
