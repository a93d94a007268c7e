#!/usr/bin/env python3
"""Summarize one unit's layout run: cells, macros, slack and route DRC.

The flow's final report lists the worst hold (min) and setup (max) path over
both corners, each tagged with its corner. The flow itself stops when a net
is left unrouted. A missing report or field is a failure.
"""

import json
import re
import sys


def worst_path(report, section):
    """Slack, corner, start and end point of the worst path in a section.

    A section lists one path per path group (asynchronous and clk).
    """
    match = re.search(r"finish report_checks -path_delay %s\n(.*?)\n=====" % section,
                      report, re.S)
    if not match:
        return None
    worst = None
    for block in re.split(r"(?=^Startpoint: )", match.group(1), flags=re.M):
        slack = re.search(r"(-?\d+\.\d+)\s+slack", block)
        if not slack:
            continue
        corner = re.search(r"^Corner: (\S+)", block, re.M)
        start = re.search(r"^Startpoint: (\S+)", block, re.M)
        end = re.search(r"^Endpoint: (\S+)", block, re.M)
        path = {"slack": float(slack.group(1)),
                "corner": corner.group(1) if corner else "?",
                "start": start.group(1) if start else "?",
                "end": end.group(1) if end else "?"}
        if worst is None or path["slack"] < worst["slack"]:
            worst = path
    return worst


def main():
    work, unit = sys.argv[1], sys.argv[2]
    base = "%s/%%s/asap7/%s/base" % (work, unit)
    try:
        with open(base % "logs" + "/6_report.json") as handle:
            finish = json.load(handle)
        with open(base % "logs" + "/5_2_route.json") as handle:
            route = json.load(handle)
        with open(base % "reports" + "/6_finish.rpt") as handle:
            report = handle.read()
    except (OSError, ValueError) as error:
        print("FAIL pnr-%s: %s" % (unit, error))
        return 1

    paths = {}
    for section in ("min", "max"):
        path = worst_path(report, section)
        if path is None:
            print("FAIL pnr-%s: no %s path with a slack in 6_finish.rpt" % (unit, section))
            return 1
        paths[section] = path

    try:
        cells = finish["finish__design__instance__count__stdcell"]
        macros = finish["finish__design__instance__count__macros"]
        drc = route["detailedroute__route__drc_errors"]
    except KeyError as error:
        print("FAIL pnr-%s: no metric %s" % (unit, error))
        return 1

    setup, hold = paths["max"], paths["min"]
    ok = setup["slack"] >= 0 and hold["slack"] >= 0 and drc == 0
    print("%s pnr-%s: %d cells, %d macros, setup WS %.1f ps (%s), hold WS %.1f ps (%s), "
          "%d route DRC errors" % ("PASS" if ok else "FAIL", unit, cells, macros,
                                   setup["slack"], setup["corner"], hold["slack"],
                                   hold["corner"], drc))
    for name, path in (("setup", setup), ("hold", hold)):
        if path["slack"] < 0:
            print("  worst %s path: %s -> %s" % (name, path["start"], path["end"]))
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
