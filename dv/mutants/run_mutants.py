#!/usr/bin/env python3
"""Run the one-line RTL faults of dv/mutants/mutants.txt (make mutants).

Each fault is applied to a copy of rtl/ and dv/ under <build>/<id>/ (never to the product): its
old text must occur exactly once in its file, else the target fails. The copy's simulator is
built by dv/run_tests.py and runs the fault's test (a top-level test-list line, or one unit
testbench run), with no known failures. A run that fails (TEST FAILED, a failed assertion or the
testbench's cycle watchdog) kills the fault; a pass is a survivor; a build error or a wall-clock
time-out is no kill. A fault whose verdict is "equivalent: <reason>" is not simulated: eqy
(Yosys equivalence checking, SymbiYosys engine) must prove the module of the fault's file, as
changed, equivalent to the product's at the module's default parameters; a failed, undecided or
timed-out proof fails the target. The target fails when a fault expected to be killed is not,
when a waived fault is killed (the waiver is stale), when more than two are waived, or when the
list does not hold 30 faults, half of them in control logic. Writes <build>/report.txt.
"""
import argparse
import concurrent.futures
import pathlib
import shutil
import subprocess
import sys
import time
import os

MAX_WAIVED = 2
COUNT = 30


def read_list(path):
    rows, errors = [], []
    for num, line in enumerate(pathlib.Path(path).read_text().splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        f = [x.strip() for x in line.split(" | ")]
        if len(f) != 7 or f[1] not in ("control", "data") or not all(f):
            errors.append(f"{path}:{num}: needs 7 fields (id | class | file | old | new | test "
                          "| verdict)")
            continue
        rows.append(dict(id=f[0], cls=f[1], file=f[2], old=f[3], new=f[4], test=f[5].split(),
                         verdict=f[6]))
    return rows, errors


# Build options of the copies: the model's code compiled without optimization (the faults'
# tests are short; compiling takes far longer than running); the model is the same. The
# generated C++ files are grouped as in make test (as many groups as C++ build jobs): compiled
# one by one, the several hundred files of a top-level model each parse the model's headers
# again, which took over twice the time of the grouped build, and the compiler cache (shared
# by the copies) saves little either way, since the model's root header changes with any fault.
VFLAGS = []
MAKE_VARS = ["OPT_FAST=-O0"]


EQY_TIMEOUT = 3600  # seconds for one equivalence proof
# Both designs are read as the product's file list, the fault's module as top, memories mapped
# to flops (the equivalence engine takes no memories). eqy cuts both at their matched signals
# into partitions (several thousand for a bank unit) and proves each by SAT-based temporal
# induction (Yosys sat, up to two steps): a partition passes only with its induction step
# proven; a failed base case or an undecided induction fails the proof. (The SymbiYosys
# strategy proves the same partitions but starts a solver process for each, about ten times
# the time.)
EQY_CONFIG = """[gold]
read_slang -D SYNTHESIS -f {gold} --top {top}
prep -top {top}
memory_map
opt_clean

[gate]
read_slang -D SYNTHESIS -f {gate} --top {top}
prep -top {top}
memory_map
opt_clean

[strategy sat]
use sat
depth 2
"""


def absolute_list(flist, root, out):
    """The file list with its rtl/ paths made absolute under root."""
    lines = []
    for line in pathlib.Path(flist).read_text().splitlines():
        for prefix in ("+incdir+", ""):
            if line.startswith(prefix + "rtl/"):
                line = prefix + str(root / line[len(prefix):])
                break
        lines.append(line)
    out.write_text("\n".join(lines) + "\n")


def prove_one(m, work, t0, jobs):
    """Equivalence proof of the changed module against the product's: (outcome, detail, s)."""
    if shutil.which("eqy") is None:
        return "error", "eqy not found", time.monotonic() - t0
    gold = work / "gold.f"
    gate = work / "gate.f"
    absolute_list("rtl/axl_l2c.f", pathlib.Path.cwd(), gold)
    absolute_list("rtl/axl_l2c.f", work, gate)
    top = pathlib.Path(m["file"]).stem
    cfg = work / "equiv.eqy"
    cfg.write_text(EQY_CONFIG.format(gold=gold, gate=gate, top=top))
    try:
        with open(work / "eqy.log", "w") as log:
            rc = subprocess.run(["eqy", "-j", str(jobs), "-f", cfg.name], cwd=work, stdout=log,
                                stderr=subprocess.STDOUT, timeout=EQY_TIMEOUT).returncode
    except subprocess.TimeoutExpired:
        return "time-out", f"eqy: no result within {EQY_TIMEOUT} s", time.monotonic() - t0
    text = (work / "eqy.log").read_text(errors="replace")
    secs = time.monotonic() - t0
    if rc == 0 and "Successfully proved designs equivalent" in text:
        return "proved", f"eqy: {top} proved equivalent", secs
    return "not proved", f"eqy exit {rc} (log {work / 'eqy.log'})", secs


def run_one(m, build, timeout, vjobs):
    """(outcome, detail, seconds): outcome killed, survived, proved, build error, time-out or
    error."""
    t0 = time.monotonic()
    work = build / m["id"]
    shutil.rmtree(work, ignore_errors=True)
    work.mkdir(parents=True)
    for folder in ("rtl", "dv"):
        shutil.copytree(folder, work / folder)
    src = work / m["file"]
    src.write_text(src.read_text().replace(m["old"], m["new"], 1))
    if m["verdict"].startswith("equivalent:"):
        return prove_one(m, work, t0, vjobs)
    (work / "known_fail.txt").write_text("# none: every failure of the fault's test counts\n")
    cmd = [sys.executable, "dv/run_tests.py", "--build", "build", "--known-fail",
           "known_fail.txt", "--jobs", str(vjobs), "--vjobs", str(vjobs), "--timeout", str(timeout)]
    cmd += [f"--vflag={v}" for v in VFLAGS] + [f"--make-var={v}" for v in MAKE_VARS]
    if m["test"][0] == "unit":
        folder, run = m["test"][1], m["test"][2]
        (work / "units").mkdir()
        (work / "units" / folder).symlink_to(pathlib.Path("..") / "dv" / "unit" / folder)
        (work / "tests.txt").write_text("# unit testbench only\n")
        cmd += ["--presets", "controller", "--testlist", "tests.txt", "--unit-dir", "units",
                "--only", f"unit/{folder}/{run}"]
        name = f"unit/{folder}/{run}"
    else:
        preset, test, seed = m["test"][:3]
        (work / "tests.txt").write_text(" ".join(m["test"]) + "\n")
        (work / "units").mkdir()
        cmd += ["--presets", preset, "--testlist", "tests.txt", "--unit-dir", "units"]
        name = f"{preset}/{test}/{seed}"
    with open(work / "run.log", "w") as log:
        rc = subprocess.run(cmd, cwd=work, stdout=log, stderr=subprocess.STDOUT).returncode
    text = (work / "run.log").read_text(errors="replace").splitlines()
    line = next((l for l in text if l.split()[:1] in (["PASSED"], ["FAILED"])
                 and l.split()[1:2] == [name]), None)
    secs = time.monotonic() - t0
    if line is None:
        return "error", f"no result line (exit {rc}, log {work / 'run.log'})", secs
    if line.startswith("PASSED"):
        return "survived", "test passed", secs
    reason = line.split(":", 1)[1].strip() if ":" in line else line
    if "build failed" in reason:
        return "build error", reason, secs
    if "no result within" in reason:
        return "time-out", reason, secs
    return "killed", reason, secs


def main():
    ap = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    ap.add_argument("--list", default="dv/mutants/mutants.txt")
    ap.add_argument("--build", default="build/mutants")
    ap.add_argument("--jobs", type=int, default=4, help="faults run at the same time")
    ap.add_argument("--vjobs", type=int, default=2)
    ap.add_argument("--timeout", type=int, default=600, help="seconds per simulation")
    ap.add_argument("--ids", nargs="*", help="run only these faults")
    args = ap.parse_args()
    rows, errors = read_list(args.list)
    if len(rows) != COUNT or sum(r["cls"] == "control" for r in rows) * 2 != COUNT:
        errors.append(f"{len(rows)} faults, {sum(r['cls'] == 'control' for r in rows)} in control "
                      f"logic: {COUNT} needed, half in control logic")
    waived = [r for r in rows if r["verdict"].startswith("waived:")]
    if len(waived) > MAX_WAIVED:
        errors.append(f"{len(waived)} waived, at most {MAX_WAIVED}")
    for r in rows:
        p = pathlib.Path(r["file"])
        n = p.read_text().count(r["old"]) if p.is_file() else 0
        if n != 1:
            errors.append(f"{r['id']}: old text found {n} times in {r['file']}: {r['old']}")
        if r["verdict"] != "kill" and not r["verdict"].startswith(("waived:", "equivalent:")):
            errors.append(f"{r['id']}: verdict must be 'kill', 'equivalent: <reason>' or "
                          "'waived: <reason>'")
    todo = [r for r in rows if not args.ids or r["id"] in args.ids]
    if errors:
        for e in errors:
            print(f"mutants: ERROR {e}")
        print("mutants: FAILED (the list cannot run)")
        return 1
    build = pathlib.Path(args.build).resolve()
    build.mkdir(parents=True, exist_ok=True)
    if shutil.which("ccache"):
        # The copies differ in one module: the C++ of every other module is compiled once.
        os.environ.update(OBJCACHE="ccache", CCACHE_DIR=str(build / "ccache"),
                          CCACHE_BASEDIR=str(build), CCACHE_NOHASHDIR="1",
                          CCACHE_SLOPPINESS="pch_defines,time_macros,include_file_mtime,"
                                            "include_file_ctime")
    results = {}
    # First one fault per simulator (preset or unit testbench run), then the rest: the later
    # builds find the unchanged modules' objects in the compiler cache.
    seen = set()
    first = []
    for r in todo:
        key = r["test"][0] if r["test"][0] != "unit" else " ".join(r["test"][:3])
        if key not in seen:
            seen.add(key)
            first.append(r)
    for batch in (first, [r for r in todo if r not in first]):
        with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as ex:
            futs = {ex.submit(run_one, r, build, args.timeout, args.vjobs): r for r in batch}
            for fut in concurrent.futures.as_completed(futs):
                r = futs[fut]
                results[r["id"]] = fut.result()
                print(f"mutant {r['id']} {results[r['id']][0]} ({results[r['id']][2]:.0f} s): "
                      f"{results[r['id']][1][:100]}", flush=True)
    bad = []
    out = ["# id class file test outcome detail"]
    for r in todo:
        outcome, detail, secs = results[r["id"]]
        want = {"kill": "killed", "equivalent": "proved"}.get(r["verdict"].split(":")[0],
                                                                  "survived")
        ok = outcome == want
        if not ok:
            bad.append(f"{r['id']} {outcome}" + (" (waived)" if want == "survived" else ""))
        out.append(f"{r['id']} {r['cls']} {r['file']} {' '.join(r['test'])} {outcome} "
                   f"{detail[:120]}")
    (build / "report.txt").write_text("\n".join(out) + "\n")
    killed = sum(results[r["id"]][0] == "killed" for r in todo)
    proved = sum(results[r["id"]][0] == "proved" for r in todo)
    print(f"mutants: {killed} of {len(todo)} killed, {proved} proved equivalent, "
          f"{len(waived)} waived; report {build / 'report.txt'}")
    if bad:
        print("mutants: FAILED: " + ", ".join(bad))
        return 1
    print("mutants: passed")
    return 0


if __name__ == "__main__":
    sys.exit(main())
