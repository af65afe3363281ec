#!/usr/bin/env python3
# =============================================================================
# gls_replay.py : writes an Icarus testbench that replays a shadow trace
# =============================================================================
"""Write a testbench that drives a unit netlist from a gls-top shadow trace.

Usage: gls_replay.py MODULE RTL_FILE NETLIST TRACE OUT_SV

The trace is the one that the shadow shell of gls_wrap.py writes with
+gls_trace=FILE: per cycle every input, then the outputs of the RTL copy and
of the netlist under Verilator. The testbench applies the inputs at each
falling edge and prints, per output, the first cycles in which the netlist
in Icarus differs from either, counting only its known bits.
"""

import argparse
import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from gls_reset_tb import read_ports  # noqa: E402
from gls_wrap import read_header  # noqa: E402

REPORTS = 12


def testbench(module, rtl_ports, widths, trace):
    inputs = [name for direction, _, name in rtl_ports if direction == "input" and name != "i_clk"]
    outputs = [name for direction, _, name in rtl_ports if direction == "output"]

    def vec(name):
        width = widths[name]
        return f"[{width - 1}:0] " if width > 1 else ""

    out = []
    emit = out.append
    emit("// " + "=" * 77)
    emit(f"// tb_gls_replay.sv : {module} netlist on a recorded trace")
    emit("// " + "=" * 77)
    emit("// Written by syn/gls/gls_replay.py from the netlist port list.")
    emit("")
    emit("`timescale 1ns / 10ps")
    emit("")
    emit("module tb_gls_replay;")
    emit("")
    emit("  logic clk = 1'b0;")
    emit("  always #1.5 clk = ~clk;")
    emit("")
    for name in inputs:
        emit(f"  logic {vec(name)}{name};")
    for name in outputs:
        emit(f"  wire {vec(name)}{name};")
        emit(f"  logic {vec(name)}rtl_{name};")
        emit(f"  logic {vec(name)}vlt_{name};")
        emit(f"  int rtl_reports_{name} = 0;")
        emit(f"  int vlt_reports_{name} = 0;")
    emit("  int rtl_cycles = 0;")
    emit("  int vlt_cycles = 0;")
    emit("  bit rtl_differs;")
    emit("  bit vlt_differs;")
    emit("")
    emit(f"  {module} u_dut (")
    connections = ["      .i_clk(clk)"] + [f"      .{name}({name})" for name in inputs + outputs]
    emit(",\n".join(connections))
    emit("  );")
    emit("")
    emit("  int trace;")
    emit("  int cycle;")
    emit("  int fields;")
    emit("")
    emit("  initial begin")
    emit(f'    trace = $fopen("{trace}", "r");')
    emit('    if (trace == 0) $fatal(1, "no trace");')
    emit("    cycle = 0;")
    emit("    @(posedge clk);")
    emit("    while (!$feof(trace)) begin")
    emit("      @(negedge clk);")
    targets = inputs + [f"rtl_{name}" for name in outputs] + [f"vlt_{name}" for name in outputs]
    emit('      fields = $fscanf(trace, "' + " ".join(["%h"] * len(targets)) + '\\n",')
    emit("                       " + ",\n                       ".join(targets) + ");")
    emit(f"      if (fields != {len(targets)}) break;")
    emit("      #0.1;")
    emit("      rtl_differs = 1'b0;")
    emit("      vlt_differs = 1'b0;")
    for name in outputs:
        emit(f"      if ($countbits({name}, 1'bx, 1'bz) == 0) begin")
        emit(f"        if ({name} !== rtl_{name}) rtl_differs = 1'b1;")
        emit(f"        if ({name} !== vlt_{name}) vlt_differs = 1'b1;")
        emit(f"        if ({name} !== rtl_{name} && rtl_reports_{name} < {REPORTS}) begin")
        emit(f'          $display("REPLAY RTL cycle %0d {name} icarus %h rtl %h verilator %h", '
             f"cycle, {name}, rtl_{name}, vlt_{name});")
        emit(f"          rtl_reports_{name}++;")
        emit("        end")
        emit(f"        if ({name} !== vlt_{name} && vlt_reports_{name} < {REPORTS}) begin")
        emit(f'          $display("REPLAY VERILATOR cycle %0d {name} icarus %h verilator %h rtl %h", '
             f"cycle, {name}, vlt_{name}, rtl_{name});")
        emit(f"          vlt_reports_{name}++;")
        emit("        end")
        emit("      end")
    emit("      if (rtl_differs) rtl_cycles++;")
    emit("      if (vlt_differs) vlt_cycles++;")
    emit("      cycle++;")
    emit("    end")
    emit('    $display("REPLAY END %0d cycles, %0d differ from the RTL, %0d from Verilator", '
         "cycle, rtl_cycles, vlt_cycles);")
    emit("    $finish;")
    emit("  end")
    emit("")
    emit("endmodule")
    return "\n".join(out) + "\n"


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("module")
    parser.add_argument("rtl")
    parser.add_argument("netlist")
    parser.add_argument("trace")
    parser.add_argument("out_sv")
    args = parser.parse_args()
    _, _, rtl_ports = read_header(args.module, args.rtl)
    widths = {name: width for _, name, width in read_ports(args.module, args.netlist)}
    with open(args.out_sv, "w", encoding="ascii") as out:
        out.write(testbench(args.module, rtl_ports, widths, os.path.abspath(args.trace)))


if __name__ == "__main__":
    main()
