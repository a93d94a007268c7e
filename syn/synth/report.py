#!/usr/bin/env python3
"""Summarize the full-size synthesis: size and slow-corner setup slack per unit.

Each unit's run leaves size.txt, worst.txt and paths.json in its own folder.
A unit with a missing or unreadable report counts as a failure. The 20 worst
paths over all units are listed grouped by unit, each with its start point,
end point, slack and the cells between them. Paths that differ only in bit
or array indices are folded into the worst of them.
"""

import json
import re
import sys

PATH_COUNT = 20
SIZES = {"full": "W_MAX 1920, D_MAX 255, LANES 8", "layout": "W_MAX 640, D_MAX 63, LANES 2"}
INDEX = re.compile(r"\[\d+\]")


def register_name(name):
    """Strip the pin and the flop-type suffix that synthesis appends."""
    name = re.sub(r"/[A-Z]+$", "", name)
    return re.sub(r"\$_[A-Z0-9_]+_?$", "", name)


def logic_line(path):
    """Cell types between start and end, repeated types folded."""
    cells = []
    for point in path["source_path"]:
        # Only driving pins carry a load
        if point["instance"] and "capacitance" in point:
            cells.append(point["cell"].replace("_ASAP7_75t_R", ""))
    folded = []
    for cell in cells:
        if folded and folded[-1][0] == cell:
            folded[-1][1] += 1
        else:
            folded.append([cell, 1])
    text = " > ".join(cell if count == 1 else "%s x%d" % (cell, count)
                      for cell, count in folded)
    return "%d stages: %s" % (len(cells), text)


def read_unit(folder, unit):
    """Figures of one unit, or an error string."""
    base = "%s/%s" % (folder, unit)
    try:
        with open(base + "/size.txt") as handle:
            size = dict(line.split() for line in handle if line.strip())
        with open(base + "/worst.txt") as handle:
            worst_text = handle.read()
        with open(base + "/paths.json") as handle:
            paths = json.load(handle)["checks"]
        with open(base + "/sta.log") as handle:
            sta_log = handle.read()
        with open(base + "/electrical.txt") as handle:
            electrical = handle.read().count("VIOLATED")
    except (OSError, ValueError, KeyError) as error:
        return "missing or unreadable report (%s)" % error
    if re.search(r"^Error", sta_log, re.M):
        return "OpenSTA error in %s/sta.log" % base
    worst = re.search(r"worst slack max (-?[\d.]+)", worst_text)
    tns = re.search(r"tns max (-?[\d.]+)", worst_text)
    if not worst or not tns or not paths:
        return "no slack in %s/worst.txt or no path in paths.json" % base
    try:
        figures = {"cells": int(size["cells"]), "macros": int(size["macros"]),
                   "flop_bits": int(size["flop_bits"]), "macro_bits": int(size["macro_bits"]),
                   "failing": int(size["failing_endpoints"]), "electrical": electrical}
    except (KeyError, ValueError):
        return "incomplete %s/size.txt" % base
    figures.update({"worst": float(worst.group(1)), "tns": float(tns.group(1)),
                    "paths": paths})
    return figures


def main():
    size, folder, report_path, units = sys.argv[1], sys.argv[2], sys.argv[3], sys.argv[4:]
    build = SIZES.get(size)
    if build is None:
        print("unknown size %s" % size)
        return 1
    lines = ["%s synthesis (%s), ASAP7 RVT, "
             "setup at the slow corner (SS, 0.63 V, 100 C), 425 MHz (2,353 ps), "
             "no wire parasitics, ideal clock" % (size.capitalize(), build), ""]
    status = 0
    all_paths = []
    totals = {"cells": 0, "macros": 0, "flop_bits": 0, "macro_bits": 0}
    worst_overall = None

    lines.append("Units")
    for unit in units:
        result = read_unit(folder, unit)
        if isinstance(result, str):
            lines.append("FAIL synth %s: %s" % (unit, result))
            status = 1
            continue
        passed = result["worst"] >= 0
        if not passed:
            status = 1
        totals["cells"] += result["cells"]
        totals["macros"] += result["macros"]
        totals["flop_bits"] += result["flop_bits"]
        totals["macro_bits"] += result["macro_bits"]
        if worst_overall is None or result["worst"] < worst_overall:
            worst_overall = result["worst"]
        lines.append("%s synth %s: %d cells, %d flop bits, %d macros of %d bits, "
                     "setup WS %.1f ps, TNS %.1f ps, "
                     "%d failing endpoints, %d slew or load violations before buffering"
                     % ("PASS" if passed else "FAIL", unit, result["cells"], result["flop_bits"],
                        result["macros"], result["macro_bits"],
                        result["worst"], result["tns"], result["failing"],
                        result["electrical"]))
        for path in result["paths"]:
            all_paths.append((path["slack"] * 1e12, unit, path))

    lines.append("")
    if worst_overall is None:
        lines.append("Total: no unit has a timing report")
    else:
        lines.append("Total over the units with a report: %d cells, %d flop bits, "
                     "%d macros of %d bits, worst setup slack %.1f ps"
                     % (totals["cells"], totals["flop_bits"], totals["macros"],
                        totals["macro_bits"], worst_overall))

    # Worst paths by unit
    all_paths.sort(key=lambda item: item[0])
    folded = {}
    for slack, unit, path in all_paths:
        key = (unit, INDEX.sub("[*]", register_name(path["startpoint"])),
               INDEX.sub("[*]", register_name(path["endpoint"])))
        if key in folded:
            folded[key][3] += 1
        else:
            folded[key] = [slack, unit, path, 0]
    chosen = sorted(folded.values(), key=lambda item: item[0])[:PATH_COUNT]
    lines.append("")
    lines.append("%d worst setup paths, grouped by unit (paths that differ only in "
                 "indices are folded)" % len(chosen))
    for unit in units:
        group = [item for item in chosen if item[1] == unit]
        if not group:
            continue
        lines.append("")
        lines.append(unit)
        for slack, _, path, similar in group:
            lines.append("  %8.1f ps  %s -> %s%s" % (
                slack, register_name(path["startpoint"]), register_name(path["endpoint"]),
                "  (and %d similar)" % similar if similar else ""))
            lines.append("              %s" % logic_line(path))

    text = "\n".join(lines) + "\n"
    with open(report_path, "w") as handle:
        handle.write(text)
    sys.stdout.write(text)
    print("%s synth (%s)" % ("PASS" if status == 0 else "FAIL", report_path))
    return status


if __name__ == "__main__":
    sys.exit(main())
