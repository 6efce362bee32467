#!/usr/bin/env python3
import argparse
import concurrent.futures
import fcntl
import hashlib
import os
import re
import select
import shutil
import subprocess
import sys
import threading
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TB_DIR = ROOT / "dv" / "tb"
CASES = ROOT / "dv" / "tests" / "cases"

GCC = "riscv64-unknown-elf-gcc"
GCC_FLAGS = ["-march=rv64imac_zicsr_zifencei", "-mabi=lp64", "-mcmodel=medany", "-nostdlib", "-nostartfiles",
             "-O2", "-g"]

# Spike sees plain memory where the testbench has memory-like devices. The sensor, SLVERR and
# DECERR pages are left unmapped, so that accesses to them fault in Spike as they do on the island.
SPIKE_MEMORY = ("0x80000000:0x10000,0x80010000:0x10000,0x80020000:0x1000,0x40000000:0x1000,"
                "0x50001000:0x2000,0x60000000:0x20000")
# the island implements the cycle, time and instret counters, hence zicntr
SPIKE_FLAGS = ["--isa=rv64imac_zicsr_zifencei_zicntr", "--priv=MU", "--pmpregions=8", "-m" + SPIKE_MEMORY,
               "--pc=0x80000000", "--log-commits", "-l"]

PLUSARGS = {"seed", "lat", "ready", "slow", "irq_ext", "irq_soft", "debug_req", "mtime_step", "mtime_div",
            "inject", "alarm_signal", "expect_alarm", "expect_status", "timeout", "ckpt_interval", "bus_timeout",
            "verbose", "reset_at", "apb", "expect_safe", "safe_at",
            "expect_fault_irq", "apb_strict", "expect_reg", "expect_rollbacks",
            "pulse", "expect_tap_at", "expect_reuse", "expect_invalid_tap",
            "expect_quiet_replay"}

# BUILD register of each build, 0xF with the bit of each omitted option cleared (a build without the
# rollback path leaves out triple-core mode too)
BUILDS = {
    "default": ("rtl/cw_default.f", 0xF, {"split", "rollback", "periodic_selftest", "triple"}),
    "no_split": ("rtl/cw_no_split.f", 0xE, {"rollback", "periodic_selftest", "triple"}),
    "no_rollback": ("rtl/cw_no_rollback.f", 0x5, {"split", "periodic_selftest"}),
    "no_periodic_selftest": ("rtl/cw_no_periodic_selftest.f", 0xB, {"split", "rollback", "triple"}),
    "no_triple": ("rtl/cw_no_triple.f", 0x7, {"split", "rollback", "periodic_selftest"}),
}
FEATURES = {"split": "split mode", "rollback": "the rollback path", "periodic_selftest": "the periodic self-test",
            "triple": "triple-core mode"}

EXCEPTIONS = {
    "trap_instruction_address_misaligned": 0, "trap_instruction_access_fault": 1, "trap_illegal_instruction": 2,
    "trap_breakpoint": 3, "trap_load_address_misaligned": 4, "trap_load_access_fault": 5,
    "trap_store_address_misaligned": 6, "trap_store_access_fault": 7, "trap_user_ecall": 8,
    "trap_supervisor_ecall": 9, "trap_machine_ecall": 11,
}

# options of triple-core mode and of its forward recoveries
PLUSARGS |= {"triple", "expect_forward", "expect_minority", "expect_fallback", "expect_recoveries",
             "status_from_lockstep"}


def processors():
    """Processors this run may use, which taskset and cgroup limits narrow and os.cpu_count() ignores."""
    return len(os.sched_getaffinity(0))


class Slots:
    """Job slots shared with make -j through its jobserver, or a count of their own outside make.

    A runner started by make holds one slot of its own, which the first job takes, and reads one token
    from the jobserver for every further job, so make and its runners together keep to -j."""

    def __init__(self, jobs):
        self.jobs = jobs
        self.limit = threading.Semaphore(jobs)
        self.implicit = threading.Lock()
        self.read_fd = self.write_fd = None
        flags = os.environ.get("MAKEFLAGS", "")
        fifo = re.search(r"--jobserver-auth=fifo:(\S+)", flags)
        pipe = re.search(r"--jobserver-auth=(\d+),(\d+)", flags)
        try:
            if fifo:
                self.read_fd = self.write_fd = os.open(fifo.group(1), os.O_RDWR | os.O_NONBLOCK)
            elif pipe:
                self.read_fd, self.write_fd = int(pipe.group(1)), int(pipe.group(2))
                os.fstat(self.read_fd)
                os.fstat(self.write_fd)
                os.set_blocking(self.read_fd, False)
        except OSError:
            self.read_fd = self.write_fd = None

    def acquire(self):
        self.limit.acquire()
        if self.read_fd is None:
            return None
        while True:
            if self.implicit.acquire(blocking=False):
                return b""
            select.select([self.read_fd], [], [], 1.0)
            try:
                token = os.read(self.read_fd, 1)
            except BlockingIOError:
                continue
            if token:
                return token

    def release(self, token):
        if token == b"":
            self.implicit.release()
        elif token is not None:
            os.write(self.write_fd, token)
        self.limit.release()

    def run(self, function, *arguments, **options):
        token = self.acquire()
        try:
            return function(*arguments, **options)
        finally:
            self.release(token)


def parse_tests(path):
    tests = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        line = line.split("#", 1)[0].strip()
        if not line:
            continue
        fields = line.split()
        if len(fields) < 2:
            raise SystemExit(f"{path}:{number}: expected a test name and a program")
        options = {}
        for field in fields[2:]:
            key, _, value = field.partition("=")
            options[key] = value if value else "1"
        tests.append({"name": fields[0], "program": fields[1], "options": options})
    return tests


def parse_known(path):
    known = {}
    if path.exists():
        for line in path.read_text().splitlines():
            line = line.strip()
            if line and not line.startswith("#"):
                name, _, reason = line.partition(" ")
                known[name] = reason.strip()
    return known


def digest(paths, extra):
    hasher = hashlib.sha256(" ".join(extra).encode())
    for path in sorted(paths):
        hasher.update(str(path).encode())
        hasher.update(path.read_bytes())
    return hasher.hexdigest()


def spike_data():
    # the spike wheel carries libriscv and its headers next to the binary
    for candidate in sorted((ROOT / "build" / "venv" / "lib").glob("python*/site-packages/riscv/data")):
        if (candidate / "lib" / "libriscv.so").exists():
            return candidate
    raise SystemExit("libriscv from the spike package not found under build/venv")


def build_harness(build_dir, filelist, with_sva, coverage, slots):
    obj = build_dir / "tb" / ("obj_" + Path(filelist).stem)
    sources = sorted(TB_DIR.glob("*.cpp"))
    command = ["verilator", "--cc", "--exe", "--build", "--assert", "--x-assign", "unique", "--x-initial", "unique",
               "--vpi", "--public-flat-rw", "-Wno-fatal", "-Wno-lint", "-Wno-style", "-Irtl/include", "--top-module",
               "cw_dcls_top", "-f", str(filelist)]
    if coverage:
        command += ["--coverage-line", "--coverage-user"]
    sva = ROOT / "dv" / "sva" / "cw_sva.f"
    if with_sva and sva.exists():
        command += ["-f", str(sva.relative_to(ROOT))]
    command += [str(source) for source in sources]
    # libriscv in the wheel is built with the old libstdc++ string ABI, so the whole testbench is too
    data = spike_data()
    # the symbol tables that --public-flat-rw generates are large and run once, so they build without optimization
    # the safety and split benches of the default island use the same flags, to share its objects
    command += ["-CFLAGS", f"-std=c++20 -D_GLIBCXX_USE_CXX11_ABI=0 -I{TB_DIR} -I{TB_DIR / 'safety'} "
                           f"-I{ROOT / 'dv' / 'tlm'} -I{data / 'include'}",
                "-LDFLAGS", f"-L{data / 'lib'} -lriscv -Wl,-rpath,{data / 'lib'}",
                "-MAKEFLAGS", "OPT_SLOW=-O0 OPT_FAST=-O1 OPT_GLOBAL=-O1", "--output-split", "20000",
                "--Mdir", str(obj), "-o", "Vcw_dcls_top"]

    inputs = [p for p in (ROOT / "rtl").rglob("*") if p.is_file()]
    inputs += [p for p in (ROOT / "dv" / "sva").rglob("*") if p.is_file()]
    inputs += list(TB_DIR.glob("*.cpp")) + list(TB_DIR.glob("*.h"))
    stamp = obj / "build.stamp"
    key = digest(inputs, command)
    # under make the model's compile joins make's jobserver, otherwise it takes threads of its own
    if slots.read_fd is None:
        command[4:4] = ["-j", str(slots.jobs)]
    binary = obj / "Vcw_dcls_top"
    obj.mkdir(parents=True, exist_ok=True)
    # two runners on one build directory (make -j top top-builds) take turns at a shared harness, and
    # one waits for the other without a job slot
    with open(obj.parent / (obj.name + ".lock"), "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        if binary.exists() and stamp.exists() and stamp.read_text() == key:
            return binary
        log = obj / "build.log"
        with open(log, "w") as out:
            result = slots.run(subprocess.run, command, cwd=ROOT, stdout=out, stderr=subprocess.STDOUT)
        if result.returncode != 0 or not binary.exists():
            errors = [line for line in log.read_text().splitlines() if "%Error" in line or "error:" in line]
            print(f"BUILD {filelist}: failed, see {log}")
            print("\n".join(errors[:10]))
            return None
        stamp.write_text(key)
        return binary


def build_program(build_dir, program, build="default"):
    sources = [CASES / "common" / "crt0.S"]
    # a program named folder/name lives in that folder of the cases, others in cases/top
    folder = CASES if "/" in program else CASES / "top"
    for suffix in (".c", ".S"):
        candidate = folder / (program + suffix)
        if candidate.exists():
            sources.append(candidate)
    if len(sources) != 2:
        return None, f"no source for program {program}"
    elf = program_elf(build_dir, program, build)
    elf.parent.mkdir(parents=True, exist_ok=True)
    command = [GCC] + GCC_FLAGS + ["-I", str(CASES / "common"), "-I", str(ROOT / "include"),
                                   "-T", str(CASES / "common" / "link.ld"), f"-DCW_EXPECT_BUILD={BUILDS[build][1]:#x}"]
    command += [str(source) for source in sources] + ["-o", str(elf)]
    result = subprocess.run(command, capture_output=True, text=True)
    if result.returncode != 0:
        return None, "compile failed: " + (result.stderr.strip().splitlines() or ["?"])[0]
    return elf, None


# programs of another build are compiled apart, because some expect that build's BUILD value
def program_elf(build_dir, program, build):
    folder = build_dir / "tb" / "prog"
    if build != "default":
        folder = folder / build
    return folder / (program.replace("/", "_") + ".elf")


def symbol(elf, name):
    result = subprocess.run(["riscv64-unknown-elf-nm", str(elf)], capture_output=True, text=True)
    for line in result.stdout.splitlines():
        fields = line.split()
        if len(fields) == 3 and fields[2] == name:
            return int(fields[0], 16)
    return None


def spike_trace(spike, elf, out_dir):
    end_pc = symbol(elf, "cw_end_store")
    log = out_dir / "spike.log"
    command = [spike] + SPIKE_FLAGS + [f"--log={log}", str(elf)]
    try:
        result = subprocess.run(command, capture_output=True, text=True, timeout=300)
    except subprocess.TimeoutExpired:
        return None, "spike timed out"
    if result.returncode != 0:
        return None, f"spike exit {result.returncode}: {result.stderr.strip()[:200]}"

    commit = re.compile(r"^core\s+0: (\d) 0x([0-9a-f]+) \(0x([0-9a-f]+)\)(.*)$")
    fetch = re.compile(r"^core\s+0: 0x([0-9a-f]+) \(0x([0-9a-f]+)\)")
    exception = re.compile(r"^core\s+0: exception (\w+), epc 0x([0-9a-f]+)$")
    tval = re.compile(r"^core\s+0:\s+tval 0x([0-9a-f]+)$")
    trace = []
    started = False
    last_insn = {}
    pending = None
    for line in log.read_text(errors="replace").splitlines():
        match = fetch.match(line)
        if match:
            last_insn[int(match.group(1), 16)] = int(match.group(2), 16)
        match = exception.match(line)
        if match and started:
            pc = int(match.group(2), 16)
            cause = EXCEPTIONS.get(match.group(1))
            if cause is None:
                return None, f"unknown spike exception {match.group(1)}"
            pending = [pc, last_insn.get(pc, 0), cause, 0]
            trace.append(pending)
            continue
        match = tval.match(line)
        if match and pending is not None:
            pending[3] = int(match.group(1), 16)
            continue
        match = commit.match(line)
        if not match:
            continue
        pending = None
        pc = int(match.group(2), 16)
        if not started and pc != 0x80000000:
            continue
        started = True
        insn = int(match.group(3), 16)
        rd, value = 0, 0
        tokens = match.group(4).split()
        for index in range(0, len(tokens) - 1):
            if re.fullmatch(r"x\d+", tokens[index]) and tokens[index + 1].startswith("0x"):
                rd, value = int(tokens[index][1:]), int(tokens[index + 1], 16)
                break
        trace.append((pc, insn, rd, value))
        if pc == end_pc:
            break
    lines = []
    for record in trace:
        if isinstance(record, list):
            pc, insn, cause, value = record
            lines.append(f"{pc:016x} exception {cause} {value:016x}")
        elif record[2]:
            lines.append(f"{record[0]:016x} {record[1]:08x} x{record[2]} {record[3]:016x}")
        else:
            lines.append(f"{record[0]:016x} {record[1]:08x}")
    if not trace or trace[-1][0] != end_pc:
        return None, "spike never reached the end store"
    return lines, None


def compare(rtl, spike):
    limit = min(len(rtl), len(spike))
    for index in range(limit):
        if rtl[index] != spike[index]:
            return f"retire {index}: rtl '{rtl[index]}' spike '{spike[index]}'", index
    if len(rtl) != len(spike):
        return f"rtl retired {len(rtl)} events, spike {len(spike)}", limit
    return None, limit


def run_test(test, binaries, build_dir, spike, spike_cache, coverage):
    name, options = test["name"], dict(test["options"])
    out_dir = build_dir / "tb" / "run" / name.replace("@", "_")
    if out_dir.exists():
        shutil.rmtree(out_dir)
    out_dir.mkdir(parents=True)
    elf = program_elf(build_dir, test["program"], test["build"])
    if not elf.exists():
        return name, False, "program did not build"

    binary = binaries[test["filelist"]]
    if binary is None:
        return name, False, f"testbench for {test['filelist']} did not build"
    seed = options.get("seed", "1")
    command = [str(binary), "+verilator+rand+reset+2", f"+verilator+seed+{seed}", f"+elf={elf}", f"+out={out_dir}"]
    coverage_file = coverage / f"top_{name}.dat" if coverage else None
    if coverage_file:
        coverage_file.unlink(missing_ok=True)
        command.append(f"+verilator+coverage+file+{coverage_file}")
    for key, value in options.items():
        if key in PLUSARGS:
            command.append(f"+{key}={value}")
        elif key == "axi":
            # a list named folder/name lives in that folder of the cases, others in cases/top
            command.append(f"+axi_expect={CASES / value if '/' in value else CASES / 'top' / value}")
        elif key == "compare" and value == "cosim":
            command.append("+cosim")
        elif key not in ("compare", "wall", "filelist", "needs", "builds"):
            return name, False, f"unknown test option {key}"
    wall = int(options.get("wall", "600"))
    log = out_dir / "sim.log"
    try:
        with open(log, "w") as out:
            result = subprocess.run(command, stdout=out, stderr=subprocess.STDOUT, timeout=wall)
        code = result.returncode
    except subprocess.TimeoutExpired:
        return name, False, f"simulation exceeded {wall} s"
    text = log.read_text(errors="replace")
    failures = [line for line in text.splitlines() if line.startswith("FAIL")]
    cycles = re.search(r"run: stopped after (\d+) cycles", text)
    detail = f"{cycles.group(1)} cycles" if cycles else "no cycle count"
    if code != 0 or "TEST PASSED" not in text:
        reason = failures[0] if failures else f"simulator exit {code}, see {log}"
        return name, False, reason
    if coverage_file and not coverage_file.exists():
        return name, False, f"no coverage data in {coverage_file}"

    # a program stopped by the safe state has no complete stream to compare
    mode = options.get("compare", "spike")
    if "outcome: safe state" in text:
        detail += ", safe state"
        mode = "none"
    if mode == "spike":
        reference = spike_cache.get(test["program"])
        if reference is None:
            reference, error = spike_trace(spike, elf, out_dir)
            if error:
                return name, False, error
        rtl = (out_dir / "rtl_trace.txt").read_text().splitlines()
        (out_dir / "spike_trace.txt").write_text("\n".join(reference) + "\n")
        difference, count = compare(rtl, reference)
        if difference:
            return name, False, difference
        detail += f", {count} retirements equal to spike"
    elif mode == "cosim":
        match = re.search(r"cosim: (\d+) retire events", text)
        if not match:
            return name, False, "co-simulation did not report"
        detail += f", {match.group(1)} retirements equal to spike in co-simulation"
    elif mode != "none":
        return name, False, f"unknown compare mode {mode}"
    overhead = re.search(r"overhead: (.*)", text)
    if overhead:
        detail += ", " + overhead.group(1)
    latency = re.search(r"latency: (.*)", text)
    if latency:
        detail += ", " + latency.group(1)
    return name, True, detail


def plan_builds(tests, names):
    # tests of each named build, and every test left out with its reason
    planned, skipped = [], []
    for test in tests:
        needs = set(filter(None, test["options"].get("needs", "").split(",")))
        wanted = set(filter(None, test["options"].get("builds", "default").split(",")))
        if wanted == {"all"}:
            wanted = {name for name, build in BUILDS.items() if needs <= build[2]}
        for need in needs:
            if need not in FEATURES:
                raise SystemExit(f"{test['name']}: unknown need {need}")
        for build in wanted:
            if build not in BUILDS:
                raise SystemExit(f"{test['name']}: unknown build {build}")
            if needs - BUILDS[build][2]:
                raise SystemExit(f"{test['name']}: listed for {build}, which leaves out what it needs")
        for build in names:
            missing = sorted(needs - BUILDS[build][2])
            if "filelist" in test["options"]:
                skipped.append((build, test["name"], "names its own build"))
            elif missing:
                skipped.append((build, test["name"], "needs " + " and ".join(FEATURES[m] for m in missing) +
                                ", which this build leaves out"))
            elif build not in wanted and wanted != {"default"}:
                skipped.append((build, test["name"], "listed for other builds only"))
            elif build not in wanted:
                skipped.append((build, test["name"], "outside the subset run on the other builds"))
            else:
                planned.append(dict(test, name=f"{test['name']}@{build}", build=build, filelist=BUILDS[build][0]))
    return planned, skipped


def triple_mode(tests):
    """The test list run again with MODE.TRIPLE set. A test written for lockstep mode keeps its checks, and
    its count of rollbacks becomes a count of recoveries of either kind."""
    planned, skipped = [], []
    for test in tests:
        options = dict(test["options"])
        needs = set(filter(None, options.get("needs", "").split(",")))
        if "filelist" in options:
            skipped.append(("triple", test["name"], "names its own build"))
            continue
        if "split" in needs or "builds" in options and "default" not in options["builds"].split(",") and \
                options["builds"] != "all":
            skipped.append(("triple", test["name"], "runs on a build or mode without triple-core mode"))
            continue
        if "triple" in options:
            skipped.append(("triple", test["name"], "written for triple-core mode, runs in the plain list"))
            continue
        options["triple"] = "1"
        options["status_from_lockstep"] = "1"
        if "expect_rollbacks" in options:
            options["expect_recoveries"] = options.pop("expect_rollbacks")
        options["needs"] = ",".join(sorted(needs | {"triple"}))
        planned.append(dict(test, name=test["name"] + "@triple", options=options))
    return planned, skipped


def main():
    parser = argparse.ArgumentParser(description="Run the top-level tests of the island.")
    parser.add_argument("--build-dir", default="build/sim")
    parser.add_argument("--filelist", default="rtl/cw_default.f")
    parser.add_argument("--tests", default="dv/tests/tests.txt")
    parser.add_argument("--known", default="dv/tests/known_issues.txt")
    parser.add_argument("--builds", default=None,
                        help="comma list of builds other than the default, each running the tests listed for it")
    parser.add_argument("--jobs", type=int, default=processors(),
                        help="tests side by side; under make -j the jobserver limits them further")
    parser.add_argument("--spike", default=None)
    parser.add_argument("--no-sva", action="store_true", help="leave out the bound checkers")
    parser.add_argument("--coverage", default=None, help="build with line and cover-point coverage, data to this folder")
    parser.add_argument("--build-only", action="store_true", help="build the testbenches of the selected tests and stop")
    parser.add_argument("--mode", choices=("lockstep", "triple"), default="lockstep",
                        help="triple runs every test of the list in triple-core mode, named test@triple")
    parser.add_argument("only", nargs="*", help="run only these tests")
    args = parser.parse_args()
    if args.mode == "triple" and args.known == parser.get_default("known"):
        args.known = "dv/tests/triple_known_issues.txt"

    build_dir = (ROOT / args.build_dir).resolve()
    tests = parse_tests(ROOT / args.tests)
    if args.mode == "triple":
        tests, skipped_triple = triple_mode(tests)
    skipped = []
    if args.builds:
        names = args.builds.split(",")
        for build in names:
            if build not in BUILDS or build == "default":
                raise SystemExit(f"unknown build {build}")
        tests, skipped = plan_builds(tests, names)
    else:
        # a test with a list of builds runs on the selected one only if it is listed
        selected = next((name for name, build in BUILDS.items() if build[0] == args.filelist), None)
        features = BUILDS[selected][2] if selected else set(FEATURES)
        for test in tests:
            wanted = test["options"].get("builds", "all")
            needs = set(filter(None, test["options"].get("needs", "").split(",")))
            if wanted != "all" and selected not in wanted.split(","):
                skipped.append((selected or args.filelist, test["name"], "listed for other builds only"))
            elif needs - features and "filelist" not in test["options"]:
                skipped.append((selected, test["name"], "needs an option this build leaves out"))
        left_out = {entry[1] for entry in skipped}
        tests = [test for test in tests if test["name"] not in left_out]
    if args.mode == "triple":
        skipped += skipped_triple
    if args.only:
        tests = [test for test in tests if test["name"] in args.only or test["name"].split("@")[0] in args.only]
        skipped = [entry for entry in skipped if entry[1] in args.only]
        if not tests:
            raise SystemExit("no test matches")
    known = parse_known(ROOT / args.known)
    coverage = (ROOT / args.coverage).resolve() if args.coverage else None
    if coverage:
        coverage.mkdir(parents=True, exist_ok=True)

    spike = args.spike or str(ROOT / "build" / "venv" / "bin" / "spike")
    if not Path(spike).exists():
        spike = shutil.which("spike") or spike

    # a test that names its own build keeps it, every other test runs on the selected file list
    for test in tests:
        test.setdefault("filelist", test["options"].get("filelist", args.filelist))
        test.setdefault("build", next((name for name, build in BUILDS.items() if build[0] == test["filelist"]),
                                      "default"))
    filelists = sorted({test["filelist"] for test in tests})
    for filelist in filelists:
        if not (ROOT / filelist).exists():
            raise SystemExit(f"file list {filelist} not found")
    slots = Slots(args.jobs)
    with concurrent.futures.ThreadPoolExecutor(max_workers=len(filelists)) as pool:
        builds = {filelist: pool.submit(build_harness, build_dir, Path(filelist), not args.no_sva,
                                        coverage is not None, slots)
                  for filelist in filelists}
        binaries = {filelist: build.result() for filelist, build in builds.items()}
    if args.build_only:
        return 0 if all(binaries.values()) else 1

    failed_builds = {}
    for program, build in sorted({(test["program"], test["build"]) for test in tests}):
        elf, error = build_program(build_dir, program, build)
        if error:
            failed_builds[(program, build)] = error

    results = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = []
        for test in tests:
            if (test["program"], test["build"]) in failed_builds:
                results.append((test["name"], False, failed_builds[(test["program"], test["build"])]))
                continue
            futures.append(pool.submit(slots.run, run_test, test, binaries, build_dir, spike, {}, coverage))
        for future in futures:
            results.append(future.result())

    order = {test["name"]: index for index, test in enumerate(tests)}
    results.sort(key=lambda result: order[result[0]])
    passed = failed = unexpected = 0
    reasons = {}
    for build, name, reason in skipped:
        reasons.setdefault((build, reason), []).append(name)
    for (build, reason), names in reasons.items():
        print(f"SKIP  {build}, {reason}: {' '.join(names)}")
    for name, ok, detail in results:
        if ok and name in known:
            print(f"FIXED {name}: passes but is listed as a known issue ({detail})")
            passed += 1
        elif ok:
            print(f"PASS  {name}: {detail}")
            passed += 1
        elif name in known:
            print(f"KNOWN {name}: {detail}")
            failed += 1
        else:
            print(f"FAIL  {name}: {detail}")
            failed += 1
            unexpected += 1
    print(f"{passed} passed, {failed} failed" + (f", {len(skipped)} left out" if skipped else ""))
    return 1 if unexpected else 0


if __name__ == "__main__":
    sys.exit(main())
