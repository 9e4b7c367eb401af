#!/usr/bin/env python3

import argparse
import glob
import gzip
import hashlib
import json
import math
import os
import random
import re
import shutil
import subprocess
import sys

FLOP_CELLS = ("$aldff", "$adff", "$dff", "$dffe", "$adffe", "$aldffe", "$sdff", "$dffsr")
LIB_GROUPS = ("AO", "INVBUF", "OA", "SIMPLE", "SEQ")
DONT_USE = ("*x1p*_ASAP7*", "*xp*_ASAP7*", "SDF*", "ICG*")


def yosys(script, log):
    result = subprocess.run(["yosys", "-q", "-l", log, "-s", script])
    if result.returncode != 0:
        sys.exit(f"yosys failed, see {log}")


def read_slang(root, params, keep_hierarchy):
    macro = "fakeregfile_64x64"
    files = f"-F {root}/rtl/jf_fcu.f {root}/dv/models/{macro}.v --blackboxed-module {macro}"
    generics = " ".join(f"-G{p}" for p in params)
    hierarchy = "--keep-hierarchy " if keep_hierarchy else ""
    return f"read_slang {hierarchy}--top jf_fcu {files} {generics}\nhierarchy -top jf_fcu\n"


def rtl_flops(root, params, out):
    script = os.path.join(out, "flops.ys")
    rtlil = os.path.join(out, "flops.il")
    with open(script, "w") as f:
        f.write(read_slang(root, params, False))
        f.write(f"proc\nwrite_rtlil {rtlil}\n")
    yosys(script, os.path.join(out, "flops.log"))

    widths = {}
    bits = {}
    memories = {}
    cell = None
    for line in open(rtlil):
        words = line.split()
        if not words:
            continue
        if words[0] == "wire":
            width = int(words[words.index("width") + 1]) if "width" in words else 1
            widths[words[-1][1:]] = width
        elif words[0] == "memory":
            memories[words[-1][1:]] = (int(words[words.index("width") + 1]), int(words[words.index("size") + 1]))
        elif words[0] == "cell":
            cell = words[1]
        elif words[0] == "connect" and cell in FLOP_CELLS and words[1] == "\\Q":
            signal = line.split("\\Q", 1)[1].strip()
            for part in split_sigspec(signal):
                name, low, high = part
                if name is None:
                    continue
                for bit in range(low, high + 1 if high is not None else widths[name]):
                    bits.setdefault(name, set()).add(bit)
        elif words[0] == "end":
            cell = None

    flops = []
    for name in sorted(bits):
        flops.append({"name": name, "width": widths[name], "depth": 0, "bits": sorted(bits[name])})
    for name in sorted(memories):
        width, depth = memories[name]
        flops.append({"name": name, "width": width, "depth": depth, "bits": list(range(width))})
    return flops


def split_sigspec(signal):
    signal = signal.strip()
    if signal.startswith("{"):
        signal = signal[1:-1]
    for match in re.finditer(r"\\(\S+)(?:\s+\[(\d+)(?::(\d+))?\])?|(\d+'[01xz]+)", signal):
        if match.group(4):
            yield (None, 0, 0)
            continue
        name = match.group(1)
        if match.group(2) is None:
            yield (name, 0, None)
        elif match.group(3) is None:
            yield (name, int(match.group(2)), int(match.group(2)))
        else:
            high, low = int(match.group(2)), int(match.group(3))
            yield (name, low, high)


def liberty_files(out):
    platform = os.path.join(os.environ.get("FLOW_HOME", ""), "platforms/asap7/lib/NLDM")
    if not os.path.isdir(platform):
        sys.exit("FLOW_HOME does not point at the OpenROAD flow, so the ASAP7 libraries are missing")
    files = []
    for group in LIB_GROUPS:
        found = sorted(glob.glob(os.path.join(platform, f"asap7sc7p5t_{group}_RVT_SS_nldm_*.lib*")))
        if not found:
            sys.exit(f"no ASAP7 {group} library in {platform}")
        target = os.path.join(out, f"{group}.lib")
        if not os.path.exists(target):
            opener = gzip.open if found[0].endswith(".gz") else open
            with opener(found[0], "rb") as source, open(target, "wb") as sink:
                shutil.copyfileobj(source, sink)
        files.append(target)
    return files


def synthesize(root, params, out, stat):
    libs = liberty_files(out)
    liberty = " ".join(f"-liberty {lib}" for lib in libs)
    dont_use = " ".join(f"-dont_use {cell}" for cell in DONT_USE)
    seq = next(lib for lib in libs if lib.endswith("SEQ.lib"))
    script = os.path.join(out, "area.ys")
    with open(script, "w") as f:
        f.write(read_slang(root, params, True))
        f.write("synth -top jf_fcu -noabc\n")
        f.write(f"dfflibmap -liberty {seq} {dont_use}\n")
        f.write(f"abc {liberty} {dont_use}\n")
        f.write("opt_clean\n")
        f.write(f"tee -q -o {stat} stat -json {liberty}\n")
    yosys(script, os.path.join(out, "area.log"))


def instance_areas(root, params, out, stamp):
    # synthesis is skipped while the RTL and parameters hash the same
    stat = os.path.join(out, "area_stat.json")
    stamp_file = os.path.join(out, "area.stamp")
    cached = os.path.exists(stat) and os.path.exists(stamp_file) and open(stamp_file).read() == stamp
    if not cached:
        synthesize(root, params, out, stat)
        with open(stamp_file, "w") as f:
            f.write(stamp)
    with open(stat) as f:
        report = json.load(f)

    # stat gives hierarchical areas, so subtract the child instances
    modules = {name.lstrip("\\"): data for name, data in report["modules"].items()}
    instances = {}
    for module, data in modules.items():
        path = module.split("$", 1)[1] if "$" in module else module
        path = "" if path == "jf_fcu" else path[len("jf_fcu."):]
        cells = data.get("num_cells_by_type", {})
        local = float(data.get("area", 0.0))
        local -= sum(float(modules[cell]["area"]) * count for cell, count in cells.items() if cell in modules)
        flops = sum(count for cell, count in cells.items() if re.match(r"(ASYNC_)?DFF|DHL|DLL|SDF", cell))
        instances[path] = {"area": local, "flops": flops}
    total = sum(entry["area"] for entry in instances.values())
    return instances, total


def owner(name, paths):
    best = ""
    for path in paths:
        if path and name.startswith(path + ".") and len(path) > len(best):
            best = path
    return best


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--root", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--params", default="NUM_FAULTS=256 NUM_PAIRS=8 LOG_DEPTH=32")
    parser.add_argument("--runs", type=int, default=2000)
    parser.add_argument("--seed", type=int, default=20240611)
    parser.add_argument("--shape", type=float, default=0.7)
    parser.add_argument("--scale", type=float, default=1.0)
    args = parser.parse_args()

    os.makedirs(args.out, exist_ok=True)
    params = args.params.split()
    digest = hashlib.sha256(" ".join(params).encode())
    for line in open(os.path.join(args.root, "rtl/jf_fcu.f")):
        line = line.strip()
        if line and not line.startswith("+"):
            digest.update(open(os.path.join(args.root, "rtl", line), "rb").read())
    for include in sorted(glob.glob(os.path.join(args.root, "rtl/include/*.vh"))):
        digest.update(open(include, "rb").read())
    stamp = digest.hexdigest()

    flops = rtl_flops(args.root, params, args.out)
    with open(os.path.join(args.out, "flops.txt"), "w") as f:
        for flop in flops:
            f.write(f"{flop['name']} {flop['width']} {flop['depth']}\n")
    with open(os.path.join(args.out, "flops.vlt"), "w") as f:
        f.write("`verilator_config\n")
        for name in sorted({flop["name"].split(".")[-1] for flop in flops}):
            f.write(f'public_flat_rw -module "*" -var "{name}"\n')
    instances, total = instance_areas(args.root, params, args.out, stamp)

    # bits per instance, and area of flop-free instances moved to their parent
    paths = sorted(instances)
    holder = {}
    rtl_bits = {}
    for flop in flops:
        holder[flop["name"]] = owner(flop["name"], paths)
        count = len(flop["bits"]) * max(flop["depth"], 1)
        rtl_bits[holder[flop["name"]]] = rtl_bits.get(holder[flop["name"]], 0) + count
    area = {path: entry["area"] for path, entry in instances.items()}
    for path in sorted(paths, key=lambda p: -p.count(".")):
        if path and rtl_bits.get(path, 0) == 0:
            parent = owner(path, [p for p in paths if p != path])
            area[parent] = area.get(parent, 0.0) + area.pop(path)

    sites = []
    for flop in flops:
        path = holder[flop["name"]]
        weight = area[path] / rtl_bits[path]
        for element in range(max(flop["depth"], 1)):
            for bit in flop["bits"]:
                sites.append((flop["name"], element if flop["depth"] else -1, bit, weight, path))

    with open(os.path.join(args.out, "units.txt"), "w") as f:
        f.write("instance area_um2 rtl_bits synth_flops weight_per_bit\n")
        for path in sorted(rtl_bits):
            f.write(f"{path or 'jf_fcu'} {area[path]:.3f} {rtl_bits[path]} "
                    f"{instances[path]['flops']} {area[path] / rtl_bits[path]:.5f}\n")

    # fixed seed, one draw per run in run order
    rng = random.Random(args.seed)
    cumulative = []
    running = 0.0
    for site in sites:
        running += site[3]
        cumulative.append(running)
    with open(os.path.join(args.out, "faults.csv"), "w") as f:
        f.write("run,flop,element,bit,duration,time_fraction\n")
        for run in range(args.runs):
            pick = rng.choices(range(len(sites)), cum_weights=cumulative)[0]
            duration = max(1, math.ceil(rng.weibullvariate(args.scale, args.shape)))
            fraction = rng.random()
            name, element, bit = sites[pick][:3]
            f.write(f"{run},{name},{element},{bit},{duration},{fraction:.9f}\n")

    synth_flops = sum(entry["flops"] for entry in instances.values())
    text = (f"sites: {len(sites)} flop bits in {len(flops)} registers, {synth_flops} flops after ASAP7 synthesis, "
            f"{total:.1f} um2 in {len(instances)} instances\n"
            f"faults: {args.runs} drawn with seed {args.seed}, durations Weibull shape {args.shape} "
            f"scale {args.scale} cycles rounded up\n")
    with open(os.path.join(args.out, "sites.txt"), "w") as f:
        f.write(text)
    print(text, end="")


if __name__ == "__main__":
    main()
