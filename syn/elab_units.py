# Large build unit boundaries

import os
import re

from pyosys import libyosys as ys

out = os.environ["SYNTH_OUT"]
macro_libs = os.environ["SYNTH_MACRO_LIBS"].split()
design = ys.Design()


def run(command):
    ys.run_pass(command, design)


# Read with hierarchy kept
run("read_liberty -lib " + " ".join(macro_libs))
blackboxes = " ".join("--blackboxed-module " + os.path.basename(lib)[:-4] for lib in macro_libs)
run("read_slang -D SYNTHESIS --ignore-assertions --keep-hierarchy --top bbp_top -f "
    + os.environ["SYNTH_FILE_LIST"] + " " + blackboxes)
run("hierarchy -check -top bbp_top")
run("proc")

# Remove x drivers of unassigned members
# A module that takes a whole interface drives every output member it never assigns with a buffer
# of x. Flattening keeps the x and drops the real driver in the sibling module, so these buffers
# are removed.
removed = 0
for module in list(design.modules_.values()):
    for cell in list(module.cells_.values()):
        if cell.type.str() == "$buf" and cell.getPort(ys.IdString("\\A")).is_fully_undef():
            module.remove(cell)
            removed += 1
print(f"elab: {removed} x drivers removed")

# Write the design without macros
run("delete =A:blackbox")
run(f"write_rtlil {out}/design.il")
run("read_liberty -lib " + " ".join(macro_libs))

# Find the units
# Each child of the top is a unit. The acquisition engine and its FFT are split further, so each of
# their children is a unit too, and the logic of their own stays in the parent's unit.
split = ("u_acq", "u_acq.u_fft")
child = r"(?:g_\w+\[[0-9]+\]\.)?u_\w+"
parent = "|".join(re.escape(scope) for scope in split)
unit_name = re.compile(rf"\S+\$bbp_top\.(?:(?:{parent})\.)?{child}$")
units = [name.str()[1:] for name in design.modules_.keys() if unit_name.match(name.str()[1:])]
parents = [unit for unit in units if unit.split("$bbp_top.", 1)[1] in split]
print(f"elab: {len(units)} units, {len(parents)} of them split into units")

# Flatten inside every unit
for unit in units:
    design.module(ys.IdString("\\" + unit)).set_bool_attribute(ys.IdString("\\keep_hierarchy"))
run("flatten")
run("opt_clean")
run("hierarchy -top bbp_top")

# Keep the first and last slices
# Their used bits show which ports carry one element per slice. A split unit keeps its own logic
# and its children, which show the boundaries inside it.
slices = sorted((u for u in units if u.startswith("bbp_slice$")),
                key=lambda name: int(re.search(r"\[([0-9]+)\]", name).group(1)))
for unit in units:
    if unit not in (slices[0], slices[-1]) and unit not in parents:
        module = design.module(ys.IdString("\\" + unit))
        for cell in list(module.cells_.values()):
            module.remove(cell)
run(f"write_json {out}/units.json")
