#!/usr/bin/env python3

import argparse
import collections
import csv
import glob
import os
import re
import sys

REQUIRED = 0.99


def unit_of(site):
    parts = site.split(".")
    return parts[0] if parts[0].startswith("u_") else "jf_fcu"


def register_of(site):
    return re.sub(r"(\[\d+\])+$", "", site)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--runs", type=int, default=2000)
    args = parser.parse_args()

    rows = []
    for path in sorted(glob.glob(os.path.join(args.out, "runs.*.csv"))):
        with open(path, newline="") as f:
            for fields in csv.reader(f):
                run, site, time, duration, outcome, first, end, effect = fields
                rows.append({"run": int(run), "site": site, "time": int(time), "duration": int(duration),
                             "outcome": outcome, "first": int(first), "effect": effect})
    rows.sort(key=lambda row: row["run"])
    if len(rows) != args.runs or [row["run"] for row in rows] != list(range(args.runs)):
        sys.exit(f"summary: expected {args.runs} runs, found {len(rows)}")

    counts = collections.Counter(row["outcome"] for row in rows)
    covered = counts["masked"] + counts["reported"]
    coverage = covered / len(rows)
    lines = []
    for header in ("sites.txt", "golden.txt"):
        path = os.path.join(args.out, header)
        if os.path.exists(path):
            lines += open(path).read().rstrip().split("\n")
    lines.append("")
    lines.append(f"runs              {len(rows)}")
    lines.append(f"masked            {counts['masked']}")
    lines.append(f"reported          {counts['reported']}")
    lines.append(f"missed, safe      {counts['safe']}")
    lines.append(f"missed, unsafe    {counts['unsafe']}")
    lines.append(f"coverage          {100 * coverage:.2f}% ((masked + reported) / runs), "
                 f"required {100 * REQUIRED:.0f}%: {'met' if coverage >= REQUIRED else 'NOT met'}")
    lines.append(f"unsafe misses     {100 * counts['unsafe'] / len(rows):.2f}% of runs")
    lines.append("")

    lines.append("unit            runs  masked  reported  safe  unsafe")
    units = collections.defaultdict(collections.Counter)
    for row in rows:
        units[unit_of(row["site"])][row["outcome"]] += 1
    for unit in sorted(units, key=lambda u: -sum(units[u].values())):
        c = units[unit]
        lines.append(f"{unit:<14} {sum(c.values()):5} {c['masked']:7} {c['reported']:9} {c['safe']:5} {c['unsafe']:7}")
    lines.append("")

    misses = [row for row in rows if row["outcome"] in ("safe", "unsafe")]
    lines.append("misses by register")
    registers = collections.defaultdict(collections.Counter)
    for row in misses:
        registers[register_of(row["site"])][row["outcome"]] += 1
    for register in sorted(registers, key=lambda r: -sum(registers[r].values())):
        c = registers[register]
        lines.append(f"  {register}: {c['unsafe']} unsafe, {c['safe']} safe")
    lines.append("")

    lines.append("every miss (run, site, injection cycle, duration, class, effect)")
    for row in misses:
        lines.append(f"  {row['run']:4} {row['site']} t={row['time']} d={row['duration']} {row['outcome']}: "
                     f"{row['effect']}")

    reported_late = sum(1 for row in rows if row["outcome"] == "reported" and "differed" in row["effect"])
    free_words = sum(1 for row in rows if row["outcome"] == "masked" and "free" in row["effect"])
    lines.append("")
    lines.append(f"reported runs whose outputs differed before the report: {reported_late}")
    lines.append(f"masked runs that left a corrupted word in the free log store: {free_words}")

    text = "\n".join(lines) + "\n"
    with open(os.path.join(args.out, "summary.txt"), "w") as f:
        f.write(text)
    with open(os.path.join(args.out, "runs.csv"), "w", newline="") as f:
        writer = csv.writer(f)
        writer.writerow(["run", "site", "time", "duration", "outcome", "first_difference", "effect"])
        for row in rows:
            writer.writerow([row["run"], row["site"], row["time"], row["duration"], row["outcome"], row["first"],
                             row["effect"]])
    print(text, end="")
    if coverage < REQUIRED:
        sys.exit(f"summary: coverage {100 * coverage:.2f}% is below the required {100 * REQUIRED:.0f}%")


if __name__ == "__main__":
    main()
