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
that shows its assertions' triggers reached. It leaves out wb:order,
wb:latency, part:count, part:owner, part:carry, sched:once, sched:bound
and sched:second, which take too long for a CI run at a depth that
reaches their triggers, and prints that list. wb:mem checks the same
merge-order assertions as wb:order in CI.
The test inputs that the project writes itself (the hand-written
top-level cases) are kept in `tests/cases`; no file is taken from
elsewhere, so there is no `tests/fixtures`.

`.ci/run` was run on this tree in a fresh clone with an empty HOME under
`taskset -c 0-3` (four cores), while a layout run used two of the same
cores and syntheses the rest of the machine. The tools and Python
packages were already installed, so nothing was installed. The tree
measured differs from the current one in documents and in the layout
utilization of five small submodules only.

| Step | Time | Result |
|---|---:|---|
| `make lint` and `make elab` | 131 s | pass |
| `make coverage` (the `make test` suite on coverage builds, and the report) | 1,222 s | 178 targets pass, the known-issue test test-part-uc3 fails as listed, lines 1,128 of 1,129, branches 1,717 of 1,726, every cover point reached |
| `make mutants` (30 mutants) | 450 s | 25 killed, the 5 listed survivors reported |
| `make formal-ci` | 234 s | 8 of 8 proofs pass with their reach tasks |
| whole run | 2,039 s (34 minutes) | passes |

A two-core run (`taskset -c 0,1`, empty HOME, fresh clone) of the tree
before abort_phase_partition joined the cover cases took 197 s for lint
and elab and 2,388 s for the test suite on coverage builds, and then
stopped at the coverage report on the cover point cp_stop_partition
(known issues). Its mutants and proofs did not run.

The table lists the other targets, which CI does not run.

| Target | Runs |
|---|---|
| `make top-NAME` | one generated top-level case, NAME as listed by `python3 dv/model/gen_cases.py --list` |
| `make top-all` | every generated top-level case, including the 200,000-nonzero throughput tensors |
| `make top-small-all` | every generated top-level case on the two-cluster, 512-nonzero build, from the model's `--small` cases |
| `make perf` | the 200,000-nonzero throughput tensors of use case 2, product build |
| `make formal` | every SymbiYosys proof of `doc/formal.rst` at its full depth, `FORMAL_JOBS` at a time (`make formal-sched-bound` runs one proof) |
| `make equiv-MNN` | the eqy equivalence proof of mutant MNN, for the mutants of `dv/mutants/survivors.tsv` that it retires |
| `make synth` | flow synthesis of each unit at product size and OpenSTA at the slow corner (`make synth-UNIT` for one unit, `make synth-layout` for the two-cluster, 512-nonzero configuration) |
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
| Schedule time of a full window at k = 128 FP32, acceptance to release | at most 448 cycles | 335 (313 to 406 over eight windows with resident rows) | `make test-sched-throughput` |
| Schedule time of windows of many rows, max(W, R) / N_CLUSTERS plus 48 cycles (design review DR-19) | 304, 304, 304, 96 and 304 cycles | releases after 283 and 283 cycles (2,048 one-nonzero rows at k = 1 and k = 16), 288 and 78 (256 rows of 2,048 and 384 nonzeros) and 295 (2,048 rows dealt at random); a window of 512 keys at k = 128 in 288 against 304 and the 448-cycle schedule budget | `make test-sched-rows` |
| Single-row window of 2,048 nonzeros, product size (design review DR-22) | every nonzero issues once | passes, 6,166 to 6,167 cycles | `make test-sched` |
| Minimum distance between two operations on one accumulator line | at most L_ADD (8) | 5 cycles | `make test-pe-cluster` |
| Merge rows in flight at k = 128, 200-cycle memory | at least 32 | 39 | `make test-wb` |
| Merge rate at k = 128, 200-cycle memory | at least 0.09 rows per cycle | 0.110 | `make test-wb` |
| dsk_part placements against the testbench's pass reference | every row equal | 115 of 115 directed windows (117 played, two end in reset and stop sweeps) and the 6 use-case-3 windows of the CI subset placed exactly | `make test-part` |
| Partition objective, F_hw at least F_model - 0.1 x abs(F_model) per window | every window | 19 of 34 windows: 5 of 12 flat, 6 of 12 full, 8 of 10 reuse (11 of 34 before the seed and scatter changes, 1 of 34 with the single-engine dsk_part) | `make test-part-uc3` (known issue) |
| Balance, busiest cluster at most 1.15 x mean where no row exceeds the mean | every window | 19 of the 22 windows where it applies: 9 of 12 flat (worst 1.336), 10 of 10 reuse; the six recurring hot-row windows of design review DR-20 6 of 6 (worst 1.117) | `make test-part-uc3` (known issue) |
| Top-level CI cases against the reference model, both builds | all pass | product build: 95 of 95 generated (80 of the CI subset and 15 for cover points) and 11 of 11 hand-written cases pass. Two-cluster build: 41 of 41 generated and 11 of 11 hand-written cases pass | `make test` (run by `make coverage`) |
| Every generated top-level case, two-cluster build | all pass | 316 of the 317 cases run pass; fp32_order3_c0_k16_heavyrows could not be generated for 512-nonzero windows and passes after its rows were sized from the configuration. The three 200,000-nonzero throughput tensors were not run in this build. 41.7 minutes, two at a time, on the RTL before this revision's changes to dsk_part_pass, the row-cache slot manager and the module split of dsk_wb and dsk_acc_cluster | `make top-small-all` |
| Every generated top-level case, product build | all pass | 291 of 320 cases run, all pass, among them every case outside the CI subset and the cover cases; not run: 26 cases of the CI subset and cover cases (run by `make test`) and the three 200,000-nonzero tensors (measured by `make perf` above). 72 minutes, two at a time, on the same RTL as the two-cluster run | `make top-all` (stopped before its end) |
| Line and branch points of the RTL, Verilator coverage of the `make test` suite | at least 90% each | 99.9% of line points (1,105 of 1,106; the slot-drain wait of dsk_pe_cluster, which the parking queue now keeps from being reached) and 99.5% of branch points (1,693 of 1,702), 8 exclusions | `make coverage` |
| Cover points of the test plan, section 8 | every point reached | 73 of 73 | `make coverage` |
| Mutants of `dv/mutants/mutants.tsv` | each killed, or proved equivalent, at most two waived | 25 killed. M06, M17 and M27 proved equivalent by eqy, M07 and M37 waived by reasoning (known issues) | `make mutants` |
| Synthesized netlist from X, every control output known after reset (Icarus) | every unit | pass for every unit as one target on the layout-configuration netlists of the current RTL (dsk_pe_cluster's netlist is that of the product run, because it takes no configuration parameter); dsk_axi and dsk_coord were synthesized by the target itself. 25 minutes with JOBS=2, the longest unit dsk_pe_cluster at 466 s of simulation. The routed netlists of dsk_axi_rd and dsk_part_pass pass too (`GLS_FROM=pnr`) | `make gls-reset` |
| Top-level cases with one unit's netlist, two-cluster build | every unit passes | fp32_order2_c0_k1_cin and hot_rows_k128 pass with the layout netlist of dsk_cmd, dsk_axi, dsk_coord, dsk_window, dsk_part, dsk_sched, dsk_rowcache and dsk_pe_lane (each of the 32 lanes) in place of its RTL, on the RTL of commit dcf801d. The netlists of dsk_acc, dsk_wb and dsk_pe_cluster (for dsk_pe) were synthesized, but their testbenches were not built for lack of time. The Verilator builds take the flop cell from `syn/gls/cells_seq.sv` (known issues). Earlier, with a hand-written dsk_cmd shell, 41 of 41 generated CI cases and 11 of 11 hand-written cases passed on older RTL | `make gls-top GLS_UNIT=UNIT` |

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
| MAC busy (target at least 0.65) | 0.471 | 0.295 | 0.855 |
| Model read-port ceiling on MAC busy | 0.477 | 0.336 | 1.0 |
| Read port, beats per cycle | 0.976 | 0.883 | 0.323 |
| B rows fetched over window keys (target at most 1.15) | 0.289 | 0.246 | 0.023 |
| B rows fetched, hardware / model | 13,019 / 13,139 | 12,687 / 12,684 | 512 / 512 |
| C merges, hardware / model | 30,934 / 31,480 | 54,424 / 53,817 | 1,106 / 1,790 |
| C evictions / moves, hardware | 29,696 / 726 | 53,190 / 722 | 0 / 850 |
| C evictions / moves, model | 30,676 / 335 | 52,903 / 402 | 0 / 1,534 |
| Idle, waiting for a window | 0.002 | 0.001 | 0.024 |
| Idle, imbalance at a window's tail | 0.018 | 0.090 | 0.052 |
| Idle, waiting for a B line | 0.143 | 0.102 | 0.059 |
| Idle, accumulator hold or same-line distance | 0.009 | 0.006 | 0.000 |
| Idle, drain or merge back-pressure | 0.342 | 0.479 | 0.010 |
| Idle, operation waiting for its slot's drain (IDLE_SLOT) | 0.014 | 0.026 | 0.000 |

Every element of the three tensors matches the reference model. The run
(`make perf`) was of the tree before the last change of dsk_part_pass
(registered outputs and weights) and the module split of dsk_wb, which
leave the unit tests of dsk_part and dsk_wb cycle-exact, and after the
registered ports of the row-cache slot manager. Against the previous
revision (0.472, 0.293 and 0.855), MAC busy moved by at most 0.002. The
parking queue of each cluster lets operations on other slots pass an
operation whose slot is still draining, so IDLE_SLOT is 0.014 and 0.026
on the full and flat tensors (0.282 and 0.402 before the queue), but the
same cycles appear as drain back-pressure, because the drains wait on
the merge path and the read port is 98% and 88% busy. C merges are
within 2% of the model on the full and flat tensors, and B-row fetches
within 1% on all three.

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
| dsk_cmd | 43,438 | 5,986 | 0 | +909 ps | current | `make synth-dsk_cmd` |
| dsk_axi | 93,576 | 16,512 | 10 | +1,350 ps | current | `make synth-dsk_axi` |
| dsk_coord | 97,776 | 19,616 | 84 | +705 ps | current | `make synth-dsk_coord` |
| dsk_window | 63,731 | 69,184 | 224 | +840 ps | current | `make synth-dsk_window` |
| dsk_part | 922,844 | 189,751 | 256 | -692 ps (232 failing endpoints) | current (known issue) | `make synth-dsk_part` |
| dsk_sched | 593,060 | 240,577 | 608 | +1,025 ps | current (misses the area goal of 421,285 cells, known issue) | `make synth-dsk_sched` |
| dsk_rowcache | 315,120 | 209,410 | 352 | +448 ps | current | `make synth-dsk_rowcache` |
| dsk_pe_lane (one of 16 per cluster) | 13,971 | 1,750 | 0 | +851 ps | current | `make synth-dsk_pe_lane` |
| dsk_pe_cluster (one of 8, with its 16 lanes) | 277,554 | 36,320 | 0 | +775 ps | current | `make synth-dsk_pe_cluster` |
| dsk_acc | 685,164 | 172,397 | 256 | +660 ps | before the drain-progress outputs and the write-back buffer module | `make synth-dsk_acc` |
| dsk_wb | 154,966 | 34,495 | 64 | +636 ps | before its merge buffer and address table became modules of their own (no logic change) | `make synth-dsk_wb` |

The two-cluster, 512-nonzero configuration of `make pnr` was synthesized
unit by unit with `make synth-UNIT SYNTH_CONFIG=layout`. dsk_pe_lane and
dsk_pe_cluster take no configuration parameter, so their netlists are
those of the product rows above.

| Unit | Cells | Area (um2) | Macros | Worst setup slack | RTL |
|---|---:|---:|---:|---:|---|
| dsk_cmd | 42,713 | 5,917 | 0 | +901 ps | current |
| dsk_axi | 95,056 | 16,626 | 10 | +1,280 ps | current |
| dsk_coord | 97,776 | 19,616 | 84 | +705 ps | current |
| dsk_window | 41,431 | 21,004 | 56 | +1,430 ps | current |
| dsk_part | 137,022 | 34,894 | 60 | +884 ps | current |
| dsk_sched | 137,454 | 59,309 | 152 | +1,023 ps | current |
| dsk_rowcache | 117,712 | 169,670 | 280 | +434 ps | current |
| dsk_pe_lane | 13,971 | 1,750 | 0 | +851 ps | current |
| dsk_acc | 173,501 | 43,745 | 64 | +529 ps | current |
| dsk_wb | 155,500 | 34,586 | 64 | +598 ps | current |

`make pnr` lays out the two-cluster configuration by unit, and a unit
above about 70,000 cells by its submodules, from `syn/pnr/config.mk` and
`syn/dsk.sdc`, and `make pnr-report` (`syn/pnr_report.py`) reads each
run's reports. The table lists every unit and the submodules that have a
layout configuration, with its layout figures or the reason it has none.

| Unit or submodule | Layout | Make target |
|---|---|---|
| dsk_cmd | met on earlier RTL: 45,104 placed cells, 0 DRC violations, WC setup +923 ps and hold +76 ps, BC setup +1,088 ps and hold +44 ps (2 h 9 min on two cores, 13 GB peak) | `make pnr-dsk_cmd` |
| dsk_axi (95,056 cells) | laid out by its two submodules, not whole. dsk_axi_rd (36,168 cells) and dsk_axi_wr (57,046) hold 93,214 cells in their own runs, 98% of the unit, and all 10 of its macros | `make synth-dsk_axi SYNTH_CONFIG=layout` |
| dsk_axi_rd (read side of dsk_axi, 36,168 cells after synthesis) | met: 41,968 placed cells at 50.5% utilization, routed, 0 DRC violations, WC setup +940 ps and hold +54 ps, BC setup +1,054 ps and hold +24 ps (4 h 3 min on four threads of a loaded machine, 14.0 GB peak). The routed netlist leaves reset with every control output known (`make gls-reset-dsk_axi_rd GLS_FROM=pnr`) | `make pnr-dsk_axi_rd` |
| dsk_axi_wr (write side of dsk_axi) | not laid out: its run was started after dsk_axi_rd and stopped unfinished at the end of the available time. Synthesis: 57,046 cells, 10 macros, worst setup slack +1,569 ps | `make synth-dsk_axi_wr SYNTH_CONFIG=layout`, `make pnr-dsk_axi_wr` |
| dsk_coord (97,776 cells) | laid out by its submodules, not whole. Seven array streams, six key products and two key sums hold 90,902 cells in their own runs, 93% of the unit, and all 84 of its macros. The range check, key pipeline and output queue of dsk_coord itself are in no submodule | `make synth-dsk_coord SYNTH_CONFIG=layout` |
| dsk_coord_stream (one of seven array streams of dsk_coord) | not laid out, not reached. Synthesis: 7,106 cells, 12 macros, worst setup slack +1,157 ps | `make synth-dsk_coord_stream SYNTH_CONFIG=layout`, `make pnr-dsk_coord_stream` |
| dsk_coord_mul (one of six key products of dsk_coord) | not laid out, not reached. Synthesis: 6,293 cells, worst setup slack +961 ps | `make synth-dsk_coord_mul SYNTH_CONFIG=layout`, `make pnr-dsk_coord_mul` |
| dsk_coord_sum (one of two key sums of dsk_coord) | met: 1,970 placed cells at 50.2% utilization, routed, 0 DRC violations, WC setup +1,809 ps and hold +64 ps, BC setup +1,974 ps and hold +32 ps (8 minutes, 2.0 GB peak). It has no reset port, so no reset check applies. Synthesis: 1,701 cells, worst setup slack +1,743 ps | `make pnr-dsk_coord_sum`, `make synth-dsk_coord_sum SYNTH_CONFIG=layout` |
| dsk_window (41,431 cells) | not laid out, not reached. Synthesis: 56 macros, worst setup slack +1,430 ps | `make synth-dsk_window SYNTH_CONFIG=layout`, `make pnr-dsk_window` |
| dsk_window_table (output-key hash table of dsk_window) | missed after two attempts on earlier RTL, whose sets were 472 bits wide instead of 380 (20,865 cells after synthesis). The first run was stopped by the machine's memory limit in detailed routing after 1 h 58 min, and the second was still in detailed routing (about 6,000 violations, 15 GB) when its figures were taken. Best figure: WC setup slack -7 ps (TNS -11 ps) after global routing, which the flow's repair did not remove | `make pnr-dsk_window_table` |
| dsk_part (137,022 cells) | laid out by its submodules, not whole, because the single-engine unit stopped in global routing on congestion at 45% utilization. dsk_part_build, dsk_part_pass, dsk_part_out, dsk_part_fill and dsk_part_tables hold 125,640 cells in their own runs, 92% of the unit, and all 60 of its macros. The phase control, seeding and the load, room and row registers of dsk_part itself are in no submodule | `make synth-dsk_part SYNTH_CONFIG=layout` |
| dsk_part_build (prefix sums, row load and scatter of dsk_part) | not laid out: its run was stopped in global placement after one hour, to give the one layout slot to the second attempt at dsk_part_pass. Synthesis: 58,545 cells, 8 macros, worst setup slack +591 ps | `make synth-dsk_part_build SYNTH_CONFIG=layout`, `make pnr-dsk_part_build` |
| dsk_part_pass (refinement pass of dsk_part) | met at the second attempt, on the first form of the boundary fix, in which the batch rule kept its own registered copy of the loads and room (29,737 cells after synthesis, +388 ps): 29,308 placed cells at 35.4% utilization, routed, 0 DRC violations, WC setup +169 ps and hold +52 ps, BC setup +1,190 ps and hold +27 ps (2 h 1 min on four threads of a loaded machine, 9.8 GB peak). The routed netlist leaves reset with every control output known (`make gls-reset-dsk_part_pass GLS_FROM=pnr`). The first attempt, before the fix, routed with 0 DRC violations and missed WC setup by 370 ps on a path from the input i_load to the output o_load_add. The present RTL registers the pass's outputs and weight inputs as well (dsk_part notes, section 8.4) and has not been laid out or synthesized at this size | `make pnr-dsk_part_pass` |
| dsk_part_hist (label histogram inside dsk_part_pass) | met: 719 placed cells at 37.6% utilization, routed, 0 DRC violations, WC setup +662 ps and hold +105 ps, BC setup +951 ps and hold +50 ps (10 minutes on four threads, 1.7 GB peak). Synthesis: 657 cells, worst setup slack +816 ps. It is also placed within the dsk_part_pass layout | `make pnr-dsk_part_hist`, `make synth-dsk_part_hist SYNTH_CONFIG=layout` |
| dsk_part_out (leftover pass and output sweeps of dsk_part) | not laid out, not reached. Synthesis: 20,133 cells, 32 macros, worst setup slack +548 ps | `make synth-dsk_part_out SYNTH_CONFIG=layout`, `make pnr-dsk_part_out` |
| dsk_part_fill (window copy of dsk_part) | missed at the first attempt by 0.1 ps of BC hold on one path: 5,971 placed cells and 16 macros at 20.9% utilization, routed, 0 DRC violations, WC setup +642 ps and hold +61 ps, BC setup +896 ps and hold -0.1 ps (24 minutes, 6.3 GB peak). No reset check of the routed netlist was run. Synthesis: 3,021 cells, 16 macros, worst setup slack +995 ps | `make pnr-dsk_part_fill`, `make synth-dsk_part_fill SYNTH_CONFIG=layout` |
| dsk_part_tables (placement and home tables of dsk_part) | not laid out, not reached. Synthesis: 14,792 cells, 4 macros, worst setup slack +1,632 ps | `make synth-dsk_part_tables SYNTH_CONFIG=layout`, `make pnr-dsk_part_tables` |
| dsk_sched (137,454 cells) | laid out by its submodules, not whole. Two copies of dsk_sched_cluster, the key list and the record and row banks hold 136,393 cells in their own runs, 99% of the unit, and all 152 of its macros | `make synth-dsk_sched SYNTH_CONFIG=layout` |
| dsk_sched_cluster (dsk_sched per cluster) | not laid out, not reached. Synthesis: 63,992 cells, 68 macros, worst setup slack +837 ps, mapped module by module with the area script as dsk_sched is | `make synth-dsk_sched_cluster SYNTH_CONFIG=layout`, `make pnr-dsk_sched_cluster` |
| dsk_sched_keys (window key list of dsk_sched) | not laid out, not reached. Synthesis: 3,151 cells, worst setup slack +1,082 ps | `make synth-dsk_sched_keys SYNTH_CONFIG=layout`, `make pnr-dsk_sched_keys` |
| dsk_sched_banks (row table of dsk_sched, the wider of its two window stores) | not laid out, not reached. Synthesis: 2,629 cells, 8 macros, worst setup slack +916 ps | `make synth-dsk_sched_banks SYNTH_CONFIG=layout`, `make pnr-dsk_sched_banks` |
| dsk_sched_resident (resident rows inside dsk_sched_cluster) | not laid out, not reached. Synthesis: 25,880 cells, 36 macros, worst setup slack +86 ps. It is part of the dsk_sched_cluster layout | `make synth-dsk_sched_resident SYNTH_CONFIG=layout`, `make pnr-dsk_sched_resident` |
| dsk_rowcache (117,712 cells) | laid out by its submodules, not whole. The data banks, fetch pipeline, tag table, two cluster ports, key tables and walk hold 103,813 cells in their own runs, 88% of the unit, and all 280 of its macros. The MSHR state of dsk_rowcache itself is in no submodule | `make synth-dsk_rowcache SYNTH_CONFIG=layout` |
| dsk_rowcache_data (data banks and crossbar of dsk_rowcache) | not laid out, not reached. Synthesis: 37,236 cells, 32 macros, worst setup slack +768 ps | `make synth-dsk_rowcache_data SYNTH_CONFIG=layout`, `make pnr-dsk_rowcache_data` |
| dsk_rowcache_fetch (row fetch address pipeline of dsk_rowcache) | not laid out, not reached. Synthesis: 22,984 cells, worst setup slack +515 ps | `make synth-dsk_rowcache_fetch SYNTH_CONFIG=layout`, `make pnr-dsk_rowcache_fetch` |
| dsk_rowcache_slots (tag table, slot state and victim queue of dsk_rowcache) | not laid out, not reached. Synthesis: 19,345 cells, 224 macros, worst setup slack +274 ps (input i_gen through the tag compare to a register). Every output comes from a register, and no input reaches an output (the first synthesis, before the port registers, missed by 586 ps on a path from i_asg to o_asg_ready) | `make synth-dsk_rowcache_slots SYNTH_CONFIG=layout`, `make pnr-dsk_rowcache_slots` |
| dsk_rowcache_port (one of two cluster ports of dsk_rowcache) | not laid out, not reached. Synthesis: 8,995 cells, worst setup slack +702 ps | `make synth-dsk_rowcache_port SYNTH_CONFIG=layout`, `make pnr-dsk_rowcache_port` |
| dsk_rowcache_keys (key tables of dsk_rowcache) | not laid out, not reached. Synthesis: 4,675 cells, 16 macros, worst setup slack +875 ps | `make synth-dsk_rowcache_keys SYNTH_CONFIG=layout`, `make pnr-dsk_rowcache_keys` |
| dsk_rowcache_walk (key copies and allocation walk of dsk_rowcache) | not laid out, not reached. Synthesis: 2,401 cells, 8 macros, worst setup slack +1,467 ps | `make synth-dsk_rowcache_walk SYNTH_CONFIG=layout`, `make pnr-dsk_rowcache_walk` |
| dsk_pe_lane | met on earlier RTL: 0 DRC violations, WC setup +795 ps and hold +52 ps, BC setup +1,522 ps and hold +23 ps (35 minutes on two cores) | `make pnr-dsk_pe_lane` |
| dsk_pe_cluster (dsk_pe per cluster, front end with 16 lane macros) | not laid out, not reached. dsk_pe_cluster has no parameter, so the layout configuration is the product cluster. `make pnr-dsk_pe_cluster` sets `DSK_LANE_MACRO=1`, which reads the lane as a macro (LEF, WC and BC Liberty and GDS) from the `make pnr-dsk_pe_lane` run in the same build folder, so that run comes first and the flow places and routes the front end alone. The front end is about 54,000 cells (277,554 for the cluster with its lanes, less 16 lanes of 13,971), found by subtraction, because the front end alone was not synthesized. The cluster with its lanes synthesizes at +775 ps | `make synth-dsk_pe_cluster SYNTH_CONFIG=layout` (with the lanes), `make pnr-dsk_pe_cluster` |
| dsk_acc (173,501 cells) | laid out by its submodule, not whole. Its two copies of dsk_acc_cluster hold 166,004 cells in the unit run, 96% of the unit, and all 64 of its macros | `make synth-dsk_acc SYNTH_CONFIG=layout` |
| dsk_acc_cluster (dsk_acc per cluster, 83,195 cells) | laid out by its submodule, not whole. dsk_acc_wbb holds 47,896 cells in its own run, 58% of the cluster. The banks and their ports, zero flags, read pipelines, drain engine and output queue of dsk_acc_cluster itself (about 35,300 cells by subtraction, and all 32 macros) are in no submodule. Synthesis: 32 macros, worst setup slack +704 ps | `make synth-dsk_acc_cluster SYNTH_CONFIG=layout` |
| dsk_acc_wbb (write-back buffer of dsk_acc_cluster) | not laid out, not reached. Synthesis: 47,896 cells, 0 macros, worst setup slack +143 ps, on the path between two ports from i_dr_bank_busy to o_count, within the 1.2 ns that the port budgets leave it | `make synth-dsk_acc_wbb SYNTH_CONFIG=layout`, `make pnr-dsk_acc_wbb` |
| dsk_wb (155,500 cells) | laid out by its submodules, not whole. dsk_wb_order, dsk_wb_buf, dsk_wb_table, dsk_wb_addr and the 16 dsk_wb_fadd lanes hold all 64 macros and all logic except the drain input skid, the per-entry state bits, fill control and the two request skids. The submodules synthesized alone total more cells than the flat unit, so the remainder is not read by difference | `make synth-dsk_wb SYNTH_CONFIG=layout` |
| dsk_wb_buf (merge-buffer banks, read-add pipeline and write-beat queue of dsk_wb) | not laid out, not reached. Synthesis: 37,849 cells, 64 macros, worst setup slack +644 ps | `make synth-dsk_wb_buf SYNTH_CONFIG=layout`, `make pnr-dsk_wb_buf` |
| dsk_wb_table (row address table of dsk_wb) | not laid out, not reached. Synthesis: 29,380 cells, worst setup slack +851 ps | `make synth-dsk_wb_table SYNTH_CONFIG=layout`, `make pnr-dsk_wb_table` |
| dsk_wb_order (same-key merge order of dsk_wb) | not laid out, not reached. Synthesis: 44,012 cells, worst setup slack +833 ps | `make synth-dsk_wb_order SYNTH_CONFIG=layout`, `make pnr-dsk_wb_order` |
| dsk_wb_fadd (one of 16 adder lanes of dsk_wb) | met: 2,422 placed cells at 45.5% utilization, routed, 0 DRC violations, WC setup +1,039 ps and hold +87 ps, BC setup +1,626 ps and hold +50 ps (13 minutes, 2.2 GB peak). It has no reset port, so no reset check applies. Synthesis: 2,490 cells, worst setup slack +1,201 ps | `make pnr-dsk_wb_fadd`, `make synth-dsk_wb_fadd SYNTH_CONFIG=layout` |
| dsk_wb_addr (C row address pipeline of dsk_wb) | not laid out, not reached. Synthesis: 12,251 cells, worst setup slack +807 ps | `make synth-dsk_wb_addr SYNTH_CONFIG=layout`, `make pnr-dsk_wb_addr` |

## Known issues

Each line names an unmet target, a missing feature or a failing check.

- MAC busy misses 0.65 on perf_zipf_full_200k (0.471) and perf_zipf_flat_200k (0.295), and meets it on perf_zipf_reuse_200k (0.855). On the first two the read port is 98% and 88% busy, and the model's read-port ceiling with the victim orders of this RTL is 0.477 and 0.336, so one read beat per cycle cannot carry these tensors.
- On the full and flat tensors the drains wait on the merge path, which shares the read port. The head-of-line part of that wait (MAC operations of other slots held behind an operation on a slot still draining), which the testbench measured at 27.6% and 38.9% of cluster-cycles, is removed by a parking queue in each cluster (dsk_pe notes, section 5.1), and IDLE_SLOT fell from 0.282 and 0.402 to 0.014 and 0.026 (`make perf`). MAC busy did not change (0.4712 and 0.2948), because those cycles reappear as IDLE_DRAIN (0.342 and 0.479) while the read port stays the limit. The cluster's own wait for its slot in the lane pipeline is kept as a guard and is no longer reached in those runs.
- On perf_zipf_reuse_200k the model makes 1,790 C merges and the hardware 1,106, and the model moves 1,534 rows where the hardware moves 850; on perf_zipf_full_200k and perf_zipf_flat_200k the hardware moves 726 and 722 rows against the model's 335 and 402. The hardware's partition differs from the model's unbudgeted refinement: it stops at each window's deadline, and its seed moves carried rows to the clusters with the least room (design review DR-20), which the model's seed does not.
- The partition targets of use case 3 are missed after two attempts with the lane-parallel dsk_part (`make test-part-uc3`, run as a known issue, the first 12 windows of the flat and full tensors and the 10 windows of the reuse tensor in 20,000 nonzeros). The objective reaches 90% of the model's in 19 of 34 windows (5 of 12 flat, 6 of 12 full, 8 of 10 reuse), and the balance limit holds in 19 of the 22 windows where it applies (9 of 12 flat, worst 1.336, and 10 of 10 reuse; every full window has a row above the mean). Every window stops at its deadline after the one guaranteed refinement round, because build, scatter, seed and leftover take 467 to 1,484 cycles against deadlines of 386 to 1,906. The testbench's pass reference with one seed level and two rounds meets the objective in 28 of 34, and run to convergence it comes within 10% of the model's sequential refinement in 12 of 20 flat, 13 of 20 full and 20 of 20 reuse windows (`part_windows.py compare`). The scatter takes about two cycles per record word rather than N_CLUSTERS records per cycle, and each seed level costs a key pass and a row pass.
- dsk_part misses 3.0 ns at product size after two attempts. `make synth-dsk_part` (915,661 cells, 1 h 18 min) missed by 651 ps with 232 failing endpoints on the RTL with the first form of the dsk_part_pass boundary fix; the worst path runs from the load registers through the leftover pass (dsk_part_out, its least-loaded choice and load sums) back to the load registers in 103 levels. The first attempt, on the RTL before the one-hot counts and per-cluster trees of the row load, the batch rule and the histogram, missed by 1,307 ps (811,246 cells, 673 failing endpoints). On the present RTL (922,844 cells, 1 h 9 min) it misses by 692 ps, again with 232 failing endpoints, on the same kind of path: from the room registers through the leftover pass to the row-count registers in 92 levels. The leftover pass is unchanged by the dsk_part_pass fix. Registering the leftover pass's load, room and row sums, as was done for dsk_part_pass, is the fix, not made. dsk_part_pass timed alone at product size (`make synth-dsk_part_pass`, 439,008 cells) missed by 83 ps on 139 endpoints, all from the input i_lambda into the gain pipeline's balance products, on the RTL before its weight inputs were registered (the make wrapper of that run was stopped by a signal, and its STA step was run by hand with the target's command). dsk_part_hist (+374 ps) and dsk_part_build (+348 ps) meet 3.0 ns timed alone. The start tables (45,056 bits at product size) stay in flops, because each bank of 2,816 bits is below the RAM wrappers' threshold.
- dsk_sched misses its area goal of 421,285 cells (half of its former 842,570) at product size after two attempts: `make synth-dsk_sched` gives 593,060 cells and +1,025 ps on the present RTL (625,375 cells at the first attempt, with the tap-built record copy). Each of the eight clusters holds about 65,000 cells, of which the resident-row module is about 25,500 (its own logic, after its per-slot use class, queued mark and latest window moved into one RAM word), the key index about 13,600 (its valid bits, 1,024 per cluster, stay in flops), the cluster's own control about 11,500 and its FIFOs about 8,000. The record and row banks of the tap-built record copy hold 69,792 cells. The run maps module by module with the area script (1 h 44 min on a loaded machine). The owned, unindexed and returns-to-ignore flags (2,048 bits per cluster) stay in flops, with their reasons in the dsk_sched notes, section 8.
- The relaxed victim search of dsk_sched (dsk_sched notes, section 6) is enabled only when the C-row level is above half a cluster's rows. The gate was added because the key index's one-hit assertion fired with the search enabled at every level. The cause was found in the assertion: between lookups the way compare runs on the last array read under the current valid bits, so a stale copy of a key could show as a second hit in a cycle with no lookup (`make test-sched-index` reproduces it with one bank). The assertion now holds in lookup cycles only, and the bank is unchanged. The gate was kept, because `make top-perf_zipf_flat_200k` with the search enabled at every level was not run to its end.
- dsk_part's proofs hold PART_BUDGET at zero, so no refinement move is checked by a proof (the dsk_part unit testbench checks moves). Their depths were reset from simulations of the harness on the dsk_part before this revision's dsk_part_pass change, and the proofs ran on that RTL. part:count passed at depth 71 with its reach task (both covers at step 69). part:carry (depth 132, searching one step under a two-window setup) timed out at 3,600 s with c_carry_checked unreached, so no proof reads a carried row back against its previous owner. part:owner (depth 77) did not finish in `make formal`; its planted fault row_id_word is caught at step 70 (`make formal-fault-row_id_word`).
- sched:bound checks the whole issue limit only for first windows of one or two nonzeros (depth 37; its proof passed, and its reach task found both covers but was stopped seconds before sby reported). Depth 60 did not finish in 50 minutes. sched:second passed at depth 60 and now runs to 61, where a second window's inherited limit runs out, and has not been rerun. Longer windows and windows after the second are checked by the simulation checker only. sched:once passed at depth 31 with its reach task. The planted fault walk_stuck is caught at depth 31 (step 30) and missed at 30; mac_window, wend_early and wend_held are caught (wend_held at depth 36, not rerun at 37). `make formal` as one target on this tree was stopped after 70 minutes with part:count and sched:once passed, part:carry timed out, sched:bound and part:owner unfinished and the wb, axi, coord and sched:cover tasks not started (their earlier results are in the formal proofs document, section 3). `make formal-ci` took 333 s on two cores of the loaded machine.
- At the reset registers the reference model's own partition misses the balance limit in 92 of 398 applicable windows of the flat tensor (worst 1.43), because carried rows stay put at the default PART_MOVE_COST and balance weight.
- In moved-row cases whose middle windows the model cannot place exactly, C_MOVE is checked against bounds only (test plan, decision 17), and in those jobs the lower bound is one move.
- The float bound is relaxed by 2^-150 per term for elements whose exact value lies below the smallest FP32 normal number, because a relative bound cannot hold there (design review DR-13).
- dsk_acc times only with the flow's hierarchical synthesis. A flat run of the current RTL was not tried.
- The synthesis slacks are before placement with unbuffered high-fanout nets (for example the row-cache slot manager's c_slot_r, fanout 133), so placement can change them. The product rows of dsk_acc and dsk_wb are of earlier RTL.
- At two clusters, while the next window's key list is loaded, each dsk_rowcache key bank counts use events only every other cycle, so a cluster whose last uses all fall in one bank is slowed for that time (`make test-rowcache-2cl`, bank pair group: 256 reads in 384 cycles; 256 cycles without the load, measured on a copy of the testbench before the port registers of the slot manager, not by a make target). At eight clusters the loss is one cycle in eight.
- `make pnr` has finished dsk_pe_lane and dsk_cmd on earlier RTL and dsk_axi_rd on the current RTL (measured results); gate-level reset checks were not run on the layout netlists of the first two, whose results were not kept. The output-key hash table of dsk_window (dsk_window_table) missed after two attempts: the first run was stopped by the memory limit in detailed routing, the second was still routing when its figures were taken, and its best figure is a WC setup slack of -7 ps after global routing. dsk_axi_rd met every layout figure (measured results). dsk_part_pass missed WC setup by 370 ps at its first attempt, on a path from an input to an output port, and met every layout figure at its second, on the first form of its boundary fix (measured results). dsk_part_hist met every layout figure (it has no reset port, so no reset check applies). dsk_coord_sum and dsk_wb_fadd met every layout figure, and dsk_part_fill missed BC hold by 0.1 ps at its first attempt. dsk_part_build's run was stopped in global placement to free the layout slot, and the first runs of dsk_sched_banks and dsk_rowcache_walk found no macro tiling at 45% utilization. The other units and submodules of the layout table were not laid out, so routing, DRC and the BC-corner slack are measured for these nine only; the layout configuration of every submodule was synthesized, and dsk_acc_cluster and dsk_wb are laid out by modules split out of them for it.
- The top-level gate-level test replaces one unit with its netlist and runs in Verilator, which has two states, so it sees no X. The assertions inside the replaced unit are not in the netlist, and no timing simulation is run, because the cell models have no delays. The netlists of dsk_acc, dsk_wb and dsk_pe_cluster (for dsk_pe) have not run a top-level case, and dsk_part's netlist is of this tree while the unit is being reworked.
- The Verilator gate-level builds replace the platform's flop model (a UDP table clocked through the delayed clock of its $setuphold) with the nonblocking model of `syn/gls/cells_seq.sv`. With the platform model, readers on the same clock edge saw the flop's new output in the full build: dsk_window stopped on a_hit_unclaimed of dsk_rowcache_slots, dsk_axi on AXI RLAST wrong on ID 0, and dsk_pe_lane missed all 39 C elements of fp32_order2_c0_k1_cin, while the dsk_window and dsk_axi netlists equal their RTL in Icarus on the inputs of those runs (`make gls-replay`). Small Verilator tests of the same cells keep their cycle, so the cause inside Verilator is not known. The Icarus checks keep the platform model.
- The fakeram and fakeregfile simulation models in `rtl/common` are written from the platform's Liberty pins. They hold read data between reads and through a write, which the RAM wrappers rely on and which the platform files do not specify.
- Four branch points are not reached and not excluded: a CTRL write with byte 0 disabled in dsk_cmd, the early returns of the `beats` function of dsk_part_build (a block that ends in a return is not counted by Verilator), the saturation of dsk_part's elapsed-cycle counter and the disabled branch of the three enable stages of dsk_wb_fadd.
- Mutants M32 to M34 left the table with their lines, and M36 to M38 were drawn on the lane-parallel dsk_part by the same script and seed; M18 left with its line from the reworked dsk_sched, and M39 was drawn in its place. M17 and M39 follow their lines, which moved in the reworked dsk_sched. M37 (the reset value of the list read-valid register of dsk_part_out) is waived as equivalent by reasoning: it changes the list read data only in the first cycle after reset, before any read, when the port's value is not defined. M07 is waived as equivalent by reasoning, resting on coord:idle. M06, M17 and M27 are proved equivalent by eqy (`make equiv-M06`, `make equiv-M17`, `make equiv-M27`); M17's proof was rerun on the reworked dsk_sched_cluster (1,037 s on a loaded machine).
- The two-core CI run is not shown under its limit of 60 minutes after two attempts. The first measured 78.5 minutes under load. The second reached the end of the test suite in 2,585 s (lint and elab 197 s, test suite 2,388 s) and stopped at the coverage report; with the mutants (450 s on four cores, 977 s on two in the first attempt) and formal-ci (234 s on four, 333 s on two) it comes to about 65 minutes on two cores (2,585 + 977 + 333 s), by arithmetic rather than by a run. The passing run of this tree used four cores (2,039 s).
- The simulation forms of the issue rules (tb_sched_check) check issue-once as a product count per window, because dsk_sched's ports name no nonzero, and leave out of the issue bound the cycles in which a consumer holds dsk_sched.
- `make top-small-all` and `make top-all` have not been run to their end: the three 200,000-nonzero tensors were run in neither build (the product ones by `make perf` only), and 26 cases of the product CI subset were left to `make test`. Both runs were of the RTL before this revision's changes to dsk_part_pass (cycle-exact in the dsk_part unit tests), the row-cache slot manager (a cycle more on a miss) and the module split of dsk_wb and dsk_acc_cluster (no cycle change in their unit tests); on the final RTL only the CI subsets ran.
- index_err_phase_partition and slverr_rd_coord_phase_partition do not stop in the partition phase as the testbench's cover defines it (from the first window's hand-over to the first MAC operation): their fault is planted 8 cycles after the value beat of the nonzero that closes window 0, and the hand-over comes 160 to 240 cycles later, so they stop in the fill. cp_stop_partition was reached in CI only by err_regs_sequence and wrerr_status_after_abort, whose stops fell in the partition by timing, until the row-cache port registers moved them. abort_phase_partition now waits 400 cycles and reaches it (product CI cover cases); the two fault cases cannot wait as long, because their fault must lie ahead of the reads.
- The testbench does not check three rules of the interface specification at every case: the port-level order of writes to one C line (no write burst to a line while an earlier write to it is outstanding; checked by value in the traced cases only), that every C write of a job has its response before the job's status write (checked by status_after_responses only), and stray writes outside the dumped lines (the untouched-memory check compares dumped lines only).
- Windows do not use the job generation; each buffer's key tables carry a per-window epoch instead, which also separates jobs.
- A read whose value is forwarded across the adder still occupies its accumulator bank.
