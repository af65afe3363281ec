#!/usr/bin/env python3
# =============================================================================
# synth_report.py : cell, area and slack table of the synthesized units
# =============================================================================
"""Usage: synth_report.py CONFIG BUILD_DIR UNIT...

Reads the flow's synth_stat.txt and the sta.tcl reports of each unit, prints
one table row per unit and the worst paths, and exits non-zero when a report
is missing or a unit has negative setup slack."""

import re
import sys
from pathlib import Path

CLUSTERS = {"product": 8, "layout": 2}
MACRO = re.compile(r"^\s*(\d+)\s+\S+\s+(fakeram\w+|fakeregfile\w+)\s*$")


def read_stat(path):
    text = path.read_text()
    # A unit synthesized with its hierarchy kept is counted from the totals
    # that follow the per-module sections.
    text = text.split("=== design hierarchy ===")[-1]
    cells = re.search(r"^\s*(\d+)\s+\S+\s+cells\s*$", text, re.M)
    area = re.search(r"Chip area for (?:top )?module '\\?\S+': ([0-9.]+)", text)
    if not cells or not area:
        raise ValueError(f"{path}: no cell count or area")
    macros = sum(int(m.group(1)) for m in map(MACRO.match, text.splitlines()) if m)
    return int(cells.group(1)), float(area.group(1)), macros


def read_timing(unit_dir):
    fields = dict(line.split() for line in (unit_dir / "timing_summary.txt").read_text().splitlines())
    rows = (unit_dir / "timing_paths.tsv").read_text().splitlines()[1:]
    paths = [row.split("\t") for row in rows if row]
    return float(fields["wns_ps"]), float(fields["tns_ps"]), int(fields["failing_endpoints"]), paths


def main():
    config, build = sys.argv[1], Path(sys.argv[2])
    units = sys.argv[3:]
    problems = []
    rows = []
    paths = {}
    for unit in units:
        unit_dir = build / unit
        try:
            cells, area, macros = read_stat(unit_dir / f"reports/asap7/{unit}/base/synth_stat.txt")
            wns, tns, failing, worst = read_timing(unit_dir)
        except (OSError, ValueError, KeyError) as error:
            problems.append(f"{unit}: report missing or unreadable ({error})")
            continue
        rows.append((unit, cells, area, macros, wns, tns, failing))
        paths[unit] = worst
        if wns < 0:
            problems.append(f"{unit}: worst setup slack {wns:.1f} ps")

    clusters = CLUSTERS[config]
    cluster = next((row for row in rows if row[0] == "dsk_pe_cluster"), None)
    if cluster:
        rows.append((f"dsk_pe ({clusters} x dsk_pe_cluster)", cluster[1] * clusters,
                     cluster[2] * clusters, cluster[3] * clusters, cluster[4], cluster[5] * clusters,
                     cluster[6] * clusters))

    counted = [row for row in rows if row[0] not in ("dsk_pe_lane", "dsk_pe_cluster")]
    print(f"Synthesis of the {config} configuration ({clusters} clusters), slow corner, 3.0 ns")
    print()
    print("| Unit | Cells | Area (um2) | Macros | Worst setup slack (ps) | TNS (ps) | Failing endpoints |")
    print("|---|---:|---:|---:|---:|---:|---:|")
    for unit, cells, area, macros, wns, tns, failing in rows:
        print(f"| {unit} | {cells:,} | {area:,.0f} | {macros} | {wns:.0f} | {tns:.0f} | {failing} |")
    total_cells = sum(row[1] for row in counted)
    total_area = sum(row[2] for row in counted)
    total_macros = sum(row[3] for row in counted)
    print(f"| sum, dsk_pe by its clusters | {total_cells:,} | {total_area:,.0f} | {total_macros} | | | |")
    print()
    for unit, worst in paths.items():
        print(f"Worst paths of {unit} (slack ps, logic levels, start, end)")
        for slack, levels, start, end in worst[:10]:
            print(f"  {float(slack):8.1f} {int(levels):3d}  {start} -> {end}")
        print()
    for problem in problems:
        print(f"synth: {problem}")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
