#!/usr/bin/env python3
"""Compare the Liberty models of the used cells with the PDK's Verilog models in Icarus.

The gate-level testbench replaces every standard cell with the logic of its Liberty
function, because Verilator cannot build the whole netlist with the PDK's models in the
memory and time at hand. This check applies every input combination to each cell used
(every pair of successive combinations for a flop) and fails on any output that differs.
"""
import argparse
import itertools
import re
import subprocess
import sys
from pathlib import Path


def read_ports(text):
    ports = {}
    for match in re.finditer(r"^module (\S+)\((.*?)\);(.*?)^endmodule", text, re.S | re.M):
        name, body = match.group(1), match.group(3)
        inputs = re.findall(r"^\s*input (\w+);", body, re.M)
        outputs = re.findall(r"^\s*output (\w+);", body, re.M)
        ports[name] = (inputs, outputs)
    return ports


def used_cells(report):
    return sorted(set(re.findall(r"^\s+\d+\s+(\w+_ASAP7_75t_R)\s*$", report, re.M)))


def cell_test(index, cell, inputs, outputs):
    clocked = "CLK" in inputs
    data = [name for name in inputs if name != "CLK"]
    lines = [f"  // {cell}"]
    for name in inputs:
        lines.append(f"  reg in{index}_{name};")
    for name in outputs:
        lines.append(f"  wire pdk{index}_{name}, lib{index}_{name};")
    for kind, module in (("pdk", cell), ("lib", cell + "_liberty")):
        pins = [f".{name}(in{index}_{name})" for name in inputs]
        pins += [f".{name}({kind}{index}_{name})" for name in outputs]
        lines.append(f"  {module} {kind}{index} ({', '.join(pins)});")
    compare = " || ".join(f"pdk{index}_{name} !== lib{index}_{name}" for name in outputs)
    shown = ", ".join(f"in{index}_{name}" for name in data) or "1'b0"
    check = f'    if ({compare}) begin errors = errors + 1; $display("{cell} differs at inputs %b", {{{shown}}}); end'
    lines.append("  initial begin")
    lines.append(f"    #{index * 10000 + 1};")
    combos = list(itertools.product((0, 1), repeat=len(data)))
    if clocked:
        lines.append(f"    in{index}_CLK = 0;")
        # inputs also change while the clock is high, so that a flop on the wrong edge differs
        sequence = [value for pair in itertools.product(combos, repeat=2) for value in pair]
        for combo, after in zip(sequence, sequence[1:] + sequence[:1]):
            assigns = " ".join(f"in{index}_{name} = {bit};" for name, bit in zip(data, combo))
            lines.append(f"    {assigns} #1 in{index}_CLK = 1; #1;")
            lines.append(check)
            assigns = " ".join(f"in{index}_{name} = {bit};" for name, bit in zip(data, after))
            lines.append(f"    {assigns} #1 in{index}_CLK = 0; #1;")
            lines.append(check)
    else:
        for combo in combos:
            assigns = " ".join(f"in{index}_{name} = {bit};" for name, bit in zip(data, combo))
            lines.append(f"    {assigns} #1;")
            lines.append(check)
    lines.append("    checked = checked + 1;")
    lines.append("  end")
    return lines


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--liberty-models", required=True)
    parser.add_argument("--report", required=True)
    parser.add_argument("--work", required=True)
    parser.add_argument("pdk_models", nargs="+")
    args = parser.parse_args()

    work = Path(args.work)
    work.mkdir(parents=True, exist_ok=True)
    text = Path(args.liberty_models).read_text()
    ports = read_ports(text)
    cells = used_cells(Path(args.report).read_text())
    missing = [cell for cell in cells if cell not in ports]
    if not cells or missing:
        sys.exit(f"cell check: no Liberty model for {missing or 'any cell'}")

    renamed = re.sub(r"^module (\S+)\(", r"module \1_liberty(", text, flags=re.M)
    (work / "cells_liberty.v").write_text(renamed)
    lines = ["`timescale 1ns / 1ps", "module tb_cells;", "  integer errors = 0;", "  integer checked = 0;"]
    for index, cell in enumerate(cells):
        lines += cell_test(index, cell, *ports[cell])
    lines += ["  initial begin",
              f"    #{len(cells) * 10000 + 5000};",
              f'    if (errors == 0 && checked == {len(cells)}) $display("cell check: pass, %0d cells", checked);',
              '    else $display("cell check: FAIL, %0d differences in %0d cells", errors, checked);',
              "    $finish;",
              "  end",
              "endmodule"]
    (work / "tb_cells.v").write_text("\n".join(lines) + "\n")

    subprocess.run(["iverilog", "-g2012", "-o", str(work / "tb_cells.vvp"), "-s", "tb_cells",
                    str(work / "tb_cells.v"), str(work / "cells_liberty.v"), *args.pdk_models],
                   check=True, stderr=subprocess.DEVNULL)
    result = subprocess.run(["vvp", "-n", str(work / "tb_cells.vvp")], capture_output=True, text=True)
    print(result.stdout, end="")
    if "cell check: pass" not in result.stdout:
        sys.exit(1)


if __name__ == "__main__":
    main()
