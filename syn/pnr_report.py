#!/usr/bin/env python3
# =============================================================================
# pnr_report.py : routing, DRC and corner slack table of the laid-out units
# =============================================================================
"""Usage: pnr_report.py BUILD_DIR UNIT...

Runs pnr_check.tcl in OpenROAD on each unit's final database, reads the
router's DRC report, the synthesis cell count and the run time, prints one
table row per unit, and exits non-zero unless every unit is routed with no
DRC violation and no negative setup or hold slack at either corner."""

import os
import re
import subprocess
import sys
from pathlib import Path

FLOW_HOME = Path(os.environ.get("FLOW_HOME", "/opt/orfs/flow"))
LIB_DIR = FLOW_HOME / "platforms/asap7/lib/NLDM"
MACROS = ["fakeram7_256x256", "fakeram7_128x64", "fakeregfile_128x64", "fakeregfile_64x64",
          "fakeregfile_32x46"]
CHECK = Path(__file__).resolve().parent / "pnr_check.tcl"
STDCELLS = [("AO", "211120.lib.gz"), ("INVBUF", "220122.lib.gz"), ("OA", "211120.lib.gz"),
            ("SEQ", "220123.lib"), ("SIMPLE", "211120.lib.gz")]


def corner_libs(corner, results, unit, lane_results):
    tag = {"WC": "SS", "BC": "FF"}[corner]
    libs = [str(LIB_DIR / f"asap7sc7p5t_{family}_RVT_{tag}_nldm_{date}") for family, date in STDCELLS]
    libs += [str(LIB_DIR / f"{macro}.lib") for macro in MACROS]
    if unit == "dsk_pe_cluster":
        libs.append(str(lane_results / f"dsk_pe_lane_{corner}.lib"))
    return " ".join(libs)


def check_unit(build, unit):
    work = build / unit
    results = work / f"results/asap7/{unit}/base"
    reports = work / f"reports/asap7/{unit}/base"
    row = {"unit": unit}
    stat = reports / "synth_stat.txt"
    if stat.exists():
        found = re.search(r"^\s*(\d+)\s+\S+\s+cells\s*$", stat.read_text(), re.M)
        row["synth_cells"] = int(found.group(1)) if found else None
    if not (results / "6_final.odb").exists():
        row["status"] = "not finished"
        return row
    lane_results = build / "dsk_pe_lane/results/asap7/dsk_pe_lane/base"
    env = dict(os.environ, DSK_RESULTS=str(results),
               DSK_WC_LIBS=corner_libs("WC", results, unit, lane_results),
               DSK_BC_LIBS=corner_libs("BC", results, unit, lane_results))
    out = subprocess.run(["openroad", "-no_splash", "-exit", str(CHECK)], env=env,
                         capture_output=True, text=True, check=False).stdout
    for key, value in re.findall(r"^(cells|macros|unrouted_nets|setup_WC|hold_WC|setup_BC|hold_BC) (\S+)$",
                                 out, re.M):
        row[key] = float(value)
    drc = reports / "5_route_drc.rpt"
    row["drc"] = len(re.findall(r"^\s*violation type", drc.read_text(), re.M)) if drc.exists() else 0
    timing = work / "time.log"
    if timing.exists():
        found = re.search(r"Elapsed \(wall clock\) time.*: (\S+)", timing.read_text())
        row["runtime"] = found.group(1) if found else None
    row["status"] = "finished"
    return row


def main():
    build = Path(sys.argv[1])
    problems = []
    print("| Unit | Cells (synth) | Cells (placed) | Macros | Unrouted nets | DRC | WC setup | WC hold | BC setup | BC hold | Run time |")
    print("|---|---:|---:|---:|---:|---:|---:|---:|---:|---:|---|")
    for unit in sys.argv[2:]:
        row = check_unit(build, unit)
        keys = ["setup_WC", "hold_WC", "setup_BC", "hold_BC"]
        if row["status"] != "finished" or any(key not in row for key in keys + ["unrouted_nets"]):
            problems.append(f"{unit}: {row['status']}, no complete report")
            print(f"| {unit} | {row.get('synth_cells', '')} | {row['status']} | | | | | | | | |")
            continue
        slacks = " | ".join(f"{row[key]:.0f}" for key in keys)
        print(f"| {unit} | {row.get('synth_cells', '')} | {row['cells']:.0f} | {row['macros']:.0f} | "
              f"{row['unrouted_nets']:.0f} | {row['drc']} | {slacks} | {row.get('runtime', '')} |")
        if row["unrouted_nets"] or row["drc"] or any(row[key] < 0 for key in keys):
            problems.append(f"{unit}: unrouted nets, DRC violations or negative slack")
    for problem in problems:
        print(f"pnr: {problem}")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
