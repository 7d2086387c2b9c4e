#!/usr/bin/env python3
import pathlib
import re
import sys

LINE_FORMATS = [
    ("unrouted", re.compile(r"unrouted nets (\d+)$")),
    ("drc", re.compile(r"router drc violations (\d+)$")),
    ("corner", re.compile(r"corner (\w+) setup (-?[\d.]+) hold (-?[\d.]+) setup_tns (-?[\d.]+) hold_tns (-?[\d.]+)$")),
    ("instances", re.compile(r"instances (\d+)$")),
    ("area", re.compile(r"area ([\d.]+)$")),
    ("utilization", re.compile(r"utilization ([\d.]+)$")),
]
CORNERS = ["WC", "BC"]


def read_unit(unit_dir):
    designs = sorted((unit_dir / "reports" / "asap7").glob("*/base/signoff.rpt"))
    if len(designs) != 1:
        raise ValueError(f"{unit_dir.name}: expected one signoff report, found {len(designs)}")
    figures = {"corners": {}}
    for line in designs[0].read_text().splitlines():
        for name, pattern in LINE_FORMATS:
            match = pattern.match(line.strip())
            if match:
                break
        else:
            raise ValueError(f"{unit_dir.name}: unparsed line in signoff report: {line!r}")
        if name == "corner":
            corner, setup, hold, setup_tns, hold_tns = match.groups()
            figures["corners"][corner] = [float(value) for value in (setup, hold, setup_tns, hold_tns)]
        else:
            figures[name] = float(match.group(1))
    missing = [name for name, _ in LINE_FORMATS if name != "corner" and name not in figures]
    missing += [corner for corner in CORNERS if corner not in figures["corners"]]
    if missing:
        raise ValueError(f"{unit_dir.name}: signoff report lacks {', '.join(missing)}")

    gate_log = unit_dir / "gate" / "gate.log"
    if not gate_log.exists():
        raise ValueError(f"{unit_dir.name}: no gate-level log")
    verdicts = [line for line in gate_log.read_text().splitlines() if line.startswith("gate check: ")]
    if len(verdicts) != 1:
        raise ValueError(f"{unit_dir.name}: gate-level log has {len(verdicts)} verdicts")
    figures["gate"] = "pass" if verdicts[0].startswith("gate check: pass") else "FAIL"
    return figures


def main():
    build = pathlib.Path(sys.argv[1])
    units = sys.argv[2:]
    header = ("unit", "setup WC", "hold WC", "setup BC", "hold BC", "setup TNS", "hold TNS",
              "area um2", "util %", "cells", "DRC", "unrouted", "gate", "result")
    rows = []
    failed = False
    for unit in units:
        try:
            figures = read_unit(build / unit)
        except (OSError, ValueError) as error:
            print(f"pnr: {error}", file=sys.stderr)
            rows.append((unit,) + ("-",) * (len(header) - 2) + ("FAIL",))
            failed = True
            continue
        corners = figures["corners"]
        passed = (figures["drc"] == 0 and figures["unrouted"] == 0 and figures["gate"] == "pass"
                  and all(min(corners[corner][:2]) >= 0 for corner in CORNERS))
        failed |= not passed
        tns = [min(corners[corner][2] for corner in CORNERS), min(corners[corner][3] for corner in CORNERS)]
        rows.append((unit,
                     f"{corners['WC'][0]:.1f}", f"{corners['WC'][1]:.1f}",
                     f"{corners['BC'][0]:.1f}", f"{corners['BC'][1]:.1f}",
                     f"{tns[0]:.1f}", f"{tns[1]:.1f}",
                     f"{figures['area']:.0f}", f"{figures['utilization']:.1f}",
                     f"{figures['instances']:.0f}", f"{figures['drc']:.0f}",
                     f"{figures['unrouted']:.0f}", figures["gate"], "pass" if passed else "FAIL"))
    widths = [max(len(row[column]) for row in [header] + rows) for column in range(len(header))]
    for row in [header] + rows:
        print("  ".join(cell.rjust(width) for cell, width in zip(row, widths)))
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
