# Mutants

`mutants.tsv` lists deliberate test bugs: one-line faults drawn once across the RTL units by
`dv/scripts/draw_mutants.py` (shuf with a fixed random source, half on lines that carry control
state, each fault from a fixed list of operators). `make mutants` applies each row to a copy of
the tree, never to the design itself, and runs the unit testbench named in the row; the mutant is
killed when that testbench fails or its watchdog fires. A build error is no kill. A row leaves the
table only if it does not build or its line is gone, and later draws only add rows.

`enabled_units.txt` names the units whose own testbenches pass; only their rows run.
`waivers.txt`, when present, names at most two surviving rows, each with its reason.
