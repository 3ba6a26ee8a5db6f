#!/usr/bin/env python3
"""Apply the mutants of dv/mutants/mutants.tsv to copies of the tree and run their tests."""
import argparse
import concurrent.futures
import os
import re
import shutil
import signal
import subprocess
import sys
import threading
import time

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
TABLE = os.path.join(ROOT, "dv", "mutants", "mutants.tsv")
WAIVERS = os.path.join(ROOT, "dv", "mutants", "waivers.tsv")
MAX_WAIVED = 2
WORK = os.path.join(ROOT, "build", "mutants")
PROOFS = os.path.join(ROOT, "dv", "mutants", "eqy")
PROOF_REASONS = os.path.join(ROOT, "dv", "mutants", "proofs.tsv")
PROOF_WORK = os.path.join(ROOT, "build", "eqy")
SELECTOR = "omp_pkg::omp_mutant_active"
TOP_CYCLE_LIMIT = 250000
SELECTOR_DECL = """
  // MUTANT SELECTOR
  // This copy only: deliberate test bugs are switched on by +MUTANT=<number>.
  function automatic int unsigned omp_mutant_pick();
    int unsigned id;
    if (!$value$plusargs("MUTANT=%d", id)) id = 0;
    return id;
  endfunction

  int unsigned omp_mutant_active = omp_mutant_pick();

endpackage
"""


def read_tsv(path):
    if not os.path.exists(path):
        return []
    lines = [l for l in open(path).read().split("\n") if l.strip() and not l.startswith("#")]
    header = lines[0].split("\t")
    return [dict(zip(header, l.split("\t"))) for l in lines[1:]]


def number(row):
    return int(row["id"].lstrip("M"))


def guarded(row):
    """The mutated line behind the selector, or None where the line kind is not handled."""
    old, new = row["old"], row["new"]
    sel = f"({SELECTOR} == {number(row)})"
    match_old = re.fullmatch(r"assign (.+?) = (.+);", old)
    match_new = re.fullmatch(r"assign (.+?) = (.+);", new)
    if match_old and match_new and match_old.group(1) == match_new.group(1):
        return f"assign {match_old.group(1)} = {sel} ? ({match_new.group(2)}) : ({match_old.group(2)});"
    match_old = re.fullmatch(r"(end else )?if \((.+)\) begin", old)
    match_new = re.fullmatch(r"(end else )?if \((.+)\) begin", new)
    if match_old and match_new and match_old.group(1) == match_new.group(1):
        lead = match_old.group(1) or ""
        return f"{lead}if ({sel} ? ({match_new.group(2)}) : ({match_old.group(2)})) begin"
    match_old = re.fullmatch(r"(\w+): (.+),", old)
    match_new = re.fullmatch(r"(\w+): (.+),", new)
    if match_old and match_new and match_old.group(1) == match_new.group(1):
        return f"{match_old.group(1)}: {sel} ? ({match_new.group(2)}) : ({match_old.group(2)}),"
    statement = r"[A-Za-z_][\w.\[\]]*\s*(<=|=)\s*.+;"
    if re.fullmatch(statement, old) and re.fullmatch(statement, new):
        return f"begin if {sel} {new} else {old} end"
    match_old = re.fullmatch(r"(\w+):\s+(.+;)", old)
    match_new = re.fullmatch(r"(\w+):\s+(.+;)", new)
    if match_old and match_new and match_old.group(1) == match_new.group(1) \
            and re.fullmatch(statement, match_old.group(2)) \
            and re.fullmatch(statement, match_new.group(2)):
        return (f"{match_old.group(1)}: begin if {sel} {match_new.group(2)} "
                f"else {match_old.group(2)} end")
    return None


def copy_tree(name):
    tree = os.path.join(WORK, name)
    shutil.rmtree(tree, ignore_errors=True)
    os.makedirs(tree)
    for item in ("rtl", "dv", "Makefile"):
        source = os.path.join(ROOT, item)
        if os.path.isdir(source):
            shutil.copytree(source, os.path.join(tree, item),
                            ignore=shutil.ignore_patterns("__pycache__"))
        else:
            shutil.copy(source, tree)
    return tree


def edit_line(tree, row, text):
    path = os.path.join(tree, row["file"])
    lines = open(path).read().split("\n")
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        return False
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + text
    open(path, "w").write("\n".join(lines))
    return True


def add_selector(tree):
    path = os.path.join(tree, "rtl", "omp_pkg.sv")
    text = open(path).read()
    cut = text.rindex("endpackage")
    open(path, "w").write(text[:cut] + SELECTOR_DECL.lstrip("\n") + text[cut + len("endpackage"):])


def bench_of(test):
    kind, _, rest = test.partition(":")
    if kind == "unit":
        bench, _, build = rest.partition(":")
        return ("unit", bench, build)
    build, _ = rest.split(":")
    return ("top", None, build)


SECONDS = {}  # build or proof -> wall time


def build_bench(tree, bench, log):
    start = time.monotonic()
    try:
        return build_once(tree, bench, log)
    finally:
        SECONDS["build " + os.path.basename(tree)] = time.monotonic() - start


def build_once(tree, bench, log):
    kind, name, build = bench
    if kind == "unit":
        command = ["make", "-C", os.path.join(tree, "dv", "unit", name), "build", f"ROOT={tree}",
                   f"BUILD_DIR={tree}/build/unit_{name}", f"BUILDS={build}", "JOBS=2"]
    else:
        command = ["make", "-C", tree, f"build/tb/build{build}/Vomp_tb_top", "JOBS=2",
                   "TB_OPT_SHORT=-O0"]
    with open(log, "w") as out:
        return subprocess.run(command, stdout=out, stderr=subprocess.STDOUT).returncode == 0


UNIT_LOCKS = {}


def run_bench(tree, test, mutant, log, timeout):
    kind, _, rest = test.partition(":")
    if kind == "unit":
        # A unit bench writes its logs into its build folder, so runs in one copy take turns.
        with UNIT_LOCKS.setdefault(tree, threading.Lock()):
            return run_once(tree, test, kind, rest, mutant, log, timeout)
    return run_once(tree, test, kind, rest, mutant, log, timeout)


def run_once(tree, test, kind, rest, mutant, log, timeout):
    plusarg = f"+MUTANT={mutant}"
    if kind == "unit":
        bench, _, build = rest.partition(":")
        command = ["make", "-C", os.path.join(tree, "dv", "unit", bench), "test", f"ROOT={tree}",
                   f"BUILD_DIR={tree}/build/unit_{bench}", f"BUILDS={build}", "SEEDS=1",
                   f"PLUSARGS={plusarg}"]
    else:
        build, test_name = rest.split(":")
        # The longest unmutated top-level run of the table, scrub_extent on build 1, ends near
        # 110,000 cycles and random near 80,000, so a mutant that hangs meets the testbench's
        # cycle watchdog long before the wall-clock limit. The unmutated runs get the same
        # limit, so a test that outgrows it fails the run instead of passing for a kill.
        command = [os.path.join(tree, f"build/tb/build{build}/Vomp_tb_top"), f"+TEST={test_name}",
                   "+SEED=1", "+verilator+seed+1", "+verilator+rand+reset+2",
                   f"+TIMEOUT={TOP_CYCLE_LIMIT}", plusarg]
        # A mutant run ends at its first failed check; only a survivor needs the whole test.
        if mutant != 0:
            command.append("+STOP_ON_FAIL")
    with open(log, "w") as out:
        try:
            result = subprocess.run(command, stdout=out, stderr=subprocess.STDOUT,
                                    timeout=timeout, cwd=tree)
        except subprocess.TimeoutExpired:
            # only the testbench's own cycle watchdog counts as a kill
            return "timeout"
    text = open(log).read()
    if kind == "unit" and result.returncode != 0:
        # Verilator's own errors carry a column, the simulation's do not
        if re.search(r"^%Error: \S+:\d+:\d+:", text, re.M) or "Exiting due to" in text:
            return "build-error"
    if kind == "top" and result.returncode == 0 and not re.search(r"^\d+ passed, 0 failed$", text, re.M):
        return "no-summary"
    return "killed" if result.returncode != 0 else "survived"


def proof_file(row):
    path = os.path.join(PROOFS, row["id"] + ".eqy")
    return path if os.path.exists(path) else None


def prove(row, jobs, timeout):
    """Run the row's eqy proof against a mutated copy of its file. Gives the outcome."""
    start = time.monotonic()
    try:
        return prove_once(row, jobs, timeout)
    finally:
        SECONDS["eqy " + row["id"]] = time.monotonic() - start


def prove_once(row, jobs, timeout):
    # The .eqy file reads the mutated copy from build/eqy/src/<id>/, relative to the tree root.
    source = os.path.join(PROOF_WORK, "src", row["id"])
    shutil.rmtree(source, ignore_errors=True)
    os.makedirs(source)
    flat = dict(row, file=os.path.basename(row["file"]))
    shutil.copy(os.path.join(ROOT, row["file"]), source)
    if not edit_line(source, flat, row["new"]):
        return "line-gone"
    if shutil.which("eqy") is None:
        return "not-proved"

    run_dir = os.path.join(PROOF_WORK, "run", row["id"])
    log = os.path.join(PROOF_WORK, row["id"] + ".log")
    command = ["eqy", "-f", "-j", str(jobs), "-d", run_dir, proof_file(row)]
    env = dict(os.environ, TMPDIR="/tmp")
    with open(log, "w") as out:
        # eqy runs its partitions in child processes, so a time-out ends the whole group.
        process = subprocess.Popen(command, stdout=out, stderr=subprocess.STDOUT, cwd=ROOT,
                                   env=env, start_new_session=True)
        try:
            returncode = process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGTERM)
            process.wait()
            return "not-proved"
    passed = "Successfully proved designs equivalent" in open(log).read()
    return "proved-equivalent" if returncode == 0 and passed else "not-proved"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--units", nargs="*", help="only these units")
    parser.add_argument("--rows", nargs="*", help="only these rows, as M33")
    parser.add_argument("--timeout", type=int, default=1800)
    parser.add_argument("--jobs", type=int, default=len(os.sched_getaffinity(0)),
                        help="cores to use; builds take two each")
    parser.add_argument("--eqy-only", action="store_true",
                        help="run the equivalence proofs only, as if every proved row survived")
    parser.add_argument("--eqy-timeout", type=int, default=3600)
    args = parser.parse_args()
    rows = read_tsv(TABLE)
    if not rows:
        print("no mutant table")
        return 1
    if args.units:
        rows = [r for r in rows if r["unit"] in args.units]
    if args.rows:
        rows = [r for r in rows if r["id"] in args.rows]
    waived = {w["id"]: w["reason"] for w in read_tsv(WAIVERS)}
    if len(waived) > MAX_WAIVED:
        print(f"{len(waived)} mutants waived in {os.path.relpath(WAIVERS, ROOT)}, "
              f"at most {MAX_WAIVED} allowed")
        return 1
    unreasoned = sorted(name for name, reason in waived.items() if not reason.strip())
    if unreasoned:
        print("waiver without a reason: " + ", ".join(unreasoned))
        return 1
    reasons = {p["id"]: p["reason"] for p in read_tsv(PROOF_REASONS)}
    if args.eqy_only:
        rows = [r for r in rows if proof_file(r)]
        return report(rows, {r["id"]: "survived" for r in rows}, {}, {}, waived, reasons, args)
    os.makedirs(WORK, exist_ok=True)

    # COPIES
    # Rows that guarded() can rewrite share one copy per testbench behind the run-time
    # selector, and the rest, such as continuation lines, get a copy and a build of their own.
    outcome = {}
    shared = {}  # bench -> tree holding every guarded row of that bench
    single = {}  # row id -> tree of its own
    for row in rows:
        bench = bench_of(row["test"])
        text = guarded(row)
        if text is not None:
            if bench not in shared:
                shared[bench] = copy_tree("all_" + "_".join(b for b in bench if b))
                add_selector(shared[bench])
            if not edit_line(shared[bench], row, text):
                outcome[row["id"]] = "line-gone"
        else:
            tree = copy_tree(row["id"])
            add_selector(tree)
            single[row["id"]] = tree
            if not edit_line(tree, row, row["new"]):
                outcome[row["id"]] = "line-gone"

    # BUILDS AND RUNS
    # A copy's runs start as soon as its build is done. Each shared copy also runs its
    # tests with no mutant selected, and must pass.
    jobs = [(key, tree, key if isinstance(key, tuple) else bench_of(
        next(r for r in rows if r["id"] == key)["test"])) for key, tree in
        list(shared.items()) + list(single.items())]
    runs_of = {}
    for bench, tree in shared.items():
        for test in sorted({r["test"] for r in rows if bench_of(r["test"]) == bench}):
            runs_of.setdefault(bench, []).append(("base", tree, test, 0))
    for row in rows:
        if row["id"] in outcome:
            continue
        key = row["id"] if row["id"] in single else bench_of(row["test"])
        tree = single.get(row["id"], shared.get(key))
        runs_of.setdefault(key, []).append((row["id"], tree, row["test"], number(row)))
    base_ok = {}
    proofs = {}
    # At least two copies build at once. With one builder the builds ran one after another
    # and set the wall time, while the runners waited for work.
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(2, args.jobs // 2)) as builders, \
            concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as runners:
        builds = {builders.submit(build_bench, tree, bench, os.path.join(tree, "build.log")): key
                  for key, tree, bench in jobs if key in runs_of}
        # Proofs start beside the builds, one core each, and count only for rows that survive.
        os.makedirs(PROOF_WORK, exist_ok=True)
        for row in rows:
            if proof_file(row) and row["id"] not in outcome:
                proofs[row["id"]] = runners.submit(prove, row, 1, args.eqy_timeout)
        runs = {}
        for future in concurrent.futures.as_completed(builds):
            key = builds[future]
            ok = future.result()
            for name, tree, test, mutant in runs_of[key]:
                if not ok:
                    if name == "base":
                        base_ok[(key, test)] = False
                    else:
                        outcome[name] = "build-error"
                    continue
                log = os.path.join(tree, f"run_{name}_{test.replace(':', '_')}.log")
                runs[runners.submit(run_bench, tree, test, mutant, log, args.timeout)] = \
                    (name, key, test)
        for future in concurrent.futures.as_completed(runs):
            name, key, test = runs[future]
            if name == "base":
                base_ok[(key, test)] = future.result() == "survived"
            else:
                outcome[name] = future.result()

    # A kill in a copy whose unmutated run failed proves nothing.
    for row in rows:
        bench = bench_of(row["test"])
        if row["id"] not in single and outcome.get(row["id"]) == "killed" \
                and not base_ok.get((bench, row["test"]), False):
            outcome[row["id"]] = "base-failed"

    for name, future in proofs.items():
        if outcome.get(name) == "survived":
            outcome[name] = future.result()

    return report(rows, outcome, single, base_ok, waived, reasons, args)


def report(rows, outcome, single, base_ok, waived, reasons, args):
    # PROOFS
    # Survivors whose proof did not run beside the simulations (--eqy-only) run it here. A
    # survivor counts as proved only when eqy reports the designs equivalent.
    os.makedirs(PROOF_WORK, exist_ok=True)
    todo = [row for row in rows if outcome.get(row["id"]) == "survived" and proof_file(row)]
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as provers:
        results = {row["id"]: provers.submit(prove, row, 1, args.eqy_timeout) for row in todo}
    for name, future in results.items():
        outcome[name] = future.result()

    # REPORT
    counts = {}
    failed = []
    for row in rows:
        result = outcome.get(row["id"], "not-run")
        counts[result] = counts.get(result, 0) + 1
        note = ""
        if result == "survived" and row["id"] in waived:
            note = f" (waived: {waived[row['id']]})"
        elif result == "proved-equivalent":
            proof = os.path.relpath(proof_file(row), ROOT)
            note = f" (eqy {proof}: {reasons.get(row['id'], 'no reason given')})"
        elif result == "not-proved" and row["id"] in waived:
            note = f" (eqy failed, waived: {waived[row['id']]})"
        elif result != "killed":
            failed.append(row["id"])
        how = "own copy" if row["id"] in single else "shared copy"
        if args.eqy_only:
            how = "proof only"
        print(f"{row['id']} {row['unit']:10s} {row['file']}:{row['line']} {row['operator']:10s} "
              f"{result}{note} [{how}, {row['test']}]")
    for (bench, test), ok in sorted(base_ok.items(), key=str):
        if not ok:
            print(f"unmutated run of {test} in the shared copy failed")
    killed = counts.get("killed", 0)
    proved = counts.get("proved-equivalent", 0)
    print(f"mutants: {killed} killed, {proved} proved equivalent, "
          f"{len(rows) - killed - proved} neither "
          f"({', '.join(f'{k} {v}' for k, v in sorted(counts.items()))})")
    print("wall time: " + ", ".join(f"{name} {seconds:.0f} s" for name, seconds in
                                    sorted(SECONDS.items(), key=lambda item: -item[1])))
    print(f"{killed + proved} passed, {len(failed)} failed")
    return 1 if failed or not all(base_ok.values()) else 0


if __name__ == "__main__":
    sys.exit(main())
