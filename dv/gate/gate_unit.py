#!/usr/bin/env python3
"""Unit netlists of the gate-level top, for the harness and the reset check."""

import argparse
import json
import re
import subprocess
import sys

MODULE = re.compile(r"^module (\\\S+|\w+)\s*\(", re.M)
INSTANCE = re.compile(r"^  (\\\S+|\w+)\s+(\\\S+|\w+)\s*\(", re.M)
PORT = re.compile(r"^  (input|output|inout)\s+(?:\[(\d+):(\d+)\]\s+)?(\\\S+|\w+)\s*;", re.M)
TOP = "mfrb_top"

# One-bit outputs that are fields of a request in the small configuration,
# with the strobe that qualifies them
FIELDS = {"ini_inb_beat": "ini_inb_re"}

# Name endings of outputs checked on every bit, and the struct fields that
# count only with a valid
STROBES = ("valid", "ready", "done", "err")
QUALIFIED_FIELDS = ("last", "err")
ALWAYS = "1'b1"

INTEGER_WIDTHS = {"byte": 8, "shortint": 16, "int": 32, "longint": 64, "integer": 32, "time": 64}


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


def read_rtl(rtl_list):
    # Elaborate the RTL top with slang and keep its syntax tree with every
    # type expanded. Unit ports have the same types in the macro view, so the
    # plain file list is read.
    command = ["slang", "-q", "-f", rtl_list, "--top", TOP, "--ast-json", "-",
               "--ast-json-detailed-types"]
    result = subprocess.run(command, stdout=subprocess.PIPE, check=True)
    design = json.loads(result.stdout)

    # Index every type by its address, for the references between them
    types = {}
    pending = [design]
    while pending:
        node = pending.pop()
        if isinstance(node, dict):
            kind = node.get("kind", "")
            if "addr" in node and (kind.endswith("Type") or kind == "TypeAlias"):
                types[str(node["addr"])] = node
            pending.extend(node.values())
        elif isinstance(node, list):
            pending.extend(node)
    return design, types


def rtl_ports(design, path):
    # Follow an instance path from the top to the ports of its body
    scope = [member for member in design["design"]["members"]
             if member.get("kind") == "Instance" and member.get("name") == TOP]
    for instance in path.split("."):
        if not scope:
            return None
        pending = list(scope[0]["body"]["members"])
        scope = []
        while pending:
            member = pending.pop()
            if member.get("kind") == "Instance" and member.get("name") == instance:
                scope = [member]
                break
            if member.get("kind", "").startswith("Generate"):
                pending.extend(member.get("members", []))
    if not scope:
        return None
    return {member["name"]: member for member in scope[0]["body"]["members"]
            if member.get("kind") == "Port"}


def resolve(types, kind):
    # Follow references and aliases to the type itself
    while True:
        if isinstance(kind, str):
            address = kind.split()[0]
            if address not in types:
                sys.exit(f"gate_unit: no type {kind} in the syntax tree")
            kind = types[address]
        elif kind.get("kind") == "TypeAlias":
            kind = kind["target"]
        elif kind.get("kind") == "DataType":
            kind = kind["type"]
        else:
            return kind


def range_bounds(text):
    left, right = (int(bound) for bound in text.strip("[]").split(":"))
    return left, right


def type_width(types, kind):
    kind = resolve(types, kind)
    name = kind.get("kind")
    if name == "ScalarType":
        return 1
    if name == "PredefinedIntegerType":
        return INTEGER_WIDTHS[kind["name"]]
    if name == "EnumType":
        return type_width(types, kind["baseType"])
    if name == "PackedArrayType":
        left, right = range_bounds(kind["range"])
        return (abs(left - right) + 1) * type_width(types, kind["elementType"])
    if name == "PackedStructType":
        return sum(type_width(types, field["type"]) for field in kind["members"]
                   if field.get("kind") == "Field")
    if name == "PackedUnionType":
        return max(type_width(types, field["type"]) for field in kind["members"]
                   if field.get("kind") == "Field")
    sys.exit(f"gate_unit: no width for a type of kind {name}")


def struct_fields(types, kind, label, offset=0):
    # List the name, bit, label and struct offset of every valid, last and err
    # field of a packed type, element by element
    kind = resolve(types, kind)
    found = []
    if kind.get("kind") == "PackedArrayType":
        left, right = range_bounds(kind["range"])
        width = type_width(types, kind["elementType"])
        step = 1 if left >= right else -1
        for position in range(abs(left - right) + 1):
            element = f"{label}[{right + step * position}]"
            found += struct_fields(types, kind["elementType"], element, offset + position * width)
    elif kind.get("kind") == "PackedStructType":
        for field in kind["members"]:
            if field.get("kind") != "Field":
                continue
            start = offset + field["bitOffset"]
            if field["name"] in ("valid",) + QUALIFIED_FIELDS:
                for bit in range(type_width(types, field["type"])):
                    found.append((field["name"], start + bit, f"{label}.{field['name']}", offset))
            else:
                found += struct_fields(types, field["type"], f"{label}.{field['name']}", start)
    return found


def checked_bits(port_list, rtl):
    # Pick the output bits that must be known, each with its qualifier
    design, types, path = rtl
    declared = rtl_ports(design, path)
    if declared is None:
        sys.exit(f"gate_unit: no instance {path} below {TOP} in the RTL")
    outputs = {name: width for direction, width, name in port_list if direction == "output"}

    def bit(name, index):
        return name if outputs[name] == 1 else f"{name}[{index}]"

    def strobe(name, index, count):
        # Find the valid bit of one element among the outputs
        if outputs[name] == count:
            return bit(name, index)
        return name if outputs[name] == 1 else ALWAYS

    checked = []
    for name, width in outputs.items():
        # Check every bit of a strobe output in every cycle
        if name.endswith(STROBES):
            checked += [(bit(name, index), bit(name, index), ALWAYS) for index in range(width)]
            continue

        # Check a one-bit output, a last flag or request field only with its strobe
        if width == 1:
            valid = name[:-len("last")] + "valid" if name.endswith("last") else FIELDS.get(name, "")
            checked.append((name, name, valid if valid in outputs else ALWAYS))
            continue

        # Check the valid fields of a struct output in every cycle, and its last
        # and err fields while the valid of the same element is 1
        if name not in declared:
            sys.exit(f"gate_unit: no port {name} of {path} in the RTL")
        if type_width(types, declared[name]["type"]) != width:
            sys.exit(f"gate_unit: port {name} of {path} has a different width in the RTL")
        fields = struct_fields(types, declared[name]["type"], name)
        own_valid = {element: position for field, position, _, element in fields if field == "valid"}
        elements = sorted({element for _, _, _, element in fields})
        stem_valid = name.rsplit("_", 1)[0] + "_valid"
        for field, position, label, element in fields:
            if field == "valid":
                qualifier = ALWAYS
            elif element in own_valid:
                qualifier = f"{name}[{own_valid[element]}]"
            elif stem_valid in outputs:
                qualifier = strobe(stem_valid, elements.index(element), len(elements))
                if qualifier == ALWAYS:
                    continue
            else:
                continue
            checked.append((f"{name}[{position}]", label, qualifier))
    return checked


def write_reset(modules, kind, rtl, out_path, tb_path):
    # Write the module with its subtree, and a testbench that drives every
    # input and checks the control bits of the outputs around the shared
    # reset sequence
    names = subtree(modules, kind)
    print(f"gate_unit: {kind.lstrip(chr(92))}, {len(names)} modules, "
          f"{cell_count(modules, kind)} cells")
    with open(out_path, "w") as output:
        for name in names:
            output.write(modules[name] + "\n")

    port_list = ports(modules[kind])
    inputs = [(width, name) for direction, width, name in port_list
              if direction == "input" and name not in ("clk", "rst_n")]
    checked = checked_bits(port_list, rtl)
    qualified = sum(qualifier != ALWAYS for _, _, qualifier in checked)
    print(f"gate_unit: {len(checked)} output bits checked, {qualified} of them only with a strobe")
    lines = ["// Gate-level reset check of one unit", "", "`timescale 1ns / 1ps", "",
             "module tb_gate_unit;", "", "  logic clk;", "  logic rst_n;"]
    lines += [f"  logic [{width - 1}:0] {name};" for _, width, name in port_list
              if name not in ("clk", "rst_n")]
    lines += ["", f"  {kind} u_unit ("]
    lines.append(",\n".join(f"    .{name}({name})" for _, _, name in port_list))
    lines += ["  );", ""]
    lines.append(f"  localparam int CheckedBits = {max(len(checked), 1)};")
    lines.append("  logic [CheckedBits-1:0] checked;")
    lines.append("  logic [CheckedBits-1:0] qualified;")
    if checked:
        separator = ",\n    "
        lines.append("  assign checked = {\n    "
                     + separator.join(signal for signal, _, _ in checked) + "\n  };")
        lines.append("  assign qualified = {\n    "
                     + separator.join(qualifier for _, _, qualifier in checked) + "\n  };")
        lines.append("  string names[CheckedBits] = '{\n    "
                     + separator.join(f'"{label}"' for _, label, _ in checked) + "\n  };")
    else:
        lines.append("  assign checked = 1'b0;")
        lines.append("  assign qualified = 1'b0;")
        lines.append("  string names[CheckedBits] = '{\"none\"};")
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
        kind = find_instance(modules, args.module)
        if kind is None:
            sys.exit(f"gate_unit: no instance {args.module} below the top")
        if not args.rtl_list:
            sys.exit("gate_unit: the reset check needs --rtl-list for the port types")
        design, types = read_rtl(args.rtl_list)
        write_reset(modules, kind, (design, types, args.module), args.out, args.tb)


if __name__ == "__main__":
    main()
