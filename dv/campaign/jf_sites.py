#!/usr/bin/env python3

import argparse
import collections
import hashlib
import json
import math
import os
import random
import re
import subprocess
import sys

RTL_FLOP_CELLS = ("$dff", "$dffe", "$adff", "$adffe", "$aldff", "$aldffe", "$sdff", "$sdffe", "$sdffce",
                  "$dffsr", "$dffsre")
DONT_USE = ("*x1p*_ASAP7*", "*xp*_ASAP7*", "SDF*", "ICG*")
MACRO = "fakeregfile_64x64"
CLOCK_PERIOD_NS = 1000.0 / 480.0


def yosys(out, stem, commands):
    script = os.path.join(out, stem + ".ys")
    log = os.path.join(out, stem + ".log")
    with open(script, "w") as f:
        f.write(commands)
    if subprocess.run(["yosys", "-q", "-l", log, "-s", script]).returncode != 0:
        sys.exit(f"sites: yosys failed, see {log}")


def read_design(args, keep_hierarchy):
    generics = " ".join(f"-G{p}" for p in args.params.split())
    hierarchy = "--keep-hierarchy " if keep_hierarchy else ""
    return (f"read_slang {hierarchy}--top {args.top} -F {args.filelist} {args.macro_model} "
            f"--blackboxed-module {MACRO} {generics}\nhierarchy -top {args.top}\n")


def split_sigspec(signal):
    signal = signal.strip()
    if signal.startswith("{"):
        signal = signal[1:-1]
    for match in re.finditer(r"\\(\S+)(?:\s+\[(\d+)(?::(\d+))?\])?|(\d+'[01xz]+)", signal):
        if match.group(4):
            continue
        name = match.group(1)
        if match.group(2) is None:
            yield name, 0, None
        elif match.group(3) is None:
            yield name, int(match.group(2)), int(match.group(2))
        else:
            yield name, int(match.group(3)), int(match.group(2))


# registers and memories of the RTL, with the names the simulation model uses
def rtl_registers(args):
    rtlil = os.path.join(args.out, "registers.il")
    yosys(args.out, "registers", read_design(args, False) + f"proc\nwrite_rtlil {rtlil}\n")

    widths = {}
    bits = collections.defaultdict(set)
    memories = {}
    cell = None
    for line in open(rtlil):
        words = line.split()
        if not words:
            continue
        if words[0] == "wire":
            widths[words[-1][1:]] = int(words[words.index("width") + 1]) if "width" in words else 1
        elif words[0] == "memory":
            memories[words[-1][1:]] = (int(words[words.index("width") + 1]), int(words[words.index("size") + 1]))
        elif words[0] == "cell":
            cell = words[1]
        elif words[0] == "connect" and cell in RTL_FLOP_CELLS and words[1] == "\\Q":
            for name, low, high in split_sigspec(line.split("\\Q", 1)[1]):
                bits[name].update(range(low, (widths[name] - 1 if high is None else high) + 1))
        elif words[0] == "end":
            cell = None

    registers = {name: (widths[name], 0) for name in bits}
    registers.update(memories)
    return registers


def liberty_areas(path):
    areas = {}
    cell = None
    for line in open(path):
        match = re.match(r"\s*cell\s*\(\s*\"?(\w+)\"?\s*\)", line)
        if match:
            cell = match.group(1)
            continue
        match = re.match(r"\s*area\s*:\s*([0-9.eE+-]+)", line)
        if match and cell and cell not in areas:
            areas[cell] = float(match.group(1))
    return areas


def synthesize(args, liberty, stamp):
    netlist = os.path.join(args.out, "netlist.json")
    stamp_file = os.path.join(args.out, "netlist.stamp")
    if os.path.exists(netlist) and os.path.exists(stamp_file) and open(stamp_file).read() == stamp:
        return netlist
    dont_use = " ".join(f"-dont_use {cell}" for cell in DONT_USE)
    yosys(args.out, "netlist", read_design(args, True) +
          f"synth -top {args.top} -noabc {args.synth_options}\n"
          f"dfflibmap -liberty {liberty} {dont_use}\n"
          f"opt_clean\nwrite_json {netlist}\n")
    with open(stamp_file, "w") as f:
        f.write(stamp)
    return netlist


# a bit past the register's width comes from a recoded state register and has no RTL bit to flip
def resolve(name, bit, registers):
    if name in registers and registers[name][1] == 0:
        return (name, -1, bit) if bit < registers[name][0] else None
    match = re.match(r"(.*)\[(\d+)\]$", name)
    if match and match.group(1) in registers and registers[match.group(1)][1] > 0:
        return (match.group(1), int(match.group(2)), bit) if bit < registers[match.group(1)][0] else None
    return None


# every mapped flop cell of the netlist, traced back to the register bits it holds
def netlist_sites(netlist, areas, registers, top):
    design = json.load(open(netlist))
    sites = []
    unresolved = []
    for module, body in design["modules"].items():
        if module.lstrip("\\") == MACRO and body.get("cells"):
            sys.exit("sites: a RAM maps to a macro, which this campaign does not model")
        path = module.split("$", 1)[1] if "$" in module else module
        prefix = "" if path == top else path[len(top) + 1:] + "."
        names = collections.defaultdict(list)
        for name, net in body.get("netnames", {}).items():
            if net.get("hide_name"):
                continue
            offset = net.get("offset", 0)
            for index, net_bit in enumerate(net["bits"]):
                names[net_bit].append((prefix + name, index + offset))
        inverted = collections.defaultdict(list)
        for cell in body.get("cells", {}).values():
            if cell["type"] == "$_NOT_":
                inverted[cell["connections"]["A"][0]].append(cell["connections"]["Y"][0])

        for cell_name, cell in body.get("cells", {}).items():
            if cell["type"] not in areas:
                continue
            pins = cell["connections"]
            outputs = [pins["Q"][0]] if "Q" in pins else inverted.get(pins["QN"][0], [])
            targets = sorted({target for net_bit in outputs for name, bit in names.get(net_bit, [])
                              for target in [resolve(name, bit, registers)] if target})
            if targets:
                sites.append((cell["type"], areas[cell["type"]], targets))
            else:
                unresolved.append(prefix + cell_name.lstrip("\\"))
    if unresolved:
        sys.exit(f"sites: {len(unresolved)} mapped flops hold no RTL register bit, first {unresolved[:5]}")
    return sites


# An unchanged file keeps its date, so Verilator skips a harness that is already built.
def write_if_changed(path, text):
    if os.path.exists(path) and open(path).read() == text:
        return
    with open(path, "w") as f:
        f.write(text)


def label(target):
    name, element, bit = target
    return f"{name}[{element}][{bit}]" if element >= 0 else f"{name}[{bit}]"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--filelist", required=True)
    parser.add_argument("--macro-model", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--params", required=True)
    parser.add_argument("--runs", type=int, required=True)
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--shape", type=float, required=True)
    parser.add_argument("--scale", type=float, required=True)
    parser.add_argument("--unit", choices=("cycles", "ns"), required=True)
    parser.add_argument("--top", default="jf_fcu")
    parser.add_argument("--period-ns", type=float, default=CLOCK_PERIOD_NS)
    parser.add_argument("--synth-options", default="")
    args = parser.parse_args()
    if args.shape <= 0 or args.scale <= 0:
        sys.exit("sites: the Weibull shape and scale must be positive")

    for path in (args.filelist, args.macro_model):
        if not os.path.isfile(path):
            sys.exit(f"sites: {path} is missing")
    liberty = os.path.join(os.environ.get("FLOW_HOME", ""),
                           "platforms/asap7/lib/NLDM/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib")
    if not os.path.isfile(liberty):
        sys.exit(f"sites: the ASAP7 sequential library {liberty} is missing, set FLOW_HOME")
    os.makedirs(args.out, exist_ok=True)

    # synthesis is skipped while the RTL, the parameters and the library hash the same
    digest = hashlib.sha256(" ".join((args.top, args.synth_options, args.params)).encode())
    root = os.path.dirname(os.path.abspath(args.filelist))
    for line in open(args.filelist):
        line = line.strip()
        if line.startswith("+incdir+"):
            for include in sorted(os.listdir(os.path.join(root, line[len("+incdir+"):]))):
                digest.update(open(os.path.join(root, line[len("+incdir+"):], include), "rb").read())
        elif line and not line.startswith("+"):
            digest.update(open(os.path.join(root, line), "rb").read())
    for path in (args.macro_model, liberty, os.path.abspath(__file__)):
        digest.update(open(path, "rb").read())

    registers = rtl_registers(args)
    areas = {cell: area for cell, area in liberty_areas(liberty).items()
             if cell.startswith(("DFF", "ASYNC_DFF", "DHL", "DLL"))}
    sites = netlist_sites(synthesize(args, liberty, digest.hexdigest()), areas, registers, args.top)

    held = collections.Counter(target for site in sites for target in site[2])
    if any(count > 1 for count in held.values()):
        sys.exit("sites: a register bit is held by more than one mapped flop")
    rtl_bits = sum(width * max(depth, 1) for width, depth in registers.values())
    merged = sum(1 for site in sites if len(site[2]) > 1)

    write_if_changed(os.path.join(args.out, "flops.txt"),
                     "".join(f"{name} {registers[name][0]} {registers[name][1]}\n" for name in sorted(registers)))
    write_if_changed(os.path.join(args.out, "flops.vlt"),
                     "`verilator_config\n" + "".join(f'public_flat_rw -module "*" -var "{name}"\n'
                                                      for name in sorted({name.split(".")[-1] for name in registers})))

    total = sum(site[1] for site in sites)
    per_register = collections.defaultdict(lambda: [0, 0.0, set()])
    with open(os.path.join(args.out, "sites.csv"), "w") as f:
        f.write("site,cell,area_um2,targets\n")
        for index, (cell, area, targets) in enumerate(sites):
            f.write(f"{index},{cell},{area},{' '.join(label(t) for t in targets)}\n")
            for target in targets:
                entry = per_register[target[0]]
                entry[0] += 1
                entry[1] += area / len(targets)
                entry[2].add(cell)
    with open(os.path.join(args.out, "registers.txt"), "w") as f:
        f.write("register bits area_um2 share cells\n")
        for name in sorted(per_register):
            bits, area, cells = per_register[name]
            f.write(f"{name} {bits} {area:.4f} {100 * area / total:.4f}% {'+'.join(sorted(cells))}\n")

    # Sites are weighted by area and durations drawn from a Weibull
    # distribution as in sections 6-1 and 6-2 of the thesis "Experimental
    # Assessment of Fault Coverage for Fault-Tolerant High-Performance
    # Processors". A scale in ns is divided by the clock period of the top,
    # and every duration is rounded up to whole cycles, at least one. The
    # draws are made in run order from a fixed seed.
    rng = random.Random(args.seed)
    cumulative = []
    running = 0.0
    for site in sites:
        running += site[1]
        cumulative.append(running)
    cycles_per_unit = 1.0 if args.unit == "cycles" else 1.0 / args.period_ns
    longest = 0
    with open(os.path.join(args.out, "faults.csv"), "w") as f:
        f.write("run,duration,fraction,site,targets\n")
        for run in range(args.runs):
            pick = rng.choices(range(len(sites)), cum_weights=cumulative)[0]
            drawn = rng.weibullvariate(args.scale, args.shape) * cycles_per_unit
            duration = max(1, math.ceil(drawn))
            fraction = rng.random()
            longest = max(longest, duration)
            targets = sites[pick][2]
            f.write(f"{run},{duration},{fraction:.9f},{label(targets[0])},"
                    f"{' '.join(f'{n}:{e}:{b}' for n, e, b in targets)}\n")

    cells = collections.Counter(site[0] for site in sites)
    text = (f"sites: {len(sites)} mapped flops ({', '.join(f'{n} {c}' for c, n in sorted(cells.items()))}), "
            f"{total:.2f} um2 of flop area, {rtl_bits} RTL register bits, "
            f"{rtl_bits - len(held)} removed by synthesis, {merged} flops holding merged bits\n"
            f"faults: {args.runs} drawn with seed {args.seed}, durations Weibull shape {args.shape:g} "
            f"scale {args.scale:g} {args.unit}, rounded up to whole cycles, longest {longest} cycles\n")
    with open(os.path.join(args.out, "sites.txt"), "w") as f:
        f.write(text)
    print(text, end="")


if __name__ == "__main__":
    main()
