#!/usr/bin/env python3
import argparse
import collections
import concurrent.futures
import math
import random
import re
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
CAMPAIGN = ROOT / "dv" / "campaign"
sys.dont_write_bytecode = True
sys.path.insert(0, str(ROOT / "dv" / "tb"))
import run_tests  # noqa: E402

HARNESS = ["tb_axi.cpp", "tb_apb.cpp", "tb_elf.cpp", "tb_vpi.cpp"]
DRIVER = ["campaign_main.cpp", "campaign_io.cpp"]

# driver options taken over from the test list
PASSED_OPTIONS = {"seed", "lat", "ready", "slow", "irq_ext", "irq_soft", "debug_req", "mtime_step", "mtime_div",
                  "apb", "timeout"}

# flips of an unused DTCM word outside the population, which must come out as escapes
PLANTED = [("P0001", "isa_alu", "dtcm", "5000", 3, 0.5), ("P0002", "dev_traffic", "dtcm", "5001", 70, 0.25)]

# flips of the main core's retire port from the full draw, whose flipped event is on the port before the
# alarm discards it; each must end masked or rolled back
RETIRE_PORT = [("R02227", "random_2", "main", "u_wb.ret_valid", 0, 0.848941666837433),
               ("R12243", "isa_alu", "main", "u_wb.ret_step", 12, 0.2712588655375139),
               ("R16264", "isa_mem", "main", "u_wb.ret_step", 6, 0.805630399566481)]

CAMPAIGN_SEED = 20260
CAMPAIGN_FLIPS = 20000
CI_SAMPLE = 200
OUTCOME_TARGET = 99.0
LATENCY_TARGET = 4
RECOVERY_TARGET = 400
RECOVERY_FLIP_ADVANCE = 6
RECOVERY_COPY_FLIP_ADVANCE = 2
OVERHEAD_TARGET = 3.0
OVERHEAD_INTERVAL = 1024

# forward recoveries in triple-core mode, one top-level test for each donor and outvoted core
TRIPLE_RECOVERY = (("donor third core, main core outvoted", "tri_main_gpr"),
                   ("donor third core, checker outvoted", "tri_checker_gpr"),
                   ("donor checker, third core outvoted", "tri_third_gpr"))


def fail(message):
    print(f"FAIL {message}")
    return 1


def prepare(args):
    """Flop list, driver build and programs; exits when any of them cannot be made."""
    build = args.build_dir
    build.mkdir(parents=True, exist_ok=True)
    source = args.source.resolve()
    flops = build / "flops.tsv"
    command = [sys.executable, str(CAMPAIGN / "flops.py"), "--filelist", args.filelist, "--out", str(flops)]
    if subprocess.run(command, cwd=source).returncode != 0:
        sys.exit("FAIL flop list: the elaboration failed")

    obj = build / ("obj_" + Path(args.filelist).stem)
    command = ["verilator", "--cc", "--exe", "--build", "--x-initial", "unique", "--vpi",
               "--public-flat-rw", "-Wno-fatal", "-Wno-lint", "-Wno-style", "-Irtl/include", "--top-module",
               "cw_dcls_top", "-f", args.filelist]
    command += [str(ROOT / "dv" / "tb" / name) for name in HARNESS] + [str(CAMPAIGN / name) for name in DRIVER]
    command += ["-CFLAGS", f"-std=c++20 -I{ROOT / 'dv' / 'tb'} -I{CAMPAIGN} -I{ROOT / 'include'}",
                "-MAKEFLAGS", "OPT_SLOW=-O0 OPT_FAST=-O2 OPT_GLOBAL=-O1", "--output-split", "20000",
                "--Mdir", str(obj), "-o", "Vcw_dcls_top"]
    inputs = [p for p in (source / "rtl").rglob("*") if p.is_file()]
    inputs += [ROOT / "dv" / "tb" / name for name in HARNESS + ["tb.h"]]
    inputs += [CAMPAIGN / name for name in DRIVER + ["campaign.h"]] + [ROOT / "include" / "cw_dcls_regs.h"]
    key = run_tests.digest(inputs, command)
    stamp = obj / "build.stamp"
    binary = obj / "Vcw_dcls_top"
    # under make -j verilator leaves the job count out and its compile joins make's jobserver
    command[4:4] = ["--build-jobs", str(args.jobs)]
    if not (binary.exists() and stamp.exists() and stamp.read_text() == key):
        obj.mkdir(parents=True, exist_ok=True)
        with open(obj / "build.log", "w") as log:
            result = subprocess.run(command, cwd=source, stdout=log, stderr=subprocess.STDOUT)
        if result.returncode != 0 or not binary.exists():
            sys.exit(f"FAIL driver build, see {obj / 'build.log'}")
        stamp.write_text(key)
    return binary, flops, build / "island.txt"


def build_programs(args, programs):
    elves = {}
    for program in sorted(set(programs)):
        elf, error = run_tests.build_program(args.build_dir, program)
        if error:
            sys.exit(f"FAIL program {program}: {error}")
        elves[program] = elf
    return elves


def load_tests(names):
    tests = {test["name"]: test for test in run_tests.parse_tests(ROOT / "dv" / "tests" / "tests.txt")}
    missing = [name for name in names if name not in tests]
    if missing:
        sys.exit(f"FAIL tests not in dv/tests/tests.txt: {' '.join(missing)}")
    return [tests[name] for name in names]


def campaign_tests():
    names = [line.split("#", 1)[0].strip() for line in (CAMPAIGN / "programs.txt").read_text().splitlines()]
    return load_tests([name for name in names if name])


def driver_command(binary, flops, island, test, elf, golden, extra):
    options = test["options"]
    command = [str(binary), "+verilator+rand+reset+2", f"+verilator+seed+{options.get('seed', '1')}", f"+elf={elf}",
               f"+flops={flops}", f"+island={island}", f"+golden={golden}"]
    command += [f"+{key}={value}" for key, value in options.items() if key in PASSED_OPTIONS]
    return command + extra


def population(flops):
    bits = []
    for line in flops.read_text().splitlines():
        if line.startswith("#") or not line.strip():
            continue
        core, signal, _, ranges = line.split("\t")
        for item in ranges.split(","):
            first, _, last = item.partition("-")
            for bit in range(int(first), int(last or first) + 1):
                bits.append((core, signal, bit))
    return bits


def draw(tests, bits, count, seed):
    generator = random.Random(seed)
    plan = []
    for number in range(count):
        test = generator.choice(tests)["name"]
        core, signal, bit = generator.choice(bits)
        plan.append((f"{number:05d}", test, core, signal, bit, generator.random()))
    return plan


def run_plan(args, prepared, plan, run_dir):
    binary, flops, island = prepared
    tests = {test["name"]: test for test in campaign_tests()}
    elves = build_programs(args, [tests[flip[1]]["program"] for flip in plan])
    run_dir.mkdir(parents=True, exist_ok=True)
    for stale in run_dir.glob("chunk_*"):
        stale.unlink()

    # one driver per chunk of one program, each replaying the program once up to its flips
    by_test = collections.defaultdict(list)
    for flip in plan:
        by_test[flip[1]].append(flip)
    jobs = []
    for name, flips in sorted(by_test.items()):
        chunks = max(1, math.ceil(len(flips) / args.chunk))
        for index in range(chunks):
            part = flips[index::chunks]
            stem = run_dir / f"chunk_{name}_{index}"
            Path(f"{stem}.plan").write_text("".join(f"{f[0]} {f[2]} {f[3]} {f[4]} {f[5]!r}\n" for f in part))
            command = driver_command(binary, flops, island, tests[name], elves[tests[name]["program"]],
                                     f"{stem}.golden", [f"+plan={stem}.plan", f"+results={stem}.results"])
            jobs.append((stem, command))

    def execute(job):
        stem, command = job
        with open(f"{stem}.log", "w") as log:
            result = subprocess.run(command, stdout=log, stderr=subprocess.STDOUT)
        Path(f"{stem}.golden").unlink(missing_ok=True)
        return stem, result.returncode

    print(f"campaign: {len(plan)} flips in {len(jobs)} simulator processes, {args.jobs} at a time")
    failed_drivers = []
    slots = run_tests.Slots(args.jobs)
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for stem, code in pool.map(lambda job: slots.run(execute, job), jobs):
            if code != 0:
                failed_drivers.append(stem)

    outcomes = {}
    for stem, _ in jobs:
        results = Path(f"{stem}.results")
        if results.exists():
            for line in results.read_text().splitlines():
                fields = line.split("\t")
                outcomes[fields[0]] = fields[1:]
    rows = []
    with open(run_dir / "results.tsv", "w") as table:
        table.write("# id\ttest\tcore\tflop\tbit\tcycle\toutcome\tlatency\tdivergent output\tdetail\n")
        for number, test, core, signal, bit, _ in plan:
            cycle, outcome, latency, output, detail = outcomes.get(number, ["-", "error", "-", "-", "no result"])
            rows.append(dict(id=number, test=test, core=core, flop=signal, bit=bit, cycle=cycle, outcome=outcome,
                             latency=latency, output=output, detail=detail))
            fields = [number, test, core, signal, bit, cycle, outcome, latency, output, detail]
            table.write("\t".join(str(field) for field in fields) + "\n")
    for stem in failed_drivers:
        tail = Path(f"{stem}.log").read_text(errors="replace").splitlines()[-3:]
        print(f"FAIL driver {Path(stem).name}: " + " | ".join(tail))
    return rows, failed_drivers


def summarize(rows, seed):
    counts = collections.Counter(row["outcome"] for row in rows)
    total = len(rows)
    print(f"outcomes of {total} flips:")
    for outcome in ("masked", "rolledback", "safe", "escape", "error"):
        share = 100.0 * counts[outcome] / total if total else 0.0
        print(f"  {outcome:<11} {counts[outcome]:>6}  {share:6.2f}%")

    reasons = collections.Counter(re.sub(r",.*", "", row["detail"]) for row in rows if row["outcome"] == "safe")
    for reason, count in sorted(reasons.items()):
        print(f"  safe state with {reason}: {count}")

    histogram = collections.Counter(row["latency"] for row in rows if row["latency"] not in ("-",))
    print("detection latency of every alarm, cycles after the divergent main output:")
    for latency, count in sorted(histogram.items(), key=lambda item: (not item[0].lstrip("-").isdigit(), item[0])):
        print(f"  {latency:>14} {count:>6}")
    wrong = [row for row in rows if row["latency"] not in ("-", str(LATENCY_TARGET))]

    escapes = [row for row in rows if row["outcome"] == "escape"]
    print(f"escapes: {len(escapes)}")
    for row in escapes:
        print(f"  seed {seed} flip {row['id']} {row['test']} {row['core']} {row['flop']} bit {row['bit']} "
              f"cycle {row['cycle']}: {row['detail']}")
    if wrong:
        print(f"detection latency other than {LATENCY_TARGET}: {len(wrong)}")
        for row in wrong:
            print(f"  seed {seed} flip {row['id']} {row['test']} {row['core']} {row['flop']} bit {row['bit']} "
                  f"cycle {row['cycle']}: latency {row['latency']} on {row['output']}")
    errors = [row for row in rows if row["outcome"] == "error"]
    for row in errors:
        print(f"  not run: flip {row['id']} {row['test']} {row['core']} {row['flop']} bit {row['bit']}: "
              f"{row['detail']}")
    good = counts["masked"] + counts["rolledback"]
    share = 100.0 * good / total if total else 0.0
    return share, escapes, wrong, errors


def command_campaign(args):
    prepared = prepare(args)
    plan = draw(campaign_tests(), population(prepared[1]), args.flips, args.seed)
    rows, failed = run_plan(args, prepared, plan, args.build_dir / "full")
    share, escapes, wrong, errors = summarize(rows, args.seed)
    verdict = "met" if share >= OUTCOME_TARGET else "MISSED"
    print(f"fault outcome: {share:.2f}% masked or rolled back to the fault-free final state, "
          f"target at least {OUTCOME_TARGET:.0f}%, {verdict}")
    return 1 if failed or errors or wrong or share < OUTCOME_TARGET else 0


def command_ci(args):
    prepared = prepare(args)
    plan = draw(campaign_tests(), population(prepared[1]), CAMPAIGN_FLIPS, args.seed)[:CI_SAMPLE]
    rows, failed = run_plan(args, prepared, plan + PLANTED + RETIRE_PORT, args.build_dir / "ci")
    planted = [row for row in rows if row["id"].startswith("P")]
    directed = [row for row in rows if row["id"].startswith("R")]
    rows = [row for row in rows if row["id"][0].isdigit()]
    share, escapes, wrong, errors = summarize(rows, args.seed)
    caught = [row for row in planted if row["outcome"] == "escape" and "DTCM" in row["detail"]]
    print(f"classification check: {len(caught)} of {len(planted)} planted DTCM flips reported as escapes")
    recovered = [row for row in directed if row["outcome"] in ("masked", "rolledback")
                 and row["latency"] in ("-", str(LATENCY_TARGET))]
    print(f"retire port flips: {len(recovered)} of {len(directed)} masked or rolled back")
    for row in directed:
        if row not in recovered:
            print(f"  flip {row['id']} {row['test']} {row['core']} {row['flop']} bit {row['bit']} cycle {row['cycle']}: "
                  f"{row['outcome']}, latency {row['latency']}, {row['detail']}")
    print(f"campaign sample: {share:.2f}% masked or rolled back, {len(escapes)} escapes, "
          f"{len(wrong)} alarms off {LATENCY_TARGET} cycles, {len(errors)} not run")
    return 1 if (failed or errors or wrong or escapes or len(caught) != len(planted)
                 or len(recovered) != len(RETIRE_PORT)) else 0


def command_latency(args):
    table = args.build_dir / "full" / "results.tsv"
    if not table.exists():
        return fail(f"detection latency: no campaign results in {table}, run make campaign first")
    rows = [line.split("\t") for line in table.read_text().splitlines() if not line.startswith("#")]
    if len(rows) != CAMPAIGN_FLIPS:
        return fail(f"detection latency: {len(rows)} results, the campaign has {CAMPAIGN_FLIPS}")
    latencies = [row[7] for row in rows if row[7] != "-"]
    not_run = sum(1 for row in rows if row[6] == "error")
    histogram = collections.Counter(latencies)
    print(f"detection latency over {len(rows)} injected faults, {len(latencies)} alarms or divergences:")
    for latency, count in sorted(histogram.items()):
        print(f"  {latency:>14} {count:>6}")
    off = len(latencies) - histogram[str(LATENCY_TARGET)]
    print(f"detection latency: {histogram[str(LATENCY_TARGET)]} of {len(latencies)} exactly {LATENCY_TARGET} cycles, "
          f"target exactly {LATENCY_TARGET} for every fault, {'met' if not off and latencies else 'MISSED'}")
    if not_run:
        return fail(f"detection latency: {not_run} flips did not run")
    return 1 if off or not latencies else 0


def command_recovery(args):
    binary, flops, island = prepare(args)
    elf = build_programs(args, ["campaign/undo_fill"])["campaign/undo_fill"]
    run_dir = args.build_dir / "recovery"
    run_dir.mkdir(parents=True, exist_ok=True)
    test = {"name": "undo_fill", "options": {"seed": "31"}}

    # the figure comes from an alarm one cycle before the high-water tap, with every entry in use; an
    # alarm three cycles after the tap meets the checkpoint copy and must roll back to the older buffer
    results = {}
    for name, advance in (("full", RECOVERY_FLIP_ADVANCE), ("copy", RECOVERY_COPY_FLIP_ADVANCE)):
        command = driver_command(binary, flops, island, test, elf, run_dir / "golden",
                                 ["+mode=recovery", "+ckpt_interval=4096", f"+flip_advance={advance}"])
        result = subprocess.run(command, capture_output=True, text=True)
        (run_dir / f"{name}.log").write_text(result.stdout + result.stderr)
        (run_dir / "golden").unlink(missing_ok=True)
        print(result.stdout, end="")
        match = re.search(r"recovery: LAST_RECOVERY \d+ cycles, alarm to first retirement (\d+) cycles", result.stdout)
        results[name] = (result.returncode, int(match.group(1)) if match else None)

    code, figure = results["full"]
    if figure is None:
        return fail(f"recovery time: not measured, target at most {RECOVERY_TARGET} cycles")
    verdict = "met" if code == 0 and 0 < figure <= RECOVERY_TARGET else "MISSED"
    print(f"recovery time: {figure} cycles from alarm to first re-executed instruction with a full undo log, "
          f"target at most {RECOVERY_TARGET}, {verdict}")
    copy_code, copy_figure = results["copy"]
    print(f"recovery time: {copy_figure} cycles with the alarm during the checkpoint copy, "
          f"{'rolled back' if copy_code == 0 else 'FAILED'}")
    return 0 if verdict == "met" and copy_code == 0 else 1


def command_recovery_triple(args):
    """Recovery time of a forward recovery for each kind of donor, from the top-level tests that flip a GPR of
    each core in triple-core mode."""
    slots = run_tests.Slots(args.jobs)
    sim = args.build_dir / "sim"
    filelist = Path(args.filelist)
    binary = run_tests.build_harness(sim, filelist, True, False, slots)
    if binary is None:
        return fail("recovery time in triple-core mode: the testbench did not build")
    spike = str(ROOT / "build" / "venv" / "bin" / "spike")
    status = 0
    for label, test in zip((label for label, _ in TRIPLE_RECOVERY),
                           load_tests([name for _, name in TRIPLE_RECOVERY])):
        test = dict(test, build="default", filelist=args.filelist)
        elf, error = run_tests.build_program(sim, test["program"])
        if error:
            return fail(f"program {test['program']}: {error}")
        name, ok, detail = run_tests.run_test(test, {args.filelist: binary}, sim, spike, {}, None)
        log = sim / "tb" / "run" / name / "sim.log"
        text = log.read_text(errors="replace") if log.exists() else ""
        match = re.search(r"recovery: (\d+) cycles from alarm to first retirement, LAST_RECOVERY (\d+)", text)
        if not ok or not match:
            print(f"FAIL recovery time, {label}: {detail}")
            status = 1
            continue
        figure = int(match.group(2))
        verdict = "met" if 0 < figure <= RECOVERY_TARGET else "MISSED"
        print(f"recovery time, {label}: {figure} cycles from the alarm to the first retirement "
              f"({match.group(1)} at the retire port), target at most {RECOVERY_TARGET}, {verdict}")
        status |= verdict != "met"
    return status


def command_overhead(args):
    binary, flops, island = prepare(args)
    # faults, resets, other builds and event-relative pulses are not modelled by the driver
    skip = {"inject", "reset_at", "expect_safe", "filelist", "pulse"}
    tests = [test for test in run_tests.parse_tests(ROOT / "dv" / "tests" / "tests.txt")
             if not skip & set(test["options"])
             and {"default", "all"} & set(test["options"].get("builds", "default").split(","))]
    elves = build_programs(args, [test["program"] for test in tests])
    run_dir = args.build_dir / "overhead"
    run_dir.mkdir(parents=True, exist_ok=True)

    def execute(test):
        golden = run_dir / f"{test['name']}.golden"
        command = driver_command(binary, flops, island, test, elves[test["program"]], golden,
                                 ["+mode=golden", f"+ckpt_interval={OVERHEAD_INTERVAL}"])
        result = subprocess.run(command, capture_output=True, text=True)
        (run_dir / f"{test['name']}.log").write_text(result.stdout + result.stderr)
        golden.unlink(missing_ok=True)
        counters = re.search(r"CKPT_COUNT (\d+) CKPT_HOLD (\d+) RUN_CYCLES (\d+)", result.stdout)
        retired = re.search(r"golden: .* (\d+) instructions", result.stdout)
        if result.returncode or not counters or not retired:
            lines = [line for line in result.stdout.splitlines() if line.startswith("FAIL")]
            return test["name"], None, (lines or ["no counters reported"])[0]
        return test["name"], tuple(int(value) for value in counters.groups()) + (int(retired.group(1)),), None

    slots = run_tests.Slots(args.jobs)
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        results = list(pool.map(lambda test: slots.run(execute, test), tests))
    problems = 0
    held = cycles = 0
    shares = []
    print(f"checkpoint overhead at CKPT_INTERVAL {OVERHEAD_INTERVAL}, CKPT_HOLD divided by RUN_CYCLES:")
    print(f"  {'test':<26} {'CKPT_COUNT':>10} {'CKPT_HOLD':>10} {'RUN_CYCLES':>11} {'overhead':>9}")
    for name, values, error in results:
        if error:
            print(f"  {name:<26} not measured: {error}")
            problems += 1
            continue
        count, hold, run, retired = values
        # every program ends with a device store, which forces a checkpoint of its own
        if count < max(1, retired // OVERHEAD_INTERVAL):
            print(f"  {name:<26} CKPT_COUNT {count} for {retired} instructions, checkpoints are missing")
            problems += 1
            continue
        held += hold
        cycles += run
        shares.append(100.0 * hold / run)
        mark = "" if 100.0 * hold / run <= OVERHEAD_TARGET else "  above target"
        print(f"  {name:<26} {count:>10} {hold:>10} {run:>11} {100.0 * hold / run:>8.2f}%{mark}")
    if not cycles:
        return fail(f"checkpoint overhead: not measured, target at most {OVERHEAD_TARGET:.0f}%")
    overall = 100.0 * held / cycles
    above = sum(1 for share in shares if share > OVERHEAD_TARGET)
    print(f"  {above} programs above {OVERHEAD_TARGET:.0f}%, mean of the per-program figures "
          f"{sum(shares) / len(shares):.2f}%")
    verdict = "met" if overall <= OVERHEAD_TARGET and not problems else "MISSED"
    print(f"checkpoint overhead: {overall:.2f}% over {len(results) - problems} programs, "
          f"target at most {OVERHEAD_TARGET:.0f}%, {verdict}")
    return 0 if verdict == "met" else 1


def main():
    parser = argparse.ArgumentParser(description="Fault campaign and target measurements of the island.")
    parser.add_argument("command", choices=["campaign", "ci", "latency", "recovery", "recovery-triple", "overhead"])
    parser.add_argument("--build-dir", default="build/campaign")
    parser.add_argument("--filelist", default="rtl/cw_default.f")
    parser.add_argument("--source", default=str(ROOT), help="tree that holds rtl/ and its file lists")
    parser.add_argument("--jobs", type=int, default=run_tests.processors(),
                        help="simulators side by side; under make -j the jobserver limits them further")
    parser.add_argument("--flips", type=int, default=CAMPAIGN_FLIPS)
    parser.add_argument("--seed", type=int, default=CAMPAIGN_SEED)
    parser.add_argument("--chunk", type=int, default=150, help="flips per simulator process")
    args = parser.parse_args()
    args.build_dir = (ROOT / args.build_dir).resolve()
    args.source = Path(args.source)
    handlers = {"campaign": command_campaign, "ci": command_ci, "latency": command_latency,
                "recovery": command_recovery, "recovery-triple": command_recovery_triple,
                "overhead": command_overhead}
    return handlers[args.command](args)


if __name__ == "__main__":
    sys.exit(main())
