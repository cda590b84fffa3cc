#!/usr/bin/env python3
# =============================================================================
# mutants.py
# Draws, applies and runs one-line RTL mutants
# =============================================================================
import argparse
import concurrent.futures
import csv
import os
import pathlib
import random
import re
import shutil
import subprocess
import sys
import tempfile

ROOT = pathlib.Path(__file__).resolve().parent.parent
TABLE = ROOT / "dv" / "mutants.tsv"
WORK = ROOT / "build" / "mutants"
FIELDS = ["id", "unit", "file", "line", "kind", "old", "new", "test", "result", "waiver"]
COPIED = ["rtl", "dv", "scripts", "sw"]
TEST_TIMEOUT = 300
LEFT_TAG = "# Left the table, line gone: "
COVERAGE = False

# -----------------------------------------------------------------------------
# Units and candidate lines
# -----------------------------------------------------------------------------

# Unit prefix and the test folder that owns its mutants
UNITS = [
    ("hd_ctrl", "ctrl"), ("hd_axi", "axi_arb"), ("hd_ingest", "ingest"), ("hd_dwt", "dwt"),
    ("hd_quant", "quant"), ("hd_cbsched", "cbsched"), ("hd_bpc", "bpc"), ("hd_mq", "mq"),
    ("hd_rdhull", "rdhull"), ("hd_lane", "lane"), ("hd_rate", "t2"), ("hd_t2", "t2"),
    ("hd_cs", "cs"),
]
UNIT_DIRS = ["ctrl", "axi", "front", "coding", "rate", "packet"]

CONTROL_WORDS = {
    "valid", "ready", "state", "count", "ptr", "head", "tail", "done", "start", "flush", "last",
    "first", "busy", "idle", "full", "empty", "pending", "req", "grant", "abort", "error", "err",
    "stall", "fire", "push", "pop", "retire", "accept", "en", "enable", "go", "hold", "wait",
    "issue", "issued", "outstanding", "credit", "quiet", "phase", "step", "owner", "free", "open",
    "rst", "reset", "sent", "active", "turn", "ack", "stop", "halt", "resume", "mode",
}

SKIP_START = re.compile(r"^\s*(input|output|inout|logic|wire|reg|bit|int|integer|localparam|parameter|"
                        r"typedef|import|genvar|module|endmodule|function|endfunction|task|endtask|"
                        r"for|initial|`|assert|assume|cover)\b")
DECLARATION = re.compile(r"^\s*(?!assign\b|return\b|else\b|begin\b|end\b)[\w:]+(\s*\[[^\]]*\])*\s+\w+"
                         r"(\s*\[[^\]]*\])*\s*[;,=]")
SYSTEM_TASK = re.compile(r"\$(display|error|fatal|warning|info|finish|stop)\b")

# -----------------------------------------------------------------------------
# Fault operators
# -----------------------------------------------------------------------------

# Each is a pattern and its replacement, matched only right of an assignment.
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r"(?<=\s)<(?=\s)", "<="),
    (r"(?<=\s)<=(?=\s)", "<"),
    (r"(?<=\s)>(?=\s)", ">="),
    (r"(?<=\s)>=(?=\s)", ">"),
    (r"(?<=\s)\+(?=\s)", "-"),
    (r"(?<=\s)-(?=\s)", "+"),
    (r"(?<=\s)&(?=\s)", "|"),
    (r"(?<=\s)\|(?=\s)", "&"),
    (r"(?<=\s)\^(?=\s)", "|"),
    (r"(?<=\s)<<(?=\s)", ">>"),
    (r"(?<=\s)>>(?=\s)", "<<"),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r"(?<![\w'])'0\b", "'1"),
    (r"(?<![\w'])'1\b", "'0"),
    (r"!(?!=)", ""),
    (r"~(?![&|^])", ""),
]


def unit_of(path):
    for prefix, test in UNITS:
        if path.name.startswith(prefix):
            return prefix, test
    return None, None


def code_part(text):
    return text.split("//", 1)[0].rstrip()


def region_start(code):
    # The statement's own assignment is not an operator, so faults go right of it.
    depth = 0
    for index, char in enumerate(code):
        if char in "([{":
            depth += 1
        elif char in ")]}":
            depth -= 1
        elif depth == 0 and char == "=" and code[index - 1:index] not in ("=", "!", ">") \
                and code[index + 1:index + 2] != "=":
            return index + 1
    return 0


def classify(code):
    words = set()
    for name in re.findall(r"[A-Za-z_]\w*", code):
        words.update(name.lower().split("_"))
    return "control" if words & CONTROL_WORDS else "data"


def candidate_lines():
    found = []
    for folder in UNIT_DIRS:
        for path in sorted((ROOT / "rtl" / folder).glob("hd_*.sv")):
            unit, test = unit_of(path)
            if unit is None or path.stem.endswith("_pkg"):
                continue
            rel = str(path.relative_to(ROOT))
            in_header = in_comment = False
            reset_indent = None
            for number, text in enumerate(path.read_text().splitlines(), 1):
                code = code_part(text)
                if in_comment:
                    in_comment = "*/" not in code
                    continue
                if "/*" in code and "*/" not in code:
                    in_comment = True
                    continue
                if re.match(r"^\s*module\b", code):
                    in_header = True
                if in_header:
                    in_header = not code.strip().endswith(");")
                    continue

                # Reset values are left out, because a data register's reset value is never seen.
                indent = len(code) - len(code.lstrip())
                if reset_indent is not None:
                    if indent > reset_indent or not code.strip():
                        continue
                    reset_indent = None
                if re.search(r"\bif\s*\(\s*!\s*rst_n\b", code):
                    reset_indent = indent

                if not code.strip() or SKIP_START.match(code) or DECLARATION.match(code) \
                        or SYSTEM_TASK.search(code) or '"' in code:
                    continue
                if any(re.search(op, code[region_start(code):]) for op, _ in OPERATORS):
                    found.append((unit, test, rel, number, classify(code), text))
    return found


def parses(lines):
    with tempfile.NamedTemporaryFile("w", suffix=".sv", dir=WORK) as fh:
        fh.write("".join(lines))
        fh.flush()
        return subprocess.run(["verible-verilog-syntax", fh.name], capture_output=True).returncode == 0


def mutate(rel, number, text):
    # The operator order is seeded by the line, so a draw can be repeated.
    lines = (ROOT / rel).read_text().splitlines(keepends=True)
    code = code_part(text)
    start = region_start(code)
    ops = OPERATORS[:]
    random.Random("%s:%d" % (rel, number)).shuffle(ops)
    for pattern, replacement in ops:
        match = re.compile(pattern).search(code, start)
        if not match:
            continue
        new = text[: match.start()] + replacement + text[match.end():]
        trial = lines[:]
        trial[number - 1] = new + "\n"
        if new.strip() != text.strip() and parses(trial):
            return new.strip()
    return None

# -----------------------------------------------------------------------------
# Table
# -----------------------------------------------------------------------------


def read_table():
    if not TABLE.exists():
        return []
    with open(TABLE) as fh:
        lines = [line for line in fh if not line.startswith("#")]
    return list(csv.DictReader(lines, delimiter="\t"))


def read_left():
    # Names of rows that left the table, kept so that no name is used again
    if not TABLE.exists():
        return []
    for line in TABLE.read_text().splitlines():
        if line.startswith(LEFT_TAG):
            return line[len(LEFT_TAG):].split()
    return []


def write_table(rows, left=None):
    left = read_left() if left is None else left
    with open(TABLE, "w") as fh:
        fh.write("# Deliberate test bugs. Each row is a one-line RTL fault that is applied to a\n")
        fh.write("# copy of the design and run against its test by scripts/mutants.py.\n")
        if left:
            fh.write(LEFT_TAG + " ".join(left) + "\n")
        writer = csv.DictWriter(fh, FIELDS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


def shuffled(items):
    numbers = "\n".join(str(i) for i in range(len(items)))
    out = subprocess.run(["shuf"], input=numbers, capture_output=True, text=True, check=True).stdout
    return [items[int(i)] for i in out.split()]


def draw(count, control):
    WORK.mkdir(parents=True, exist_ok=True)
    rows = read_table()
    taken = {(r["file"], r["line"]) for r in rows}
    pool = [c for c in candidate_lines() if (c[2], str(c[3])) not in taken]
    # Replacement draws pass the control share that keeps the table half and half
    control = count // 2 if control < 0 else min(control, count)
    wanted = {"control": control, "data": count - control}
    next_id = max([int(r["id"][1:]) for r in rows] + [int(n[1:]) for n in read_left()] + [0]) + 1
    for kind, need in wanted.items():
        for unit, test, rel, number, _, text in shuffled([c for c in pool if c[4] == kind]):
            if need == 0:
                break
            new = mutate(rel, number, text)
            if new is None:
                continue
            rows.append({"id": "M%02d" % next_id, "unit": unit, "file": rel, "line": str(number),
                         "kind": kind, "old": text.strip(), "new": new, "test": test,
                         "result": "not run", "waiver": ""})
            next_id += 1
            need -= 1
    write_table(rows)
    print("table now holds %d mutants" % len(rows))

# -----------------------------------------------------------------------------
# Runs
# -----------------------------------------------------------------------------


def apply(row, copy):
    # Returns False when the line is gone from the copy's file.
    target = copy / row["file"]
    if not target.exists():
        return False
    stamp = target.stat()
    lines = target.read_text().splitlines(keepends=True)

    # Follow the line if edits above it have moved it.
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        matches = [i for i, line in enumerate(lines) if line.strip() == row["old"]]
        if len(matches) != 1:
            return False
        index = matches[0]
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    target.write_text("".join(lines))
    os.utime(target, ns=(stamp.st_atime_ns, stamp.st_mtime_ns))
    return True


def run_one(row):
    copy = WORK / row["id"]
    for name in COPIED:
        if (copy / name).exists():
            shutil.rmtree(copy / name)
        if (ROOT / name).exists():
            shutil.copytree(ROOT / name, copy / name)
    if not apply(row, copy):
        return "line gone"

    # Coverage builds match the test builds, so ccache serves most of both
    proc = subprocess.run([sys.executable, "scripts/run_tests.py", "--only", row["test"], "--jobs", "1",
                           "--timeout", str(TEST_TIMEOUT)] + (["--coverage"] if COVERAGE else []),
                          cwd=copy, capture_output=True, text=True)
    (WORK / (row["id"] + ".log")).write_text(proc.stdout + proc.stderr)
    # Thirty copies with their builds fill a small disk, and ccache serves a
    # rerun, so only the log is kept.
    shutil.rmtree(copy, ignore_errors=True)
    output = proc.stdout.splitlines()
    for line in output:
        match = re.match(r"cpu: ([\d.]+) min in builds, ([\d.]+) min in test runs", line)
        if match:
            row["cpu"] = 60 * (float(match.group(1)) + float(match.group(2)))
    fails = [line for line in output if line.startswith("FAIL ")]
    if any(line.startswith("build ") and "FAILED" in line for line in output):
        return "no build"
    if not any(line.startswith(("PASS ", "FAIL ", "KNOWN-FAIL ")) for line in output):
        return "no test"
    if any("wall-clock time-out" not in line for line in fails):
        return "killed"
    if fails:
        return "time-out"
    if row["waiver"]:
        return "equivalent" if row["waiver"].startswith("Proved equivalent") else "waived"
    return "survived"


def run(only, jobs):
    rows = read_table()
    chosen = [r for r in rows if not only or r["id"] in only]
    # A mutant run against a whole test folder takes longest, so those start
    # first, largest folder first, and the single tests fill in beside them.
    def size(row):
        folder = ROOT / "dv" / "unit" / row["test"] / "tests.list"
        return -len(folder.read_text().splitlines()) if folder.is_file() else 0
    with concurrent.futures.ThreadPoolExecutor(jobs) as pool:
        futures = {pool.submit(run_one, row): row for row in sorted(chosen, key=size)}
        for future in concurrent.futures.as_completed(futures):
            row = futures[future]
            row["result"] = future.result()
            print("%s %-10s %-24s %-10s %7.1fs cpu" % (row["id"], row["unit"], row["test"], row["result"],
                                                     row.get("cpu", 0.0)), flush=True)
    print("cpu: %.1f min in %d mutants" % (sum(r.get("cpu", 0.0) for r in chosen) / 60, len(chosen)))
    for row in rows:
        row.pop("cpu", None)
    write_table(rows)

    # A time-out is no kill, so it fails the run like a survivor.
    tally = {}
    for row in chosen:
        tally[row["result"]] = tally.get(row["result"], 0) + 1
    print(", ".join("%d %s" % (n, result) for result, n in sorted(tally.items())))
    # A survivor listed in the known failures stays visible but does not
    # fail the run; every other survivor does.
    known = set()
    listed = ROOT / "dv" / "known_failures.list"
    if listed.exists():
        known = {l.split()[0] for l in listed.read_text().splitlines() if l.strip() and not l.startswith("#")}
    bad = [r for r in chosen if r["result"] in ("survived", "time-out", "no test")]
    for row in bad:
        print("%s %s: %s" % ("known issue" if row["id"] in known else "failed", row["id"], row["result"]))
    return 1 if [r for r in bad if r["id"] not in known] else 0


def copy_rtl(only, dest):
    # An unchanged rtl folder under gold and a mutated one under gate, for the
    # equivalence proofs
    rows = [r for r in read_table() if r["id"] in only]
    if len(rows) != len(only):
        print("unknown mutant in %s" % ",".join(only))
        return 1
    for row in rows:
        for side in ("gold", "gate"):
            shutil.rmtree(dest / row["id"] / side, ignore_errors=True)
            shutil.copytree(ROOT / "rtl", dest / row["id"] / side / "rtl")
        if not apply(row, dest / row["id"] / "gate"):
            print("%s: line gone" % row["id"])
            return 1

        # The mutated module gets the suffix _gate, so that a miter can hold
        # both copies beside the unchanged modules of the gold side.
        target = dest / row["id"] / "gate" / row["file"]
        name = pathlib.Path(row["file"]).stem
        text, count = re.subn(r"^module %s\b" % name, "module %s_gate" % name, target.read_text(),
                              flags=re.MULTILINE)
        if count != 1:
            print("%s: module %s not found" % (row["id"], name))
            return 1
        target.write_text(text)
    return 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("action", choices=["draw", "run", "list", "copy"])
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--control", type=int, default=-1, help="control-logic rows of a draw")
    parser.add_argument("--only", default="", help="comma-separated mutant ids")
    parser.add_argument("--coverage", action="store_true", help="build the copies as make test COVERAGE=1 does")
    parser.add_argument("--jobs", type=int, default=2, choices=range(1, 5))
    parser.add_argument("--dest", default=str(ROOT / "build" / "equiv"),
                        help="folder of the gold and gate copies made by copy")
    opts = parser.parse_args()
    global COVERAGE
    COVERAGE = opts.coverage
    if opts.action == "draw":
        draw(opts.count, opts.control)
        return 0
    if opts.action == "copy":
        return copy_rtl([o for o in opts.only.split(",") if o], pathlib.Path(opts.dest))
    if opts.action == "list":
        for unit, test, rel, number, kind, text in candidate_lines():
            print("%s:%d\t%s\t%s" % (rel, number, kind, text.strip()))
        return 0
    return run([o for o in opts.only.split(",") if o], opts.jobs)


if __name__ == "__main__":
    sys.exit(main())
