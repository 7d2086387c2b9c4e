#!/usr/bin/env python3
import argparse
import re
import subprocess
import sys

KINDS = ("line", "branch", "bin")
DAT_RECORD = re.compile(r"^C '(?P<key>[^']*)' (?P<count>\d+)$")
LINES = re.compile(r"^(?P<file>[^:]+):(?P<first>\d+)(-(?P<last>\d+))?$")
INFO_RECORD = re.compile(r"^(TN|SF|DA|BRDA|BRF|BRH|LF|LH|FN|FNDA|FNF|FNH):(.*)$")


def fail(message):
    print(f"coverage: {message}")
    sys.exit(1)


def read_exclusions(path):
    exclusions = {}
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            text = text.rstrip("\n")
            if not text.strip() or text.startswith("#"):
                continue
            fields = text.split("\t")
            if len(fields) != 3 or fields[0] not in KINDS or not fields[1] or not fields[2].strip():
                fail(f"{path}:{number}: expected kind, target and reason separated by tabs")
            if fields[0] != "bin" and not LINES.match(fields[1]):
                fail(f"{path}:{number}: a line or branch target is a file and a line or line range")
            exclusions[(fields[0], fields[1])] = {"reason": fields[2], "used": False}
    return exclusions


def find_exclusion(exclusions, kind, source, line):
    for (excluded_kind, target), exclusion in exclusions.items():
        if excluded_kind != kind:
            continue
        match = LINES.match(target)
        first = int(match.group("first"))
        last = int(match.group("last") or first)
        if match.group("file") == source and first <= line <= last:
            return exclusion
    return None


def counted(path):
    return path.startswith("rtl/") and not path.startswith("rtl/checkers/")


def read_info(path, exclusions):
    lines = {}
    branches = {}
    source = None
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            text = text.rstrip("\n")
            if text == "end_of_record":
                source = None
                continue
            match = INFO_RECORD.match(text)
            if not match:
                fail(f"{path}:{number}: record not understood: {text}")
            tag, value = match.groups()
            if tag == "SF":
                source = value
                continue
            if source is None or not counted(source):
                continue
            if tag == "DA":
                line, count = value.split(",")[:2]
                lines[(source, int(line))] = int(count)
            elif tag == "BRDA":
                line, block, branch, count = value.split(",")
                key = (source, int(line), block, branch, len(branches))
                branches[key] = 0 if count == "-" else int(count)
    return lines, branches


def figure(points, kind, exclusions):
    total = 0
    hit = 0
    for key, count in points.items():
        exclusion = find_exclusion(exclusions, kind, key[0], key[1])
        if exclusion:
            exclusion["used"] = True
            continue
        total += 1
        hit += count > 0
    return hit, total


def field_map(key):
    fields = {}
    for part in key.split("\x01"):
        if not part:
            continue
        if "\x02" not in part:
            return None
        name, value = part.split("\x02", 1)
        fields[name] = value
    return fields


def merge(paths, merged_path):
    points = {}
    for path in paths:
        with open(path) as handle:
            for number, text in enumerate(handle, 1):
                text = text.rstrip("\n")
                if text.startswith("# SystemC::Coverage"):
                    continue
                match = DAT_RECORD.match(text)
                fields = field_map(match.group("key")) if match else None
                if fields is None or "page" not in fields or "h" not in fields:
                    fail(f"{path}:{number}: record not understood: {text!r}")
                # The unit testbenches hold the same modules under other tops and sizes, so a
                # line or branch point counts once for its source line whichever testbench
                # reached it.
                kind = fields["page"].split("/", 1)[0]
                if kind in ("v_line", "v_branch"):
                    fields["page"] = f"{kind}/{fields['f']}"
                    fields["h"] = fields["f"]
                key = "".join(f"\x01{name}\x02{value}" for name, value in sorted(fields.items()))
                points[key] = points.get(key, 0) + int(match.group("count"))
    with open(merged_path, "w") as handle:
        handle.write("# SystemC::Coverage-3\n")
        for key, count in sorted(points.items()):
            handle.write(f"C '{key}' {count}\n")
    return points


def read_bins(points):
    bins = {}
    for key, count in points.items():
        fields = field_map(key)
        if not fields["page"].startswith("v_covergroup/"):
            continue
        if "bin" not in fields:
            fail(f"cover point without a bin: {key!r}")
        bins[fields["h"]] = bins.get(fields["h"], 0) + count
    return bins


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--merged", required=True)
    parser.add_argument("--info", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--minimum", type=float, required=True)
    parser.add_argument("data", nargs="+")
    args = parser.parse_args()

    exclusions = read_exclusions(args.exclusions)
    points = merge(args.data, args.merged)
    subprocess.run(["verilator_coverage", "--write-info", args.info, args.merged], check=True)
    lines, branches = read_info(args.info, exclusions)
    bins = read_bins(points)
    if not lines or not branches:
        fail("no line or branch records of rtl/ in the coverage data")
    if not bins:
        fail("no cover bins in the coverage data")

    ok = True
    lines_hit, lines_total = figure(lines, "line", exclusions)
    branches_hit, branches_total = figure(branches, "branch", exclusions)
    line_percent = 100.0 * lines_hit / lines_total
    branch_percent = 100.0 * branches_hit / branches_total

    print("coverage: bin counts")
    for name in sorted(bins):
        count = bins[name]
        exclusion = exclusions.get(("bin", name))
        note = ""
        if count == 0 and exclusion:
            exclusion["used"] = True
            note = f"  excluded: {exclusion['reason']}"
        elif count == 0:
            note = "  NOT COVERED"
            ok = False
        elif exclusion:
            exclusion["used"] = True
            note = "  covered although excluded"
            ok = False
        print(f"  {name:<60} {count:>9}{note}")

    for (kind, target), exclusion in sorted(exclusions.items()):
        if not exclusion["used"]:
            print(f"coverage: exclusion {kind} {target} matches nothing")
            ok = False

    zero = sum(1 for count in bins.values() if count == 0)
    print(f"coverage: lines {lines_hit} of {lines_total} ({line_percent:.1f} %), "
          f"branches {branches_hit} of {branches_total} ({branch_percent:.1f} %), minimum {args.minimum:g} %")
    print(f"coverage: bins {len(bins) - zero} of {len(bins)} covered, {zero} at zero")
    if line_percent < args.minimum or branch_percent < args.minimum:
        ok = False
    print("coverage: PASS" if ok else "coverage: FAIL")
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
