#!/usr/bin/env python3
# Netlist cells as plain logic

import argparse
import gzip
import io
import re
import sys

TOKEN = re.compile(r"\s*([A-Za-z_][A-Za-z0-9_]*|[!*+^()&|]|[01])")


def open_text(path):
    if path.endswith(".gz"):
        return gzip.open(path, "rt")
    return open(path)


# Read cell functions
def read_liberty(paths):
    cells = {}
    for path in paths:
        cell = None
        pin = None
        group = None
        depth = 0
        with open_text(path) as text:
            for line in text:
                stripped = line.strip()
                match = re.match(r"cell\s*\(\s*\"?([A-Za-z0-9_]+)\"?\s*\)", stripped)
                if match and depth == 1:
                    cell = {"outputs": {}, "inputs": [], "ff": None}
                    cells[match.group(1)] = cell
                match_pin = re.match(r"pin\s*\(\s*\"?([A-Za-z0-9_]+)\"?\s*\)", stripped)
                if match_pin and cell is not None and depth == 2:
                    pin = match_pin.group(1)
                    group = "pin"
                match_ff = re.match(r"ff\s*\(\s*\"?(\w+)\"?\s*,\s*\"?(\w+)\"?\s*\)", stripped)
                if match_ff and cell is not None and depth == 2:
                    cell["ff"] = {"state": match_ff.group(1), "inverse": match_ff.group(2)}
                    group = "ff"
                attribute = re.match(r"(\w+)\s*:\s*\"?([^\";]*)\"?\s*;", stripped)
                if attribute and cell is not None and depth == 3:
                    key, value = attribute.group(1), attribute.group(2).strip()
                    if group == "pin" and key == "direction":
                        if value == "input":
                            cell["inputs"].append(pin)
                    elif group == "pin" and key == "function":
                        cell["outputs"][pin] = value
                    elif group == "ff" and key in ("clocked_on", "next_state", "clear", "preset",
                                                   "clear_preset_var1"):
                        cell["ff"][key] = value
                depth += line.count("{") - line.count("}")
                if depth <= 2:
                    group = None
                if depth <= 1:
                    cell = None
    return cells


# Translate a Liberty expression
def translate(expression, names):
    out = []
    position = 0
    while position < len(expression):
        match = TOKEN.match(expression, position)
        if not match:
            if expression[position:].strip() == "":
                break
            raise ValueError(f"cannot read function {expression!r}")
        token = match.group(1)
        position = match.end()
        if token in ("0", "1"):
            out.append("1'b" + token)
        elif token == "!":
            out.append("~")
        elif token in ("*", "&"):
            out.append("&")
        elif token in ("+", "|"):
            out.append("|")
        elif token in ("^", "(", ")"):
            out.append(token)
        elif token in names:
            out.append("(" + names[token] + ")")
        else:
            raise ValueError(f"function {expression!r} names {token} with no connection")
    return " ".join(out)


# Edge of a set or clear
def edge(expression, names):
    match = re.fullmatch(r"\s*(!?)\s*([A-Za-z_]\w*)\s*", expression)
    if not match or match.group(2) not in names:
        raise ValueError(f"cannot take an edge of {expression!r}")
    return ("negedge " if match.group(1) else "posedge ") + names[match.group(2)]


# Find clears that never act
def can_act(expression, pins, constants):
    match = re.fullmatch(r"\s*(!?)\s*([A-Za-z_]\w*)\s*", expression)
    net = pins.get(match.group(2), "").strip() if match else ""
    if net not in constants:
        return True
    active = constants[net] == (0 if match.group(1) else 1)
    if active:
        raise ValueError(f"{expression} is held active by a tie cell")
    return False


def emit_cell(cell_type, cell, instance, pins, out, counter, constants=None, both_live=False):
    names = dict(pins)
    lines = []
    ff = cell["ff"]
    if ff:
        state = f"gate_state_{counter}"
        names[ff["state"]] = state
        names[ff["inverse"]] = "~" + state
        clock = edge(ff["clocked_on"], pins)
        events = [clock]
        branches = []
        live = [key for key in ("clear", "preset")
                if key in ff and can_act(ff[key], pins, constants or {})]

        # Take flops with one live set or clear
        # An always block cannot follow a preset that stays on after a clear ends.
        if len(live) == 2 and not both_live:
            raise ValueError(f"{instance}: clear and preset are both driven, which is not modelled")
        if len(live) == 2 and ff.get("clear_preset_var1", "L") != "L":
            raise ValueError(f"{cell_type}: clear and preset together give {ff['clear_preset_var1']}")
        for key in live:
            events.append(edge(ff[key], pins))
            branches.append((translate(ff[key], pins), "1'b0" if key == "clear" else "1'b1"))
        lines.append(f"  reg {state};")
        lines.append(f"  always @({' or '.join(events)})")
        keyword = "if"
        for condition, value in branches:
            lines.append(f"    {keyword} ({condition}) {state} <= {value};")
            keyword = "else if"
        next_state = translate(ff["next_state"], pins)
        if branches:
            lines.append(f"    else {state} <= {next_state};")
        else:
            lines.append(f"    {state} <= {next_state};")
    for pin, function in cell["outputs"].items():
        if pin in pins:
            lines.append(f"  assign {pins[pin]} = {translate(function, names)};")
    for pin in pins:
        if pin not in cell["outputs"] and pin not in cell["inputs"]:
            raise ValueError(f"{instance}: pin {pin} is not a pin of {cell_type}")
    out.write("\n".join(lines) + "\n")


# Write the cell check testbench
# Every input pattern drives each used cell type twice, once as the kit's model and once as written
# here, and the outputs are compared.
def write_check(cells, used, path):
    out = open(path, "w")
    out.write("// Generated by dv/gate/cells_to_logic.py\n`timescale 1ns / 1ps\n")
    out.write("module cells_check;\n  integer errors = 0;\n  integer checked = 0;\n")
    for index, cell_type in enumerate(sorted(used)):
        cell = cells[cell_type]
        inputs = cell["inputs"]
        outputs = list(cell["outputs"])
        width = max(len(inputs), 1)
        out.write(f"  reg [{width - 1}:0] in_{index};\n")
        kit = {pin: f"in_{index}[{k}]" for k, pin in enumerate(inputs)}
        for pin in outputs:
            out.write(f"  wire kit_{index}_{pin}, own_{index}_{pin};\n")
            kit[pin] = f"kit_{index}_{pin}"
        ports = ", ".join(f".{pin}({net})" for pin, net in kit.items())
        out.write(f"  {cell_type} kit_{index} ({ports});\n")
        own = {pin: f"in_{index}[{k}]" for k, pin in enumerate(inputs)}
        for pin in outputs:
            own[pin] = f"own_{index}_{pin}"
        buffer = io.StringIO()
        emit_cell(cell_type, cell, f"own_{index}", own, buffer, index, both_live=True)
        out.write(buffer.getvalue())
    out.write("  initial begin\n")
    for index, cell_type in enumerate(sorted(used)):
        cell = cells[cell_type]
        inputs = cell["inputs"]
        if cell["ff"]:
            # Keep clear and preset apart
            # The netlist's flops cannot see both asserted together.
            hold = ""
            async_pins = [re.sub(r"\W", "", cell["ff"][key]) for key in ("clear", "preset")
                          if key in cell["ff"]]
            if len(async_pins) == 2:
                first, second = (inputs.index(pin) for pin in async_pins)
                polarity = "0" if cell["ff"]["clear"].strip().startswith("!") else "1"
                hold = (f" if (in_{index}[{first}] == 1'b{polarity} && in_{index}[{second}] == "
                        f"1'b{polarity}) in_{index}[{first}] = ~in_{index}[{first}];")
            # Change one input at a time
            # A clock edge in the same instant as a release is a recovery violation that the two
            # models resolve differently.
            out.write("    for (integer step = 0; step < 1024; step++) begin\n")
            out.write(f"      in_{index} = in_{index} ^ (1 << ($unsigned($random) % {len(inputs)}));"
                      f"{hold} #1;\n")
        else:
            out.write(f"    for (integer value = 0; value < {1 << len(inputs)}; value++) begin\n")
            out.write(f"      in_{index} = value; #1;\n")
        for pin in cell["outputs"]:
            out.write(f"      checked++;\n      if (kit_{index}_{pin} !== own_{index}_{pin}) begin\n")
            out.write(f"        errors++;\n        $display(\"cells: FAIL {cell_type} {pin} at %b\", "
                      f"in_{index});\n      end\n")
        out.write("    end\n")
    out.write("    if (errors == 0 && checked > 0) $display(\"cells: PASS %0d output values "
              "equal to the kit models\", checked);\n")
    out.write("    else $display(\"cells: FAIL %0d of %0d\", errors, checked);\n")
    out.write("    $finish;\n  end\nendmodule\n")
    out.close()


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("netlist")
    parser.add_argument("output")
    parser.add_argument("liberty", nargs="+")
    parser.add_argument("--module", help="rename the top module")
    parser.add_argument("--check", help="write a testbench of the used cells against the kit models")
    args = parser.parse_args()

    cells = read_liberty(args.liberty)
    print(f"cells: {len(cells)} cells read from {len(args.liberty)} Liberty files")
    start = re.compile(r"^\s*([A-Za-z_][A-Za-z0-9_]*)\s+(\\\S+ |[A-Za-z_][A-Za-z0-9_$]*)\s*\($")
    connection = re.compile(r"^\s*\.([A-Za-z0-9_]+)\((.*)\),?$")
    counts = {}
    counter = 0
    passed = 0

    # Find tied nets
    constants = {}
    with open(args.netlist) as text:
        tie = None
        for line in text:
            match = start.match(line.rstrip("\n"))
            if match:
                cell = cells.get(match.group(1))
                tie = cell if cell and not cell["inputs"] and not cell["ff"] else None
                continue
            pin = connection.match(line.rstrip("\n")) if tie else None
            if pin and tie["outputs"].get(pin.group(1)) in ("0", "1"):
                constants[pin.group(2).strip()] = int(tie["outputs"][pin.group(1)])
    print(f"cells: {len(constants)} nets held by tie cells")

    with open(args.netlist) as text, open(args.output, "w") as out:
        out.write("// Generated by dv/gate/cells_to_logic.py from the synthesized netlist\n")
        lines = iter(text)
        for line in lines:
            if line.lstrip().startswith("(*"):
                continue
            if args.module and line.startswith("module "):
                line = re.sub(r"^module\s+\w+", "module " + args.module, line)
            match = start.match(line.rstrip("\n"))
            if not match or match.group(1) not in cells or match.group(1) == "module":
                if match:
                    passed += 1
                out.write(line)
                continue

            # Gather the pins
            cell_type, instance = match.group(1), match.group(2)
            pins = {}
            for body in lines:
                body = body.rstrip("\n")
                if body.strip() == ");":
                    break
                pin = connection.match(body)
                if not pin:
                    raise ValueError(f"{instance}: cannot read {body!r}")
                if pin.group(2).strip():
                    pins[pin.group(1)] = pin.group(2)
            emit_cell(cell_type, cells[cell_type], instance, pins, out, counter, constants)
            counter += 1
            counts[cell_type] = counts.get(cell_type, 0) + 1
    if args.check:
        write_check(cells, counts, args.check)
    flops = sum(n for cell_type, n in counts.items() if cells[cell_type]["ff"])
    print(f"cells: {counter} cells written as logic ({flops} flip-flops, {len(counts)} types),"
          f" {passed} other instances kept")
    return 0


if __name__ == "__main__":
    sys.exit(main())
