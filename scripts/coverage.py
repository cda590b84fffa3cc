#!/usr/bin/env python3
# =============================================================================
# coverage.py
# Merges test coverage and checks it against the target
# =============================================================================
import argparse
import pathlib
import re
import subprocess
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
from run_tests import ROOT, read_known  # noqa: E402

TARGET = 90.0
TOTAL_ISSUE = "coverage_total"
POINTS_ISSUE = "coverage_points"
SHARED_FOLDERS = {"axi", "if", "lib", "pkg", "top"}
HEADER = "# SystemC::Coverage-3"
RECORD = re.compile(r"^C '.*' \d+$")


class CoverageError(Exception):
    pass


def run(cmd):
    done = subprocess.run([str(c) for c in cmd], cwd=ROOT, capture_output=True, text=True)
    if done.returncode != 0:
        raise CoverageError("%s failed:\n%s%s" % (" ".join(map(str, cmd[:2])), done.stdout, done.stderr))
    return done.stdout


def unit_of(path):
    folder = path.parts[1]
    if folder in SHARED_FOLDERS:
        return folder
    return path.stem.split("_")[1]


# -----------------------------------------------------------------------------
# Data files of the passing tests
# -----------------------------------------------------------------------------

def check_data(path):
    text = path.read_text(errors="replace").splitlines()
    if not text or text[0] != HEADER:
        raise CoverageError("unreadable coverage file %s" % path)
    for line in text[1:]:
        if not RECORD.match(line):
            raise CoverageError("unparsed line in %s: %s" % (path, line[:80]))


def collect(build):
    lists = sorted(build.glob("*/coverage/tests.txt"))
    for folder in build.glob("*/coverage"):
        if not (folder / "tests.txt").is_file():
            raise CoverageError("no test list in %s, so its test run did not finish" % folder)
    if not lists:
        raise CoverageError("no coverage data under %s (run make test COVERAGE=1)" % build)
    data, uncounted = [], []
    for listing in lists:
        for line in listing.read_text().splitlines():
            fields = line.split()
            if len(fields) != 2 or fields[1] not in ("passed", "failed"):
                raise CoverageError("unparsed line in %s: %s" % (listing, line))
            name, result = fields
            path = listing.parent / (name + ".dat")
            if result == "failed":
                uncounted.append(name)
                continue
            if not path.is_file():
                raise CoverageError("missing coverage file %s of passing test %s" % (path, name))
            check_data(path)
            data.append(path)
    if not data:
        raise CoverageError("no passing test wrote coverage data")
    return data, uncounted


# -----------------------------------------------------------------------------
# Line and branch figures of the RTL
# -----------------------------------------------------------------------------

# Lines come from the lcov export, one entry per source line. Its branch
# entries are kept per instance and also count blocks that share a line, so
# branches are taken from the merged data instead, one per arm of each if
# and conditional, hit when any instance took it.
def read_info(info):
    files, current = {}, None
    for line in info.read_text().splitlines():
        key, _, value = line.partition(":")
        if line == "end_of_record":
            current = None
        elif key == "TN":
            continue
        elif key == "SF":
            current = files.setdefault(value, {"lines": {}, "branches": {}})
        elif current is None:
            raise CoverageError("unparsed line in %s: %s" % (info, line))
        elif key == "DA":
            number, count = value.split(",")[:2]
            current["lines"][number] = max(current["lines"].get(number, 0), int(count))
        elif key in ("BRDA", "BRF", "BRH", "LF", "LH", "FN", "FNDA", "FNF", "FNH"):
            continue
        else:
            raise CoverageError("unparsed line in %s: %s" % (info, line))
    return files


def read_branches(merged, files):
    for line in merged.read_text(errors="replace").splitlines()[1:]:
        body, count = line[3:line.rindex("'")], int(line.rsplit(" ", 1)[1])
        fields = dict(item.split("\x02", 1) for item in body.split("\x01") if "\x02" in item)
        if fields.get("t") != "branch":
            continue
        record = files.setdefault(fields["f"], {"lines": {}, "branches": {}})
        arm = (fields["l"], fields["n"], fields["o"])
        record["branches"][arm] = max(record["branches"].get(arm, 0), count)


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def rtl_figures(files):
    units, excluded = {}, {}
    for name, record in files.items():
        path = pathlib.Path(name)
        if path.is_absolute():
            path = path.relative_to(ROOT) if path.is_relative_to(ROOT) else path
        if path.parts[0] != "rtl" or path.parts[1] == "chk":
            excluded[str(path)] = record
            continue
        unit = units.setdefault(unit_of(path), [0, 0, 0, 0])
        unit[0] += sum(1 for count in record["lines"].values() if count > 0)
        unit[1] += len(record["lines"])
        unit[2] += sum(1 for count in record["branches"].values() if count > 0)
        unit[3] += len(record["branches"])
    return units, excluded


# -----------------------------------------------------------------------------
# Cover points of the test plan, from the covergroup report
# -----------------------------------------------------------------------------

def cover_points(merged):
    text = run(["verilator_coverage", "--filter-type", "covergroup", "--report", "hier", merged])
    if "no hierarchy fields" in text:
        return {}
    figure = re.compile(r"^\s+covergroup\s*:\s*[\d.]+%\s*\(\s*(\d+)/\s*(\d+)\)$")
    points, name = {}, None
    for line in text.splitlines():
        if line.startswith("Design Unit"):
            break
        match = figure.match(line)
        if match and name:
            parts = name.split("__vlAnonCG_")[-1].split(".")
            if len(parts) == 1:
                points.setdefault(parts[0], {"hit": 0, "total": 0, "missed": []})
                points[parts[0]]["hit"] = int(match.group(1))
                points[parts[0]]["total"] = int(match.group(2))
            elif len(parts) == 3 and match.group(1) == "0":
                points.setdefault(parts[0], {"hit": 0, "total": 0, "missed": []})
                points[parts[0]]["missed"].append("%s.%s" % (parts[1], parts[2]))
            name = None
        elif line.startswith("  ") and not line.startswith("    "):
            name = line.strip()
        elif line != "Hierarchy Coverage Summary:":
            raise CoverageError("unparsed line of the covergroup report: %s" % line)
    return points


# A design file with an always block but no data was never built into a
# test, and would otherwise drop out of the totals unseen
def unmeasured(files):
    seen = {pathlib.Path(name).name for name in files}
    missing = []
    for line in (ROOT / "rtl" / "hd_top.f").read_text().splitlines():
        line = line.strip()
        if line.startswith("rtl/") and pathlib.Path(line).name not in seen:
            if re.search(r"\balways(_ff|_comb|_latch)?\b", (ROOT / line).read_text()):
                missing.append(line)
    return missing


def listed(known, name, message):
    # A listed coverage miss is known only when its regex matches the message
    return name in known and known[name][0].search(message) is not None


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("--build", default="build/test", help="test build folder")
    opts = ap.parse_args()
    build = (ROOT / opts.build).resolve()
    out = build / "coverage"
    out.mkdir(parents=True, exist_ok=True)
    merged, info = out / "merged.dat", out / "merged.info"
    known = read_known()
    failed = False

    try:
        data, uncounted = collect(build)
        run(["verilator_coverage", "--write", merged, *data])
        run(["verilator_coverage", "--write-info", info, merged])
        files = read_info(info)
        read_branches(merged, files)
        units, excluded = rtl_figures(files)
        absent = unmeasured(files)
        points = cover_points(merged)
    except CoverageError as error:
        print("coverage: FAILED: %s" % error)
        return 1

    print("coverage: %d data files merged into %s" % (len(data), merged.relative_to(ROOT)))
    for name in uncounted:
        print("coverage: not counted, test failed: %s" % name)
    for name in sorted(excluded):
        print("coverage: excluded file %s" % name)
    for name in absent:
        print("coverage: FAILED: no data for %s" % name)
        failed = True

    # Lines and branches by unit
    print("%-10s %8s %8s %8s %8s" % ("unit", "lines", "%", "branches", "%"))
    total = [0, 0, 0, 0]
    for unit in sorted(units):
        figures = units[unit]
        total = [a + b for a, b in zip(total, figures)]
        print("%-10s %8s %7.1f%% %8s %7.1f%%" % (
            unit, "%d/%d" % (figures[0], figures[1]), percent(figures[0], figures[1]),
            "%d/%d" % (figures[2], figures[3]), percent(figures[2], figures[3])))
    line_total, branch_total = percent(total[0], total[1]), percent(total[2], total[3])
    print("%-10s %8s %7.1f%% %8s %7.1f%%" % (
        "total", "%d/%d" % (total[0], total[1]), line_total,
        "%d/%d" % (total[2], total[3]), branch_total))

    if total[1] == 0 or total[3] == 0:
        print("coverage: FAILED: no RTL line or branch in the data")
        failed = True
    elif min(line_total, branch_total) >= TARGET:
        if TOTAL_ISSUE in known:
            print("coverage: listed as a known issue but met: %s" % TOTAL_ISSUE)
    else:
        message = "total under %.0f%% (lines %.1f%%, branches %.1f%%)" % (
            TARGET, line_total, branch_total)
        if listed(known, TOTAL_ISSUE, message):
            print("coverage: known issue: %s: %s (%s)" % (TOTAL_ISSUE, known[TOTAL_ISSUE][1], message))
        else:
            print("coverage: FAILED: %s" % message)
            failed = True

    # Cover points
    if not points:
        print("coverage: FAILED: no cover point data (no top-level test ran with coverage)")
        failed = True
    missed = 0
    for name in sorted(points):
        point = points[name]
        print("cover point %-16s %3d/%-3d bins%s" % (
            name, point["hit"], point["total"],
            "" if not point["missed"] else ", missed: " + " ".join(point["missed"])))
        missed += point["total"] - point["hit"]
    if points and missed:
        message = "%d cover point bins missed" % missed
        if listed(known, POINTS_ISSUE, message):
            print("coverage: known issue: %s: %s (%s)" % (POINTS_ISSUE, known[POINTS_ISSUE][1], message))
        else:
            print("coverage: FAILED: %s" % message)
            failed = True
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
