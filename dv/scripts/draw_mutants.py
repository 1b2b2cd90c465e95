#!/usr/bin/env python3
"""Draw mutant lines across the RTL units and append them to the mutant table."""
import argparse
import pathlib
import re
import subprocess

SEED = "bbp-mutants-20261220"

# Fault operators in order
OPERATORS = [
    ("==", "!="),
    ("!=", "=="),
    ("<=", "<"),
    (">=", ">"),
    ("&&", "||"),
    ("||", "&&"),
    (" + ", " - "),
    (" - ", " + "),
    ("1'b1", "1'b0"),
    ("1'b0", "1'b1"),
    (" & ", " | "),
    (" | ", " & "),
    ("~", ""),
    ("!", ""),
]

CONTROL_WORDS = re.compile(
    r"\b(if|case|state|valid|ready|req|ack|gnt|start|stop|busy|done|last|full|empty|"
    r"enable|pending|count|next)\b")


def applicable(code, old):
    """Return the index where an operator may change the code, or -1."""
    start = code.find(old)
    while start >= 0:
        # Count <= only inside parentheses
        # Outside them it is a non-blocking assignment.
        if old != "<=" or code[:start].count("(") > code[:start].count(")"):
            return start
        start = code.find(old, start + 1)
    return -1


def candidate_lines(unit_dir):
    """Yield (path, line number, text) of lines that one operator can change."""
    for path in sorted(unit_dir.glob("*.sv")):
        if path.name.endswith("_sva.sv") or path.name.endswith("_rom.sv"):
            continue
        for number, text in enumerate(path.read_text().splitlines(), start=1):
            code = text.split("//")[0]
            if not code.strip() or "localparam" in code or "parameter" in code:
                continue
            if any(applicable(code, old) >= 0 for old, _ in OPERATORS):
                yield path, number, text


def shuffled(items):
    """Shuffle with shuf and a fixed random source."""
    source = subprocess.run(["bash", "-c", f"yes '{SEED}' | head -c 1048576"],
                            capture_output=True, check=True).stdout
    pathlib.Path("/tmp/bbp_mutant_seed").write_bytes(source)
    result = subprocess.run(["shuf", "--random-source=/tmp/bbp_mutant_seed"],
                            input="\n".join(items) + "\n", capture_output=True, text=True,
                            check=True)
    return [line for line in result.stdout.splitlines() if line]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--units", nargs="+", required=True,
                        help="unit folder or unit/file and the test that covers it, unit=test")
    parser.add_argument("--count", type=int, default=30)
    args = parser.parse_args()

    tests = dict(item.split("=", 1) for item in args.units)
    units = sorted({key.split("/")[0] for key in tests})
    table = pathlib.Path(args.table)
    taken = set()
    rows = []
    if table.exists():
        for row in table.read_text().splitlines()[1:]:
            fields = row.split("\t")
            taken.add((fields[2], fields[3]))
            rows.append(fields)

    # Draw control and data apart
    pool = {"control": [], "data": []}
    for unit in units:
        for path, number, text in candidate_lines(pathlib.Path("rtl") / unit):
            kind = "control" if CONTROL_WORDS.search(text) else "data"
            pool[kind].append(f"{unit}\t{path}\t{number}")

    wanted = {"control": args.count // 2, "data": args.count - args.count // 2}
    for row in rows:
        wanted[row[4]] -= 1

    # Pick each line's fault
    next_id = len(rows) + 1
    for kind in ("control", "data"):
        for entry in shuffled(pool[kind]):
            if wanted[kind] <= 0:
                break
            unit, path, number = entry.split("\t")
            if (path, number) in taken:
                continue
            text = pathlib.Path(path).read_text().splitlines()[int(number) - 1]
            for old, new in OPERATORS:
                where = applicable(text.split("//")[0], old)
                if where >= 0:
                    mutated = text[:where] + new + text[where + len(old):]
                    test = tests.get(f"{unit}/{pathlib.Path(path).name}", tests.get(unit))
                    rows.append([f"M{next_id:02d}", unit, path, number, kind, text.strip(),
                                 mutated.strip(), test])
                    taken.add((path, number))
                    next_id += 1
                    wanted[kind] -= 1
                    break

    header = "id\tunit\tfile\tline\tkind\told\tnew\ttest"
    table.write_text(header + "\n" + "\n".join("\t".join(row) for row in rows) + "\n")
    print(f"mutants: {len(rows)} rows in {table}")


if __name__ == "__main__":
    main()
