#!/usr/bin/env python3
# ============================================================================
# run_tests.py  Build and run the self-checking tests
# ============================================================================
"""Runs the tests of dv/tests.list and prints a summary.

With --sim listed (make test) each test runs once, in the simulator that its
row names. With --sim team or --sim verilator every test runs in that
simulator. Rows marked full run only with --full (make test-full). Builds and
runs of both simulators share one pool of cores, and the longest chains of
work start first, by the processor time that each row gives.

The build folder is build/sim, or HW_SIM_BUILD when set. With --coverage the
Verilator builds carry line, branch and user coverage and each Verilator run
writes its data under the build folder's coverage/, which scripts/coverage.py
merges. A test passes when the simulator exits 0, prints a line
"PASS <test>" and no line "FAIL <test>". Tests named in doc/known_issues.rst
are run and reported, but do not fail the run.
"""

import argparse
import hashlib
import os
import re
import shlex
import shutil
import signal
import subprocess
import sys
import threading
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
BUILD = os.environ.get("HW_SIM_BUILD", os.path.join(ROOT, "build", "sim"))

# File lists name their files from the tree that holds this script
os.environ["HW_ROOT"] = ROOT
os.environ.setdefault("CCACHE_DIR", os.path.join(BUILD, "ccache"))


SIMULATORS = ("team", "verilator")
# The simulator column: the simulator that runs the test in make test, or
# "full" for a row that only make test-full runs
SIM_COLUMN = SIMULATORS + ("full",)


def read_list(path):
    tests = []
    with open(path) as handle:
        for line in handle:
            line = line.split("#", 1)[0].strip()
            if not line:
                continue
            fields = line.split()
            if len(fields) < 8 or fields[1] not in SIM_COLUMN or not fields[2].isdigit():
                sys.exit(f"run_tests: bad line in {path}: {line}")
            name, sim, cost, top, dut, files, params, seed = fields[:8]
            plusargs = fields[8:]
            tests.append({
                "name": name,
                "sim": sim,
                "cost": int(cost),
                "top": top,
                "dut": dut,
                "files": files.split(","),
                "params": [] if params == "-" else params.split(","),
                "seed": int(seed),
                "plusargs": plusargs,
            })
    return tests


def known_issues():
    path = os.path.join(ROOT, "doc", "known_issues.rst")
    if not os.path.exists(path):
        return set()
    with open(path) as handle:
        return set(re.findall(r"test ``([A-Za-z0-9_]+)``", handle.read()))


def file_args(files):
    args = []
    for name in files:
        args += ["-f", os.path.join(ROOT, name)]
    return args


BUILD_CORES = 4


def build_cost(test):
    """Processor seconds of a Verilator build with coverage, verilation and
    compile, rounded from the builds of a CI run on 8 cores. Only the order
    of the work depends on it."""
    large = "MeshX=4" in test["params"]
    if test["top"] == "tb_top":
        return 1300 if large else 760
    if "rtl/hw_top.f" in test["files"]:
        return 200
    if test["top"] == "tb_mesh" and large:
        return 500
    return 130


def build_memory(test):
    """Memory in GB that a Verilator build of the test may take at its peak.
    The large and small tb_top builds verilate in about 9.3 GB and 5.7 GB."""
    if "rtl/hw_top.f" not in test["files"]:
        return 1.5
    return 10.0 if "MeshX=4" in test["params"] else 6.0


def available_memory():
    """MemAvailable of /proc/meminfo in GB, or None where it cannot be read."""
    try:
        with open("/proc/meminfo") as meminfo:
            for line in meminfo:
                if line.startswith("MemAvailable:"):
                    return int(line.split()[1]) / (1024 * 1024)
    except OSError:
        pass
    return None


class Pool:
    """Processor cores shared by every build and run of a pass. Among the
    waiting steps that fit, the one of highest rank starts first. A step's
    rank is the processor time of the longest chain that it starts: a
    build's rank holds the build and its longest run. A compile takes up to
    its share of the free cores, at least one. A Verilator build also holds
    an estimate of its peak memory from its verilation to the end of its
    compile, and one that would pass the budget waits unless no build holds
    memory."""

    def __init__(self, count, memory=None):
        self.count = count
        self.free = count
        self.memory = memory
        self.memory_held = 0.0
        self.build_share = max(1, min(BUILD_CORES, count // 4))
        self.waiting = []
        self.order = 0
        self.cond = threading.Condition()

    def fits(self, entry):
        need = entry[2]
        if not need or self.memory is None or self.memory_held == 0.0:
            return True
        return self.memory_held + need <= self.memory

    def take(self, rank, want=1, memory=0.0):
        with self.cond:
            entry = (rank, self.order, memory)
            self.order += 1
            self.waiting.append(entry)
            while True:
                if self.free >= 1 and self.fits(entry):
                    ready = [e for e in self.waiting if self.fits(e)]
                    if max(ready, key=lambda e: (e[0], -e[1])) is entry:
                        break
                self.cond.wait()
            self.waiting.remove(entry)
            taken = min(want, self.free)
            self.free -= taken
            self.memory_held += memory
            self.cond.notify_all()
        return taken

    def give(self, cores, memory=0.0):
        with self.cond:
            self.free += cores
            self.memory_held -= memory
            self.cond.notify_all()


def verilator_build(test, coverage, cores):
    """Folder, binary, and the commands that verilate and compile."""
    key = "|".join([test["top"]] + test["files"] + test["params"] + [str(coverage)])
    digest = hashlib.sha1(key.encode()).hexdigest()[:10]
    obj = os.path.join(BUILD, "verilator", f"{test['top']}_{digest}")
    binary = os.path.join(obj, "V" + test["top"])
    # Loops of more than 8 passes stay loops and the data-flow optimizer is
    # off. Together they cut the code of the large top-level builds (tiles
    # and SRAM models) to less than half and their builds to about 2 minutes,
    # with unchanged run times. The code is split and compiled lightly,
    # because the build, not the run, dominates the time of these tests.
    # Verilation runs on the one core that the runner gives it, and the
    # compile on the cores of its share.
    verilate = ["verilator", "--cc", "--exe", "--main", "--timing", "--assert", "-Wno-fatal",
                "-Wno-lint", "-Wno-style", "--x-assign", "unique", "--x-initial", "unique",
                "--unroll-count", "8", "-fno-dfg", "--output-split", "3000",
                "--output-split-cfuncs", "300", "-j", "1", "--top-module", test["top"],
                "-Mdir", obj]
    verilate += ["-G" + p for p in test["params"]]
    if coverage:
        verilate += ["--coverage-line", "--coverage-user", COVER_CONFIG]
    verilate += file_args(test["files"])
    if coverage:
        verilate += file_args([COVER_LIST])
    compile_cmd = ["make", "-C", obj, "-f", f"V{test['top']}.mk", "-j", str(cores),
                   "OPT_FAST=-O1", "OPT_SLOW=-O0"]
    # Every build compiles the same Verilator runtime, about 20 s of processor
    # time: ccache, where installed, compiles it once for all of them
    if shutil.which("ccache"):
        compile_cmd.append("OBJCACHE=ccache")
    return obj, binary, (verilate, compile_cmd)


# Coverage builds: testbench and models are not counted, and the cover
# modules of dv/cover are bound into every build. A bind whose target
# module is absent from a build is ignored.
COVER_CONFIG = os.path.join(ROOT, "dv", "cover", "cover.vlt")
COVER_LIST = "dv/cover/cover.f"
COVER_DATA = os.path.join(BUILD, "coverage")


def source_digest():
    """Digest of every file under rtl/ and dv/ but the lists and tables that
    no build reads, so that coverage data from an older tree is recognised
    as stale."""
    digest = hashlib.sha1()
    for top in ("rtl", "dv"):
        for folder, dirs, files in sorted(os.walk(os.path.join(ROOT, top))):
            dirs.sort()
            for name in sorted(files):
                if name.endswith(".tsv") or name == "tests.list":
                    continue
                path = os.path.join(folder, name)
                digest.update(os.path.relpath(path, ROOT).encode())
                with open(path, "rb") as handle:
                    digest.update(handle.read())
    return digest.hexdigest()[:16]


def record_coverage(results, digest):
    """Adds this run's tests to the coverage manifest, one line a test:
    name, verdict, source digest and data file."""
    path = os.path.join(COVER_DATA, "manifest.tsv")
    entries = {}
    if os.path.exists(path):
        with open(path) as handle:
            for line in handle:
                fields = line.rstrip("\n").split("\t")
                if len(fields) == 4:
                    entries[fields[0]] = fields
    for test, verdict in results:
        data = os.path.join(COVER_DATA, test["name"] + ".dat")
        entries[test["name"]] = [test["name"], verdict, digest,
                                 data if os.path.exists(data) else "-"]
    with open(path + ".tmp", "w") as handle:
        for name in sorted(entries):
            handle.write("\t".join(entries[name]) + "\n")
    os.replace(path + ".tmp", path)


LOG_LIMIT = 20 * 1024 * 1024


def run(cmd, log, timeout, mode="wb"):
    """Runs one command into a log, ending it at the time-out or when the log
    passes LOG_LIMIT bytes, so a run that floods its log cannot fill the disk.
    Returns the exit code, the wall time and the processor time (user and
    system) in seconds."""
    start = time.time()
    with open(log, mode) as out:
        out.write((" ".join(shlex.quote(c) for c in cmd) + "\n").encode())
        out.flush()
        # A group of its own, so that a time-out also ends the compilers and
        # threads that the command started
        proc = subprocess.Popen(cmd, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, cwd=ROOT,
                                start_new_session=True)
        written = 0
        note = ""
        os.set_blocking(proc.stdout.fileno(), False)
        while True:
            chunk = proc.stdout.read(65536)
            if chunk:
                if written < LOG_LIMIT:
                    out.write(chunk[:LOG_LIMIT - written])
                written += len(chunk)
                if written >= LOG_LIMIT and not note:
                    note = f"run_tests: log limit of {LOG_LIMIT} bytes reached"
                    stop(proc)
            elif chunk == b"":
                break
            else:
                time.sleep(0.05)
            if time.time() - start > timeout and not note:
                note = f"run_tests: time-out after {timeout} s"
                stop(proc)
        proc.stdout.close()
        # wait4 gives the processor time of the command and of all it waited for
        _, status, usage = os.wait4(proc.pid, 0)
        proc.returncode = os.waitstatus_to_exitcode(status)
        code = -1 if note else proc.returncode
        if note:
            out.write(f"\n{note}\n".encode())
    return code, time.time() - start, usage.ru_utime + usage.ru_stime


def stop(proc):
    try:
        os.killpg(proc.pid, signal.SIGKILL)
    except ProcessLookupError:
        pass


def judge(test, code, log):
    with open(log, errors="replace") as handle:
        text = handle.read()
    passed = re.search(r"^PASS \S+", text, re.M) is not None
    failed = re.search(r"^FAIL \S+", text, re.M) is not None
    # Verilator runs on past an $error or a failed assertion, so that the test
    # still prints its verdict, and then exits 0: its message fails the test
    errors = re.search(r"%Error|Assertion failed", text) is not None
    if code == 0 and passed and not failed and not errors:
        return "PASS"
    return "FAIL"


def processors():
    """Cores that this process may use, so that taskset is honoured."""
    try:
        return len(os.sched_getaffinity(0))
    except AttributeError:
        return os.cpu_count() or 2


def team_build(test, cache_root):
    """Cache folder of a build of the team's simulator: one a testbench,
    parameter set and start state."""
    init = "+RANDOM_INIT" in test["plusargs"]
    key = "|".join([test["top"]] + test["files"] + test["params"] + [str(init)])
    digest = hashlib.sha1(key.encode()).hexdigest()[:10]
    return os.path.join(cache_root, f"{test['top']}_{digest}")


def select(tests, sim, full):
    """The runs of a pass as (test, simulator) pairs, and the tests held
    back. make test runs each test once, in the simulator of its row. A pass
    of one simulator runs every test in it. Rows marked full run only with
    --full."""
    runs, held = [], []
    for test in tests:
        if test["sim"] == "full" and not full:
            held.append(test)
        elif sim == "listed":
            runs.append((test, test["sim"] if test["sim"] != "full" else "team"))
        else:
            runs.append((test, sim))
    return runs, held


def report(results, builds, wall):
    """Ten slowest runs and builds, and the processor time of each simulator."""
    print("slowest tests (simulator, wall, processor time):")
    for test, sim, verdict, seconds, cpu in sorted(results, key=lambda r: -r[4])[:10]:
        print(f"  {test['name']:40s} {sim:9s} {seconds:7.1f} s {cpu:8.1f} s")
    if builds:
        print("slowest Verilator builds (verilation, compile, processor time):")
        for name, verilate_s, compile_s, cpu in sorted(builds, key=lambda b: -b[3])[:10]:
            print(f"  {name:40s} {verilate_s:7.1f} s {compile_s:7.1f} s {cpu:8.1f} s")
    for sim in SIMULATORS:
        runs = [r for r in results if r[1] == sim]
        if not runs:
            continue
        run_cpu = sum(r[4] for r in runs)
        if sim == "verilator":
            build_cpu = sum(b[3] for b in builds)
            print(f"time, Verilator: {len(builds)} builds {build_cpu:.0f} s, {len(runs)} runs "
                  f"{run_cpu:.0f} s of processor time")
        else:
            print(f"time, team's simulator: {len(runs)} runs {run_cpu:.0f} s of processor time, "
                  f"compiles included")
    print(f"time: {wall:.0f} s wall")


def table(tests):
    """The simulator of every row in make test, as a reStructuredText table."""
    names = {"team": "team's simulator", "verilator": "Verilator", "full": "make test-full only"}
    width = max(len(t["name"]) for t in tests) + 4
    rule = "=" * width + "  " + "=" * 20 + "  " + "=" * 10
    print(rule)
    print(f"{'Test':{width}s}  {'make test':20s}  Time (s)")
    print(rule)
    for test in tests:
        print(f"{'``' + test['name'] + '``':{width}s}  {names[test['sim']]:20s}  {test['cost']}")
    print(rule)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--sim", choices=["listed", "team", "verilator"], default="listed",
                        help="listed: each test in the simulator of its row (make test)")
    parser.add_argument("--list", default=os.path.join(ROOT, "dv", "tests.list"))
    parser.add_argument("--only", default="", help="regular expression of test names")
    parser.add_argument("--jobs", type=int, default=processors())
    parser.add_argument("--threads", type=int, default=0,
                        help="threads of each run of the team's simulator (cores / jobs)")
    parser.add_argument("--full", action="store_true", help="also the rows marked full")
    parser.add_argument("--coverage", action="store_true")
    parser.add_argument("--table", action="store_true",
                        help="print the simulator and time of every row as a table and stop")
    # Every test has a cycle watchdog of its own. The wall-clock limit only
    # stops a simulator that no longer advances, and the 400,000-cycle share
    # runs in Verilator reach 900 s on a loaded machine
    parser.add_argument("--timeout", type=int, default=1800)
    # Builds of the top-level testbenches with coverage took over 900 s on a
    # loaded machine, so a build has a time-out of its own
    parser.add_argument("--build-timeout", type=int, default=3600)
    args = parser.parse_args()
    started = time.time()

    tests = [t for t in read_list(args.list) if re.search(args.only, t["name"])]
    if args.table:
        table(tests)
        return 0
    runs, held = select(tests, args.sim, args.full)
    for test in held:
        print(f"{'FULL-ONLY':12s} {test['name']:40s} run by make test-full", flush=True)
    if not runs:
        sys.exit("run_tests: no test selected" + (" (see make test-full)" if held else ""))
    known = known_issues()
    jobs = max(1, args.jobs)
    threads = args.threads or max(1, processors() // jobs)
    memory = available_memory()
    pool = Pool(jobs, None if memory is None else 0.9 * memory)
    coverage = args.coverage
    digest = None
    if coverage and any(sim == "verilator" for _, sim in runs):
        os.makedirs(COVER_DATA, exist_ok=True)
        digest = source_digest()

    # Verilator builds once per testbench and parameter set. A build's rank
    # is its own cost and its longest run.
    verilator_runs = [test for test, sim in runs if sim == "verilator"]
    commands, ranks, needs, built, broken, builds = {}, {}, {}, {}, set(), []
    for test in verilator_runs:
        obj, binary, cmd = verilator_build(test, coverage, pool.build_share)
        test["binary"] = binary
        test["obj"] = obj
        commands[obj] = cmd
        ranks[obj] = max(ranks.get(obj, 0), build_cost(test) + test["cost"])
        needs[obj] = max(needs.get(obj, 0.0), build_memory(test))
        built[obj] = threading.Event()

    def build(obj):
        os.makedirs(obj, exist_ok=True)
        log = os.path.join(obj, "build.log")
        verilate, compile_cmd = commands[obj]
        code = -1
        held_memory = 0.0
        try:
            pool.take(ranks[obj], 1, needs[obj])
            held_memory = needs[obj]
            try:
                code, verilate_seconds, verilate_cpu = run(verilate, log, args.build_timeout)
            finally:
                pool.give(1)
            if code == 0:
                taken = pool.take(ranks[obj], pool.build_share)
                jobs_at = compile_cmd.index("-j") + 1
                compile_now = compile_cmd[:jobs_at] + [str(taken)] + compile_cmd[jobs_at + 1:]
                try:
                    code, compile_seconds, compile_cpu = run(compile_now, log, args.build_timeout,
                                                             "ab")
                finally:
                    pool.give(taken)
            if code == 0:
                cpu = verilate_cpu + compile_cpu
                builds.append((os.path.basename(obj), verilate_seconds, compile_seconds, cpu))
                print(f"BUILT        {os.path.basename(obj):40s} {verilate_seconds:7.1f} s "
                      f"verilation, {compile_seconds:.1f} s compile, {cpu:.1f} s processor",
                      flush=True)
        finally:
            pool.give(0, held_memory)
            if code != 0:
                broken.add(obj)
                print(f"BUILD FAILED {obj} (see {log})", flush=True)
            built[obj].set()

    # The team's simulator compiles a build into its cache in the first run
    # of the build, the shortest of its tests, and the build's other runs
    # wait for it. The first run's rank holds its build's longest run.
    template = os.environ.get("SIM_TEAM_CMD")
    init_template = os.environ.get("SIM_TEAM_INIT", "")
    team_runs = [test for test, sim in runs if sim == "team"]
    if team_runs and not template:
        sys.exit("run_tests: SIM_TEAM_CMD is not set (run through make)")
    cache_root = os.path.join(BUILD, "team", "cache")
    firsts, cached = {}, {}
    for test in sorted(team_runs, key=lambda t: t["cost"]):
        test["cache"] = team_build(test, cache_root)
        if test["cache"] not in firsts:
            firsts[test["cache"]] = test
            cached[test["cache"]] = threading.Event()
    longest = {}
    for test in team_runs:
        longest[test["cache"]] = max(longest.get(test["cache"], 0), test["cost"])

    def command(test, sim):
        plusargs = list(test["plusargs"])
        if sim == "verilator":
            if coverage:
                data = os.path.join(COVER_DATA, test["name"] + ".dat")
                if os.path.exists(data):
                    os.remove(data)
                plusargs.append(f"+verilator+coverage+file+{data}")
            init = ["+verilator+rand+reset+2"] if "+RANDOM_INIT" in plusargs else []
            # Keep running past the first $error, so the test prints its verdict
            return [test["binary"], f"+verilator+seed+{test['seed']}",
                    "+verilator+error+limit+1000"] + init + plusargs
        init = ""
        if "+RANDOM_INIT" in plusargs:
            init = init_template.format(seed=test["seed"], dut=test["dut"])
        os.makedirs(test["cache"], exist_ok=True)
        fields = {
            "files": " ".join(shlex.quote(a) for a in file_args(test["files"])),
            "top": test["top"],
            "seed": test["seed"],
            "params": " ".join("-G" + p for p in test["params"]),
            "init": init,
            "plusargs": " ".join(plusargs),
            "threads": threads,
            "cache": shlex.quote(test["cache"]),
        }
        return shlex.split(template.format(**fields))

    results = []
    lock = threading.Lock()

    def finish(test, sim, verdict, seconds, cpu):
        label = ("KNOWN-" if test["name"] in known else "") + verdict
        with lock:
            print(f"{label:12s} {test['name']:40s} {sim:9s} {seconds:7.1f} s {cpu:8.1f} s cpu",
                  flush=True)
            results.append((test, sim, verdict, seconds, cpu))
            if coverage and sim == "verilator":
                record_coverage([(test, verdict)], digest)

    def one(test, sim):
        log_dir = os.path.join(BUILD, sim, "logs")
        log = os.path.join(log_dir, test["name"] + ".log")
        outcome = (test, sim, "FAIL", 0.0, 0.0)
        rank = test["cost"]
        if sim == "verilator":
            built[test["obj"]].wait()
            if test["obj"] in broken:
                with open(log, "w") as out:
                    out.write("build failed\n")
                finish(*outcome)
                return
        elif firsts[test["cache"]] is test:
            rank = test["cost"] + longest[test["cache"]]
        else:
            cached[test["cache"]].wait()
        taken = pool.take(rank)
        try:
            code, seconds, cpu = run(command(test, sim), log, args.timeout)
            outcome = (test, sim, judge(test, code, log), seconds, cpu)
        except Exception as error:
            # A runner error fails the test rather than dropping it from the count
            print(f"run_tests: {test['name']}: {error}", flush=True)
        finally:
            pool.give(taken)
            if sim == "team" and firsts[test["cache"]] is test:
                cached[test["cache"]].set()
        finish(*outcome)

    for sim in SIMULATORS:
        os.makedirs(os.path.join(BUILD, sim, "logs"), exist_ok=True)
    threads_all = [threading.Thread(target=build, args=(obj,), daemon=True) for obj in commands]
    threads_all += [threading.Thread(target=one, args=run_pair, daemon=True) for run_pair in runs]
    for thread in threads_all:
        thread.start()
    for thread in threads_all:
        thread.join()

    report(results, builds, time.time() - started)
    gating = [r for r in results if r[0]["name"] not in known]
    listed = [r for r in results if r[0]["name"] in known]
    passed = sum(1 for r in gating if r[2] == "PASS")
    failed = sum(1 for r in gating if r[2] != "PASS")
    if listed:
        listed_failed = sum(1 for r in listed if r[2] != "PASS")
        print(f"known issues: {len(listed)} listed tests run, {listed_failed} of them failed")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
