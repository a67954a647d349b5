#!/usr/bin/env python3
"""Layout sign-off of one flow run: python3 syn/pnr_check.py <run folder> <top> [<run name>]"""

import glob
import json
import re
import sys

NUMBER = r"(-?[0-9]+(?:\.[0-9]+)?(?:e[-+]?[0-9]+)?)"


def fail(message):
    print(f"pnr check: {message}")
    sys.exit(1)


def read(path):
    try:
        with open(path) as file:
            return file.read()
    except OSError:
        fail(f"missing report {path}")


def metrics(path, keys):
    try:
        values = json.loads(read(path))
    except json.JSONDecodeError as error:
        fail(f"unparsed metrics in {path}: {error}")
    missing = [key for key in keys if not isinstance(values.get(key), (int, float))]
    if missing:
        fail(f"no value for {', '.join(missing)} in {path}")
    return values


# The final report is a run of sections, each a rule, a title line
# "finish <command>", a dashed line and the command's output.
def sections(path):
    found = {}
    parts = re.split(r"^=+\n", read(path), flags=re.M)
    for part in parts[1:]:
        title, _, body = part.partition("\n")
        found[title.removeprefix("finish ").strip()] = body.split("\n")[1:]
    return found


# A value section holds exactly one line of the given form and blank lines
def value(found, title, pattern):
    if title not in found:
        fail(f"no section '{title}' in the final report")
    lines = [line for line in found[title] if line.strip()]
    if len(lines) != 1 or not re.fullmatch(pattern, lines[0].strip()):
        fail(f"unparsed line in section '{title}': {lines}")
    return float(re.fullmatch(pattern, lines[0].strip()).group(1))


# A path section must name exactly one corner and one slack
def path(found, title):
    if title not in found:
        fail(f"no section '{title}' in the final report")
    corners = [m.group(1) for line in found[title] if (m := re.fullmatch(r"Corner: (\w+)", line.strip()))]
    slacks = [m.group(1) for line in found[title]
              if (m := re.fullmatch(NUMBER + r" +slack \((?:MET|VIOLATED)\)", line.strip()))]
    if len(corners) != 1 or len(slacks) != 1:
        fail(f"section '{title}' has {len(corners)} corner lines and {len(slacks)} slack lines, not one each")
    return float(slacks[0]), corners[0]


def main():
    if len(sys.argv) not in (3, 4):
        fail("usage: pnr_check.py <run folder> <top> [<run name>]")
    run, top = sys.argv[1:3]
    run_name = sys.argv[3] if len(sys.argv) == 4 else top
    reports = f"{run}/reports/asap7/{top}/base"
    logs = f"{run}/logs/asap7/{top}/base"

    # Timing after detailed route, both corners
    final = sections(f"{reports}/6_finish.rpt")
    tns = value(final, "report_tns", r"tns max " + NUMBER)
    setup, setup_corner = path(final, "report_checks -path_delay max")
    hold, hold_corner = path(final, "report_checks -path_delay min")
    setup_count = value(final, "setup_violation_count", r"setup violation count ([0-9]+)")
    hold_count = value(final, "hold_violation_count", r"hold violation count ([0-9]+)")

    # Size, after synthesis and from the final metrics
    synth_cells = re.findall(r"^ +([0-9]+) +\S+ cells$", read(f"{reports}/synth_stat.txt"), flags=re.M)
    if len(synth_cells) != 1:
        fail(f"{len(synth_cells)} cell totals in synth_stat.txt, not one")

    finish = metrics(f"{logs}/6_report.json", [
        "finish__design__instance__count__stdcell", "finish__design__instance__count__macros",
        "finish__design__instance__area__stdcell", "finish__design__instance__area__macros",
        "finish__design__instance__utilization",
        "finish__timing__setup__ws", "finish__timing__hold__ws"])
    for name, slack, metric in (("setup", setup, "finish__timing__setup__ws"),
                                ("hold", hold, "finish__timing__hold__ws")):
        if abs(finish[metric] - slack) > 0.01:
            fail(f"worst {name} slack {slack} in the report but {finish[metric]} in the metrics")

    # Routing: the router's last violation list, and nets left open
    route = metrics(f"{logs}/5_2_route.json", ["detailedroute__route__drc_errors"])
    drc = int(route["detailedroute__route__drc_errors"])
    drc_lines = [line for line in read(f"{reports}/5_route_drc.rpt").split("\n") if line.startswith("violation type:")]
    if len(drc_lines) != drc:
        fail(f"{drc} DRC violations in the metrics but {len(drc_lines)} in 5_route_drc.rpt")
    unrouted = None
    for line in read(f"{logs}/5_2_route.log").split("\n"):
        match = re.match(r"\[INFO DRT-0198\]|Design has unrouted nets", line)
        if match:
            unrouted = 0 if line.startswith("[INFO DRT-0198]") else 1
    if unrouted is None:
        fail("the detailed route log says neither that routing completed nor that nets are left open")

    # Run time and peak memory of every step
    seconds = 0.0
    peak = 0
    step_logs = sorted(glob.glob(f"{logs}/*.log"))
    if not step_logs:
        fail(f"no step logs in {logs}")
    for log in step_logs:
        times = re.findall(r"^Elapsed time: (?:([0-9]+):)?([0-9]+):([0-9.]+)\[h:\]min:sec\. .* Peak memory: ([0-9]+)KB\.$",
                           read(log), flags=re.M)
        if not times:
            fail(f"no elapsed time in {log}")
        for hours, minutes, secs, memory in times:
            seconds += int(hours or 0) * 3600 + int(minutes) * 60 + float(secs)
            peak = max(peak, int(memory))

    rows = [
        ("cells after synthesis", synth_cells[0]),
        ("standard cells after layout", f"{finish['finish__design__instance__count__stdcell']:.0f}"),
        ("macros", f"{finish['finish__design__instance__count__macros']:.0f}"),
        ("standard-cell area (um2)", f"{finish['finish__design__instance__area__stdcell']:.1f}"),
        ("macro area (um2)", f"{finish['finish__design__instance__area__macros']:.1f}"),
        ("utilization", f"{100 * finish['finish__design__instance__utilization']:.1f}%"),
        (f"worst setup slack ({setup_corner}, ps)", f"{setup:.2f}"),
        ("total negative setup slack (ps)", f"{tns:.2f}"),
        ("setup violations", f"{setup_count:.0f}"),
        (f"worst hold slack ({hold_corner}, ps)", f"{hold:.2f}"),
        ("hold violations", f"{hold_count:.0f}"),
        ("router DRC violations", f"{drc}"),
        ("unrouted nets", "none" if unrouted == 0 else "some"),
        ("run time (min)", f"{seconds / 60:.1f}"),
        ("peak memory (GB)", f"{peak / 1024 / 1024:.2f}"),
    ]
    print(f"pnr {run_name}")
    for name, figure in rows:
        print(f"  {name:<36} {figure}")

    failures = []
    if setup < 0 or tns < 0 or setup_count:
        failures.append("negative setup slack")
    if hold < 0 or hold_count:
        failures.append("negative hold slack")
    if drc:
        failures.append("router DRC violations")
    if unrouted:
        failures.append("unrouted nets")
    if failures:
        fail(f"{run_name}: {', '.join(failures)}")
    print(f"pnr check: {run_name} passed")


main()
