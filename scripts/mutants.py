#!/usr/bin/env python3
"""Draw and run the one-line RTL mutants listed in dv/mutants/mutants.tsv.

draw: picks lines of a unit with shuf and a fault for each from OPERATORS, and
appends the rows to the table. Rows are never rewritten by a later draw.
run: applies each row to a copy of rtl/, builds the testbench against the copy
and runs the row's test, which must fail for the mutant to count as killed.
"""

import argparse
import concurrent.futures
import csv
import os
import pathlib
import re
import shutil
import subprocess
import sys
import tempfile

ROOT = pathlib.Path(__file__).resolve().parent.parent
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
EQUIVALENCE_SECONDS = 1200
UNITS = ["mh_eq", "mh_eq_adapt", "mh_fo", "mh_bps", "mh_align", "mh_wavg", "mh_slice", "mh_csr"]
FIELDS = ["id", "unit", "file", "line", "class", "old", "new", "test", "num_sc", "waiver", "equivalence"]

# fixed operator list, tried in this order on a drawn line
OPERATORS = [
    ("==", "!="),
    ("!=", "=="),
    ("&&", "||"),
    ("||", "&&"),
    (" >= ", " > "),
    (" > ", " >= "),
    (" < ", " <= "),
    (">>>", ">>"),
    (" + ", " - "),
    (" - ", " + "),
    (" & ", " | "),
    (" | ", " & "),
    (" ^ ", " | "),
    ("1'b1", "1'b0"),
    ("1'b0", "1'b1"),
    ("(!", "("),
    ("'0", "'1"),
]

CONTROL_WORDS = re.compile(r"\b(if|case|valid|marker|lock|locked|count|counter|state|enable|load|skew|restart|ready|write|pending|commit)\b|==|!=|&&|\|\|")
# reset branches, reset values and loop headers make trivial or equivalent mutants
NOT_LOGIC = re.compile(r"if \(!rst_n\)|begin : g_\w*check|<=\s*'\{default: '0\};|^\s*[\w\[\]\.]+\s*<=\s*'0;|\bfor \(|\$error|\$display")
SKIP = re.compile(r"^\s*(//|import|module|endmodule|input|output|parameter|localparam|typedef|logic|function|endfunction|assign\s+\w+\s*=\s*\w+\s*;|end|begin|else\s*$|\)|\.|[a-z_]+\s+u_)")


def load_table():
    if not TABLE.exists():
        return []
    with TABLE.open() as handle:
        return list(csv.DictReader(handle, delimiter="\t"))


def save_table(rows):
    TABLE.parent.mkdir(parents=True, exist_ok=True)
    with TABLE.open("w", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=FIELDS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


def unit_files(unit):
    longer = [other for other in UNITS if other != unit and other.startswith(unit + "_")]

    def owned(stem, name):
        return stem == name or stem.startswith(name + "_")

    return [
        path
        for path in sorted((ROOT / "rtl").glob(f"{unit}*.sv"))
        if owned(path.stem, unit)
        and not path.stem.endswith("_if")
        and not any(owned(path.stem, other) for other in longer)
    ]


def candidates(unit, used):
    found = []
    for path in unit_files(unit):
        relative = path.relative_to(ROOT).as_posix()
        for number, text in enumerate(path.read_text().splitlines(), start=1):
            if (relative, str(number)) in used or SKIP.match(text) or NOT_LOGIC.search(text) or "//" in text:
                continue
            for old, new in OPERATORS:
                if old in text and not (old == " < " and "<=" in text):
                    kind = "control" if CONTROL_WORDS.search(text) else "data"
                    found.append((relative, number, kind, text, old, new))
                    break
    return found


def shuf(lines, count, seed):
    with tempfile.NamedTemporaryFile() as source:
        source.write((str(seed) * 4096).encode())
        source.flush()
        result = subprocess.run(
            ["shuf", "-n", str(count), f"--random-source={source.name}"],
            input="\n".join(lines) + "\n",
            capture_output=True,
            text=True,
            check=True,
        )
    return [line for line in result.stdout.splitlines() if line]


def draw(args):
    rows = load_table()
    used = {(row["file"], row["line"]) for row in rows}
    pool = candidates(args.unit, used)
    control = [item for item in pool if item[2] == "control"]
    data = [item for item in pool if item[2] == "data"]
    wanted_control = min((args.count + 1) // 2, len(control))
    picked = []
    for group, count in ((control, wanted_control), (data, args.count - wanted_control)):
        keys = [f"{index}" for index in range(len(group))]
        for key in shuf(keys, count, args.seed):
            picked.append(group[int(key)])
    next_id = 1 + max((int(row["id"]) for row in rows), default=0)
    for relative, number, kind, text, old, new in picked:
        rows.append({
            "id": str(next_id),
            "unit": args.unit,
            "file": relative,
            "line": str(number),
            "class": kind,
            "old": text.strip(),
            "new": text.replace(old, new, 1).strip(),
            "test": args.test,
            "num_sc": str(args.num_sc),
            "waiver": "",
            "equivalence": "",
        })
        next_id += 1
    save_table(rows)
    print(f"drew {len(picked)} mutants for {args.unit}")


def apply(row, tree):
    path = tree / row["file"]
    if not path.exists():
        return False
    lines = path.read_text().splitlines(keepends=True)
    matches = [index for index, text in enumerate(lines) if text.strip() == row["old"]]
    if not matches:
        return False

    # edits above the line move it, so the nearest identical line is taken
    index = min(matches, key=lambda candidate: abs(candidate + 1 - int(row["line"])))
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    path.write_text("".join(lines))
    return True


def copy_tree(tree):
    if tree.exists():
        shutil.rmtree(tree)
    tree.mkdir(parents=True)
    for folder in ("rtl", "dv", "sw", "scripts", "syn"):
        if (ROOT / folder).exists():
            shutil.copytree(ROOT / folder, tree / folder)
    shutil.copy(ROOT / "Makefile", tree / "Makefile")


def run_test(tree, test, num_sc, cache):
    # one compile job per mutant, unoptimized C++ and a shared compiler cache: the mutants differ
    # in one module, so most of the generated C++ is a cache hit
    environment = dict(os.environ, OBJCACHE="ccache", CCACHE_DIR=str(cache), CCACHE_BASEDIR=str(tree),
                       CCACHE_SLOPPINESS="pch_defines,time_macros,include_file_mtime,include_file_ctime")
    flags = [f"BUILD={tree / 'build'}", "JOBS=1", "OPT_FAST=-O0", "OPT_SLOW=-O0",
             "TB_RUN_FLAGS=+verilator+rand+reset+2 +STOP_ON_ERROR"]
    log = tree / f"{test}.log"

    # a unit testbench builds at its own size and leaves its verdict in a result file
    if test.startswith("unit_"):
        binary = tree / "build" / "unit" / test / "Vtb"
        result = tree / "build" / "unit" / f"{test}.result"
        with log.open("w") as handle:
            subprocess.run(["make", "-C", str(tree), str(binary)] + flags, stdout=handle,
                           stderr=subprocess.STDOUT, env=environment)
            if not binary.exists():
                return "no build"
            subprocess.run(["make", "-C", str(tree), str(result)] + flags, stdout=handle,
                           stderr=subprocess.STDOUT, env=environment)
        return "pass" if result.exists() and result.read_text().strip() == f"{test} passed" else "fail"

    command = ["make", "-C", str(tree), "mutant-test", f"TEST={test}", f"NUM_SC={num_sc}"] + flags
    with log.open("w") as handle:
        status = subprocess.run(command, stdout=handle, stderr=subprocess.STDOUT, env=environment).returncode
    if "MUTANT-BUILD-FAILED" in log.read_text():
        return "no build"
    return "pass" if status == 0 else "fail"


def elaborate(files, module, output):
    script = f"read_slang {' '.join(files)} --top {module}; prep -top {module}; opt_clean -purge; "
    script += f"write_verilog -noattr {output}"
    result = subprocess.run(["yosys", "-q", "-p", script], capture_output=True, text=True)
    return output.read_text() if result.returncode == 0 else None


def design_files(tree):
    listed = (ROOT / "rtl" / "mh_cpr.f").read_text().split()
    return [str(tree / name) for name in listed if name.endswith(".sv")]


def prove_equivalent(row, tree):
    module = row["equivalence"]
    gold = design_files(ROOT)
    gate = design_files(tree)

    # a fault inside an elaboration-time function can leave the netlist unchanged
    gold_netlist = elaborate(gold, module, tree / "gold.v")
    if gold_netlist is None:
        (tree / "equivalence.log").write_text(f"{module} does not elaborate\n")
        return False
    if gold_netlist == elaborate(gate, module, tree / "gate.v"):
        (tree / "equivalence.log").write_text("identical netlists after elaboration\n")
        return True

    sections = []
    for name, files in (("gold", gold), ("gate", gate)):
        sections.append(f"[{name}]\nread_slang {' '.join(files)} --top {module}\nprep -top {module}\n")
    script = tree / "equivalence.eqy"
    script.write_text("\n".join(sections) + "\n[strategy sat]\nuse sat\ndepth 5\n")
    try:
        result = subprocess.run(
            ["eqy", "-f", str(script), "-d", str(tree / "equivalence")],
            capture_output=True,
            text=True,
            cwd=tree,
            timeout=EQUIVALENCE_SECONDS,
        )
    except subprocess.TimeoutExpired:
        (tree / "equivalence.log").write_text("eqy timed out\n")
        return False
    (tree / "equivalence.log").write_text(result.stdout + result.stderr)
    return result.returncode == 0 and "Successfully proved designs equivalent" in result.stdout


def judge(row, build, cache):
    tree = build / f"m{row['id']}"
    copy_tree(tree)
    if not apply(row, tree):
        return "line gone"

    # a row settled by an equivalence proof reruns the proof, not the simulation
    if row.get("equivalence") and prove_equivalent(row, tree):
        verdict = "equivalent"
    else:
        outcome = run_test(tree, row["test"], row["num_sc"], cache)
        if outcome == "no build":
            verdict = "no build"
        elif outcome == "fail":
            verdict = "killed"
        else:
            verdict = "waived" if row["waiver"] else "survived"
    if verdict not in ("survived", "no build"):
        shutil.rmtree(tree)
    return verdict


def run(args):
    rows = [row for row in load_table() if not args.only or row["id"] in args.only]
    if not rows:
        print("mutants: no rows to run", file=sys.stderr)
        return 1
    if shutil.which("ccache") is None:
        print("mutants: ccache is not installed", file=sys.stderr)
        return 1
    build = pathlib.Path(args.build).resolve()
    cache = build / "ccache"

    # every test must pass on the unmutated design at its row's size, or a failure would count as a kill;
    # the tests of one size share a copy and run in turn, the sizes run side by side
    sizes = sorted({row["num_sc"] for row in rows})

    def baseline(num_sc):
        tree = build / f"baseline{num_sc}"
        copy_tree(tree)
        for test in sorted({row["test"] for row in rows if row["num_sc"] == num_sc}):
            if run_test(tree, test, num_sc, cache) != "pass":
                return f"{test} does not pass on the unmutated design at NUM_SC={num_sc}"
        return None

    with concurrent.futures.ThreadPoolExecutor(max_workers=int(args.jobs)) as pool:
        problems = [problem for problem in pool.map(baseline, sizes) if problem]
    for problem in problems:
        print(f"mutants: {problem}", file=sys.stderr)
    if problems:
        return 1

    with concurrent.futures.ThreadPoolExecutor(max_workers=int(args.jobs)) as pool:
        verdicts = list(pool.map(lambda row: judge(row, build, cache), rows))
    for row, verdict in zip(rows, verdicts):
        print(f"mutant {row['id']:>3} {row['unit']:<12} {row['file']}:{row['line']:<5} {row['test']:<16} {verdict}")
    passed = sum(1 for verdict in verdicts if verdict in ("killed", "equivalent", "waived"))
    print(f"{passed} passed, {len(verdicts) - passed} failed")
    return 0 if passed == len(verdicts) else 1


def main():
    parser = argparse.ArgumentParser()
    commands = parser.add_subparsers(dest="command", required=True)
    draw_parser = commands.add_parser("draw")
    draw_parser.add_argument("unit")
    draw_parser.add_argument("count", type=int)
    draw_parser.add_argument("--test", required=True)
    draw_parser.add_argument("--seed", default="moorhen")
    draw_parser.add_argument("--num-sc", type=int, default=1)
    run_parser = commands.add_parser("run")
    run_parser.add_argument("--build", required=True)
    run_parser.add_argument("--only", nargs="*")
    run_parser.add_argument("--jobs", default="2")
    args = parser.parse_args()
    if args.command == "draw":
        draw(args)
        return 0
    return run(args)


if __name__ == "__main__":
    sys.exit(main())
