#!/usr/bin/env python3
"""Deliberate one-line RTL faults (mutants), drawn once and run on copies.

draw UNIT FILES COUNT TEST [SEED]: shuf draws candidate lines of the unit's
RTL files (a comma-separated list of .sv files, each optionally limited to a
line range as FILE:FIRST-LAST, a file named once per range, or to the lines
that git diff shows added or changed since a commit as FILE@COMMIT), half
from control logic and half from datapath lines, and the first
operator of the fixed list that applies to each line gives the fault. Rows
are appended to dv/mutants/table.csv and never rewritten.
run [--ci] [ID ...]: applies each row to a copy of the tree under
build/mutants/ and runs its catching test there, MUTANT_JOBS rows at a time,
each within MUTANT_TIMEOUT seconds of wall time (900 unless set).
With --ci only the rows listed in dv/mutants/ci.txt run. An id, listed or
given, that names no row of the table fails the run before any row starts.
A failing test kills
the mutant; a build error or a wall-clock time-out is reported as such and is
not a kill. Each row's wall and CPU seconds are printed with its outcome,
with the CPU seconds of its simulations and how many of its compiles the
compiler cache served. The first row of each test runs before the others.
Each outcome is also printed as its row ends, so that a run cut short still
tells which rows to run again.
relocate: moves each row's line number to the line that now holds its exact
old text, the nearest one to the old number when the text occurs more than
once, and reports the rows whose line is gone.
"""
import csv
import io
import os
import re
import resource
import shutil
import signal
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
TABLE = os.path.join(ROOT, "dv", "mutants", "table.csv")
CI_LIST = os.path.join(ROOT, "dv", "mutants", "ci.txt")
FIELDS = ["id", "unit", "file", "line", "kind", "old", "new", "test"]

# Fixed operator list: (pattern, replacement), tried in this order
OPERATORS = [
    (r" == ", " != "),
    (r" != ", " == "),
    (r" && ", " || "),
    (r" \|\| ", " && "),
    (r" >= ", " > "),
    (r"(?<![<>=!]) > (?!=)", " >= "),
    (r"(?<![<>=!])(?<!<) < (?!=)", " <= "),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r" \+ ", " - "),
    (r"(?<![-=<>]) - (?!>)", " + "),
    (r"\(!", "("),
    (r" & ", " | "),
    (r" \| ", " & "),
    (r" \^ ", " & "),
]

CONTROL_WORDS = re.compile(r"\b(if|case|state|valid|ready|grant|full|empty|busy|pending|active|last)\b|_valid|_ready|_state")
SKIP = re.compile(r"^\s*(//|assert|a_\w+\s*:|assume|cover|`|import|module|endmodule|localparam|parameter|typedef|input|output|logic\s+\[?[^=]*;$)")


# Code that no simulation compiles (the SRAM macro hookup) is never drawn
UNBUILT = {("KG_SRAM_MACROS", True), ("SYNTHESIS", True)}


def candidates(files):
    rows = []
    for path in files:
        in_assert = False
        conditions = []
        with open(os.path.join(ROOT, path)) as handle:
            for number, text in enumerate(handle, start=1):
                body = text.split("//")[0].rstrip("\n")
                directive = re.match(r"^\s*`(ifdef|ifndef|else|endif)\b\s*(\w*)", body)
                if directive:
                    word, name = directive.groups()
                    if word in ("ifdef", "ifndef"):
                        conditions.append((name, word == "ifdef"))
                    elif word == "else" and conditions:
                        conditions[-1] = (conditions[-1][0], not conditions[-1][1])
                    elif word == "endif" and conditions:
                        conditions.pop()
                    continue
                if any(condition in UNBUILT for condition in conditions):
                    continue
                if "assert property" in body or re.match(r"^\s*a_\w+\s*:", body):
                    in_assert = True
                if in_assert:
                    if body.rstrip().endswith(";"):
                        in_assert = False
                    continue
                if SKIP.match(body) or not body.strip():
                    continue
                for pattern, replacement in OPERATORS:
                    if re.search(pattern, body):
                        kind = "control" if CONTROL_WORDS.search(body) else "data"
                        rows.append((path, number, kind, body, pattern, replacement))
                        break
    return rows


def shuffled(items, seed):
    text = "\n".join(str(index) for index in range(len(items)))
    source = f"<(yes {seed})"
    order = subprocess.run(["bash", "-c", f"shuf --random-source={source}"], input=text,
                           capture_output=True, text=True, check=True).stdout.split()
    return [items[int(index)] for index in order]


def read_table():
    if not os.path.exists(TABLE):
        return []
    with open(TABLE) as handle:
        return [row for row in csv.DictReader(line for line in handle if not line.startswith("#"))]


def changed_lines(path, commit):
    """Line ranges of the file that git diff shows added or changed since the commit."""
    diff = subprocess.run(["git", "diff", "-U0", commit, "--", path], cwd=ROOT, capture_output=True,
                          text=True, check=True).stdout
    spans = []
    for hunk in re.finditer(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", diff, re.MULTILINE):
        first = int(hunk.group(1))
        count = 1 if hunk.group(2) is None else int(hunk.group(2))
        if count:
            spans.append((first, first + count - 1))
    return spans


def draw(unit, files, count, test, seed):
    rows = read_table()
    taken = {(row["file"], row["line"]) for row in rows}
    ranges = {}
    for spec in files:
        if "@" in spec:
            path, _, commit = spec.partition("@")
            ranges.setdefault(path, []).extend(changed_lines(path, commit))
            continue
        path, _, span = spec.partition(":")
        first, _, last = span.partition("-")
        ranges.setdefault(path, []).append((int(first), int(last)) if span else (1, 1 << 30))
    pool = [c for c in candidates(list(ranges)) if (c[0], str(c[1])) not in taken
            and any(first <= c[1] <= last for first, last in ranges[c[0]])]
    control = shuffled([c for c in pool if c[2] == "control"], seed)
    data = shuffled([c for c in pool if c[2] == "data"], seed)
    picked = control[: (count + 1) // 2] + data[: count // 2]
    next_id = 1 + max([int(row["id"]) for row in rows] or [0])
    new_file = not os.path.exists(TABLE)
    with open(TABLE, "a", newline="") as handle:
        if new_file:
            handle.write("# Deliberate test bugs: each row is applied to a copy of the tree, never to the product.\n")
        writer = csv.DictWriter(handle, fieldnames=FIELDS, lineterminator="\n")
        if new_file:
            writer.writeheader()
        for path, number, kind, body, pattern, replacement in picked:
            # The pattern is matched on the line as it stands, since a leading
            # operator needs the space before it
            old = body.strip()
            new = re.sub(pattern, replacement, body, count=1).strip()
            writer.writerow({"id": next_id, "unit": unit, "file": path, "line": number, "kind": kind,
                             "old": old, "new": new, "test": test})
            next_id += 1


def run_one(row):
    copy = os.path.join(ROOT, "build", "mutants", row["id"])
    shutil.rmtree(copy, ignore_errors=True)
    os.makedirs(copy)
    for item in ["rtl", "dv", "Makefile"]:
        source = os.path.join(ROOT, item)
        if os.path.isdir(source):
            shutil.copytree(source, os.path.join(copy, item))
        else:
            shutil.copy(source, copy)
    target = os.path.join(copy, row["file"])
    with open(target) as handle:
        lines = handle.readlines()
    index = int(row["line"]) - 1
    if index >= len(lines) or row["old"] not in lines[index]:
        return row, "line gone", None
    lines[index] = lines[index].replace(row["old"], row["new"], 1)
    with open(target, "w") as handle:
        handle.writelines(lines)

    # The copy compiles through the tree's own compiler cache, so only the
    # generated files that the changed line touches are compiled again.
    # ccache keys on the locale variables (LANG, LC_CTYPE and others), so the
    # copies find the objects of make test only under its own environment.
    env = dict(os.environ)
    if "LC_CTYPE" in env and not started_with("LC_CTYPE"):
        del env["LC_CTYPE"]
    env.setdefault("CCACHE_DIR", os.path.join(ROOT, "build", "ccache"))
    stats_path = os.path.join(copy, "ccache.log")
    env["CCACHE_STATSLOG"] = stats_path
    log_path = os.path.join(copy, "mutant.log")
    time_path = os.path.join(copy, "mutant.time")
    command = (f"TIMEFORMAT='%R %U %S'; {{ time make -s test-{row['test']} BUILD=build "
               f"JOBS={os.environ.get('JOBS', '2')} > {log_path} 2>&1; }} 2> {time_path}")
    process = subprocess.Popen(["bash", "-c", command], cwd=copy, env=env, start_new_session=True)
    try:
        returncode = process.wait(timeout=int(os.environ.get("MUTANT_TIMEOUT", "900")))
    except subprocess.TimeoutExpired:
        os.killpg(process.pid, signal.SIGKILL)
        process.wait()
        return row, "time-out (not a kill)", None
    finally:
        # Only the log and the times are kept, because a copy with its
        # top-level build takes gigabytes and a full run fills the disk
        for item in ["rtl", "dv", "build", "Makefile"]:
            path = os.path.join(copy, item)
            if os.path.isdir(path):
                shutil.rmtree(path, ignore_errors=True)
            elif os.path.exists(path):
                os.remove(path)
    with open(log_path) as handle:
        log = handle.read()
    try:
        with open(time_path) as handle:
            wall, user, system = (float(value) for value in handle.read().split()[-3:])
        seconds = (wall, user + system)
    except (OSError, ValueError):
        seconds = None
    if seconds:
        seconds += (simulation_seconds(log), cache_counts(stats_path))
    if returncode == 0:
        return row, "survived", seconds
    compile_error = re.search(r"^%Error(-[A-Z0-9_]+)?: (?!.*(Assertion failed|\$fatal|\$stop|\$error))", log,
                              re.MULTILINE)
    if compile_error or re.search(r"\.(cpp|h):\d+:\d+: error", log):
        return row, "build error (not a kill)", seconds
    return row, "killed", seconds


def started_with(name):
    """Whether the script's own environment at start held the variable.

    Python started without a locale sets LC_CTYPE in its environment (PEP 538),
    as under env -i in CI. Passed on to the copies, it gave every compile there
    another cache key than in make test, and no object was found."""
    try:
        with open("/proc/self/environ", "rb") as handle:
            return any(entry.startswith(name.encode() + b"=") for entry in handle.read().split(b"\0"))
    except OSError:
        return True


def simulation_seconds(log):
    """CPU seconds of the simulations in a test's log, None without a report."""
    seconds = None
    for report in re.finditer(r"^- S i m u l a t i o n   R e p o r t.*\n(?:- .*\n)*?- Verilator: cpu ([0-9.]+) s",
                              log, re.MULTILINE):
        seconds = (seconds or 0.0) + float(report.group(1))
    return seconds


def cache_counts(stats_path):
    """Compiles of a copy that the compiler cache served, and all compiles."""
    hits = 0
    compiles = 0
    try:
        with open(stats_path) as handle:
            entries = handle.read().split("\n# ")
    except OSError:
        return None
    for entry in entries:
        counters = [line for line in entry.split("\n")[1:] if line]
        if not counters:
            continue
        compiles += 1
        hits += "direct_cache_hit" in counters or "preprocessed_cache_hit" in counters
    return hits, compiles


def suite_seconds(test):
    """Wall seconds of the test in the last suite run, 0 when unknown."""
    try:
        with open(os.path.join(ROOT, "build", "results", f"{test}.time")) as handle:
            return float(handle.read().split()[-3])
    except (OSError, ValueError, IndexError):
        return 0.0


def read_survivors():
    survivors = {}
    with open(os.path.join(ROOT, "dv", "mutants", "survivors.csv")) as handle:
        for entry in csv.DictReader(handle):
            survivors[entry["id"]] = entry
    return survivors


def judge(row, outcome, survivors):
    """Outcome, note and acceptance of a row, running its equivalence proof
    when the row survived and its disposition names one."""
    if outcome != "survived" or row["id"] not in survivors:
        return outcome, "", False
    entry = survivors[row["id"]]
    if entry["disposition"] == "equivalent":
        top, *others = entry["detail"].split()
        proof = subprocess.run(["bash", "dv/scripts/mutant_equiv.sh", row["id"], top] + others, cwd=ROOT,
                               capture_output=True, text=True)
        if proof.returncode == 0:
            return "survived, proven equivalent", "", True
        return outcome, " (equivalence proof failed)", False
    if entry["disposition"] == "test":
        # A survivor of its unit test may still be caught by another test of the suite
        other, outcome_other, _ = run_one(dict(row, test=entry["detail"]))
        if outcome_other == "killed":
            return f"killed by {entry['detail']}", "", True
        return outcome, f" ({entry['detail']}: {outcome_other})", False
    if entry["disposition"] == "waived":
        return "survived, waived", f": {entry['detail']}", True
    return outcome, "", False


def ci_ids():
    """Row ids of the CI subset, one or more per line after an optional comment."""
    ids = []
    with open(CI_LIST) as handle:
        for text in handle:
            ids += text.split("#")[0].split()
    return ids


def relocate():
    with open(TABLE) as handle:
        lines = handle.readlines()
    header = [index for index, text in enumerate(lines) if text.startswith("id,")][0]
    sources = {}
    moved = 0
    gone = 0
    out = lines[: header + 1]
    for text in lines[header + 1:]:
        if text.startswith("#") or not text.strip():
            out.append(text)
            continue
        row = next(csv.DictReader([lines[header], text]))
        if row["file"] not in sources:
            path = os.path.join(ROOT, row["file"])
            sources[row["file"]] = open(path).readlines() if os.path.exists(path) else []
        source = sources[row["file"]]
        old_line = int(row["line"])
        hits = [number for number, body in enumerate(source, start=1) if row["old"] in body]
        if not hits:
            print(f"{row['id']:>3} {row['file']}:{old_line} line gone")
            gone += 1
            out.append(text)
            continue
        new_line = min(hits, key=lambda number: (abs(number - old_line), number))
        if new_line != old_line:
            print(f"{row['id']:>3} {row['file']}:{old_line} moved to line {new_line}")
            moved += 1
            row["line"] = str(new_line)
            buffer = io.StringIO()
            csv.DictWriter(buffer, fieldnames=FIELDS, lineterminator="\n").writerow(row)
            text = buffer.getvalue()
        out.append(text)
    with open(TABLE, "w") as handle:
        handle.writelines(out)
    print(f"relocate: {moved} rows moved, {gone} lines gone")
    return 1 if gone else 0


def run(ids):
    if ids and ids[0] == "--ci":
        ids = ci_ids() + ids[1:]
    table = read_table()
    # An id that names no row fails the run, so that a row gone from the
    # table is never dropped from the CI list unnoticed
    unknown = sorted(set(ids) - {row["id"] for row in table}, key=lambda name: name.zfill(8))
    if unknown:
        print(f"mutants: no row {', '.join(unknown)} in the table")
        print("0 passed, 1 failed")
        return 1
    rows = [row for row in table if not ids or row["id"] in ids]
    if not rows:
        print("mutants: table is empty")
        print("0 passed, 1 failed")
        return 1
    survivors = read_survivors()

    def attempt(row):
        row, outcome, seconds = run_one(row)
        outcome, note, accepted = judge(row, outcome, survivors)
        print(f"done {row['id']:>3} {row['unit']:<8} [{row['test']}] {outcome}{note}", flush=True)
        return row, outcome, seconds, note, accepted

    # Longest runs first, so that none of them starts last. The other rows of
    # a test start only when its first row has ended, because its build
    # leaves in the cache the objects that make test did not. The precompiled
    # header is one of them where a test compiles all its code at -O0: its
    # fast and slow headers are then one cache entry, and gcc never writes
    # the same header twice, so half the objects of make test are never found.
    jobs = int(os.environ.get("MUTANT_JOBS", str(os.cpu_count() or 2)))
    firsts = {}
    others = {}
    for row in sorted(rows, key=lambda r: -suite_seconds(r["test"])):
        if row["test"] in firsts:
            others[row["test"]].append(row)
        else:
            firsts[row["test"]] = row
            others[row["test"]] = []
    futures = []
    with ThreadPoolExecutor(max_workers=jobs) as pool:

        def lead(row):
            outcome = attempt(row)
            futures.extend(pool.submit(attempt, other) for other in others[row["test"]])
            return outcome

        futures.extend(pool.submit(lead, row) for row in firsts.values())
        index = 0
        while index < len(futures):
            futures[index].result()
            index += 1
    results = sorted((future.result() for future in futures), key=lambda item: int(item[0]["id"]))

    killed = 0
    accepted = 0
    waived = 0
    cpu_total = 0.0
    simulated = 0.0
    reports = 0
    hits = 0
    compiles = 0
    for row, outcome, seconds, note, ok in results:
        timing = ""
        if seconds:
            timing = f" ({seconds[0]:.0f} s wall, {seconds[1]:.0f} s CPU"
            cpu_total += seconds[1]
            if seconds[2] is not None:
                timing += f", {seconds[2]:.0f} s simulating"
                simulated += seconds[2]
                reports += 1
            if seconds[3]:
                timing += f", {seconds[3][0]} of {seconds[3][1]} compiles from the cache"
                hits += seconds[3][0]
                compiles += seconds[3][1]
            timing += ")"
        print(f"{row['id']:>3} {row['unit']:<8} {row['file']}:{row['line']} [{row['test']}] {outcome}{note}{timing}")
        killed += outcome == "killed"
        accepted += ok
        waived += outcome == "survived, waived"
    usage = resource.getrusage(resource.RUSAGE_CHILDREN)
    print(f"mutants: {len(results)} runs, {cpu_total:.0f} s CPU in the runs and "
          f"{usage.ru_utime + usage.ru_stime:.0f} s with the proofs (MUTANT_JOBS={jobs})")
    print(f"mutants: {simulated:.0f} s CPU simulating in the {reports} runs that ended with a simulation report "
          f"(an assertion's stop prints none), {hits} of {compiles} compiles from the cache")
    print(f"mutants: {killed} of {len(results)} killed by their own test, {accepted} survivors killed by "
          f"another test, proven equivalent or waived "
          f"({waived} waived, at most 2 allowed)")
    return 0 if killed + accepted == len(results) and waived <= 2 else 1


def main():
    if len(sys.argv) >= 6 and sys.argv[1] == "draw":
        seed = sys.argv[6] if len(sys.argv) > 6 else "kirkcaldy"
        draw(sys.argv[2], sys.argv[3].split(","), int(sys.argv[4]), sys.argv[5], seed)
        return 0
    if len(sys.argv) >= 2 and sys.argv[1] == "run":
        return run(sys.argv[2:])
    if len(sys.argv) == 2 and sys.argv[1] == "relocate":
        return relocate()
    print(__doc__)
    return 2


if __name__ == "__main__":
    sys.exit(main())
