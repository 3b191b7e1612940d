#!/usr/bin/env python3
"""Run the registered test targets and check the results against the known issues."""

import argparse
import concurrent.futures
import os
import re
import shlex
import subprocess
import sys
import time

PASS_LINE = re.compile(r"^\s*PASS\b")
FAIL_LINE = re.compile(r"^\s*(FAIL\b|%Error|%Fatal)|Assertion failed")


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


def child_makeflags():
    # Keep the flags and command-line variables but drop the parent's job server
    # and -j, because each test is its own make call and the runner sets the parallelism.
    flags = os.environ.get("MAKEFLAGS", "")
    head, separator, variables = flags.partition(" -- ")
    if not separator and flags.startswith("-- "):
        head, variables, separator = "", flags[3:], " -- "
    head = re.sub(r"(^|\s)(-j\d*|--jobserver-(auth|fds)=\S+)(?=\s|$)", " ", head).strip()
    return f"{head}{separator}{variables}" if separator else head


def run_one(name, args):
    log_dir = args.log_dir or os.path.join(args.build, name)
    os.makedirs(log_dir, exist_ok=True)
    os.makedirs(os.path.join(args.build, name), exist_ok=True)
    log_path = os.path.join(log_dir, "test.log" if not args.log_dir else f"{name}.log")
    command = shlex.split(args.make) + ["--no-print-directory", f"test-{name}"]
    command += args.set
    if args.coverage_dir:
        data = os.path.abspath(os.path.join(args.coverage_dir, f"{name}.dat"))
        command.append(f"VL_RUN_ARGS={args.run_args} +verilator+coverage+file+{data}")
    env = dict(os.environ)
    env["MAKEFLAGS"] = child_makeflags()
    env.pop("MFLAGS", None)
    start = time.monotonic()
    timed_out = False
    with open(log_path, "w", encoding="utf-8") as log:
        log.write("$ " + " ".join(shlex.quote(word) for word in command) + "\n")
        log.flush()
        process = subprocess.Popen(command, stdout=log, stderr=subprocess.STDOUT,
                                   env=env, start_new_session=True)
        try:
            code = process.wait(timeout=args.timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, 9)
            process.wait()
            code = -9
            timed_out = True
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
    return name, not reason, reason, seconds, log_path


def main():
    parser = argparse.ArgumentParser(description=__doc__)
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
                        help="a VAR=value passed to every test's make call")
    parser.add_argument("--no-fail", action="store_true",
                        help="report only, exit 0 whatever the results")
    args = parser.parse_args()

    tests = list(dict.fromkeys(args.tests))
    if not tests:
        print("test: ERROR: no tests are registered (TESTS is empty)", file=sys.stderr)
        return 1
    known = read_known_issues(args.known)

    results = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        futures = [pool.submit(run_one, name, args) for name in tests]
        for future in concurrent.futures.as_completed(futures):
            name, passed, reason, seconds, log_path = future.result()
            print(f"  {'done' if passed else 'FAIL'} {name} ({seconds:.0f} s)", flush=True)
            results.append((name, passed, reason, seconds, log_path))
    results.sort()

    unexpected = []
    width = max(len(name) for name in tests)
    print()
    print(f"{'test':<{width}}  {'result':<12}  {'time':>6}  detail")
    print(f"{'-' * width}  {'-' * 12}  {'-' * 6}  {'-' * 40}")
    for name, passed, reason, seconds, log_path in results:
        if passed and name in known:
            result, detail = "PASS", f"listed as known issue but passes: {known[name]}"
        elif passed:
            result, detail = "PASS", ""
        elif name in known:
            result, detail = "KNOWN-FAIL", f"{known[name]} [{reason}] ({log_path})"
        else:
            result, detail = "FAIL", f"{reason} ({log_path})"
            unexpected.append(name)
        print(f"{name:<{width}}  {result:<12}  {seconds:>5.0f}s  {detail}")
    for name in sorted(set(known) - set(tests)):
        print(f"note: {args.known} lists {name}, which is not a registered test")

    passed_count = sum(1 for result in results if result[1])
    print()
    print(f"{passed_count} passed, {len(results) - passed_count} failed "
          f"({len(results) - passed_count - len(unexpected)} known), {len(unexpected)} unexpected")
    if unexpected and not args.no_fail:
        print("test: FAILED: " + " ".join(unexpected), file=sys.stderr)
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
