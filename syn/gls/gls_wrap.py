#!/usr/bin/env python3
# =============================================================================
# gls_wrap.py : puts a unit netlist behind its RTL module name
# =============================================================================
"""Rename a unit netlist and write the RTL-named shell that instantiates it.

Usage: gls_wrap.py [--shadow] MODULE RTL_FILE NETLIST_IN NETLIST_OUT SHELL_OUT [NAME VALUE ...]

Every module that the netlist defines is renamed, the top to MODULE_netlist
and the others to MODULE_netlist_NAME, so a hierarchical netlist cannot
clash with the RTL modules of the same build. The shell copies the module
header of the RTL (packages, parameters and ports) and connects each port
by name to the flattened port of the netlist. NAME VALUE pairs are the
parameters the netlist was synthesized with. The shell stops elaboration
when a listed parameter differs from its value or an unlisted one from its
RTL default. With --shadow the shell also runs the RTL, renamed
MODULE_rtl, on the same inputs, prints the outputs that differ and writes
the trace that gls_replay.py reads.
"""

import argparse
import os
import re
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from gls_reset_tb import read_ports  # noqa: E402

# -----------------------------------------------------------------------------
# Stand-ins
# -----------------------------------------------------------------------------
# Registers that the top-level testbench reads inside a unit by name. The
# netlist keeps no such names, so the shell drives them at their idle value
# and the cover points that read them see no event.
STAND_INS = {
    "dsk_cmd": [
        ("logic [3:0]", "err_cause_r", "CAUSE_NONE"),
        ("logic [7:0]", "err_detail_r", "'0"),
        ("logic [1:0]", "err_resp_r", "'0"),
    ],
}

SHADOW_REPORTS = 20

NAME = r"(?:\\\S+|[A-Za-z_][\w$]*)"


# -----------------------------------------------------------------------------
# Netlist
# -----------------------------------------------------------------------------
def renamed(name, module, top):
    if name == top:
        return f"{module}_netlist"
    if name.startswith("\\"):
        return f"\\{module}_netlist_{name[1:]}"
    return f"{module}_netlist_{name}"


def rename_netlist(module, path_in, path_out):
    definition = re.compile(r"^(\s*module\s+)(" + NAME + r")(\s*\(.*)$", re.S)
    with open(path_in, encoding="ascii", errors="replace") as netlist:
        lines = netlist.readlines()

    defined = []
    for line in lines:
        match = definition.match(line)
        if match:
            defined.append(match.group(2))
    if module not in defined:
        sys.exit(f"gls_wrap: module {module} not found in {path_in}")
    names = {name: renamed(name, module, module) for name in defined}

    instance = re.compile(r"^(\s+)(" + NAME + r")(\s+" + NAME + r"\s*\(.*)$", re.S)
    count = 0
    with open(path_out, "w", encoding="ascii", errors="replace") as out:
        for line in lines:
            match = definition.match(line)
            if match:
                line = match.group(1) + names[match.group(2)] + match.group(3)
            else:
                match = instance.match(line)
                if match and match.group(2) in names:
                    line = match.group(1) + names[match.group(2)] + match.group(3)
                    count += 1
            out.write(line)
    return len(defined), count


# -----------------------------------------------------------------------------
# RTL header
# -----------------------------------------------------------------------------
def read_header(module, path):
    with open(path, encoding="ascii") as source:
        text = source.read()
    start = re.search(r"^module\s+" + module + r"\b", text, re.M)
    if not start:
        sys.exit(f"gls_wrap: module {module} not found in {path}")
    end = re.search(r"^\);", text[start.start():], re.M)
    if not end:
        sys.exit(f"gls_wrap: port list of {module} not closed in {path}")
    header = text[start.start():start.start() + end.end()]

    parameters = []
    ports = []
    port_decl = re.compile(r"^\s*(input|output|inout)\s+(.*?)\s*\b([A-Za-z_]\w*)\s*,?\s*$")
    param_decl = re.compile(r"^\s*parameter\s+(?:int\s+unsigned\s+|int\s+|integer\s+)?"
                            r"([A-Z_][A-Z0-9_]*)\s*=\s*(.+?)\s*,?\s*$")
    for line in header.splitlines():
        line = re.sub(r"/\*.*?\*/|//.*$", "", line)
        match = param_decl.match(line)
        if match:
            parameters.append((match.group(1), match.group(2)))
            continue
        if re.match(r"^\s*(parameter|localparam)\b", line):
            if line.strip().startswith("parameter"):
                sys.exit(f"gls_wrap: parameter line of {module} not parsed: {line.strip()}")
            continue
        match = port_decl.match(line)
        if match:
            ports.append(match.groups())
    if not ports:
        sys.exit(f"gls_wrap: no port of {module} parsed from {path}")
    return header, parameters, ports


# -----------------------------------------------------------------------------
# Shell text
# -----------------------------------------------------------------------------
def emit_shadow(emit, module, parameters, ports, width):
    outputs = [name for direction, _, name in ports if direction == "output"]
    emit("  // RTL copy on the same inputs")
    for name in outputs:
        emit(f"  logic [$bits({name})-1:0] shadow_{name};")
    emit("")
    if parameters:
        emit(f"  {module}_rtl #(")
        emit(",\n".join(f"      .{name}({name})" for name, _ in parameters))
        emit("  ) u_shadow (")
    else:
        emit(f"  {module}_rtl u_shadow (")
    connections = []
    for direction, _, name in ports:
        signal = f"shadow_{name}" if direction == "output" else name
        connections.append(f"      .{name:<{width}}({signal})")
    emit(",\n".join(connections))
    emit("  );")
    emit("")
    emit("  // Outputs that differ from the RTL copy after reset, in a cycle where")
    emit("  // either side changes. A payload that differs while its valid is low")
    emit("  // keeps its value, so it is not reported. Nothing here fails the run.")
    emit(f"  localparam int unsigned SHADOW_REPORTS = {SHADOW_REPORTS};")
    emit("  int unsigned shadow_cycle;")
    emit("")
    emit("  always @(negedge i_clk) begin")
    emit("    shadow_cycle <= i_rst_n ? shadow_cycle + 1 : 0;")
    emit("  end")
    emit("")
    # Trace for replay on the netlist in another simulator: per cycle every
    # input, then the outputs of the RTL copy and of the netlist, in port
    # order.
    inputs = [name for direction, _, name in ports if direction == "input" and name != "i_clk"]
    emit("  // trace of inputs and outputs, +gls_trace=FILE")
    emit("  int trace_file = 0;")
    emit("  string trace_path;")
    emit("")
    emit("  initial begin")
    emit('    if ($value$plusargs("gls_trace=%s", trace_path)) trace_file = $fopen(trace_path, "w");')
    emit("  end")
    emit("")
    emit("  always @(negedge i_clk) begin")
    emit("    if (trace_file != 0) begin")
    fields = inputs + [f"shadow_{name}" for name in outputs] + outputs
    emit('      $fwrite(trace_file, "' + " ".join(["%h"] * len(fields)) + '\\n",')
    emit("              " + ",\n              ".join(fields) + ");")
    emit("    end")
    emit("  end")
    emit("")
    for name in outputs:
        emit(f"  logic [$bits({name})-1:0] last_{name}, last_shadow_{name};")
        emit(f"  int unsigned reports_{name};")
        emit("  always @(negedge i_clk) begin")
        emit(f"    last_{name} <= {name};")
        emit(f"    last_shadow_{name} <= shadow_{name};")
        emit(f"    if (!i_rst_n) reports_{name} <= 0;")
        emit(f"    else if (({name} != shadow_{name}) && (({name} != last_{name}) ||")
        emit(f"             (shadow_{name} != last_shadow_{name})) &&")
        emit(f"             (reports_{name} < SHADOW_REPORTS)) begin")
        emit(f'      $display("GLS SHADOW cycle %0d {name} netlist %h rtl %h", shadow_cycle, '
             f"{name}, shadow_{name});")
        emit(f"      reports_{name} <= reports_{name} + 1;")
        emit("    end")
        emit("  end")
        emit("")


def shell(module, rtl_path, header, parameters, ports, synthesized, shadow=False):
    unknown = sorted(set(synthesized) - {name for name, _ in parameters})
    if unknown:
        sys.exit(f"gls_wrap: {module} has no parameter {', '.join(unknown)}")

    out = []
    emit = out.append
    emit("// " + "=" * 77)
    emit(f"// {module}.sv : {module} ports around its synthesized netlist")
    emit("// " + "=" * 77)
    emit(f"// Written by syn/gls/gls_wrap.py from the header of {rtl_path}.")
    emit("")
    emit("/* verilator lint_off UNUSEDPARAM */")
    emit("/* verilator lint_off UNUSEDSIGNAL */")
    emit("/* verilator lint_off DECLFILENAME */")
    emit(header)
    emit("")

    stand_ins = STAND_INS.get(module, [])
    if stand_ins:
        emit("  // names the testbench reads inside the unit")
        for kind, name, value in stand_ins:
            emit(f"  {kind} {name};")
        for kind, name, value in stand_ins:
            emit(f"  assign {name} = {value};")
        emit("")

    # Enum outputs are cast from the flattened netlist port.
    enums = [(direction, kind, name) for direction, kind, name in ports
             if direction == "output" and re.fullmatch(r"[A-Za-z_]\w*_e", kind)]
    if enums:
        emit("  // enum outputs")
        for _, kind, name in enums:
            emit(f"  logic [$bits({kind})-1:0] netlist_{name};")
        for _, kind, name in enums:
            emit(f"  assign {name} = {kind}'(netlist_{name});")
        emit("")

    enum_names = {name for _, _, name in enums}
    width = max(len(name) for _, _, name in ports)
    emit("  // netlist of the layout configuration")
    emit(f"  {module}_netlist u_netlist (")
    connections = []
    for _, _, name in ports:
        signal = f"netlist_{name}" if name in enum_names else name
        connections.append(f"      .{name:<{width}}({signal})")
    emit(",\n".join(connections))
    emit("  );")
    emit("")

    if shadow:
        emit_shadow(emit, module, parameters, ports, width)

    emit("  // " + "-" * 75)
    emit("  // Assertions")
    emit("  // " + "-" * 75)
    checks = []
    for name, default in parameters:
        if name in synthesized:
            checks.append(f"{name} != {synthesized[name]}")
        else:
            checks.append(f"{name} != ({default})")
    if checks:
        emit("  if (" + " ||\n      ".join(checks) + ") begin : g_config_check")
        emit(f'    $error("{module} netlist: parameters differ from the synthesized ones");')
        emit("  end")
        emit("")
    emit("endmodule")
    return "\n".join(out) + "\n"


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("module")
    parser.add_argument("rtl")
    parser.add_argument("netlist_in")
    parser.add_argument("netlist_out")
    parser.add_argument("shell_out")
    parser.add_argument("--shadow", action="store_true",
                        help="also run the RTL, renamed MODULE_rtl, and report differing outputs")
    parser.add_argument("params", nargs="*")
    args = parser.parse_args()
    if len(args.params) % 2:
        sys.exit("gls_wrap: parameters must come as NAME VALUE pairs")
    synthesized = dict(zip(args.params[0::2], args.params[1::2]))

    header, parameters, rtl_ports = read_header(args.module, args.rtl)
    netlist_ports = read_ports(args.module, args.netlist_in)
    rtl_names = {(direction, name) for direction, _, name in rtl_ports}
    netlist_names = {(direction, name) for direction, name, _ in netlist_ports}
    if rtl_names != netlist_names:
        sys.exit(f"gls_wrap: ports of {args.module} differ between RTL and netlist: "
                 f"{sorted(rtl_names ^ netlist_names)}")

    modules, instances = rename_netlist(args.module, args.netlist_in, args.netlist_out)
    with open(args.shell_out, "w", encoding="ascii") as out:
        out.write(shell(args.module, args.rtl, header, parameters, rtl_ports, synthesized,
                        args.shadow))
    print(f"gls_wrap: {args.module}, {len(rtl_ports)} ports, {modules} netlist modules renamed, "
          f"{instances} instances of them")


if __name__ == "__main__":
    main()
