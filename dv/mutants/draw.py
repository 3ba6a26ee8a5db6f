#!/usr/bin/env python3
"""Draw one-line RTL mutants and append them to dv/mutants/mutants.tsv."""
import argparse
import hashlib
import os
import re
import subprocess
import sys
import tempfile

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
TABLE = os.path.join(ROOT, "dv", "mutants", "mutants.tsv")
DRAWS = os.path.join(ROOT, "dv", "mutants", "draws.tsv")

UNITS = {
    "job_mgr": ["omp_job_mgr.sv", "omp_regs.sv", "omp_errlog.sv", "omp_ring_fetch.sv",
                "omp_job_fetch.sv", "omp_job_handoff.sv", "omp_completer.sv"],
    "dma": ["omp_dma.sv", "omp_dma_rd.sv", "omp_dma_wr.sv", "omp_dma_split.sv"],
    "dict_store": ["omp_dict_store.sv", "omp_dict_addr.sv", "omp_dict_loader.sv",
                   "omp_dict_rotator.sv", "omp_dict_scrub.sv", "omp_secded_dec.sv",
                   "omp_secded_enc.sv", "omp_crc32.sv"],
    "corr_array": ["omp_corr_array.sv", "omp_lane.sv", "omp_adder_tree.sv", "omp_argmax_tree.sv"],
    "orth": ["omp_orth.sv", "omp_orth_lanes.sv", "omp_orth_slice.sv", "omp_orth_stop.sv",
             "omp_qstore.sv", "omp_pilot_buf.sv"],
    "ls": ["omp_ls.sv", "omp_ls_backsub.sv", "omp_fp32_fma.sv", "omp_fp32_from_int.sv",
           "omp_fp32_rsqrt.sv"],
    "seq": ["omp_seq.sv", "omp_seq_fsm.sv", "omp_seq_ops.sv", "omp_seq_shape.sv",
            "omp_seq_support.sv", "omp_seq_pipe.sv", "omp_seq_done.sv", "omp_seq_ls.sv"],
}

# share of the 30 rows per unit
QUOTA = {"job_mgr": 5, "seq": 5, "orth": 4, "ls": 4, "corr_array": 4, "dict_store": 4, "dma": 4}

# test that must catch a mutant of each unit
TESTS = {
    "corr_array": "unit:corr_array:1",
    "ls": "unit:ls:3",
}
DEFAULT_TEST = "top:1:random"

# fixed operator list, tried in order
OPERATORS = [
    ("eq-ne", r"==", "!="),
    ("ne-eq", r"!=", "=="),
    ("and-or", r"&&", "||"),
    ("or-and", r"\|\|", "&&"),
    ("ge-gt", r">=", ">"),
    ("lt-le", r"(?<![<=!>])<(?![<=])", "<="),
    ("gt-ge", r"(?<![>=\-])>(?![>=])", ">="),
    ("shr-arith", r">>>", ">>"),
    ("add-sub", r" \+ ", " - "),
    ("sub-add", r" - ", " + "),
    ("one-zero", r"1'b1", "1'b0"),
    ("zero-one", r"1'b0", "1'b1"),
    ("not-drop", r"!(?!=)", ""),
    ("inv-drop", r"~", ""),
    ("band-bor", r"(?<![&])&(?![&])", "|"),
]

CONTROL = re.compile(
    r"valid|ready|state|busy|done|first|last|kill|count|ptr|head|tail|phase|grant|"
    r"_req|enable|_en\b|en_|we_|_sel|pending|start|stall|armed|credit|outstanding")


def candidate_lines(path):
    """Logic lines of a module body, outside declarations, comments and assertions."""
    lines = open(path).read().split("\n")
    out = []
    in_assert = False
    in_header = True
    for number, raw in enumerate(lines, 1):
        text = raw.split("//")[0].rstrip()
        stripped = text.strip()
        if in_header:
            if stripped.startswith(");"):
                in_header = False
            continue
        if stripped.startswith("`ifndef SYNTHESIS"):
            in_assert = True
        if in_assert:
            if stripped.startswith("`endif"):
                in_assert = False
            continue
        # loop bounds only break elaboration, and a flipped reset test kills every run
        if not stripped or stripped.startswith(("logic", "localparam", "parameter", "typedef",
                                                "input", "output", "genvar", "import", "`",
                                                "for ", "for(")) or "rst_ni" in stripped:
            continue
        if "<=" in stripped and stripped.index("<=") < 40 and "if" not in stripped.split("<=")[0]:
            # nonblocking assignment: mutate only the right-hand side
            rhs_start = text.index("<=") + 2
        else:
            rhs_start = 0
        for name, pattern, replacement in OPERATORS:
            match = re.search(pattern, text[rhs_start:])
            if match:
                start = rhs_start + match.start()
                new = text[:start] + replacement + text[start + len(match.group(0)):]
                out.append((number, raw, raw.replace(text, new, 1), name,
                            bool(CONTROL.search(stripped))))
                break
    return out


def shuf(items, count, seed):
    """Pick count items with shuf, from a random source derived from the seed, so a draw repeats."""
    if count <= 0 or not items:
        return []
    with tempfile.NamedTemporaryFile(delete=False) as source:
        block = seed.encode()
        for _ in range(4096):
            block = hashlib.sha256(block).digest()
            source.write(block)
        source_name = source.name
    try:
        result = subprocess.run(["shuf", "-n", str(count), f"--random-source={source_name}"],
                                input="\n".join(str(i) for i in range(len(items))),
                                capture_output=True, text=True, check=True)
    finally:
        os.unlink(source_name)
    return [items[int(line)] for line in result.stdout.split()]


def parse_lines(spec):
    """rtl/x.sv or rtl/x.sv:12,40-52 as a file and a set of line numbers, None for all."""
    name, _, listed = spec.partition(":")
    name = os.path.relpath(os.path.join(ROOT, name), ROOT)
    if not listed:
        return name, None
    numbers = set()
    for part in listed.split(","):
        first, _, last = part.partition("-")
        numbers.update(range(int(first), int(last or first) + 1))
    return name, numbers


def git(*command):
    return subprocess.run(["git", "-C", ROOT] + list(command), capture_output=True, text=True,
                          check=True).stdout


def blame(name):
    """Commit of every line of the file as it is on disk, uncommitted lines as zeros."""
    commits = {}
    for line in git("blame", "--line-porcelain", "--", name).split("\n"):
        fields = line.split(" ")
        if re.fullmatch(r"[0-9a-f]{40}", fields[0]) and len(fields) >= 3:
            commits[int(fields[2])] = fields[0]
    return commits


def changed_lines(name, since):
    """Lines written or changed after the commit since, merged work included."""
    base = git("rev-parse", "--verify", since + "^{commit}").strip()
    older = {}
    changed = set()
    for number, commit in blame(name).items():
        if commit not in older:
            older[commit] = commit != "0" * 40 and subprocess.run(
                ["git", "-C", ROOT, "merge-base", "--is-ancestor", commit, base]).returncode == 0
        if not older[commit]:
            changed.add(number)
    return changed


def spans(numbers):
    """12,40-52 from a set of line numbers."""
    out = []
    for number in sorted(numbers):
        if out and out[-1][1] == number - 1:
            out[-1][1] = number
        else:
            out.append([number, number])
    return ",".join(str(a) if a == b else f"{a}-{b}" for a, b in out)


def unit_of(name):
    return next((unit for unit, files in UNITS.items() if os.path.basename(name) in files), None)


def restricted_pool(args, existing):
    """Candidate lines of the --lines files, within their line lists and changed after --since.
    A line that a row of the table already mutates is left out."""
    taken = {(row.split("\t")[2], int(row.split("\t")[3])) for row in existing}
    pool = []
    chosen = []
    for spec in args.lines:
        name, numbers = parse_lines(spec)
        if unit_of(name) is None:
            raise SystemExit(f"{name} belongs to no unit of draw.py")
        if args.since:
            recent = changed_lines(name, args.since)
            numbers = recent if numbers is None else numbers & recent
        lines = candidate_lines(os.path.join(ROOT, name))
        picked = [c for c in lines if (numbers is None or c[0] in numbers)
                  and (name, c[0]) not in taken]
        pool += [(os.path.basename(name),) + c for c in picked]
        chosen.append(f"{name}:{spans(c[0] for c in picked)}" if picked else f"{name}:none")
    return pool, " ".join(chosen)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", default="egersund-omp-mutants-1")
    parser.add_argument("--units", nargs="*", default=list(QUOTA))
    parser.add_argument("--count", type=int, help="rows per unit instead of the unit's share")
    parser.add_argument("--kind", choices=["control", "data"], help="draw only this kind")
    parser.add_argument("--lines", action="append", metavar="FILE[:LIST]",
                        help="draw only from this file, or from these lines of it (12,40-52); "
                        "may repeat, and replaces --units")
    parser.add_argument("--since", metavar="COMMIT",
                        help="with --lines, only lines written or changed after this commit")
    parser.add_argument("--test", help="test column of the new rows instead of the unit's")
    args = parser.parse_args()
    if args.since and not args.lines:
        parser.error("--since needs --lines to name the files")

    # rows already drawn stay as they are, so a later draw only adds rows
    existing = []
    if os.path.exists(TABLE):
        existing = [l for l in open(TABLE).read().split("\n")
                    if l.strip() and not l.startswith(("#", "id\t"))]
    next_id = max([int(l.split("\t")[0].lstrip("M")) for l in existing] + [0]) + 1
    first_id = next_id
    rows = []

    def add(picks):
        nonlocal next_id
        for name, number, old, new, op, is_control in picks:
            unit = unit_of(name)
            rows.append("\t".join([f"M{next_id:02d}", unit, f"rtl/{name}", str(number),
                                   "control" if is_control else "data", op, old.strip(),
                                   new.strip(), args.test or TESTS.get(unit, DEFAULT_TEST)]))
            next_id += 1

    if args.lines:
        # One shuf over the whole set, so a unit has no share here.
        pool, chosen = restricted_pool(args, existing)
        if args.kind:
            pool = [c for c in pool if c[5] == (args.kind == "control")]
        add(shuf(pool, args.count or 1, args.seed + chosen))
    else:
        chosen = "units " + " ".join(args.units)
        for unit in args.units:
            pool = []
            for name in UNITS[unit]:
                path = os.path.join(ROOT, "rtl", name)
                if os.path.exists(path):
                    pool += [(name,) + c for c in candidate_lines(path)]
            control = [c for c in pool if c[5]]
            data = [c for c in pool if not c[5]]
            quota = args.count or QUOTA[unit]
            want_control = quota // 2 + (quota % 2 if unit == "job_mgr" else 0)
            if args.kind:
                want_control = quota if args.kind == "control" else 0
            picks = shuf(control, want_control, args.seed + unit + "control")
            picks += shuf(data, quota - len(picks), args.seed + unit + "data")
            add(picks)
    note = ("# Deliberate test bugs. make mutants applies each row to a copy of the tree and "
            "runs its test, and no row is ever applied to the product.")
    header = "id\tunit\tfile\tline\tkind\toperator\told\tnew\ttest"
    with open(TABLE, "w") as table:
        table.write("\n".join([note, header] + existing + rows) + "\n")

    # DRAW RECORD
    # Each draw leaves its rows, the tree it read, its seed and the line set beside the table,
    # so it can be repeated from that commit. A line set with no candidate line is recorded
    # too, as rows none.
    if rows or args.lines:
        if not os.path.exists(DRAWS):
            with open(DRAWS, "w") as record:
                record.write("rows\tcommit\tseed\toptions\tcandidates\n")
        ids = f"M{first_id:02d}" + (f"-M{next_id - 1:02d}" if next_id - 1 > first_id else "")
        if not rows:
            ids = "none"
        options = " ".join(sys.argv[1:])
        commit = git("rev-parse", "--short=12", "HEAD").strip()
        if git("status", "--porcelain", "--", "rtl"):
            commit += "+edits"
        with open(DRAWS, "a") as record:
            record.write("\t".join([ids, commit, args.seed, options, chosen]) + "\n")
    print(f"{len(rows)} rows added to {os.path.relpath(TABLE, ROOT)}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
