#!/usr/bin/env python3
# ============================================================================
# run_tests.py  Build and run the self-checking tests
# ============================================================================
"""Runs the tests of dv/tests.list in one simulator and prints a summary.

The build folder is build/sim, or HW_SIM_BUILD when set. With --coverage the
Verilator builds carry line, branch and user coverage and each test writes its
data under the build folder's coverage/, which scripts/coverage.py merges.
Tests of FULL_ONLY run in their simulator only with --full (make test-full).
A test passes when the simulator exits 0, prints a line "PASS <test>" and no
line "FAIL <test>". Tests named
in doc/known_issues.rst are run and reported, but do not fail the run.
"""

import argparse
import concurrent.futures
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


def read_list(path):
    tests = []
    with open(path) as handle:
        for line in handle:
            line = line.split("#", 1)[0].strip()
            if not line:
                continue
            fields = line.split()
            if len(fields) < 6:
                sys.exit(f"run_tests: bad line in {path}: {line}")
            name, top, dut, files, params, seed = fields[:6]
            plusargs = fields[6:]
            tests.append({
                "name": name,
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


def build_weight(test):
    """Rough cost of a build, so that the largest start first."""
    weight = 16 if "MeshX=4" in test["params"] else 4
    if "rtl/hw_top.f" in test["files"]:
        weight *= 4
    return weight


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


class Cores:
    """Processor cores shared by builds and runs. Verilation takes one core,
    in the order of the builds' numbers (the heaviest first), and compiling
    takes a quarter of the cores. A waiting compile goes ahead of runs, and
    runs fill the cores that builds leave idle."""

    def __init__(self, count, memory=None):
        self.count = count
        self.free = count
        # Builds hold their memory from verilation to the compile's end, and
        # a build that would pass the budget waits unless no other is held
        self.memory = memory
        self.memory_held = 0.0
        # A compile's last large file leaves its other jobs idle, so each
        # compile takes a quarter of the cores and several compile at once
        self.build_share = max(1, min(BUILD_CORES, count // 4))
        self.next_build = 0
        self.compiling = 0
        self.cond = threading.Condition()

    def memory_short(self, need):
        if self.memory is None or self.memory_held == 0.0:
            return False
        return self.memory_held + need > self.memory

    def take_verilation(self, number, need=0.0):
        with self.cond:
            while self.free < 1 or number != self.next_build or self.memory_short(need):
                self.cond.wait()
            self.next_build += 1
            self.free -= 1
            self.memory_held += need
            self.cond.notify_all()
        return 1

    def give_memory(self, need):
        with self.cond:
            self.memory_held -= need
            self.cond.notify_all()

    def take_compile(self):
        with self.cond:
            self.compiling += 1
            while self.free < self.build_share:
                self.cond.wait()
            self.compiling -= 1
            self.free -= self.build_share
            self.cond.notify_all()
        return self.build_share

    def take_run(self):
        with self.cond:
            while self.free < 1 or self.compiling:
                self.cond.wait()
            self.free -= 1
        return 1

    def give(self, count):
        with self.cond:
            self.free += count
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


# Target measurements whose length the team's simulator cannot afford in
# make test, and the large build's twins of small-build tests, which keep
# CI within its time on 2 cores. Verilator runs them there, with coverage,
# and make test-full runs them in both simulators. path_scan_jtag, over
# 600,000 cycles of JTAG accesses, runs in make test in the team's
# simulator alone. The slot length sweep (names ending in _sN) only chose the
# reset slot length and runs in make test-full alone.
SWEEP = re.compile(r"^share_\w+_s\d+$")
FULL_ONLY = {
    "team": {"share_fair", "share_isolation", "share_weights", "share_polled",
             "share_isolation_mid_turn",
             "repair_latency_large", "repair_answer_burst_large",
             "top_random_large", "top_random_init_large",
             "repair_soft_rerun_large", "repair_soft_refuse_large",
             "repair_soft_full_large", "repair_boot_mbist_large",
             "repair_service_large", "repair_fuse_regs_large",
             "repair_report_burst_large", "job_reg_table_large",
             "job_irq_alloc_large"},
    "verilator": {"path_scan_jtag"},
}


def full_only(name, sim):
    return name in FULL_ONLY[sim] or SWEEP.match(name) is not None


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


class Queue:
    """Runs of the team's simulator, JOBS at a time. The first test of each
    build compiles it into the build's cache, and the build's other tests
    wait for it, so each build is compiled once."""

    def __init__(self, tests):
        self.pending = list(tests)
        self.built = set()
        self.cond = threading.Condition()

    def take(self):
        with self.cond:
            while True:
                if not self.pending:
                    return None
                for test in self.pending:
                    if test["first"] or test["cache"] in self.built:
                        self.pending.remove(test)
                        return test
                self.cond.wait()

    def done(self, test):
        with self.cond:
            self.built.add(test["cache"])
            self.cond.notify_all()


def report(results, builds, wall, sim):
    """Ten slowest tests and builds, and the processor time of the pass."""
    print("slowest tests (wall, processor time):")
    for test, verdict, seconds, cpu in sorted(results, key=lambda r: -r[3])[:10]:
        print(f"  {test['name']:40s} {seconds:7.1f} s {cpu:8.1f} s")
    if sim == "verilator":
        print("slowest builds (verilation, compile, processor time):")
        for name, verilate_s, compile_s, cpu in sorted(builds, key=lambda b: -b[3])[:10]:
            print(f"  {name:40s} {verilate_s:7.1f} s {compile_s:7.1f} s {cpu:8.1f} s")
    else:
        print("slowest builds (first run of each build, with its compile: wall, processor time):")
        for name, seconds, _, cpu in sorted(builds, key=lambda b: -b[3])[:10]:
            print(f"  {name:40s} {seconds:7.1f} s {cpu:8.1f} s")
    build_cpu = sum(b[3] for b in builds)
    run_cpu = sum(r[3] for r in results)
    if sim == "verilator":
        print(f"time: {len(builds)} builds {build_cpu:.0f} s, {len(results)} runs {run_cpu:.0f} s "
              f"of processor time, {wall:.0f} s wall")
    else:
        print(f"time: {len(results)} runs of {len(builds)} builds {run_cpu:.0f} s "
              f"of processor time, {wall:.0f} s wall")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--sim", choices=["team", "verilator"], default="team")
    parser.add_argument("--list", default=os.path.join(ROOT, "dv", "tests.list"))
    parser.add_argument("--only", default="", help="regular expression of test names")
    parser.add_argument("--jobs", type=int, default=processors())
    parser.add_argument("--threads", type=int, default=0,
                        help="threads of each run of the team's simulator (cores / jobs)")
    parser.add_argument("--full", action="store_true", help="also the tests of FULL_ONLY")
    parser.add_argument("--coverage", action="store_true")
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
    held = [t for t in tests if full_only(t["name"], args.sim) and not args.full]
    tests = [t for t in tests if t not in held]
    for test in held:
        print(f"{'FULL-ONLY':12s} {test['name']:40s} run by make test-full", flush=True)
    if not tests:
        sys.exit("run_tests: no test selected" + (" (see make test-full)" if held else ""))
    known = known_issues()
    logs = os.path.join(BUILD, args.sim, "logs")
    os.makedirs(logs, exist_ok=True)
    jobs = max(1, args.jobs)
    threads = args.threads or max(1, processors() // jobs)

    # Verilator builds once per testbench and parameter set. Builds start
    # largest first and go ahead of the runs.
    memory = available_memory()
    cores = Cores(jobs, None if memory is None else 0.9 * memory)
    coverage = args.coverage and args.sim == "verilator"
    if coverage:
        os.makedirs(COVER_DATA, exist_ok=True)
        digest = source_digest()
    built = {}
    broken = set()
    builds = []
    if args.sim == "verilator":
        commands = {}
        weights = {}
        needs = {}
        for test in tests:
            obj, binary, cmd = verilator_build(test, coverage, cores.build_share)
            test["binary"] = binary
            test["obj"] = obj
            commands[obj] = cmd
            weights[obj] = max(weights.get(obj, 0), build_weight(test))
            needs[obj] = max(needs.get(obj, 0.0), build_memory(test))
            built[obj] = threading.Event()
        order = sorted(commands, key=lambda obj: -weights[obj])

        def build(number, obj):
            os.makedirs(obj, exist_ok=True)
            log = os.path.join(obj, "build.log")
            verilate, compile_cmd = commands[obj]
            code = -1
            held = False
            try:
                taken = cores.take_verilation(number, needs[obj])
                held = True
                try:
                    code, verilate_seconds, verilate_cpu = run(verilate, log, args.build_timeout)
                finally:
                    cores.give(taken)
                if code == 0:
                    taken = cores.take_compile()
                    try:
                        code, compile_seconds, compile_cpu = run(compile_cmd, log,
                                                                 args.build_timeout, "ab")
                    finally:
                        cores.give(taken)
                if code == 0:
                    cpu = verilate_cpu + compile_cpu
                    builds.append((os.path.basename(obj), verilate_seconds, compile_seconds, cpu))
                    print(f"BUILT        {os.path.basename(obj):40s} {verilate_seconds:7.1f} s "
                          f"verilation, {compile_seconds:.1f} s compile, {cpu:.1f} s processor",
                          flush=True)
            finally:
                if held:
                    cores.give_memory(needs[obj])
                if code != 0:
                    broken.add(obj)
                    print(f"BUILD FAILED {obj} (see {log})", flush=True)
                built[obj].set()

        for number, obj in enumerate(order):
            threading.Thread(target=build, args=(number, obj), daemon=True).start()
    else:
        template = os.environ.get("SIM_TEAM_CMD")
        init_template = os.environ.get("SIM_TEAM_INIT", "")
        if not template:
            sys.exit("run_tests: SIM_TEAM_CMD is not set (run through make)")
        cache_root = os.path.join(BUILD, "team", "cache")
        seen = set()
        for test in sorted(tests, key=lambda t: -build_weight(t)):
            test["cache"] = team_build(test, cache_root)
            test["first"] = test["cache"] not in seen
            seen.add(test["cache"])
        # First runs go ahead, the largest builds first
        queue = Queue(sorted(tests, key=lambda t: (not t["first"], -build_weight(t))))

    def run_one(test):
        log = os.path.join(logs, test["name"] + ".log")
        plusargs = list(test["plusargs"])
        if args.sim == "verilator":
            if test["obj"] in broken:
                with open(log, "w") as out:
                    out.write("build failed\n")
                return test, "FAIL", 0.0, 0.0
            if coverage:
                data = os.path.join(COVER_DATA, test["name"] + ".dat")
                if os.path.exists(data):
                    os.remove(data)
                plusargs.append(f"+verilator+coverage+file+{data}")
            init = []
            if "+RANDOM_INIT" in plusargs:
                init = ["+verilator+rand+reset+2"]
            # Keep running past the first $error, so the test prints its verdict
            cmd = [test["binary"], f"+verilator+seed+{test['seed']}",
                   "+verilator+error+limit+1000"] + init + plusargs
        else:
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
            cmd = shlex.split(template.format(**fields))
        code, seconds, cpu = run(cmd, log, args.timeout)
        return test, judge(test, code, log), seconds, cpu

    results = []
    lock = threading.Lock()

    def finish(test, verdict, seconds, cpu):
        label = verdict
        if test["name"] in known:
            label = "KNOWN-" + verdict
        with lock:
            print(f"{label:12s} {test['name']:40s} {seconds:7.1f} s {cpu:8.1f} s cpu", flush=True)
            results.append((test, verdict, seconds, cpu))
            if coverage:
                record_coverage([(test, verdict)], digest)

    if args.sim == "verilator":
        def one(test):
            built[test["obj"]].wait()
            taken = cores.take_run()
            try:
                outcome = run_one(test)
            except Exception as error:
                print(f"run_tests: {test['name']}: {error}", flush=True)
                outcome = (test, "FAIL", 0.0, 0.0)
            finally:
                cores.give(taken)
            finish(*outcome)

        with concurrent.futures.ThreadPoolExecutor(len(tests)) as pool:
            for future in [pool.submit(one, t) for t in tests]:
                future.result()
    else:
        def worker():
            while True:
                test = queue.take()
                if test is None:
                    return
                # A runner error fails the test rather than dropping it from the count
                try:
                    outcome = run_one(test)
                except Exception as error:
                    print(f"run_tests: {test['name']}: {error}", flush=True)
                    outcome = (test, "FAIL", 0.0, 0.0)
                finally:
                    queue.done(test)
                finish(*outcome)
                if test["first"]:
                    with lock:
                        builds.append((os.path.basename(test["cache"]), outcome[2], 0.0,
                                       outcome[3]))

        workers = [threading.Thread(target=worker) for _ in range(jobs)]
        for thread in workers:
            thread.start()
        for thread in workers:
            thread.join()

    report(results, builds, time.time() - started, args.sim)
    gating = [(t, v) for t, v, _, _ in results if t["name"] not in known]
    listed = [(t, v) for t, v, _, _ in results if t["name"] in known]
    passed = sum(1 for _, v in gating if v == "PASS")
    failed = sum(1 for _, v in gating if v != "PASS")
    if listed:
        listed_failed = sum(1 for _, v in listed if v != "PASS")
        print(f"known issues: {len(listed)} listed tests run, {listed_failed} of them failed")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
