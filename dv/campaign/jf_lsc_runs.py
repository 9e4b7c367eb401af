#!/usr/bin/env python3

import argparse
import collections
import concurrent.futures
import csv
import os
import subprocess
import sys

REQUIRED = 0.99
LIMIT_FACTOR = 4
LIMIT_MARGIN = 20000
WALL_SECONDS = 300
CONFIG_REGISTERS = ("008", "010", "014", "018", "01c", "020", "040")
UNSAFE_EFFECTS = ("hang", "write", "device read", "memory", "core registers", "configuration")


def fail(text):
    sys.exit(f"campaign: {text}")


def parse(path):
    record = {"trace": [], "lsc": {}, "core": [], "mem": [], "dev": [], "devices": None}
    if not os.path.isfile(path):
        return None
    lines = open(path).read().split("\n")
    if "end" not in lines:
        return None
    for line in lines:
        words = line.split()
        if not words or words[0] == "end":
            continue
        kind = words[0]
        if kind == "outcome":
            record["outcome"] = words[1]
        elif kind == "window":
            record["start"], record["end"] = int(words[1]), int(words[2])
        elif kind == "report":
            fields = dict(zip(words[0::2], words[1::2]))
            record.update({name: int(value) for name, value in fields.items()})
        elif kind in ("W", "R", "D"):
            record["trace"].append((kind, int(words[1]), tuple(words[2:])))
        elif kind == "lsc":
            record["lsc"][words[1]] = words[2]
        elif kind == "core":
            record["core"].append(tuple(words[1:]))
        elif kind == "mem":
            record["mem"].append(tuple(words[1:]))
        elif kind == "dev":
            record["dev"].append(tuple(words[1:]))
        elif kind == "devices":
            record["devices"] = tuple(words[1:])
        else:
            fail(f"unparsed line in {path}: {line}")
    return record


def accesses(record, kinds):
    return [(kind, fields) for kind, edge, fields in record["trace"] if kind in kinds]


def run_harness(binary, out, name, extra):
    path = os.path.join(out, f"{name}.txt")
    log = os.path.join(out, f"{name}.log")
    command = [binary, f"+OUT={path}"] + extra
    try:
        with open(log, "w") as f:
            result = subprocess.run(command, stdout=f, stderr=subprocess.STDOUT, timeout=WALL_SECONDS)
    except subprocess.TimeoutExpired:
        return name, f"no end after {WALL_SECONDS} s", None
    if result.returncode != 0:
        return name, f"exit code {result.returncode}, see {log}", None
    record = parse(path)
    return name, None if record else f"no complete record, see {log}", record


def classify(golden, record):
    effects = []
    if record["outcome"] not in ("done", "failed", "isolated"):
        effects.append("hang")
    if accesses(record, "W") != accesses(golden, "W"):
        effects.append("write")
    if accesses(record, "D") != accesses(golden, "D") or record["devices"] != golden["devices"]:
        effects.append("device read")
    if record["mem"] != golden["mem"] or record["dev"] != golden["dev"]:
        effects.append("memory")
    if record["core"] != golden["core"]:
        effects.append("core registers")
    if any(record["lsc"].get(name) != golden["lsc"].get(name) for name in CONFIG_REGISTERS):
        effects.append("configuration")
    if record["lsc"] != golden["lsc"] and "configuration" not in effects:
        effects.append("status registers")
    if accesses(record, "R") != accesses(golden, "R"):
        effects.append("reads")

    reported = record["report"] >= 0
    if not reported:
        if not effects:
            timing = [line[:2] for line in record["trace"]] != [line[:2] for line in golden["trace"]]
            return "masked", "port timing differs" if timing else ""
        unsafe = any(effect in UNSAFE_EFFECTS for effect in effects)
        return "unsafe" if unsafe else "safe", ", ".join(effects)

    # a reported run may repeat normal reads after its rollback, and its status registers count the report
    if record["outcome"] in ("failed", "isolated"):
        detail = record["outcome"]
    elif not set(effects) - {"reads", "status registers"}:
        detail = "recovered"
    else:
        detail = "not recovered: " + ", ".join(e for e in effects if e not in ("reads", "status registers"))
    wrong = first_wrong_access(golden, record)
    if wrong is not None and wrong < record["report"]:
        detail += ", an access differed before the report"
    return "reported", detail


# edge of the first write or device read that the fault-free run did not make at its place in order
def first_wrong_access(golden, record):
    expected = [(kind, fields) for kind, _, fields in golden["trace"] if kind in "WD"]
    seen = [(kind, edge, fields) for kind, edge, fields in record["trace"] if kind in "WD"]
    for index, (kind, edge, fields) in enumerate(seen):
        if index >= len(expected) or expected[index] != (kind, fields):
            return edge
    return None


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--harness", required=True)
    parser.add_argument("--sites", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--runs", type=int, required=True)
    parser.add_argument("--jobs", type=int, required=True)
    args = parser.parse_args()

    with open(os.path.join(args.sites, "faults.csv"), newline="") as f:
        faults = list(csv.DictReader(f))
    if len(faults) != args.runs:
        fail(f"the fault list holds {len(faults)} runs, not {args.runs}")
    records = os.path.join(args.out, "records")
    os.makedirs(records, exist_ok=True)

    # fault-free reference
    _, error, golden = run_harness(args.harness, records, "golden", [])
    if error or golden["outcome"] != "done" or golden["report"] >= 0:
        fail(f"the fault-free run did not end clean ({error or golden['outcome']})")
    length = golden["end"] - golden["start"] + 1
    limit = LIMIT_FACTOR * golden["end"] + LIMIT_MARGIN

    # upsets, in run order
    jobs = {}
    flops = os.path.join(args.sites, "flops.txt")
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for fault in faults:
            run = int(fault["run"])
            edge = golden["start"] + min(int(float(fault["fraction"]) * length), length - 1)
            fault["edge"] = edge
            extra = [f"+LIMIT={limit}", "--flops", flops, "--edge", str(edge), "--duration", fault["duration"]]
            jobs[run] = pool.submit(run_harness, args.harness, records, f"run{run:04d}",
                                    extra + fault["targets"].split())
    errors = []
    rows = []
    for fault in faults:
        run = int(fault["run"])
        name, error, record = jobs[run].result()
        if error:
            errors.append(f"run {run}: {error}")
            continue
        outcome, effect = classify(golden, record)
        wrong = first_wrong_access(golden, record)
        rows.append({"run": run, "site": fault["site"], "edge": fault["edge"], "duration": int(fault["duration"]),
                     "outcome": outcome, "effect": effect, "report": record["report"], "fatal": record["fatal"],
                     "wrong_access": -1 if wrong is None else wrong})
    if errors:
        print("\n".join(errors), file=sys.stderr)
        fail(f"{len(errors)} runs did not complete, so the campaign has no figure")

    with open(os.path.join(args.out, "runs.csv"), "w", newline="") as f:
        writer = csv.DictWriter(f, fieldnames=list(rows[0]))
        writer.writeheader()
        writer.writerows(rows)

    # Detection coverage is (masked + reported) / injected and the probability
    # of undetected unsafe failure is missed unsafe / injected. Both are the
    # project's own formulas, because the copy of the thesis "Experimental
    # Assessment of Fault Coverage for Fault-Tolerant High-Performance
    # Processors" ends within section 6-2, before its own.
    counts = collections.Counter(row["outcome"] for row in rows)
    coverage = (counts["masked"] + counts["reported"]) / len(rows)
    unsafe = counts["unsafe"] / len(rows)
    details = collections.Counter(row["effect"].split(",")[0] for row in rows if row["outcome"] == "reported")

    lines = open(os.path.join(args.sites, "sites.txt")).read().rstrip().split("\n")
    lines.append(f"fault-free run: edges {golden['start']} to {golden['end']}, "
                 f"{len(accesses(golden, 'W'))} writes, {len(accesses(golden, 'R'))} reads, "
                 f"{len(accesses(golden, 'D'))} device reads, edge limit {limit}")
    lines.append("")
    lines.append("outcome                    runs   share")
    for outcome, name in (("masked", "masked"), ("reported", "reported"), ("safe", "missed, safe"),
                          ("unsafe", "missed, unsafe")):
        lines.append(f"{name:<24} {counts[outcome]:6} {100 * counts[outcome] / len(rows):6.2f}%")
    for detail, count in sorted(details.items()):
        lines.append(f"  reported, {detail:<18} {count:4}")
    timing = sum(1 for row in rows if row["outcome"] == "masked" and row["effect"])
    lines.append(f"  masked, port timing differs {timing:4}")
    early = sum(1 for row in rows if "before the report" in row["effect"])
    lines.append(f"  reported, an access differed before the report {early}")
    lines.append(f"{'all':<24} {len(rows):6}")
    lines.append("")
    lines.append(f"detection coverage, (masked + reported) / injected: {100 * coverage:.2f}%, "
                 f"required {100 * REQUIRED:.0f}%, {'met' if coverage >= REQUIRED else 'NOT met'}")
    lines.append(f"probability of undetected unsafe failure, missed unsafe / injected: {100 * unsafe:.2f}%")
    lines.append("")

    lines.append("unit          runs  masked  reported  safe  unsafe")
    units = collections.defaultdict(collections.Counter)
    for row in rows:
        units[row["site"].split(".")[0]][row["outcome"]] += 1
    for unit in sorted(units):
        c = units[unit]
        lines.append(f"{unit:<12} {sum(c.values()):5} {c['masked']:7} {c['reported']:9} {c['safe']:5} {c['unsafe']:7}")
    lines.append("")

    misses = [row for row in rows if row["outcome"] in ("safe", "unsafe")]
    lines.append(f"misses ({len(misses)}): run, site, upset edge, duration, class, effect")
    for row in misses:
        lines.append(f"  {row['run']:4} {row['site']} e={row['edge']} d={row['duration']} {row['outcome']}: "
                     f"{row['effect']}")

    # fatal_o is -1 in a run that never failed, so any wrong access counts there
    before_fatal = [row for row in rows if row["wrong_access"] >= 0 and
                    (row["fatal"] < 0 or row["wrong_access"] < row["fatal"])]
    lines.append("")
    lines.append(f"wrong write or device read at the system port before fatal_o ({len(before_fatal)}): "
                 "run, site, upset edge, duration, access edge, report edge, fatal_o edge, class, effect")
    for row in before_fatal:
        lines.append(f"  {row['run']:4} {row['site']} e={row['edge']} d={row['duration']} "
                     f"access={row['wrong_access']} report={row['report']} fatal={row['fatal']} "
                     f"{row['outcome']}: {row['effect']}")

    text = "\n".join(lines) + "\n"
    with open(os.path.join(args.out, "summary.txt"), "w") as f:
        f.write(text)
    print(text, end="")
    if coverage < REQUIRED:
        fail(f"detection coverage {100 * coverage:.2f}% is below the required {100 * REQUIRED:.0f}%")


if __name__ == "__main__":
    main()
