#!/usr/bin/env python3

import argparse
import pathlib
import re
import subprocess
import sys
import tempfile

MODULE = re.compile(r"^\s*module\s+(\\\S+|[A-Za-z_][\w$]*)", re.M)
CELL = re.compile(r"^(\w+_ASAP7_75t_[RLS]L?|fake(ram|regfile)\w*)$")
INSTANCE = re.compile(r"^\s*(\\\S+|[A-Za-z_][\w$]*)\s+(?:#\(|\\\S+\s*\(|[A-Za-z_][\w$]*\s*\()",
                      re.M)
KEYWORDS = {"module", "input", "output", "inout", "wire", "reg", "assign", "endmodule"}


def parameter_block(names):
    return re.compile(r"\b(" + "|".join(map(re.escape, names)) +
                      r")\s*#\(((?:[^()]|\([^()]*\))*)\)\s*")


def cfg_value(block):
    # Yosys writes a constant in hex or binary depending on its options, so compare numbers.
    match = re.search(r"\.Cfg\(\s*(\d+)'s?([bhd])([0-9a-fA-F_]+)\s*\)", block)
    if not match:
        return None
    width, base, digits = match.groups()
    return int(width), int(digits.replace("_", ""), {"b": 2, "h": 16, "d": 10}[base])


def build_cfg(rtl, build):
    # The front end writes the build's Cfg on a probe black box exactly as on the shell's.
    value = "omp_pkg::DefaultCfg" if build == 0 else f"omp_pkg::build_cfg({build})"
    with tempfile.TemporaryDirectory(dir="/tmp") as work:
        probe = pathlib.Path(work, "probe.sv")
        out = pathlib.Path(work, "probe.v")
        probe.write_text(
            "module omp_cfg_probe;\n"
            f"  omp_cfg_box #(.Cfg({value})) u_box ();\n"
            "endmodule\n\n"
            "module omp_cfg_box #(\n"
            "    parameter omp_pkg::omp_cfg_t Cfg = omp_pkg::DefaultCfg\n"
            ") ();\n"
            "endmodule\n")
        script = (f"read_slang --top omp_cfg_probe --blackboxed-module omp_cfg_box "
                  f"{rtl}/omp_pkg.sv {probe}; write_verilog -noattr {out}")
        subprocess.run(["yosys", "-q", "-p", script], check=True, stdout=subprocess.DEVNULL)
        found = parameter_block(["omp_cfg_box"]).search(out.read_text())
    if not found or cfg_value(found.group(2)) is None:
        sys.exit("could not find the build's Cfg value")
    return cfg_value(found.group(2))


def declared_parameters(source):
    text = re.sub(r"//.*", "", source.read_text())
    return re.findall(r"\bparameter\s+([^=,;)]*?)\s*=", text)


def strip(args):
    path = pathlib.Path(args.netlist)
    text = path.read_text()
    expected = build_cfg(args.rtl, args.build)
    problems = []

    # PARAMETER RULE
    # A repeated module has one netlist for every instance, so each instance must take the
    # build's Cfg or, where the module has none, no parameter at all.
    with_cfg = set()
    for module in args.modules:
        declared = declared_parameters(pathlib.Path(args.rtl, module + ".sv"))
        if any(not re.fullmatch(r"omp_cfg_t\s+Cfg", d) for d in declared):
            problems.append(f"{module} declares parameters other than Cfg: {declared}")
        if declared:
            with_cfg.add(module)
    checked = pathlib.Path(str(path) + ".checked")
    with_value = dict.fromkeys(args.modules, 0)
    for found in parameter_block(args.modules).finditer(text):
        module = found.group(1)
        value = cfg_value(found.group(2))
        if value is not None:
            with_value[module] += 1
        if value is not None and value != expected:
            problems.append(f"an instance of {module} takes Cfg {value[1]:#x}, "
                            f"not the build's {expected[1]:#x}")
    missing = []
    for module in args.modules:
        count = len(re.findall(r"^\s*" + module + r"\s+(?:#\(|\\\S+\s|[A-Za-z_][\w$]*\s*\()",
                               text, re.M))
        if count == 0:
            problems.append(f"the shell has no instance of {module}")
        if module in with_cfg and with_value[module] < count:
            missing.append(f"{count - with_value[module]} instances of {module} carry no Cfg")
        print(f"{module}: {count} instances in the shell")

    # A netlist stripped by an earlier run has lost its parameters, so it passes only on
    # that run's record.
    if missing and not problems and checked.exists():
        return
    problems += missing
    if problems:
        sys.exit("\n".join(sorted(set(problems))))

    # OpenSTA's Verilog reader refuses parameters on a black box instance.
    path.write_text(parameter_block(args.modules).sub(r"\1 ", text))
    checked.write_text(f"build {args.build}, Cfg {expected[1]:#x}\n")


def link(args):
    for name in [args.shell] + args.parts:
        if not pathlib.Path(name).is_file():
            sys.exit(f"no netlist {name}")
    defined = {}
    used = set()
    for name in [args.shell] + args.parts:
        text = pathlib.Path(name).read_text()
        for module in MODULE.findall(text):
            if module in defined:
                sys.exit(f"module {module} is defined in {defined[module]} and {name}")
            defined[module] = name
        used.update(t for t in INSTANCE.findall(text) if t not in KEYWORDS)
    for part, module in zip(args.parts, args.modules):
        if defined.get(module) != part:
            sys.exit(f"{part} does not define {module}")
    unknown = sorted(t for t in used if t not in defined and not CELL.match(t))
    if unknown:
        sys.exit("instances of undefined modules: " + " ".join(unknown[:20]))
    out = pathlib.Path(args.out)
    out.parent.mkdir(parents=True, exist_ok=True)
    with out.open("w") as linked:
        for name in [args.shell] + args.parts:
            linked.write(pathlib.Path(name).read_text())
    print(f"{out}: {len(defined)} modules from {1 + len(args.parts)} netlists")


def main():
    parser = argparse.ArgumentParser()
    commands = parser.add_subparsers(dest="command", required=True)
    shell = commands.add_parser("strip")
    shell.add_argument("--rtl", required=True)
    shell.add_argument("--build", type=int, required=True)
    shell.add_argument("netlist")
    shell.add_argument("modules", nargs="+")
    linked = commands.add_parser("link")
    linked.add_argument("--out", required=True)
    linked.add_argument("--modules", nargs="+", required=True)
    linked.add_argument("shell")
    linked.add_argument("parts", nargs="+")
    args = parser.parse_args()
    if args.command == "strip":
        strip(args)
    else:
        if len(args.parts) != len(args.modules):
            sys.exit("one netlist for each repeated module")
        link(args)


if __name__ == "__main__":
    main()
