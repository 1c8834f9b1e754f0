#!/usr/bin/env python3
"""Summary of `make synth`: reads the OpenSTA summary written by syn/sta.tcl and the Yosys cell
statistics of the synthesis step, prints the worst setup slack per clock and path group, the
violating endpoints, the worst paths with start and end points, the worst hold slack and the
hold-violating endpoints at the slow and the fast corner (before hold repair), the cell and
macro counts (and, for a netlist with kept submodules, the cells, flops and macros of each), and
exits with status 1 when a report or a section of one is missing or cannot be parsed.
Timing violations are printed, not turned into a failing status (the README lists them).
"""
import argparse
import pathlib
import re
import sys

SECTIONS = ("clocks", "group_slack", "violations", "worst_paths", "crossings", "hold", "checks",
            "cells")
HOLD_CORNERS = ("WC", "BC")


class ReportError(Exception):
    """A report is missing, incomplete or has a line that does not parse."""


def read_sections(path):
    """Sections of the OpenSTA summary: name -> list of lines split into words."""
    p = pathlib.Path(path)
    if not p.is_file():
        raise ReportError(f"{path}: missing")
    sections = {}
    current = None
    ended = False
    for line in p.read_text().splitlines():
        if line.startswith("#SECTION "):
            current = line.split(None, 1)[1].strip()
            sections[current] = []
        elif line.strip() == "#END":
            ended = True
            current = None
        elif line.strip():
            if current is None:
                raise ReportError(f"{path}: line outside a section: {line!r}")
            sections[current].append(line.split())
    if not ended:
        raise ReportError(f"{path}: no #END line (the timing run stopped early)")
    for name in SECTIONS:
        if name not in sections:
            raise ReportError(f"{path}: section '{name}' missing")
    return sections


def number(word, what):
    try:
        return float(word)
    except ValueError as exc:
        raise ReportError(f"{what}: '{word}' is not a number") from exc


def yosys_cells(path):
    """Total cell count from the Yosys `stat` report of the synthesis step."""
    p = pathlib.Path(path)
    if not p.is_file():
        raise ReportError(f"{path}: missing")
    text = p.read_text()
    # "   123456 3.08E+04 cells" (count and area, recent Yosys), "   123456 cells" or
    # "Number of cells: 123456" (older)
    found = re.findall(r"^\s*(\d+)\s+(?:[0-9.eE+-]+\s+)?cells\s*$", text, re.M)
    found += re.findall(r"Number of cells:\s+(\d+)", text)
    if not found:
        raise ReportError(f"{path}: no cell count")
    area = re.findall(r"Chip area for (?:top )?module.*?:\s+([0-9.]+)", text)
    return int(found[-1]), (float(area[-1]) if area else None)


def yosys_hierarchy(path):
    """Per-module rows of a Yosys `stat` report of a netlist with kept submodules: (depth,
    instance path, cells with submodules, own cells, flops and macros with submodules), in the
    order of the report's design hierarchy. Empty when the netlist is flat."""
    text = pathlib.Path(path).read_text()
    if "=== design hierarchy ===" not in text:
        return []
    own = {}
    for block in re.split(r"^=== ", text, flags=re.M)[1:]:
        name = block.split(" ===", 1)[0].strip()
        if name == "design hierarchy":
            continue
        flops = macros = 0
        found = re.search(r"^\s*(\d+)\s+\S+\s+cells\s*$", block, re.M)
        if not found:
            raise ReportError(f"{path}: no cell count for module {name}")
        cells = int(found.group(1))
        for m in re.finditer(r"^\s*(\d+)\s+\S+\s+(\S+)\s*$", block, re.M):
            count, cell = int(m.group(1)), m.group(2)
            if cell.startswith(("DFF", "ASYNC_DFF", "SDF")):
                flops += count
            elif cell.startswith(("fakeram", "fakeregfile")):
                macros += count
        own[name] = (flops, macros, cells)
    hier = text.split("=== design hierarchy ===", 1)[1]
    rows = []
    for line in hier.splitlines():
        m = re.match(r"^(\s*)(\d+)\s+\S+(\s+)(\S+)\s*$", line)
        if not m:
            if rows and "Count including submodules" in line:
                break
            continue
        name = m.group(4)
        if name not in own:
            continue
        rows.append([len(m.group(3)), name])
    if not rows:
        raise ReportError(f"{path}: design hierarchy without module rows")
    # The first row is the top module (printed at the indentation of its children); a row's
    # submodules follow it, indented further.
    rows[0][0] = -1
    out = []
    for i, (depth, name) in enumerate(rows):
        flops, macros, cells = own[name]
        for depth2, name2 in rows[i + 1:]:
            if depth2 <= depth:
                break
            flops += own[name2][0]
            macros += own[name2][1]
            cells += own[name2][2]
        inst = name.split("$", 1)[1].split(".", 1)[1] if "$" in name else name
        out.append((depth, inst, cells, own[name][2], flops, macros))
    return out


def main():
    ap = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    ap.add_argument("--sta", required=True, help="summary written by syn/sta.tcl")
    ap.add_argument("--stat", required=True, help="Yosys synth_stat.txt of the flow")
    ap.add_argument("--paths", required=True, help="full path report (must exist)")
    args = ap.parse_args()

    try:
        sec = read_sections(args.sta)
        if not pathlib.Path(args.paths).is_file():
            raise ReportError(f"{args.paths}: missing")
        ycells, yarea = yosys_cells(args.stat)

        print("Clocks (period, ps):")
        if not sec["clocks"]:
            raise ReportError("no clock defined")
        for row in sec["clocks"]:
            if len(row) != 2:
                raise ReportError(f"clocks: bad line {row}")
            print(f"  {row[0]:<12} {number(row[1], 'clock period'):>10.1f}")

        print("Worst setup slack per path group (ps):")
        if not sec["group_slack"]:
            raise ReportError("group_slack: no path group")
        viol = {}
        for row in sec["violations"]:
            if len(row) != 2:
                raise ReportError(f"violations: bad line {row}")
            viol[row[0]] = int(number(row[1], "violation count"))
        clocks = {row[0] for row in sec["clocks"]}
        for row in sec["group_slack"]:
            if len(row) != 2:
                raise ReportError(f"group_slack: bad line {row}")
            group, slack = row
            if group in clocks and slack == "none":
                raise ReportError(f"clock group {group} has no constrained path")
            if slack == "none":
                print(f"  {group:<20} {'no paths':>10}")
                continue
            value = number(slack, f"slack of {group}")
            state = "MET" if value >= 0 else f"VIOLATED, {viol.get(group, '?')} endpoints"
            print(f"  {group:<20} {value:>10.1f}  {state}")

        print(f"Worst {len(sec['worst_paths'])} setup paths (slack ps, launch/capture clock, "
              "start point -> end point):")
        if not sec["worst_paths"]:
            raise ReportError("worst_paths: empty")
        for row in sec["worst_paths"]:
            if len(row) != 6:
                raise ReportError(f"worst_paths: bad line {row}")
            rank, slack, sclk, eclk, start, end = row
            print(f"  {int(number(rank, 'rank')):>2} {number(slack, 'slack'):>8.1f} "
                  f"{sclk}/{eclk}  {start} -> {end}")

        print("Paths between the clock domains (timed, outside the max-delay constraints, "
              "worst slack ps):")
        for row in sec["crossings"]:
            if len(row) != 5:
                raise ReportError(f"crossings: bad line {row}")
            timed = int(number(row[2], "count"))
            worst = "none" if row[4] == "none" else f"{number(row[4], 'slack'):.1f}"
            if timed and worst == "none":
                raise ReportError(f"crossings: {row[0]} -> {row[1]} timed without a slack")
            print(f"  {row[0]} -> {row[1]}: {timed} timed, "
                  f"{int(number(row[3], 'count'))} outside the handshake constraints, "
                  f"worst slack {worst}")

        print("Worst hold slack per corner (ps; ideal clocks, before the layout flow's hold "
              "repair):")
        hold = {}
        for row in sec["hold"]:
            if len(row) != 5 or row[1] == "none":
                raise ReportError(f"hold: bad line or no hold path {row}")
            hold[row[0]] = (number(row[1], "hold slack"), int(number(row[2], "count")),
                            row[3], row[4])
        for corner in HOLD_CORNERS:
            if corner not in hold:
                raise ReportError(f"hold: corner {corner} missing")
            slack, count, start, end = hold[corner]
            state = "MET" if slack >= 0 else f"VIOLATED, {count} endpoints"
            print(f"  {corner:<4} {slack:>10.1f}  {state}  {start} -> {end}")

        checks = {row[0]: row[1:] for row in sec["checks"]}
        if "unconstrained_endpoints" not in checks:
            raise ReportError("checks: unconstrained_endpoints missing")
        unconstrained = int(number(checks["unconstrained_endpoints"][0], "count"))
        print(f"Unconstrained endpoints: {unconstrained}")

        cells = {row[0]: row[1:] for row in sec["cells"] if row[0] in ("cells", "macros")}
        if "cells" not in cells or "macros" not in cells:
            raise ReportError("cells: cell or macro count missing")
        ncells = int(number(cells["cells"][0], "cell count"))
        nmacros = int(number(cells["macros"][0], "macro count"))
        print(f"Cells: {ncells} in the timed netlist ({ycells} in the Yosys statistics"
              + (f", area {yarea:.0f} um^2)" if yarea is not None else ")"))
        print(f"Macros: {nmacros}")
        for row in sec["cells"]:
            if row[0] == "macro":
                if len(row) != 3:
                    raise ReportError(f"cells: bad macro line {row}")
                print(f"  {row[1]:<22} {int(number(row[2], 'macro count')):>4}")
        hier = yosys_hierarchy(args.stat)
        if hier:
            print("Submodules (Yosys statistics): cells with submodules, own cells, flops and "
                  "macros with submodules")
            for depth, inst, ncell, nown, nflop, nmac in hier:
                pad = "  " * ((depth + 1) // 2)
                print(f"  {pad + inst:<36} {ncell:>8} {nown:>8} {nflop:>7} {nmac:>4}")
    except ReportError as err:
        print(f"synth report: FAILED: {err}")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
