#!/usr/bin/env python3
"""Coverage figures per RTL file"""
import argparse
import collections
import pathlib
import re
import sys

ARM_KINDS = {"if", "elsif", "else", "case"}


def read_points(path):
    """Yield (fields, count) for every point in a Verilator coverage data file."""
    pattern = re.compile(r"^C '(.*)' (\d+)$")
    for text in pathlib.Path(path).read_text(errors="replace").splitlines():
        match = pattern.match(text)
        if not match:
            continue
        fields = {}
        for item in match.group(1).split("\x01")[1:]:
            key, _, value = item.partition("\x02")
            fields[key] = value
        yield fields, int(match.group(2))


def expand(ranges):
    """Turn a Verilator line set such as 12-13,17 into line numbers."""
    lines = set()
    for part in filter(None, ranges.split(",")):
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def read_exclusions(path):
    """Return {file: [(first, last, reason)]} from the exclusion list."""
    table = collections.defaultdict(list)
    for number, text in enumerate(pathlib.Path(path).read_text().splitlines(), start=1):
        text = text.strip()
        if not text or text.startswith("#"):
            continue
        parts = text.split(None, 2)
        if len(parts) < 3:
            sys.exit(f"coverage: {path}:{number}: a file, a line range and a reason are needed")
        name, span, reason = parts
        if span == "all":
            first, last = 1, 10**9
        else:
            first, _, last = span.partition("-")
            first, last = int(first), int(last or first)
        table[name].append((first, last, reason))
    return table


def excluded(table, name, line):
    return any(first <= line <= last for first, last, _ in table.get(name, ()))


def percent(hit, total):
    return f"{100.0 * hit / total:6.1f}%" if total else "     -"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("data")
    parser.add_argument("exclusions")
    parser.add_argument("--built", required=True, help="RTL files compiled by at least one run")
    parser.add_argument("--expected", required=True, help="RTL files that must be measured")
    parser.add_argument("--gaps", required=True, help="where to write the uncovered lines")
    parser.add_argument("--target", type=float, default=90.0)
    parser.add_argument("--covers", action="store_true",
                        help="list every cover property and covergroup bin, and fail on any not hit")
    parser.add_argument("--known-misses",
                        help="cover points that no CI run reaches yet, each with its reason")
    args = parser.parse_args()

    exclusions = read_exclusions(args.exclusions)
    known = read_known_misses(args.known_misses) if args.known_misses else {}
    built = set(pathlib.Path(args.built).read_text().split())
    expected = [n for n in pathlib.Path(args.expected).read_text().split()]

    # Keep the best count per line
    lines = collections.defaultdict(dict)
    arms = collections.defaultdict(dict)
    covers = collections.defaultdict(dict)
    for fields, count in read_points(args.data):
        name = fields.get("f", "")
        kind = fields.get("t")
        line = int(fields.get("l", "0"))
        if kind in ("user", "covergroup") and name.startswith(("rtl/", "dv/")):
            label = cover_label(fields, line)
            covers[name][label] = max(covers[name].get(label, 0), count)
        if not name.startswith("rtl/"):
            continue
        if kind in ("line", "branch"):
            for number in expand(fields.get("S", "")) or {line}:
                if not excluded(exclusions, name, number):
                    lines[name][number] = max(lines[name].get(number, 0), count)
        if (kind == "line" and fields.get("o") in ARM_KINDS) or kind == "branch":
            if not excluded(exclusions, name, line):
                key = (line, int(fields.get("n", "0")), fields.get("o", ""))
                arms[name][key] = max(arms[name].get(key, 0), count)

    # Print one row per file
    width = max(len(n) for n in expected + sorted(built)) + 2
    print(f"{'file':<{width}}{'lines':>16}{'':>9}{'branches':>16}")
    totals = [0, 0, 0, 0]
    missing = []
    for name in sorted(set(expected) | {n for n in built if n.startswith("rtl/")}):
        if name not in built:
            missing.append(name)
            print(f"{name:<{width}}  not built by any run")
            continue
        fully_excluded = any(span[:2] == (1, 10**9) for span in exclusions.get(name, ()))
        if fully_excluded:
            print(f"{name:<{width}}  excluded")
            continue
        line_hit = sum(1 for c in lines[name].values() if c)
        arm_hit = sum(1 for c in arms[name].values() if c)
        counts = [line_hit, len(lines[name]), arm_hit, len(arms[name])]
        totals = [a + b for a, b in zip(totals, counts)]
        if counts[1] == 0 and counts[3] == 0:
            print(f"{name:<{width}}  no procedural code")
            continue
        print(f"{name:<{width}}{counts[0]:>7}/{counts[1]:<6}{percent(counts[0], counts[1])}"
              f"{counts[2]:>9}/{counts[3]:<6}{percent(counts[2], counts[3])}")
    print(f"{'total':<{width}}{totals[0]:>7}/{totals[1]:<6}{percent(totals[0], totals[1])}"
          f"{totals[2]:>9}/{totals[3]:<6}{percent(totals[2], totals[3])}")

    # Count the cover points
    print()
    cover_total = sum(len(v) for v in covers.values())
    cover_hit = sum(1 for v in covers.values() for c in v.values() if c)
    known_missed = 0
    print(f"cover points: {cover_hit} of {cover_total} hit")
    if args.covers:
        for name in sorted(covers):
            for label, count in sorted(covers[name].items(), key=lambda i: int(i[0].split()[0])):
                number, _, where = label.partition(" ")
                verdict = "hit " if count else "MISS"
                if not count and where in known:
                    verdict = "MISS (known issue)"
                    known_missed += 1
                elif count and where in known:
                    verdict = "hit  (listed as a known miss, so the list is out of date)"
                print(f"  {verdict} {name}:{number} {where} {count}")
        seen = {label.partition(" ")[2] for v in covers.values() for label in v}
        for where in sorted(set(known) - seen):
            print(f"  listed as a known miss but not in the data: {where}")

    # Write the uncovered lines
    with open(args.gaps, "w") as gaps:
        for name in sorted(set(lines) | set(arms)):
            cold = sorted(n for n, c in lines[name].items() if not c)
            cold_arms = [f"{l}:{o}" for (l, _, o), c in sorted(arms[name].items()) if not c]
            if cold or cold_arms:
                gaps.write(f"{name}\n  lines: {compress(cold)}\n  arms: {' '.join(cold_arms)}\n")

    # Compare with the target
    line_rate = 100.0 * totals[0] / totals[1] if totals[1] else 0.0
    arm_rate = 100.0 * totals[2] / totals[3] if totals[3] else 0.0
    below = line_rate < args.target or arm_rate < args.target
    covers_missed = args.covers and cover_hit + known_missed < cover_total
    verdict = "FAIL" if below or missing or covers_missed else "PASS"
    detail = f", {len(missing)} RTL files not built" if missing else ""
    if covers_missed:
        detail += f", {cover_total - cover_hit - known_missed} cover points missed"
    if args.covers and known_missed:
        detail += f", {known_missed} cover points missed as listed known issues"
    print(f"\ncoverage {verdict}: lines {line_rate:.1f}%, branches {arm_rate:.1f}%, "
          f"target {args.target:.0f}% for each{detail}")
    return 1 if verdict == "FAIL" else 0


def read_known_misses(path):
    """Return {cover point: reason} from the list of known misses."""
    known = {}
    for text in pathlib.Path(path).read_text().splitlines():
        text = text.strip()
        if text and not text.startswith("#"):
            name, _, reason = text.partition(" ")
            if not reason.strip():
                raise SystemExit(f"coverage: known miss {name} has no reason")
            known[name] = reason.strip()
    return known


def cover_label(fields, line):
    """Name a cover property by its label and a covergroup bin by group, point and bin."""
    where = fields.get("h", "")
    if fields.get("t") == "user":
        return f"{line} {where.rsplit('.', 1)[-1].split('__DOT__')[-1]}"
    group = fields.get("page", "").rsplit("/", 1)[-1].replace("__vlAnonCG_", "")
    point, _, _ = where.rpartition(".")
    point = point.rsplit(".", 1)[-1]
    return f"{line} {group}.{point}.{fields.get('bin', '')}"


def compress(numbers):
    """Write 3,4,5,9 as 3-5,9."""
    spans = []
    for number in numbers:
        if spans and number == spans[-1][1] + 1:
            spans[-1][1] = number
        else:
            spans.append([number, number])
    return ",".join(f"{a}-{b}" if a != b else f"{a}" for a, b in spans)


if __name__ == "__main__":
    sys.exit(main())
