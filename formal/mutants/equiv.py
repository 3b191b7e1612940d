#!/usr/bin/env python3
"""Run the equivalence proofs of the fault table rows in formal/mutants.

Each row with a proof has formal/mutants/<id>.eqy (eqy, gold against the
mutated copy) or formal/mutants/<id>.sby (SymbiYosys miter, prepared by
<id>_prepare.ys and <id>_miter.py when those exist). The mutated copy is
written into build/mutants_equiv/src first, where the proof scripts read it.

Exit status: 0 when every row is proved, 1 when any row is not proved, and 3
when nothing failed but some rows have lost their lines (they leave the table,
as in the fault runner).
"""
import argparse
import os
import subprocess
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(os.path.dirname(HERE))


def run(command, log, cwd=ROOT):
    with open(log, "w") as handle:
        result = subprocess.run(command, cwd=cwd, stdout=handle, stderr=subprocess.STDOUT,
                                env=dict(os.environ, TMPDIR=os.environ.get("TMPDIR", "/tmp")))
    return result.returncode


def prove(mutant, build, jobs):
    workdir = os.path.join(build, mutant)
    os.makedirs(workdir, exist_ok=True)
    source = os.path.join(build, "src", mutant)
    mutate = run([sys.executable, os.path.join(HERE, "mutate.py"), "--id", mutant, "--out",
                  source], os.path.join(workdir, "mutate.log"))
    if mutate != 0:
        with open(os.path.join(workdir, "mutate.log")) as handle:
            reason = handle.read().strip()
        if "no longer matches" in reason or "not in the fault table" in reason:
            return "line gone"
        return "mutation failed"

    eqy_file = os.path.join(HERE, f"{mutant}.eqy")
    sby_file = os.path.join(HERE, f"{mutant}.sby")
    if os.path.exists(eqy_file):
        eqy_dir = os.path.join(workdir, "eqy")
        code = run(["eqy", "-f", "-j", str(jobs), "-d", eqy_dir, eqy_file],
                   os.path.join(workdir, "eqy.log"))
        proved = code == 0 and os.path.exists(os.path.join(eqy_dir, "PASS"))
        return "proved (eqy)" if proved else "not proved (eqy)"

    if os.path.exists(sby_file):
        prepare = os.path.join(HERE, f"{mutant}_prepare.ys")
        miter = os.path.join(HERE, f"{mutant}_miter.py")
        if os.path.exists(prepare):
            if run(["yosys", "-q", "-s", prepare], os.path.join(workdir, "prepare.log")) != 0:
                return "prepare failed"
        if os.path.exists(miter):
            with open(os.path.join(workdir, "miter.sv"), "w") as handle:
                code = subprocess.run([sys.executable, miter,
                                       os.path.join(workdir, "ports.json")],
                                      cwd=ROOT, stdout=handle).returncode
            if code != 0:
                return "miter failed"
        sby_dir = os.path.relpath(os.path.join(workdir, "sby"), HERE)
        code = run(["sby", "-f", f"{mutant}.sby", "-d", sby_dir],
                   os.path.join(workdir, "sby.log"), cwd=HERE)
        status_file = os.path.join(workdir, "sby", "status")
        status = ""
        if os.path.exists(status_file):
            with open(status_file) as handle:
                words = handle.read().split()
            status = words[0] if words else ""
        return "proved (sby)" if code == 0 and status == "PASS" else "not proved (sby)"

    return "no proof file"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("ids", nargs="+")
    args = parser.parse_args()

    build = os.path.join(ROOT, "build", "mutants_equiv")
    failures = 0
    gone = 0
    for mutant in args.ids:
        outcome = prove(mutant, build, args.jobs)
        print(f"{mutant}\t{outcome}", flush=True)
        if outcome == "line gone":
            gone += 1
            print(f"{mutant}: the row leaves the table (line gone)")
        elif not outcome.startswith("proved"):
            failures += 1
    print(f"{len(args.ids)} proofs run, {failures} not proved, {gone} lines gone")
    if failures:
        return 1
    return 3 if gone else 0


if __name__ == "__main__":
    sys.exit(main())
