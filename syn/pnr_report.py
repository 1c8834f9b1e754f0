#!/usr/bin/env python3
"""Summary of `make pnr`: reads the OpenROAD flow's own reports of each layout and prints its
figures, then exits with status 1 when a layout fails the sign-off criteria or a report, a
figure or a report section is missing or cannot be parsed.

Per layout (--layout NAME REPORTS_DIR LOG_DIR, from the flow's settings):
  LOG_DIR/6_report.json     metrics of the final report step: cell count, area, utilization,
                            worst setup and hold slack over all corners
  LOG_DIR/5_2_route.json    metrics of the detailed router: DRC violations, routed nets
  LOG_DIR/5_2_route.log     the detailed router's log: its final violation count
  REPORTS_DIR/5_route_drc.rpt  the router's violation list (empty when there are none)
  REPORTS_DIR/6_finish.rpt  the final timing report: the worst setup path (report_checks
                            -path_delay max) and the worst hold path (-path_delay min) over the
                            slow (WC) and fast (BC) corners, with start point, end point,
                            corner and slack
  REPORTS_DIR/6_corners.rpt per corner (written by syn/pnr_corners.tcl after the final report):
                            worst setup and hold slack, violating endpoints, worst path
Criteria: every net routed, no DRC violation, no negative setup or hold slack and no violating
endpoint, over both corners and at each of the slow (WC) and fast (BC) corners.
`--cells SYNTH_STAT` prints the cell count of a Yosys statistics report instead.
"""
import argparse
import json
import pathlib
import re
import sys


class ReportError(Exception):
    """A report is missing, incomplete or has a line that does not parse."""


def read_text(path):
    p = pathlib.Path(path)
    if not p.is_file():
        raise ReportError(f"{path}: missing")
    return p.read_text(errors="replace")


def synth_cells(path):
    """Total cell count of a Yosys `stat` report (the flow's synth_stat.txt)."""
    text = read_text(path)
    found = re.findall(r"^\s*(\d+)\s+(?:[0-9.eE+-]+\s+)?cells\s*$", text, re.M)
    found += re.findall(r"Number of cells:\s+(\d+)", text)
    if not found:
        raise ReportError(f"{path}: no cell count")
    return int(found[-1])


def metrics(path, keys):
    """Values of the named keys of a metrics file of the flow (JSON)."""
    text = read_text(path)
    try:
        data = json.loads(text)
    except json.JSONDecodeError as exc:
        raise ReportError(f"{path}: not JSON ({exc})") from exc
    values = {}
    for key in keys:
        if key not in data:
            raise ReportError(f"{path}: no metric {key}")
        value = data[key]
        if not isinstance(value, (int, float)):
            raise ReportError(f"{path}: metric {key} is not a number ({value!r})")
        values[key] = value
    return values


def report_section(text, title, path):
    """Lines of one section of a flow report (a '====' line, the title, a '----' line)."""
    lines = text.splitlines()
    for i, line in enumerate(lines):
        if line.strip() == title and i + 1 < len(lines) and lines[i + 1].startswith("-----"):
            body = []
            for rest in lines[i + 2:]:
                if rest.startswith("====="):
                    break
                body.append(rest)
            return body
    raise ReportError(f"{path}: section '{title}' missing")


def worst_path(text, title, path):
    """(slack, start point, end point, corner) of the worst path of a report_checks section
    (the section holds the worst path of each path group)."""
    body = report_section(text, title, path)
    paths = []
    for line in body:
        m = re.match(r"\s*Startpoint:\s+(\S+)", line)
        if m:
            paths.append(dict(start=m.group(1), end=None, corner="-", slack=None))
            continue
        if not paths:
            continue
        m = re.match(r"\s*Endpoint:\s+(\S+)", line)
        if m and paths[-1]["end"] is None:
            paths[-1]["end"] = m.group(1)
        m = re.match(r"\s*Corner:\s+(\S+)", line)
        if m:
            paths[-1]["corner"] = m.group(1)
        m = re.match(r"\s*(-?[0-9.]+)\s+slack \((MET|VIOLATED)\)", line)
        if m and paths[-1]["slack"] is None:
            paths[-1]["slack"] = float(m.group(1))
    if not paths:
        raise ReportError(f"{path}: section '{title}' has no path")
    for p in paths:
        if p["end"] is None or p["slack"] is None:
            raise ReportError(f"{path}: section '{title}': a path without end point or slack")
    worst = min(paths, key=lambda p: p["slack"])
    return worst["slack"], worst["start"], worst["end"], worst["corner"]


def report_count(text, title, pattern, path):
    """The number of a one-line section of the final report ('<what> count N')."""
    for line in report_section(text, title, path):
        m = re.match(pattern, line.strip())
        if m:
            return int(m.group(1))
    raise ReportError(f"{path}: section '{title}' has no count")


CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")


def corner_timing(path):
    """{(corner, check): (slack, violating endpoints, start point, end point)} of the per-corner
    report; every corner of CORNERS must have a setup and a hold line with a slack."""
    lines = read_text(path).splitlines()
    if "#SECTION corners" not in [line.strip() for line in lines]:
        raise ReportError(f"{path}: section 'corners' missing")
    if lines[-1:] != ["#END"]:
        raise ReportError(f"{path}: no #END line (the report stopped early)")
    found = {}
    for line in lines:
        if line.startswith("#") or not line.strip():
            continue
        words = line.split()
        if len(words) != 6 or words[1] not in CHECKS:
            raise ReportError(f"{path}: bad line {line!r}")
        corner, check, slack, count, start, end = words
        if slack == "none":
            raise ReportError(f"{path}: no constrained {check} path at corner {corner}")
        try:
            found[(corner, check)] = (float(slack), int(count), start, end)
        except ValueError as exc:
            raise ReportError(f"{path}: bad line {line!r}") from exc
    for corner in CORNERS:
        for check in CHECKS:
            if (corner, check) not in found:
                raise ReportError(f"{path}: no {check} line for corner {corner}")
    return found


def router_violations(log_path, drc_path):
    """Final DRC violation count of the detailed router, from its log and its violation list."""
    log = read_text(log_path)
    counts = re.findall(r"Number of violations = (\d+)", log)
    if not counts:
        raise ReportError(f"{log_path}: no 'Number of violations' line (router did not finish)")
    drc = read_text(drc_path)
    listed = len(re.findall(r"^\s*violation type:", drc, re.M))
    return int(counts[-1]), listed


def layout(name, rep, log):
    """Figures of one layout and the list of failed criteria."""
    rep = pathlib.Path(rep)
    log = pathlib.Path(log)
    fin_keys = ["finish__design__instance__count", "finish__design__instance__count__stdcell",
                "finish__design__instance__count__macros", "finish__design__instance__area",
                "finish__design__instance__utilization", "finish__design__core__area",
                "finish__design__die__area", "finish__timing__setup__ws",
                "finish__timing__hold__ws", "finish__timing__setup__tns",
                "finish__timing__hold__tns"]
    fin = metrics(log / "6_report.json", fin_keys)
    drt = metrics(log / "5_2_route.json", ["detailedroute__route__net",
                                           "detailedroute__route__drc_errors"])
    drc_log, drc_listed = router_violations(log / "5_2_route.log", rep / "5_route_drc.rpt")
    text = read_text(rep / "6_finish.rpt")
    setup = worst_path(text, "finish report_checks -path_delay max", rep / "6_finish.rpt")
    hold = worst_path(text, "finish report_checks -path_delay min", rep / "6_finish.rpt")
    corners = corner_timing(rep / "6_corners.rpt")
    unrouted = re.findall(r"(\d+) unrouted net", read_text(log / "5_2_route.log"))
    counts = {}
    for what in ("setup", "hold", "max slew", "max fanout", "max cap"):
        title = f"finish {what.replace(' ', '_')}_violation_count"
        counts[what] = report_count(text, title, rf"{what} violation count (\d+)$",
                                    rep / "6_finish.rpt")
    fig = dict(name=name, fin=fin, drt=drt, drc_log=drc_log, drc_listed=drc_listed,
               setup=setup, hold=hold, counts=counts, corners=corners)
    failed = []
    drc = max(int(drt["detailedroute__route__drc_errors"]), drc_log, drc_listed)
    if drc:
        failed.append(f"{drc} router DRC violations")
    if unrouted and int(unrouted[-1]):
        failed.append(f"{unrouted[-1]} unrouted nets")
    if fin["finish__timing__setup__ws"] < 0:
        failed.append(f"setup slack {fin['finish__timing__setup__ws']:.1f} ps")
    if fin["finish__timing__hold__ws"] < 0:
        failed.append(f"hold slack {fin['finish__timing__hold__ws']:.1f} ps")
    if setup[0] < 0 or hold[0] < 0:
        failed.append("negative slack on the worst reported path")
    if counts["setup"] or counts["hold"]:
        failed.append(f"{counts['setup']} setup and {counts['hold']} hold violating endpoints")
    for corner in CORNERS:
        for check in CHECKS:
            slack, count = corners[(corner, check)][:2]
            if slack < 0 or count:
                failed.append(f"{check} at {corner}: {slack:.1f} ps, {count} violating endpoints")
    return fig, failed


def main():
    ap = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    ap.add_argument("--cells", help="print the cell count of this Yosys statistics report")
    ap.add_argument("--layout", nargs=3, action="append", default=[],
                    metavar=("NAME", "REPORTS_DIR", "LOG_DIR"))
    args = ap.parse_args()
    try:
        if args.cells:
            print(synth_cells(args.cells))
            return 0
        if not args.layout:
            raise ReportError("no layout given")
        all_failed = []
        for name, rep, log in args.layout:
            fig, failed = layout(name, rep, log)
            fin = fig["fin"]
            print(f"Layout {name}:")
            print(f"  cells {int(fin['finish__design__instance__count'])} "
                  f"({int(fin['finish__design__instance__count__stdcell'])} standard cells, "
                  f"{int(fin['finish__design__instance__count__macros'])} RAM macros)")
            print(f"  cell area {fin['finish__design__instance__area']:.1f} um2, core "
                  f"{fin['finish__design__core__area']:.1f} um2, die "
                  f"{fin['finish__design__die__area']:.1f} um2, utilization "
                  f"{100 * fin['finish__design__instance__utilization']:.1f}%")
            print(f"  routed nets {int(fig['drt']['detailedroute__route__net'])}, router DRC "
                  f"violations {int(fig['drt']['detailedroute__route__drc_errors'])} (log "
                  f"{fig['drc_log']}, listed {fig['drc_listed']})")
            for kind, key, path in (("setup", "setup", fig["setup"]),
                                    ("hold", "hold", fig["hold"])):
                print(f"  worst {kind} slack {fin[f'finish__timing__{key}__ws']:.1f} ps (total "
                      f"negative {fin[f'finish__timing__{key}__tns']:.1f} ps); worst path at "
                      f"corner {path[3]}: {path[0]:.1f} ps, {path[1]} -> {path[2]}")
            for corner in CORNERS:
                for check in CHECKS:
                    slack, count, start, end = fig["corners"][(corner, check)]
                    print(f"  corner {corner} {check}: worst slack {slack:.1f} ps, {count} "
                          f"violating endpoints; {start} -> {end}")
            c = fig["counts"]
            print(f"  violating endpoints: setup {c['setup']}, hold {c['hold']}; electrical "
                  f"violations: slew {c['max slew']}, capacitance {c['max cap']}, fanout "
                  f"{c['max fanout']}")
            state = "PASSED" if not failed else "FAILED: " + "; ".join(failed)
            print(f"  {state}")
            all_failed += [f"{name}: {f}" for f in failed]
    except ReportError as err:
        print(f"pnr: FAILED, {err}")
        return 1
    if all_failed:
        print("pnr: FAILED, " + "; ".join(all_failed))
        return 1
    print(f"pnr: passed ({len(args.layout)} layouts)")
    return 0


if __name__ == "__main__":
    sys.exit(main())
