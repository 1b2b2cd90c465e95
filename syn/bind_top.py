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
            connections.append(f"    .{escaped(port)}({{{', '.join(reversed(nets))}}})")
        lines.append(f"  {definition} \\{name}  (\n" + ",\n".join(connections) + "\n  );")

# Trace the nets below the top
# A split unit's children share its nets, and its own logic counts as its unit. Its
# combinational cells are traced through, so that a boundary names the units whose registers it
# joins.
def is_unit(cell):
    return "$bbp_top." in cell["type"]


def is_split(module):
    return any(is_unit(cell) for cell in design[module]["cells"].values())


paths = defaultdict(list)
sources = defaultdict(set)
loads = defaultdict(set)
fanout = defaultdict(list)


def trace(module, path, net):
    owner = module.split("$")[0]
    for name, cell in design[module]["cells"].items():
        connections = cell["connections"]
        directions = cell["port_directions"]
        if is_unit(cell):
            definition = cell["type"].split("$")[0]
            child = f"{path}/{name}" if path else name
            paths[definition].append(child)
            if is_split(cell["type"]):
                outer = {}
                for port, info in design[cell["type"]]["ports"].items():
                    for inner, bit in zip(info["bits"], connections[port]):
                        outer[inner] = net(bit)
                trace(cell["type"], child,
                      lambda bit, outer=outer, child=child: outer.get(bit, (child, bit)))
                continue
            for port, signal in connections.items():
                ends = sources if directions[port] == "output" else loads
                for bit in signal:
                    if isinstance(bit, int):
                        ends[net(bit)].add(definition)
        elif re.search(r"dff|mem|latch", cell["type"]):
            for port, signal in connections.items():
                ends = sources if directions[port] == "output" else loads
                for bit in signal:
                    if isinstance(bit, int):
                        ends[net(bit)].add(owner)
        else:
            outputs = [net(bit) for port, signal in connections.items()
                       if directions[port] == "output" for bit in signal if isinstance(bit, int)]
            for port, signal in connections.items():
                if directions[port] == "input":
                    for bit in signal:
                        if isinstance(bit, int):
                            fanout[net(bit)].extend(outputs)


trace("bbp_top", "", lambda bit: ("", bit))


# List unit pairs sharing a net
def reached(start):
    seen, stack, found = {start}, [start], set()
    while stack:
        node = stack.pop()
        found |= loads[node]
        for nxt in fanout[node]:
            if nxt not in seen:
                seen.add(nxt)
                stack.append(nxt)
    return found


pairs = sorted({(a, b) for node in sources for b in reached(node) for a in sources[node] if a != b})
with open(f"{out_dir}/boundaries.txt", "w") as file:
    for definition, members in paths.items():
        file.write(f"unit {definition} {' '.join(members)}\n")
    for a, b in pairs:
        file.write(f"pair {a} {b}\n")
print(f"bind: {len(paths)} units, {len(pairs)} unit pairs sharing a net")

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
