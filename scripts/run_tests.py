#!/usr/bin/env python3
"""Run the registered test targets and check the results against the known issues.

The tests start longest first, from the expected times in a durations table
(scripts/test_durations.txt), so that the long simulations do not end up at
the tail of the run. A test the table does not know starts with the long ones
(it is given --default-seconds). After the run each job's processor seconds
(user and system, of its make and every process below it) are written to
<build>/test_durations.txt in the same format, with the wall seconds as a
comment, to refresh the table.

In a coverage run (--coverage-dir), a test named with --uninstrumented is
measured by test-<name> in a build without coverage instrumentation, and that
run gives its verdict. If the test is also named with --cover-instances, the
make target cover-<name> (a shorter instance of the same test) runs in the
coverage build, writes the test's coverage data and must pass too. Every other
test runs once, in the coverage build.
"""

import argparse
import concurrent.futures
import os
import re
import shlex
import subprocess
import sys
import time

import cpu_slots

PASS_LINE = re.compile(r"^\s*PASS\b")
FAIL_LINE = re.compile(r"^\s*(FAIL\b|%Error|%Fatal)|Assertion failed")
COVER_SUFFIX = ":cover"


def read_known_issues(path):
    known = {}
    if not os.path.exists(path):
        return known
    with open(path, encoding="utf-8") as handle:
        for number, line in enumerate(handle, 1):
            line = line.split("#", 1)[0].strip()
            if not line:
                continue
            fields = line.split(None, 1)
            if len(fields) < 2:
                sys.exit(f"{path}:{number}: a known issue needs a test name and a reason")
            known[fields[0]] = fields[1]
    return known


def read_durations(path):
    """Expected seconds per job: '<test> <seconds>' or '<test>:cover <seconds>' a line."""
    durations = {}
    if not path or not os.path.exists(path):
        return durations
    with open(path, encoding="utf-8") as handle:
        for number, line in enumerate(handle, 1):
            line = line.split("#", 1)[0].strip()
            if not line:
                continue
            fields = line.split()
            try:
                durations[fields[0]] = float(fields[1])
            except (IndexError, ValueError):
                sys.exit(f"{path}:{number}: a duration line is '<test> <seconds>'")
    return durations


def write_durations(path, results):
    os.makedirs(os.path.dirname(path) or ".", exist_ok=True)
    with open(path, "w", encoding="utf-8") as handle:
        handle.write("# Measured by scripts/run_tests.py: <job> <processor seconds> # <wall seconds>\n")
        for job in sorted(results, key=lambda job: -job.processor):
            handle.write(f"{job.key} {job.processor:.0f} # {job.seconds:.0f}\n")


def split_names(values):
    names = set()
    for value in values:
        names.update(value.split())
    return names


def child_makeflags():
    # Keep the flags and command-line variables but drop the parent's job server
    # and -j, because each test is its own make call and the runner sets the parallelism.
    flags = os.environ.get("MAKEFLAGS", "")
    head, separator, variables = flags.partition(" -- ")
    if not separator and flags.startswith("-- "):
        head, variables, separator = "", flags[3:], " -- "
    head = re.sub(r"(^|\s)(-j\d*|--jobserver-(auth|fds)=\S+)(?=\s|$)", " ", head).strip()
    return f"{head}{separator}{variables}" if separator else head


class Job:
    """One make call: the test's own run, or the coverage instance of a measured test."""

    def __init__(self, name, cover_instance, instrumented):
        self.name = name
        self.cover_instance = cover_instance
        self.instrumented = instrumented
        self.key = name + (COVER_SUFFIX if cover_instance else "")
        self.label = name + (" (coverage instance)" if cover_instance else "")
        self.passed = False
        self.reason = ""
        self.seconds = 0.0
        self.processor = 0.0
        self.log_path = ""
        self.no_data = False
        self.started = False


def run_one(job, args):
    name = job.name
    log_dir = args.log_dir or os.path.join(args.build, name)
    os.makedirs(log_dir, exist_ok=True)
    os.makedirs(os.path.join(args.build, name), exist_ok=True)
    if args.log_dir:
        log_name = f"{name}.cover.log" if job.cover_instance else f"{name}.log"
    else:
        log_name = "cover.log" if job.cover_instance else "test.log"
    log_path = os.path.join(log_dir, log_name)
    target = f"cover-{name}" if job.cover_instance else f"test-{name}"
    command = shlex.split(args.make) + ["--no-print-directory", target]
    data = None
    if job.instrumented or not args.coverage_dir:
        command += args.set
    if job.instrumented and args.coverage_dir:
        data = os.path.abspath(os.path.join(args.coverage_dir, f"{name}.dat"))
        command.append(f"VL_RUN_ARGS={args.run_args} +verilator+coverage+file+{data}")
    env = dict(os.environ)
    env["MAKEFLAGS"] = child_makeflags()
    env.pop("MFLAGS", None)
    with cpu_slots.slot(args.slots, args.jobs, poll=0.2):
        job.started = True
        if all(other.started for other in args.all_jobs):
            cpu_slots.clear_tests_queued(args.slots)
        return run_command(job, args, command, env, log_path, data)


def run_command(job, args, command, env, log_path, data):
    start = time.monotonic()
    timed_out = False
    with open(log_path, "w", encoding="utf-8") as log:
        log.write("$ " + " ".join(shlex.quote(word) for word in command) + "\n")
        log.flush()
        process = subprocess.Popen(command, stdout=log, stderr=subprocess.STDOUT,
                                   env=env, start_new_session=True)
        code, usage, timed_out = wait_with_usage(process, args.timeout)
    seconds = time.monotonic() - start
    with open(log_path, encoding="utf-8", errors="replace") as log:
        lines = log.read().splitlines()
    passed_line = any(PASS_LINE.search(line) for line in lines)
    failures = [line.strip() for line in lines if FAIL_LINE.search(line)]
    if timed_out:
        reason = f"timed out after {args.timeout} s"
    elif code != 0:
        reason = failures[-1] if failures else f"exit code {code}"
    elif failures:
        reason = failures[-1]
    elif not passed_line:
        reason = "exit code 0 but no PASS line"
    else:
        reason = ""
    if job.cover_instance and reason:
        reason = f"coverage instance: {reason}"
    job.passed = not reason
    job.reason = reason
    job.seconds = seconds
    job.processor = usage
    job.log_path = log_path
    job.no_data = data is not None and not wrote_data(data, job.name, start)
    return job


def wait_with_usage(process, timeout):
    """Exit code, processor seconds (user and system, the make call and every
    process it waited for) and whether the timeout killed it."""
    deadline = time.monotonic() + timeout
    timed_out = False
    while True:
        pid, status, usage = os.wait4(process.pid, os.WNOHANG)
        if pid:
            break
        if time.monotonic() > deadline and not timed_out:
            os.killpg(process.pid, 9)
            timed_out = True
        time.sleep(0.2)
    # Popen must not wait for the process again
    process.returncode = os.waitstatus_to_exitcode(status)
    code = -9 if timed_out else process.returncode
    return code, usage.ru_utime + usage.ru_stime, timed_out


def wrote_data(data, name, start):
    # A harness may write one file per scenario (<name>_<scenario>.dat) instead of <name>.dat
    folder = os.path.dirname(data)
    try:
        files = os.listdir(folder)
    except OSError:
        return False
    wall_start = time.time() - (time.monotonic() - start)
    return any(file.startswith(name) and file.endswith(".dat")
               and os.path.getmtime(os.path.join(folder, file)) >= wall_start - 1 for file in files)


def plan_jobs(tests, args):
    coverage = bool(args.coverage_dir)
    uninstrumented = split_names(args.uninstrumented) if coverage else set()
    cover_instances = split_names(args.cover_instances)
    jobs = []
    for name in tests:
        if name in uninstrumented:
            jobs.append(Job(name, cover_instance=False, instrumented=False))
            if name in cover_instances:
                jobs.append(Job(name, cover_instance=True, instrumented=True))
        else:
            jobs.append(Job(name, cover_instance=False, instrumented=coverage))
    durations = read_durations(args.durations)
    # Longest first; unknown jobs with the long ones; ties by name
    jobs.sort(key=lambda job: (-durations.get(job.key, args.default_seconds), job.key))
    return jobs, uninstrumented, cover_instances


def main():
    parser = argparse.ArgumentParser(description=__doc__,
                                     formatter_class=argparse.RawDescriptionHelpFormatter)
    parser.add_argument("tests", nargs="*")
    parser.add_argument("--make", default="make")
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--timeout", type=int, default=1800)
    parser.add_argument("--known", default="dv/known_issues.txt")
    parser.add_argument("--build", default="build")
    parser.add_argument("--log-dir")
    parser.add_argument("--coverage-dir")
    parser.add_argument("--run-args", default="")
    parser.add_argument("--set", action="append", default=[],
                        help="a VAR=value passed to every make call, in a coverage run to every "
                             "instrumented one")
    parser.add_argument("--uninstrumented", action="append", default=[],
                        help="tests (space separated) measured without coverage in a coverage run")
    parser.add_argument("--cover-instances", action="append", default=[],
                        help="measured tests (space separated) whose cover-<name> target gives their coverage")
    parser.add_argument("--durations", default=None,
                        help="expected seconds per test, '<test> <seconds>' a line, for the start order")
    parser.add_argument("--default-seconds", type=float, default=600,
                        help="expected seconds of a test the durations table does not list")
    parser.add_argument("--slots", default=None,
                        help="folder of processor slots shared with scripts/mutants.py (at most --jobs)")
    parser.add_argument("--no-fail", action="store_true",
                        help="report only, exit 0 whatever the results")
    args = parser.parse_args()

    tests = list(dict.fromkeys(args.tests))
    if not tests:
        cpu_slots.clear_tests_queued(args.slots)
        print("test: ERROR: no tests are registered (TESTS is empty)", file=sys.stderr)
        return 1
    known = read_known_issues(args.known)
    jobs, uninstrumented, cover_instances = plan_jobs(tests, args)
    if args.coverage_dir and uninstrumented & set(tests):
        print(f"test: {len(uninstrumented & set(tests))} tests measured without coverage instrumentation, "
              f"{len(cover_instances & uninstrumented & set(tests))} of them with a coverage instance")

    started = time.monotonic()
    args.all_jobs = jobs
    try:
        with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
            futures = [pool.submit(run_one, job, args) for job in jobs]
            for future in concurrent.futures.as_completed(futures):
                job = future.result()
                print(f"  {'done' if job.passed else 'FAIL'} {job.label} ({job.seconds:.0f} s, "
                      f"{job.processor:.0f} processor s)", flush=True)
    finally:
        cpu_slots.clear_tests_queued(args.slots)
    wall = time.monotonic() - started
    write_durations(os.path.join(args.build, "test_durations.txt"), jobs)

    by_test = {}
    for job in jobs:
        by_test.setdefault(job.name, []).append(job)

    unexpected = []
    width = max(len(name) for name in tests)
    print()
    print(f"{'test':<{width}}  {'result':<12}  {'time':>6}  detail")
    print(f"{'-' * width}  {'-' * 12}  {'-' * 6}  {'-' * 40}")
    passed_count = 0
    for name in sorted(by_test):
        test_jobs = by_test[name]
        failed = [job for job in test_jobs if not job.passed]
        passed = not failed
        reason = "; ".join(job.reason for job in failed)
        log_path = failed[0].log_path if failed else test_jobs[0].log_path
        seconds = next(job.seconds for job in test_jobs if not job.cover_instance)
        notes = []
        if args.coverage_dir and name in uninstrumented:
            cover = [job for job in test_jobs if job.cover_instance]
            notes.append("measured without coverage"
                         + (f", coverage instance {cover[0].seconds:.0f} s" if cover else ", no coverage instance"))
        if passed and name in known:
            result, detail = "PASS", f"listed as known issue but passes: {known[name]}"
        elif passed:
            result, detail = "PASS", ""
        elif name in known:
            result, detail = "KNOWN-FAIL", f"{known[name]} [{reason}] ({log_path})"
        else:
            result, detail = "FAIL", f"{reason} ({log_path})"
            unexpected.append(name)
        passed_count += passed
        detail = "; ".join([detail] + notes if detail else notes)
        print(f"{name:<{width}}  {result:<12}  {seconds:>5.0f}s  {detail}")
    for name in sorted(set(known) - set(tests)):
        print(f"note: {args.known} lists {name}, which is not a registered test")
    no_data = sorted(job.label for job in jobs if job.passed and job.no_data)
    if no_data:
        print(f"note: {len(no_data)} coverage runs wrote no coverage data (no Verilator model, or a harness "
              f"that does not write it): {' '.join(no_data)}")

    print()
    print(f"{passed_count} passed, {len(by_test) - passed_count} failed "
          f"({len(by_test) - passed_count - len(unexpected)} known), {len(unexpected)} unexpected, "
          f"{len(jobs)} runs in {wall:.0f} s on {args.jobs} slots")
    if unexpected and not args.no_fail:
        print("test: FAILED: " + " ".join(unexpected), file=sys.stderr)
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
