#!/usr/bin/env python3
"""Synthesis summary of one top"""

import collections
import re
import sys

from netlist import NetlistError, leaf_cells, read_modules

SRAM_LIMIT_KBIT = 160
MACRO_NAME = re.compile(r"^(fakeram7?|fakeregfile)_(\d+)x(\d+)$")
CELL_ROW = re.compile(r"^\s*(\d+)\s+(\S+)\s+(\S+)\s*$")
AREA_LINE = re.compile(r"Chip area for (?:top )?module '\\?([^']+)': ([0-9.]+)")
SEQUENTIAL_LINE = re.compile(r"of which used for sequential elements: ([0-9.]+)")


def fail(message):
    print(f"synth report: {message}")
    sys.exit(1)


def read_stat(path, top):
    try:
        with open(path, encoding="utf-8") as stat_file:
            text = stat_file.read()
    except OSError as error:
        fail(f"cannot read {path}: {error}")

    # Find the cell table of the whole design
    # A netlist with kept hierarchy has a table per module and one for the
    # design hierarchy, whose second cell table counts the submodules in.
    header = re.search(r"^=== design hierarchy ===$", text, re.MULTILINE)
    if header is None:
        header = re.search(rf"^=== {re.escape(top)} ===$", text, re.MULTILINE)
    if header is None:
        fail(f"{path} has no statistics section for {top}")
    lines = text[header.end():].splitlines()
    start = next((i for i, line in enumerate(lines) if line.strip().endswith(" cells")), None)
    if start is None:
        fail(f"{path} has no cell table for {top}")

    # Read the cell rows up to the first blank line or the submodule list
    cells = {}
    cell_areas = {}
    for line in lines[start + 1:]:
        if not line.strip():
            break
        match = CELL_ROW.match(line)
        if match is None:
            fail(f"{path}: unparsed cell row '{line.strip()}'")
        if match.group(3) == "submodules":
            break
        cells[match.group(3)] = int(match.group(1))
        try:
            cell_areas[match.group(3)] = float(match.group(2))
        except ValueError:
            fail(f"{path}: unparsed cell area '{line.strip()}'")
    if not cells:
        fail(f"{path} lists no cells for {top}")

    # Read the total area of the top module
    # With kept hierarchy the top's area line comes twice, and the last one counts the submodules in.
    area_lines = [match for match in AREA_LINE.finditer(text) if match.group(1) == top]
    if not area_lines:
        fail(f"{path} has no chip area line for {top}")
    sequential = SEQUENTIAL_LINE.search(text[area_lines[-1].end():])
    if sequential is None:
        fail(f"{path} has no sequential area line for {top}")
    return cells, cell_areas, float(area_lines[-1].group(2)), float(sequential.group(1))


def read_netlist_macros(path, top):
    try:
        modules = read_modules(path)
        macros = collections.Counter(
            cell_type for _, cell_type, _ in leaf_cells(modules, top) if MACRO_NAME.match(cell_type))
    except NetlistError as error:
        fail(str(error))
    return dict(macros)


def main():
    if len(sys.argv) != 4:
        fail("usage: synth_report.py TOP SYNTH_STAT NETLIST")
    top, stat_path, netlist_path = sys.argv[1:]

    cells, cell_areas, area, sequential_area = read_stat(stat_path, top)
    netlist_macros = read_netlist_macros(netlist_path, top)

    # Check the netlist against the statistics
    stat_macros = {name: count for name, count in cells.items() if MACRO_NAME.match(name)}
    if stat_macros != netlist_macros:
        fail(f"macro counts differ: statistics {stat_macros}, netlist {netlist_macros}")

    macro_area = sum(cell_areas[name] for name in stat_macros)
    flops = sum(count for name, count in cells.items() if "DFF" in name)
    latches = sum(count for name, count in cells.items() if re.match(r"^D[HL]Lx", name))
    total_cells = sum(cells.values())

    # Sum macro capacity from the macro names
    macro_count = 0
    macro_bits = 0
    rows = []
    for name in sorted(netlist_macros):
        depth, width = (int(value) for value in MACRO_NAME.match(name).group(2, 3))
        count = netlist_macros[name]
        macro_count += count
        macro_bits += count * depth * width
        rows.append(f"  {name:<22} {count:>4} x {depth * width:>6} bits")

    limit_bits = SRAM_LIMIT_KBIT * 1024
    print(f"synth report: {top}")
    print(f"  cells                  {total_cells}")
    print(f"  cell area              {area:.1f} um2 (macros included)")
    print(f"  cell area              {area - macro_area:.1f} um2 (without macros)")
    print(f"  sequential area        {sequential_area:.1f} um2")
    print(f"  flip-flops             {flops}")
    print(f"  latches                {latches}")
    print(f"  SRAM macros            {macro_count}")
    for row in rows:
        print(row)
    print(f"  SRAM capacity          {macro_bits} bits ({macro_bits / 1024:.2f} Kbit)"
          f" against the limit of {SRAM_LIMIT_KBIT} Kbit")

    if macro_bits > limit_bits:
        fail(f"{top} exceeds the SRAM limit by {macro_bits - limit_bits} bits")


if __name__ == "__main__":
    main()
