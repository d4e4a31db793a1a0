#!/usr/bin/env python3

import argparse
import collections
import csv
import sys


def unit_of(name):
    parts = name.split("/")
    return parts[0] if len(parts) > 2 else "top"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("endpoints", help="4_hold_endpoints.tsv of a layout")
    parser.add_argument("--buffers", help="4_hold_buffers.txt of the same layout")
    parser.add_argument("--margin", type=float, default=20.0, help="repair margin in ps")
    args = parser.parse_args()

    rows = []
    with open(args.endpoints) as source:
        for row in csv.DictReader(source, delimiter="\t"):
            row["slack"] = float(row["slack"])
            rows.append(row)
    if not rows:
        sys.exit("no endpoints")

    def skew(row):
        try:
            return float(row["capture_latency"]) - float(row["launch_latency"])
        except ValueError:
            return None

    # a path of one gate or none is two or four points (start, its net, the gate, the end)
    def kind(row):
        start, end = row["start_kind"], row["end_kind"]
        same = row["startpoint"].rsplit("/", 1)[0] == row["endpoint"].rsplit("/", 1)[0]
        if start == "register" and end == "data" and same:
            return "register to itself"
        if start == "register" and end == "data" and int(row["points"]) <= 4:
            return "register to register, one gate or none"
        return f"{start} to {end}"

    print(f"{len(rows)} endpoints within {args.margin:g} ps before repair, "
          f"{sum(row['slack'] < 0 for row in rows)} of them below 0")
    print()
    print(f"{'path':44} {'ends':>8} {'below 0':>8} {'worst':>8} {'median skew':>12}")
    groups = collections.defaultdict(list)
    for row in rows:
        groups[kind(row)].append(row)
    for name, members in sorted(groups.items(), key=lambda item: -len(item[1])):
        skews = sorted(value for value in map(skew, members) if value is not None)
        median = f"{skews[len(skews) // 2]:.1f}" if skews else "-"
        print(f"{name:44} {len(members):8} {sum(r['slack'] < 0 for r in members):8} "
              f"{min(r['slack'] for r in members):8.1f} {median:>12}")

    print()
    print(f"{'unit of the endpoint':44} {'ends':>8} {'worst':>8}")
    units = collections.Counter(unit_of(row["endpoint"]) for row in rows)
    for unit, count in units.most_common():
        worst = min(r["slack"] for r in rows if unit_of(r["endpoint"]) == unit)
        print(f"{unit:44} {count:8} {worst:8.1f}")

    # the same endpoints with less clock uncertainty counted against hold
    print()
    print("endpoints that the repair would have to reach with less hold uncertainty")
    for lower in (0.0, 25.0, 40.0, 50.0):
        count = sum(row["slack"] + lower < args.margin for row in rows)
        below = sum(row["slack"] + lower < 0 for row in rows)
        print(f"  {lower:4.0f} ps less: {count} within the margin, {below} below 0")

    if args.buffers:
        print()
        print("hold buffers by module")
        total = 0
        with open(args.buffers) as source:
            counts = [line.split() for line in source if line.strip()]
        for module, count in sorted(counts, key=lambda item: -int(item[1])):
            total += int(count)
            print(f"  {module:42} {int(count):8}")
        print(f"  {'all':42} {total:8}")

    resets = [row for row in rows if row["end_kind"] == "async"
              or "reset_sync" in row["startpoint"] or row["startpoint"] == "rst_n"]
    if resets:
        print()
        print(f"{len(resets)} endpoints on the reset, worst {min(r['slack'] for r in resets):.1f} ps")


if __name__ == "__main__":
    main()
