#!/usr/bin/env python3

import argparse
import os
import re
import sys

PREFIX = "gate_"


def read_children(manifest):
    children = {}
    with open(manifest) as stream:
        for line in stream:
            fields = line.split()
            if fields:
                children[fields[0]] = fields[1::2]
    return children


def subtree(children, top):
    order = [top]
    for module in order:
        for child in children.get(module, []):
            if child not in order:
                order.append(child)
    return order


def read_stub(path):
    stub = {"params": [], "ports": []}
    with open(path) as stream:
        for line in stream:
            words = line.split()
            if not words:
                continue
            if words[:2] == ["attribute", "\\hdlname"]:
                stub["name"] = words[2].strip('"')
            elif words[:2] == ["attribute", "\\src"] and "file" not in stub:
                stub["file"] = words[2].strip('"').split(":")[0]
            elif words[0] == "parameter":
                stub["params"].append((words[1].lstrip("\\"), " ".join(words[2:])))
            elif words[0] == "wire":
                width = 1
                if words[1] == "width":
                    width = int(words[2])
                    words = words[2:]
                for direction in ("input", "output", "inout"):
                    if direction in words:
                        stub["ports"].append((words[-1].lstrip("\\"), direction, width))
    return stub


# Every module of a netlist gets the prefix, so that it cannot meet the RTL
# module of the same name that the rest of the cluster still uses.
def rename(text):
    text = re.sub(r"^module (dbf_\w+)", r"module %s\1" % PREFIX, text, flags=re.M)
    return re.sub(r"^(\s+)(dbf_\w+)(\s)", r"\1%s\2\3" % PREFIX, text, flags=re.M)


def parameter_value(value):
    # yosys writes strings and bit constants that Verilog reads as they are
    if re.fullmatch(r"-?\d+", value):
        return value
    if re.fullmatch(r"\d+'[01xz]+", value):
        width, bits = value.split("'")
        return "%s'b%s" % (width, bits)
    return value


def monitor(stub):
    # outputs that stay unknown while the reset testbench checks them
    lines = ["", "  // unknown outputs after reset, reported by the reset testbench"]
    outputs = [name for name, direction, _ in stub["ports"] if direction == "output"]
    for index, name in enumerate(outputs):
        lines.append("  integer unknown_%d = 0;" % index)
        lines.append("  always @(negedge dbf_gate_reset_tb.clk) begin")
        lines.append("    if (dbf_gate_reset_tb.checking && ^%s === 1'bx) unknown_%d = unknown_%d + 1;" % (name, index, index))
        lines.append("  end")
    lines.append("  always @(dbf_gate_reset_tb.report) begin")
    for index, name in enumerate(outputs):
        lines.append("    if (unknown_%d != 0) $display(\"unit %%m port %s unknown in %%0d cycles\", unknown_%d);"
                     % (index, name, index))
    lines.append("  end")
    return "\n".join(lines) + "\n"


def wrapper(unit, stub, with_monitor):
    lines = ["module %s" % stub["name"]]
    if stub["params"]:
        lines[0] += " #("
        params = ["    parameter %s = %s" % (name, parameter_value(value)) for name, value in stub["params"]]
        lines.append(",\n".join(params))
        lines.append(") (")
    else:
        lines[0] += " ("
    ports = []
    for name, direction, width in stub["ports"]:
        span = "" if width == 1 else "[%d:0] " % (width - 1)
        ports.append("    %s wire %s%s" % (direction, span, name))
    lines.append(",\n".join(ports))
    lines.append(");")
    lines.append("")
    lines.append("  %s%s u_netlist (" % (PREFIX, unit))
    pins = ["      .%s(%s)" % (name, name) for name, _, _ in stub["ports"]]
    lines.append(",\n".join(pins))
    lines.append("  );")
    if with_monitor:
        lines.append(monitor(stub))
    lines.append("")
    lines.append("endmodule")
    return "\n".join(lines) + "\n"


def rtl_child(child, stub):
    # a child of a shallow unit, kept as RTL behind the netlist's name for it
    lines = ["module %s%s (" % (PREFIX, child)]
    ports = []
    for name, direction, width in stub["ports"]:
        span = "" if width == 1 else "[%d:0] " % (width - 1)
        ports.append("    %s wire %s%s" % (direction, span, name))
    lines.append(",\n".join(ports))
    lines.append(");")
    lines.append("")
    if stub["params"]:
        lines.append("  %s #(" % stub["name"])
        params = ["      .%s(%s)" % (name, parameter_value(value)) for name, value in stub["params"]]
        lines.append(",\n".join(params))
        lines.append("  ) u_rtl (")
    else:
        lines.append("  %s u_rtl (" % stub["name"])
    pins = ["      .%s(%s)" % (name, name) for name, _, _ in stub["ports"]]
    lines.append(",\n".join(pins))
    lines.append("  );")
    lines.append("")
    lines.append("endmodule")
    return "\n".join(lines) + "\n"


def read_file_list(path, seen):
    sources = []
    with open(path) as stream:
        for line in stream:
            line = line.strip()
            if line.startswith("-f "):
                sources += read_file_list(line[3:].strip(), seen)
            elif line and line not in seen:
                seen.add(line)
                sources.append(line)
    return sources


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--split", required=True)
    parser.add_argument("--clock-gate", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--lists", nargs="+", required=True)
    parser.add_argument("--units", nargs="*", default=[])
    parser.add_argument("--shallow", nargs="*", default=[], help="units whose children stay RTL")
    parser.add_argument("--monitor", action="store_true")
    args = parser.parse_args()

    children = read_children(os.path.join(args.split, "modules.txt"))
    os.makedirs(args.out, exist_ok=True)
    modules = []
    replaced_files = set()
    wrappers = []
    for unit in args.shallow:
        if unit not in children:
            sys.exit("%s is not a module of %s" % (unit, args.split))
        stub = read_stub(os.path.join(args.split, "rtlil", unit + ".stub.il"))
        replaced_files.add(stub["file"])
        wrappers.append(wrapper(unit, stub, args.monitor))
        modules.append(unit)
        for child in children[unit]:
            child_stub = read_stub(os.path.join(args.split, "rtlil", child + ".stub.il"))
            wrappers.append(rtl_child(child, child_stub))
    for unit in args.units:
        if unit not in children:
            sys.exit("%s is not a module of %s" % (unit, args.split))
        stub = read_stub(os.path.join(args.split, "rtlil", unit + ".stub.il"))
        replaced_files.add(stub["file"])
        wrappers.append(wrapper(unit, stub, args.monitor))
        for module in subtree(children, unit):
            if module not in modules:
                modules.append(module)

    missing = [m for m in modules if not os.path.isfile(os.path.join(args.split, "net", m + ".v"))]
    if missing:
        sys.exit("no netlist for %s" % " ".join(missing))

    with open(os.path.join(args.out, "netlist.v"), "w") as out:
        if args.units or args.shallow:
            with open(args.clock_gate) as stream:
                out.write(rename(stream.read()))
        for module in modules:
            with open(os.path.join(args.split, "net", module + ".v")) as stream:
                out.write(rename(stream.read()))
        out.write("".join(wrappers))

    sources = []
    seen = set()
    for path in args.lists:
        sources += read_file_list(path, seen)
    with open(os.path.join(args.out, "rtl.f"), "w") as out:
        for source in sources:
            if source not in replaced_files:
                out.write(source + "\n")

    with open(os.path.join(args.out, "modules.txt"), "w") as out:
        out.write("\n".join(modules) + "\n")


if __name__ == "__main__":
    main()
