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
| dv/ | unit testbenches (`dv/unit`), top-level testbench (`dv/tb`), reference model (`dv/model`), mutant table (`dv/mutants`) |
| tests/ | test inputs that the project writes (`tests/cases`) |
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

`make test` runs JOBS targets at a time (every core when JOBS is not given), and so do `make coverage`, `make perf`, `make top-all`, `make top-small-all` and, by unit, `make gls-reset`. The product and two-cluster
top-level testbenches are each built once, alongside the unit tests, and
every top-level case shares them. The two-cluster build runs the
hand-written cases, the generated subset that
`python3 dv/model/gen_cases.py --list --ci --small` lists and ten drawn
cases of the random sweep (`TOP_RANDOM_CI` in `dv/tb/top.mk`), and the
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
that shows its assertions' triggers reached. It leaves out wb:order,
wb:latency, part:count, part:owner, part:carry, sched:once, sched:bound
and sched:second, which take too long for a CI run at a depth that
reaches their triggers, and prints that list. wb:mem checks the same
merge-order assertions as wb:order in CI.
The test inputs that the project writes itself (the hand-written
top-level cases) are kept in `tests/cases`; no file is taken from
elsewhere, so there is no `tests/fixtures`.

`.ci/run` was last run in a fresh clone of commit 1b643f7 with an empty
HOME on two cores (`taskset -c 0,1`), with no other job on the machine,
and it installed ccache from Debian first. After that commit only this
README changed. It passed in 4,358 s (73
minutes), above the 60 minutes that a two-core run must stay under
(known issues). Every step took 1.6 to 2.0 times as long as in the
two-core run of commit fae32e4 (2,200 s), lint and elab included. The
table gives the steps.

| Step | Time | Result |
|---|---:|---|
| `make lint` and `make elab` | 138 s | pass |
| `make coverage` (the `make test` suite on coverage builds, and the report) | 2,719 s | 194 targets pass, the known-issue tests test-part-uc3 and test-sched-victims-wide fail as listed, lines 1,216 of 1,217, branches 1,857 of 1,866, 77 of 77 cover points reached |
| `make mutants` (39 mutants) | 1,245 s | 34 killed, the 5 listed survivors reported |
| `make formal-ci` | 244 s | 8 of 8 proofs pass with their reach tasks |
| whole run | 4,358 s (73 minutes) | passes |

The table lists the other targets, which CI does not run.

| Target | Runs |
|---|---|
| `make top-NAME` | one generated top-level case, NAME as listed by `python3 dv/model/gen_cases.py --list` |
| `make top-all` | every generated top-level case, including the 200,000-nonzero throughput tensors |
| `make top-small-all` | every generated top-level case on the two-cluster, 512-nonzero build, from the model's `--small` cases |
| `make top-random` | drawn cases of the random sweep (test plan, section 5.11), draws `RANDOM_START` to `RANDOM_START + RANDOM_COUNT - 1` (defaults 0 and 50, at most draw 1,599) on the two-cluster build, or on the product build with `RANDOM_BUILD=product`; prints a `RANDOM FAIL` line with the first failed check of each failed case, then the counts |
| `make perf` | the 200,000-nonzero throughput tensors of use case 2, product build |
| `make uc3-report` | the three throughput tensors on the product build (run, or reused when the testbench is unchanged), each window's partition scored against the model's unbudgeted refinement with the same carried rows; prints F_hw, F_model and the model seed's objective per window and fails on a missed window |
| `make uc3-check` | the partition recorder and scorer on three product CI cases |
| `make uc3-idle` | heavy_row_window_k128 (design review DR-23), active cycles per cluster split by state |
| `make tb-fault-ID`, `make tb-faults` | a deliberate fault of `dv/tb/faults.tsv` applied to a copy of the tree and run on its top-level case; passes when the case stops on the fault's port rule |
| `make formal` | every SymbiYosys proof of the formal proofs document at its full depth, `FORMAL_JOBS` at a time (`make formal-sched-bound` runs one proof) |
| `make equiv-MNN` | the eqy equivalence proof of mutant MNN, for the mutants of `dv/mutants/survivors.tsv` that it retires |
| `make synth` | flow synthesis of each unit at product size and OpenSTA at the slow corner (`make synth-UNIT` for one unit, `make synth-layout` for the two-cluster, 512-nonzero configuration) |
| `make sta-top` | OpenSTA on the assembled two-cluster block: a Yosys shell of dsk_top with the units as black boxes, linked with the netlists of `make synth-UNIT SYNTH_CONFIG=layout` (run first where missing, or taken from `STA_TOP_SYNTH`), timed with `syn/dsk.sdc` at the slow corner before placement; fails on negative setup slack, on negative hold slack between registers, and on an unlinked unit |
| `make pnr` | the OpenROAD flow on each unit of the two-cluster, 512-nonzero configuration, to routing at the WC and BC corners (`make pnr-UNIT` for one unit) |
| `make gls-reset`, `make gls-top`, `make gls-top-cases`, `make gls-replay` | the gate-level checks of the test plan, section 10, on the netlists of `make synth-UNIT SYNTH_CONFIG=layout`, which they run first where a netlist is missing: reset from X in Icarus for each unit (`make gls-reset-UNIT` for one, `GLS_FROM=pnr` for the routed netlist of `make pnr-UNIT`), and top-level cases in the two-cluster testbench in Verilator with the netlist of one unit, `GLS_UNIT` (dsk_cmd unless set, dsk_pe for its two cluster netlists), in place of its RTL (`GLS_TOP_CASE=NAME` for another generated case, `gls-top-cases` for the hand-written ones). `GLS_SHADOW=1` runs the unit's RTL beside the netlist and prints the outputs that differ, and `make gls-replay` replays that run's inputs on the netlist in Icarus against the RTL |

## Measured results

The table lists what the make targets have measured. Figures that no run
has measured yet, and targets that are missed, are also listed under
known issues.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Coordinate rate, order 6 FP32, 200-cycle memory at 64 B per cycle | 1 nonzero per cycle | 1.000 | `make test-coord` |
| Window fill rate, four full windows | 1 nonzero per cycle | 0.998 | `make test-window` |
| Schedule time of a full window at k = 128 FP32, acceptance to release | at most 448 cycles | 335 (313 to 392 over eight windows with resident rows) | `make test-sched-throughput` |
| Schedule time of windows of many rows, max(W, R) / N_CLUSTERS plus 48 cycles (design review DR-19) | 304, 304, 304, 96 and 304 cycles | releases after 283 and 283 cycles (2,048 one-nonzero rows at k = 1 and k = 16), 288 and 78 (256 rows of 2,048 and 384 nonzeros) and 295 (2,048 rows dealt at random); a window of 512 keys at k = 128 in 288 against 304 and the 448-cycle schedule budget | `make test-sched-rows` |
| Single-row window of 2,048 nonzeros, product size (design review DR-22) | every nonzero issues once | passes, 6,165 to 6,167 cycles | `make test-sched` |
| Schedule time of windows whose rows take victims, four one-nonzero rows per cluster, two clusters, max(W, R) / N_CLUSTERS plus 48 cycles | 52 cycles | 29 cycles in windows 8 to 11, whose rows all take victims (59 before the victim queue), 27 and 28 in windows 0 to 7 | `make test-sched-victims` |
| The same with sixteen rows per cluster | 64 cycles | 68 to 86 cycles in windows 2 to 7, whose rows all take victims (106 to 132 before the victim queue, known issues), 43 and 44 in windows 0 and 1 | `make test-sched-victims-wide` |
| Minimum distance between two operations on one accumulator line | at most L_ADD (8) | 5 cycles | `make test-pe-cluster` |
| Merge rows in flight at k = 128, 200-cycle memory | at least 32 | 39 | `make test-wb` |
| Merge rate at k = 128, 200-cycle memory | at least 0.09 rows per cycle | 0.110 | `make test-wb` |
| dsk_part placements against the testbench's pass reference | every row equal | 157 of 157 directed windows (165 played, two end in the reset and stop sweeps and six are dropped by the held stop, flush and reset cases) and the 6 use-case-3 windows of the CI subset placed exactly, with every window's deadline equal to the check's reference (dsk_part notes, section 9.1) and every pass end with a waiting window (35) consistent with the hand-over test (section 9.2); the two-cluster build 157 of 157, 71 pass ends | `make test-part`, `make test-part-2cl` |
| Window deadline from the first cluster to run out of work, one heavy row per window (design review DR-23) | earlier than the busiest cluster's | 746 and 1,570 cycles against 3,914 and 4,362 (dr23_heavy_1 and dr23_heavy_2; 994 and 1,818 against 4,162 and 4,650 before the lead slack and the seed key weight of dsk_part) | `make test-part` |
| Hand-over stop of dsk_part (design review DR-24) | the older window yields only when the waiting window is short of time, counting only the build and scatter still ahead of it | dr24_hand_early_older handed over after its first round (A 744 to 752 against a need of 900); dr24_hand_built_older keeps the lanes after pass 2 (A 1,040 against 900, where counting the held window's finished build and scatter gives 1,124) and is handed over after pass 3; two-cluster build 728 against 870, and 992 to 1,000 against 870 and 1,094 | `make test-part`, `make test-part-2cl` |
| Idle time per cluster with one heavy row per window at the top level (design review DR-23) | no cluster's IDLE_WINDOW higher than with the busiest cluster's deadline | 690 cycles on every cluster against 2,474, MAC busy 0.587 against 0.416 (heavy_row_window_k128, commit 99cf13e; 778 cycles and 0.589 before the victim queue of dsk_sched, 715 cycles and 0.568 before the lead slack and the seed key weight of dsk_part) | `make uc3-idle` |
| Window deadline behind two windows that share missing keys, from the B lines that the row cache still owes the older window, fetched or still to fetch (design review DR-25) | set by those lines where they outlast the compute bound, and equal to the check's reference | 2,311 cycles from 256 fetched and 2,123 still to fetch, against 620 from the compute bound alone and 620 with the fetched lines alone (dr25_port, 350 keys per window, 200 shared, k = 128) | `make test-part` |
| Lines still to fetch that the row cache reports, two windows sharing 200 of 350 missing rows (design review DR-25) | each row once and only rows neither resident nor in flight (at most 2,800 and 1,040 lines), never more than the lines fetched later | largest counts 2,592 and 680 lines on commit 95961ea; the later-fetch check holds in every group | `make test-rowcache` |
| Idle time per cluster at the top level with the read-port floor of the deadline (design review DR-25) | no cluster's IDLE_WINDOW higher than without it | no cluster higher: the runs of `make perf` and `make uc3-idle` on commit 99cf13e against a copy of commit a186501 (whose dsk_part_seed picks the same cluster by a different compare) with the owed lines of dsk_part tied to zero in dsk_top give IDLE_WINDOW equal on every cluster, 690 cycles (heavy_row_window_k128), 670, 678 and 691 (perf_zipf_full_200k, perf_zipf_flat_200k, perf_zipf_reuse_200k), and the partition records, deadlines included, are equal, so the owed lines set no deadline in these runs. MAC busy 0.587, 0.464, 0.287 and 0.925. The copy is not a target of the project; its runs are `make top-NAME` of these four cases | `make uc3-idle`, `make perf` |
| Partition deadline as a lower bound at the top level: take(N) + TD(N) + RES(N) no later than the cycle in which the first cluster runs dry of the windows before N, or than the last cluster's end of the oldest compute-side window where dsk_sched holds N behind it (design reviews DR-23 and DR-25, test plan section 3.4) | every window with TD > 0 | no violation in 370 checked windows: 195 of the 41 two-cluster CI cases, 84 of the 14 further two-cluster CI cases, 82 of the 80 product CI cases, 2 of the 16 further product CI cases and 7 of heavy_row_window_k128, smallest slack 31 cycles. The same runs on the RTL with the victim queue of dsk_sched check the same 370 windows with no violation and a smallest slack of 31 cycles. In 13 of them the first cluster ran dry before the bound, by up to 5,524 cycles, while the oldest window held dsk_sched. On commit 99cf13e the three 200,000-nonzero tensors check 268, 412 and 97 windows (full, flat, reuse) with no violation and smallest slacks of 188, 122 and 27 cycles, no window ran dry before the bound, and the admission term set the need in 145, 367 and 0 of them; heavy_row_window_k128 again checks 7 windows with a smallest slack of 31 cycles | `make top-small-NAME`, `make top-NAME` (CI lists), `make uc3-idle`, `make perf` |
| Partition objective, F_hw at least F_model - 0.1 x abs(F_model) per window, unit testbench sample (the fast check) | every window | 28 of 34 windows: 9 of 12 flat, 10 of 12 full, 9 of 10 reuse (20 of 34 before the lead slack of the batch rule and the load-weighted seed key rule, 19 of 34 before the DR-26 batch rule and the open-cluster seed key rule, 11 of 34 before the earlier seed and scatter changes, 1 of 34 with the single-engine dsk_part). Without a budget the pass reference meets it in 33 of 34 (`python3 dv/unit/part/part_windows.py uc3ref`) | `make test-part-uc3` (known issue) |
| Balance, busiest cluster at most 1.15 x mean where no row exceeds the mean, unit testbench sample (the fast check) | every window | 22 of the 22 windows where it applies: 12 of 12 flat (worst 1.147), 10 of 10 reuse (worst 1.105); the six recurring hot-row windows of design review DR-20 1 of 6 (worst 1.180, against 6 of 6 and 1.117 before the lead slack and the seed key rule, known issues) | `make test-part-uc3` (known issue) |
| Partition objective at the top level, F_hw at least F_model - 0.1 x abs(F_model), every window of the three throughput tensors | every window | 636 of 780 on commit 99cf13e: 229 of 269 full, 310 of 413 flat, 97 of 98 reuse (worst gaps -0.973, -244.6 and -0.189); 657 of 780 (232, 330, 95; worst gaps -0.973, -28.2 and -0.189) before the read-port floor of the deadline, the look-ahead probe of dsk_rowcache and the victim queue of dsk_sched; 506 of 780 (213, 197, 96) before the lead slack of the batch rule and the load-weighted seed key rule | `make uc3-report` (known issue) |
| Balance at the top level, busiest cluster at most 1.15 x mean where no row exceeds the mean | every window | 404 of the 496 windows where it applies on commit 99cf13e: 306 of 398 flat (worst 1.393), 98 of 98 reuse (worst 1.125); every full window has a row above the mean. Before the read-port floor, the look-ahead probe and the victim queue 392 (295 flat, worst 1.367; 97 reuse, worst 1.152), before the lead slack and the seed key rule 379 (281 flat, worst 1.503; 98 reuse, worst 1.141) | `make uc3-report` (known issue) |
| Top-level CI cases against the reference model, both builds | all pass | product build: 96 of 96 generated (80 of the CI subset and 16 for cover points) and 11 of 11 hand-written cases pass. Two-cluster build: 41 of 41 generated and 11 of 11 hand-written cases pass. Every case meets the port rules of the test plan, section 3.2 (write order per C line, every C write response before the status write, writes only inside the job's C lines with k words strobed, or its status word) | `make test` (run by `make coverage`) |
| Every generated top-level case, two-cluster build | all pass | 321 of 321 pass, the three 200,000-nonzero throughput tensors included, on the RTL of this tree before the tree form of dsk_part_build's prefix sums (cycle-exact in `make test-part`). 75 of them first failed to start, because the testbench was rebuilt under the running target by a change of its files, and passed when rerun on a clean build | `make top-small-all` |
| Every generated top-level case, product build | all pass | 319 of 321 pass on the RTL before the lead slack and the seed key weight of dsk_part, in 11 minutes six at a time; perf_zipf_full_200k and perf_zipf_flat_200k fail only on their MAC-busy target (0.467 and 0.293 then, 0.464 and 0.287 on commit 99cf13e by `make perf`, known issues), with every element matching the model | `make top-all` |
| Random jobs of the sweep (test plan, section 5.11), two-cluster build | all pass | 1,600 of 1,600 pass on the RTL of commit 1f42d53 (draws 0 to 1,599, 39 minutes two at a time), with no violation of the partition deadline check in 4,132 checked windows (least slack 21 cycles). The nine rings with DECERR on a status write and the ring that exceeded the issue bound, which failed on the RTL of commit 5ebc117 (1,590 of 1,600 passed), pass, as do their reduced cases | `make top-random RANDOM_COUNT=800 RANDOM_START=0`, then `RANDOM_START=800` |
| Random jobs of the sweep, product build | all pass | 300 of 300 pass on the RTL of commit 1f42d53 (draws 0 to 299, 2 to 39 s each, 21 minutes in three runs two at a time), with no violation of the partition deadline check in 374 checked windows (least slack 25 cycles). On the RTL of commit 5ebc117 595 of draws 0 to 599 passed. The five failures were on ERR_CAUSE after DECERR on a status write, which dsk_cmd now reports; the one of them among draws 0 to 299 passes, and its reduced case passes in both builds. Draws 300 to 599 were not rerun | `make top-random RANDOM_BUILD=product RANDOM_COUNT=100` with `RANDOM_START` of 0, 100 and 200 |
| Drawn cases of the two-cluster CI set | all pass | 10 of 10 pass, 47 s one at a time | `make top-small-NAME` for each name of `TOP_RANDOM_CI` |
| Line and branch points of the RTL, Verilator coverage of the `make test` suite | at least 90% each | 99.9% of line points (1,216 of 1,217; the slot-drain wait of dsk_pe_cluster, which the parking queue keeps from being reached) and 99.5% of branch points (1,857 of 1,866: 3 in dsk_part_build, 2 in dsk_part_stop, 3 in dsk_wb_fadd, 1 in dsk_cmd), 9 exclusions, on commit 1b643f7 (`.ci/run`) | `make coverage` |
| Cover points of the test plan, section 8 | every point reached | 77 of 77, on commit 1b643f7 (`.ci/run`) | `make coverage` |
| Deliberate faults of the port rules (`dv/tb/faults.tsv`) | each stops its case on its own rule | 3 of 3 caught: wb_bucket_entry (order), wb_done_early (response), wb_strobe_word (address) | `make tb-faults` |
| Mutants of `dv/mutants/mutants.tsv` | each killed, or proved equivalent, at most two waived | 34 of 39 rows killed in the `.ci/run` of commit 1b643f7. M48 (the probe read-valid register of dsk_rowcache_probe set in reset) passed test-rowcache once the key beats of dsk_rowcache went through their intake buffer, and is killed by the probe's assertion that every result answers the probe of two cycles before. M06, M17 and M27 proved equivalent by eqy, M07 and M37 waived by reasoning (known issues) | `make mutants` |
| Synthesized netlist from X, every control output known after reset (Icarus) | every unit | pass for every unit as one target on the layout-configuration netlists of the RTL of commit 401d389 with the checker that counts grant outputs as control outputs (dsk_pe_cluster's netlist serves both configurations, because it takes no configuration parameter), about 10 minutes with JOBS=3 on a shared machine, the longest unit dsk_pe_cluster at 242 s of simulation. The routed netlists of dsk_cmd (commit 168b644), dsk_axi_rd and dsk_part_pass pass too (`GLS_FROM=pnr`) | `make gls-reset` |
| Top-level cases with one unit's netlist, two-cluster build | every unit passes | on the RTL of commit 401d389, fp32_order2_c0_k1_cin passes with the layout netlist of dsk_cmd, dsk_part, dsk_sched and dsk_rowcache in place of its RTL (builds of 2 to 11 minutes, 0.9 to 2.8 GB peak in Verilator). The gate-level build of dsk_sched leaves out the testbench's issue checker, which reads names inside its clusters. On the RTL of commit dcf801d the same case and hot_rows_k128 passed with the netlists of dsk_axi, dsk_coord, dsk_window, dsk_acc, dsk_wb and dsk_pe_lane (each of the 32 lanes), whose RTL the boundary registers leave unchanged except dsk_acc's; dsk_acc and dsk_pe_cluster (for dsk_pe) have not run a case on the present RTL (Verilator ran 17 minutes on the two cluster netlists without finishing). The Verilator builds take the flop cell from `syn/gls/cells_seq.sv` (known issues) | `make gls-top GLS_UNIT=UNIT` |

The throughput tensors of use case 2 (order 4, 200,000 nonzeros, FP32,
k = 128, 200-cycle memory at 64 bytes per cycle) are defined in the test
plan, section 6. The table gives their figures at the reset register
values on commit 99cf13e (`make perf`, whose runs `make uc3-report`
reused), with the read-port ceiling that the reference
model computes from the read beats of its own windows, partition and
victim orders (the use-class orders of dsk_sched and dsk_rowcache). The
idle split is the share of cluster-cycles from first issue to last write
that a cluster spent waiting, by cause.

| Figure (`make top-NAME`) | perf_zipf_full_200k | perf_zipf_flat_200k | perf_zipf_reuse_200k |
|---|---:|---:|---:|
| MAC busy (target at least 0.65) | 0.464 | 0.287 | 0.925 |
| Model read-port ceiling on MAC busy | 0.477 | 0.336 | 1.0 |
| Read port, beats per cycle | 0.970 | 0.871 | 0.354 |
| B rows fetched over window keys (target at most 1.15) | 0.288 | 0.245 | 0.023 |
| B rows fetched, hardware / model | 12,977 / 13,139 | 12,648 / 12,684 | 512 / 512 |
| C merges, hardware / model | 31,486 / 31,480 | 55,271 / 53,817 | 1,237 / 1,790 |
| C evictions / moves, hardware | 30,296 / 683 | 53,793 / 967 | 4 / 977 |
| C evictions / moves, model | 30,676 / 335 | 52,903 / 402 | 0 / 1,534 |
| Idle, waiting for a window | 0.002 | 0.001 | 0.003 |
| Idle, imbalance at a window's tail | 0.021 | 0.090 | 0.014 |
| Idle, waiting for a B line | 0.134 | 0.092 | 0.049 |
| Idle, accumulator hold or same-line distance | 0.007 | 0.004 | 0.000 |
| Idle, drain or merge back-pressure | 0.368 | 0.510 | 0.010 |
| Idle, operation waiting for its slot's drain (IDLE_SLOT) | 0.005 | 0.015 | 0.000 |
| IDLE_WINDOW on every cluster, cycles | 670 | 678 | 691 |
| Partition deadlines checked, violations, smallest slack in cycles | 268, 0, 188 | 412, 0, 122 | 97, 0, 27 |
| Windows meeting the partition objective (`make uc3-report`) | 229 of 269 | 310 of 413 | 97 of 98 |
| Windows meeting the balance limit where it applies (`make uc3-report`) | none applies | 306 of 398 | 98 of 98 |

Every element of the three tensors matches the reference model, and
the testbench's partition-deadline check passes every checked window.
Each `make top-NAME` fails only on the MAC-busy target on the full and
flat tensors. On the full and flat tensors MAC busy is compute cycles
over active cycles, and the active cycles follow the read beats, because
the port is 97% and 87% busy. The partition changes the read beats
through the C merges (8 beats each at k = 128): a moved row or an
evicted resident row adds one. Against the tree before the partitioner's
graph-copy overlap, deadline and pass rework (0.471, 0.295 and 0.855),
MAC busy rose to 0.924 on the reuse tensor (0.925 on commit 99cf13e),
where the partition bounds the time, and on the full and flat tensors it fell to 0.467 and 0.293
with 216 and 327 more C merges, and to 0.463 and 0.291 with the lead
slack and the seed key weight of dsk_part, with 436 and 410 more again.
In the last step the read beats rose by 3,360 and 2,896, which at the
port's occupancy accounts for 83% and 89% of the 4,197 and 3,699 extra
active cycles. The drop is the partition's effect on C residency, not a
loss in the compute path (known issues). With the read-port floor of the
deadline, the look-ahead probe of dsk_rowcache and the victim queue of
dsk_sched (commit 99cf13e) the full tensor gives 0.464 with 100 fewer C
merges and the flat tensor 0.287 with 110 more, its port occupancy
falling from 0.881 to 0.871 while IDLE_DRAIN rose from 0.484 to 0.510
and IDLE_SLOT fell from 0.029 to 0.015. These runs do not separate the
effects of the three changes. The parking queue of each cluster lets
operations on other slots pass an operation whose slot is still
draining, but the same cycles appear as drain back-pressure, because the
drains wait on the merge path and the read port is 97% and 87% busy. C
merges are 0.02% and 2.7% above the model on the full and flat tensors,
and B-row fetches within 2% of it on all three.

The eight clusters of dsk_pe alone come to about 2.1 million cells, past
what the flow handles in one run here, so `make synth` synthesizes each
unit alone and times it with `syn/dsk.sdc` at the slow corner (SS,
0.63 V, 100 C). The SDC gives every unit the same boundary: an input
arrives 900 ps after the edge and an output must settle by then (an
output delay of 2,100 ps), with 150 ps as the earliest change on both
sides, and `i_rst_n`, `i_stop` and `i_flush` arrive at 600 ps, because
they gate readies and valids on their way out. A path split between two
units is therefore held to one period in total, and a path from a unit
input to a unit output has no time. The SDC stops any run whose budgets
do not compose, as the earlier budgets of 900 ps on both inputs and
outputs did not. `make sta-top` times the assembled two-cluster block
with the units as their netlists (below). The slacks are before placement,
without wire parasitics or buffering of high-fanout nets, and leave the
reset paths to the layout flow. RAM wrappers
above 4,096 bits are tiled from the platform's fakeram (one port) and
fakeregfile (one read, one write) macros, which count as macros and not
as cells. dsk_sched and dsk_part are mapped module by module with the
flow's area script and dsk_acc cluster by cluster (`syn/pnr/config.mk`),
because flat runs of them had not finished in 30 minutes (dsk_part in
105 minutes). On commit 01da665 the product runs of dsk_part took 40
minutes (3.2 GB peak), of dsk_acc 35 minutes (2.1 GB) and of dsk_wb 14
minutes, with two to six runs sharing the eight cores.

dsk_part meets 3.0 ns at product size (`make synth-dsk_part`, table
below). Its worst path is the three gates behind `i_flush` on its way
to `o_win_ready`, which the SDC gives 300 ps, and its worst path into a
register (+681 ps) runs from the registered load outputs of
dsk_part_pass through the batch rule back to `o_load_sub` (59 levels).

The submodules below are timed alone, with their outputs at 30% of the
period. At product size on commit 01da665, dsk_part_seed gives 6,359
cells and +949 ps (`make synth-dsk_part_seed`, `i_lambda` into the
balance product, 26 levels), dsk_part_stop 33,129 cells, 4,012 um2 and
+723 ps (`make synth-dsk_part_stop`, `i_load` into the waiting window's
bound, 31 levels), and dsk_part_pass 374,148 cells, 48,016 um2 and
+583 ps (`make synth-dsk_part_pass`, 51 minutes, 2.1 GB peak), its worst
path running from the registered `o_load_add` through the batch rule to
`o_load_sub` (51 levels). The per-lane start-table copies of the scatter
(360,448 bits at product size) are RAM tiles. Earlier states of dsk_part
at product size are listed in the dsk_part notes.

The table gives the product configuration. Every row was measured with
the budgets of the present `syn/dsk.sdc`, on the commit in its RTL column, whose RTL
of the unit is the present one apart from assertions.

| Unit | Cells | Area (um2) | Macros | Worst setup slack | RTL | Make target |
|---|---:|---:|---:|---:|---|---|
| dsk_cmd | 43,302 | 5,954 | 0 | +499 ps (`o_flush`, against its 2,400 ps output delay) | current, commit 7f44443 | `make synth-dsk_cmd` |
| dsk_axi | 95,056 | 16,626 | 10 | +569 ps (`o_wr_dat_ready[0]`, 6 levels) | current, commit 01da665 | `make synth-dsk_axi` |
| dsk_coord | 97,776 | 19,616 | 84 | +452 ps (`o_nz[100]`, 10 levels) | current, commit 01da665 | `make synth-dsk_coord` |
| dsk_window | 63,731 | 69,184 | 224 | +507 ps (`o_nz_ready`, 8 levels) | current, commit 01da665 | `make synth-dsk_window` |
| dsk_part | 813,782 | 195,023 | 352 | +228 ps (`i_flush` to `o_win_ready`, 3 levels) | current, commit 01da665 (the same figures on 401d389) | `make synth-dsk_part` |
| dsk_sched | 596,253 | 241,522 | 608 | +139 ps (`i_stop` to `o_key_rd_en`, 5 levels) | current, commit 7f44443 (misses the area goal of 421,285 cells, known issue); 14 minutes, 2.6 GB peak | `make synth-dsk_sched` |
| dsk_rowcache | 322,212 | 218,982 | 384 | +424 ps | current, commit 401d389 | `make synth-dsk_rowcache` |
| dsk_pe_lane (one of 16 per cluster) | 13,971 | 1,750 | 0 | +851 ps (`i_fwd` to the alignment shift, 30 levels, submodule budgets) | current, commit 01da665 | `make synth-dsk_pe_lane` |
| dsk_pe_cluster (one of 8, with its 16 lanes) | 278,255 | 36,368 | 0 | +223 ps (`i_stop` to `o_op_ready`, 3 levels) | current, commit 401d389 (the same netlist as the layout configuration, because the cluster has no configuration parameter) | `make synth-dsk_pe_cluster` |
| dsk_acc | 691,223 | 172,871 | 256 | +544 ps (`i_rd_line` to a bank's read address, 26 levels) | current, commit 01da665 | `make synth-dsk_acc` |
| dsk_wb | 153,639 | 34,478 | 64 | +497 ps (`o_wr_dat[105]`, 9 levels) | current, commit 01da665 | `make synth-dsk_wb` |

The two-cluster, 512-nonzero configuration of `make pnr` was synthesized
unit by unit with `make synth-UNIT SYNTH_CONFIG=layout`. dsk_pe_lane and
dsk_pe_cluster take no configuration parameter, so their netlists are
those of the product rows above. These rows too were measured with the
present SDC.

| Unit | Cells | Area (um2) | Macros | Worst setup slack | RTL |
|---|---:|---:|---:|---:|---|
| dsk_cmd | 43,165 | 5,967 | 0 | +499 ps | current, commit 7f44443 |
| dsk_axi | 95,056 | 16,626 | 10 | +569 ps (`o_wr_dat_ready[0]`, 6 levels) | current, commit 01da665 |
| dsk_coord | 97,776 | 19,616 | 84 | +452 ps (`o_nz[100]`, 10 levels) | current, commit 01da665 |
| dsk_window | 41,431 | 21,004 | 56 | +507 ps (`o_nz_ready`, 8 levels) | current, commit 01da665 |
| dsk_part | 98,977 | 33,828 | 76 | +191 ps (`i_flush` to `o_win_ready`, 3 levels) | current, commit 03b85ed |
| dsk_part_pass (alone) | 29,644 | 3,853 | 0 | +932 ps | current, commit 01da665 |
| dsk_part_stop (alone) | 11,130 | 1,406 | 0 | +849 ps | current, commit 01da665 |
| dsk_part_seed (alone) | 3,704 | 452 | 0 | +1,005 ps | current, commit 01da665 |
| dsk_sched | 138,606 | 59,565 | 152 | +123 ps (`i_flush` to `o_part_ready`, 4 levels) | current, commit 7f44443 |
| dsk_rowcache | 125,082 | 179,282 | 312 | +454 ps | current, commit 03b85ed |
| dsk_pe_lane | 13,971 | 1,750 | 0 | +851 ps | current, commit 01da665 |
| dsk_acc | 174,684 | 43,623 | 64 | +489 ps | current, commit 401d389 |
| dsk_wb | 155,500 | 34,586 | 64 | +497 ps (`o_wr_dat[105]`, 9 levels) | current, commit 01da665 |

With the present SDC, the netlists of the RTL before the boundary
registers (commit f20b946, `make synth-UNIT SYNTH_CONFIG=layout`) fail
the unit budgets in four units:
dsk_part by 217 ps (`i_tap_valid` through the fill's pending records to
`o_win_ready`, and the resident-row lookup passed straight from the tap),
dsk_rowcache by 227 ps (the key beat's window parity to `o_key_ready`),
dsk_pe_cluster by 311 ps (`o_op_ready` after 1.2 ns of queue logic) and
256 ps (`i_acc_hold` to `o_acc_rd_valid`), and dsk_acc by 54 ps
(`i_wb_ready` to the drain stall event). Each output now leaves a flop
(unit notes of dsk_part, dsk_rowcache, dsk_pe and dsk_acc), and the ten
units meet the budgets (tables above).

`make sta-top` links the ten layout-configuration netlists of the
present RTL under a shell of dsk_top, about 1.52 million cells, and
times them at the slow corner before placement (1 min 29 s, 4.4 GB
peak). Setup slack is +454.5 ps, at a path inside dsk_rowcache, and
hold slack between registers +67.2 ps, with no failing endpoint. The
worst path through a unit port ends at the top port `o_csr_wready`
(+654 ps). On the netlists of commit f20b946 the run gave +168.1 ps,
its worst path leaving `o_op_ready` of dsk_pe's cluster 0 at 1,227 ps
and ending in dsk_part's stop logic after 62 levels. That path fits the
period as a whole, but its half in dsk_pe outran the 900 ps boundary,
which the unit runs now catch. Before placement the ports of dsk_top
are left out of the hold check, because their 150 ps minimum is met by
clock latency that only layout adds (`make pnr-dsk_cmd` meets it, below).

`make pnr` lays out the two-cluster configuration by unit, and a unit
above about 70,000 cells by its submodules, from `syn/pnr/config.mk` and
`syn/dsk.sdc`, and `make pnr-report` (`syn/pnr_report.py`) reads each
run's reports. The table lists every unit and the submodules that have a
layout configuration, with its layout figures or the reason it has none.
The synthesis figures of a submodule row are those of the netlist that
was laid out. A row of a commit before the present SDC was timed with
the earlier budgets, which for a submodule differ only in the arrival of
`i_rst_n`, `i_stop` and `i_flush` (900 ps instead of 600 ps), so its
slacks can only be lower than the present SDC would give.

| Unit or submodule | Layout | Make target |
|---|---|---|
| dsk_cmd | met on commit 168b644 with the composing port budgets (whose numbers the present SDC keeps): 46,421 placed cells at 48.3% utilization, routed, 0 DRC violations, WC setup +105 ps and hold +75 ps, BC setup +206 ps and hold +40 ps (58 minutes on three threads, 14.1 GB peak). The worst WC path runs from `i_rst_n` (600 ps) through the reset tree and the ready gate to `o_csr_wready` (795 ps against 900 ps). The routed netlist leaves reset with every control output known (`make gls-reset-dsk_cmd GLS_FROM=pnr`) | `make pnr-dsk_cmd` |
| dsk_axi (95,056 cells) | laid out by its two submodules, not whole. dsk_axi_rd (36,168 cells) and dsk_axi_wr (57,046) hold 93,214 cells in their own runs, 98% of the unit, and all 10 of its macros | `make synth-dsk_axi SYNTH_CONFIG=layout` |
| dsk_axi_rd (read side of dsk_axi, 36,168 cells after synthesis) | met: 41,968 placed cells at 50.5% utilization, routed, 0 DRC violations, WC setup +940 ps and hold +54 ps, BC setup +1,054 ps and hold +24 ps (4 h 3 min on four threads of a loaded machine, 14.0 GB peak). The routed netlist leaves reset with every control output known (`make gls-reset-dsk_axi_rd GLS_FROM=pnr`) | `make pnr-dsk_axi_rd` |
| dsk_axi_wr (write side of dsk_axi) | missed at the first attempt: it stopped in clock tree synthesis after 14 min 47 s. Its write-data buffers take data from the input ports straight into their 128x64 register-file tiles, and 2,688 tile pins violated hold (worst -293 ps at a write-data pin) against the 150 ps input minimum and the tiles' clock latency. The repair inserted 11,976 hold buffers, its limit of 20% of the instances, and stopped with -148 ps left. A second attempt was not run in the time available. Synthesis: 57,046 cells, 10 macros, worst setup slack +1,569 ps | `make pnr-dsk_axi_wr`, `make synth-dsk_axi_wr SYNTH_CONFIG=layout` |
| dsk_coord (97,776 cells) | laid out by its submodules, not whole. Seven array streams, six key products and two key sums hold 90,902 cells in their own runs, 93% of the unit, and all 84 of its macros. The range check, key pipeline and output queue of dsk_coord itself are in no submodule | `make synth-dsk_coord SYNTH_CONFIG=layout` |
| dsk_coord_stream (one of seven array streams of dsk_coord) | met at the second attempt: 10,476 placed cells and 12 macros at 22.6% utilization, routed, 0 DRC violations, WC setup +1,076 ps and hold +45 ps, BC setup +1,143 ps and hold +19 ps (29 min 26 s on two threads of a loaded machine, 5.3 GB peak). The first attempt stopped in clock tree synthesis: its beat buffer writes response data from the input ports straight into the 12 register-file tiles, 664 tile pins violated hold (worst -118 ps) against the 150 ps input minimum and the tiles' clock latency, and the repair stopped at its default limit of 20% of the instances with -29 ps left. The second lets the repair insert up to 40% (`syn/pnr/config.mk`, 2,347 hold buffers). The routed netlist leaves reset with every control output known (`make gls-reset-dsk_coord_stream GLS_FROM=pnr`). Synthesis: 7,106 cells, 12 macros, worst setup slack +1,157 ps | `make pnr-dsk_coord_stream`, `make synth-dsk_coord_stream SYNTH_CONFIG=layout` |
| dsk_coord_mul (one of six key products of dsk_coord) | met at the first attempt: 6,246 placed cells at 45.3% utilization, no macros, routed, 0 DRC violations, WC setup +865 ps and hold +67 ps, BC setup +1,516 ps and hold +34 ps (23 minutes on three threads of a loaded machine, 2.7 GB peak). It has no reset port, so no reset check applies. Synthesis: 6,293 cells, worst setup slack +961 ps | `make pnr-dsk_coord_mul`, `make synth-dsk_coord_mul SYNTH_CONFIG=layout` |
| dsk_coord_sum (one of two key sums of dsk_coord) | met: 1,970 placed cells at 50.2% utilization, routed, 0 DRC violations, WC setup +1,809 ps and hold +64 ps, BC setup +1,974 ps and hold +32 ps (8 minutes, 2.0 GB peak). It has no reset port, so no reset check applies. Synthesis: 1,701 cells, worst setup slack +1,743 ps | `make pnr-dsk_coord_sum`, `make synth-dsk_coord_sum SYNTH_CONFIG=layout` |
| dsk_window (41,431 cells) | missed after two attempts, on the RTL of this tree. The first (30% utilization, 2 um macro halo) ended global routing with congestion after 1 h 3 min, around the write data of the output-key table macros (277 congested regions, WC setup +319 ps after clock tree synthesis). The second (20%, 4 um halo) routed globally with no overflow and was killed by the machine's memory limit in detailed routing at 24.3 GB after 10 minutes. Best figure: WC setup slack +405 ps and no negative slack after global routing; routing, DRC, hold and the BC corner not measured. Both attempts ran with the port budgets before the present SDC, which gave unit outputs until 2,100 ps. Synthesis: 56 macros (slack in the table above) | `make pnr-dsk_window`, `make synth-dsk_window SYNTH_CONFIG=layout` |
| dsk_window_table (output-key hash table of dsk_window) | missed after two attempts on earlier RTL, whose sets were 472 bits wide instead of 380 (20,865 cells after synthesis). The first run was stopped by the machine's memory limit in detailed routing after 1 h 58 min, and the second was still in detailed routing (about 6,000 violations, 15 GB) when its figures were taken. Best figure: WC setup slack -7 ps (TNS -11 ps) after global routing, which the flow's repair did not remove | `make pnr-dsk_window_table` |
| dsk_part (97,890 cells on commit 04a14bc) | laid out by its submodules, not whole, because the single-engine unit stopped in global routing on congestion at 45% utilization. dsk_part_build, dsk_part_pass, dsk_part_out, dsk_part_fill and dsk_part_tables (of earlier RTL) and dsk_part_stop and dsk_part_seed (of commit 04a14bc) are laid out alone and hold all of its macros. The load, room and row registers and the table ports of dsk_part itself are in no submodule | `make synth-dsk_part SYNTH_CONFIG=layout` |
| dsk_part_build (prefix sums, row load and scatter of dsk_part) | met at the second attempt, on the RTL of this tree before the lead slack and the read-port floor (neither touches dsk_part_build): 17,826 placed cells and 24 macros at 26.2% utilization with a 6 um macro halo, routed, 0 DRC violations, WC setup +381 ps and hold +71 ps, BC setup +819 ps and hold +27 ps (31 minutes on four threads of a loaded machine, 14.0 GB peak). The first attempt (35%, 2 um halo) stopped in clock tree synthesis, where detailed placement found no site for a clock load buffer. The routed netlist leaves reset with every control output known (`make gls-reset-dsk_part_build GLS_FROM=pnr`). Synthesis: 12,402 cells, 24 macros, worst setup slack +637 ps | `make pnr-dsk_part_build`, `make synth-dsk_part_build SYNTH_CONFIG=layout` |
| dsk_part_pass (refinement pass of dsk_part) | met at the second attempt, on the first form of the boundary fix, in which the batch rule kept its own registered copy of the loads and room (29,737 cells after synthesis, +388 ps): 29,308 placed cells at 35.4% utilization, routed, 0 DRC violations, WC setup +169 ps and hold +52 ps, BC setup +1,190 ps and hold +27 ps (2 h 1 min on four threads of a loaded machine, 9.8 GB peak). The routed netlist leaves reset with every control output known (`make gls-reset-dsk_part_pass GLS_FROM=pnr`). The first attempt, before the fix, routed with 0 DRC violations and missed WC setup by 370 ps on a path from the input i_load to the output o_load_add. The present RTL registers the pass's outputs and weight inputs as well (dsk_part notes, section 8.4) and has not been laid out. Synthesized alone at this size it gives 29,644 cells and +932 ps (table above) | `make pnr-dsk_part_pass` |
| dsk_part_hist (label histogram inside dsk_part_pass) | met: 719 placed cells at 37.6% utilization, routed, 0 DRC violations, WC setup +662 ps and hold +105 ps, BC setup +951 ps and hold +50 ps (10 minutes on four threads, 1.7 GB peak). Synthesis: 657 cells, worst setup slack +816 ps. It is also placed within the dsk_part_pass layout | `make pnr-dsk_part_hist`, `make synth-dsk_part_hist SYNTH_CONFIG=layout` |
| dsk_part_out (leftover pass and output sweeps of dsk_part) | missed after two attempts, on the RTL of this tree before the lead slack and the read-port floor. The first (45%, 2 um halo) stopped in detailed placement with 18 output buffers unplaced (4 minutes). The second (30%, 4 um halo) routed with 0 DRC violations (23 minutes of detailed routing, 16.7 GB peak) and stopped in the final report on a VDD connectivity failure of the power grid check (PSM-0069), so the final WC and BC figures were not written. Best figure: WC setup slack +315 ps and no negative slack after global routing. Synthesis: 20,133 cells, 32 macros, worst setup slack +548 ps | `make pnr-dsk_part_out`, `make synth-dsk_part_out SYNTH_CONFIG=layout` |
| dsk_part_fill (window copy of dsk_part) | met at the second attempt, on commit 401d389: 6,559 placed cells and 16 macros at 21.1% utilization, routed, 0 DRC violations, WC setup +627 ps and hold +58 ps, BC setup +893 ps and hold +12 ps (41 minutes on two threads of a loaded machine, 5.9 GB peak). The routed netlist leaves reset with every control output known (`make gls-reset-dsk_part_fill GLS_FROM=pnr`). The first attempt, on the RTL before its directory lookup left from a tap-stage register, missed BC hold by 0.1 ps on one path | `make pnr-dsk_part_fill`, `make synth-dsk_part_fill SYNTH_CONFIG=layout` |
| dsk_part_tables (placement and home tables of dsk_part) | met at the first attempt, on the RTL of this tree before the lead slack and the read-port floor (neither touches dsk_part_tables): 14,735 placed cells and 4 macros at 45.9% utilization, routed, 0 DRC violations, WC setup +1,235 ps and hold +13 ps, BC setup +1,679 ps and hold +22 ps (26 minutes on four threads of a loaded machine, 6.0 GB peak). It has no reset port, so no reset check applies. Synthesis: 14,792 cells, 4 macros, worst setup slack +1,632 ps | `make pnr-dsk_part_tables`, `make synth-dsk_part_tables SYNTH_CONFIG=layout` |
| dsk_part_stop (phase sequence, deadline and stops of dsk_part) | met at the first attempt, on commit 04a14bc: 11,088 placed cells at 45.9% utilization, no macros, routed, 0 DRC violations, WC setup +858 ps and hold +69 ps, BC setup +1,551 ps and hold +45 ps (16 min 11 s on two threads of a loaded machine, 3.8 GB peak). The routed netlist leaves reset with every control output known (`make gls-reset-dsk_part_stop GLS_FROM=pnr`). Synthesis: 11,130 cells, worst setup slack +849 ps | `make pnr-dsk_part_stop`, `make synth-dsk_part_stop SYNTH_CONFIG=layout` |
| dsk_part_seed (seed rows of dsk_part) | met at the first attempt, on commit 04a14bc: 3,857 placed cells at 47.2% utilization, no macros, routed, 0 DRC violations, WC setup +912 ps and hold +67 ps, BC setup +1,138 ps and hold +52 ps (6 min 18 s on two threads of a loaded machine, 1.9 GB peak). The routed netlist leaves reset with every control output known (`make gls-reset-dsk_part_seed GLS_FROM=pnr`). Synthesis: 3,704 cells, worst setup slack +1,005 ps | `make pnr-dsk_part_seed`, `make synth-dsk_part_seed SYNTH_CONFIG=layout` |
| dsk_sched (138,606 cells on commit 7f44443) | laid out by its submodules, not whole. Two copies of dsk_sched_cluster, the key list and the record and row banks hold 138,439 cells in their own runs on the present RTL, and all 152 of its macros | `make synth-dsk_sched SYNTH_CONFIG=layout` |
| dsk_sched_cluster (dsk_sched per cluster) | not laid out, not reached. Synthesis: 65,015 cells, 68 macros, worst setup slack +355 ps (63,992 cells and +837 ps before the victim queue), mapped module by module with the area script as dsk_sched is | `make synth-dsk_sched_cluster SYNTH_CONFIG=layout`, `make pnr-dsk_sched_cluster` |
| dsk_sched_keys (window key list of dsk_sched) | met at the first attempt, on RTL that the victim queue leaves unchanged: 3,274 placed cells at 47.6% utilization, no macros, routed, 0 DRC violations, WC setup +1,006 ps and hold +45 ps, BC setup +1,111 ps and hold +34 ps (20 min 27 s on two threads of a loaded machine, 1.9 GB peak). No reset check of the routed netlist was run, because the layout build was not kept. Synthesis: 3,151 cells, worst setup slack +1,082 ps | `make pnr-dsk_sched_keys`, `make synth-dsk_sched_keys SYNTH_CONFIG=layout` |
| dsk_sched_banks (row table of dsk_sched, the wider of its two window stores) | met at the second attempt (the first found no macro tiling at 45%): 4,202 placed cells and 8 macros at 21.0% utilization, routed, 0 DRC violations, WC setup +708 ps and hold +54 ps, BC setup +977 ps and hold +53 ps (21 min 19 s on two threads of a loaded machine, 3.9 GB peak). The routed netlist leaves reset with its read grants, its only control outputs, known (`make gls-reset-dsk_sched_banks GLS_FROM=pnr`). Synthesis: 2,629 cells, 8 macros, worst setup slack +916 ps | `make pnr-dsk_sched_banks`, `make synth-dsk_sched_banks SYNTH_CONFIG=layout` |
| dsk_sched_resident (resident rows inside dsk_sched_cluster) | not laid out, not reached. Synthesis: 26,525 cells, 36 macros, worst setup slack +387 ps (25,880 cells and +86 ps before the victim queue). It is part of the dsk_sched_cluster layout | `make synth-dsk_sched_resident SYNTH_CONFIG=layout`, `make pnr-dsk_sched_resident` |
| dsk_rowcache (117,712 cells) | laid out by its submodules, not whole. The data banks, fetch pipeline, tag table, two cluster ports, key tables and walk hold 103,813 cells in their own runs, 88% of the unit, and all 280 of its macros. The MSHR state of dsk_rowcache itself is in no submodule | `make synth-dsk_rowcache SYNTH_CONFIG=layout` |
| dsk_rowcache_data (data banks and crossbar of dsk_rowcache) | not laid out, not reached. Synthesis: 37,236 cells, 32 macros, worst setup slack +768 ps | `make synth-dsk_rowcache_data SYNTH_CONFIG=layout`, `make pnr-dsk_rowcache_data` |
| dsk_rowcache_fetch (row fetch address pipeline of dsk_rowcache) | not laid out, not reached. Synthesis: 22,984 cells, worst setup slack +515 ps | `make synth-dsk_rowcache_fetch SYNTH_CONFIG=layout`, `make pnr-dsk_rowcache_fetch` |
| dsk_rowcache_slots (tag table, slot state and victim queue of dsk_rowcache) | missed after two attempts, at 20% utilization (224 macros, 62,921 um2 of macro area). The first, with the 2 um macro halo of the other units, stopped in clock tree synthesis, where detailed placement found no site for one long-wire buffer inside the macro block (1 h 9 min). The second, with a 6 um halo, placed and routed globally and was killed by the machine's memory limit in detailed routing at 18.5 GB peak (1 h 1 min, while syntheses and simulations shared the machine). Best figure: WC setup slack +1,994 ps and no negative slack after global routing, 69,697 um2 at 21% utilization; routing, DRC, hold and the BC corner not measured. Synthesis: 19,345 cells, 224 macros, worst setup slack +274 ps (input i_gen through the tag compare to a register). Every output comes from a register, and no input reaches an output | `make pnr-dsk_rowcache_slots`, `make synth-dsk_rowcache_slots SYNTH_CONFIG=layout` |
| dsk_rowcache_port (one of two cluster ports of dsk_rowcache) | met at the first attempt: 9,956 placed cells at 49.6% utilization, no macros, routed, 0 DRC violations, WC setup +586 ps and hold +76 ps, BC setup +923 ps and hold +52 ps (27 min 53 s on two threads of a loaded machine, 3.8 GB peak). The routed netlist leaves reset with every control output known (`make gls-reset-dsk_rowcache_port GLS_FROM=pnr`). Synthesis: 8,995 cells, worst setup slack +702 ps | `make pnr-dsk_rowcache_port`, `make synth-dsk_rowcache_port SYNTH_CONFIG=layout` |
| dsk_rowcache_keys (key tables of dsk_rowcache) | met at the first attempt: 7,156 placed cells and 16 macros at 20.7% utilization, routed, 0 DRC violations, WC setup +743 ps and hold +60 ps, BC setup +989 ps and hold +23 ps (19 min 50 s on two threads of a loaded machine, 7.2 GB peak). The routed netlist leaves reset with every control output known (`make gls-reset-dsk_rowcache_keys GLS_FROM=pnr`). Synthesis: 4,675 cells, 16 macros, worst setup slack +875 ps | `make pnr-dsk_rowcache_keys`, `make synth-dsk_rowcache_keys SYNTH_CONFIG=layout` |
| dsk_rowcache_walk (key copies and allocation walk of dsk_rowcache) | met at the second attempt (the first found no macro tiling at 45%): 4,596 placed cells and 8 macros at 20.7% utilization, routed, 0 DRC violations, WC setup +1,269 ps and hold +29 ps, BC setup +1,719 ps and hold +44 ps (18 min 27 s on two threads of a loaded machine, 4.2 GB peak). The routed netlist leaves reset with every control output known (`make gls-reset-dsk_rowcache_walk GLS_FROM=pnr`). Synthesis: 2,401 cells, 8 macros, worst setup slack +1,467 ps | `make pnr-dsk_rowcache_walk`, `make synth-dsk_rowcache_walk SYNTH_CONFIG=layout` |
| dsk_rowcache_probe (tag-table copy of dsk_rowcache's look-ahead probe) | missed at the first attempt: it stopped in clock tree synthesis. The tag copy takes the tag table's writes from its input ports straight into 32 register-file tiles, and 1,761 tile pins violated hold (worst -332 ps at a write enable) against the 150 ps input minimum and the tiles' clock latency (their clock wires average 234 um). The repair stopped at its limit of 20% of the instances with -240 ps left, too far for a wider buffer allowance to close. In the block, these inputs come from registers of dsk_rowcache_slots on the same clock tree, which the port budget does not model. Synthesis: 4,016 cells, 9,197 um2, 32 fakeregfile_128x64 tiles, worst setup slack +1,403 ps (input i_probe through the tag set fold to a tile's read address) | `make pnr-dsk_rowcache_probe`, `make synth-dsk_rowcache_probe SYNTH_CONFIG=layout` |
| dsk_pe_lane | met on earlier RTL: 0 DRC violations, WC setup +795 ps and hold +52 ps, BC setup +1,522 ps and hold +23 ps (35 minutes on two cores) | `make pnr-dsk_pe_lane` |
| dsk_pe_cluster (dsk_pe per cluster, front end with 16 lane macros) | not laid out, not reached. dsk_pe_cluster has no parameter, so the layout configuration is the product cluster. `make pnr-dsk_pe_cluster` sets `DSK_LANE_MACRO=1`, which reads the lane as a macro (LEF, WC and BC Liberty and GDS) from the `make pnr-dsk_pe_lane` run in the same build folder, so that run comes first and the flow places and routes the front end alone. The front end is about 55,000 cells (278,255 for the cluster with its lanes, less 16 lanes of 13,971), found by subtraction, because the front end alone was not synthesized. The cluster with its lanes synthesizes at +223 ps (table above) | `make synth-dsk_pe_cluster SYNTH_CONFIG=layout` (with the lanes), `make pnr-dsk_pe_cluster` |
| dsk_acc (173,501 cells) | laid out by its submodule, not whole. Its two copies of dsk_acc_cluster hold 166,004 cells in the unit run, 96% of the unit, and all 64 of its macros | `make synth-dsk_acc SYNTH_CONFIG=layout` |
| dsk_acc_cluster (dsk_acc per cluster, 83,195 cells) | laid out by its submodule, not whole. dsk_acc_wbb holds 47,896 cells in its own run, 58% of the cluster. The banks and their ports, zero flags, read pipelines, drain engine and output queue of dsk_acc_cluster itself (about 35,300 cells by subtraction, and all 32 macros) are in no submodule. Synthesis: 32 macros, worst setup slack +704 ps | `make synth-dsk_acc_cluster SYNTH_CONFIG=layout` |
| dsk_acc_wbb (write-back buffer of dsk_acc_cluster) | met at the first attempt: 49,749 placed cells at 47.7% utilization, no macros, routed, 0 DRC violations, WC setup +7 ps and hold +82 ps, BC setup +566 ps and hold +52 ps (2 h 21 min on two threads of a loaded machine, 15.3 GB peak). The gate-level reset check did not run on the routed netlist: it finds no output that its naming rule counts as control, because the hit, retire and direct-write strobes (o_rd_hit, o_dr_hit, o_retire_bank, o_wr_direct) are not named so. Synthesis: 47,896 cells, 0 macros, worst setup slack +143 ps, on the path between two ports from i_dr_bank_busy to o_count | `make pnr-dsk_acc_wbb`, `make synth-dsk_acc_wbb SYNTH_CONFIG=layout` |
| dsk_wb (155,500 cells) | laid out by its submodules, not whole. dsk_wb_order, dsk_wb_buf, dsk_wb_table, dsk_wb_addr and the 16 dsk_wb_fadd lanes hold all 64 macros and all logic except the drain input skid, the per-entry state bits, fill control and the two request skids. The submodules synthesized alone total more cells than the flat unit, so the remainder is not read by difference | `make synth-dsk_wb SYNTH_CONFIG=layout` |
| dsk_wb_buf (merge-buffer banks, read-add pipeline and write-beat queue of dsk_wb) | not laid out, not reached. Synthesis: 37,849 cells, 64 macros, worst setup slack +644 ps | `make synth-dsk_wb_buf SYNTH_CONFIG=layout`, `make pnr-dsk_wb_buf` |
| dsk_wb_table (row address table of dsk_wb) | not laid out, not reached. Synthesis: 29,380 cells, worst setup slack +851 ps | `make synth-dsk_wb_table SYNTH_CONFIG=layout`, `make pnr-dsk_wb_table` |
| dsk_wb_order (same-key merge order of dsk_wb) | not laid out, not reached. Synthesis: 44,012 cells, worst setup slack +833 ps | `make synth-dsk_wb_order SYNTH_CONFIG=layout`, `make pnr-dsk_wb_order` |
| dsk_wb_fadd (one of 16 adder lanes of dsk_wb) | met: 2,422 placed cells at 45.5% utilization, routed, 0 DRC violations, WC setup +1,039 ps and hold +87 ps, BC setup +1,626 ps and hold +50 ps (13 minutes, 2.2 GB peak). It has no reset port, so no reset check applies. Synthesis: 2,490 cells, worst setup slack +1,201 ps | `make pnr-dsk_wb_fadd`, `make synth-dsk_wb_fadd SYNTH_CONFIG=layout` |
| dsk_wb_addr (C row address pipeline of dsk_wb) | met at the first attempt: 12,184 placed cells at 45.8% utilization, no macros, routed, 0 DRC violations, WC setup +668 ps and hold +26 ps, BC setup +1,417 ps and hold +27 ps (15 min 28 s on two threads of a loaded machine, 4.1 GB peak). The routed netlist leaves reset with every control output known (`make gls-reset-dsk_wb_addr GLS_FROM=pnr`). Synthesis: 12,251 cells, worst setup slack +807 ps | `make pnr-dsk_wb_addr`, `make synth-dsk_wb_addr SYNTH_CONFIG=layout` |

## Known issues

Each line names an unmet target, a missing feature or a failing check.

- A two-core run of `.ci/run` takes 73 minutes (4,358 s on commit 1b643f7), above the limit of 60. The same steps took 37 minutes on commit fae32e4, and every step, lint and elab included, took 1.6 to 2.0 times as long in the later run, with as many tests, mutants and proofs (194, 39 and 8). The cause was not found, and no step was shortened.
- The port budgets compose at the boundaries of the ten units and of dsk_top only. A submodule laid out alone gives its outputs 30% of the period, as its inputs have, so a submodule layout signs off its internal paths, and its boundary paths are timed whole only before placement, by `make synth-UNIT` and `make sta-top`. Of the units, only dsk_cmd has been laid out with the composing budgets.
- `make sta-top` times the assembled block before placement with ideal clocks, so it sees no clock skew between units, and it leaves out the reset paths, as every timing run before placement does. The reset gates on the unit outputs are timed in layout only, and only dsk_cmd's have been (`i_rst_n` to `o_csr_wready`, +105 ps). An integrator must bring `i_rst_n` to the block within 600 ps of the edge (interface specification, section 2.3).
- The throughput, idle, partition and use-case-3 figures of the measured results were taken on commit 99cf13e. The boundary registers of commit 401d389 take a window into dsk_part and a key beat into dsk_rowcache a cycle later, send the resident-row lookup a cycle later and form dsk_pe's ready a cycle ahead, and `make perf`, `make uc3-report` and `make uc3-idle` were not rerun on them. The dsk_part proofs (part:count, part:owner, part:carry) were last run on commit b5706cb.
- MAC busy misses 0.65 on perf_zipf_full_200k (0.464) and perf_zipf_flat_200k (0.287), and meets it on perf_zipf_reuse_200k (0.925), on commit 99cf13e (`make perf`). The first two also stay below their figures on the tree before the partitioner's graph-copy overlap, deadline and pass rework (0.471 and 0.295), and the reuse tensor is above its 0.855. On the first two the read port is 97% and 87% busy, and the model's read-port ceiling with the victim orders of this RTL is 0.477 and 0.336, so one read beat per cycle cannot carry these tensors. The two figures fell to 0.467 and 0.293 with that rework and to 0.463 and 0.291 with the lead slack and the seed key weight of dsk_part. Each step added C merges (216 and 327, then 436 and 410), whose read beats account for 83% and 89% of the extra active cycles of that step (measured results), so the drop follows the partition's effect on C residency and not the compute path. The read-port floor of the deadline, the look-ahead probe and the victim queue of dsk_sched moved them to 0.464 and 0.287, with 100 fewer and 110 more C merges.
- On the full and flat tensors the drains wait on the merge path, which shares the read port. The head-of-line part of that wait (MAC operations of other slots held behind an operation on a slot still draining), which the testbench measured at 27.6% and 38.9% of cluster-cycles, is removed by a parking queue in each cluster (dsk_pe notes, section 5.1), and IDLE_SLOT fell from 0.282 and 0.402 to 0.014 and 0.026 (`make perf`). MAC busy did not change (0.4712 and 0.2948), because those cycles reappear as IDLE_DRAIN (0.342 and 0.479) while the read port stays the limit. The cluster's own wait for its slot in the lane pipeline is kept as a guard and is no longer reached in those runs. On commit 99cf13e IDLE_SLOT is 0.005 and 0.015 and IDLE_DRAIN 0.368 and 0.510 (`make perf`).
- On perf_zipf_reuse_200k the model makes 1,790 C merges and the hardware 1,237, and the model moves 1,534 rows where the hardware moves 977; on perf_zipf_full_200k and perf_zipf_flat_200k the hardware moves 683 and 967 rows against the model's 335 and 402 (`make perf`, commit 99cf13e). The hardware's partition differs from the model's unbudgeted refinement: it stops at each window's deadline, and its seed moves carried rows to the clusters with the least room (design review DR-20), which the model's seed does not.
- The partition targets of use case 3 are missed at the top level (`make uc3-report` on commit 99cf13e, every window of the three throughput tensors, product build, reset registers). The objective reaches F_model - 0.1 x abs(F_model) in 229 of 269 full, 310 of 413 flat and 97 of 98 reuse windows (232, 330 and 95 before the read-port floor of the deadline, the look-ahead probe of dsk_rowcache and the victim queue of dsk_sched, 213, 197 and 96 before the lead slack of the batch rule and the load-weighted seed key rule, 193, 145 and 97 before the partitioner's graph-copy overlap, deadline and pass rework), with worst gaps of -0.973 (full window 0, F_hw 0.8 against F_model 27.7), -244.6 (flat window 79, F_hw -30.2 against F_model -0.12) and -0.189 (reuse window 0). The balance limit holds in 306 of the 398 flat windows where it applies (worst 1.393, window 93) and in all 98 reuse windows (worst 1.125); every full window has a row above the mean. Every window stops on the deadline (stop code 3) except the last window of the flat and reuse jobs, which stops on no gain (code 2), and all but four windows stop after one refinement round, so the deadline of the compute bound limits the objective (dsk_part notes, section 14). The first window of each job has a deadline of 0. Of the 103 flat windows that miss the objective, 60 have F_model within 20 of zero (design review DR-27), and in the same context the model's own refinement exceeds 1.15 in 116 of the 398 flat windows where the balance limit applies; the hardware misses the limit in 9 windows where the model meets it.
- The partition targets of use case 3 are missed on the dsk_part unit testbench's sample (`make test-part-uc3`, run as a known issue, rerun on commit 99cf13e with the figures below, the first 12 windows of the flat and full tensors and the 10 windows of the reuse tensor in 20,000 nonzeros; the acceptance is `make uc3-report`, below). The objective reaches 90% of the model's in 28 of 34 windows (9 of 12 flat, 10 of 12 full, 9 of 10 reuse), and the balance limit holds in all 22 windows where it applies (flat worst 1.147, reuse worst 1.105; every full window has a row above the mean). Every window stops at its deadline after the one guaranteed refinement round, because build, scatter, seed and leftover take 326 to 1,197 cycles against deadlines of 224 to 1,634 (0 for the first window of each tensor), the deadline being taken from the first cluster to run out of work (dsk_part notes, section 9.1). The target prints the per-window phase cycles, rounds, deadline and stop code, and `python3 dv/unit/part/part_windows.py rounds build/part/uc3/uc3.txt build/part/uc3/uc3.out` the objective after one to three rounds from the unit's seed. Of the six windows missed, flat_w07 needs a second round, full_w00 and reuse_w00 (first windows, deadline 0) three and two, and flat_w04, flat_w09 and full_w01 reach the target in no number of rounds from their one-level seed. Without a budget the pass reference meets the objective in 33 of 34 windows (flat_w06 falls short after three attempts at the seed key rule, dsk_part notes, section 13.1). The scatter takes W / N plus 10 to 21 cycles and the row load R / N plus 4 to 25 (dsk_part notes, section 14).
- The refinement passes of dsk_part, run without a budget, do not reach the use-case-3 objective in every window, which the architecture requires of them before any budget or deadline is tuned. The pass reference misses it in flat_w06 of the 34-window sample (the reference self-test of `make test-part`) and in 2 flat and 4 full windows of the first 40 windows of each throughput tensor (`python3 dv/unit/part/part_windows.py compare --windows 40`), and a budget or deadline can only lower the objective of the passes (dsk_part notes, section 13.1).
- No test checks that dsk_part stops a window on its deadline at the first pass boundary where the stop rule holds (dsk_part notes, section 9). The check of `make test-part` accepts the deadline code at any pass end after the first round, and the top-level deadline check tests only that the deadline is a lower bound on the clusters' need, so a stop that came too late or too early would pass both (design review DR-18).
- On the six recurring hot-row windows of design review DR-20 in `make test-part-uc3` the balance limit holds in 1 of 6 (worst 1.180), against 6 of 6 (worst 1.117) before the lead slack of the batch rule and the load-weighted seed key rule, while the objective now holds in 6 of 6. The first window's round packs light rows beside their hot rows up to the balance cap, which leaves 13 to 22 rows of room (6 to 14 before) on the clusters that the hot rows move to in each later window. Those windows fill every cluster's row room exactly, so the leftover pass gives those clusters that many light rows, and at the reset weights no refinement move off them gains (dsk_part notes, section 14).
- The read-port bound of dsk_part's window deadline (design review DR-25) is built only for the oldest compute-side window. The floor waits for the B lines that dsk_rowcache still owes that window, those of its fetches and those of its rows that a probe of a tag-table copy ahead of the allocation walk has found neither resident nor in flight (dsk_rowcache notes, section 8.2). The per-cluster bound from the younger window's missing rows is not built, so the deadline is still early where those rows hold the first cluster to run out: the probe reaches the younger window only once the older window has a slot for every row, which is usually after the next window is taken, and dsk_rowcache, which holds the probe results, sees which cluster needs a row only at its request (dsk_part notes, section 9.1). On commit 99cf13e the testbench's partition-deadline check finds no violation in the 777 checked windows of the three throughput tensors (smallest slacks 188, 122 and 27 cycles, `make perf`), so no deadline was late there, and IDLE_WINDOW is 670, 678 and 691 cycles on every cluster, against 628, 670 and 669 on the RTL of the first floor, before the lines still to fetch, the lead slack and the victim queue. The floor causes none of that change: a copy of commit a186501 (whose dsk_part_seed picks the same cluster by a different compare) with the owed lines tied to zero in dsk_top gives the partition records of commit 99cf13e, deadlines included, and the same IDLE_WINDOW in the three tensors and in heavy_row_window_k128 (`make top-NAME` on the copy, which is not a target of the project). On heavy_row_window_k128 IDLE_WINDOW is 690 cycles (`make uc3-idle`), against 778 before the victim queue of dsk_sched, where it was the same with and without the lines still to fetch.
- The lanes of dsk_part take a waiting window only after the older window's result is taken on o_out, so the build engine's work is hidden only when the older window leaves the lanes after the newer window's scatter ends (dsk_part notes, section 14).
- The two hand-over windows of `make test-part` (dr24_hand_early and dr24_hand_built, design review DR-24) reach the stop only while the older window's first refinement round ends within about 80 cycles of where it ends now, because the held products that set its deadline (`DR24_BUSY` in `dv/unit/part/part_windows.py`) were chosen from a run. A change of dsk_part's phase cycles can need them chosen again, and the check then fails on the missing hand-over.
- A stop, flush or reset of dsk_part while a window is held behind the lanes and the lanes refine is reached at the top level only by the two-cluster cover cases abort_phase_held and reset_phase_held, which wait for that state at dsk_part's ports (`wait_part_held` of the test script) before they abort or reset. The phase cases reach a window held behind the lanes, but no longer while the lanes refine: slverr_rd_coord_phase_compute and index_err_phase_merge, which reached it on earlier RTL, reach a held window only outside refinement on the present RTL (`make top-small-NAME`, tb_part_record counts).
- dsk_part's leftover pass takes three cycles per word of rows rather than two, because its matching is registered ahead of the load sums (dsk_part notes, section 7).
- dsk_sched misses its area goal of 421,285 cells (half of its former 842,570) at product size after two attempts: `make synth-dsk_sched` gives 596,253 cells and +139 ps on commit 7f44443 (14 minutes). The attempts gave 625,375 cells with the tap-built record copy and 593,060 with the per-slot state in one RAM word, before the victim queue. In the 593,060-cell run each of the eight clusters holds about 65,000 cells, of which the resident-row module is about 25,500 (its own logic, after its per-slot use class, queued mark and latest window moved into one RAM word), the key index about 13,600 (its valid bits, 1,024 per cluster, stay in flops), the cluster's own control about 11,500 and its FIFOs about 8,000. The record and row banks of the tap-built record copy hold 69,792 cells. The run maps module by module with the area script. The owned, unindexed and returns-to-ignore flags (2,048 bits per cluster) stay in flops, with their reasons in the dsk_sched notes, section 8.
- The relaxed victim search of dsk_sched (dsk_sched notes, section 6) is enabled only when the C-row level is above half a cluster's rows. The gate was added because the key index's one-hit assertion fired with the search enabled at every level. The cause was found in the assertion: between lookups the way compare runs on the last array read under the current valid bits, so a stale copy of a key could show as a second hit in a cycle with no lookup (`make test-sched-index` reproduces it with one bank). The assertion now holds in lookup cycles only, and the bank is unchanged. The gate was kept, because `make top-perf_zipf_flat_200k` with the search enabled at every level was not run to its end. The victim queue of dsk_sched leaves the gate as it was.
- dsk_part's proofs hold PART_BUDGET at zero, so no refinement move is checked by a proof (the dsk_part unit testbench checks moves). Their depths follow the dsk_part RTL and are 73 (part:count), 79 (part:owner) and 136 (part:carry). On RTL b5706cb, which has the read-port floor of the stop logic with the B lines still to fetch, the hand-over's build and scatter counts and the split into dsk_part_intake and dsk_part_state, part:count (550 s), part:owner (454 s) and part:carry (862 s) passed at those depths with their reach tasks, whose covers lie at steps 72, 78 and 135 as on the RTL before (`make formal-part-count`, `make formal-part-owner`, `make formal-part-carry`, one at a time; formal proofs document, section 3.2), so no depth was changed. part:owner and part:carry also passed at depths 77 and 132 on the dsk_part before its split into dsk_part_seed and dsk_part_stop. The harness drives the row cache's owed lines at zero, so the deadline floor of the B lines owed and still to fetch is checked by `make test-part` only. part:owner holds its windows of one or two nonzeros at their earliest timing, and part:carry two one-nonzero windows at that timing under the reset PART weights, because with the timing free part:owner had not finished frame 71 after 931 s and part:carry with free weights had not finished frame 129 after 29 minutes. part:carry checks a_carry_owner, which reads a carried row back against the cluster of its previous row. The planted faults of dsk_part are caught on b5706cb (`make formal-fault-<fault>`): row_uncounted and row_id_plus by part:count (steps 69 and 70), row_id_word by part:owner (step 72) and carry_aff_zero by part:carry (step 133). The original line of carry_aff_zero had been gone from dsk_part_build since its row load was pipelined, so no fault of a_carry_owner could run on the RTL of the earlier passes at depth 136; the fault now sets the carried-row affinity register fin_aff_r to zero.
- sched:bound (depth 37) checks the whole issue limit of a first window of one nonzero offered in cycles 2 to 6 and of a first window of two nonzeros offered in cycle 3, and no other window. Depth 60 did not finish in 50 minutes. sched:second passed at depth 61 with its reach task (2,452 s). It checks the inherited limit of a one-nonzero second window offered while a first window offered in cycle 2 is open. A second window of two nonzeros and every window after the second are checked by the simulation checker only. sched:once passed at depth 31 with its reach task. The planted fault walk_stuck is caught at depth 31 (step 30) and missed at 30. mac_window, wend_early and wend_held are caught (wend_held at depth 37, step 32). `make formal` as one target was last run on an earlier tree and stopped after 70 minutes (formal proofs document, section 3.1). The tasks were since run one at a time (section 3.2), and the wb, axi, coord and sched:cover results stand from earlier runs. `make formal-ci` took 146 s on two cores of the shared machine (333 s in an earlier run under more load).
- At the reset registers the reference model's own partition misses the balance limit in 92 of 398 applicable windows of the flat tensor (worst 1.43), because carried rows stay put at the default PART_MOVE_COST and balance weight.
- In moved-row cases whose middle windows the model cannot place exactly, C_MOVE is checked against bounds only (test plan, decision 17), and in those jobs the lower bound is one move.
- The float bound is relaxed by 2^-150 per term for elements whose exact value lies below the smallest FP32 normal number, because a relative bound cannot hold there (design review DR-13).
- dsk_acc times only with the flow's hierarchical synthesis. A flat run of the current RTL was not tried.
- The synthesis slacks are before placement with unbuffered high-fanout nets (for example the row-cache slot manager's c_slot_r, fanout 133), so placement can change them.
- At two clusters, while the next window's key list is loaded, each dsk_rowcache key bank counts use events only every other cycle, so a cluster whose last uses all fall in one bank is slowed for that time (`make test-rowcache-2cl`, bank pair group: 256 reads in 384 cycles; 256 cycles without the load, measured on a copy of the testbench before the port registers of the slot manager, not by a make target). At eight clusters the loss is one cycle in eight.
- `make pnr` does not lay out the two-cluster configuration whole, and not every unit and submodule of the layout table has been laid out (`make pnr-report` for the runs in a build folder). Met: dsk_cmd (present RTL, composing budgets, routed netlist passes the reset check), dsk_pe_lane (earlier RTL), dsk_axi_rd, dsk_part_pass (first form of its boundary fix), dsk_part_build, dsk_part_fill and dsk_part_tables (second, second and first attempts), dsk_part_hist, dsk_part_stop, dsk_part_seed, dsk_coord_mul, dsk_coord_sum, dsk_coord_stream (second attempt), dsk_sched_keys, dsk_sched_banks, dsk_rowcache_walk, dsk_rowcache_keys, dsk_rowcache_port, dsk_wb_addr, dsk_wb_fadd and dsk_acc_wbb (WC setup +7 ps; its reset check did not run, because the check's naming rule finds no control output among its strobes). Missed after two attempts, with their best figures in the layout table: dsk_window (congestion at 30%, then the memory limit in detailed routing; WC setup +405 ps after global routing), dsk_window_table (WC setup -7 ps after global routing), dsk_part_out (a VDD connectivity failure of the power grid check after routing with 0 DRC violations; WC setup +315 ps after global routing) and dsk_rowcache_slots (memory limit in detailed routing at 18.5 GB; WC setup +1,994 ps after global routing). Missed at the first attempt: dsk_rowcache_probe and dsk_axi_wr, which stopped in clock tree synthesis on hold at register-file tiles whose write pins are driven straight from input ports (-240 ps and -148 ps left when the repair reached its buffer limit). The port budget of `syn/dsk.sdc` launches inputs from an ideal clock, while the tiles' clock pins carry the tree's latency, so a submodule whose tiles take data from its ports sees hold violations that the block, where the same pins are driven from registers on the same tree, would not; dsk_coord_stream met with a wider hold-buffer allowance, and the two larger cases need either that budget modelled or the tile inputs registered. Not laid out: dsk_sched_cluster, dsk_sched_resident (its first run was in detailed routing when these figures were taken), dsk_rowcache_data, dsk_rowcache_fetch, the front end of dsk_pe_cluster, dsk_wb_buf, dsk_wb_table, dsk_wb_order, the logic of dsk_acc_cluster outside dsk_acc_wbb, and the present RTL of dsk_part_pass. Routing, DRC and the BC-corner slack are measured for the units met or routed only.
- The top-level gate-level test replaces one unit with its netlist and runs in Verilator, which has two states, so it sees no X. The assertions inside the replaced unit are not in the netlist, and no timing simulation is run, because the cell models have no delays. The netlists of dsk_acc and dsk_pe_cluster (for dsk_pe) have not run a top-level case on the present RTL, and those of dsk_axi, dsk_coord, dsk_window, dsk_wb and dsk_pe_lane last ran one on commit dcf801d.
- The Verilator gate-level builds replace the platform's flop model (a UDP table clocked through the delayed clock of its $setuphold) with the nonblocking model of `syn/gls/cells_seq.sv`. With the platform model, readers on the same clock edge saw the flop's new output in the full build: dsk_window stopped on a_hit_unclaimed of dsk_rowcache_slots, dsk_axi on AXI RLAST wrong on ID 0, and dsk_pe_lane missed all 39 C elements of fp32_order2_c0_k1_cin, while the dsk_window and dsk_axi netlists equal their RTL in Icarus on the inputs of those runs (`make gls-replay`). Small Verilator tests of the same cells keep their cycle, so the cause inside Verilator is not known. The Icarus checks keep the platform model.
- The fakeram and fakeregfile simulation models in `rtl/common` are written from the platform's Liberty pins. They hold read data between reads and through a write, which the RAM wrappers rely on and which the platform files do not specify.
- Nine branch points are not reached and not excluded (`make coverage` on the RTL of commit 1b643f7): a CTRL write with byte 0 disabled in dsk_cmd, the three early returns of the row-order comparison function of dsk_part_build (a block that ends in a return is not counted by Verilator), the saturation of dsk_part_stop's compute-side window count (a third window, which dsk_sched never admits) and of its elapsed-cycle counter, and the disabled branch of the three enable stages of dsk_wb_fadd.
- Mutants M32 to M34 left the table with their lines, and M36 to M38 were drawn on the lane-parallel dsk_part by the same script and seed; M18 left with its line from the reworked dsk_sched, and M39 was drawn in its place. M17 and M39 follow their lines, which moved in the reworked dsk_sched, and M43 follows its line into dsk_part_intake, where its signal is the port i_scatter_done. M37 (the reset value of the list read-valid register of dsk_part_out) is waived as equivalent by reasoning: it changes the list read data only in the first cycle after reset, before any read, when the port's value is not defined. M07 is waived as equivalent by reasoning, resting on coord:idle. M06, M17 and M27 are proved equivalent by eqy (`make equiv-M06`, `make equiv-M17`, `make equiv-M27`); M17's proof was rerun on the reworked dsk_sched_cluster (1,037 s on a loaded machine) and passed again on the dsk_sched_cluster with the victim queue (254 s). M42 to M45 were drawn by the same script and seed from the dsk_part lines that the graph-copy overlap, deadline and pass rework changed (`scripts/mutants.py draw --units part --changed-since REV --extra 4`, REV being the tree before that rework). M46 to M50 were drawn the same way from the dsk_part and dsk_rowcache lines that the owed-lines floor and the look-ahead probe changed (`scripts/mutants.py draw --units part,rowcache --changed-since 49f202c --extra 4`), one of dsk_part and four of dsk_rowcache, because dsk_part had one changed line with an operator of the script's list. The changed line that adds the lines still to fetch to the floor starts with its `+`, which no operator of the script matches, so it cannot be drawn; a copy with `-` in its place failed `make test-part` on the deadline of window dr25_port, a run outside the table. On b5706cb, `make mutants MUTANT_UNITS=part,rowcache` (two at a time) killed all five: M46 by a deadline mismatch of test-part (single_row_carried), M47, M48 and M50 by test-rowcache's check that no B line is owed at the end of a job, and M49 by its look-ahead check of window 2 (group ahead). The other rows of those units gave their earlier results (M37 survives as listed).
- The simulation forms of the issue rules (tb_sched_check) check issue-once as a product count per window, because dsk_sched's ports name no nonzero, and leave out of the issue bound the cycles in which a consumer holds dsk_sched or a row waits for a slot.
- index_err_phase_partition and slverr_rd_coord_phase_partition do not stop in the partition phase as the testbench's cover defines it (from the first window's hand-over to the first MAC operation): their fault is planted 8 cycles after the value beat of the nonzero that closes window 0, and the hand-over comes 160 to 240 cycles later, so they stop in the fill. cp_stop_partition was reached in CI only by err_regs_sequence and wrerr_status_after_abort, whose stops fell in the partition by timing, until the row-cache port registers moved them. abort_phase_partition now waits 400 cycles and reaches it (product CI cover cases); the two fault cases cannot wait as long, because their fault must lie ahead of the reads.
- The memory model answers a C write after 1 to 4 cycles unless a case sets a write response profile. Three profiles (300 cycles fixed, 20 to 700 cycles, and responses held until 12 wait or 1,500 cycles pass) are set in 128 of the 321 generated cases, 38 of the 80 product CI cases and 22 of the 41 two-cluster CI cases (test plan, section 3.2). keys_wide_fp32_k16_slowmem (outside CI, profile wr_random_20_700) failed on its script's wait_done limit, which the model set without regard to write latency (189,040 cycles against 181,656); the model now doubles the wait_done and wait_irq limits of every case with a profile, and the case passed with that change. The profiles also return responses of different IDs out of order, which no run reached, because the block gives every merge write one ID. The read and merge rules of the port checker hold reads to the job's footprint and merge reads to their writes, but no case of the registry aborts in the descriptor checks, after which only the status write is allowed. That rule is reached by the checker's self-test and by copies of abort_traffic with the abort 20, 100 and 200 cycles after the descriptor's last beat, which were run outside the registry and passed, and the checker takes the length of the checks from the dsk_cmd notes (section 4.1). B rows are checked against the keys of the whole job, not of the window that fetches them.
- A window whose rows take more victims per cluster than the victim queue of dsk_sched holds (four) opens the rest at the rate of the victim search (dsk_sched notes, sections 6, 7 and 10). The search also pops the rows of the window before, which sit among the victims in its class-0 FIFO, and it pops only in cycles without an install, whose use-word write takes the one write port. `make test-sched-victims-wide` (two clusters, eight windows of sixteen one-nonzero rows per cluster on one key, 32 rows per cluster) runs it as a known issue: windows 2 to 7, whose rows all take victims, are scheduled in 68 to 86 cycles against max(W, R) / N_CLUSTERS + 48 = 64 (106 to 132 before the victim queue). tb_sched_check leaves the cycles in which rows wait for slots out of the issue bound, as the proofs give every row a free slot (formal proofs document, section 9.1), so only the two victims tests of dsk_sched check these waits. `make top-small-rand_min_fp32_o4_k256_level1_issue_bound_young_island` (ten windows of eight one-nonzero rows on one key, C_LEVEL 1) shows the change in the per-window lines of tb_sched_check: its last window (window 9) waited 33 cycles for slots on the RTL before the victim queue and waits none on the present RTL, window 8 waits one cycle, and the least issue slack of the case is 19 on both.
- `make top-all` and `make top-small-all` list the two reduced random cases of the sweep (test plan, section 5.11) with the other generated cases, so they now run 323 cases. The figures of 321 cases in the measured results were taken before they were added.
- Windows do not use the job generation; each buffer's key tables carry a per-window epoch instead, which also separates jobs.
- A read whose value is forwarded across the adder still occupies its accumulator bank.
