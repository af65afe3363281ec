# Doeskin-SpTC

Doeskin-SpTC is a sparse high-order tensor contraction engine for a
datacenter accelerator die. It contracts a coordinate-list tensor of order
2 to 6 over one to three of its modes against a dense operand B and adds
the result into C in memory:

    C[f, j] = C_in[f, j] + sum over c of A[f, c] x B[c, j],   0 <= j < k

Mode count, contraction set, extents, feature length k (1 to 512) and
number format (FP32, BF16, FP16, FP8 E4M3 and E5M2, INT8) are chosen per
job at run time.

```
 AXI4-Lite ──► dsk_cmd ──job config──────────────────────────────────────────┐
                  │ descriptor / status                                      │
                  ▼                                                          ▼
 AXI4 ◄──► dsk_axi ◄── dsk_coord ──nonzeros──► dsk_window (2 buffers) ◄──► dsk_part
  512b        ▲  ▲                                  │ rows, chains, key tables
              │  │                                  ▼
              │  │                             dsk_sched ── per-cluster op queues
              │  │                                  │ ops
              │  └── row fetch ── dsk_rowcache ──B lines──► dsk_pe x8 ──► dsk_acc x8
              │                   (16 banks, 32 MSHRs)                      │ drains
              └──────────────── C read / write ── dsk_wb ◄──────────────────┘
```

## Features

| Feature | Figure |
|---|---|
| MAC rate | 128 FP32, 256 BF16/FP16/FP8 or 512 INT8 per cycle (8 clusters x 16 lanes) |
| Reorder window | 2 x 2,048 nonzeros |
| Dense-row cache | 256 KiB, 16 banks, 32 MSHRs |
| Output accumulators | 8 x 32 KiB |
| Memory port | 512-bit AXI4 master, 64 outstanding reads |
| Control | AXI4-Lite CSR slave, 64-entry descriptor ring in memory |
| Clock | 333 MHz target on ASAP7, one clock, synchronous active-low reset |

## Layout of the repository

| Folder | Contents |
|---|---|
| rtl/ | SystemVerilog RTL, one folder per unit, file lists `rtl/dsk_top.f` and `rtl/<unit>/<unit>.f` |
| dv/ | unit testbenches (`dv/unit`), top-level testbench (`dv/tb`), reference model (`dv/model`), mutant table (`dv/mutants`), test inputs (`dv/tests`) |
| doc/ | interface specification, microarchitecture, unit notes, test plan, design review |
| sw/ | register header for software |
| syn/ | Yosys elaboration script, synthesis and layout flow configuration, SDC and report scripts |
| scripts/ | test runner and mutant script |

## Running

The test command is `.ci/run`. It installs the Debian tools and Python
packages it needs, runs `make lint` and `make elab` side by side, then
`make coverage`, which runs the `make test` suite on coverage builds,
`make mutants` and `make formal-ci`. Each target can also be run alone.
Verilator 5, slang, Yosys with `read_slang`, ccache, Python 3 with NumPy
and ml-dtypes, and for the proofs SymbiYosys, Yices and btormc are
needed. The last three have no Debian package, so `.ci/run` fails at its
start when one of them is missing.

`make test` runs JOBS targets at a time (every core when JOBS is not given), and so do `make coverage`, `make perf`, `make top-all` and, by unit, `make gls-reset`. The product and two-cluster
top-level testbenches are each built once, alongside the unit tests, and
every top-level case shares them. The two-cluster build runs the
hand-written cases and the generated subset that
`python3 dv/model/gen_cases.py --list --ci --small` lists, and the
product build the subset of `--list --ci` and 15 further cases
(`TOP_COVER_CASES` in `dv/tb/top.mk`) that reach cover points of the test
plan. The lane of dsk_pe is compiled once as a Verilator hierarchical
block (`dv/tb/hier.vlt`). Unit testbenches simulate for seconds, so their
C++ is compiled without optimization, and the Verilator runtime comes from
ccache, which is kept in the build folder.

`make coverage` builds the same targets with Verilator's
`--coverage-line` and `--coverage-user` in `BUILD/coverage`, and
`dv/coverage/report.py` merges the data with `verilator_coverage`. It fails
on a failed test, on less than 90% of the RTL's line or branch points, on a
cover point of the test plan (section 8) that no run reached and that
`COV_KNOWN_MISSES` does not list, on an exclusion of
`dv/coverage/exclude.vlt` whose line has changed, and on a missing or
unparsed coverage file.

`make mutants` builds each mutant of `dv/mutants/mutants.tsv` in its own
copy of the tree, without coverage, and runs only the unit testbench of
its row, one mutant per core. A mutant's simulation stops at the first
failed check that its testbench prints, unless that pattern also appears
in the log of the unmutated test. A wall-clock time-out is no kill.
`make formal-ci` runs the proofs listed in the formal proofs document,
section 6, at their CI depths, two at a time, each with the cover task
that shows its assertions' triggers reached. It leaves out part:count,
part:owner, part:carry, sched:once and sched:bound, whose triggers lie
past any depth that fits a CI run, and prints that list.

The CI time on two cores was measured by running the steps of `.ci/run`
in a fresh clone of the merged tree under `taskset -c 0,1` with an empty
HOME, while a layout run, a synthesis and top-level simulations used the
other six cores. The tools and Python packages were already installed, so
nothing was installed. The steps were run one after the other without
stopping at a failure, so that every step was timed. The tree measured
differs from the current one only in the model's prediction of moved
rows, the mutant table (M18 out, M39 in), the formal CI settings, the
dsk_part proof harness and documents. Its two moved-row cases that
failed on the old prediction pass on the current tree, as do the five
moved-row and resident-row cases of the product CI subset (`make
top-NAME`, `make top-small-NAME`), and `make formal-ci` now leaves
part:count out and allows 1,500 s per proof.

| Step | Time | Result |
|---|---:|---|
| `make lint` and `make elab` | 191 s | pass |
| `make coverage` (the `make test` suite on coverage builds, and the report) | 2,154 s | 140 targets pass, the two known-issue tests fail as listed, the two moved-row cases above fail, coverage report passes |
| `make mutants` (30 mutants) | 1,221 s | 24 killed, the 5 listed survivors reported, M18 failed because its line is gone from the reworked dsk_sched. M18 has since left the table, and M39, drawn in its place by the same script and seed, is killed by `make test-sched` in a copy |
| `make formal-ci` | 501 s | 9 of 10 proofs pass with their reach tasks; part:count, now left out of CI, did not elaborate (a harness error, since fixed) |
| whole run | 4,067 s (67.8 minutes) | over the 60-minute limit for two cores (known issue) |

The table lists the other targets, which CI does not run.

| Target | Runs |
|---|---|
| `make top-NAME` | one generated top-level case, NAME as listed by `python3 dv/model/gen_cases.py --list` |
| `make top-all` | every generated top-level case, including the 200,000-nonzero throughput tensors |
| `make perf` | the 200,000-nonzero throughput tensors of use case 2, product build |
| `make formal` | every SymbiYosys proof of `doc/formal.rst` at its full depth, `FORMAL_JOBS` at a time (`make formal-sched-bound` runs one proof) |
| `make equiv-MNN` | the eqy equivalence proof of mutant MNN, for the mutants of `dv/mutants/survivors.tsv` that it retires |
| `make synth` | flow synthesis of each unit at product size and OpenSTA at the slow corner (`make synth-UNIT` for one unit, `make synth-layout` for the two-cluster, 512-nonzero configuration) |
| `make pnr` | the OpenROAD flow on each unit of the two-cluster, 512-nonzero configuration, to routing at the WC and BC corners (`make pnr-UNIT` for one unit) |
| `make gls-reset`, `make gls-top`, `make gls-top-cases` | the gate-level checks of the test plan, section 10, on the netlists of `make synth-UNIT SYNTH_CONFIG=layout`: reset from X in Icarus for each unit (`make gls-reset-UNIT` for one), and top-level cases with the dsk_cmd netlist in the two-cluster testbench in Verilator (`GLS_TOP_CASE=NAME` for another generated case, `gls-top-cases` for the hand-written ones) |

## Measured results

The table lists what the make targets have measured. Figures that no run
has measured yet, and targets that are missed, are also listed under
known issues.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Coordinate rate, order 6 FP32, 200-cycle memory at 64 B per cycle | 1 nonzero per cycle | 1.000 | `make test-coord` |
| Window fill rate, four full windows | 1 nonzero per cycle | 0.998 | `make test-window` |
| Schedule time of a full window at k = 128 FP32, acceptance to release | at most 448 cycles | 335 (313 to 425 over eight windows with resident rows) | `make test-sched-throughput` |
| Schedule time of windows of many rows, max(W, R) / N_CLUSTERS plus 48 cycles (design review DR-19) | 304, 304, 304, 96 and 304 cycles | walks 282 and 282 (2,048 one-nonzero rows at k = 1 and k = 16), 287 and 77 (256 rows of 2,048 and 384 nonzeros), 294 (2,048 rows dealt at random); releases 305, 305, 305, 105 and 305, bound by key lists of 300 and 100 keys | `make test-sched-rows` (known issue) |
| Single-row window of 2,048 nonzeros, product size (design review DR-22) | every nonzero issues once | passes, 6,166 to 6,167 cycles | `make test-sched` |
| Minimum distance between two operations on one accumulator line | at most L_ADD (8) | 5 cycles | `make test-pe-cluster` |
| Merge rows in flight at k = 128, 200-cycle memory | at least 32 | 39 | `make test-wb` |
| Merge rate at k = 128, 200-cycle memory | at least 0.09 rows per cycle | 0.110 | `make test-wb` |
| dsk_part placements against the testbench's pass reference | every row equal | 115 of 115 directed windows (117 played, two end in reset and stop sweeps) and the 6 use-case-3 windows of the CI subset placed exactly | `make test-part` |
| Partition objective, F_hw at least F_model - 0.1 x abs(F_model) per window | every window | 19 of 34 windows: 5 of 12 flat, 6 of 12 full, 8 of 10 reuse (11 of 34 before the seed and scatter changes, 1 of 34 with the single-engine dsk_part) | `make test-part-uc3` (known issue) |
| Balance, busiest cluster at most 1.15 x mean where no row exceeds the mean | every window | 19 of the 22 windows where it applies: 9 of 12 flat (worst 1.336), 10 of 10 reuse; the six recurring hot-row windows of design review DR-20 6 of 6 (worst 1.117) | `make test-part-uc3` (known issue) |
| Top-level CI cases against the reference model, both builds | all pass | product build: 79 of 79 generated (64 of the CI subset and 15 for cover points) and 11 of 11 hand-written cases pass. Two-cluster build: 23 of 23 generated (21 in the CI run of the next section and the other two on the current model's prediction of moved rows) and 11 of 11 hand-written cases pass | `make test` (run by `make coverage`) |
| Line and branch points of the RTL, Verilator coverage of the `make test` suite | at least 90% each | 99.6% of line points (1,028 of 1,032) and 99.5% of branch points (1,644 of 1,652), 4 exclusions | `make coverage` |
| Cover points of the test plan, section 8 | every point reached | 73 of 73 | `make coverage` |
| Mutants of `dv/mutants/mutants.tsv` | each killed, or proved equivalent, at most two waived | 25 killed. M06, M17 and M27 proved equivalent by eqy, M07 and M37 waived by reasoning (known issues) | `make mutants` |
| Synthesized netlist from X, every control output known after reset (Icarus) | every unit | pass for every unit on its layout-configuration netlist. Current RTL: dsk_axi, dsk_coord, dsk_rowcache, dsk_pe_cluster, dsk_acc, dsk_wb, and dsk_cmd apart from the PART_BUDGET reset value. Earlier RTL: dsk_window (before its row-info port left), dsk_part (before the seed, scatter and timing changes), dsk_sched (before rows opened per cluster). `make gls-reset` as one target was not run (known issue) | `make gls-reset-UNIT` |
| Top-level cases with the dsk_cmd netlist, two-cluster build | all pass | `make gls-top` and 23 of 23 generated CI cases (`GLS_TOP_CASE=NAME`) and 11 of 11 hand-written cases, on the tree before this revision's dsk_part and dsk_sched changes and before the two-cluster CI subset grew to 34 cases | `make gls-top`, `make gls-top-cases` |

The throughput tensors of use case 2 (order 4, 200,000 nonzeros, FP32,
k = 128, 200-cycle memory at 64 bytes per cycle) are defined in the test
plan, section 6. The table gives their figures at the reset register
values on the current RTL, with the read-port ceiling that the reference
model computes from the read beats of its own windows, partition and
victim orders (the use-class orders of dsk_sched and dsk_rowcache). The
idle split is the share of cluster-cycles from first issue to last write
that a cluster spent waiting, by cause.

| Figure (`make top-NAME`) | perf_zipf_full_200k | perf_zipf_flat_200k | perf_zipf_reuse_200k |
|---|---:|---:|---:|
| MAC busy (target at least 0.65) | 0.486 | 0.304 | 0.754 |
| Model read-port ceiling on MAC busy | 0.477 | 0.336 | 1.0 |
| Read port, beats per cycle | 0.981 | 0.893 | 0.286 |
| B rows fetched over window keys (target at most 1.15) | 0.287 | 0.245 | 0.023 |
| B rows fetched, hardware / model | 12,953 / 13,139 | 12,666 / 12,684 | 512 / 512 |
| C merges, hardware / model | 29,728 / 31,480 | 53,058 / 53,817 | 1,167 / 1,790 |
| C evictions / moves, hardware | 29,133 / 83 | 52,481 / 65 | 0 / 911 |
| C evictions / moves, model | 30,676 / 335 | 52,903 / 402 | 0 / 1,534 |
| Idle, waiting for a window | 0.002 | 0.001 | 0.118 |
| Idle, imbalance at a window's tail | 0.014 | 0.080 | 0.068 |
| Idle, waiting for a B line | 0.155 | 0.102 | 0.051 |
| Idle, accumulator hold or same-line distance | 0.011 | 0.009 | 0.000 |
| Idle, drain or merge back-pressure | 0.072 | 0.122 | 0.009 |
| Idle, beat waiting for its line's drain (IDLE_SLOT) | 0.261 | 0.383 | 0.000 |

Every element of the three tensors matches the reference model. Against
the figures before this revision (0.435, 0.280 and 0.834), the full and
flat tensors gain from the row-cache tag-set rules, which removed B-row
fetches that the lost tags caused (16,091 to 12,953 on the full tensor),
and from the per-line drain wait, which replaced a hold of the whole
operation until the slot came back. The reuse tensor falls to 0.754,
because its clusters now wait for a window in 11.8% of cluster-cycles
(0.2% before). The lane-parallel dsk_part moves 911 rows of it, which
balances the tails (6.8% against 14.3%), but takes longer per window
than the single-engine unit did in these windows. The share of its
phases in that wait was not measured. The full tensor's MAC busy lies
above the model's ceiling because the hardware merges 5.6% fewer rows
than the model, whose partition differs from the hardware's.

The eight clusters of dsk_pe alone come to about 2.1 million cells, past
what the flow handles in one run here, so `make synth` synthesizes each
unit alone and times it with `syn/dsk.sdc` (3.0 ns, 0.9 ns port budgets)
at the slow corner (SS, 0.63 V, 100 C). The slacks are before placement,
without wire parasitics or buffering of high-fanout nets. RAM wrappers
above 4,096 bits are tiled from the platform's fakeram (one port) and
fakeregfile (one read, one write) macros, which count as macros and not
as cells. dsk_sched and dsk_part are mapped module by module with the
flow's area script and dsk_acc cluster by cluster (`syn/pnr/config.mk`),
because flat runs of them had not finished in 30 minutes (dsk_part in
105 minutes). The product run of dsk_part took 50 minutes. The RTL column says whether
a row is of the current RTL or of which earlier state.

| Unit | Cells | Area (um2) | Macros | Worst setup slack | RTL | Make target |
|---|---:|---:|---:|---:|---|---|
| dsk_cmd | 42,001 | 5,786 | 0 | +880 ps | before the IDLE_SLOT counter | `make synth-dsk_cmd` |
| dsk_axi | 93,576 | 16,512 | 10 | +1,350 ps | current | `make synth-dsk_axi` |
| dsk_coord | 85,213 | 17,959 | 84 | +545 ps | before the err_hit branch was removed | `make synth-dsk_coord` |
| dsk_window | 93,960 | 151,340 | 512 | +686 ps | current | `make synth-dsk_window` |
| dsk_part | 811,246 | 176,239 | 260 | -1,307 ps (673 failing endpoints) | before the one-hot counts and per-cluster trees of the row load, batch rule and histogram (known issue) | `make synth-dsk_part` |
| dsk_sched | 625,375 | 216,757 | 512 | +384 ps | before the use-class victim order | `make synth-dsk_sched` |
| dsk_rowcache | 296,446 | 199,399 | 320 | +452 ps | before the tag-set rules | `make synth-dsk_rowcache` |
| dsk_pe_lane (one of 16 per cluster) | 13,971 | 1,750 | 0 | +851 ps | current | `make synth-dsk_pe_lane` |
| dsk_pe_cluster (one of 8, with its 16 lanes) | 264,545 | 34,569 | 0 | +753 ps | current | `make synth-dsk_pe_cluster` |
| dsk_acc | 685,164 | 172,397 | 256 | +660 ps | before the drain-progress outputs | `make synth-dsk_acc` |
| dsk_wb | 154,966 | 34,495 | 64 | +636 ps | current | `make synth-dsk_wb` |

The two-cluster, 512-nonzero configuration of `make pnr` was synthesized
unit by unit with `make synth-UNIT SYNTH_CONFIG=layout`. dsk_pe_lane and
dsk_pe_cluster take no configuration parameter, so their netlists are
those of the product rows above.

| Unit | Cells | Area (um2) | Macros | Worst setup slack | RTL |
|---|---:|---:|---:|---:|---|
| dsk_cmd | 42,460 | 5,872 | 0 | +776 ps | current apart from the PART_BUDGET reset value |
| dsk_axi | 95,056 | 16,626 | 10 | +1,280 ps | current |
| dsk_coord | 97,776 | 19,616 | 84 | +705 ps | current |
| dsk_window | 53,789 | 42,183 | 128 | +1,419 ps | before the row-info port for dsk_sched left |
| dsk_part | 125,488 | 33,619 | 60 | +893 ps | before this revision's seed, scatter and timing changes |
| dsk_sched | 180,866 | 64,034 | 152 | +519 ps | before rows opened per cluster |
| dsk_rowcache | 115,796 | 167,222 | 272 | +368 ps | current |
| dsk_pe_lane | 13,971 | 1,750 | 0 | +851 ps | current |
| dsk_acc | 173,429 | 43,708 | 64 | +778 ps | current |
| dsk_wb | 154,228 | 34,429 | 64 | +555 ps | current |

`make pnr` lays out the two-cluster configuration by unit, and a unit
above about 70,000 cells by its submodules, from `syn/pnr/config.mk` and
`syn/dsk.sdc`, and `make pnr-report` (`syn/pnr_report.py`) reads each
run's reports. The table lists every unit and the submodules that have a
layout configuration, with its layout figures or the reason it has none.

| Unit or submodule | Layout | Make target |
|---|---|---|
| dsk_pe_lane | met on earlier RTL: 0 DRC violations, WC setup +795 ps and hold +52 ps, BC setup +1,522 ps and hold +23 ps (35 minutes on two cores) | `make pnr-dsk_pe_lane` |
| dsk_cmd | met on earlier RTL: 45,104 placed cells, 0 DRC violations, WC setup +923 ps and hold +76 ps, BC setup +1,088 ps and hold +44 ps (2 h 9 min on two cores, 13 GB peak) | `make pnr-dsk_cmd` |
| dsk_window_table (output-key hash table of dsk_window) | not finished (20,865 cells after synthesis). The first run was stopped by the machine's memory limit in detailed routing after 1 h 58 min (9.8 GB peak of its own), and the rerun from global routing was still in detailed routing (second pass, about 6,000 violations, 15 GB) when these figures were taken. After global routing the WC setup slack was -7 ps (TNS -11 ps), which the flow's repair did not remove | `make pnr-dsk_window_table` |
| dsk_window (52,938 cells) | not laid out, not reached | `make pnr-dsk_window` |
| dsk_part (125,288 cells) | not laid out: the single-engine unit stopped in global routing on congestion at 45% utilization, and the lane-parallel unit was not started | `make pnr-dsk_part` |
| dsk_axi_rd, dsk_axi_wr (dsk_axi, 93,576 cells) | not laid out, queued after dsk_window_table | `make pnr-dsk_axi_rd` |
| dsk_acc_cluster (dsk_acc per cluster, about 85,000 cells) | not laid out, not reached | `make pnr-dsk_acc_cluster` |
| dsk_coord, dsk_sched, dsk_rowcache, dsk_wb, dsk_pe_cluster | not laid out, not reached; their submodules have no layout configuration yet | |

## Known issues

Each line names an unmet target, a missing feature or a failing check.

- MAC busy misses 0.65 on perf_zipf_full_200k (0.486) and perf_zipf_flat_200k (0.304), and meets it on perf_zipf_reuse_200k (0.754). On the first two the read port is 98% and 89% busy, and the model's read-port ceiling with the victim orders of this RTL is 0.477 and 0.336, so one read beat per cycle cannot carry these tensors.
- On the full and flat tensors a beat on a drained slot waits in the cluster until its line has been read out for the drain, which costs 26% and 38% of cluster-cycles (IDLE_SLOT). The drains wait on the merge path, which shares the read port, and a copy of the RTL with a 16-line drain output buffer measured no change (full tensor, MAC busy 0.459).
- On perf_zipf_reuse_200k, 6.8% of cluster-cycles are lost to imbalance at a window's tail.
- On perf_zipf_reuse_200k the model makes 1,790 C merges and the hardware 1,167, and the model moves 1,534 rows where the hardware moves 911. The difference is rows that the model's unbudgeted partition moves, while dsk_part refines each reuse window for one round at the reset PART_BUDGET of 512 cycles. On perf_zipf_full_200k the hardware makes 5.6% fewer C merges than the model (29,728 against 31,480) for the same reason in the other direction, so the model's ceiling there (0.477) lies below the measured MAC busy (0.486). B-row fetches are within 1.5% of the model on all three tensors.
- MAC busy on perf_zipf_reuse_200k fell from 0.834 to 0.754 with the lane-parallel dsk_part, because the clusters wait for a window in 11.8% of cluster-cycles (0.2% before). Which partition phase delays the windows was not measured.
- The partition targets of use case 3 are missed (`make test-part-uc3`, run as a known issue, the first 12 windows of the flat and full tensors and the 10 windows of the reuse tensor in 20,000 nonzeros). With the lane-parallel dsk_part the objective reaches 90% of the model's in 11 of 34 windows (0 flat, 3 full, 8 reuse), and the balance limit holds in 19 of the 22 windows where it applies (9 of 12 flat, worst 1.226, and 10 of 10 reuse; every full window has a row above the mean). The flat and full windows stop at their deadline after the one guaranteed round, because build, scatter, seed and leftover take 538 to 1,090 cycles before refinement starts, and are offered 867 to 1,478 cycles after they are taken against deadlines of 0 to 1,116. The reuse windows stop at PART_BUDGET after one round, because one pass over a 2,048-nonzero window takes 266 cycles. Even unbudgeted, the passes of the dsk_part notes come within 10% of the model's sequential refinement in only 18 of the 34 windows (test plan, section 6.3). These figures were measured on the RTL before the last change to the load, which places directory-hit rows on their resident cluster and cannot change a window of this sample, which has no directory hits; the sample was not rerun on the final RTL.
- Design review DR-20 is open. The heaviest seed rows take the clusters with the least room only when they are not carried, and the six hot-row windows of the dsk_part testbench hold the balance limit in none (worst 1.508 of the mean).
- Design review DR-19: rows open at up to N_CLUSTERS per cycle (each cluster reads its own list port, a row table that dsk_sched builds from the tap, and its own bank of the resident-row key index, which is banked by cluster instead of by key hash). The walks meet max(W, R) / N_CLUSTERS + 48, but the buffer is released only after the key list, which sends one key per cycle, so a window of K keys takes at least K + 5 cycles to release. `make test-sched-rows` stays a known issue for that reason (releases 305 against 304 for 300 keys, 105 against 96 for 100 keys). A full window at k = 128 may hold up to 512 keys, beyond the 448-cycle schedule budget by this bound alone.
- A full window at k = 128 schedules in 425 cycles at most over the eight windows of `make test-sched-throughput` (budget 448), on windows of 300 keys.
- dsk_sched synthesizes to 625,375 cells at product size against a goal of half its former 842,570. The valid bits of the key index (1,024 bits per cluster bank, 8,192 in total) and the per-slot resident state (4,608 bits per cluster, no array above 1,024 bits) stay in flops, and the synthesis is of the RTL before the use-class victim order (three slot FIFOs in RAM and 1,024 flops per cluster) and before rows opened per cluster (replicated index forwarding and lane queues per cluster), neither of which has been synthesized.
- 3.0 ns at product size is not shown for dsk_part. Its last product run (`make synth-dsk_part`), on the RTL before the one-hot counts and per-cluster trees of the row load, the batch rule and the histogram, missed by 1,307 ps with 673 failing endpoints, worst from the room used through the row load of dsk_part_build, then the load, room and row registers through the batch rule of dsk_part_pass, the histogram and the move counters. On the present RTL dsk_part_hist (`make synth-dsk_part_hist`, +374 ps) and dsk_part_build (`make synth-dsk_part_build`, +348 ps) meet 3.0 ns timed alone. dsk_part_pass, which holds the batch rule and the paths into the load, room, row and move-counter registers, has not been timed on it, and the whole unit has not been rerun. The two-cluster configuration meets 3.0 ns (+893 ps) on earlier RTL. Its start tables (45,056 bits at product size) stay in flops, because each bank of 2,816 bits is below the RAM wrappers' threshold.
- dsk_part's formal proofs (part:count, part:owner, part:carry) have not been run on the lane-parallel RTL beyond a check that the harness elaborates and runs at depth 2 (in the CI run above the harness did not elaborate, which has since been fixed). The first list read comes about 130 cycles after a window's hand-over at the formal size, past any reachable depth. They are out of `make formal-ci`, and the ownership rules of that RTL are checked in simulation only.
- At the reset registers the reference model's own partition misses the balance limit in 92 of 398 applicable windows of the flat tensor (worst 1.43), because carried rows stay put at the default PART_MOVE_COST and balance weight.
- In moved-row cases whose middle windows the model cannot place exactly, C_MOVE is checked against bounds only (test plan, decision 17), and in those jobs the lower bound is one move.
- The float bound is relaxed by 2^-150 per term for elements whose exact value lies below the smallest FP32 normal number, because a relative bound cannot hold there (design review DR-13).
- dsk_acc times only with the flow's hierarchical synthesis. A flat run of the current RTL was not tried.
- The synthesis slacks are before placement with unbuffered high-fanout nets (for example the row-cache slot manager's c_slot_r, fanout 133), so placement can change them. dsk_rowcache's layout-configuration figures are of the RTL before its tag-set rules, which add per-way tag-write registers and were not synthesized, and dsk_pe_cluster and dsk_acc were not synthesized after the per-line drain wait.
- The dsk_rowcache unit testbench runs the eight-cluster configuration only, so the two-cluster key banks (two per cluster) are exercised by the two-cluster top-level cases alone.
- `make pnr` has finished two units, dsk_pe_lane and dsk_cmd, on earlier RTL (measured results). Of the layout plan by unit and submodule, the output-key hash table of dsk_window (dsk_window_table) did not finish: its first run was stopped by the memory limit in detailed routing, its rerun was still routing when these figures were taken, and after global routing it missed setup at the slow corner by 7 ps. dsk_part stopped in global routing on congestion at 45% utilization on its single-engine RTL, and no other unit or submodule was laid out, so routing, DRC and the BC-corner slack are measured for dsk_pe_lane and dsk_cmd only.
- `make gls-reset` has not been run as one target on the current tree. Its per-unit targets pass on the current RTL for dsk_cmd, dsk_axi, dsk_coord, dsk_window, dsk_part, dsk_acc and dsk_wb, and on earlier RTL for dsk_rowcache (before the tag-set rules), dsk_pe_cluster (before the per-line drain wait) and dsk_sched (before its record copy from the tap). dsk_pe_lane has no reset and no control output and is checked inside dsk_pe_cluster.
- The top-level gate-level test replaces only dsk_cmd with its netlist and runs in Verilator, which has two states, so it sees no X. `make gls-top`, the 23 two-cluster CI cases and the 11 hand-written cases passed with the dsk_cmd netlist of the tree before the lane-parallel dsk_part and the tap-only dsk_sched were merged, and were not rerun. The assertions inside dsk_cmd are not in the netlist, and no timing simulation is run, because the cell models have no delays.
- The fakeram and fakeregfile simulation models in `rtl/common` are written from the platform's Liberty pins. They hold read data between reads and through a write, which the RAM wrappers rely on and which the platform files do not specify.
- The default arms of the dsk_sched state cases are not excluded from coverage, and the state cases of the lane-parallel dsk_part were not examined for arms that only an illegal code reaches.
- Mutants M32 to M34 left the table with their lines, and M36 to M38 were drawn on the lane-parallel dsk_part by the same script and seed; M18 left with its line from the reworked dsk_sched, and M39 was drawn in its place. M37 (the reset value of the list read-valid register of dsk_part_out) is waived as equivalent by reasoning: it changes the list read data only in the first cycle after reset, before any read, when the port's value is not defined. M07 is waived as equivalent by reasoning, resting on coord:idle. M06, M17 and M27 are proved equivalent by eqy (`make equiv-M06`, `make equiv-M17`, `make equiv-M27`); M17's proof was rerun on the current dsk_sched_cluster (345 s).
- All formal proofs but coord:idle are bounded, and each bounded proof runs a reach task that fails it when its depth misses the triggers of its assertions. sched:once needs depth 30, where no run has finished (no counterexample through bound 25 after 75 minutes). sched:bound at depth 32 checks only the 28-cycle limit of a one-nonzero first window. Neither was rerun on the tap-only dsk_sched, and `make formal-ci` leaves out part:count, part:owner, part:carry, sched:once and sched:bound. In CI, issue-once and the issue bound are checked by their simulation forms in every top-level case. wb:mem reaches the C read of a second merge of a row (step 23) but not its write (step 32).
- The two-core CI run measured 67.8 minutes against its limit of 60 (`make coverage` 2,154 s and `make mutants` 1,221 s, against 1,474 s and 698 s on the tree before). Other jobs loaded the remaining six cores more heavily than in the earlier measurement, and the new dsk_sched and dsk_part unit tests are longer (one mutant run of `make test-sched` took 440 s). How much each accounts for was not measured.
- The simulation forms of the issue rules (tb_sched_check) check issue-once as a product count per window, because dsk_sched's ports name no nonzero, and leave out of the issue bound the cycles in which a consumer holds dsk_sched.
- Windows do not use the job generation; each buffer's key tables carry a per-window epoch instead, which also separates jobs.
- A read whose value is forwarded across the adder still occupies its accumulator bank.
