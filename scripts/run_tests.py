#!/usr/bin/env python3
# =============================================================================
# run_tests.py
# Builds and runs the self-checking Verilator tests
# =============================================================================
import argparse
import concurrent.futures
import os
import pathlib
import re
import shutil
import subprocess
import sys
import time

ROOT = pathlib.Path(__file__).resolve().parent.parent
BUILD = ROOT / "build" / "test"
VERILATOR_FLAGS = [
    "--binary", "--timing", "--assert", "-O2",
    "--x-assign", "unique", "--x-initial", "unique",
    "-Wno-fatal", "-Wno-lint", "-Wno-style",
    "--error-limit", "20",
]
COVERAGE_FLAGS = ["--coverage-line", "--coverage-user", "dv/coverage.vlt"]


def test_dirs(list_name):
    dirs = sorted((ROOT / "dv" / "unit").glob("*/" + list_name))
    dirs += sorted((ROOT / "dv" / "top").glob(list_name))
    dirs += sorted((ROOT / "dv" / "top").glob("*/" + list_name))
    return [d.parent for d in dirs]


def read_list(path):
    tests = []
    for line in path.read_text().splitlines():
        line = line.split("#", 1)[0].strip()
        if line:
            name, *args = line.split()
            tests.append((name, args))
    return tests


def read_known():
    known = {}
    path = ROOT / "dv" / "known_failures.list"
    if path.exists():
        for line in path.read_text().splitlines():
            line = line.strip()
            if line and not line.startswith("#"):
                name, _, reason = line.partition(" ")
                known[name] = reason.strip()
    return known


def build(tdir, jobs, coverage):
    name = tdir.name
    out = BUILD / name
    out.mkdir(parents=True, exist_ok=True)
    extra = []
    shutil.rmtree(out / "coverage", ignore_errors=True)
    if coverage:
        extra = COVERAGE_FLAGS
        (out / "coverage").mkdir()
    flags_file = tdir / "verilator.flags"
    if flags_file.exists():
        extra = extra + flags_file.read_text().split()
    cmd = ["verilator", *VERILATOR_FLAGS, *extra, "-j", str(jobs),
           "-f", str(tdir / "files.f"), "--top-module", "tb_" + name,
           "--Mdir", str(out / "obj"), "-o", "sim"]
    # Mutant copies and repeated builds differ in a few generated files only,
    # so the C++ objects go through ccache when it is installed.
    if shutil.which("ccache"):
        cmd += ["-MAKEFLAGS", "OBJCACHE=ccache"]
        os.environ.setdefault("CCACHE_DIR", str(ROOT / "build" / "ccache"))
    log = out / "build.log"
    start = time.time()
    with open(log, "w") as fh:
        rc = subprocess.run(cmd, cwd=ROOT, stdout=fh, stderr=subprocess.STDOUT).returncode
    # The C++ compiler has crashed here under memory pressure from parallel
    # builds; such a build is retried once on one job, and the retry is logged.
    crashed = re.compile(r"internal compiler error|Bus error|Segmentation fault|Killed signal")
    if rc != 0 and crashed.search(log.read_text(errors="replace")):
        print("build %-24s compiler crashed, retrying on one job" % tdir.name, flush=True)
        cmd[cmd.index("-j") + 1] = "1"
        with open(log, "a") as fh:
            rc = subprocess.run(cmd, cwd=ROOT, stdout=fh, stderr=subprocess.STDOUT).returncode
    return rc == 0, log, time.time() - start


def coverage_file(tdir, name):
    return BUILD / tdir.name / "coverage" / (name + ".dat")


def run(tdir, name, args, timeout, coverage):
    out = BUILD / tdir.name
    log = out / (name + ".log")
    cmd = [str(out / "obj" / "sim"), "+verilator+rand+reset+2", *args]
    if coverage:
        cmd.append("+verilator+coverage+file+" + str(coverage_file(tdir, name)))
    start = time.time()
    try:
        with open(log, "w") as fh:
            rc = subprocess.run(cmd, cwd=ROOT, stdout=fh, stderr=subprocess.STDOUT,
                                timeout=timeout).returncode
    except subprocess.TimeoutExpired:
        return False, "wall-clock time-out", time.time() - start
    text = log.read_text(errors="replace")
    ok = rc == 0 and "TEST PASSED" in text and "TEST FAILED" not in text
    why = ""
    if not ok:
        failed = [l for l in text.splitlines() if "TEST FAILED" in l or "%Error" in l]
        why = failed[0] if failed else "exit %d, no TEST PASSED line" % rc
    return ok, why, time.time() - start


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("--only", default="", help="comma-separated test dirs or test names")
    ap.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    ap.add_argument("--timeout", type=int, default=900)
    ap.add_argument("--list", default="tests.list", help="test list file name in each test folder")
    ap.add_argument("--build", default="", help="build folder (default build/test)")
    ap.add_argument("--coverage", action="store_true",
                    help="build with line and user coverage, one data file per test")
    opts = ap.parse_args()
    if opts.build:
        global BUILD
        BUILD = pathlib.Path(opts.build).resolve()
    only = [o for o in opts.only.split(",") if o]
    known = read_known()

    plan = []
    for tdir in test_dirs(opts.list):
        for name, args in read_list(tdir / opts.list):
            if not only or tdir.name in only or name in only:
                plan.append((tdir, name, args))
    dirs = sorted({t[0] for t in plan})
    if not plan:
        print("no tests selected")
        return 1

    # Builds start largest first, and each folder's tests start as soon as
    # its build is done, so that the top-level build overlaps the unit tests.
    heavy = ("top", "smoke")
    dirs.sort(key=lambda d: (d.name not in heavy and d.parent.name not in heavy, d.name))
    passed, failed, known_failed, unexpected_pass = [], [], [], []
    test_pool = concurrent.futures.ThreadPoolExecutor(opts.jobs)
    test_futs = {}
    with concurrent.futures.ThreadPoolExecutor(max(1, opts.jobs // 2)) as pool:
        # The top-level build dominates, so it gets half the cores
        wide = max(2, opts.jobs // 2)
        futs = {pool.submit(build, d, wide if d.name == "top" else 2, opts.coverage): d
                for d in dirs}
        for fut in concurrent.futures.as_completed(futs):
            tdir = futs[fut]
            ok, log, secs = fut.result()
            print("build %-24s %s %6.1fs" % (tdir.name, "ok" if ok else "FAILED (%s)" % log, secs),
                  flush=True)
            for folder, name, args in plan:
                if folder != tdir:
                    continue
                if ok:
                    test_futs[test_pool.submit(run, folder, name, args, opts.timeout,
                                               opts.coverage)] = name
                else:
                    (known_failed if name in known else failed).append((name, "build failed"))

    for fut in concurrent.futures.as_completed(test_futs):
        name = test_futs[fut]
        ok, why, secs = fut.result()
        if ok:
            passed.append(name)
            if name in known:
                unexpected_pass.append(name)
            print("PASS %-36s %6.1fs" % (name, secs), flush=True)
        elif name in known:
            known_failed.append((name, why))
            print("KNOWN-FAIL %-30s %s" % (name, known[name]), flush=True)
        else:
            failed.append((name, why))
            print("FAIL %-36s %s" % (name, why), flush=True)
    test_pool.shutdown()

    # Every test run goes in its folder's list, so that a missing data file
    # of a passing test is found by the coverage report
    if opts.coverage:
        result = {name: "passed" for name in passed}
        for tdir in dirs:
            lines = ["%s %s" % (name, result.get(name, "failed"))
                     for d, name, _ in plan if d == tdir]
            (BUILD / tdir.name / "coverage" / "tests.txt").write_text("\n".join(lines) + "\n")

    for name, why in failed:
        print("failed: %s: %s" % (name, why))
    for name, why in known_failed:
        print("known issue: %s: %s (%s)" % (name, known[name], why))
    for name in unexpected_pass:
        print("listed as known failure but passed: %s" % name)
    print("%d passed, %d failed" % (len(passed), len(failed)))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
