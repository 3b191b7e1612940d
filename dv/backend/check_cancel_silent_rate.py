#!/usr/bin/env python3
"""Victim symbol error rate with a silent source, cancellation off and on, from the two runs of
cancel_silent_rate."""

import argparse
import math
import pathlib
import sys

from check_accuracy import MIN_SYMBOLS, read_records, read_truth
from check_cancel_accuracy import count_victims, read_model_symbols, read_victims

TARGET_RATIO = 1.1
GROUPS = ("silent", "ended")
GROUP_NAMES = {"silent": "source silent since the enable", "ended": "after a source frame at L1 that ended",
               "all": "every victim frame"}
RUNS = ("off", "on")


def read_frames(path):
    """First and last symbol centre (boundary periods) and role of every burst."""
    frames = {}
    for line in path.read_text().splitlines():
        fields = line.split()
        if fields and fields[0] == "burst":
            first = float(fields[7])
            frames[int(fields[1])] = {"first": first, "last": first + 4 * (int(fields[8]) - 1), "role": "-"}
        elif fields and fields[0] == "role":
            frames[int(fields[1])]["role"] = fields[2]
    return frames


def group_victims(bursts, frames, victims, sources):
    """Each victim frame's group, and the problems of a scenario whose sources do not fit it: a victim
    frame is 'silent' when its source sent nothing before it, and 'ended' when the source's last frame
    before it ended before its first symbol."""
    group_of, problems = {}, []
    for burst in sorted(victims):
        source = sources[bursts[burst]["channel"]]
        earlier = [frames[other] for other, b in bursts.items()
                   if b["channel"] == source and frames[other]["role"] == "source"
                   and frames[other]["first"] < frames[burst]["first"]]
        if not earlier:
            group_of[burst] = "silent"
            continue
        group_of[burst] = "ended"
        last = max(frame["last"] for frame in earlier)
        if last >= frames[burst]["first"]:
            problems.append(f"victim burst {burst}: its source's frame is still on air at the victim's first "
                            "symbol")
    return group_of, problems


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("folder", type=pathlib.Path)
    args = parser.parse_args()

    truth = args.folder / "truth.txt"
    try:
        config, bursts = read_truth(truth)
        frames = read_frames(truth)
        victims, sources = read_victims(truth)
        runs = {run: (read_records(args.folder / f"records_{run}.txt"),
                      read_model_symbols(args.folder / f"records_{run}.txt")) for run in RUNS}
    except OSError as error:
        print(f"FAIL: {error}")
        return 1
    group_of, problems = group_victims(bursts, frames, victims, sources)
    for group in GROUPS:
        if group not in group_of.values():
            problems.append(f"no victim frame with the {GROUP_NAMES[group]}")

    print(f"victims at Es/N0 {config['es_n0']} dB, cancellation off and on over the same samples, CANCEL_STEP "
          f"FAST {config['cancel_fast']} SLOW {config['cancel_slow']}")
    rates = {}
    for run in RUNS:
        records, model_symbols = runs[run]
        symbols, errors, full, delivered, miscorrected = count_victims(records, bursts, group_of, GROUPS)
        symbols["all"] = sum(symbols[group] for group in GROUPS)
        errors["all"] = sum(errors[group] for group in GROUPS)
        print(f"cancellation {run}:")
        for group in GROUPS + ("all",):
            members = [burst for burst, value in group_of.items() if group in ("all", value)]
            decided = sum(model_symbols.get(burst, (0, 0))[0] for burst in members)
            wrong = sum(model_symbols.get(burst, (0, 0))[1] for burst in members)
            line = f"  {GROUP_NAMES[group]}: {len(members)} victim frames"
            if group != "all":
                line += (f", {len(delivered[group])} with a record, full-length codewords {full[group][0]}, "
                         f"failed {full[group][1]}")
            print(line)
            if decided:
                print(f"    bit-true model, every payload symbol of the same frames: {wrong} of {decided} wrong "
                      f"({wrong / decided:.4e})")
            if symbols[group] < MIN_SYMBOLS:
                problems.append(f"cancellation {run}, {GROUP_NAMES[group]}: only {symbols[group]} symbols could "
                                f"be counted, at least {MIN_SYMBOLS} are needed")
                continue
            rates[run, group] = errors[group] / symbols[group]
            sigma = math.sqrt(errors[group]) / symbols[group]
            print(f"    RTL symbol error rate {rates[run, group]:.4e} +- {sigma:.1e} ({errors[group]} of "
                  f"{symbols[group]} payload symbols in failed codewords)")
        if miscorrected:
            print(f"  victim codewords decoded to other data without a failure flag: {miscorrected}")

    # A silent source leaves the victim's samples as they came, so most records should repeat
    by_burst = [{r["burst"]: r for r in runs[run][0] if r["burst"] in group_of} for run in RUNS]
    for group in GROUPS:
        both = [b for b, value in group_of.items() if value == group and b in by_burst[0] and b in by_burst[1]]
        same = sum(1 for b in both if all(by_burst[0][b][key] == by_burst[1][b][key]
                                          for key in ("status", "failed", "corrected", "payload")))
        print(f"{GROUP_NAMES[group]}: {len(both)} victim frames with a record in both runs, {same} of them with the "
              "same status, codewords and payload")

    for group in GROUPS + ("all",):
        if ("off", group) not in rates or ("on", group) not in rates:
            continue
        off, on = rates["off", group], rates["on", group]
        limit = TARGET_RATIO * off
        ratio = on / off if off else math.inf if on else 1.0
        print(f"{GROUP_NAMES[group]}: {on:.4e} on against {off:.4e} off, ratio {ratio:.3f}, limit "
              f"{TARGET_RATIO} x = {limit:.4e}")
        if on > limit:
            problems.append(f"{GROUP_NAMES[group]}: symbol error rate {on:.4e} with cancellation above "
                            f"{limit:.4e}")

    for problem in problems:
        print(f"ERROR: {problem}")
    if problems:
        print(f"FAIL: {len(problems)} problems, first: {problems[0]}")
        return 1
    print("PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
