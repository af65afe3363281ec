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

The test command is `.ci/run`, which installs the tools and Python
packages it needs, runs `make lint` and `make elab` side by side, then
`make coverage`, which runs the `make test` suite, and `make mutants`.
Each target can also be run alone.
Verilator 5, slang, Yosys with `read_slang`, ccache, and Python 3 with
NumPy and ml-dtypes are needed.

`make test` runs one target per core. The product and two-cluster
top-level testbenches are each built once, alongside the unit tests, and
every top-level case shares them. The two-cluster build runs the
hand-written cases and the generated subset that
`python3 dv/model/gen_cases.py --list --ci --small` lists. The lane of dsk_pe is compiled once as
a Verilator hierarchical block (`dv/tb/hier.vlt`), which cuts the product
testbench from 145 MB to 26 MB of C++. Unit testbenches simulate for
seconds, so their C++ is compiled without optimization, and the Verilator
runtime comes from ccache, which is kept in the build folder. Each mutant
is built and run in its own copy of the tree with only the unit testbench
of its row, one mutant per core.

The CI time on two cores was measured by running `.ci/run` in a fresh
clone under `taskset -c 0,1` with an empty HOME, while other jobs ran on
the other six cores. The tools and Python packages were already
installed, so these runs installed nothing. The table gives the time of
each step in three runs of the current flow, the last on the current RTL
(all 118 targets passed, the two known-issue tests failed as listed, 25
mutants killed and the 5 listed survivors reported), and in one run of the flow
before `make mutants` stopped at a first failure. That earlier mutant
step was timed alone, so its copies had no compiler cache from
`make test`, and its whole run was not timed.

| Step | Earlier flow | Current flow, run 1 | Current flow, run 2 | Current RTL |
|---|---|---|---|---|
| `make lint` and `make elab` | 112 s | 142 s | 866 s | 148 s |
| `make test` (118 targets and the two known-issue tests) | 864 s | 927 s | 915 s | 850 s |
| `make mutants` (30 mutants) | 1,515 s | 667 s | 675 s | 659 s |
| whole `.ci/run` | not timed | 1,738 s | 2,459 s | 1,659 s |

`make coverage` runs the targets of `make test` once, on builds made
with Verilator's `--coverage-line` and `--coverage-user` in
`BUILD/coverage`, so CI does not run `make test` a second time. Each
simulation writes a coverage file named after its target, and
`dv/coverage/report.py` merges them with `verilator_coverage` and prints
the line and branch figures of every RTL file and of the whole RTL, the
exclusions of `dv/coverage/exclude.vlt`, and a line per cover point of
the test plan, section 8. It fails on a failed test, below 90% of the
RTL's line or branch points, on a cover point that no run reached and
that `COV_KNOWN_MISSES` does not list, and on a missing or unparsed
coverage file. `make coverage-report` judges the data of the last run
again. The mutants are built in their own copies without coverage.
`make test` also runs 15 generated cases outside the CI subset
(`TOP_COVER_CASES` in `dv/tb/top.mk`) that reach cover points the subset
misses.

The cost of the instrumentation was measured on a machine shared with
other jobs, not in a two-core `.ci/run`. Building and running test-axi
took 37.4 s of CPU against 35.1 s without coverage, test-cmd 49.9 s
against 34.9 s, and their simulations alone took the same time within
noise. In a top-level build, gcc at -O1 had spent over 840 s of CPU on
the single function that registers the coverage points when it was
stopped unfinished, and split into functions of 2,000 statements
(`--output-split-cfuncs 2000`, now part of the coverage flags) the same
code of the two-cluster build took 131 s. `make coverage-report` takes
about 25 s. The time that `make coverage` adds to `.ci/run` has not been
measured.

`make mutants` stops a mutant's simulation at the first failed check that
its testbench prints, because each of these testbenches ends in `$fatal`
once a check has failed. A mutant that prints no failure runs its test to
the end, and a wall-clock time-out still counts as no kill. Before the
first mutant starts, each pattern is checked against the log of the
unmutated test from `make test`, and a test whose log is missing or
matches runs its mutants to the end. The stop took
the dsk_window mutants M11 and M12 from 693 s and 584 s to about 40 s
each and M03 (dsk_cmd) from 228 s to 12 s. The longest mutant is now M31
(dsk_sched, about 300 s), which hangs without a failed check until the
cycle watchdog of its testbench ends the run. Copies share the compiler
cache of `make test`, but a fault changes the headers that Verilator
writes, so the mutant step took about as long with that cache as without
it. The lint and elab step lasts as long as the Verilator lint of the
product build, which took 112 s and 142 s in the runs above. In run 2 the
machine was short of memory for about ten minutes because of other jobs,
which stretched that step to 866 s. Run 2 is of the current tree. Run 1
started elab before lint and ran the known-issue
tests first in their pool, where test-part-uc3 built its testbench
alongside test-part (152 s) instead of from its cache (18 s). The whole
run took 29 minutes in run 1 and 41 minutes in run 2.

The table lists the other targets, which CI does not run.

| Target | Runs |
|---|---|
| `make top-NAME` | one generated top-level case, NAME as listed by `python3 dv/model/gen_cases.py --list` |
| `make top-all` | every generated top-level case, including the 200,000-nonzero throughput tensors |
| `make perf` | the 200,000-nonzero throughput tensors of use case 2, product build |
| `make formal` | the bounded SymbiYosys proofs of `doc/formal.rst` (needs SymbiYosys and Yices) |
| `make synth` | flow synthesis of each unit at product size and OpenSTA at the slow corner (`make synth-UNIT` for one unit, `make synth-layout` for the two-cluster, 512-nonzero configuration) |
| `make pnr` | the OpenROAD flow on each unit of the two-cluster, 512-nonzero configuration, to routing at the WC and BC corners (`make pnr-UNIT` for one unit) |
| `make gls-reset`, `make gls-top` | the gate-level checks of the test plan, section 10, on the netlists of `make synth-UNIT SYNTH_CONFIG=layout`: reset from X in Icarus for each unit (`make gls-reset-UNIT` for one), and one two-cluster case with the dsk_cmd netlist in Verilator (`GLS_TOP_CASE=NAME` for another case) |

## Measured results

The table lists what the make targets have measured. Figures that no run
has measured yet, and targets that are missed, are also listed under
known issues.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Coordinate rate, order 6 FP32, 200-cycle memory at 64 B per cycle | 1 nonzero per cycle | 1.000 | `make test-coord` |
| Window fill rate, four full windows | 1 nonzero per cycle | 0.998 | `make test-window` |
| Schedule time of a full window at k = 128 FP32, acceptance to release | at most 448 cycles | 531 (487 to 558 over eight windows with resident rows) | `make test-sched-throughput` (known issue) |
| Minimum distance between two operations on one accumulator line | at most L_ADD (8) | 5 cycles (was 7 before forwarding) | `make test-pe-cluster` |
| Merge rows in flight at k = 128, 200-cycle memory | at least 32 | 39 | `make test-wb` |
| Merge rate at k = 128, 200-cycle memory | at least 0.09 rows per cycle | 0.110 | `make test-wb` |
| Partition objective, F_hw at least F_model - 0.1 x abs(F_model) per window | every window | 2 of 34 windows | `make test-part-uc3` (known issue) |
| Balance, busiest cluster at most 1.15 x mean where no row exceeds the mean | every window | 31 of 34 windows | `make test-part-uc3` (known issue) |
| Top-level CI cases against the reference model, product build | all pass | 61 of 61 generated and 11 of 11 hand-written cases pass | `make test` |
| Top-level CI cases against the reference model, two-cluster, 512-nonzero build | all pass | 20 of 20 generated and 11 of 11 hand-written cases pass | `make test` |
| Generated cases outside CI (every case of `make top-all` but the three 200,000-nonzero tensors), product build | all pass | 167 of 167 pass | `make top-NAME` for each |

The throughput tensors of use case 2 (order 4, 200,000 nonzeros, FP32,
k = 128, 200-cycle memory at 64 bytes per cycle) are defined in the test
plan, section 6. The table gives their figures at the reset register
values, with the read-port ceiling that the reference model computes from
the read beats its windows and victim policies imply. The idle split is
the share of cluster-cycles from first issue to last write that a
cluster spent waiting, by cause.

| Figure (`make top-NAME`) | perf_zipf_full_200k | perf_zipf_flat_200k | perf_zipf_reuse_200k |
|---|---:|---:|---:|
| MAC busy (target at least 0.65) | 0.437 | 0.281 | 0.785 |
| Model read-port ceiling on MAC busy | 0.478 | 0.337 | 1.0 |
| Read port, beats per cycle | 0.978 | 0.888 | 0.269 |
| B rows fetched over window keys (target at most 1.15) | 0.356 | 0.292 | 0.023 |
| Idle, waiting for a window | 0.002 | 0.001 | 0.046 |
| Idle, imbalance at a window's tail | 0.049 | 0.084 | 0.147 |
| Idle, waiting for a B line | 0.102 | 0.077 | 0.016 |
| Idle, accumulator hold or same-line distance | 0.324 | 0.434 | 0.000 |
| Idle, drain or merge back-pressure | 0.086 | 0.123 | 0.006 |
| C merges / evictions / moves | 32,067 / 31,598 / 0 | 56,013 / 55,501 / 0 | 256 / 0 / 0 |

Every element of the three tensors matches the reference model. Before
each row-cache port reused its last key-bank translation, one
translation per B line held the reuse tensor at 0.539, because its
hottest key bank carried about 24% of all line reads and could translate
one per cycle for eight clusters.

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
| dsk_part | product | 112,149 | 84,698 | 256 | +42 ps | `make synth-dsk_part` |
| dsk_sched | product | 833,908 | 237,694 | 480 | -5,349 ps (20,919 failing endpoints) | `make synth-dsk_sched` |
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
| dsk_part | 39,959 | 19,423 | 52 | +961 ps |
| dsk_sched | 208,963 | 59,739 | 120 | +127 ps |
| dsk_rowcache | 359,645 | 196,670 | 256 | +435 ps |
| dsk_pe_lane | 13,971 | 1,750 | 0 | +851 ps |
| dsk_acc | 170,966 | 43,514 | 64 | +753 ps |
| dsk_wb | 154,228 | 34,429 | 64 | +555 ps |

## Known issues

Each line names an unmet target, a missing feature or a failing check.

- MAC busy misses 0.65 on perf_zipf_full_200k (0.437) and perf_zipf_flat_200k (0.281), and meets it on perf_zipf_reuse_200k (0.785). On the first two the read port is 98% and 89% busy and the model's ceiling is 0.478 and 0.337, so one read beat per cycle cannot carry these tensors under any victim order the model measured (an oracle order reaches 0.53 and 0.38).
- The accumulator hold and same-line distance cost 32% and 43% of cluster-cycles on the full and flat tensors. The schedule walk does not always find enough open rows to cover the five-cycle same-line distance.
- On perf_zipf_reuse_200k, 15% of cluster-cycles are lost to imbalance at a window's tail and 5% to waiting for a window.
- The measured C merges exceed the model's (32,067 against 31,558 on the full tensor), and no row is moved (C_MOVE 0) where the model moves 310 to 1,534. dsk_sched evicts in a second-chance order rather than the four-class order the model measured as best, and that order was not measured in the model.
- Scheduling a full window at k = 128 takes 531 cycles against a budget of 448 (`make test-sched-throughput`, run as a known issue): a walker's freed row context waits about 11 cycles for the next open row.
- The partition targets of use case 3 are missed (`make test-part-uc3`, run as a known issue, the first 12 windows of the flat and full tensors and the 10 windows of the reuse tensor in 20,000 nonzeros): the objective reaches 90% of the model's in 2 of 34 windows (0 flat, 0 full, 2 reuse) and the balance limit holds in 31 of 34 (12, 12 and 7). One engine walks the chains one entry per cycle after a load of about W / 2 cycles, so the window's deadline cuts the seed and refinement gets no cycles, and the seed budget of WINDOW_NNZ / 2 + 64 cycles is not met (design review DR-09). The testbench's reference seed, run to its end without a deadline, reaches only 0.78 to 0.98 of the refined objective, so finishing the seed alone would not meet the target. A copy of the records during fill from the window tap, one seed walker per region and a refinement that scores several vertices at once are needed and not built (dsk_part notes, section 13).
- At the reset registers the reference model's own partition misses the balance limit in 76 of 398 applicable windows of the flat tensor (worst 1.36), because carried rows stay put at the default PART_MOVE_COST and balance weight.
- The leftover and list passes of dsk_part add up to 3 x R + 12 cycles after the partition deadline, so a window of many rows misses the window-period condition (design review DR-18): 256-row throughput-tensor windows are offered 1,050 to 1,393 cycles after they are taken, against deadlines of 407 to 694.
- The float bound is relaxed by 2^-150 per term for elements whose exact value lies below the smallest FP32 normal number, because a relative bound cannot hold there (design review DR-13).
- dsk_sched misses 3.0 ns at product size by 5,349 ps before placement (`make synth-dsk_sched`, 20,919 failing endpoints), after two attempts: a flat run that did not finish in 30 minutes, and module-by-module runs with the index reduced to one delete port and the job constants registered. The worst path (38 levels, 8.3 ns) runs from the key index's registered lookup set through the read of the set's valid bits, the choice of a free way and the install decision of a resident-row module to the index valid bit that the insert sets. The product index holds 8,192 valid flops behind an eight-way cluster select, and the unit was mapped with the flow's area script, which is slower than its speed script. The two-cluster configuration meets 3.0 ns by 127 ps on the same path. The lookup, the way choice and the valid-bit write need their own pipeline stages, and the record-copy link banks (about 16,000 cells per 2,816-bit bank, below the macro threshold) and the per-slot flops of the resident rows need to move into RAM macros.
- dsk_acc times only with the flow's hierarchical synthesis. A flat run of the current RTL was not tried.
- The synthesis slacks are before placement with unbuffered high-fanout nets (for example the row-cache slot manager's c_slot_r, fanout 133), so placement can change them.
- In the two-cluster configuration the row-cache key tables stay as flops (43,008 bits), because each array is under the RAM wrappers' 4,096-bit threshold.
- The row-cache timing changes cost cycles that were not measured on their own: a key load holds off its bank's use-count events for one cycle, and a slot assignment reaches the read ports one cycle later. The throughput tensors moved by less than 0.002 in MAC busy across those changes.
- No unit has finished `make pnr`, so routing, DRC and the slack at the WC and BC corners are not measured. In the latest run (two cores, other jobs on the machine) dsk_cmd had +915 ps setup slack at the WC corner after global route, and its detailed routing was killed when the machine ran out of memory at a 13 GB peak after 74 minutes, with about 3,000 violations left in the first pass. An earlier run of dsk_cmd also stopped in detailed routing. dsk_coord came next and was still in global routing, in its congestion iterations, when the run was last read, and no other unit was started.
- The fakeram and fakeregfile simulation models in `rtl/common` are written from the platform's Liberty pins. They hold read data between reads and through a write, which the RAM wrappers rely on and which the platform files do not specify.
- Coverage is not measured (`make coverage` does not exist yet).
- Mutants M13, M14, M15, M16 and M22 left the table because their lines are gone from the rewritten partitioner, scheduler and cluster front end; M31 to M35 were drawn in their place by the same script and seed. Listed survivors in `dv/mutants/survivors.tsv` are reported by `make mutants` as known survivors. M06, M17 and M27 are proved equivalent by eqy (`make equiv-M06`, `make equiv-M17`, `make equiv-M27`, each on the module that holds the line at product parameters, submodules as black boxes). M07 and M33 are waived as equivalent by reasoning, the two waivers the requirements allow. The M07 waiver rests on coord:idle, an unbounded proof that the value stream offers no element between a reset or flush and the next job start. M33 has no eqy configuration. The M27 proof was rerun on the current dsk_acc_cluster and passes (351 s).
- `make mutants` recognizes a killed mutant from the failure messages of the unit testbenches and stops it there. A pattern that matches a line of the unmutated test's log turns the early stop off for that test.
- The formal proofs are not in CI, and all but coord:idle are bounded. `make formal` was not run as a whole on this RTL. sched:bound (depth 32, 709 s), sched:cover (reached at step 28, 144 s), coord:idle, coord:cover, part:owner (depth 23) and part:cover were run on it; axi:*, wb:order (depth 33), wb:mem (depth 26), wb:cover and sched:once (depth 25) keep their results on the earlier RTL of those units. sched:bound checks a limit of 25 + 3 x nnz cycles from a window's offer, read off the sched:cover trace, but within depth 32 only a one-nonzero first window can exceed it. The per-nonzero term and second windows are not checked, and a depth-38 run was stopped in step 32.
- CI runs lint, elab, test and mutants; coverage and formal are not part of it yet.
- Windows do not use the job generation; each buffer's key tables carry a per-window epoch instead, which also separates jobs.
- A MAC operation on a slot that has just been drained waits about c_lines + 6 cycles, with later operations queued behind it (reasoned, not measured), and a read whose value is forwarded still occupies its accumulator bank.
