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
| syn/ | Yosys elaboration script |
| scripts/ | test runner and mutant script |

## Running

The test command is `.ci/run`, which installs the Python packages it needs
and runs `make lint`, `make elab`, `make test` and `make mutants`. Each
target can also be run alone. Verilator 5, slang, Yosys with `read_slang`,
Python 3 with NumPy and ml-dtypes are needed.

The table lists the other targets, which CI does not run.

| Target | Runs |
|---|---|
| `make top-NAME` | one generated top-level case, NAME as listed by `python3 dv/model/gen_cases.py --list` |
| `make top-all` | every generated top-level case, including the 200,000-nonzero throughput tensors |
| `make formal` | the bounded SymbiYosys proofs of `doc/formal.rst` (needs SymbiYosys and Yices) |

## Measured results

The table lists what the make targets have measured so far. Targets that
no run has measured yet are listed under known issues.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Coordinate rate, order 6 FP32, 200-cycle memory at 64 B per cycle | 1 nonzero per cycle | 1.000 | `make test-coord` |
| Window fill rate, four full windows | 1 nonzero per cycle | 0.998 | `make test-window` |
| Schedule rate, free queues | at least 1 nonzero per cycle | 0.956 to 0.992 | `make test-sched-throughput` (known issue) |
| Merge rows in flight at k = 128, 200-cycle memory | at least 32 | 67 | `make test-wb` |
| Merge rate at k = 128, 200-cycle memory | at least 0.09 rows per cycle | 0.102 | `make test-wb` |
| Top-level CI cases against the reference model, product build | all pass | 52 of 52 pass | `make test` |
| Hand-written top-level cases, product and two-cluster builds | all pass | 22 of 22 pass | `make test` |
| All generated top-level cases except the 20,000- and 200,000-nonzero throughput tensors, product build | all pass | 193 of 193 pass | `make top-NAME` per case |

## Known issues

Each line names an unmet target, a missing feature or a failing check.

- Scheduling reaches 0.956 to 0.992 nonzeros per cycle, short of one; the walk idles at the tail of each window and between windows (`make test-sched-throughput` fails and is run as a known issue).
- A window buffer stays busy through fill, partition and schedule, so with scheduling at about one nonzero per cycle the window period is near 2,848 cycles for 2,048 of compute at k = 128, a ceiling near 72% MAC busy before memory stalls (design review R-04). Per-cluster walkers are not built.
- The MAC-busy and B-read targets of use case 2 have not been measured on the 200,000-nonzero throughput tensors; only the reduced 600-nonzero tensor runs in CI, and its figures are reported without a target.
- dsk_part places rows on the least-loaded cluster with room. The BFS seed, the budgeted refinement and the PART registers (weights, budget, cap, YIELD) are not used yet, so the partition target (90% of the model's objective) is not met and not measured, and the balance target is not measured.
- Carried rows are pinned to their cluster, which can break the 1.15 balance limit on tensors whose rows recur in every window (design review R-03). The reference model's own partition also misses the balance limit in windows that close on C-row capacity, where every cluster is at its row limit and no single-vertex move fits.
- Lanes interlock an operation on a line still in the adder pipeline (L_ADD = 7); forwarding across the pipeline is not built.
- The float bound is relaxed by 2^-150 per term for elements whose exact value lies below the smallest FP32 normal number, because a relative bound cannot hold there (design review DR-13).
- Nothing has been synthesized: `make synth` and `make pnr` are not set up, the 333 MHz target is unverified, and the RAM wrappers have no ASAP7 macro mapping yet. The layout run was not started. Paths flagged as risks: the lane stall fan-out in dsk_pe, stage E of the window table, the row-cache slot manager, and combinational ready paths in dsk_sched and dsk_pe.
- Coverage is not measured (`make coverage` does not exist yet).
- Four of the 30 mutants survive their unit tests and are listed in `dv/mutants/survivors.tsv`, which `make mutants` reports as known survivors: M06, M17 and M27 are proved equivalent by eqy (configurations in `dv/mutants/equiv`), and M07 is equivalent by reasoning only, with no proof yet.
- The row cache assigns slots strictly in window order, so the rule that lets the oldest window evict a younger window's resident row is not needed and not built; a window with more distinct keys than slots would deadlock, which the window's capacity close prevents.
- Top-level generated cases target the product configuration; the two-cluster build runs the hand-written cases only.
- Windows do not use the job generation; each buffer's key tables carry a per-window epoch instead, which also separates jobs.
- ERR_ADDR, ERR_NNZ and ERR_CAUSE are not cleared at job start, and an abort written while the status write is in progress is ignored.
- The formal proofs are bounded and not yet in CI: `make formal` passes the AXI handshake, partition ownership and schedule exactly-once proofs at their stated depths, but the dsk_wb merge-order proof sees no merge write at the depth reached (its cover task times out) and the schedule issue-bound proof is undecided at depth 26.
- CI runs lint, elab, test and mutants; coverage and formal are not part of it yet.
