# Large top from unit netlists

import json
import re
import sys
from collections import defaultdict

units_json, out_dir = sys.argv[1], sys.argv[2]
design = json.load(open(units_json))["modules"]
top = design["bbp_top"]


def escaped(name):
    return name if re.fullmatch(r"[A-Za-z_][A-Za-z0-9_]*", name) else f"\\{name} "


def index_of(name):
    found = re.search(r"\[([0-9]+)\]", name)
    return int(found.group(1)) if found else 0


# Pick a reference module per definition
instances = sorted(top["cells"].items(), key=lambda item: (item[1]["type"], index_of(item[0])))
groups = defaultdict(list)
for name, cell in instances:
    groups[cell["type"].split("$")[0]].append(name)
reference = {definition: top["cells"][names[0]]["type"] for definition, names in groups.items()}


# Find the bits a module uses
def active_bits(module):
    if "active" in module:
        return module["active"]
    bits = module["active"] = set()
    for cell in module["cells"].values():
        for signal in cell["connections"].values():
            bits.update(bit for bit in signal if isinstance(bit, int))
    return bits


# Find the per-instance ports
# Such a port is split into equal elements, and each instance with logic touches only its own.
def element_widths(definition):
    names = groups[definition]
    if len(names) < 2:
        return {}
    modules = [(index_of(name), design[top["cells"][name]["type"]]) for name in names]
    modules = [(index, module) for index, module in modules if module["cells"]]
    widths = {}
    for port, info in design[reference[definition]]["ports"].items():
        width = len(info["bits"])
        for count in range(len(names), width + 1):
            if width % count:
                continue
            size = width // count
            fits = True
            for index, module in modules:
                bits = module["ports"][port]["bits"]
                touched = [i for i, bit in enumerate(bits) if bit in active_bits(module)]
                fits = fits and bool(touched) and all(i // size == index for i in touched)
            if fits:
                widths[port] = size
                break
    return widths


# Find constant output bits
def tied_outputs(netlist):
    text = open(netlist).read()
    ties = set(re.findall(r"TIE(?:LO|HI)x1_ASAP7_75t_R \S+ \(\s*\.[LH]\(([^)]+)\)", text))
    tied = set()
    for net, port in re.findall(r"BUFx2_ASAP7_75t_R \S+ \(\s*\.A\(([^)]+)\),\s*\.Y\(([^)]+)\)", text):
        if net in ties:
            tied.add(port.strip())
    return tied


# Name the top's nets
names = {}
for port, info in top["ports"].items():
    for i, bit in enumerate(info["bits"]):
        names.setdefault(bit, f"{port}[{i}]" if len(info["bits"]) > 1 else port)
for net, info in sorted(top["netnames"].items(), key=lambda item: item[0].count(".")):
    for i, bit in enumerate(info["bits"]):
        names.setdefault(bit, f"\\{net}[{i}] " if len(info["bits"]) > 1 else f"\\{net} ")
spare = 0


def spare_net():
    global spare
    spare += 1
    return f"unconnected_{spare}"


def net_of(bit):
    if bit in ("0", "1"):
        return f"1'b{bit}"
    if isinstance(bit, int):
        return names[bit]
    return spare_net()


# Connect the instances
drivers = defaultdict(list)
for port, info in top["ports"].items():
    if info["direction"] == "input":
        for bit in info["bits"]:
            drivers[bit].append(port)
shared_nets = defaultdict(int)
for name, cell in instances:
    for port, signal in cell["connections"].items():
        if cell["port_directions"][port] == "output":
            for bit in signal:
                shared_nets[bit] += 1
sources = defaultdict(set)
lines = []
for definition, members in groups.items():
    widths = element_widths(definition)
    ref_module = design[reference[definition]]
    ref_index = index_of(members[0])
    netlist = f"{out_dir}/{definition}/netlist.v"
    tied = tied_outputs(netlist) if any(
        shared_nets[bit] > 1 for name in members
        for port, signal in top["cells"][name]["connections"].items()
        if top["cells"][name]["port_directions"][port] == "output" for bit in signal) else set()
    print(f"bind: {definition}, {len(members)} instances, per-instance ports "
          f"{', '.join(sorted(widths)) or 'none'}")
    for name in members:
        cell = top["cells"][name]
        index = index_of(name)
        connections = []
        for port, info in ref_module["ports"].items():
            top_bits = cell["connections"][port]
            size = widths.get(port)
            nets = []
            for i in range(len(info["bits"])):
                if size is None:
                    bit = top_bits[i]
                elif i // size == ref_index:
                    bit = top_bits[index * size + i % size]
                else:
                    bit = None
                label = (escaped(port) + (f"[{i}]" if len(info["bits"]) > 1 else "")).strip()
                if bit is None or (info["direction"] == "output" and label in tied):
                    nets.append(spare_net())
                    continue
                nets.append(net_of(bit))
                if info["direction"] == "output" and isinstance(bit, int):
                    drivers[bit].append(f"{name}/{port}[{i}]")
                    sources[bit].add(definition)
            connections.append(f"    .{escaped(port)}({{{', '.join(reversed(nets))}}})")
        lines.append(f"  {definition} \\{name}  (\n" + ",\n".join(connections) + "\n  );")

# List unit pairs sharing a net
group_of = {name: definition for definition, members in groups.items() for name in members}
loads = defaultdict(set)
for name, cell in instances:
    for port, signal in cell["connections"].items():
        if cell["port_directions"][port] == "input":
            for bit in signal:
                loads[bit].add(group_of[name])
pairs = sorted({(a, b) for bit in sources for a in sources[bit] for b in loads[bit] if a != b})
with open(f"{out_dir}/boundaries.txt", "w") as file:
    for definition, members in groups.items():
        file.write(f"unit {definition} {' '.join(members)}\n")
    for a, b in pairs:
        file.write(f"pair {a} {b}\n")

# Check for multiple drivers
multiple = {bit: who for bit, who in drivers.items() if len(who) > 1}
for bit, who in list(multiple.items())[:10]:
    print(f"bind: net {names[bit]} has {len(who)} drivers: {' '.join(who[:4])}")
if multiple:
    sys.exit(f"bind: {len(multiple)} nets with more than one driver")

# Write the top
with open(f"{out_dir}/top.v", "w") as file:
    ports = top["ports"]
    file.write(f"module bbp_top ({', '.join(ports)});\n")
    for port, info in ports.items():
        width = len(info["bits"])
        file.write(f"  {info['direction']} {f'[{width - 1}:0] ' if width > 1 else ''}{port};\n")
    for bit, name in names.items():
        if name.startswith("\\"):
            file.write(f"  wire {name};\n")
    for number in range(1, spare + 1):
        file.write(f"  wire unconnected_{number};\n")
    file.write("\n".join(lines) + "\nendmodule\n")
print(f"bind: {len(instances)} instances, {spare} unconnected bits, top in {out_dir}/top.v")
