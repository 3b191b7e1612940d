#!/usr/bin/env python3
"""Draw and run one-line RTL faults.

draw: picks lines of the unit RTL with shuf (fixed random source), half of
them control logic (with --since, only lines added or changed after a revision), applies the first operator of a fixed list that fits the
line, and appends the rows to dv/mutants/mutants.tsv. Rows already in the
table are never redrawn or changed.

run: applies each row to its own copy of the repository and runs the row's
test there. A fault is killed when the test fails (a failed assertion or the
cycle watchdog counts), and the test is stopped at the first line that shows
it. A fault that does not build is reported as such and
is not a kill. A surviving fault fails the run unless its row carries a waiver.
"""
import argparse
import concurrent.futures
import os
import re
import shutil
import subprocess
import sys
import threading
import time

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import cpu_slots  # noqa: E402

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
TABLE = os.path.join(ROOT, "dv", "mutants", "mutants.tsv")
COLUMNS = ["id", "unit", "file", "line", "kind", "old", "new", "test", "waiver"]

# File name prefix to unit and the unit test that covers it
UNITS = [
    ("rtl/frontend/lrx_tuner", "tuner", "frontend"),
    ("rtl/frontend/lrx_cic", "cic", "frontend"),
    ("rtl/frontend/lrx_chan_filter", "chan_filter", "frontend"),
    ("rtl/backend/lrx_matched_filter", "matched_filter", "matched_filter"),
    ("rtl/backend/lrx_burst_detect", "burst_detect", "burst_detect"),
    ("rtl/backend/lrx_canceller", "canceller", "canceller"),
    ("rtl/backend/lrx_timing", "timing", "timing"),
    ("rtl/backend/lrx_farrow", "timing", "timing"),
    ("rtl/backend/lrx_detector", "detector", "detector"),
    ("rtl/backend/lrx_frame_sync", "frame_sync", "frame_sync"),
    ("rtl/backend/lrx_sync", "frame_sync", "frame_sync"),
    ("rtl/backend/lrx_header", "frame_sync", "frame_sync"),
    ("rtl/backend/lrx_payload", "payload", "payload"),
    ("rtl/backend/lrx_rs_", "rs_decoder", "rs_decoder"),
    ("rtl/backend/lrx_dma", "dma", "dma"),
    ("rtl/top/lrx_regs", "regs", "regs"),
    ("rtl/common/lrx_fifo", "fifo", "fifo"),
    ("rtl/common/lrx_cordic", "cordic", "cordic"),
]

# Fixed operator list, tried in this order on each drawn line
OPERATORS = [
    (r" == ", " != "),
    (r" != ", " == "),
    (r" && ", " || "),
    (r" \|\| ", " && "),
    (r" < ", " <= "),
    (r" > ", " >= "),
    (r" >= ", " > "),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r" \+ 1", " + 2"),
    (r" \+ ", " - "),
    (r" - ", " + "),
    (r" >>> ", " >> "),
    (r" \^ ", " | "),
    (r" & ", " | "),
    (r"!(?!=)", ""),
]

CONTROL_WORDS = re.compile(
    r"\bif\b|\bcase\b|valid|ready|state|enable|_en\b|count|full|empty|last|first|busy|"
    r"done|open|arm|pending|grant|request|push|pop|stall|hold|fill|free|write|read|bank|"
    r"round_robin|rst|==|!=|&&|\|\||\?")
SKIP = re.compile(r"^\s*(//|`|import|module|endmodule|localparam|parameter|typedef|input|output|"
                  r"logic|wire|reg|genvar|end|begin|always|assign\s+unused|\)|\(|assert|cover|"
                  r"else \$error|\$error)")


def unit_of(path):
    for prefix, unit, test in UNITS:
        if path.startswith(prefix):
            return unit, test
    return None, None


def read_table():
    rows = []
    if os.path.exists(TABLE):
        with open(TABLE) as handle:
            for number, text in enumerate(handle):
                if number == 0 or not text.strip():
                    continue
                rows.append(dict(zip(COLUMNS, text.rstrip("\n").split("\t"))))
    return rows


def write_table(rows):
    os.makedirs(os.path.dirname(TABLE), exist_ok=True)
    with open(TABLE, "w") as handle:
        handle.write("\t".join(COLUMNS) + "\n")
        for row in rows:
            handle.write("\t".join(row.get(c, "") for c in COLUMNS) + "\n")


def changed_lines(since):
    """Lines of each file that were added or changed after the revision since."""
    diff = subprocess.run(["git", "diff", "--unified=0", since, "--", "rtl"], cwd=ROOT,
                          capture_output=True, text=True, check=True).stdout
    changed = {}
    path = None
    for text in diff.split("\n"):
        if text.startswith("+++ "):
            path = text[6:] if text.startswith("+++ b/") else None
        elif text.startswith("@@") and path:
            added = re.match(r"@@ -\S+ \+(\d+)(?:,(\d+))? @@", text)
            first, count = int(added.group(1)), int(added.group(2) or 1)
            changed.setdefault(path, set()).update(range(first, first + count))
    return changed


def candidate_lines(since=None):
    files = subprocess.run(["git", "ls-files", "rtl/frontend", "rtl/backend", "rtl/top",
                            "rtl/common"], cwd=ROOT, capture_output=True, text=True,
                           check=True).stdout.split()
    changed = changed_lines(since) if since else None
    lines = []
    for path in sorted(files):
        unit, _ = unit_of(path)
        if unit is None or not path.endswith(".sv"):
            continue
        in_checks = False
        with open(os.path.join(ROOT, path)) as handle:
            for number, text in enumerate(handle, start=1):
                if text.startswith("`ifndef SYNTHESIS"):
                    in_checks = True
                if text.startswith("`endif"):
                    in_checks = False
                if in_checks or SKIP.match(text) or not text.strip():
                    continue
                if changed is not None and number not in changed.get(path, ()):
                    continue
                lines.append(f"{path}:{number}")
    return lines


def shuffled(items, seed):
    source = os.path.join(ROOT, "build", "mutants", f"seed_{seed}")
    os.makedirs(os.path.dirname(source), exist_ok=True)
    with open(source, "wb") as handle:
        handle.write((f"lappet-rx mutant draw {seed}\n" * 20000).encode())
    result = subprocess.run(["shuf", f"--random-source={source}"], input="\n".join(items),
                            capture_output=True, text=True, check=True)
    return result.stdout.split()


def mutate(text):
    for pattern, replacement in OPERATORS:
        match = re.search(pattern, text)
        if match:
            return text[:match.start()] + replacement + text[match.end():]
    return None


def draw(count, seed, since=None):
    rows = read_table()
    taken = {(r["file"], r["line"]) for r in rows}
    next_id = 1 + max([int(r["id"][1:]) for r in rows], default=0)
    pools = {"control": [], "data": []}
    for item in shuffled(candidate_lines(since), seed):
        path, number = item.rsplit(":", 1)
        if (path, number) in taken:
            continue
        with open(os.path.join(ROOT, path)) as handle:
            text = handle.read().split("\n")[int(number) - 1]
        new = mutate(text)
        if new is None or new == text:
            continue
        kind = "control" if CONTROL_WORDS.search(text) else "data"
        pools[kind].append((path, number, kind, text, new))
    half = count // 2
    chosen = pools["control"][:count - half] + pools["data"][:half]
    for path, number, kind, text, new in chosen:
        unit, test = unit_of(path)
        rows.append({"id": f"M{next_id:02d}", "unit": unit, "file": path, "line": number,
                     "kind": kind, "old": text.strip(), "new": new.strip(), "test": test,
                     "waiver": ""})
        next_id += 1
    write_table(rows)
    print(f"{len(chosen)} rows added, {len(rows)} in the table")


def copy_tree(destination):
    if os.path.exists(destination):
        shutil.rmtree(destination)
    files = subprocess.run(["git", "ls-files", "--cached", "--others", "--exclude-standard"],
                           cwd=ROOT, capture_output=True, text=True, check=True).stdout.split()
    for path in files:
        if not os.path.exists(os.path.join(ROOT, path)):
            continue
        target = os.path.join(destination, path)
        os.makedirs(os.path.dirname(target), exist_ok=True)
        shutil.copy2(os.path.join(ROOT, path), target)


def keep_only_log(workdir, log):
    # A row's copy and its simulator build take about 200 MB: forty rows would
    # fill a small disk, so the copy goes once the row has run and its log stays
    for name in os.listdir(workdir):
        path = os.path.join(workdir, name)
        if os.path.isdir(path) and not os.path.islink(path):
            shutil.rmtree(path, ignore_errors=True)
        else:
            os.remove(path)
    with open(os.path.join(workdir, "mutant.log"), "w") as handle:
        handle.write(log)


def equivalence_proof(row):
    for suffix in (".equiv", ".eqy", ".sby"):
        path = os.path.join(ROOT, "formal", "mutants", row["id"] + suffix)
        if os.path.exists(path):
            return path
    return None


def prove_row(row, timeout):
    command = [sys.executable, os.path.join(ROOT, "formal", "mutants", "equiv.py"), "--jobs", "2",
               row["id"]]
    log, code, timed_out, seconds = run_until_failure(command, timeout, stop_on_kill=False)
    if timed_out:
        return "wall time-out", seconds
    if code == 3:
        return "line gone", seconds
    return ("proved equivalent" if code == 0 else "equivalence not proved"), seconds


def child_env():
    # Each row's make is its own build: drop a parent make's job server and -j,
    # so that the rows run at the parallelism of --jobs and no more
    env = dict(os.environ)
    flags = env.get("MAKEFLAGS", "")
    head, separator, variables = flags.partition(" -- ")
    if not separator and flags.startswith("-- "):
        head, variables, separator = "", flags[3:], " -- "
    head = re.sub(r"(^|\s)(-j\d*|--jobserver-(auth|fds)=\S+)(?=\s|$)", " ", head).strip()
    env["MAKEFLAGS"] = f"{head}{separator}{variables}" if separator else head
    env.pop("MFLAGS", None)
    # A row's copy would otherwise start an empty compile cache of its own when
    # the runner is called without make, which exports the cache of the tree
    env.setdefault("CCACHE_DIR", os.path.join(ROOT, "build", "ccache"))
    env.setdefault("CCACHE_BASEDIR", ROOT)
    return env


def read_durations(path):
    """Expected seconds per test, '<test> <seconds>' a line (scripts/test_durations.txt)."""
    durations = {}
    if path and os.path.exists(path):
        with open(path) as handle:
            for line in handle:
                fields = line.split("#", 1)[0].split()
                if len(fields) >= 2:
                    try:
                        durations[fields[0]] = float(fields[1])
                    except ValueError:
                        pass
    return durations


def run_row_in_slot(row, timeout, slots, jobs):
    # The tests of make ci take free slots first: the rows wait until every test
    # has started, and then ask for a slot five times less often than the tests
    with cpu_slots.slot(slots, jobs, poll=1.0, after_tests=True):
        return run_row(row, timeout)


def run_row(row, timeout):
    # A fault whose survival was answered by an equivalence proof runs that proof
    if equivalence_proof(row):
        return prove_row(row, timeout)
    workdir = os.path.join(ROOT, "build", "mutants", row["id"])
    copy_tree(workdir)
    path = os.path.join(workdir, row["file"])
    with open(path) as handle:
        lines = handle.read().split("\n")
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        return "line gone", 0.0
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"]
    with open(path, "w") as handle:
        handle.write("\n".join(lines))
    command = ["make", "-C", workdir, f"test-{row['test']}"]
    log, code, timed_out, seconds = run_until_failure(command, timeout)
    keep_only_log(workdir, log)
    if timed_out:
        return "wall time-out", seconds
    return verdict(log, code), seconds


def verdict(log, code):
    if re.search(r"%Error.*(syntax|Cannot find|not found)|error: ", log) and "PASS" not in log \
            and "FAIL" not in log:
        return "does not build"
    if log.endswith(STOPPED):
        return "killed"
    passed = code == 0 and re.search(r"^PASS", log, re.M) and not re.search(
        r"^(FAIL|%Error|%Fatal)|Assertion failed", log, re.M)
    return "survived" if passed else "killed"


# A line that already decides the verdict (killed). The row's make is stopped
# there, because a test that loops over its scenarios would otherwise run them
# all after the first failure. Build errors are not among these lines, so a
# fault that does not build still runs its make to the end.
KILL_LINE = re.compile(r"^(FAIL\b|%Fatal)|Assertion failed")
STOPPED = "\nmutants: stopped at the first failure\n"


TICKS = os.sysconf("SC_CLK_TCK")


def session_seconds(session):
    """Processor seconds of the live processes of a session, with their reaped children."""
    total = 0
    for name in os.listdir("/proc"):
        if not name.isdigit():
            continue
        try:
            with open(f"/proc/{name}/stat") as handle:
                fields = handle.read().rsplit(")", 1)[1].split()
        except OSError:
            continue
        # Fields after the name: state is 0, session is 3, utime to cstime are 11 to 14
        if int(fields[3]) == session:
            total += sum(int(value) for value in fields[11:15])
    return total / TICKS


def run_until_failure(command, timeout, stop_on_kill=True):
    """Output, exit code, time-out and processor seconds of command, which is stopped at
    its first KILL_LINE unless stop_on_kill is false."""
    process = subprocess.Popen(command, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True,
                               errors="replace", env=child_env(), start_new_session=True)
    expired = threading.Event()
    seconds_at_stop = []

    def expire():
        expired.set()
        seconds_at_stop.append(session_seconds(process.pid))
        stop(process)

    timer = threading.Timer(timeout, expire)
    timer.start()
    lines = []
    stopped = False
    try:
        for line in process.stdout:
            lines.append(line)
            if stop_on_kill and KILL_LINE.search(line) and not stopped:
                stopped = True
                seconds_at_stop.append(session_seconds(process.pid))
                stop(process)
        # A make that ran to its end has reaped every process of its session, so its
        # own usage covers them all; a stopped one is counted at the moment of the stop
        _, status, usage = os.wait4(process.pid, 0)
        process.returncode = os.waitstatus_to_exitcode(status)
    finally:
        timer.cancel()
    log = "".join(lines)
    if stopped and not expired.is_set():
        log += STOPPED
    seconds = seconds_at_stop[0] if seconds_at_stop else usage.ru_utime + usage.ru_stime
    return log, process.returncode, expired.is_set() and not stopped, seconds


def stop(process):
    try:
        os.killpg(process.pid, 9)
    except ProcessLookupError:
        pass


def run(units, ids, timeout, jobs, durations_path=None, slots=None):
    rows = read_table()
    selected = [r for r in rows if (not units or r["unit"] in units) and (not ids or r["id"] in ids)]
    if not selected:
        print("no mutant rows selected")
        return 1
    failures = 0
    # Longest rows first: a 'mutant:<id>' line of the durations table, else the
    # expected time of the row's test; equivalence proofs and unknown tests count
    # as long (600 s). Results print in table order.
    durations = read_durations(durations_path)
    def expected(row):
        if "mutant:" + row["id"] in durations:
            return durations["mutant:" + row["id"]]
        return 600 if equivalence_proof(row) else durations.get(row["test"], 600)

    # Rows of one test take turns: the first row of every test starts before
    # the second of any, so that a row's build finds the test bench and the
    # unchanged model files in the compile cache that the test's first row left
    # there. A row with a line of its own (a proof, or a waived survivor that
    # runs its whole test) is placed by that line alone, so that it does not
    # start last and run on after every other row.
    turn = {}
    seen = {}
    for index, row in enumerate(selected):
        own = equivalence_proof(row) or "mutant:" + row["id"] in durations
        group = row["id"] if own else row["test"]
        turn[index] = seen.get(group, 0)
        seen[group] = turn[index] + 1
    order = sorted(range(len(selected)), key=lambda index: (turn[index], -expected(selected[index]), index))
    started = time.monotonic()
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        futures = {index: pool.submit(run_row_in_slot, selected[index], timeout, slots, jobs) for index in order}
        results = [futures[index].result() for index in range(len(selected))]
    for row, (outcome, seconds) in zip(selected, results):
        waived = outcome == "survived" and row["waiver"]
        test = "proof" if equivalence_proof(row) else row["test"]
        print(f"{row['id']}\t{row['unit']}\t{test}\t{outcome}\t{seconds:.0f} s processor"
              + (f"\twaived: {row['waiver']}" if waived else ""))
        if outcome in ("does not build", "line gone"):
            print(f"{row['id']}: the row leaves the table ({outcome})")
        elif outcome in ("survived", "wall time-out", "equivalence not proved") and not waived:
            failures += 1
    waivers = sum(1 for r in rows if r["waiver"])
    if waivers > 2:
        print(f"{waivers} waivers in the table, at most 2 are allowed")
        failures += 1
    print(f"mutants: {len(selected)} rows in {time.monotonic() - started:.0f} s on {jobs} slots, "
          f"{sum(seconds for _, seconds in results):.0f} processor seconds")
    print(f"{len(selected)} run, {failures} not killed")
    return 1 if failures else 0


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    draw_parser = sub.add_parser("draw")
    draw_parser.add_argument("--count", type=int, default=30)
    draw_parser.add_argument("--seed", default="1")
    draw_parser.add_argument("--since", default=None,
                             help="draw only lines added or changed after this revision")
    run_parser = sub.add_parser("run")
    run_parser.add_argument("--unit", action="append", default=[])
    run_parser.add_argument("--id", action="append", default=[])
    run_parser.add_argument("--timeout", type=int, default=900)
    run_parser.add_argument("--jobs", type=int, default=4)
    run_parser.add_argument("--durations", default=os.path.join(ROOT, "scripts", "test_durations.txt"),
                            help="expected seconds per test, for the start order of the rows")
    run_parser.add_argument("--slots", default=None,
                            help="folder of processor slots shared with scripts/run_tests.py (at most --jobs)")
    args = parser.parse_args()
    if args.command == "draw":
        draw(args.count, args.seed, args.since)
        return 0
    return run(args.unit, args.id, args.timeout, args.jobs, args.durations, args.slots)


if __name__ == "__main__":
    sys.exit(main())
