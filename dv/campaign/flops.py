#!/usr/bin/env python3
import argparse
import json
import os
import subprocess
import sys
from pathlib import Path

FLOP_TYPES = {"$dff", "$dffe", "$adff", "$adffe", "$aldff", "$aldffe", "$sdff", "$sdffe", "$sdffce", "$dffsr",
              "$dffsre"}
CORES = ("u_main", "u_check", "u_third")
CORE_NAMES = {"u_main": "main", "u_check": "checker", "u_third": "third"}


def elaborate(filelist, top, json_path, log_path):
    script = (f"read_slang -f {filelist} --top {top}; hierarchy -top {top}; proc; flatten -scopename; "
              f"opt_clean; memory_collect; write_json {json_path}")
    env = dict(os.environ, TMPDIR=os.environ.get("TMPDIR", "/tmp"))
    result = subprocess.run(["yosys", "-q", "-l", str(log_path), "-p", script], env=env)
    if result.returncode != 0:
        sys.exit(f"flops: yosys failed, see {log_path}")


def bit_ranges(indices):
    ranges = []
    for index in sorted(indices):
        if ranges and ranges[-1][1] + 1 == index:
            ranges[-1][1] = index
        else:
            ranges.append([index, index])
    return ",".join(f"{a}" if a == b else f"{a}-{b}" for a, b in ranges)


def core_of(name):
    parts = name.split(".")
    for index, part in enumerate(parts[:-1]):
        if part in CORES:
            return part, ".".join(parts[index + 1:])
    return None, None


def collect(design, top):
    module = design["modules"][top]
    nets = module["netnames"]
    flops = {}
    for cell_name, cell in module["cells"].items():
        kind = cell["type"]
        if kind in FLOP_TYPES:
            # read_slang names a flop cell after the variable it drives
            if "$driver$" not in cell_name:
                sys.exit(f"flops: cannot tell which variable {cell_name} drives")
            driven = cell_name.split("$driver$", 1)[1]
            core, local = core_of(driven)
            if not core:
                continue
            q_bits = [bit for bit in cell["connections"]["Q"] if isinstance(bit, int)]
            if driven in nets:
                positions = {bit: index for index, bit in enumerate(nets[driven]["bits"])}
                if any(bit not in positions for bit in q_bits):
                    sys.exit(f"flops: {cell_name} drives bits outside {driven}")
                entry = flops.setdefault((core, local), {"width": len(nets[driven]["bits"]), "bits": set()})
                entry["bits"].update(positions[bit] for bit in q_bits)
            elif "[" in driven and driven.split("[", 1)[0] in nets:
                # an element of an unpacked array, driven whole
                width = len(cell["connections"]["Q"])
                flops.setdefault((core, local), {"width": width, "bits": set()})["bits"].update(range(width))
            else:
                sys.exit(f"flops: no net named {driven}")
        elif kind == "$mem_v2":
            memid = cell["parameters"]["MEMID"].lstrip("\\")
            core, local = core_of(memid)
            if not core:
                continue
            if "1" not in cell["parameters"]["WR_CLK_ENABLE"]:
                sys.exit(f"flops: memory {memid} has no clocked write port")
            width = int(cell["parameters"]["WIDTH"], 2)
            size = int(cell["parameters"]["SIZE"], 2)
            offset = int(cell["parameters"]["OFFSET"], 2)
            for word in range(offset, offset + size):
                flops[(core, f"{local}[{word}]")] = {"width": width, "bits": set(range(width))}
    return flops


def island_signals(design, top, alarm, third_alarm):
    module = design["modules"][top]
    net = module["netnames"].get(alarm)
    if not net or len(net["bits"]) != 1:
        sys.exit(f"flops: no one-bit net {alarm} at the top level")
    lines = [f"alarm {alarm}"]
    # a build without triple-core mode may drop the tied-off net
    net = module["netnames"].get(third_alarm)
    if net and len(net["bits"]) == 1 and isinstance(net["bits"][0], int):
        lines.append(f"third_alarm {third_alarm}")
    for cell in module["cells"].values():
        if cell["type"] == "$mem_v2":
            memid = cell["parameters"]["MEMID"].lstrip("\\")
            if "u_dtcm" in memid.split("."):
                lines.append(f"dtcm {memid}")
    if len(lines) == 1:
        sys.exit("flops: no DTCM array found")
    return sorted(lines)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--filelist", default="rtl/cw_default.f")
    parser.add_argument("--top", default="cw_dcls_top")
    parser.add_argument("--alarm", default="cmp_alarm", help="top-level net of the combined dual-rail alarm")
    parser.add_argument("--third-alarm", default="cmp_third_alarm", help="top-level net of the third-core alarm")
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    out = Path(args.out)
    out.parent.mkdir(parents=True, exist_ok=True)
    json_path = out.with_suffix(".json")
    elaborate(args.filelist, args.top, json_path, out.with_suffix(".yosys.log"))
    design = json.loads(json_path.read_text())
    flops = collect(design, args.top)
    island = island_signals(design, args.top, args.alarm, args.third_alarm)
    json_path.unlink()
    out.with_name("island.txt").write_text("\n".join(island) + "\n")

    totals = {core: 0 for core in CORES}
    with open(out, "w") as listing:
        listing.write("# core\tsignal\twidth\tflop bits\n")
        for (core, local), entry in sorted(flops.items()):
            totals[core] += len(entry["bits"])
            listing.write(f"{CORE_NAMES[core]}\t{local}\t{entry['width']}\t"
                          f"{bit_ranges(entry['bits'])}\n")
    signals = {core: sum(1 for key in flops if key[0] == core) for core in CORES}
    if not totals["u_main"] or not totals["u_check"]:
        sys.exit("flops: no flop found in a core instance")
    for core in CORES:
        if core == "u_third" and not totals[core]:
            continue
        print(f"flops: {core} {signals[core]} signals, {totals[core]} bits")


if __name__ == "__main__":
    main()
