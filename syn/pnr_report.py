#!/usr/bin/env python3
# =============================================================================
# pnr_report.py : layout figures of the laid-out units
# =============================================================================
"""Usage: pnr_report.py BUILD_DIR UNIT...

Runs pnr_check.tcl in OpenROAD on each unit's final database and reads the
router's DRC report and the run's time log. Prints one table row per unit
and exits non-zero unless every unit is routed with no DRC violation and no
negative setup or hold slack at either corner. A missing report or a figure
that cannot be read fails the unit."""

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
CHECK_KEYS = ["cells", "macros", "unrouted_nets", "utilization",
              "setup_WC", "hold_WC", "setup_BC", "hold_BC"]
COLUMNS = ["Unit", "Cells", "Macros", "Utilization (%)", "Routed", "DRC", "WC setup (ps)",
           "WC hold (ps)", "BC setup (ps)", "BC hold (ps)", "Peak memory (GB)", "Time"]


def corner_libs(corner, unit, lane_results):
    tag = {"WC": "SS", "BC": "FF"}[corner]
    libs = [str(LIB_DIR / f"asap7sc7p5t_{family}_RVT_{tag}_nldm_{date}") for family, date in STDCELLS]
    libs += [str(LIB_DIR / f"{macro}.lib") for macro in MACROS]
    if unit == "dsk_pe_cluster":
        libs.append(str(lane_results / f"dsk_pe_lane_{corner}.lib"))
    return " ".join(libs)


def read_figure(pattern, path, what):
    if not path.exists():
        raise ValueError(f"no {path.name}")
    found = re.search(pattern, path.read_text(), re.M)
    if not found:
        raise ValueError(f"{what} not found in {path.name}")
    return found.group(1)


def check_unit(build, unit):
    work = build / unit
    results = work / f"results/asap7/{unit}/base"
    reports = work / f"reports/asap7/{unit}/base"
    if not (results / "6_final.odb").exists():
        raise ValueError("not finished (no 6_final.odb)")
    lane_results = build / "dsk_pe_lane/results/asap7/dsk_pe_lane/base"
    env = dict(os.environ, DSK_RESULTS=str(results),
               DSK_WC_LIBS=corner_libs("WC", unit, lane_results),
               DSK_BC_LIBS=corner_libs("BC", unit, lane_results))
    out = subprocess.run(["openroad", "-no_splash", "-exit", str(CHECK)], env=env,
                         capture_output=True, text=True, check=False).stdout
    row = {key: float(value) for key, value in
           re.findall(r"^(" + "|".join(CHECK_KEYS) + r") (-?[0-9.]+)$", out, re.M)}
    missing = [key for key in CHECK_KEYS if key not in row]
    if missing:
        raise ValueError("pnr_check.tcl gave no " + ", ".join(missing))
    drc = reports / "5_route_drc.rpt"
    if not drc.exists():
        raise ValueError("no 5_route_drc.rpt")
    row["drc"] = len(re.findall(r"^\s*violation type", drc.read_text(), re.M))
    timing = work / "time.log"
    row["memory"] = int(read_figure(r"Maximum resident set size \(kbytes\): (\d+)", timing,
                                    "peak memory")) / 1e6
    row["time"] = read_figure(r"Elapsed \(wall clock\) time.*: (\S+)$", timing, "run time")
    return row


def main():
    build = Path(sys.argv[1])
    problems = []
    print("| " + " | ".join(COLUMNS) + " |")
    print("|---|" + "---:|" * (len(COLUMNS) - 2) + "---|")
    for unit in sys.argv[2:]:
        try:
            row = check_unit(build, unit)
        except ValueError as error:
            problems.append(f"{unit}: {error}")
            print(f"| {unit} |" + " |" * (len(COLUMNS) - 1))
            continue
        routed = "yes" if row["unrouted_nets"] == 0 else f"no ({row['unrouted_nets']:.0f} nets)"
        slacks = " | ".join(f"{row[key]:+.0f}" for key in ["setup_WC", "hold_WC", "setup_BC", "hold_BC"])
        print(f"| {unit} | {row['cells']:.0f} | {row['macros']:.0f} | {row['utilization']:.1f} | "
              f"{routed} | {row['drc']} | {slacks} | {row['memory']:.1f} | {row['time']} |")
        if row["unrouted_nets"] or row["drc"] or min(row[key] for key in CHECK_KEYS[4:]) < 0:
            problems.append(f"{unit}: unrouted nets, DRC violations or negative slack")
    for problem in problems:
        print(f"pnr: {problem}")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
