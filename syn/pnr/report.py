#!/usr/bin/env python3
"""Print the figures of finished layouts, and fail on any that cannot be read."""

import argparse
import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")


class MissingFigure(Exception):
    pass


def read_json(path):
    if not path.is_file():
        raise MissingFigure(f"missing {path}")
    return json.loads(path.read_text())


def metric(metrics, key, path):
    if key not in metrics:
        raise MissingFigure(f"no {key} in {path}")
    return metrics[key]


def read_corners(path):
    if not path.is_file():
        raise MissingFigure(f"missing {path}")
    slack = {}
    unrouted = None
    for line in path.read_text().splitlines():
        words = line.split()
        if len(words) == 4 and words[0] == "corner":
            if words[3] == "none":
                raise MissingFigure(f"no {words[2]} path at corner {words[1]} in {path}")
            slack[(words[1], words[2])] = float(words[3])
        elif len(words) == 2 and words[0] == "unrouted_nets":
            unrouted = int(words[1])
        elif words:
            raise MissingFigure(f"unparsed line in {path}: {line}")
    for corner in CORNERS:
        for check in ("setup", "hold"):
            if (corner, check) not in slack:
                raise MissingFigure(f"no {check} slack at corner {corner} in {path}")
    if unrouted is None:
        raise MissingFigure(f"no unrouted net count in {path}")
    return slack, unrouted


def read_time(path):
    if not path.is_file():
        raise MissingFigure(f"missing {path}")
    match = re.search(r": ([0-9.]+) s$", path.read_text().strip())
    if not match:
        raise MissingFigure(f"no run time in {path}")
    return float(match.group(1))


def layout_figures(build, name):
    base = build / name
    logs = base / "logs" / "asap7" / name / "base"
    reports = base / "reports" / "asap7" / name / "base"
    results = base / "results" / "asap7" / name / "base"

    for result in ("6_final.v", "6_final.gds"):
        if not (results / result).is_file():
            raise MissingFigure(f"missing {results / result}")

    final = read_json(logs / "6_report.json")
    route = read_json(logs / "5_2_route.json")
    slack, unrouted = read_corners(reports / "6_corners.rpt")
    return {
        "cells": metric(final, "finish__design__instance__count__stdcell", logs / "6_report.json"),
        "macros": metric(final, "finish__design__instance__count__macros", logs / "6_report.json"),
        "area": metric(final, "finish__design__instance__area", logs / "6_report.json"),
        "slack": slack,
        "drc": metric(route, "detailedroute__route__drc_errors", logs / "5_2_route.json"),
        "unrouted": unrouted,
        "minutes": read_time(base / "time.txt") / 60,
    }


def passed(figures):
    return (
        figures["drc"] == 0
        and figures["unrouted"] == 0
        and all(value >= 0 for value in figures["slack"].values())
    )


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", type=Path, required=True, help="folder of the layouts")
    parser.add_argument("layouts", nargs="+")
    args = parser.parse_args()

    columns = ["layout", "cells", "macros", "area um2"]
    for corner in CORNERS:
        columns += [f"{corner} setup ps", f"{corner} hold ps"]
    columns += ["DRC", "unrouted", "minutes", "status"]
    rows = []
    status = 0
    for name in args.layouts:
        try:
            figures = layout_figures(args.build, name)
        except (MissingFigure, json.JSONDecodeError, ValueError) as error:
            print(f"{name}: {error}", file=sys.stderr)
            rows.append([name] + ["-"] * (len(columns) - 2) + ["MISSING"])
            status = 1
            continue
        row = [name, str(figures["cells"]), str(figures["macros"]), f"{figures['area']:.1f}"]
        for corner in CORNERS:
            row += [f"{figures['slack'][(corner, 'setup')]:.1f}",
                    f"{figures['slack'][(corner, 'hold')]:.1f}"]
        row += [str(figures["drc"]), str(figures["unrouted"]), f"{figures['minutes']:.1f}"]
        if passed(figures):
            row.append("pass")
        else:
            row.append("FAIL")
            status = 1
        rows.append(row)

    widths = [max(len(row[index]) for row in rows + [columns]) for index in range(len(columns))]
    for row in [columns] + rows:
        print("  ".join(cell.ljust(width) for cell, width in zip(row, widths)).rstrip())
    return status


if __name__ == "__main__":
    sys.exit(main())
