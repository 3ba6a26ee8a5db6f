#!/usr/bin/env python3

import argparse
import collections
import re
import sys


def parse_points(path):
    points = collections.defaultdict(int)
    pattern = re.compile(r"^C '(.*)' (\d+)$")
    with open(path, encoding="latin-1") as data:
        for line in data:
            if line.startswith("#") or not line.strip():
                continue
            match = pattern.match(line.rstrip("\n"))
            if not match:
                sys.exit(f"unparsed line in {path}: {line[:80]!r}")
            fields = {}
            for item in match.group(1).split("\x01"):
                if "\x02" in item:
                    key, value = item.split("\x02", 1)
                    fields[key] = value
            kind = fields.get("t", "")
            page = fields.get("page", "")
            if kind in ("line", "branch"):
                key = (kind, fields["f"], int(fields["l"]), fields.get("n", ""),
                       fields.get("o", ""), fields.get("S", ""), page.split("/", 1)[-1])
            elif kind in ("covergroup", "user"):
                key = (kind, fields.get("f", ""), int(fields.get("l", 0)), page,
                       fields.get("h", ""), fields.get("bin", fields.get("o", "")), "")
            else:
                continue
            points[key] += int(match.group(2))
    return points


def span_lines(span, first):
    lines = set()
    for part in filter(None, span.split(",")):
        if "-" in part:
            low, high = part.split("-")
            lines.update(range(int(low), int(high) + 1))
        else:
            lines.add(int(part))
    return lines or {first}


def read_exclusions(path, failures):
    """Lines of the form: file | text of the excluded line | reason."""
    rules = []
    with open(path, encoding="utf-8") as table:
        for number, line in enumerate(table, 1):
            if not line.strip() or line.lstrip().startswith("#"):
                continue
            parts = [part.strip() for part in line.rstrip("\n").split("|")]
            if len(parts) != 3 or not parts[0] or not parts[1]:
                failures.append(f"{path}:{number}: not 'file | line text | reason'")
                continue
            if len(parts[2]) < 10:
                failures.append(f"{path}:{number}: exclusion without a reason")
                continue
            rules.append((number, parts[0], parts[1]))
    return rules


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("data")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--rtl", nargs="+", required=True)
    parser.add_argument("--cover-prefix", default="dv/tb/omp_tb_cover")
    parser.add_argument("--line-target", type=float, default=90.0)
    parser.add_argument("--branch-target", type=float, default=90.0)
    args = parser.parse_args()

    failures = []
    points = parse_points(args.data)
    rtl = set(args.rtl)

    # exclusions, matched on the text of a source line
    excluded_at = collections.defaultdict(set)
    rules = read_exclusions(args.exclusions, failures)
    for number, path, text in rules:
        if path not in rtl:
            failures.append(f"{args.exclusions}:{number}: {path} is not an RTL file")
            continue
        with open(path, encoding="utf-8") as source:
            hits = [i for i, line in enumerate(source, 1) if text in line]
        if not hits:
            failures.append(f"{args.exclusions}:{number}: no line of {path} holds '{text}'")
        excluded_at[path].update((hit, number) for hit in hits)

    # Every instance of a module adds to the same points, so a point is hit when any instance
    # hit it. A source line is hit when a line or branch point spanning it was hit.
    used_rules = set()
    modules = {}
    line_points = collections.defaultdict(lambda: collections.defaultdict(int))
    branch_points = collections.defaultdict(dict)
    for key, count in points.items():
        kind, path, first, column, comment, span, module = key
        if kind not in ("line", "branch") or path not in rtl:
            continue
        rule = next((n for line, n in excluded_at[path] if line == first), None)
        if rule is not None:
            used_rules.add(rule)
            continue
        modules[path] = module
        for line in span_lines(span, first):
            line_points[path][line] = max(line_points[path][line], count)
        if kind == "branch":
            branch_points[path][(first, column, comment)] = count
    for number, path, text in rules:
        if number not in used_rules and path in rtl:
            failures.append(f"{args.exclusions}:{number}: excludes no coverage point")

    # figures per module and for the whole RTL
    print(f"{'module':<22} {'lines':>15} {'branches':>15}")
    total = [0, 0, 0, 0]
    for path in sorted(modules, key=lambda p: modules[p]):
        lines = line_points[path]
        branches = branch_points[path]
        figures = [sum(1 for c in lines.values() if c), len(lines),
                   sum(1 for c in branches.values() if c), len(branches)]
        total = [a + b for a, b in zip(total, figures)]
        print(f"{modules[path]:<22} {percent(figures[0], figures[1])} "
              f"{percent(figures[2], figures[3])}")
    print(f"{'whole RTL':<22} {percent(total[0], total[1])} {percent(total[2], total[3])}")
    if total[1] == 0 or total[3] == 0:
        failures.append("no RTL line or branch point in the data")
    else:
        if 100.0 * total[0] / total[1] < args.line_target:
            failures.append(f"line coverage below {args.line_target:.0f} %")
        if 100.0 * total[2] / total[3] < args.branch_target:
            failures.append(f"branch coverage below {args.branch_target:.0f} %")
    for path in sorted(set(args.rtl) - set(modules)):
        print(f"no point left in {path}")

    # cover points of the test plan
    bins = [(key, count) for key, count in points.items()
            if key[0] in ("covergroup", "user") and key[1].startswith(args.cover_prefix)]
    empty = sorted(key for key, count in bins if count == 0)
    print(f"\ncover bins: {len(bins) - len(empty)} of {len(bins)} hit")
    for key in empty:
        print(f"  no hit: {key[4]} ({key[1]}:{key[2]})")
    if not bins:
        failures.append(f"no cover bin from {args.cover_prefix}* in the data")
    if empty:
        failures.append(f"{len(empty)} cover bins without a hit")

    for failure in failures:
        print(f"FAIL: {failure}")
    print("coverage: " + ("FAILED" if failures else "target met"))
    return 1 if failures else 0


def percent(hit, total):
    value = 100.0 * hit / total if total else 0.0
    return f"{hit:>5}/{total:<5} {value:5.1f}%"


if __name__ == "__main__":
    sys.exit(main())
