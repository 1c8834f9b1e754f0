#!/usr/bin/env python3
"""Line and branch coverage table of the RTL, per unit (rtl/ folder) and in total.

Reads the coverage data that verilator_coverage merged over every run (--merged), the run list
of dv/run_tests.py (--runs: run, data file, verdict passed, failed or known) and the exclusions
(--exclusions: lines "<file> | <exact source line, stripped> | <reason>"; a function's header
line stands for the whole function; the reason starts with its kind, "unreachable:",
"assertion-only:" or "defensive default:"). A Verilator line point (t=line: statement blocks
and case items) covers the source lines of its range; a line counts as hit when a point covering
it was hit in any instance of any run. A branch point (t=branch: each arm of an if, ?: or case
decision) is one point per source position, hit when any instance of any run hit it. Files
under rtl/ count, except the behavioral models of the ASAP7 macros (rtl/common/asap7: simulation stand-ins of
the technology macros, not the product's logic). Fails (exit 1) when a unit or the total is
under the target, when a data line cannot be parsed, when a run's data file is missing, when
an exclusion matches no source line or more than one or covers no point, or when code excluded
as unreachable or as a defensive default was executed by a run.

Runs that end early (a failed assertion, $fatal, the runner's time-out) still write their data
(the testbench's simulation loop writes it on every exit) and are merged like any other: the
code they ran was run. A run listed as a known failure that left no data file (a crash) is not
merged and is named in the report; any other run without its data file fails the target.
With --merge-list the script only prints the data files to merge, one a line, and fails on a
missing one that is not a known failure's.
"""
import argparse
import pathlib
import sys

SCOPE = "rtl/"
NOT_RTL = ("rtl/common/asap7/",)
KINDS = ("line", "branch")
# The allowed kinds of exclusion: code no run of a shipped configuration can execute, code that
# exists only for assertions, and a defensive default proved unreachable. Code excluded as
# unreachable or as a defensive default that a run did execute fails the target.
REASONS = ("unreachable:", "assertion-only:", "defensive default:")
NEVER_RUN = ("unreachable:", "defensive default:")


def parse_dat(path):
    """{(file, line, col, comment, kind): count, ...} and the line ranges of the line points."""
    points = {}
    spans = {}
    for num, text in enumerate(pathlib.Path(path).read_text(errors="replace").splitlines(), 1):
        if not text.strip() or text.startswith("#"):
            continue
        if not text.startswith("C '") or text.count("'") != 2:
            raise ValueError(f"{path}:{num}: unparsed line: {text[:80]}")
        body, count = text[3:].rsplit("' ", 1)
        if not count.strip().isdigit():
            raise ValueError(f"{path}:{num}: unparsed count: {text[:80]}")
        keys = {}
        for field in body.split("\x01"):
            if field:
                if "\x02" not in field:
                    raise ValueError(f"{path}:{num}: unparsed field: {field[:40]}")
                k, v = field.split("\x02", 1)
                keys[k] = v
        f = keys.get("f", "")
        kind = keys.get("t", "")
        if not f.startswith(SCOPE) or f.startswith(NOT_RTL) or kind not in KINDS:
            continue
        key = (f, int(keys["l"]), int(keys.get("n", 0)), keys.get("o", ""), kind)
        points[key] = points.get(key, 0) + int(count)
        if kind == "line":
            # S: the source lines of the block, "a", "a-b" or a comma-separated list of them
            lines = set()
            for part in keys.get("S", keys["l"]).split(","):
                lo, _, hi = part.partition("-")
                lines.update(range(int(lo), int(hi or lo) + 1))
            spans[key] = spans.get(key, set()) | lines
    return points, spans


def read_exclusions(path, root):
    """[(file, first line, last line, text, reason)]; errors for stale or ambiguous entries.
    An entry names one source line; an entry naming a function's header line covers the whole
    function, through its endfunction."""
    rows, errors = [], []
    for num, text in enumerate(pathlib.Path(path).read_text().splitlines(), 1):
        if not text.strip() or text.lstrip().startswith("#"):
            continue
        parts = [p.strip() for p in text.split(" | ")]
        if len(parts) != 3 or not all(parts):
            errors.append(f"{path}:{num}: needs '<file> | <source line> | <reason>'")
            continue
        f, src, reason = parts
        if not reason.startswith(REASONS):
            errors.append(f"{path}:{num}: the reason must start with one of {', '.join(REASONS)}")
            continue
        p = root / f
        lines = p.read_text().splitlines() if p.is_file() else []
        hits = [i for i, line in enumerate(lines, 1) if line.strip() == src]
        if len(hits) != 1:
            errors.append(f"{path}:{num}: '{src}' found {len(hits)} times in {f}")
            continue
        last = hits[0]
        if src.startswith("function "):
            ends = [i for i, line in enumerate(lines, 1)
                    if i > hits[0] and line.strip().startswith("endfunction")]
            if not ends:
                errors.append(f"{path}:{num}: no endfunction after '{src}' in {f}")
                continue
            last = ends[0]
        rows.append((f, hits[0], last, src, reason))
    return rows, errors


def read_runs(path):
    """[(run, data file, verdict)] of the run list; errors for malformed lines."""
    rows, errors = [], []
    for num, line in enumerate(pathlib.Path(path).read_text().splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        r = line.split()
        if len(r) != 3 or r[2] not in ("passed", "failed", "known"):
            errors.append(f"{path}:{num}: unparsed run line: {line[:80]}")
            continue
        rows.append(tuple(r))
    return rows, errors


def merge_list(path):
    """Print the data files to merge; 1 when one is missing (not a known failure's) or none."""
    rows, errors = read_runs(path)
    files = []
    for run, dat, verdict in rows:
        if pathlib.Path(dat).is_file():
            files.append(dat)
        elif verdict != "known":
            errors.append(f"run {run} ({verdict}): coverage data file missing ({dat})")
    if not files:
        errors.append(f"no coverage data file in {path}")
    for e in errors:
        print(f"coverage: ERROR {e}", file=sys.stderr)
    if errors:
        return 1
    print("\n".join(files))
    return 0


def unit_of(f):
    parts = f.split("/")
    return parts[1] if len(parts) > 2 else "(top)"


def main():
    ap = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    ap.add_argument("--merged")
    ap.add_argument("--runs", required=True)
    ap.add_argument("--exclusions")
    ap.add_argument("--out")
    ap.add_argument("--target", type=float, default=90.0, help="percent, lines and branches")
    ap.add_argument("--merge-list", action="store_true",
                    help="print the data files of --runs to merge and exit")
    args = ap.parse_args()
    if args.merge_list:
        return merge_list(args.runs)
    if not (args.merged and args.exclusions and args.out):
        ap.error("--merged, --exclusions and --out are needed for the report")
    root = pathlib.Path(".")
    errors = []

    runs, errors = read_runs(args.runs)
    # Known failures without data (not merged) are named; any other missing file fails.
    unmerged = [r for r in runs if not pathlib.Path(r[1]).is_file()]
    for r in unmerged:
        if r[2] != "known":
            errors.append(f"run {r[0]}: coverage data file missing ({r[1]})")
    runs = [r for r in runs if r not in unmerged]
    try:
        points, spans = parse_dat(args.merged)
    except (OSError, ValueError, KeyError) as err:  # an unparsed line fails the target
        print(f"coverage: FAILED, {err}")
        return 1
    if not points:
        errors.append(f"no RTL coverage points in {args.merged}")
    excl, excl_errors = read_exclusions(args.exclusions, root)
    errors += excl_errors
    excluded_at = {}  # (file, line) -> the exclusion's first line
    for f, first, last, _, _ in excl:
        for n in range(first, last + 1):
            excluded_at[(f, n)] = first
    used = set()
    never_run = {(f, first): reason.split(":")[0] for f, first, _, _, reason in excl
                 if reason.startswith(NEVER_RUN)}

    # Line hits per (file, line); branch points per position
    line_hit = {}
    branch = {}
    for key, count in points.items():
        f, l, _, _, kind = key
        if (f, l) in excluded_at:
            first = excluded_at[(f, l)]
            used.add((f, first))
            if count and (f, first) in never_run:
                errors.append(f"{f}:{l}: excluded as '{never_run[(f, first)]}' but executed "
                              f"{count} times")
            continue
        if kind == "line":
            for n in spans[key]:
                line_hit[(f, n)] = max(line_hit.get((f, n), 0), count)
        else:
            branch[key] = count
    for f, n, _, src, _ in excl:
        if (f, n) not in used:
            errors.append(f"exclusion '{src}' ({f}) covers no coverage point")

    units = {}
    for (f, _), count in line_hit.items():
        u = units.setdefault(unit_of(f), [0, 0, 0, 0])
        u[0] += 1
        u[1] += 1 if count else 0
    for (f, *_), count in branch.items():
        u = units.setdefault(unit_of(f), [0, 0, 0, 0])
        u[2] += 1
        u[3] += 1 if count else 0

    def pct(hit, total):
        return 100.0 * hit / total if total else 100.0

    out = []
    kinds = {}
    for r in runs:
        k = "unit" if r[0].startswith("unit/") else r[0].split("/")[0]
        kinds[k] = kinds.get(k, 0) + 1
    out.append(f"# Line and branch coverage of {SCOPE} (without {', '.join(NOT_RTL)}), merged "
               f"over {len(runs)} runs: "
               + ", ".join(f"{n} {k}" for k, n in sorted(kinds.items())))
    out.append(f"# {len(excl)} exclusions ({args.exclusions}); target {args.target:.0f}% of "
               f"lines and of branches per unit and in total")
    out.append(f"{'unit':<8} {'lines':>15} {'line %':>7} {'branches':>15} {'branch %':>8}  state")
    tot = [0, 0, 0, 0]
    failed = []
    for name in sorted(units):
        lt, lh, bt, bh = units[name]
        tot = [a + b for a, b in zip(tot, units[name])]
        ok = pct(lh, lt) >= args.target and pct(bh, bt) >= args.target
        if not ok:
            failed.append(f"{name} {pct(lh, lt):.1f}% lines, {pct(bh, bt):.1f}% branches")
        out.append(f"{name:<8} {f'{lh}/{lt}':>15} {pct(lh, lt):>6.1f}% {f'{bh}/{bt}':>15} "
                   f"{pct(bh, bt):>7.1f}%  {'met' if ok else 'UNDER TARGET'}")
    ok = pct(tot[1], tot[0]) >= args.target and pct(tot[3], tot[2]) >= args.target
    if not ok:
        failed.append(f"total {pct(tot[1], tot[0]):.1f}% lines, {pct(tot[3], tot[2]):.1f}% "
                      "branches")
    out.append(f"{'total':<8} {f'{tot[1]}/{tot[0]}':>15} {pct(tot[1], tot[0]):>6.1f}% "
               f"{f'{tot[3]}/{tot[2]}':>15} {pct(tot[3], tot[2]):>7.1f}%  "
               f"{'met' if ok else 'UNDER TARGET'}")
    table = "\n".join(out)

    # Points never hit, for the report file
    missed = [f"line   {f}:{n}" for (f, n), c in sorted(line_hit.items()) if not c]
    missed += [f"branch {f}:{l} col {c} {o}" for (f, l, c, o, _), cnt in sorted(branch.items())
               if not cnt]
    verdicts = {}
    for r in runs:
        verdicts[r[2]] = verdicts.get(r[2], 0) + 1
    runs_text = [f"  {r[0]} ({r[2]})" for r in runs]
    unmerged_text = [f"  {r[0]} ({r[2]}, no data file {r[1]})" for r in unmerged]
    excl_text = [f"  {f}:{n}" + (f"-{m}" if m != n else "") + f": {src} -- {reason}"
                 for f, n, m, src, reason in excl]
    summary = (f"# runs merged: {len(runs)} ("
               + ", ".join(f"{n} {v}" for v, n in sorted(verdicts.items()))
               + f"; known failures merge the code they ran); not merged: {len(unmerged)}")
    pathlib.Path(args.out).write_text(
        table + "\n" + summary + "\n\n# runs merged (verdict)\n" + "\n".join(runs_text)
        + "\n\n# runs not merged (known failures without a data file)\n"
        + ("\n".join(unmerged_text) or "  none") + "\n\n# exclusions\n"
        + ("\n".join(excl_text) or "  none") + "\n\n# not hit\n" + "\n".join(missed) + "\n")
    print(table)
    print(summary)
    for line in unmerged_text:
        print(f"coverage: not merged:{line}")
    print(f"coverage: report {args.out} (runs and points not hit)")
    for e in errors:
        print(f"coverage: ERROR {e}")
    if failed:
        print("coverage: under target: " + "; ".join(failed))
    if errors or failed:
        print("coverage: FAILED")
        return 1
    print("coverage: passed")
    return 0


if __name__ == "__main__":
    sys.exit(main())
