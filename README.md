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
`make test` and `make mutants`. Each target can also be run alone.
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
each step in two runs of the current flow and in one run of the flow
before `make mutants` stopped at a first failure. That earlier mutant
step was timed alone, so its copies had no compiler cache from
`make test`, and its whole run was not timed.

| Step | Earlier flow | Current flow, run 1 | Current flow, run 2 |
|---|---|---|---|
| `make lint` and `make elab` | 112 s | 142 s | 866 s |
| `make test` (118 targets and the two known-issue tests) | 864 s | 927 s | 915 s |
| `make mutants` (30 mutants) | 1,515 s | 667 s | 675 s |
| whole `.ci/run` | not timed | 1,738 s | 2,459 s |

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

The throughput tensors of use case 2 (order 4, 200,000 nonzeros, FP32,
k = 128, 200-cycle memory at 64 bytes per cycle) are defined in the test
plan, section 6. The table gives their figures at the reset register
values, with the read-port ceiling that the reference model computes from
the read beats its windows and victim policies imply. The idle split is
the share of cluster-cycles from first issue to last write that a
cluster spent waiting, by cause.

| Figure (`make top-NAME`) | perf_zipf_full_200k | perf_zipf_flat_200k | perf_zipf_reuse_200k |
|---|---:|---:|---:|
| MAC busy (target at least 0.65) | 0.413 | 0.266 | 0.539 |
| Model read-port ceiling on MAC busy | 0.478 | 0.337 | 1.0 |
| Read port, beats per cycle | 0.968 | 0.881 | 0.185 |
| B rows fetched over window keys (target at most 1.15) | 0.353 | 0.293 | 0.023 |
| Idle, waiting for a window | 0.001 | 0.001 | 0.001 |
| Idle, imbalance at a window's tail | 0.012 | 0.082 | 0.029 |
| Idle, waiting for a B line | 0.346 | 0.139 | 0.430 |
| Idle, accumulator hold or same-line distance | 0.181 | 0.414 | 0.000 |
| Idle, drain or merge back-pressure | 0.047 | 0.098 | 0.002 |
| C merges / evictions / moves | 34,799 / 34,328 / 0 | 59,939 / 59,427 / 0 | 256 / 0 / 0 |

The eight clusters of dsk_pe alone come to about 2.1 million cells, past
what the flow handles in one run here, so `make synth` synthesizes each
unit alone at product size
and times it with `syn/dsk.sdc` (3.0 ns, 0.9 ns port budgets) at the slow
corner (SS, 0.63 V, 100 C). The slacks are before placement, without wire
parasitics. RAM wrappers above 4,096 bits are tiled from the platform's
fakeram (one port) and fakeregfile (one read, one write) macros, which
count as macros and not as cells. The table lists the units timed so far.

| Unit | Configuration | Cells | Area (um2) | Macros | Worst setup slack | Make target |
|---|---|---:|---:|---:|---:|---|
| dsk_cmd | product | 42,001 | 5,786 | 0 | +880 ps | `make synth-dsk_cmd` |
| dsk_axi | product | 93,576 | 16,512 | 10 | +1,350 ps | `make synth-dsk_axi` |
| dsk_coord | product | 85,213 | 17,959 | 84 | +545 ps | `make synth-dsk_coord` |
| dsk_window | product | 108,582 | 205,512 | 704 | +256 ps | `make synth-dsk_window` |
| dsk_pe_lane (one of 16 per cluster) | product | 13,971 | 1,750 | 0 | +851 ps | `make synth-dsk_pe_lane` |
| dsk_pe_cluster (one of 8, with its 16 lanes) | product | 263,963 | 34,538 | 0 | +750 ps | `make synth-dsk_pe_cluster` |
| dsk_wb | product | 154,966 | 34,495 | 64 | +636 ps | `make synth-dsk_wb` |
| dsk_part | product | 114,534 | 84,761 | 256 | -786 ps (1,015 failing endpoints) | `make synth-dsk_part` |
| dsk_cmd | two clusters, 512 nonzeros | 34,806 | 4,770 | 0 | not timed | `make pnr-dsk_cmd` (synthesis step) |
| dsk_coord | two clusters, 512 nonzeros | 85,213 | 17,959 | 84 | not timed | `make pnr-dsk_coord` (synthesis step) |

## Known issues

Each line names an unmet target, a missing feature or a failing check.

- MAC busy misses 0.65 on all three throughput tensors (0.413, 0.266 and 0.539, table above). On perf_zipf_full_200k and perf_zipf_flat_200k the read port is 97% and 88% busy and the model's ceiling is 0.478 and 0.337, so one read beat per cycle cannot carry these tensors under any victim order the model measured (an oracle order reaches 0.53 and 0.38). On perf_zipf_reuse_200k every B row is fetched once and the read port is 81% idle, yet clusters wait for a B line in 43% of cluster-cycles: the row-cache hit path or the dsk_pe line fetch limits it, not memory. A second attempt with 16 row-cache credits per cluster instead of 8 gave 0.548 and was not kept. The cause is not found.
- The accumulator hold and same-line distance cost 18% and 41% of cluster-cycles on the full and flat tensors; the schedule walk does not always find enough open rows to cover the five-cycle same-line distance.
- The measured C merges exceed the model's (34,799 against 31,558 on the full tensor), and no row is moved (C_MOVE 0) where the model moves 310 to 1,534. dsk_sched evicts in a second-chance order rather than the four-class order the model measured as best, and that order was not measured in the model.
- Scheduling a full window at k = 128 takes 531 cycles against a budget of 448 (`make test-sched-throughput`, run as a known issue): a walker's freed row context waits about 11 cycles for the next open row.
- The partition targets of use case 3 are missed (`make test-part-uc3`, run as a known issue, first 12 windows of each throughput tensor): the objective reaches 90% of the model's in 2 of 34 windows and the balance limit holds in 31 of 34. One engine walks the chains one entry per cycle after a load of about W / 2 cycles, so the window's deadline cuts the seed and refinement gets no cycles, and the seed budget of WINDOW_NNZ / 2 + 64 cycles is not met (design review DR-09). A copy of the records during fill, one seed walker per region and a parallel refinement are needed (dsk_part notes, section 13).
- At the reset registers the reference model's own partition misses the balance limit in 76 of 398 applicable windows of the flat tensor (worst 1.36), because carried rows stay put at the default PART_MOVE_COST and balance weight.
- The leftover and list passes of dsk_part add up to 3 x R cycles after the partition deadline, so a window of many rows can miss the window-period condition (design review DR-18).
- The float bound is relaxed by 2^-150 per term for elements whose exact value lies below the smallest FP32 normal number, because a relative bound cannot hold there (design review DR-13).
- dsk_part misses 3.0 ns by 786 ps before placement (`make synth-dsk_part`, 1,015 failing endpoints): the directory lookup result enters the load placement decision and the cluster counters in one cycle, through 39 logic levels. It needs a register stage after the lookup and a split of the fit and seed choice. This is the first synthesis of the unit; no fix has been tried.
- `make synth` has not timed dsk_sched, dsk_rowcache and dsk_acc. The flow's ABC mapping of dsk_sched (864,587 generic gates), dsk_rowcache (391,730) and dsk_acc (412,042) had not finished after 23 to 30 minutes. The 333 MHz target is therefore unverified for these units, including the flagged row-cache slot manager and the ready paths of dsk_sched. The other timed units meet 3.0 ns before placement, including stage E of the window table (+256 ps) and the dsk_pe cluster (+750 ps).
- No unit has finished `make pnr`, so routing, DRC and the slack at the WC and BC corners are not measured. dsk_cmd reached detailed routing with +867 ps setup and +39 ps hold at the WC corner after global route. The two-cluster cell count is measured for dsk_cmd (34,806) and dsk_coord (85,213) only, and `make synth-layout` has not been run.
- The fakeram and fakeregfile simulation models in `rtl/common` are written from the platform's Liberty pins. They hold read data between reads and through a write, which the RAM wrappers rely on and which the platform files do not specify.
- Coverage is not measured (`make coverage` does not exist yet).
- The generated cases outside the CI subsets were not all rerun on this RTL: the 24 error-phase and residency cases and the three throughput tensors were, the other 143 of the 231 (`make top-all`) were not.
- Mutants M13, M14, M15, M16 and M22 left the table because their lines are gone from the rewritten partitioner, scheduler and cluster front end; M31 to M35 were drawn in their place by the same script and seed. Listed survivors in `dv/mutants/survivors.tsv` are reported by `make mutants` as known survivors: M06 is proved equivalent by eqy (configurations in `dv/mutants/equiv`), and M07, M17, M27 and M33 are waived as equivalent by reasoning, two more than the two waivers the requirements allow. M17 and M27 were proved by eqy on the earlier scheduler and accumulator, and their reruns on the current RTL did not finish in 25 minutes; M33 has no eqy configuration yet. M32 survived the dsk_part test until the test was made to require windows compared exactly with its reference placement.
- The formal proofs are bounded and not in CI. `make formal` passes axi:read, axi:write, axi:reset, axi:cover, wb:order (depth 33, two merges of one row reached), wb:mem (depth 26), wb:cover, part:owner (depth 20), part:cover and sched:once (depth 25). sched:cover hit its time limit after step 28, and sched:bound was not rerun on the new scheduler, because its bound must be reset from a cover trace first; both count as failed.
- CI runs lint, elab, test and mutants; coverage and formal are not part of it yet.
- The CI time target of under 60 minutes on two cores is not demonstrated. On two cores lint, elab and `make test` take 37 minutes, and the 30 mutants, each of which builds its unit testbench, are estimated at 40 to 50 minutes more, so the whole run is likely to exceed 60 minutes.
- Windows do not use the job generation; each buffer's key tables carry a per-window epoch instead, which also separates jobs.
- A MAC operation on a slot that has just been drained waits about c_lines + 6 cycles, with later operations queued behind it (reasoned, not measured), and a read whose value is forwarded still occupies its accumulator bank.
