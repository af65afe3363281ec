#!/usr/bin/env python3
# =============================================================================
# gls_reset_tb.py : writes the reset testbench of one unit netlist
# =============================================================================
"""Write a reset-exit testbench for the top module of a synthesized netlist.

Usage: gls_reset_tb.py [--reset-cycles N] [--check-cycles N] UNIT NETLIST OUT_SV

The port list is read from the netlist, so the testbench always matches what
synthesis produced. The testbench itself decides pass or fail and prints
GLS PASS or GLS FAIL.
"""

import argparse
import re
import sys

# -----------------------------------------------------------------------------
# Port classes
# -----------------------------------------------------------------------------
# An output is a control output when one word of its name, split at the
# underscores, is in CONTROL_WORDS or ends in one of HANDSHAKE_SUFFIXES
# (awready, rvalid), or when it is a performance strobe. The strobes count
# into the CSR counters every cycle without a qualifier.
CONTROL_WORDS = {
    "valid", "ready", "en", "irq", "idle", "done", "start", "active",
    "stop", "flush", "hold", "waiting", "busy", "state", "grant",
}
HANDSHAKE_SUFFIXES = ("valid", "ready")
CONTROL_PREFIX = "o_perf_"

# Inputs held at one while reset is asserted and after it are the ready
# inputs (any word ending in ready) and the idle flags. Every other input is
# held at zero, the idle value of a valid, a request or a payload.
HIGH_WORDS = {"idle"}

CLOCK = "i_clk"
RESET = "i_rst_n"

HALF_PERIOD_NS = 1.5


def words(name):
    return set(name.split("_")[1:])


def is_control(name):
    if name.startswith(CONTROL_PREFIX) or words(name) & CONTROL_WORDS:
        return True
    return any(word.endswith(HANDSHAKE_SUFFIXES) for word in words(name))


def is_high(name):
    return bool(words(name) & HIGH_WORDS) or any(word.endswith("ready") for word in words(name))


# -----------------------------------------------------------------------------
# Netlist ports
# -----------------------------------------------------------------------------
def read_ports(unit, path):
    body = []
    inside = False
    with open(path, encoding="ascii", errors="replace") as netlist:
        for line in netlist:
            start = re.match(r"\s*module\s+" + re.escape(unit) + r"\s*\((.*)", line)
            if not inside and start:
                inside = True
                body.append(start.group(1) + "\n")
            elif inside and re.match(r"\s*endmodule\b", line):
                break
            elif inside:
                body.append(line)
    if not inside:
        sys.exit(f"gls_reset_tb: module {unit} not found in {path}")

    ports = []
    decl = re.compile(r"\s*(input|output|inout)\s+(?:\[(\d+):(\d+)\]\s*)?\\?([A-Za-z_][\w$]*)\s*;")
    for line in body:
        match = decl.match(line)
        if match:
            direction, msb, lsb, name = match.groups()
            width = abs(int(msb) - int(lsb)) + 1 if msb is not None else 1
            ports.append((direction, name, width))
    header = "".join(body).split(");", 1)[0]
    listed = set(re.findall(r"[A-Za-z_][\w$]*", header))
    parsed = {name for _, name, _ in ports}
    if not ports or listed != parsed:
        missing = sorted(listed ^ parsed)
        sys.exit(f"gls_reset_tb: ports of {unit} not all parsed from {path}: {missing}")
    return ports


# -----------------------------------------------------------------------------
# Testbench text
# -----------------------------------------------------------------------------
def testbench(unit, ports, reset_cycles, check_cycles):
    inputs = [p for p in ports if p[0] == "input"]
    outputs = [p for p in ports if p[0] != "input"]
    names = [p[1] for p in inputs]
    if CLOCK not in names or RESET not in names:
        sys.exit(f"gls_reset_tb: {unit} has no {CLOCK} or {RESET} port")
    control = [p for p in outputs if is_control(p[1])]
    data = [p for p in outputs if not is_control(p[1])]
    if not control:
        sys.exit(f"gls_reset_tb: {unit} has no control output to check")

    def vec(width):
        return f"[{width - 1}:0] " if width > 1 else ""

    out = []
    emit = out.append
    emit("// " + "=" * 77)
    emit(f"// tb_gls_reset.sv : reset exit of the {unit} netlist")
    emit("// " + "=" * 77)
    emit("// Written by syn/gls/gls_reset_tb.py from the netlist port list.")
    emit("")
    emit("`timescale 1ns / 10ps")
    emit("")
    emit("module tb_gls_reset;")
    emit("")
    emit(f"  localparam int RESET_CYCLES = {reset_cycles};")
    emit(f"  localparam int CHECK_CYCLES = {check_cycles};")
    emit(f"  localparam int N_CONTROL    = {len(control)};")
    emit(f"  localparam int N_DATA       = {len(data)};")
    emit("")
    emit("  logic clk = 1'b0;")
    emit("  logic rst_n = 1'b0;")
    emit("")
    emit(f"  always #{HALF_PERIOD_NS} clk = ~clk;")
    emit("")

    emit("  // idle inputs")
    for _, name, width in inputs:
        if name in (CLOCK, RESET):
            continue
        value = "'1" if is_high(name) else "'0"
        emit(f"  logic {vec(width)}{name} = {value};")
    emit("")
    emit("  // outputs")
    for _, name, width in outputs:
        emit(f"  wire {vec(width)}{name};")
    emit("")

    emit(f"  {unit} u_dut (")
    connections = []
    for _, name, _ in ports:
        if name == CLOCK:
            connections.append(f"      .{name}(clk)")
        elif name == RESET:
            connections.append(f"      .{name}(rst_n)")
        else:
            connections.append(f"      .{name}({name})")
    emit(",\n".join(connections))
    emit("  );")
    emit("")

    emit("  // unknown bits per output")
    emit("  int control_x[N_CONTROL];")
    emit("  int data_x[N_DATA];")
    emit("")
    emit("  task automatic sample();")
    for index, (_, name, _) in enumerate(control):
        emit(f"    control_x[{index}] = $countbits({name}, 1'bx, 1'bz);")
    for index, (_, name, _) in enumerate(data):
        emit(f"    data_x[{index}] = $countbits({name}, 1'bx, 1'bz);")
    emit("  endtask")
    emit("")

    emit("  // reset, then idle cycles")
    emit("  int start_x[N_CONTROL];")
    emit("  int known_after[N_CONTROL];")
    emit("  int exit_cycles[N_CONTROL];")
    emit("  int exit_bits[N_CONTROL];")
    emit("  int data_cycles[N_DATA];")
    emit("  int data_bits[N_DATA];")
    emit("  int start_total;")
    emit("  int failures;")
    emit("")
    emit("  initial begin")
    emit("    #0.1;")
    emit("    sample();")
    emit("    start_total = 0;")
    emit("    for (int i = 0; i < N_CONTROL; i++) begin")
    emit("      start_x[i] = control_x[i];")
    emit("      start_total += control_x[i];")
    emit("      known_after[i] = control_x[i] != 0 ? -1 : 0;")
    emit("      exit_cycles[i] = 0;")
    emit("      exit_bits[i] = 0;")
    emit("    end")
    emit("    for (int i = 0; i < N_DATA; i++) begin")
    emit("      data_cycles[i] = 0;")
    emit("      data_bits[i] = 0;")
    emit("    end")
    emit("")
    emit("    // Reset edges. known_after is the first edge after which the")
    emit("    // output stayed known up to the end of reset.")
    emit("    for (int edge_count = 1; edge_count <= RESET_CYCLES; edge_count++) begin")
    emit("      @(negedge clk);")
    emit("      sample();")
    emit("      for (int i = 0; i < N_CONTROL; i++) begin")
    emit("        if (control_x[i] != 0) known_after[i] = -1;")
    emit("        else if (known_after[i] < 0) known_after[i] = edge_count;")
    emit("      end")
    emit("    end")
    emit("")
    emit("    // The last reset cycle and every idle cycle after it are checked.")
    emit("    for (int cycle = 0; cycle <= CHECK_CYCLES; cycle++) begin")
    emit("      if (cycle == 1) rst_n = 1'b1;")
    emit("      if (cycle > 0) begin")
    emit("        @(negedge clk);")
    emit("        sample();")
    emit("      end")
    emit("      for (int i = 0; i < N_CONTROL; i++) begin")
    emit("        if (control_x[i] != 0) exit_cycles[i]++;")
    emit("        if (control_x[i] > exit_bits[i]) exit_bits[i] = control_x[i];")
    emit("      end")
    emit("      for (int i = 0; i < N_DATA; i++) begin")
    emit("        if (data_x[i] != 0) data_cycles[i]++;")
    emit("        if (data_x[i] > data_bits[i]) data_bits[i] = data_x[i];")
    emit("      end")
    emit("    end")
    emit("")
    emit("    failures = 0;")
    emit("    for (int i = 0; i < N_CONTROL; i++) if (exit_cycles[i] != 0) failures++;")
    emit("")
    emit(f'    $display("GLS UNIT {unit} reset %0d cycles, checked %0d cycles after", '
         "RESET_CYCLES, CHECK_CYCLES);")
    emit('    $display("GLS START %0d control output bits unknown before the first edge", '
         "start_total);")
    name_width = max(len(p[1]) for p in outputs)
    for index, (_, name, width) in enumerate(control):
        emit(f'    $display("GLS CONTROL %-{name_width}s %4d bits  start_x %4d  known_after %3d  '
             f'x_cycles %4d  x_bits %4d  end %h", "{name}", {width}, start_x[{index}], '
             f"known_after[{index}], exit_cycles[{index}], exit_bits[{index}], {name});")
    for index, (_, name, width) in enumerate(data):
        emit(f'    $display("GLS DATA    %-{name_width}s %4d bits  x_cycles %4d  x_bits %4d", '
             f'"{name}", {width}, data_cycles[{index}], data_bits[{index}]);')
    emit("    if (failures == 0) begin")
    emit('      $display("GLS PASS");')
    emit("      $finish;")
    emit("    end else begin")
    emit('      $display("GLS FAIL %0d control outputs unknown after reset", failures);')
    emit('      $fatal(1, "control output unknown after reset");')
    emit("    end")
    emit("  end")
    emit("")
    emit("endmodule")
    return "\n".join(out) + "\n"


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--reset-cycles", type=int, default=16)
    parser.add_argument("--check-cycles", type=int, default=4500)
    parser.add_argument("unit")
    parser.add_argument("netlist")
    parser.add_argument("out_sv")
    args = parser.parse_args()
    ports = read_ports(args.unit, args.netlist)
    text = testbench(args.unit, ports, args.reset_cycles, args.check_cycles)
    with open(args.out_sv, "w", encoding="ascii") as out:
        out.write(text)


if __name__ == "__main__":
    main()
