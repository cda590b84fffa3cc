#!/usr/bin/env python3
# =============================================================================
# run_tests.py
# Builds and runs the self-checking Verilator tests
# =============================================================================
import argparse
import os
import pathlib
import queue
import re
import shutil
import signal
import subprocess
import sys
import threading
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
# Whole-design testbenches, and the free memory a build needs to start beside other work
HEAVY = ("top", "smoke")
BUILD_MEMORY = 3 << 30


def test_dirs(list_name):
    dirs = sorted((ROOT / "dv" / "unit").glob("*/" + list_name))
    dirs += sorted((ROOT / "dv" / "top").glob(list_name))
    dirs += sorted((ROOT / "dv" / "top").glob("*/" + list_name))
    return [d.parent for d in dirs]


def heavy(tdir):
    return tdir.name in HEAVY or tdir.parent.name in HEAVY


def mem_available():
    for line in pathlib.Path("/proc/meminfo").read_text().splitlines():
        if line.startswith("MemAvailable:"):
            return int(line.split()[1]) << 10
    return 0


def read_list(path):
    tests = []
    for line in path.read_text().splitlines():
        line = line.split("#", 1)[0].strip()
        if line:
            name, *args = line.split()
            tests.append((name, args))
    return tests


# Failure lines: the "ERROR" and "TEST FAILED:" lines of the testbenches, a
# failed case of the model_ffmpeg testbench (every "case N ...:" line except
# its passing and fill lines, which give a byte count), and Verilator's
# %Error and %Fatal lines of an assertion, $error or $fatal. Two lines only
# repeat a failure printed before them and are left out: the $stop line
# that Verilator adds to every $error or $fatal, and the $fatal with which
# a testbench ends the run after its TEST FAILED line.
FAILURE_LINE = re.compile(r"\bERROR\b|TEST FAILED|%Error|%Fatal|^case \d+[^:]*: (?!\d+ bytes, )")
STOP_LINE = re.compile(r"%Error: .*Verilog \$stop")
FATAL_LINE = re.compile(r"%Fatal")


def failure_lines(text):
    lines = []
    ended = False
    for line in text.splitlines():
        if not FAILURE_LINE.search(line) or STOP_LINE.search(line):
            continue
        if ended and FATAL_LINE.search(line):
            continue
        ended = ended or "TEST FAILED" in line
        lines.append(line.strip())
    return lines


# Each line of the known failures: <test> "<regex>" <reason>. A failure of
# a listed test is known only when every failure line matches the regex.
KNOWN_LINE = re.compile(r'(\S+)\s+"([^"]*)"\s+(.*)')


def read_known():
    known = {}
    path = ROOT / "dv" / "known_failures.list"
    if path.exists():
        for number, line in enumerate(path.read_text().splitlines(), 1):
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            match = KNOWN_LINE.fullmatch(line)
            if not match:
                raise SystemExit("%s:%d: not <test> \"<regex>\" <reason>" % (path, number))
            name, pattern, reason = match.groups()
            known[name] = (re.compile(pattern), reason.strip())
    return known


def known_failure(known, name, result):
    # The matched failure lines, or None and the reason the failure is not
    # the listed one
    if result.get("lines") is None:
        return None, "the run did not end"
    if not result["lines"]:
        return None, "no failure line"
    pattern = known[name][0]
    for line in result["lines"]:
        if not pattern.search(line):
            return None, "unmatched: " + line
    return result["lines"], ""


def timed(cmd, log, timeout=None, mode="w"):
    # Each command runs in its own process group, and wait4 gives the CPU time
    # of the whole group, compiler and simulator included.
    with open(log, mode) as fh:
        proc = subprocess.Popen(cmd, cwd=ROOT, stdout=fh, stderr=subprocess.STDOUT,
                                start_new_session=True)
        expired = threading.Event()

        def kill():
            expired.set()
            try:
                os.killpg(proc.pid, signal.SIGKILL)
            except ProcessLookupError:
                pass
        timer = threading.Timer(timeout, kill) if timeout else None
        if timer:
            timer.start()
        _, status, usage = os.wait4(proc.pid, 0)
        proc.returncode = os.waitstatus_to_exitcode(status)
        if timer:
            timer.cancel()
    return proc.returncode, usage.ru_utime + usage.ru_stime, expired.is_set()


def build(tdir, jobs, coverage):
    name = tdir.name
    out = BUILD / name
    out.mkdir(parents=True, exist_ok=True)
    extra = []
    shutil.rmtree(out / "coverage", ignore_errors=True)
    if coverage:
        extra = COVERAGE_FLAGS + (["dv/coverage_top.vlt"] if heavy(tdir) else [])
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
    rc, cpu, _ = timed(cmd, log)
    # The C++ compiler has crashed here under memory pressure from parallel
    # builds; such a build is retried once on one job, and the retry is logged.
    crashed = re.compile(r"internal compiler error|Bus error|Segmentation fault|Killed signal")
    if rc != 0 and crashed.search(log.read_text(errors="replace")):
        print("build %-24s compiler crashed, retrying on one job" % tdir.name, flush=True)
        cmd[cmd.index("-j") + 1] = "1"
        rc, more, _ = timed(cmd, log, mode="a")
        cpu += more
    return rc == 0, log, time.time() - start, cpu


def coverage_file(tdir, name):
    return BUILD / tdir.name / "coverage" / (name + ".dat")


def cpu_limit(args):
    for arg in args:
        if arg.startswith("+cpu_limit="):
            return int(arg.split("=", 1)[1])
    return 0


def run(tdir, name, args, timeout, coverage):
    out = BUILD / tdir.name
    log = out / (name + ".log")
    cmd = [str(out / "obj" / "sim"), "+verilator+rand+reset+2", *args]
    if coverage:
        cmd.append("+verilator+coverage+file+" + str(coverage_file(tdir, name)))
    # A line's own CPU limit bounds it; on a loaded machine a run takes up
    # to about twice its CPU time in wall time, so the wall-clock limit is
    # never below that and the CPU limit reports first
    timeout = max(timeout, 2 * cpu_limit(args) + 60)
    start = time.time()
    rc, cpu, expired = timed(cmd, log, timeout)
    if expired:
        return False, {"why": "wall-clock time-out after %d s" % timeout}, time.time() - start, cpu
    text = log.read_text(errors="replace")
    ok = rc == 0 and "TEST PASSED" in text and "TEST FAILED" not in text
    result = {"why": ""}
    if not ok:
        lines = failure_lines(text)
        result["why"] = lines[0] if lines else "exit %d, no TEST PASSED line" % rc
        # A run killed by a signal did not end, whatever it printed before
        if rc < 0:
            result["why"] = "killed by signal %d, %s" % (-rc, result["why"])
        else:
            result["lines"] = lines
    return ok, result, time.time() - start, cpu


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

    # One pool of JOBS cores serves builds and runs alike. Whole-design builds
    # start first and take half the cores, and each folder's tests queue as
    # soon as its build is done, top-level tests ahead of unit tests because
    # they run longest. A build's first minutes run in one thread, so it is
    # charged one core less than its -j and the spare core takes other work.
    passed, failed, known_failed, unexpected_pass = [], [], [], []
    cpu = {"build": 0.0, "run": 0.0}
    ready = []
    for tdir in dirs:
        wide = heavy(tdir) and tdir.name != "top_small"
        # Verilator groups the C++ files into one file per build job, so unit
        # builds keep -j 2 even on one core, to match the mutant builds in ccache
        jobs = max(2, opts.jobs // 2) if wide else 2
        ready.append(((0, not heavy(tdir), not wide, tdir.name), max(1, min(jobs, opts.jobs) - 1),
                      "build", (tdir, jobs)))
    ready.sort(key=lambda task: task[0])
    # The CPU times of the last run order the tests longest first
    times = BUILD / "times.txt"
    last = {}
    if times.is_file():
        for line in times.read_text().splitlines():
            fields = line.split()
            if len(fields) == 2:
                last[fields[0]] = float(fields[1])
    done = queue.Queue()
    running, free, order = 0, opts.jobs, 0

    def start(task):
        _, weight, kind, item = task

        def work():
            if kind == "build":
                result = build(item[0], item[1], opts.coverage)
            else:
                result = run(item[0], item[1], item[2], opts.timeout, opts.coverage)
            done.put((weight, kind, item, result))
        threading.Thread(target=work, daemon=True).start()

    while ready or running:
        # Start what fits, best first; a build also waits for free memory
        # unless nothing else runs
        started = True
        while started and ready:
            started = False
            for task in ready:
                if task[1] > free and running:
                    continue
                if task[2] == "build" and running and mem_available() < BUILD_MEMORY:
                    continue
                ready.remove(task)
                free -= task[1]
                running += 1
                start(task)
                started = True
                break
        weight, kind, item, result = done.get()
        free += weight
        running -= 1
        if kind == "build":
            tdir = item[0]
            ok, log, secs, used = result
            cpu["build"] += used
            print("build %-24s %s %6.1fs %7.1fs cpu" % (
                tdir.name, "ok" if ok else "FAILED (%s)" % log, secs, used), flush=True)
            for folder, name, args in plan:
                if folder != tdir:
                    continue
                if ok:
                    order += 1
                    ready.append(((1, not heavy(folder), -last.get(name, 0.0), order), 1, "run",
                                  (folder, name, args)))
                else:
                    failed.append((name, "build failed"))
            ready.sort(key=lambda task: task[0])
            continue
        name = item[1]
        ok, outcome, secs, used = result
        cpu["run"] += used
        last[name] = used
        matched, unmatched = None, ""
        if not ok and name in known:
            matched, unmatched = known_failure(known, name, outcome)
        if ok:
            passed.append(name)
            if name in known:
                unexpected_pass.append(name)
            print("PASS %-36s %6.1fs %7.1fs cpu" % (name, secs, used), flush=True)
        elif matched:
            known_failed.append((name, matched[0]))
            print("KNOWN-FAIL %-30s %6.1fs %7.1fs cpu %s" % (name, secs, used, known[name][1]),
                  flush=True)
            for line in matched:
                print("  matched: %s" % line, flush=True)
        else:
            why = outcome["why"]
            if name in known:
                why = "not the listed failure, %s (first failure line: %s)" % (unmatched, why)
            failed.append((name, why))
            print("FAIL %-36s %s" % (name, why), flush=True)

    times.write_text("".join("%s %.1f\n" % item for item in sorted(last.items())))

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
    for name, line in known_failed:
        print("known issue: %s: %s (%s)" % (name, known[name][1], line))
    for name in unexpected_pass:
        print("listed as known failure but passed: %s" % name)
    print("cpu: %.1f min in builds, %.1f min in test runs" % (cpu["build"] / 60, cpu["run"] / 60))
    print("%d passed, %d failed" % (len(passed), len(failed)))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
