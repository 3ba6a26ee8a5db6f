#!/usr/bin/env python3
"""Apply each mutant of dv/mutants/mutants.tsv to a copy of the tree and run its test.

A mutant is killed when its test fails or the testbench's cycle watchdog
fires. A build error or a wall-clock time-out is not a kill. Survivors not
waived in dv/mutants/waivers.tsv make the run fail.
"""
import argparse
import os
import re
import shutil
import subprocess
import sys

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
TABLE = os.path.join(ROOT, "dv", "mutants", "mutants.tsv")
WAIVERS = os.path.join(ROOT, "dv", "mutants", "waivers.tsv")
WORK = os.path.join(ROOT, "build", "mutants")


def read_tsv(path):
    if not os.path.exists(path):
        return []
    lines = [l for l in open(path).read().split("\n") if l.strip() and not l.startswith("#")]
    header = lines[0].split("\t")
    return [dict(zip(header, l.split("\t"))) for l in lines[1:]]


def make_copy(row):
    tree = os.path.join(WORK, row["id"])
    shutil.rmtree(tree, ignore_errors=True)
    os.makedirs(tree)
    for item in ("rtl", "dv", "Makefile"):
        source = os.path.join(ROOT, item)
        if os.path.isdir(source):
            shutil.copytree(source, os.path.join(tree, item),
                            ignore=shutil.ignore_patterns("__pycache__"))
        else:
            shutil.copy(source, tree)
    path = os.path.join(tree, row["file"])
    lines = open(path).read().split("\n")
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        return tree, "line-gone"
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"]
    open(path, "w").write("\n".join(lines))
    return tree, None


def run_test(tree, test, timeout):
    kind, _, rest = test.partition(":")
    if kind == "unit":
        # unit:<bench>:<build> runs the bench's test on that build with seed 1
        bench, _, unit_build = rest.partition(":")
        command = ["make", "-C", os.path.join(tree, "dv", "unit", bench), "test", f"ROOT={tree}",
                   f"BUILD_DIR={tree}/build/unit_{bench}", f"BUILDS={unit_build}", "SEEDS=1"]
        build = None
    else:
        build, test_name = rest.split(":")
        binary = f"build/tb/build{build}/Vomp_tb_top"
        build = ["make", "-C", tree, binary]
        command = [os.path.join(tree, binary), f"+TEST={test_name}", "+SEED=1"]
    log = open(os.path.join(tree, "mutant.log"), "w")
    if build:
        if subprocess.run(build, stdout=log, stderr=subprocess.STDOUT).returncode != 0:
            return "build-error"
    try:
        result = subprocess.run(command, stdout=log, stderr=subprocess.STDOUT, timeout=timeout,
                                cwd=tree)
    except subprocess.TimeoutExpired:
        return "timeout"
    log.close()
    if kind == "unit" and result.returncode != 0:
        # Verilator's own errors carry a column, the simulation's do not
        text = open(log.name).read()
        if re.search(r"^%Error: \S+:\d+:\d+:", text, re.M) or "Exiting due to" in text:
            return "build-error"
    return "killed" if result.returncode != 0 else "survived"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--units", nargs="*", help="only these units")
    parser.add_argument("--timeout", type=int, default=1800)
    args = parser.parse_args()
    rows = read_tsv(TABLE)
    if not rows:
        print("no mutant table")
        return 1
    if args.units:
        rows = [r for r in rows if r["unit"] in args.units]
    waived = {w["id"]: w["reason"] for w in read_tsv(WAIVERS)}
    os.makedirs(WORK, exist_ok=True)
    counts = {}
    failed = []
    for row in rows:
        tree, problem = make_copy(row)
        outcome = problem or run_test(tree, row["test"], args.timeout)
        counts[outcome] = counts.get(outcome, 0) + 1
        note = ""
        if outcome == "survived" and row["id"] in waived:
            note = f" (waived: {waived[row['id']]})"
        elif outcome != "killed":
            failed.append(row["id"])
        print(f"{row['id']} {row['unit']:10s} {row['file']}:{row['line']} {row['operator']:10s} "
              f"{outcome}{note}")
        if outcome == "killed":
            shutil.rmtree(tree, ignore_errors=True)
    killed = counts.get("killed", 0)
    print(f"mutants: {killed} killed, {len(rows) - killed} not killed "
          f"({', '.join(f'{k} {v}' for k, v in sorted(counts.items()))})")
    print(f"{killed} passed, {len(failed)} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
