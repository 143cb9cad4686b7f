#!/usr/bin/env python3
"""Line and branch coverage of the RTL per unit, from a database merged by verilator_coverage."""

import argparse
import re
import sys
from collections import defaultdict

# Shared building blocks are reported together
COMMON = {"fifo", "ram", "rr", "pkg"}


def unit_of(path):
    match = re.match(r"rtl/mly_([a-z0-9]+)", path)
    if not match:
        return None
    name = match.group(1)
    return "common" if name in COMMON else name


def span(fields):
    """Source lines of a point: the S field (such as 58-59 or 69,76), else its own line."""
    lines = set()
    for part in fields.get("S", fields["l"]).split(","):
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def read_points(path):
    """Line and branch points of the merged database, with their counts."""
    points = []
    with open(path) as data:
        for text in data:
            if not text.startswith("C '"):
                continue
            key, count = text[3:].rsplit("' ", 1)
            fields = dict(re.findall(r"\x01([a-zA-Z]+)\x02([^\x01]*)", key))
            if fields.get("t") in ("line", "branch") and unit_of(fields.get("f", "")):
                points.append((fields, int(count)))
    return points


def read_exclusions(path):
    """File, exact source line (or 'function NAME' for a whole function) and reason, split by ' | '."""
    exclusions = []
    with open(path) as table:
        for number, text in enumerate(table, 1):
            text = text.rstrip("\n")
            if not text.strip() or text.lstrip().startswith("#"):
                continue
            fields = [field.strip() for field in text.split(" | ")]
            if len(fields) != 3 or not all(fields):
                sys.exit(f"{path}:{number}: expected 'file | source line | reason'")
            exclusions.append(tuple(fields))
    return exclusions


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--dat", required=True)
    parser.add_argument("--exclude", required=True)
    parser.add_argument("--min", type=float, default=90.0)
    parser.add_argument("--missed", help="file to list uncovered lines and branches in")
    args = parser.parse_args()

    sources = {}

    def source_line(path, number):
        if path not in sources:
            try:
                with open(path) as text:
                    sources[path] = [line.strip() for line in text]
            except OSError:
                sources[path] = []
        lines = sources[path]
        return lines[number - 1] if 0 < number <= len(lines) else ""

    exclusions = read_exclusions(args.exclude)
    used = set()

    def function_span(path, name):
        """Lines of a function, from its header to endfunction."""
        source_line(path, 1)
        lines = sources[path]
        for first, text in enumerate(lines, 1):
            if re.match(rf"function\b.*\b{re.escape(name)}\s*\(", text):
                for last in range(first, len(lines) + 1):
                    if lines[last - 1].startswith("endfunction"):
                        return range(first, last + 1)
        return range(0)

    def excluded(path, number):
        text = source_line(path, number)
        for index, (file, line, _) in enumerate(exclusions):
            if file != path:
                continue
            if line.startswith("function ") and number in function_span(path, line.split()[1]):
                used.add(index)
                return True
            if line == text:
                used.add(index)
                return True
        return False

    # Lines and branch arms are merged over instances and testbenches by place in the source
    lines = defaultdict(int)
    arms = defaultdict(int)
    for fields, count in read_points(args.dat):
        path = fields["f"]
        # A statement line is attributed to the innermost block or branch arm that holds it
        for number in span(fields):
            lines[(path, number)] += count
        if fields["t"] == "branch":
            arms[(path, int(fields["l"]), int(fields.get("n", "0")), fields.get("o", ""))] += count

    totals = defaultdict(lambda: [0, 0, 0, 0])
    skipped = [0, 0]
    missed = []
    for (path, number), count in sorted(lines.items()):
        if excluded(path, number):
            skipped[0] += 1
            continue
        row = totals[unit_of(path)]
        row[1] += 1
        if count:
            row[0] += 1
        else:
            missed.append(f"line {path}:{number}: {source_line(path, number)}")
    for (path, number, column, kind), count in sorted(arms.items()):
        if excluded(path, number):
            skipped[1] += 1
            continue
        row = totals[unit_of(path)]
        row[3] += 1
        if count:
            row[2] += 1
        else:
            missed.append(f"{kind} {path}:{number}: {source_line(path, number)}")

    for index, (file, line, _) in enumerate(exclusions):
        if index not in used:
            print(f"exclusion matches nothing: {file} | {line}")

    def percent(hit, total):
        return 100.0 * hit / total if total else 100.0

    print(f"{'unit':<8} {'lines':>15} {'%':>6} {'branches':>15} {'%':>6}")
    whole = [0, 0, 0, 0]
    for unit in sorted(totals):
        row = totals[unit]
        whole = [a + b for a, b in zip(whole, row)]
        print(
            f"{unit:<8} {row[0]:>7}/{row[1]:<7} {percent(row[0], row[1]):6.1f} "
            f"{row[2]:>7}/{row[3]:<7} {percent(row[2], row[3]):6.1f}"
        )
    line_percent = percent(whole[0], whole[1])
    branch_percent = percent(whole[2], whole[3])
    print(
        f"{'total':<8} {whole[0]:>7}/{whole[1]:<7} {line_percent:6.1f} "
        f"{whole[2]:>7}/{whole[3]:<7} {branch_percent:6.1f}"
    )
    print(f"excluded: {skipped[0]} lines, {skipped[1]} branches")

    if args.missed:
        with open(args.missed, "w") as out:
            out.write("\n".join(missed) + "\n")

    if whole[1] == 0 or whole[3] == 0:
        print("coverage: no RTL points found")
        return 1
    low = [
        unit
        for unit, row in sorted(totals.items())
        if percent(row[0], row[1]) < args.min or percent(row[2], row[3]) < args.min
    ]
    if low:
        print(f"coverage: below {args.min:g} % of lines or branches in {' '.join(low)}")
        return 1
    if line_percent < args.min or branch_percent < args.min:
        print(f"coverage: below {args.min:g} % of lines or branches")
        return 1
    print(f"coverage: at least {args.min:g} % of lines and branches in every unit")
    return 0


if __name__ == "__main__":
    sys.exit(main())
