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
PLANTED = [("P0001", "isa_alu", "dtcm", "5000", 3, 0.5, "lockstep"),
           ("P0002", "dev_traffic", "dtcm", "5001", 70, 0.25, "lockstep"),
           ("P0003", "isa_alu", "dtcm", "5002", 9, 0.5, "triple")]

# flips of the main core's retire port from the full draw, whose flipped event is on the port before the
# alarm discards it; each must end masked or rolled back
RETIRE_PORT = [("R02227", "random_2", "main", "u_wb.ret_valid", 0, 0.848941666837433, "lockstep"),
               ("R12243", "isa_alu", "main", "u_wb.ret_step", 12, 0.2712588655375139, "lockstep"),
               ("R16264", "isa_mem", "main", "u_wb.ret_step", 6, 0.805630399566481, "lockstep")]

MODES = ("lockstep", "triple")
MODE_NAMES = {"lockstep": "lockstep mode", "triple": "triple-core mode"}
MODE_CORES = {"lockstep": ("main", "checker"), "triple": ("main", "checker", "third")}
CAMPAIGN_SEED = 20260
CAMPAIGN_FLIPS = 20000
CI_SAMPLE = 200
CI_TRIPLE_PER_CORE = 20
OUTCOME_TARGET = 99.0
OUTCOMES = {"lockstep": ("masked", "rolledback", "safe", "escape", "error"),
            "triple": ("masked", "forward", "rolledback", "safe", "escape", "error")}
# outcomes that count toward the fault outcome target
GOOD_OUTCOMES = {"lockstep": ("masked", "rolledback"), "triple": ("masked", "forward", "rolledback")}
OUTCOME_NAMES = {"masked": "masked", "forward": "recovered forward", "rolledback": "rolled back"}
# the main/checker alarm after the main core's divergent cycle, the third-core alarm after the third core's own
LATENCY_TARGETS = {"main": 4, "checker": 4, "third": 2}
RECOVERY_TARGET = 400
RECOVERY_FLIP_ADVANCE = 6
RECOVERY_COPY_FLIP_ADVANCE = 2
OVERHEAD_TARGET = 3.0
OVERHEAD_INTERVAL = 1024

# recovery runs of undo_fill: label, mode, flipped core, flip point, flip advance, expected end. The tap point
# puts a main/checker alarm one cycle before the undo high-water tap, with every entry in use. The quiet point
# lies in the longest stretch without a DTCM store, where the main core as the minority has no store in
# flight and so no write of its own for an instruction at or before the recovery point.
ROLLBACK_RUNS = (("full undo log", "lockstep", "main", "tap", RECOVERY_FLIP_ADVANCE, "rollback"),
                 ("alarm during the checkpoint copy", "lockstep", "main", "tap", RECOVERY_COPY_FLIP_ADVANCE,
                  "rollback"),
                 ("triple-core mode, main core outvoted in the store burst, FALLBACK 5", "triple", "main", "tap",
                  RECOVERY_FLIP_ADVANCE, "fallback 5"))
FORWARD_RUNS = (("donor third core, checker outvoted, full undo log", "triple", "checker", "tap",
                 RECOVERY_FLIP_ADVANCE, "forward"),
                ("donor checker, third core outvoted, full undo log", "triple", "third", "tap",
                 RECOVERY_FLIP_ADVANCE, "forward"),
                ("donor third core, main core outvoted, no store in flight", "triple", "main", "quiet",
                 RECOVERY_FLIP_ADVANCE, "forward"))

# programs whose device accesses are compared between the modes, also in total cycles
DEVICE_PROGRAMS = ("dev_traffic", "isa_mem")

# tests of the measured list that do not run in triple-core mode
TRIPLE_LEFT_OUT = {"regs_reset_values": "expects MODE and STATUS at their lockstep values"}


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


def driver_command(binary, flops, island, test, elf, golden, extra, mode="lockstep"):
    options = test["options"]
    command = [str(binary), "+verilator+rand+reset+2", f"+verilator+seed+{options.get('seed', '1')}", f"+elf={elf}",
               f"+flops={flops}", f"+island={island}", f"+golden={golden}"]
    command += [f"+{key}={value}" for key, value in options.items() if key in PASSED_OPTIONS]
    if mode == "triple":
        command.append("+triple")
    return command + extra


def population(flops, mode):
    cores = MODE_CORES[mode]
    bits = []
    for line in flops.read_text().splitlines():
        if line.startswith("#") or not line.strip():
            continue
        core, signal, _, ranges = line.split("\t")
        if core not in cores:
            continue
        for item in ranges.split(","):
            first, _, last = item.partition("-")
            for bit in range(int(first), int(last or first) + 1):
                bits.append((core, signal, bit))
    missing = [core for core in cores if not any(entry[0] == core for entry in bits)]
    if missing:
        sys.exit(f"FAIL flop list: no flop of the {' and '.join(missing)} core")
    return bits


def draw(tests, bits, count, seed, mode="lockstep"):
    generator = random.Random(seed)
    prefix = "T" if mode == "triple" else ""
    plan = []
    for number in range(count):
        test = generator.choice(tests)["name"]
        core, signal, bit = generator.choice(bits)
        plan.append((f"{prefix}{number:05d}", test, core, signal, bit, generator.random(), mode))
    return plan


def run_plan(args, prepared, plan, run_dir):
    binary, flops, island = prepared
    tests = {test["name"]: test for test in campaign_tests()}
    elves = build_programs(args, [tests[flip[1]]["program"] for flip in plan])
    run_dir.mkdir(parents=True, exist_ok=True)
    for stale in run_dir.glob("chunk_*"):
        stale.unlink()

    # one driver per chunk of one program in one mode, each replaying the program once up to its flips
    by_program = collections.defaultdict(list)
    for flip in plan:
        by_program[(flip[6], flip[1])].append(flip)
    jobs = []
    for (mode, name), flips in sorted(by_program.items()):
        chunks = max(1, math.ceil(len(flips) / args.chunk))
        for index in range(chunks):
            part = flips[index::chunks]
            stem = run_dir / f"chunk_{mode}_{name}_{index}"
            Path(f"{stem}.plan").write_text("".join(f"{f[0]} {f[2]} {f[3]} {f[4]} {f[5]!r}\n" for f in part))
            command = driver_command(binary, flops, island, tests[name], elves[tests[name]["program"]],
                                     f"{stem}.golden", [f"+plan={stem}.plan", f"+results={stem}.results"], mode)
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

    rows = read_results(plan, [Path(f"{stem}.results") for stem, _ in jobs])
    with open(run_dir / "results.tsv", "w") as table:
        table.write("# id\ttest\tcore\tflop\tbit\tcycle\toutcome\tlatency\tdivergent output\tdetail\n")
        for row in rows:
            fields = [row[key] for key in ("id", "test", "core", "flop", "bit", "cycle", "outcome", "latency",
                                           "output", "detail")]
            table.write("\t".join(str(field) for field in fields) + "\n")
    for stem in failed_drivers:
        tail = Path(f"{stem}.log").read_text(errors="replace").splitlines()[-3:]
        print(f"FAIL driver {Path(stem).name}: " + " | ".join(tail))
    return rows, failed_drivers


def read_results(plan, files):
    lines = {}
    for results in files:
        if results.exists():
            for line in results.read_text().splitlines():
                lines[line.split("\t", 1)[0]] = line
    rows = []
    for number, test, core, signal, bit, _, mode in plan:
        fields = lines[number].split("\t")[1:] if number in lines else ["-", "error", "-", "-", "no result"]
        # a line the driver did not write in full counts as a flip that did not run
        if len(fields) != 5 or fields[1] not in OUTCOMES[mode]:
            fields = ["-", "error", "-", "-", f"unparsed result line: {lines[number]!r}"]
        cycle, outcome, latency, output, detail = fields
        rows.append(dict(id=number, test=test, core=core, flop=signal, bit=bit, cycle=cycle, outcome=outcome,
                         latency=latency, output=output, detail=detail, mode=mode))
    return rows


def latency_groups(mode):
    groups = [("main/checker alarm, cycles after the main core drove the divergent output", ("main", "checker"))]
    if mode == "triple":
        groups.append(("third-core alarm, cycles after the third core drove the divergent output", ("third",)))
    return groups


def off_target(row):
    return row["latency"] not in ("-", str(LATENCY_TARGETS.get(row["core"], LATENCY_TARGETS["main"])))


def summarize(rows, seed, mode="lockstep"):
    counts = collections.Counter(row["outcome"] for row in rows)
    total = len(rows)
    print(f"outcomes of {total} flips in {MODE_NAMES[mode]}:")
    for outcome in OUTCOMES[mode]:
        share = 100.0 * counts[outcome] / total if total else 0.0
        print(f"  {outcome:<11} {counts[outcome]:>6}  {share:6.2f}%")

    reasons = collections.Counter(re.sub(r",.*", "", row["detail"]) for row in rows if row["outcome"] == "safe")
    for reason, count in sorted(reasons.items()):
        print(f"  safe state with {reason}: {count}")
    fallbacks = collections.Counter(row["detail"].rpartition(", ")[2] for row in rows
                                    if row["outcome"] == "rolledback" and "FALLBACK" in row["detail"])
    for reason, count in sorted(fallbacks.items()):
        print(f"  rolled back with {reason}: {count}")

    for label, cores in latency_groups(mode):
        histogram = collections.Counter(row["latency"] for row in rows
                                        if row["core"] in cores and row["latency"] != "-")
        target = LATENCY_TARGETS[cores[0]]
        print(f"detection latency of flips in the {' and '.join(cores)} core, {label} (target {target}):")
        for latency, count in sorted(histogram.items(), key=lambda item: (not item[0].lstrip("-").isdigit(), item[0])):
            print(f"  {latency:>14} {count:>6}")
    wrong = [row for row in rows if off_target(row)]

    escapes = [row for row in rows if row["outcome"] == "escape"]
    print(f"escapes: {len(escapes)}")
    for row in escapes:
        print(f"  seed {seed} flip {row['id']} {row['test']} {row['core']} {row['flop']} bit {row['bit']} "
              f"cycle {row['cycle']}: {row['detail']}")
    if wrong:
        print(f"detection latency off target: {len(wrong)}")
        for row in wrong:
            print(f"  seed {seed} flip {row['id']} {row['test']} {row['core']} {row['flop']} bit {row['bit']} "
                  f"cycle {row['cycle']}: latency {row['latency']} on {row['output']}, "
                  f"target {LATENCY_TARGETS.get(row['core'], LATENCY_TARGETS['main'])}")
    errors = [row for row in rows if row["outcome"] == "error"]
    for row in errors:
        print(f"  not run: flip {row['id']} {row['test']} {row['core']} {row['flop']} bit {row['bit']}: "
              f"{row['detail']}")
    good = sum(counts[outcome] for outcome in GOOD_OUTCOMES[mode])
    return good, escapes, wrong, errors


def good_outcomes(mode):
    names = [OUTCOME_NAMES[outcome] for outcome in GOOD_OUTCOMES[mode]]
    return ", ".join(names[:-1]) + " or " + names[-1]


def outcome_missed(label, mode, good, rows, errors):
    """Prints the share of good outcomes against the target; true when it is missed or no flip ran."""
    total = len(rows)
    if total == len(errors):
        print(f"FAIL {label} in {MODE_NAMES[mode]}: no flip ran, target at least {OUTCOME_TARGET:.0f}% "
              f"{good_outcomes(mode)}")
        return True
    missed = 100 * good < OUTCOME_TARGET * total
    print(f"{'FAIL ' if missed else ''}{label} in {MODE_NAMES[mode]}: {100.0 * good / total:.2f}% "
          f"{good_outcomes(mode)} to the fault-free final state ({good} of {total} flips), target at least "
          f"{OUTCOME_TARGET:.0f}%, {'MISSED' if missed else 'met'}")
    return missed


def command_campaign(args):
    prepared = prepare(args)
    plan = draw(campaign_tests(), population(prepared[1], args.mode), args.flips, args.seed, args.mode)
    rows, failed = run_plan(args, prepared, plan, args.build_dir / results_folder(args.mode))
    good, escapes, wrong, errors = summarize(rows, args.seed, args.mode)
    missed = outcome_missed("fault outcome", args.mode, good, rows, errors)
    return 1 if failed or errors or wrong or missed else 0


def results_folder(mode):
    return "full" if mode == "lockstep" else "full_triple"


def ci_plan(flops, seed):
    tests = campaign_tests()
    plan = draw(tests, population(flops, "lockstep"), CAMPAIGN_FLIPS, seed)[:CI_SAMPLE]

    # the first flips of each core in the draw of the triple-mode campaign
    full = draw(tests, population(flops, "triple"), CAMPAIGN_FLIPS, seed, "triple")
    triple = []
    for core in MODE_CORES["triple"]:
        triple += [flip for flip in full if flip[2] == core][:CI_TRIPLE_PER_CORE]
    return plan + PLANTED + RETIRE_PORT + triple


def check_ci(rows, failed, seed):
    planted = [row for row in rows if row["id"].startswith("P")]
    directed = [row for row in rows if row["id"].startswith("R")]
    triple_rows = [row for row in rows if row["id"].startswith("T")]
    rows = [row for row in rows if row["id"][0].isdigit()]

    good, escapes, wrong, errors = summarize(rows, seed)
    caught = [row for row in planted if row["outcome"] == "escape" and "DTCM" in row["detail"]]
    print(f"classification check: {len(caught)} of {len(planted)} planted DTCM flips reported as escapes")
    recovered = [row for row in directed if row["outcome"] in GOOD_OUTCOMES["lockstep"] and not off_target(row)]
    print(f"retire port flips: {len(recovered)} of {len(directed)} {good_outcomes('lockstep')}")
    for row in directed:
        if row not in recovered:
            print(f"  flip {row['id']} {row['test']} {row['core']} {row['flop']} bit {row['bit']} "
                  f"cycle {row['cycle']}: {row['outcome']}, latency {row['latency']}, {row['detail']}")
    print(f"campaign sample: {len(escapes)} escapes, {len(wrong)} alarms off {LATENCY_TARGETS['main']} cycles, "
          f"{len(errors)} not run")
    missed = outcome_missed("campaign sample", "lockstep", good, rows, errors)
    status = (failed or errors or wrong or escapes or missed or len(rows) != CI_SAMPLE
              or len(caught) != len(planted) or len(recovered) != len(RETIRE_PORT))

    triple_good, triple_escapes, triple_wrong, triple_errors = summarize(triple_rows, seed, "triple")
    print(f"campaign sample in triple-core mode: {len(triple_escapes)} escapes, {len(triple_wrong)} alarms off "
          f"target, {len(triple_errors)} not run")
    triple_missed = outcome_missed("campaign sample", "triple", triple_good, triple_rows, triple_errors)
    status = (status or triple_escapes or triple_wrong or triple_errors or triple_missed
              or len(triple_rows) != 3 * CI_TRIPLE_PER_CORE)
    return 1 if status else 0


def command_ci(args):
    prepared = prepare(args)
    plan = ci_plan(prepared[1], args.seed)
    rows, failed = run_plan(args, prepared, plan, args.build_dir / "ci")
    return check_ci(rows, failed, args.seed)


def command_latency(args):
    table = args.build_dir / results_folder(args.mode) / "results.tsv"
    if not table.exists():
        return fail(f"detection latency: no {args.mode} campaign results in {table}, run make campaign first")
    rows = [line.split("\t") for line in table.read_text().splitlines() if not line.startswith("#")]
    if len(rows) != CAMPAIGN_FLIPS:
        return fail(f"detection latency: {len(rows)} results, the campaign has {CAMPAIGN_FLIPS}")
    not_run = sum(1 for row in rows if row[6] == "error")
    status = 0
    for label, cores in latency_groups(args.mode):
        target = str(LATENCY_TARGETS[cores[0]])
        latencies = [row[7] for row in rows if row[2] in cores and row[7] != "-"]
        histogram = collections.Counter(latencies)
        print(f"detection latency of flips in the {' and '.join(cores)} core, {label}:")
        for latency, count in sorted(histogram.items()):
            print(f"  {latency:>14} {count:>6}")
        off = len(latencies) - histogram[target]
        verdict = "met" if not off and latencies else "MISSED"
        print(f"detection latency, {' and '.join(cores)} core: {histogram[target]} of {len(latencies)} exactly "
              f"{target} cycles, target exactly {target} for every fault, {verdict}")
        status |= bool(off or not latencies)
    if not_run:
        return fail(f"detection latency: {not_run} flips did not run")
    return 1 if status else 0


def command_recovery(args):
    binary, flops, island = prepare(args)
    elf = build_programs(args, ["campaign/undo_fill"])["campaign/undo_fill"]
    run_dir = args.build_dir / "recovery"
    run_dir.mkdir(parents=True, exist_ok=True)
    test = {"name": "undo_fill", "options": {"seed": "31"}}
    runs = [("rollback",) + run for run in ROLLBACK_RUNS] if args.command == "recovery" else []
    runs += [("forward",) + run for run in FORWARD_RUNS]

    def execute(item):
        index, (kind, label, mode, core, point, advance, expect) = item
        golden = run_dir / f"golden_{index}"
        extra = ["+mode=recovery", "+ckpt_interval=4096", f"+flip_advance={advance}", f"+flip_core={core}",
                 f"+flip_point={point}", f"+expect={'forward' if expect == 'forward' else 'rollback'}"]
        result = subprocess.run(driver_command(binary, flops, island, test, elf, golden, extra, mode),
                                capture_output=True, text=True)
        golden.unlink(missing_ok=True)
        (run_dir / f"{index}.log").write_text(f"{kind}, {label}\n" + result.stdout + result.stderr)
        return result

    slots = run_tests.Slots(args.jobs)
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        results = list(pool.map(lambda item: slots.run(execute, item), enumerate(runs)))

    print(f"recovery time from the alarm to the first retirement after the resume, undo_fill at CKPT_INTERVAL 4096, "
          f"target at most {RECOVERY_TARGET} cycles:")
    missed = 0
    for (kind, label, mode, core, point, advance, expect), result in zip(runs, results):
        match = re.search(r"recovery: LAST_RECOVERY (\d+) cycles, alarm to first retirement (\d+) cycles",
                          result.stdout)
        ended = re.search(r"recovery: outcome (\w+)\t.*", result.stdout)
        good = result.returncode == 0 and match and ended
        if good and expect.startswith("fallback"):
            good = f"FALLBACK {expect.split()[1]}" in ended.group(0)
        if not good:
            for line in result.stdout.splitlines():
                if line.startswith(("recovery: flip", "recovery: outcome", "FAIL")):
                    print(f"    {line}")
        if not match or not int(match.group(2)):
            print(f"  {kind}, {label}: not measured")
            missed += 1
            continue
        figure = int(match.group(2))
        verdict = "met" if good and figure <= RECOVERY_TARGET else "MISSED"
        missed += verdict != "met"
        print(f"  {kind}, {label}: {figure} cycles (LAST_RECOVERY {match.group(1)}), "
              f"{'ended as expected' if good else 'did not end as expected'}, {verdict}")
    verdict = "met" if not missed else "MISSED"
    print(f"recovery time: {len(runs) - missed} of {len(runs)} figures measured and within {RECOVERY_TARGET} cycles, "
          f"{verdict}")
    return 0 if verdict == "met" else 1


def measured_tests(device_only):
    # faults, resets, other builds and event-relative pulses are not modelled by the driver, and a test written
    # for triple-core mode repeats a program of the list
    skip = {"inject", "reset_at", "expect_safe", "filelist", "pulse", "triple"}
    tests = [test for test in run_tests.parse_tests(ROOT / "dv" / "tests" / "tests.txt")
             if not skip & set(test["options"])
             and {"default", "all"} & set(test["options"].get("builds", "default").split(","))]
    return [test for test in tests if test["name"] in DEVICE_PROGRAMS] if device_only else tests


def command_overhead(args):
    binary, flops, island = prepare(args)
    device_only = args.command == "device"
    tests = measured_tests(device_only)
    elves = build_programs(args, [test["program"] for test in tests])
    run_dir = args.build_dir / "overhead"
    run_dir.mkdir(parents=True, exist_ok=True)

    def execute(item):
        test, mode = item
        golden = run_dir / f"{test['name']}_{mode}.golden"
        command = driver_command(binary, flops, island, test, elves[test["program"]], golden,
                                 ["+mode=golden", f"+ckpt_interval={OVERHEAD_INTERVAL}", "+boot_reset"], mode)
        result = subprocess.run(command, capture_output=True, text=True)
        (run_dir / f"{test['name']}_{mode}.log").write_text(result.stdout + result.stderr)
        golden.unlink(missing_ok=True)
        counters = re.search(r"CKPT_COUNT (\d+) CKPT_HOLD (\d+) RUN_CYCLES (\d+)", result.stdout)
        retired = re.search(r"golden: end store retired (\d+) cycles after RUN, (\d+) instructions", result.stdout)
        device = re.search(r"golden: (\d+) device accesses, (\d+) cycles", result.stdout)
        if result.returncode or not counters or not retired or not device:
            lines = [line for line in result.stdout.splitlines() if line.startswith("FAIL")]
            return None, (lines or ["no counters reported"])[0]
        values = {"count": int(counters.group(1)), "hold": int(counters.group(2)), "run": int(counters.group(3)),
                  "end": int(retired.group(1)), "retired": int(retired.group(2)),
                  "accesses": int(device.group(1)), "device": int(device.group(2))}
        return values, None

    items = [(test, mode) for test in tests for mode in MODES
             if mode == "lockstep" or test["name"] not in TRIPLE_LEFT_OUT]
    slots = run_tests.Slots(args.jobs)
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        results = dict(zip(((test["name"], mode) for test, mode in items),
                           pool.map(lambda item: slots.run(execute, item), items)))
    status = 0
    if not device_only:
        status |= report_overhead(tests, results)
    status |= report_device(tests, results)
    return status


def report_overhead(tests, results):
    print(f"checkpoint overhead at CKPT_INTERVAL {OVERHEAD_INTERVAL}, CKPT_HOLD divided by RUN_CYCLES, lockstep and "
          f"triple-core mode:")
    print(f"  {'test':<26} {'CKPT_COUNT':>10} {'CKPT_HOLD':>10} {'RUN_CYCLES':>11} {'overhead':>9}"
          f" {'CKPT_COUNT':>10} {'CKPT_HOLD':>10} {'RUN_CYCLES':>11} {'overhead':>9}")
    held = dict.fromkeys(MODES, 0)
    cycles = dict.fromkeys(MODES, 0)
    shares = {mode: [] for mode in MODES}
    problems = dict.fromkeys(MODES, 0)
    for test in tests:
        cells = []
        for mode in MODES:
            if (test["name"], mode) not in results:
                cells.append(f"left out in {MODE_NAMES[mode]}, {TRIPLE_LEFT_OUT[test['name']]}")
                continue
            values, error = results[(test["name"], mode)]
            if error:
                cells.append(f"not measured in {MODE_NAMES[mode]}: {error}")
                problems[mode] += 1
                continue
            # every program ends with a device store, which forces a checkpoint of its own
            if values["count"] < max(1, values["retired"] // OVERHEAD_INTERVAL):
                cells.append(f"CKPT_COUNT {values['count']} for {values['retired']} instructions in "
                             f"{MODE_NAMES[mode]}, checkpoints are missing")
                problems[mode] += 1
                continue
            share = 100.0 * values["hold"] / values["run"]
            held[mode] += values["hold"]
            cycles[mode] += values["run"]
            shares[mode].append(share)
            mark = "*" if share > OVERHEAD_TARGET else " "
            cells.append(f"{values['count']:>10} {values['hold']:>10} {values['run']:>11} {share:>8.2f}%{mark}")
        print(f"  {test['name']:<26} " + " ".join(cells))
    print(f"  * above {OVERHEAD_TARGET:.0f}%")
    status = 0
    for mode in MODES:
        if not cycles[mode]:
            print(f"FAIL checkpoint overhead in {MODE_NAMES[mode]}: not measured, "
                  f"target at most {OVERHEAD_TARGET:.0f}%")
            status = 1
            continue
        overall = 100.0 * held[mode] / cycles[mode]
        above = sum(1 for share in shares[mode] if share > OVERHEAD_TARGET)
        verdict = "met" if overall <= OVERHEAD_TARGET and not problems[mode] else "MISSED"
        print(f"checkpoint overhead, {MODE_NAMES[mode]}: {overall:.2f}% over {len(shares[mode])} programs, "
              f"{above} programs above {OVERHEAD_TARGET:.0f}%, mean of the per-program figures "
              f"{sum(shares[mode]) / len(shares[mode]):.2f}%, target at most {OVERHEAD_TARGET:.0f}%, {verdict}")
        status |= verdict != "met"
    return status


def report_device(tests, results):
    print("device accesses, cycles from the main core's presentation to the retirement that follows, "
          "and cycles from RUN to the end store, lockstep and triple-core mode:")
    print(f"  {'test':<26} {'accesses':>8} {'lockstep':>9} {'triple':>9} {'RUN to end':>11} {'triple':>9}")
    status = 0
    totals = dict.fromkeys(MODES, 0)
    measured = 0
    for test in tests:
        if test["name"] in TRIPLE_LEFT_OUT:
            continue
        lockstep, triple = (results[(test["name"], mode)][0] for mode in MODES)
        if not lockstep or not triple:
            print(f"  {test['name']:<26} not measured")
            status = 1
            continue
        if not lockstep["accesses"]:
            continue
        measured += 1
        for mode, values in zip(MODES, (lockstep, triple)):
            totals[mode] += values["device"]
        worse = triple["device"] > lockstep["device"] or triple["accesses"] != lockstep["accesses"]
        worse |= test["name"] in DEVICE_PROGRAMS and triple["end"] > lockstep["end"]
        status |= worse
        print(f"  {test['name']:<26} {lockstep['accesses']:>8} {lockstep['device']:>9} {triple['device']:>9} "
              f"{lockstep['end']:>11} {triple['end']:>9}{'  triple larger' if worse else ''}")
    missing = [name for name in DEVICE_PROGRAMS if name not in {test["name"] for test in tests}]
    if missing or not measured:
        print(f"FAIL device access time: not measured for {' '.join(missing) or 'any program'}")
        return 1
    verdict = "met" if not status else "MISSED"
    print(f"device access time: {totals['triple']} cycles in triple-core mode and {totals['lockstep']} in lockstep "
          f"mode over {measured} programs, target no more in triple-core mode, with the total cycles of "
          f"{' and '.join(DEVICE_PROGRAMS)} no more either, {verdict}")
    return status


def main():
    parser = argparse.ArgumentParser(description="Fault campaign and target measurements of the island.")
    parser.add_argument("command", choices=["campaign", "ci", "latency", "recovery", "recovery-triple", "overhead",
                                            "device"])
    parser.add_argument("--build-dir", default="build/campaign")
    parser.add_argument("--filelist", default="rtl/cw_default.f")
    parser.add_argument("--source", default=str(ROOT), help="tree that holds rtl/ and its file lists")
    parser.add_argument("--jobs", type=int, default=run_tests.processors(),
                        help="simulators side by side; under make -j the jobserver limits them further")
    parser.add_argument("--mode", choices=MODES, default="lockstep", help="mode of the campaign and its latency")
    parser.add_argument("--flips", type=int, default=CAMPAIGN_FLIPS)
    parser.add_argument("--seed", type=int, default=CAMPAIGN_SEED)
    parser.add_argument("--chunk", type=int, default=150, help="flips per simulator process")
    args = parser.parse_args()
    args.build_dir = (ROOT / args.build_dir).resolve()
    args.source = Path(args.source)
    handlers = {"campaign": command_campaign, "ci": command_ci, "latency": command_latency,
                "recovery": command_recovery, "recovery-triple": command_recovery,
                "overhead": command_overhead, "device": command_overhead}
    return handlers[args.command](args)


if __name__ == "__main__":
    sys.exit(main())
