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

`make test` runs one target per core. The product and two-cluster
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
that shows its assertions' triggers reached.

The CI time on two cores was measured by running `.ci/run` in a fresh
clone of the current tree under `taskset -c 0,1` with an empty HOME,
while other jobs ran on the other six cores. The tools and Python
packages were already installed, so the run installed nothing. The table
gives the time of each step. In that run `make formal-ci` failed on
part:cover, whose CI depth of 22 was one step short of the list read of
the current dsk_part. The depth is now 24, and `make formal-ci` alone,
rerun on the same two cores, passed all 14 proofs. The whole run with
the rerun formal step comes to about 47 minutes.

| Step | Time | Result |
|---|---:|---|
| `make lint` and `make elab` | 142 s | pass |
| `make coverage` (the `make test` suite on coverage builds, and the report) | 1,474 s | 139 targets pass, the two known-issue tests fail as listed, coverage report passes |
| `make mutants` (30 mutants) | 698 s | 26 killed, the 4 listed survivors reported |
| `make formal-ci` (14 proofs) | 426 s | part:cover failed at depth 22 |
| `make formal-ci`, rerun at the current depths | 530 s | all 14 proofs pass |
| sum of the steps, with the rerun formal step | 2,844 s | |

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
| Schedule time of a full window at k = 128 FP32, acceptance to release | at most 448 cycles | 464 (442 to 529 over eight windows with resident rows) | `make test-sched-throughput` (known issue) |
| Minimum distance between two operations on one accumulator line | at most L_ADD (8) | 5 cycles (was 7 before forwarding) | `make test-pe-cluster` |
| Merge rows in flight at k = 128, 200-cycle memory | at least 32 | 39 | `make test-wb` |
| Merge rate at k = 128, 200-cycle memory | at least 0.09 rows per cycle | 0.110 | `make test-wb` |
| Partition objective, F_hw at least F_model - 0.1 x abs(F_model) per window | every window | 1 of 34 windows (best 3 of 34, before the stop rule of DR-18) | `make test-part-uc3` (known issue) |
| Balance, busiest cluster at most 1.15 x mean where no row exceeds the mean | every window | 31 of 34 windows (best 33 of 34, before the stop rule of DR-18) | `make test-part-uc3` (known issue) |
| Partition result offered within the window deadline T (design review DR-18) | every window | the 10 reuse-tensor windows, not the 24 flat and full windows (807 to 1,025 cycles against T of 407 to 694) | `make test-part-uc3` (known issue) |
| Top-level CI cases against the reference model, product build | all pass | 79 of 79 generated (64 of the CI subset and 15 for cover points) and 11 of 11 hand-written cases pass | `make test` (run by `make coverage`) |
| Top-level CI cases against the reference model, two-cluster, 512-nonzero build | all pass | 23 of 23 generated and 11 of 11 hand-written cases pass | `make test` (run by `make coverage`) |
| Generated cases outside the CI subset (every case of `make top-all` but the CI subset and the three 200,000-nonzero tensors), product build | all pass | 194 of 194 pass | `make top-NAME` for each |
| Moved-row cases of the test plan, section 5.6 | all pass | 31 of 31 pass on the product build. On the two-cluster build the 3 CI cases pass, and all 31 passed on the RTL before this revision of dsk_part and dsk_sched, with C_MOVE equal to the model (0 to 52) where every window is predicted | `make top-NAME`, `make top-small-NAME` |
| Line and branch points of the RTL, Verilator coverage of the `make test` suite | at least 90% each | 99.0% of line points (953 of 963) and 99.4% of branch points (1,499 of 1,508), 3 exclusions | `make coverage` |
| Cover points of the test plan, section 8 | every point reached | 70 of 73 | `make coverage` |
| Synthesized netlist from X, every control output known after reset (Icarus) | every unit | 9 units pass: dsk_cmd, dsk_axi, dsk_coord, dsk_wb, dsk_acc, dsk_pe_cluster, dsk_part and dsk_sched on their current RTL, and dsk_window on its RTL before the three new record-tap outputs. dsk_rowcache was not synthesized for it | `make gls-reset-UNIT` |
| Top-level cases with the dsk_cmd netlist, two-cluster build | all pass | fp32_order2_c0_k1_cin passes on the current RTL. 20 of 20 generated CI cases and 11 of 11 hand-written cases passed on the RTL before this revision of dsk_part and dsk_sched | `make gls-top`, `make gls-top-cases` |
| Layout of dsk_pe_lane, two-cluster configuration | every net routed, no DRC violation, no negative slack | met: 0 DRC violations, WC setup +795 ps and hold +52 ps, BC setup +1,522 ps and hold +23 ps (35 minutes on two cores) | `make pnr-dsk_pe_lane` |
| Layout of dsk_cmd, two-cluster configuration | every net routed, no DRC violation, no negative slack | met: 45,104 placed cells, 0 DRC violations, WC setup +923 ps and hold +76 ps, BC setup +1,088 ps and hold +44 ps (2 h 9 min on two cores, 13 GB peak) | `make pnr-dsk_cmd` |

The throughput tensors of use case 2 (order 4, 200,000 nonzeros, FP32,
k = 128, 200-cycle memory at 64 bytes per cycle) are defined in the test
plan, section 6. The table gives their figures at the reset register
values, with the read-port ceiling that the reference model computes from
the read beats its windows and victim policies imply. The idle split is
the share of cluster-cycles from first issue to last write that a
cluster spent waiting, by cause.

| Figure (`make top-NAME`) | perf_zipf_full_200k | perf_zipf_flat_200k | perf_zipf_reuse_200k |
|---|---:|---:|---:|
| MAC busy (target at least 0.65) | 0.435 | 0.280 | 0.834 |
| Model read-port ceiling on MAC busy | 0.478 | 0.337 | 1.0 |
| Read port, beats per cycle | 0.976 | 0.887 | 0.286 |
| B rows fetched over window keys (target at most 1.15) | 0.357 | 0.293 | 0.023 |
| Idle, waiting for a window | 0.002 | 0.001 | 0.002 |
| Idle, imbalance at a window's tail | 0.047 | 0.079 | 0.143 |
| Idle, waiting for a B line | 0.092 | 0.079 | 0.016 |
| Idle, accumulator hold or same-line distance | 0.345 | 0.444 | 0.000 |
| Idle, drain or merge back-pressure | 0.079 | 0.118 | 0.006 |
| C merges / evictions / moves | 32,162 / 31,708 / 0 | 56,258 / 55,746 / 0 | 256 / 0 / 0 |

Every element of the three tensors matches the reference model. The
reuse tensor rose from 0.785 to 0.834 with the current dsk_part, which
offers these windows by their deadline, and dsk_sched, which opens a
context's next row before its current row ends. Its wait for a window
fell from 4.6% to 0.2% of cluster-cycles. The share of each change was
not measured. Before each row-cache
port reused its last key-bank translation, one translation per B line
held the reuse tensor at 0.539, because its hottest key bank carried
about 24% of all line reads and could translate one per cycle for eight
clusters.

The eight clusters of dsk_pe alone come to about 2.1 million cells, past
what the flow handles in one run here, so `make synth` synthesizes each
unit alone
and times it with `syn/dsk.sdc` (3.0 ns, 0.9 ns port budgets) at the slow
corner (SS, 0.63 V, 100 C). The slacks are before placement, without wire
parasitics or buffering of high-fanout nets. RAM wrappers above 4,096
bits are tiled from the platform's fakeram (one port) and fakeregfile
(one read, one write) macros, which count as macros and not as cells.
dsk_sched is mapped module by module with the flow's area script and
dsk_acc cluster by cluster (`syn/pnr/config.mk`), because flat runs of
both had not finished in 30 minutes. The table lists the units timed so
far. The product dsk_rowcache and dsk_acc were timed before a commit that
only moves four declarations of the row-cache slot manager.

| Unit | Configuration | Cells | Area (um2) | Macros | Worst setup slack | Make target |
|---|---|---:|---:|---:|---:|---|
| dsk_cmd | product | 42,001 | 5,786 | 0 | +880 ps | `make synth-dsk_cmd` |
| dsk_axi | product | 93,576 | 16,512 | 10 | +1,350 ps | `make synth-dsk_axi` |
| dsk_coord | product | 85,213 | 17,959 | 84 | +545 ps | `make synth-dsk_coord` |
| dsk_window | product | 108,582 | 205,512 | 704 | +256 ps | `make synth-dsk_window` |
| dsk_part | product | 115,984 | 111,479 | 352 | +45 ps | `make synth-dsk_part` |
| dsk_sched | product | 842,570 | 239,183 | 480 | +425 ps | `make synth-dsk_sched` |
| dsk_rowcache | product | 296,446 | 199,399 | 320 | +452 ps | `make synth-dsk_rowcache` |
| dsk_pe_lane (one of 16 per cluster) | product | 13,971 | 1,750 | 0 | +851 ps | `make synth-dsk_pe_lane` |
| dsk_pe_cluster (one of 8, with its 16 lanes) | product | 263,963 | 34,538 | 0 | +750 ps | `make synth-dsk_pe_cluster` |
| dsk_acc | product | 685,164 | 172,397 | 256 | +660 ps | `make synth-dsk_acc` |
| dsk_wb | product | 154,966 | 34,495 | 64 | +636 ps | `make synth-dsk_wb` |

The two-cluster, 512-nonzero configuration of `make pnr` was synthesized
unit by unit with `make synth-UNIT SYNTH_CONFIG=layout`. dsk_pe_lane and
dsk_pe_cluster take no configuration parameter, so their netlists are
those of the product rows above, and `make synth-layout` reports
dsk_pe_cluster as missing because it was not run in this configuration.

| Unit | Cells | Area (um2) | Macros | Worst setup slack |
|---|---:|---:|---:|---:|
| dsk_cmd | 41,683 | 5,771 | 0 | +904 ps |
| dsk_axi | 93,576 | 16,512 | 10 | +1,350 ps |
| dsk_coord | 97,641 | 19,618 | 84 | +641 ps |
| dsk_window | 57,218 | 55,803 | 176 | +1,400 ps |
| dsk_part | 41,205 | 26,175 | 76 | +973 ps |
| dsk_sched | 211,907 | 60,235 | 120 | +553 ps |
| dsk_rowcache | 359,645 | 196,670 | 256 | +435 ps |
| dsk_pe_lane | 13,971 | 1,750 | 0 | +851 ps |
| dsk_acc | 170,966 | 43,514 | 64 | +753 ps |
| dsk_wb | 154,228 | 34,429 | 64 | +555 ps |

## Known issues

Each line names an unmet target, a missing feature or a failing check.

- MAC busy misses 0.65 on perf_zipf_full_200k (0.435) and perf_zipf_flat_200k (0.280), and meets it on perf_zipf_reuse_200k (0.834). On the first two the read port is 98% and 89% busy and the model's ceiling is 0.478 and 0.337, so one read beat per cycle cannot carry these tensors under any victim order the model measured (an oracle order reaches 0.53 and 0.38).
- The accumulator hold and same-line distance cost 35% and 44% of cluster-cycles on the full and flat tensors. The schedule walk does not always find enough open rows to cover the five-cycle same-line distance.
- On perf_zipf_reuse_200k, 14% of cluster-cycles are lost to imbalance at a window's tail.
- The measured C merges exceed the model's (32,162 against 31,558 on the full tensor), and no row is moved (C_MOVE 0) where the model moves 310 to 1,534. dsk_sched evicts in a second-chance order rather than the four-class order the model measured as best, and that order was not measured in the model.
- Scheduling a full window at k = 128 takes 464 cycles against a budget of 448, and 442 to 529 over eight windows with resident rows (`make test-sched-throughput`, run as a known issue). A context now opens its next row while eight records of its current row remain. Each cluster still issues one record read per cycle, so a read lost on a shared bank can stall its rotation, and one open pipeline serves the rows of a window for all clusters. How much each of these costs was not measured, and a second record read per cluster or an open pipeline of two rows per cycle was not tried.
- The partition targets of use case 3 are missed after two attempts (`make test-part-uc3`, run as a known issue, the first 12 windows of the flat and full tensors and the 10 windows of the reuse tensor in 20,000 nonzeros): the objective reaches 90% of the model's in 1 of 34 windows (0 flat, 0 full, 1 reuse) and the balance limit holds in 31 of 34 (12, 12 and 7). The best figures measured, 3 of 34 and 33 of 34, came from the record copy during fill and the prefetching walker before the stop rule of design review DR-18 was added. dsk_part now stops its seed and refinement early enough to offer the result by the window's deadline where its passes allow, so in the 256-row windows of the flat and full tensors, where loading and listing the rows one per cycle alone take longer than the deadline, the seed gets no cycle, and refinement gets none in any of the 34 windows. The seed budget of WINDOW_NNZ / 2 + 64 cycles is not met (design review DR-09). The testbench's reference seed, run to its end, reaches only 0.73 to 0.94 of the refined objective. Rows loaded and listed several per cycle, one seed walker per region on replicated record copies and a refinement that scores several vertices at once are needed and not built (dsk_part notes, section 13).
- dsk_part offers a window by its deadline T plus 4 cycles only where the load, the leftover list and the list pass leave room (design review DR-18, assertion a_offer_bound). The reuse-tensor windows are offered 1,367 to 1,787 cycles after they are taken, within deadlines of 1,372 to 1,792. The 256-row windows of the flat and full tensors are offered 807 to 1,025 cycles after they are taken, against deadlines of 407 to 694, because rows are loaded and listed one per cycle.
- At the reset registers the reference model's own partition misses the balance limit in 76 of 398 applicable windows of the flat tensor (worst 1.36), because carried rows stay put at the default PART_MOVE_COST and balance weight.
- Rows move between clusters only when a window's partition gets refinement cycles before its deadline. In the moved-row cases (test plan, section 5.6) C_MOVE reads 0 in the product build for BF16 at k = 383, FP16 at k = 129, E4M3 at k = 33 and INT8 at k = 255, and in the two-cluster build for E4M3 at k = 33 and INT8 at k = 255, where the model moves 17 to 1,441 rows, so the moved-row path is exercised only at large k. Where the model cannot predict the placement, C_MOVE is checked against bounds only.
- The reference of the dsk_part testbench and the reference model's partition were written from the dsk_part notes separately and have not been compared window by window, because every throughput-tensor window has its seed cut.
- In dsk_top neither dsk_part nor dsk_sched reads the record arrays of dsk_window, because both copy the records from its record tap, so those arrays, their read ports and their RAM macros are unused in the product. They remain for the window testbench, for dsk_sched with FILL_TAP clear and for the scheduler's formal harness, which reads records through the port.
- The float bound is relaxed by 2^-150 per term for elements whose exact value lies below the smallest FP32 normal number, because a relative bound cannot hold there (design review DR-13).
- The record-copy link banks of dsk_sched (2,816 bits each) stay in flops, because the RAM wrappers place only arrays above 4,096 bits in macros, and the per-slot state of its resident rows stays in flops because it has up to five read addresses per cycle.
- dsk_acc times only with the flow's hierarchical synthesis. A flat run of the current RTL was not tried.
- The synthesis slacks are before placement with unbuffered high-fanout nets (for example the row-cache slot manager's c_slot_r, fanout 133), so placement can change them.
- In the two-cluster configuration the row-cache key tables stay as flops (43,008 bits), because each array is under the RAM wrappers' 4,096-bit threshold.
- The row-cache timing changes cost cycles that were not measured on their own: a key load holds off its bank's use-count events for one cycle, and a slot assignment reaches the read ports one cycle later. The throughput tensors moved by less than 0.002 in MAC busy across those changes.
- `make pnr` has finished two units, dsk_pe_lane and dsk_cmd (measured results above). In the same run, on the RTL before this revision of dsk_part, dsk_part stopped in global routing on congestion (186 overflowing edges, most on M4 and M6) at the flow's default core utilization of 45%, and a second attempt at a lower utilization was not run. dsk_window was started after dsk_cmd and had not finished when these figures were taken, and the other seven units were not started, so routing, DRC and the BC-corner slack are measured for dsk_pe_lane and dsk_cmd only.
- `make gls-reset` has not been run as one target, and it fails while dsk_rowcache has no layout-configuration netlist, which was not made for it. Its per-unit targets pass for dsk_cmd, dsk_axi, dsk_coord, dsk_wb, dsk_acc, dsk_pe_cluster, dsk_part and dsk_sched on their current RTL, and for dsk_window on its RTL before the three new record-tap outputs, which was not rerun. dsk_pe_lane has no reset and no control output and is checked inside dsk_pe_cluster.
- The top-level gate-level test replaces only dsk_cmd with its netlist and runs in Verilator, which has two states, so it sees no X. On the current RTL only fp32_order2_c0_k1_cin was run (it passes). The 20 two-cluster CI cases and the 11 hand-written cases passed on the RTL before this revision of dsk_part and dsk_sched and were not rerun. The assertions inside dsk_cmd are not in the netlist, and no timing simulation is run, because the cell models have no delays.
- The fakeram and fakeregfile simulation models in `rtl/common` are written from the platform's Liberty pins. They hold read data between reads and through a write, which the RAM wrappers rely on and which the platform files do not specify.
- Three cover points of the test plan, cp_job_zero_nnz, cp_key_bit_47 and cp_reset_partition, are not reached by `make coverage`, although ring_zero_nnz, fp16_order3_c0_k16_maxidx and reset_phase_partition run. They are listed in `COV_KNOWN_MISSES`, and why they miss was not examined. The unreached line and branch points (test plan, section 8) include the default arms of the dsk_part and dsk_sched state cases, which are not excluded, and the index-error capture branch err_hit of dsk_coord, which no test reaches.
- Mutants M13, M14, M15, M16 and M22 left the table because their lines are gone from the rewritten partitioner, scheduler and cluster front end, and M31 to M35 were drawn in their place by the same script and seed. M06, M17 and M27 are proved equivalent by eqy (`make equiv-M06`, `make equiv-M17`, `make equiv-M27`, each on the module that holds the line at product parameters, submodules as black boxes), and M17 was rerun on the current dsk_sched_cluster. M07 is waived as equivalent by reasoning, resting on coord:idle, an unbounded proof that the value stream offers no element between a reset or flush and the next job start. M33 is killed by `make test-part`, whose stop-and-flush group now reaches the state in which eqy showed the mutant differs.
- All formal proofs but coord:idle are bounded, and each bounded proof now runs a reach task that fails it when its depth misses the triggers of its assertions (formal proofs document, sections 1 and 5). That check showed that sched:once at its former depth of 25 saw no MAC operation of the current RTL, and that part:owner at depth 24 never triggered a_one_owner. sched:once now runs at depth 30, where no run has finished (no counterexample through bound 25 after 75 minutes on the loaded machine). part:owner passes at depth 27 (2,559 s), and part:count checks the other two ownership assertions at depth 24. part:carry reaches c_carry_checked, the read-back of a second window's carried row, in cycle 40 (4,521 s). sched:bound at depth 32 checks only the 28-cycle limit of a one-nonzero first window, not the per-nonzero term or second windows.
- `make formal-ci` leaves out part:owner, part:carry, sched:once and sched:bound, because their triggers lie past any depth that fits a CI run, so a_one_owner, issue-once and the issue bound are proved by `make formal` only. In CI, issue-once and the issue bound are checked by their simulation forms in every top-level case. wb:mem reaches the C read of a second merge of a row (step 23) but not its write (step 32). On the machine at a load of about 25, part:count and wb:order ran past the CI time-out of 600 s and passed with a longer one (formal proofs document, section 6).
- The simulation forms of the issue rules (tb_sched_check) check issue-once as a product count per window, because dsk_sched's ports name no nonzero, and leave out of the issue bound the cycles in which a consumer holds dsk_sched, using `o_perf_stall_queue` and `o_perf_stall_slot`. The checkers ran on the two-cluster build in the cases listed in the formal proofs document, section 9.3. The rest of the top-level suite and the eight-cluster build were not run with them.
- Windows do not use the job generation; each buffer's key tables carry a per-window epoch instead, which also separates jobs.
- A MAC operation on a slot that has just been drained waits about c_lines + 6 cycles, with later operations queued behind it (reasoned, not measured), and a read whose value is forwarded still occupies its accumulator bank.
