#!/usr/bin/env python3
"""Draw and run the one-line RTL mutants listed in dv/mutants/mutants.tsv.

draw: picks lines of a unit with shuf and a fault for each from OPERATORS, and
appends the rows to the table. Rows are never rewritten by a later draw.
run: applies each row to a copy of rtl/, builds the testbench against the copy
and runs the row's test, which must fail for the mutant to count as killed. A
row that names a scope in its equivalence column is proved instead. --rows and
--units pick a subset of the table.
"""

import argparse
import csv
import heapq
import os
import pathlib
import re
import shutil
import signal
import subprocess
import sys
import tempfile
import threading
import time
import traceback

ROOT = pathlib.Path(__file__).resolve().parent.parent
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
PROOF_SECONDS = 600
BASELINE_SECONDS = 1800
RUN_FACTOR = 4
RUN_MARGIN = 60
OUTPUT_GROUPS = 8
RUN_FLAGS = ["+verilator+rand+reset+2", "+STOP_ON_ERROR"]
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
        lines = [line for line in handle if not line.startswith("#")]
    return list(csv.DictReader(lines, delimiter="\t"))


def save_table(rows):
    TABLE.parent.mkdir(parents=True, exist_ok=True)
    notes = []
    if TABLE.exists():
        notes = [line for line in TABLE.read_text().splitlines(keepends=True) if line.startswith("#")]
    with TABLE.open("w", newline="") as handle:
        handle.writelines(notes)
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


def own_environment():
    # each build is one job, so it must not join the jobserver of the make that started the script
    return {name: value for name, value in os.environ.items() if name not in ("MAKEFLAGS", "MFLAGS")}


def environment(tree, cache):
    # the mutants differ in one module, so most of the generated C++ is a hit in the shared cache
    return dict(own_environment(), OBJCACHE="ccache", CCACHE_DIR=str(cache), CCACHE_BASEDIR=str(tree),
                CCACHE_NOHASHDIR="1",
                CCACHE_SLOPPINESS="pch_defines,time_macros,include_file_mtime,include_file_ctime")


def binary_key(test, num_sc):
    return ("unit", test) if test.startswith("unit_") else ("tb", num_sc)


def binary_path(tree, test):
    if test.startswith("unit_"):
        return tree / "build" / "unit" / test / "Vtb"
    return tree / "build" / "tb" / "Vtb_top"


def build_model(build_root):
    # The model is the same for every mutant and its sources go to the compiler in one call,
    # which ccache does not cache, so it is compiled once and copied into each tree.
    shared = build_root / "model"
    library = shared / "tb" / "libmh_model.a"
    with (build_root / "build_model.log").open("w") as handle:
        subprocess.run(["make", "-C", str(ROOT), str(library), f"BUILD={shared}"], stdout=handle,
                       stderr=subprocess.STDOUT, env=own_environment())
    return library if library.exists() else None


def build(tree, test, num_sc, cache, library):
    # Verilator's C++ files are concatenated into eight groups rather than two, so that a mutant
    # recompiles about one group and takes the rest from the cache
    binary = binary_path(tree, test)
    (tree / "build" / "tb").mkdir(parents=True, exist_ok=True)
    shutil.copy2(library, tree / "build" / "tb" / "libmh_model.a")
    command = ["make", "-C", str(tree), str(binary), f"BUILD={tree / 'build'}", f"NUM_SC={num_sc}", "JOBS=1",
               "OPT_FAST=-O0", "OPT_SLOW=-O0", f"VERILATOR_EXTRA=--output-groups {OUTPUT_GROUPS}",
               f"CC=ccache {os.environ.get('CC', 'cc')}"]
    with (tree / f"build_{test}.log").open("w") as handle:
        subprocess.run(command, stdout=handle, stderr=subprocess.STDOUT, env=environment(tree, cache))
    return binary.exists()


def limited(command, limit, **options):
    # the whole process group is stopped, because yosys runs under a wrapper script
    process = subprocess.Popen(command, start_new_session=True, **options)
    try:
        return process.wait(timeout=limit)
    except subprocess.TimeoutExpired:
        os.killpg(process.pid, signal.SIGKILL)
        process.wait()
        return None


def simulate(tree, test, limit):
    # a mutant stops at the first mismatch, and the cycle watchdog of the testbench counts as a kill
    binary = binary_path(tree, test)
    command = [str(binary)] + ([] if test.startswith("unit_") else [f"+TEST={test}"]) + RUN_FLAGS
    log = tree / f"{test}.log"
    start = time.monotonic()
    with log.open("w") as handle:
        status = limited(command, limit, stdout=handle, stderr=subprocess.STDOUT, cwd=tree)
    if status is None:
        return "timed out", time.monotonic() - start
    passed = status == 0 and re.search(rf"^{test} PASSED", log.read_text(errors="replace"), re.M)
    return ("pass" if passed else "fail"), time.monotonic() - start


def design_files(root):
    listed = (ROOT / "rtl" / "mh_cpr.f").read_text().split()
    return " ".join(str(root / name) for name in listed if name.endswith(".sv"))


def read_scope(root, scope):
    module, *parameters = scope.split()
    overrides = "".join(f" -G {parameter}" for parameter in parameters)
    return f"read_slang {design_files(root)} --top {module}{overrides}"


def yosys(script, log, limit):
    status = limited(["yosys", "-q", "-l", str(log), "-p", script], limit, stdout=subprocess.DEVNULL,
                     stderr=subprocess.DEVNULL)
    if status is None:
        with log.open("a") as handle:
            handle.write(f"\nyosys stopped after {limit} s\n")
    return status == 0


def prove_equivalent(row, tree):
    scope = row["equivalence"]

    # a fault in an elaboration-time function often leaves the netlist unchanged
    netlists = []
    for name, root in (("gold", ROOT), ("gate", tree)):
        output = tree / f"{name}.v"
        script = f"{read_scope(root, scope)}; proc; opt_clean -purge; write_verilog -noattr {output}"
        if not yosys(script, tree / f"elaborate_{name}.log", PROOF_SECONDS):
            return False
        netlists.append(output.read_text())
    if netlists[0] == netlists[1]:
        (tree / "equivalence.log").write_text("identical netlists after elaboration\n")
        return True

    # Nets of the same name are matched and the identical cells behind them merged, so the SAT
    # problems stay around the mutated line. Without the merge, equal multipliers on both sides
    # take the solver many minutes.
    script = []
    for name, root in (("gold", ROOT), ("gate", tree)):
        script += [read_scope(root, scope), f"hierarchy -top {scope.split()[0]}", "prep", "memory_map",
                   "opt_clean", f"rename -top {name}", f"design -stash {name}"]
    script += ["design -copy-from gold -as gold gold", "design -copy-from gate -as gate gate",
               "equiv_make gold gate equiv", "hierarchy -top equiv", "opt_merge", "equiv_simple",
               "equiv_induct", "equiv_status -assert"]
    return yosys("; ".join(script), tree / "equivalence.log", PROOF_SECONDS)


def judge(row, build_root, cache, library, limits):
    start = time.monotonic()
    tree = build_root / f"m{row['id']}"
    copy_tree(tree)
    if not apply(row, tree):
        verdict = "line gone"
    elif row["equivalence"]:
        # a row settled by a proof reruns the proof, never the simulation
        verdict = "equivalent" if prove_equivalent(row, tree) else "not proved"
    elif (row["test"], row["num_sc"]) not in limits:
        verdict = "no baseline"
    elif not build(tree, row["test"], row["num_sc"], cache, library):
        verdict = "no build"
    else:
        outcome, _ = simulate(tree, row["test"], limits[(row["test"], row["num_sc"])])
        if outcome == "fail":
            verdict = "killed"
        elif outcome == "timed out":
            verdict = "timed out"
        else:
            verdict = "waived" if row["waiver"] else "survived"
    if verdict in ("killed", "equivalent", "waived"):
        logs = build_root / "logs" / f"m{row['id']}"
        logs.mkdir(parents=True, exist_ok=True)
        for log in tree.glob("*.log"):
            shutil.copy(log, logs / log.name)
        shutil.rmtree(tree)
    return verdict, time.monotonic() - start


def select_rows(args):
    rows = load_table()
    if args.rows:
        wanted = {item.strip() for item in args.rows.split(",") if item.strip()}
        unknown = wanted - {row["id"] for row in rows}
        if unknown:
            print(f"mutants: no row {', '.join(sorted(unknown))} in the table", file=sys.stderr)
            return None
        rows = [row for row in rows if row["id"] in wanted]
    if args.units:
        wanted = {item.strip() for item in args.units.split(",") if item.strip()}
        rows = [row for row in rows if row["unit"] in wanted]
    return rows


def jobserver():
    # Under make -j the mutants share make's job slots, so that they can run beside the proofs
    # without loading the machine with more than JOBS processes. Every task beyond the one that
    # make started this script for holds a token of the jobserver.
    for word in os.environ.get("MAKEFLAGS", "").split():
        if word.startswith("--jobserver-auth=fifo:"):
            descriptor = os.open(word.split(":", 1)[1], os.O_RDWR)
            return descriptor, descriptor
        if word.startswith("--jobserver-auth="):
            try:
                read, write = (int(part) for part in word.split("=", 1)[1].split(","))
                os.fstat(read)
                os.fstat(write)
            except (ValueError, OSError):
                return None
            return read, write
    return None


def schedule(jobs, tasks):
    # tasks are (priority, function) pairs, and a function returns the tasks that it releases
    server = jobserver()
    ready = []
    waiting = [len(tasks)]
    condition = threading.Condition()
    counter = [0]

    def push(items):
        for priority, function in items:
            counter[0] += 1
            heapq.heappush(ready, (priority, counter[0], function))

    def worker(index):
        while True:
            with condition:
                while not ready and waiting[0] > 0:
                    condition.wait()
                if not ready:
                    return
            token = os.read(server[0], 1) if server and index > 0 else None
            with condition:
                task = heapq.heappop(ready)[2] if ready else None
            if task is None:
                if token:
                    os.write(server[1], token)
                continue
            try:
                released = task()
            except Exception:
                # a task that raises must not leave the other workers waiting for it
                traceback.print_exc()
                released = []
            finally:
                if token:
                    os.write(server[1], token)
            with condition:
                waiting[0] += len(released) - 1
                push(released)
                condition.notify_all()

    push(tasks)
    threads = [threading.Thread(target=worker, args=(index,)) for index in range(jobs)]
    for thread in threads:
        thread.start()
    for thread in threads:
        thread.join()


def run(args):
    rows = select_rows(args)
    if rows is None:
        return 1
    if not rows:
        print("mutants: no rows to run", file=sys.stderr)
        return 1
    if shutil.which("ccache") is None:
        print("mutants: ccache is not installed", file=sys.stderr)
        return 1
    started = time.monotonic()
    build_root = pathlib.Path(args.build).resolve()
    build_root.mkdir(parents=True, exist_ok=True)
    cache = build_root / "ccache"
    library = build_model(build_root)
    if library is None:
        print(f"mutants: the model library does not build, see {build_root / 'build_model.log'}",
              file=sys.stderr)
        return 1

    # Every test must pass on the unmutated design at its row's size, or a failure would count as
    # a kill. One copy is built for each testbench and size, and its run time sets the time-out of
    # the mutants on it. These builds also fill the compiler cache. The rows of a copy start once
    # it has passed, while other copies and rows use the free slots. Top-level builds come first
    # because they are the longest, and the rows settled by equivalence last because they are short.
    simulated = [row for row in rows if not row["equivalence"]]
    groups = {}
    for row in simulated:
        groups.setdefault(binary_key(row["test"], row["num_sc"]), []).append(row)

    limits = {}
    problems = []
    outcomes = {}

    def rank(key):
        return (key[0] == "unit", -int(key[1]) if key[0] == "tb" else 0)

    def judged(row):
        def task():
            outcomes[row["id"]] = judge(row, build_root, cache, library, limits)
            return []
        return task

    def baseline(key):
        def task():
            begun = time.monotonic()
            tree = build_root / ("baseline_" + "_".join(key))
            copy_tree(tree)
            passed = True
            for test, num_sc in sorted({(row["test"], row["num_sc"]) for row in groups[key]}):
                if not build(tree, test, num_sc, cache, library):
                    problems.append(f"{test} does not build on the unmutated design")
                    passed = False
                    break
                outcome, seconds = simulate(tree, test, BASELINE_SECONDS)
                if outcome != "pass":
                    problems.append(f"{test} does not pass on the unmutated design at NUM_SC={num_sc}")
                    passed = False
                    break
                limits[(test, num_sc)] = RUN_FACTOR * seconds + RUN_MARGIN
            if passed:
                shutil.rmtree(tree)
            seconds = time.monotonic() - begun
            print(f"mutants: unmutated {' '.join(key)} built and run in {seconds:.0f} s", flush=True)
            return [((2 * rank(key)[0] + 1, rank(key)[1], int(row["id"])), judged(row)) for row in groups[key]]
        return task

    tasks = [((2 * rank(key)[0], rank(key)[1], 0), baseline(key)) for key in groups]
    tasks += [((4, 0, int(row["id"])), judged(row)) for row in rows if row["equivalence"]]
    schedule(int(args.jobs), tasks)
    for problem in problems:
        print(f"mutants: {problem}", file=sys.stderr)

    passed = 0
    for row in rows:
        verdict, seconds = outcomes.get(row["id"], ("error", 0))
        passed += verdict in ("killed", "equivalent", "waived")
        print(f"mutant {row['id']:>3} {row['unit']:<12} {row['file']}:{row['line']:<5} {row['test']:<16} "
              f"{verdict:<11} {seconds:5.0f} s")
    print(f"mutants: {time.monotonic() - started:.0f} s")
    print(f"{passed} passed, {len(rows) - passed} failed")
    return 0 if passed == len(rows) and not problems else 1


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
    run_parser.add_argument("--rows", default="")
    run_parser.add_argument("--units", default="")
    run_parser.add_argument("--jobs", default="2")
    args = parser.parse_args()
    if args.command == "draw":
        draw(args)
        return 0
    return run(args)


if __name__ == "__main__":
    sys.exit(main())
