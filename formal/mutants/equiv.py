#!/usr/bin/env python3
"""Run the equivalence proofs of the fault table rows in formal/mutants.

Each row with a proof has one of these in formal/mutants:

  <id>.equiv  gold and gate reads ([gold] and [gate] sections), proved in one
              Yosys run by equiv_make, equiv_simple, equiv_induct and
              equiv_status -assert
  <id>.eqy    eqy job, gold against the mutated copy
  <id>.sby    SymbiYosys miter, prepared by <id>_prepare.ys and <id>_miter.py
              when those exist

The mutated copy is written into build/mutants_equiv/src first, where the
proof scripts read it.

Exit status: 0 when every row is proved, 1 when any row is not proved, and 3
when nothing failed but some rows have lost their lines (they leave the table,
as in the fault runner).
"""
import argparse
import os
import re
import subprocess
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(os.path.dirname(HERE))


def run(command, log, cwd=ROOT):
    with open(log, "w") as handle:
        result = subprocess.run(command, cwd=cwd, stdout=handle, stderr=subprocess.STDOUT,
                                env=dict(os.environ, TMPDIR=os.environ.get("TMPDIR", "/tmp")))
    return result.returncode


def sections(path):
    """Lines of each [section] of a job file, comments and blank lines left out."""
    found = {}
    name = None
    with open(path) as handle:
        for text in handle:
            line = text.strip()
            if not line or line.startswith("#"):
                continue
            header = re.fullmatch(r"\[(.+)\]", line)
            if header:
                name = header.group(1)
                found.setdefault(name, [])
            elif name:
                found[name].append(line)
    return found


def direct_script(job_file):
    """One Yosys script that proves the gold and gate reads of a job equal."""
    job = sections(job_file)
    gold, gate = job["gold"], job["gate"]
    top = re.search(r"prep -top (\S+)", " ".join(gold)).group(1)
    boxes = sorted(set(re.findall(r"--blackboxed-module (\S+)", " ".join(gold + gate))))

    # The macros stay black boxes: equiv_make merges each gold and gate pair
    # into one cell whose inputs are compared, and the solvers leave them out,
    # so their outputs are free values shared by both designs
    without_boxes = "*" + "".join(f" t:{box} %d" for box in boxes)

    lines = gold + ["opt -keepdc", f"rename {top} gold", "design -stash gold"]
    lines += gate + ["opt -keepdc", f"rename {top} gate", "design -stash gate"]
    lines += ["design -copy-from gold -as gold gold", "design -copy-from gate -as gate gate"]
    lines += [f"design -copy-from gold ={box}" for box in boxes]
    lines += [
        "equiv_make gold gate equiv",
        "hierarchy -top equiv",
        "equiv_status",
        f"equiv_simple {without_boxes}",
        f"equiv_induct {without_boxes}",
        "equiv_status -assert",
    ]
    return "\n".join(lines) + "\n"


def prove_direct(job_file, workdir):
    script = os.path.join(workdir, "direct.ys")
    with open(script, "w") as handle:
        handle.write(direct_script(job_file))
    log = os.path.join(workdir, "direct.log")
    code = run(["yosys", "-q", "-l", log, "-s", script], os.path.join(workdir, "direct.out"))
    with open(log) as handle:
        text = handle.read()
    return code == 0 and "Equivalence successfully proven!" in text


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

    direct_file = os.path.join(HERE, f"{mutant}.equiv")
    eqy_file = os.path.join(HERE, f"{mutant}.eqy")
    sby_file = os.path.join(HERE, f"{mutant}.sby")
    if os.path.exists(direct_file):
        return "proved (equiv)" if prove_direct(direct_file, workdir) else "not proved (equiv)"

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
