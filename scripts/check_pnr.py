#!/usr/bin/env python3
"""Pass criteria of the layout, read from the reports of the OpenROAD flow.

Fails (exit 1) unless every signal net is routed, the router left no DRC
violation, the worst setup and hold slack is not negative at any corner, the
constraints give every data port a minimum and a maximum delay, and the timer
finds no untimed endpoint. Prints the figures for the README either way.

The DRC report counts only with the record that the hook after detailed routing
writes once its repair and DRC check have passed. The record names the report's
size and time, and the report, the record and the routed database of the step
must follow the step's input in that order, so a report from before the repair
or from an earlier run fails.
"""

import argparse
import json
import re
import sys
from pathlib import Path


def read_metrics(log_dir):
    """All metrics of the flow's steps, later steps over earlier ones, and the
    files that could not be read or parsed."""
    metrics = {}
    unreadable = []
    for path in sorted(log_dir.glob("*.json")):
        try:
            data = json.loads(path.read_text())
        except (OSError, ValueError) as error:
            unreadable.append("%s (%s)" % (path, error))
            continue
        if not isinstance(data, dict):
            unreadable.append("%s (not a table of metrics)" % path)
            continue
        metrics.update(data)
    return metrics, unreadable


DRC_REPORT = "5_route_drc.rpt"
ROUTE_RECORD = "lrx_route_check.rpt"


def route_check(reports, results):
    """Misses of the evidence that the DRC report was written after the repair
    of the detailed-route step, for the routes that the step wrote."""
    misses = []
    report, record = reports / DRC_REPORT, reports / ROUTE_RECORD
    step_input, step_output = results / "5_1_grt.odb", results / "5_2_route.odb"
    for what, path in (("DRC report", report), ("record of the post-route check", record),
                       ("global route of the step", step_input),
                       ("detailed route of the step", step_output)):
        if not path.is_file():
            misses.append("%s %s does not exist" % (what, path))
    if misses:
        return misses

    done = set()
    named = None
    for line in record.read_text(errors="replace").splitlines():
        words = line.split()
        if words in (["repair", "done"], ["drc_check", "done"]):
            done.add(words[0])
        elif words[:1] == ["drc_report"] and len(words) == 4 and words[2].isdigit() \
                and words[3].isdigit():
            named = (words[1], int(words[2]), int(words[3]))
        else:
            misses.append("unparsed line in %s: %r" % (record, line))
    for step in ("repair", "drc_check"):
        if step not in done:
            misses.append("%s does not record a finished %s" % (record, step))
    if named is None:
        misses.append("%s names no DRC report" % record)
    else:
        status = report.stat()
        if named != (DRC_REPORT, status.st_size, int(status.st_mtime)):
            misses.append("%s is not the report recorded in %s (size %d, time %d against %s)"
                          % (report, record, status.st_size, int(status.st_mtime), named[1:]))

    order = [("global route", step_input), ("DRC report", report),
             ("record", record), ("detailed route", step_output)]
    for (earlier, earlier_path), (later, later_path) in zip(order, order[1:]):
        if later_path.stat().st_mtime < earlier_path.stat().st_mtime:
            misses.append("%s %s is older than the %s %s"
                          % (later, later_path, earlier, earlier_path))
    return misses


def module_ports(netlist, top):
    """Input and output port names of the top module, bits expanded."""
    text = netlist.read_text(errors="replace")
    start = re.search(r"^module\s+%s\b" % re.escape(top), text, re.M)
    if not start:
        raise SystemExit("check_pnr: no module %s in %s" % (top, netlist))
    end = text.find("endmodule", start.end())
    body = text[start.end():end]
    ports = {"input": [], "output": []}
    for direction, msb, lsb, names in re.findall(
            r"^\s*(input|output)\s+(?:wire\s+)?(?:\[(\d+):(\d+)\]\s*)?([^;]+);", body, re.M):
        for name in (n.strip() for n in names.split(",")):
            if not name:
                continue
            if msb == "":
                ports[direction].append(name)
            else:
                low, high = sorted((int(msb), int(lsb)))
                ports[direction].extend("%s[%d]" % (name, bit) for bit in range(low, high + 1))
    return ports


def port_delays(sdc):
    """Map (kind, port) to the set of min/max sides given in a written SDC."""
    given = {}
    pattern = re.compile(
        r"^set_(input|output)_delay\s+(\S+)\s+.*?-(min|max)\b.*\[get_ports\s+\{([^}]*)\}\]")
    for line in sdc.read_text().splitlines():
        match = pattern.match(line.strip())
        if not match:
            continue
        kind, _, side, names = match.groups()
        for name in names.split():
            given.setdefault((kind, name.replace("\\", "")), set()).add(side)
    return given


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--flow", required=True, help="the flow's work folder (WORK_HOME)")
    parser.add_argument("--design", required=True)
    parser.add_argument("--platform", required=True)
    parser.add_argument("--variant", default="base")
    parser.add_argument("--sdc", required=True, help="the design's SDC, for the clock port")
    parser.add_argument("--period", type=float, required=True, help="clock period in ps")
    parser.add_argument("--corners", nargs="+", required=True)
    args = parser.parse_args()

    flow = Path(args.flow)
    sub = Path(args.platform) / args.design / args.variant
    results, reports, logs = flow / "results" / sub, flow / "reports" / sub, flow / "logs" / sub
    misses = []

    def miss(text):
        misses.append(text)
        print("check_pnr: MISS: " + text)

    needed = {
        "sign-off figures": reports / "lrx_signoff.rpt",
        "routed netlist": results / "6_final.v",
        "final constraints": results / "6_final.sdc",
        "router DRC report": reports / DRC_REPORT,
    }
    for what, path in needed.items():
        if not path.is_file():
            miss("%s %s does not exist (did the flow finish?)" % (what, path))
    if misses:
        return 1

    # Slack per corner and side, and routing state, from the sign-off hook
    signoff = reports.joinpath("lrx_signoff.rpt").read_text().splitlines()
    slack = {}
    unrouted = None
    setup_lines = []
    inside = False
    for line in signoff:
        words = line.split()
        if line.startswith("check_setup begin"):
            inside = True
        elif line.startswith("check_setup end"):
            inside = False
        elif inside:
            if line.strip():
                setup_lines.append(line.strip())
        elif words[:1] == ["slack"] and len(words) == 4:
            slack[(words[1], words[2])] = None if words[3] == "none" else float(words[3])
        elif words[:1] == ["unrouted_nets"]:
            unrouted = int(words[1])
        elif words[:1] == ["unrouted_net"]:
            print("check_pnr: unrouted net %s" % words[1])
    for corner in args.corners:
        for side in ("setup", "hold"):
            value = slack.get((corner, side))
            if value is None:
                miss("no %s slack at corner %s" % (side, corner))
            elif value < 0:
                miss("%s slack %.1f ps at corner %s" % (side, value, corner))
    if unrouted is None:
        miss("no count of unrouted nets")
    elif unrouted:
        miss("%d signal nets have no wire" % unrouted)
    for line in setup_lines:
        miss("constraint check: " + line)

    # Router DRC: the check after the repair lists each violation
    for text in route_check(reports, results):
        miss(text)
    routed = results / "5_2_route.odb"
    if routed.is_file() and (results / "6_final.v").stat().st_mtime < routed.stat().st_mtime:
        miss("routed netlist %s is older than the detailed route" % (results / "6_final.v"))
    drc_text = reports.joinpath(DRC_REPORT).read_text(errors="replace")
    drc = len(re.findall(r"^\s*violation type", drc_text, re.M | re.I))
    if drc:
        miss("%d router DRC violations in %s" % (drc, reports / DRC_REPORT))

    # Every data port carries both a min and a max delay in the final constraints
    clock_port = None
    for line in Path(args.sdc).read_text().splitlines():
        found = re.match(r"\s*set\s+clock_port_name\s+(\S+)", line)
        if found:
            clock_port = found.group(1)
    ports = module_ports(results / "6_final.v", args.design)
    delays = port_delays(results / "6_final.sdc")
    lacking = []
    for direction, kind in (("input", "input"), ("output", "output")):
        for port in ports[direction]:
            if port == clock_port:
                continue
            sides = delays.get((kind, port), set())
            for side in ("min", "max"):
                if side not in sides:
                    lacking.append("%s %s lacks a %s delay" % (direction, port, side))
    for text in lacking[:20]:
        miss(text)
    if len(lacking) > 20:
        miss("%d more port delays lacking" % (len(lacking) - 20))
    if not ports["input"] or not ports["output"]:
        miss("no ports read from %s" % (results / "6_final.v"))

    # Figures for the README. A metrics file that cannot be read, or a figure
    # that is missing, fails the check rather than printing a gap.
    metrics, unreadable = read_metrics(logs)
    for text in unreadable:
        miss("metrics file cannot be read: " + text)
    if not metrics:
        miss("no metrics in %s" % logs)

    def figure(key, form="%s"):
        value = metrics.get(key)
        if value is None:
            miss("metric %s missing" % key)
            return "?"
        return form % value
    print("check_pnr: %s at %.0f ps, %d inputs and %d outputs with min and max delays checked"
          % (args.design, args.period, len(ports["input"]) - (clock_port in ports["input"]),
             len(ports["output"])))
    print("check_pnr: %s standard cells (%s of them taps) and %s macros, %s fill cells besides"
          % (figure("finish__design__instance__count__stdcell"),
             figure("finish__design__instance__count__class:tap_cell"),
             figure("finish__design__instance__count__macros"),
             figure("finish__design__instance__count__class:fill_cell")))
    print("check_pnr: area %s um2 (standard cells %s, macros %s), utilization %s"
          % (figure("finish__design__instance__area", "%.0f"),
             figure("finish__design__instance__area__stdcell", "%.0f"),
             figure("finish__design__instance__area__macros", "%.0f"),
             figure("finish__design__instance__utilization", "%.3f")))
    for corner in args.corners:
        print("check_pnr: corner %s worst setup slack %s ps, worst hold slack %s ps"
              % (corner, slack.get((corner, "setup")), slack.get((corner, "hold"))))
    print("check_pnr: router DRC violations %d, unrouted signal nets %s" % (drc, unrouted))
    if misses:
        print("check_pnr: FAILED, %d misses" % len(misses))
        return 1
    print("check_pnr: passed")
    return 0


if __name__ == "__main__":
    sys.exit(main())
