#!/usr/bin/env python3
"""Line and branch coverage table of the RTL, per unit (rtl/ folder) and in total.

Reads the coverage data that verilator_coverage merged over every run (--merged), the run list
of dv/run_tests.py (--runs) and the exclusions (--exclusions: lines "<file> | <exact source
line, stripped> | <reason>"). A Verilator line point (t=line: statement blocks and case items)
covers the source lines of its range; a line counts as hit when a point covering it was hit in
any instance of any run. A branch point (t=branch: each arm of an if, ?: or case decision) is
one point per source position, hit when any instance of any run hit it. Files under rtl/ count,
except the behavioral models of the ASAP7 macros (rtl/common/asap7: simulation stand-ins of
the technology macros, not the product's logic). Fails (exit 1) when a unit or the total is
under the target, when a data line cannot be parsed, when a run's data file is missing, or when
an exclusion matches no source line or more than one.
"""
import argparse
import pathlib
import sys

SCOPE = "rtl/"
NOT_RTL = ("rtl/common/asap7/",)
KINDS = ("line", "branch")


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
    """[(file, line number, text, reason)]; errors for stale or ambiguous entries."""
    rows, errors = [], []
    for num, text in enumerate(pathlib.Path(path).read_text().splitlines(), 1):
        if not text.strip() or text.lstrip().startswith("#"):
            continue
        parts = [p.strip() for p in text.split(" | ")]
        if len(parts) != 3 or not all(parts):
            errors.append(f"{path}:{num}: needs '<file> | <source line> | <reason>'")
            continue
        f, src, reason = parts
        p = root / f
        lines = p.read_text().splitlines() if p.is_file() else []
        hits = [i for i, line in enumerate(lines, 1) if line.strip() == src]
        if len(hits) != 1:
            errors.append(f"{path}:{num}: '{src}' found {len(hits)} times in {f}")
            continue
        rows.append((f, hits[0], src, reason))
    return rows, errors


def unit_of(f):
    parts = f.split("/")
    return parts[1] if len(parts) > 2 else "(top)"


def main():
    ap = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    ap.add_argument("--merged", required=True)
    ap.add_argument("--runs", required=True)
    ap.add_argument("--exclusions", required=True)
    ap.add_argument("--out", required=True)
    ap.add_argument("--target", type=float, default=90.0, help="percent, lines and branches")
    args = ap.parse_args()
    root = pathlib.Path(".")
    errors = []

    runs = [l.split() for l in pathlib.Path(args.runs).read_text().splitlines()
            if l.strip() and not l.startswith("#")]
    for r in runs:
        if len(r) != 3 or not pathlib.Path(r[1]).is_file():
            errors.append(f"run {r[0]}: coverage data file missing ({' '.join(r[1:2])})")
    try:
        points, spans = parse_dat(args.merged)
    except (OSError, ValueError, KeyError) as err:  # an unparsed line fails the target
        print(f"coverage: FAILED, {err}")
        return 1
    if not points:
        errors.append(f"no RTL coverage points in {args.merged}")
    excl, excl_errors = read_exclusions(args.exclusions, root)
    errors += excl_errors
    excluded_at = {(f, n): reason for f, n, _, reason in excl}
    used = set()

    # Line hits per (file, line); branch points per position
    line_hit = {}
    branch = {}
    for key, count in points.items():
        f, l, _, _, kind = key
        if (f, l) in excluded_at:
            used.add((f, l))
            continue
        if kind == "line":
            for n in spans[key]:
                line_hit[(f, n)] = max(line_hit.get((f, n), 0), count)
        else:
            branch[key] = count
    for f, n, src, _ in excl:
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
    runs_text = [f"  {r[0]} ({r[2]})" for r in runs]
    pathlib.Path(args.out).write_text(table + "\n\n# runs\n" + "\n".join(runs_text)
                                      + "\n\n# not hit\n" + "\n".join(missed) + "\n")
    print(table)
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
