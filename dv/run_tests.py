#!/usr/bin/env python3
"""Build and run the Axial-L2C simulations for `make test`.

Builds one Verilator simulator of the top-level testbench per preset named in the test list,
and one per unit testbench (dv/unit/<unit>/tb_*.sv with dv/unit/<unit>/files.f, and again with
+define+AXL_<V> and files_<v>.f for each dv/unit/<unit>/files_<v>.f there), runs every
test-list line and every unit testbench in parallel, writes one log a run, prints one result a
run and ends with the line "N passed, N failed". A run passes only if its log has a
"TEST PASSED" line, no "TEST FAILED" line and the simulator exits with status 0. A run named in
the known-failure list still runs; if it fails it is reported as a known failure and not counted.
Exit status: 0 if no run failed and at least one ran, else 1.
"""
import argparse
import concurrent.futures as cf
import os
import pathlib
import subprocess
import sys
import time

# -Werror-USERERROR: an elaboration check ($error in a generate block) stops the build even
# though other warnings do not.
SIM_FLAGS = ["--binary", "--timing", "--assert", "-Wno-fatal", "-Werror-USERERROR",
             "--x-initial", "unique", "--x-assign", "unique", "-O1"]
TB_TOP = "axl_tb_top"


def read_lines(path):
    """Non-empty lines of a list file, comments (#) removed, split into words."""
    p = pathlib.Path(path)
    if not p.is_file():
        return []
    rows = []
    for line in p.read_text().splitlines():
        words = line.split("#", 1)[0].split()
        if words:
            rows.append(words)
    return rows


def run_logged(cmd, log, timeout=None):
    """Run cmd with stdout and stderr to log; return (exit status or None on time-out, seconds)."""
    start = time.monotonic()
    with open(log, "w") as f:
        f.write("# " + " ".join(cmd) + "\n")
        f.flush()
        try:
            rc = subprocess.run(cmd, stdout=f, stderr=subprocess.STDOUT, timeout=timeout).returncode
        except subprocess.TimeoutExpired:
            rc = None
    return rc, time.monotonic() - start


def verdict(rc, log, timeout):
    """(passed, reason) of a finished simulation run."""
    if rc is None:
        return False, f"no result within {timeout} s"
    lines = pathlib.Path(log).read_text(errors="replace").splitlines()
    failed = [l for l in lines if l.startswith("TEST FAILED")]
    passed = [l for l in lines if l.startswith("TEST PASSED")]
    if failed:
        return False, failed[-1]
    if not passed:
        return False, f"no TEST PASSED line (exit status {rc})"
    if rc != 0:
        return False, f"exit status {rc} after TEST PASSED"
    return True, ""


def main():
    ap = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    ap.add_argument("--rtl-f", default="rtl/axl_l2c.f")
    ap.add_argument("--dv-f", default="dv/dv.f")
    ap.add_argument("--testlist", default="dv/tests/testlist.txt")
    ap.add_argument("--known-fail", default="dv/tests/known_fail.txt")
    ap.add_argument("--unit-dir", default="dv/unit")
    ap.add_argument("--build", default="build")
    ap.add_argument("--presets", default="gateway controller midpoint")
    ap.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    ap.add_argument("--vjobs", type=int, default=4, help="C++ build jobs per simulator")
    ap.add_argument("--timeout", type=int, default=600, help="seconds per run")
    args = ap.parse_args()

    build = pathlib.Path(args.build)
    logs = build / "logs"
    logs.mkdir(parents=True, exist_ok=True)
    known = {row[0]: " ".join(row[1:]) or "listed as a known failure"
             for row in read_lines(args.known_fail)}
    presets = args.presets.split()

    # Builds: name -> (command, log, binary)
    builds = {}
    runs = []  # (run name, build name, arguments, log)
    results = {}  # run name -> (passed, reason, log)
    for row in read_lines(args.testlist):
        if len(row) < 3:
            name = " ".join(row)
            runs.append((name, None, [], None))
            results[name] = (False, "test list line needs <preset> <test> <seed>", None)
            continue
        preset, test, seed, plusargs = row[0], row[1], row[2], row[3:]
        name = f"{preset}/{test}/{seed}"
        if preset not in presets:
            runs.append((name, None, [], None))
            results[name] = (False, f"preset '{preset}' is not one of {presets}", None)
            continue
        bname = f"sim/{preset}"
        if bname not in builds:
            mdir = build / "sim" / preset
            cmd = (["verilator"] + SIM_FLAGS + ["-j", str(args.vjobs),
                   f'+define+AXL_PRESET="{preset}"', "-Irtl/common", "-f", args.rtl_f,
                   "-f", args.dv_f, "--top-module", TB_TOP, "--Mdir", str(mdir),
                   "-o", f"V{TB_TOP}"])
            builds[bname] = (cmd, logs / f"build_{preset}.log", mdir / f"V{TB_TOP}")
        run_args = [f"+TEST={test}", f"+SEED={seed}", "+verilator+rand+reset+2",
                    f"+verilator+seed+{seed}"] + plusargs
        runs.append((name, bname, run_args, logs / f"{preset}__{test}__{seed}.log"))

    unit_root = pathlib.Path(args.unit_dir)
    for udir in sorted(d for d in unit_root.glob("*") if d.is_dir()):
        flist = udir / "files.f"
        listed = {pathlib.Path(w).name for row in read_lines(flist) for w in row}
        # files_<variant>.f: every testbench again with +define+AXL_<VARIANT> and that list
        variants = [("", [])] + [
            ("_" + v.stem[len("files_"):],
             [f"+define+AXL_{v.stem[len('files_'):].upper()}", "-f", str(v)])
            for v in sorted(udir.glob("files_*.f"))]
        for tb in sorted(udir.glob("tb_*.sv")):
            for suffix, extra in variants:
                name = f"unit/{udir.name}/{tb.stem}{suffix}"
                mdir = build / "unit" / udir.name / (tb.stem + suffix)
                cmd = (["verilator"] + SIM_FLAGS + ["-j", str(args.vjobs), "-Irtl/common"]
                       + extra + (["-f", str(flist)] if flist.is_file() else [])
                       + ([] if tb.name in listed else [str(tb)])
                       + ["--top-module", tb.stem, "--Mdir", str(mdir), "-o", f"V{tb.stem}"])
                builds[name] = (cmd, logs / f"build_unit_{udir.name}_{tb.stem}{suffix}.log",
                                mdir / f"V{tb.stem}")
                runs.append((name, name, ["+SEED=1", "+verilator+rand+reset+2",
                                          "+verilator+seed+1"],
                             logs / f"unit__{udir.name}__{tb.stem}{suffix}.log"))

    def do_run(name, bname, run_args, log):
        rc, secs = run_logged([str(builds[bname][2])] + run_args, log, args.timeout)
        ok, why = verdict(rc, log, args.timeout)
        return name, ok, why, log, secs

    build_pool = cf.ThreadPoolExecutor(max_workers=max(1, args.jobs // max(1, args.vjobs)))
    run_pool = cf.ThreadPoolExecutor(max_workers=max(1, args.jobs))
    for _, _, binary in builds.values():
        binary.parent.mkdir(parents=True, exist_ok=True)
    bfut = {build_pool.submit(run_logged, c, l): b for b, (c, l, _) in builds.items()}
    rfut = []
    for f in cf.as_completed(bfut):
        bname = bfut[f]
        rc, secs = f.result()
        blog = builds[bname][1]
        ok = rc == 0 and builds[bname][2].is_file()
        print(f"{'built' if ok else 'BUILD FAILED'}  {bname} ({secs:.0f} s, log {blog})",
              flush=True)
        for name, b, run_args, log in runs:
            if b != bname:
                continue
            if ok:
                rfut.append(run_pool.submit(do_run, name, b, run_args, log))
            else:
                results[name] = (False, "build failed", blog)
    for f in cf.as_completed(rfut):
        name, ok, why, log, secs = f.result()
        results[name] = (ok, why, log)
    build_pool.shutdown()
    run_pool.shutdown()

    n_pass = n_fail = n_known = 0
    for name, _, _, _ in runs:
        ok, why, log = results[name]
        test = name.split("/")[1] if not name.startswith("unit/") else name
        kreason = known.get(name, known.get(test))
        if ok:
            n_pass += 1
            note = " (listed as a known failure)" if kreason is not None else ""
            print(f"PASSED        {name}{note}")
        elif kreason is not None:
            n_known += 1
            print(f"KNOWN FAILURE {name}: {kreason} [{why}" + (f"; log {log}]" if log else "]"))
        else:
            n_fail += 1
            print(f"FAILED        {name}: {why}" + (f" (log {log})" if log else ""))
    if not runs:
        print("no test ran: the test list and the unit folders are empty or missing")
    if n_known:
        print(f"{n_known} known failures (not counted)")
    print(f"{n_pass} passed, {n_fail} failed")
    return 0 if runs and n_fail == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
