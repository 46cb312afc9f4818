#!/usr/bin/env python3
"""Unit netlists of the gate-level top, for the harness and the reset check."""

import argparse
import re
import sys

MODULE = re.compile(r"^module (\\\S+|\w+)\s*\(", re.M)
INSTANCE = re.compile(r"^  (\\\S+|\w+)\s+(\\\S+|\w+)\s*\(", re.M)
PORT = re.compile(r"^  (input|output|inout)\s+(?:\[(\d+):(\d+)\]\s+)?(\\\S+|\w+)\s*;", re.M)
TOP = "mfrb_top"

# One-bit outputs that are fields of a request in the small configuration,
# with the strobe that qualifies them
FIELDS = {"ini_inb_beat": "ini_inb_re"}


def read_modules(path):
    # Split the netlist into the text of its modules
    with open(path) as netlist:
        text = netlist.read()
    modules = {}
    for match in MODULE.finditer(text):
        end = text.index("\nendmodule", match.start()) + len("\nendmodule\n")
        modules[match.group(1)] = text[match.start():end]
    return modules


def children(body):
    return [kind for kind, _ in INSTANCE.findall(body)]


def subtree(modules, root):
    # Collect the netlist modules below a module, the module included
    found = []
    pending = [root]
    while pending:
        name = pending.pop()
        if name in found or name not in modules:
            continue
        found.append(name)
        pending.extend(children(modules[name]))
    return found


def cell_count(modules, root, counts=None):
    # Count the cells below a module, every instance of a shared module included
    counts = {} if counts is None else counts
    if root not in counts:
        counts[root] = sum(cell_count(modules, kind, counts) if kind in modules else 1
                           for kind in children(modules[root]))
    return counts[root]


def unit_modules(modules):
    # Map each unit instance of the top to its module
    return {instance.lstrip("\\"): kind for kind, instance in INSTANCE.findall(modules[TOP])
            if kind in modules}


def find_instance(modules, path):
    # Follow an instance path from the top (u_fdmt.u_on) to its module
    kind = TOP
    for instance in path.split("."):
        found = [child for child, name in INSTANCE.findall(modules[kind])
                 if name.lstrip("\\") == instance and child in modules]
        if not found:
            return None
        kind = found[0]
    return kind


def rtl_name(kind):
    return kind.lstrip("\\").split("$", 1)[0]


def ports(body):
    header_end = body.index(";")
    return [(direction, int(high) - int(low) + 1 if high else 1, name)
            for direction, high, low, name in PORT.findall(body[header_end:])]


def write_sim(modules, units, instances, rtl_list, list_path, out_path):
    # Write the units under their RTL names and the RTL list without them
    replaced = {f"{rtl_name(units[instance])}.sv" for instance in instances}
    with open(rtl_list) as source, open(list_path, "w") as output:
        for line in source:
            if line.strip().split("/")[-1] not in replaced:
                output.write(line)
    written = set()
    with open(out_path, "w") as output:
        for instance in instances:
            kind = units[instance]
            names = subtree(modules, kind)
            print(f"gate_unit: {instance} ({rtl_name(kind)}), {len(names)} modules, "
                  f"{cell_count(modules, kind)} cells")
            for name in names:
                # Write a module that several units share only once
                if name in written:
                    continue
                written.add(name)
                body = modules[name]
                if name == kind:
                    body = body.replace(f"module {kind} ", f"module {rtl_name(kind)} ", 1)
                    body = body.replace(f"module {kind}(", f"module {rtl_name(kind)}(", 1)
                output.write(body + "\n")


def write_reset(modules, kind, out_path, tb_path):
    # Write the module with its subtree, and a testbench that drives every
    # input and checks every one-bit output around the shared reset sequence
    names = subtree(modules, kind)
    print(f"gate_unit: {kind.lstrip(chr(92))}, {len(names)} modules, "
          f"{cell_count(modules, kind)} cells")
    with open(out_path, "w") as output:
        for name in names:
            output.write(modules[name] + "\n")

    port_list = ports(modules[kind])
    inputs = [(width, name) for direction, width, name in port_list
              if direction == "input" and name not in ("clk", "rst_n")]
    checked = [name for direction, width, name in port_list
               if direction == "output" and width == 1]
    lines = ["// Gate-level reset check of one unit", "", "`timescale 1ns / 1ps", "",
             "module tb_gate_unit;", "", "  logic clk;", "  logic rst_n;"]
    lines += [f"  logic [{width - 1}:0] {name};" for _, width, name in port_list
              if name not in ("clk", "rst_n")]
    lines += ["", f"  {kind} u_unit ("]
    lines.append(",\n".join(f"    .{name}({name})" for _, _, name in port_list))
    lines += ["  );", ""]
    lines.append(f"  localparam int CheckedOutputs = {max(len(checked), 1)};")
    lines.append("  logic [CheckedOutputs-1:0] checked;")
    # A last flag counts only with its valid, as on an AXI channel, and a
    # request field only with its strobe
    qualifiers = []
    for name in checked:
        valid = name[:-len("last")] + "valid" if name.endswith("last") else FIELDS.get(name, "")
        qualifiers.append(valid if valid in checked else "1'b1")
    lines.append("  logic [CheckedOutputs-1:0] qualified;")
    if checked:
        lines.append("  assign checked = {" + ", ".join(checked) + "};")
        lines.append("  assign qualified = {" + ", ".join(qualifiers) + "};")
        lines.append("  string names[CheckedOutputs] = '{"
                     + ", ".join(f'"{name}"' for name in checked) + "};")
    else:
        lines.append("  assign checked = 1'b0;")
        lines.append("  assign qualified = 1'b0;")
        lines.append("  string names[CheckedOutputs] = '{\"none\"};")
    lines += ["", "  task automatic drive_inputs(input bit random);"]
    for width, name in inputs:
        words = (width + 31) // 32
        value = "{" + ", ".join(["$urandom"] * words) + "}" if words > 1 else "$urandom"
        lines.append(f"    {name} = random ? {width}'({value}) : '0;")
    lines += ["  endtask", "", '`include "tb_gate_unit_body.svh"', "", "endmodule", ""]
    with open(tb_path, "w") as output:
        output.write("\n".join(lines))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("netlist")
    parser.add_argument("command", choices=["sizes", "sim", "reset"])
    parser.add_argument("--units", default="", help="instance paths below the top, separated by commas")
    parser.add_argument("--module", default="", help="an instance path below the top (u_fdmt.u_on)")
    parser.add_argument("--out", default="", help="netlist to write")
    parser.add_argument("--tb", default="", help="reset testbench to write")
    parser.add_argument("--rtl-list", default="", help="file list of the RTL top")
    parser.add_argument("--list", default="", help="file list to write for the harness")
    args = parser.parse_args()

    modules = read_modules(args.netlist)
    if TOP not in modules:
        sys.exit(f"gate_unit: no module {TOP} in {args.netlist}")
    units = unit_modules(modules)

    if args.command == "sizes":
        for instance, kind in sorted(units.items()):
            print(f"{instance} {rtl_name(kind)} {cell_count(modules, kind)}")
    elif args.command == "sim":
        found = {path: find_instance(modules, path) for path in args.units.split(",")}
        for path, kind in found.items():
            if kind is None:
                sys.exit(f"gate_unit: no instance {path} below the top")
        write_sim(modules, found, list(found), args.rtl_list, args.list, args.out)
    else:
        kind = find_instance(modules, args.module) or args.module
        if kind not in modules:
            sys.exit(f"gate_unit: no module {args.module} in {args.netlist}")
        write_reset(modules, kind, args.out, args.tb)


if __name__ == "__main__":
    main()
