#!/usr/bin/env python3
"""Regression runner"""

import argparse
import concurrent.futures
import glob
import hashlib
import heapq
import json
import os
import re
import shlex
import shutil
import subprocess
import sys
import threading
import time

RESULT_RE = re.compile(r"^\s*(?:\w+:\s*)?(\d+) passed, (\d+) failed")
FIGURE_RE = re.compile(r"^\s*FIGURE\s+(.*)$")
MAX_CYCLES_RE = re.compile(r"^\+max_cycles=(\d+)$")
COVERAGE_FLAGS = ["--coverage-line", "--coverage-user", "dv/coverage/testbench_off.vlt"]
# The testbench tasks are kept out of line (no_inline_task), and they read and drive the bench's own
# signals, which Verilator reports as IMPURE. Waive it, because the runs were seen to give the same
# results and figures as with the tasks inlined.
VL_FLAGS = ["--cc", "--exe", "--main", "--timing", "--assert", "-Wno-fatal", "-Wno-lint", "-Wno-style",
            "-Wno-IMPURE", "--x-assign", "unique", "--x-initial", "unique"]
# Keep each generated source of an optimized build a file of its own. Verilator otherwise joins them into
# one file per build job, and a joined file that is mostly test sequences took model code to -O0 with it
# (top-level runs took up to twice the CPU time). A build at -O0 keeps the joined files, which compile in
# about 10% less CPU time.
VL_FLAGS_OPTIMIZED = ["--output-groups", "0"]
# Compile the top-level model at -O1. Its functions run to 25,000 lines, on which -O2 took three to four
# times the compile time, and its runs were 5 to 9% slower (top_rt_chain, top_rand_all and top_ecc_rand,
# seed 1, with the same coverage data).
VL_OPT_TOP = {"OPT_FAST": "-O1", "OPT_SLOW": "-O0", "OPT_GLOBAL": "-O1"}
VL_OPT_UNIT = {"OPT_FAST": "-O0", "OPT_SLOW": "-O0", "OPT_GLOBAL": "-O0"}
# Compile the txq, scheduler and ECC cache unit benches like the top level, because their runs save more
# than the optimizer costs (unit_txq seed 1: 97 s build and 21 s run at -O1, against 55 s and 56 s at -O0;
# unit_schbnk: 234 s build and 80 s a seed at -O1, against runs of about 600 s a seed at -O0;
# unit_ecc_cache: 62 s build and 2 s a seed at -O1, against 38 s and 20 s a seed at -O0)
VL_OPT_BENCH = {"dv/unit/txq/tb.f": VL_OPT_TOP, "dv/unit/schbnk/tb.f": VL_OPT_TOP,
                "dv/unit/ecc_cache/tb.f": VL_OPT_TOP}
FUNCTION_RE = re.compile(r"^[A-Za-z].*\) \{$")
INITIAL_RE = re.compile(r"^(VlCoroutine \w+___eval_initial__|.*\b\w+::__VnoInFunc_)")
INCLUDE_RE = re.compile(r'^#include "(\w+\.cpp)"$')
SOURCE_DIRS = ("rtl", "dv/tb", "dv/sva", "dv/unit")


def core_count():
    try:
        return len(os.sched_getaffinity(0))
    except AttributeError:
        return os.cpu_count() or 1


def source_digest(list_path):
    # Hash the list and every source, so that coverage data of another tree is never reused
    digest = hashlib.sha256()
    paths = [list_path]
    for top in SOURCE_DIRS:
        for folder, dirs, names in os.walk(top):
            dirs[:] = sorted(name for name in dirs if name != "__pycache__")
            paths += [os.path.join(folder, name) for name in sorted(names)]
    for path in paths:
        digest.update(path.encode() + b"\0")
        with open(path, "rb") as handle:
            digest.update(handle.read())
    return digest.hexdigest()


def read_list(path):
    cases = []
    with open(path) as handle:
        for line_no, line in enumerate(handle, 1):
            line = line.split("#", 1)[0].strip()
            if not line:
                continue
            words = line.split()
            if len(words) < 5:
                sys.exit(f"{path}:{line_no}: expected name bench top plusargs seeds")
            name, bench, top, plusargs = words[0], words[1], words[2], words[3]
            seeds = [int(seed) for seed in words[4].split(",")]
            extra = words[5:]
            for seed in seeds:
                cases.append(
                    {
                        "name": name,
                        "bench": bench,
                        "top": top,
                        "plusargs": [] if plusargs == "-" else plusargs.split(","),
                        "seed": seed,
                        "flags": extra,
                    }
                )
    return cases


def read_known(path):
    known = {}
    if not os.path.exists(path):
        return known
    with open(path) as handle:
        for line in handle:
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            words = line.split(None, 2)
            if len(words) < 3:
                sys.exit(f"{path}: each line needs a case, a simulator (sim, vl or both) and a reason")
            known[(words[0], words[1])] = words[2]
    return known


def judge(returncode, output, timed_out):
    if timed_out:
        return False, "time-out"
    results = [RESULT_RE.match(line) for line in output.splitlines()]
    results = [match for match in results if match]
    if not results:
        return False, f"no result line (exit {returncode})"
    passed, failed = int(results[-1].group(1)), int(results[-1].group(2))
    if returncode != 0:
        return False, f"exit {returncode} ({passed} passed, {failed} failed)"
    if failed != 0:
        return False, f"{failed} checks failed"
    if passed == 0:
        return False, "no check passed"
    return True, f"{passed} checks passed"


def run(cmd, log_path, timeout, cwd):
    code, output, timed_out, secs, _ = run_measured(cmd, log_path, timeout, cwd)
    return code, output, timed_out, secs


def run_measured(cmd, log_path, timeout, cwd):
    # Run one command and return its CPU time (user and system, with its children) as well
    start = time.time()
    timed_out = False
    with open(log_path, "w") as log:
        log.write("$ " + " ".join(shlex.quote(word) for word in cmd) + "\n")
        log.flush()
        proc = subprocess.Popen(cmd, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, cwd=cwd,
                                text=True, errors="replace")
        chunks = []
        reader = threading.Thread(target=lambda: chunks.extend(proc.stdout), daemon=True)
        reader.start()

        # Kill the command at the time-out from a timer, and reap it here to read its CPU time
        def expire():
            nonlocal timed_out
            timed_out = True
            proc.kill()

        timer = threading.Timer(timeout, expire)
        timer.start()
        try:
            _, status, usage = os.wait4(proc.pid, 0)
        finally:
            timer.cancel()
        proc.returncode = code = os.waitstatus_to_exitcode(status)

        # Stop reading soon after a time-out, because a child of the killed command can hold the pipe
        reader.join(10 if timed_out else None)
        output = "".join(chunks[:])
        log.write(output)
    if timed_out:
        code = -1
    return code, output, timed_out, time.time() - start, usage.ru_utime + usage.ru_stime


def bench_key(bench, top):
    return bench.replace("/", "_").replace(".f", "") + "__" + top


def cache_key(case, plain_cases=()):
    key = bench_key(case["bench"], case["top"]) + (".random_start" if "random_start" in case["flags"] else "")
    return key + (".plain" if case["name"] in plain_cases else "")


def read_names(path):
    names = set()
    with open(path) as handle:
        for line in handle:
            line = line.split("#", 1)[0].strip()
            if line:
                names.add(line)
    return names


def initial_share(path):
    # Return the share of a source's lines that belong to initial processes
    # A grouped source (vm_classes) only includes others, which are read in its place.
    folder = os.path.dirname(path)
    with open(path, errors="replace") as handle:
        text = handle.read().splitlines()
    parts = [match.group(1) for match in map(INCLUDE_RE.match, text) if match]
    if parts:
        texts = []
        for name in parts:
            with open(os.path.join(folder, name), errors="replace") as handle:
                texts.append(handle.read().splitlines())
    else:
        texts = [text]
    lines = initial = 0
    for lines_of_part in texts:
        inside = False
        for line in lines_of_part:
            if FUNCTION_RE.match(line):
                inside = INITIAL_RE.match(line) is not None
            lines += 1
            initial += inside
    return initial / lines if lines else 0.0


def compile_command(mdir, top, jobs, levels):
    # Compile the model at the given levels, but the sources of the test sequences at -O0
    # These hold the initial processes and the out-of-line testbench tasks, which run once per case,
    # so the optimizer's time on them is never paid back.
    prefix = f"V{top}"
    sequences = []
    if levels["OPT_FAST"] != "-O0":
        sequences = [name[:-4] for name in sorted(os.listdir(mdir))
                     if name.endswith(".cpp") and not name.endswith("__Slow.cpp")
                     and initial_share(os.path.join(mdir, name)) > 0.5]
    with open(os.path.join(mdir, "sequences.mk"), "w") as handle:
        # Copy one precompiled header to the other where both levels are the same, so that it is made once
        if levels["OPT_FAST"] == levels["OPT_SLOW"]:
            handle.write(f"{prefix}__pch.h.slow.gch: {prefix}__pch.h.fast.gch\n\tcp $< $@\n")
        for name in sequences:
            # Override the level given on the command line, and include the precompiled header of the slow
            # sources, which was made at -O0 too (or the plain header where it was not). Keep both private,
            # because make would otherwise build the fast precompiled header at -O0 when this target asks
            # for it first.
            handle.write(f"{name}.o: override private OPT_FAST = -O0\n")
            if levels["OPT_SLOW"] == "-O0":
                handle.write(f"{name}.o: private VK_PCH_I_FAST = -include {prefix}__pch.h.slow\n")
                handle.write(f"{name}.o: {prefix}__pch.h.slow.gch\n")
            else:
                handle.write(f"{name}.o: private VK_PCH_I_FAST = -include {prefix}__pch.h\n")
    return ["make", "-C", mdir, "-f", f"{prefix}.mk", "-f", "sequences.mk", "-j", jobs] + [
        f"{name}={value}" for name, value in levels.items()]


def runtime_objects(mdir, top, levels):
    # Name the Verilator runtime objects of a build, and key them by the commands that compile them and by
    # the sources they read, so that builds with the same key can share them
    names = []
    with open(os.path.join(mdir, f"V{top}_classes.mk")) as handle:
        inside = False
        for line in handle:
            if line.startswith(("VM_GLOBAL_FAST +=", "VM_GLOBAL_SLOW +=")):
                inside = True
            elif inside and line.strip().rstrip("\\").strip():
                names.append(line.strip().rstrip("\\").strip() + ".o")
            else:
                inside = False
    proc = subprocess.run(["make", "-n", "-B", "-f", f"V{top}.mk"] + names +
                          [f"{name}={value}" for name, value in levels.items()],
                          cwd=mdir, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    commands = [line for line in proc.stdout.splitlines() if not line.startswith("make")]
    if proc.returncode != 0 or not names or len(commands) < len(names):
        return [], ""
    digest = hashlib.sha256("\n".join(commands).encode())
    for line in commands:
        source = line.split()[-1]
        if source.endswith(".cpp") and os.path.exists(source):
            info = os.stat(source)
            digest.update(f"{source} {info.st_size} {info.st_mtime_ns}".encode())
    return names, digest.hexdigest()[:16]


def compiled_sources(mdir, root):
    # Read the sources of one build from Verilator's dependency file
    sources = set()
    for name in os.listdir(mdir):
        if not name.endswith("__ver.d"):
            continue
        with open(os.path.join(mdir, name)) as handle:
            text = handle.read().replace("\\\n", " ")
        for word in text.split(" : ", 1)[-1].split():
            path = os.path.relpath(os.path.normpath(os.path.join(root, word)), root)
            if not path.startswith(".."):
                sources.add(path)
    return sources


def estimate(case, sim, history):
    # Order the longest runs first, from the last run's times where there are any
    seen = history.get(f"{case['name']}.s{case['seed']}.{sim}")
    if seen is not None:
        return seen
    cycles = 0
    for word in case["plusargs"]:
        match = MAX_CYCLES_RE.match(word)
        if match:
            cycles = int(match.group(1))
    top_level = case["bench"].startswith("dv/tb")
    return (60.0 if top_level else 10.0) + cycles / 10000.0 + (20.0 if sim == "vl" else 0.0)


class Scheduler:
    """Run queued jobs on a fixed number of workers, the longest ready job first"""

    def __init__(self, workers, work):
        self.work = work
        self.heap = []
        self.pending = 0
        self.order = 0
        self.done = []
        self.lock = threading.Condition()
        self.threads = [threading.Thread(target=self.loop, daemon=True) for _ in range(workers)]
        for thread in self.threads:
            thread.start()

    def add(self, weight, job):
        with self.lock:
            heapq.heappush(self.heap, (-weight, self.order, job))
            self.order += 1
            self.pending += 1
            self.lock.notify()

    def expect(self, count):
        # Count jobs that will be added later, so that results() waits for them
        with self.lock:
            self.pending += count

    def cancel(self, count):
        with self.lock:
            self.pending -= count
            self.lock.notify_all()

    def loop(self):
        while True:
            with self.lock:
                while not self.heap:
                    self.lock.wait()
                _, _, job = heapq.heappop(self.heap)
            try:
                result = self.work(job)
            except Exception as exc:  # report a runner fault as a failed case instead of hanging
                result = (job, False, f"runner error: {exc}", 0.0, 0.0, [], None)
            with self.lock:
                self.done.append(result)
                self.lock.notify_all()

    def results(self):
        while True:
            with self.lock:
                while not self.done and self.pending > 0:
                    self.lock.wait()
                if not self.done and self.pending == 0:
                    return
                result = self.done.pop(0)
                self.pending -= 1
            yield result


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--list", required=True)
    parser.add_argument("--known", required=True)
    parser.add_argument("--build", required=True)
    parser.add_argument("--jobs", type=int, default=0, help="parallel runs, 0 for one per core")
    parser.add_argument("--timeout", type=int, default=1800)
    parser.add_argument("--only", default="")
    parser.add_argument("--sims", default="sim,vl")
    parser.add_argument("--coverage", default="", help="build Verilator with coverage and keep its data here")
    parser.add_argument("--sim-seeds", choices=("all", "first"), default="all",
                        help="seeds of the simulator leg: every seed, or each case's first where Verilator runs "
                             "the others")
    args = parser.parse_args()

    started = time.time()
    root = os.getcwd()
    build = os.path.abspath(args.build)
    os.makedirs(build, exist_ok=True)
    jobs_n = args.jobs if args.jobs > 0 else core_count()
    cases = read_list(args.list)
    if args.only:
        pattern = re.compile(args.only)
        cases = [case for case in cases if pattern.search(case["name"])]
    if not cases:
        print("no case selected")
        print("0 passed, 1 failed")
        return 1
    known = read_known(args.known)
    sims = args.sims.split(",")

    sim_run = shlex.split(os.environ.get("SIM_RUN", ""))
    if "sim" in sims and not sim_run:
        print("SIM_RUN is not set: the simulator cannot run")
        print("0 passed, 1 failed")
        return 1
    sim_top = os.environ.get("SIM_TOP_OPT", "--top")
    sim_file = os.environ.get("SIM_FILE_OPT", "-F")
    sim_cache = os.environ.get("SIM_CACHE_OPT", "")
    plain_env = shlex.split(os.environ.get("SIM_PLAIN_ENV", ""))
    plain_list = os.environ.get("SIM_PLAIN_CASES", "")
    spoiled_mark = os.environ.get("SIM_CACHE_SPOILED", "")
    plain_cases = set()
    if "sim" in sims and plain_list:
        if not os.path.exists(plain_list):
            print(f"SIM_PLAIN_CASES names {plain_list}, which is missing")
            print("0 passed, 1 failed")
            return 1
        plain_cases = read_names(plain_list)
    random_start = shlex.split(os.environ.get("SIM_RANDOM_START", ""))
    verilator = os.environ.get("VERILATOR", "verilator")
    build_jobs = os.environ.get("VL_BUILD_JOBS", "") or str(jobs_n)

    # Clear the coverage data of earlier runs so that a missing case cannot hide
    coverage = os.path.abspath(args.coverage) if args.coverage else ""
    digest = ""
    if coverage and "vl" in sims:
        digest = source_digest(args.list)
        for name in ("stamp.json", "data.txt", "compiled.txt", "cases.txt"):
            if os.path.exists(os.path.join(coverage, name)):
                os.remove(os.path.join(coverage, name))
        os.makedirs(os.path.join(coverage, "dat"), exist_ok=True)
        for name in os.listdir(os.path.join(coverage, "dat")):
            os.remove(os.path.join(coverage, "dat", name))

    history = {}
    history_path = os.path.join(build, "times.json")
    if os.path.exists(history_path):
        with open(history_path) as handle:
            history = json.load(handle)

    # Share one Verilator build per bench across its cases and seeds
    vl_dir = os.path.join(build, "vl_cov" if coverage else "vl")

    def build_bench(item):
        bench, top = item
        key = bench_key(bench, top)
        mdir = os.path.join(vl_dir, key)
        os.makedirs(mdir, exist_ok=True)
        # Optimize the top-level bench and the unit benches whose runs take longer than the optimizer
        levels = VL_OPT_BENCH.get(bench, VL_OPT_TOP if bench.startswith("dv/tb") else VL_OPT_UNIT)
        optimized = VL_FLAGS_OPTIMIZED if levels["OPT_FAST"] != "-O0" else []
        cmd = [verilator] + VL_FLAGS + optimized + (COVERAGE_FLAGS if coverage else []) + [
            "-F", bench, "--top-module", top, "-Mdir", mdir, "-o", "vsim", "-j", build_jobs]
        code, output, timed_out, secs, cpu = run_measured(
            cmd, os.path.join(build, f"vl_build_{key}.log"), 3600, root)
        ok = code == 0 and not timed_out
        # Take the runtime objects from an earlier build whose commands for them were the same
        runtime, runtime_key = runtime_objects(mdir, top, levels) if ok else ([], "")
        shared = os.path.join(vl_dir, "runtime_" + runtime_key)
        if runtime and all(os.path.exists(os.path.join(shared, name)) for name in runtime):
            for name in runtime:
                shutil.copy(os.path.join(shared, name), os.path.join(mdir, name))
        if ok:
            code, output, timed_out, compile_secs, compile_cpu = run_measured(
                compile_command(mdir, top, build_jobs, levels),
                os.path.join(build, f"vl_compile_{key}.log"), 3600, root)
            ok = code == 0 and not timed_out
            secs += compile_secs
            cpu += compile_cpu
        if ok and runtime and not os.path.isdir(shared):
            staging = f"{shared}.{key}"
            os.makedirs(staging, exist_ok=True)
            for name in runtime:
                shutil.copy(os.path.join(mdir, name), os.path.join(staging, name))
            try:
                os.rename(staging, shared)
            except OSError:
                shutil.rmtree(staging, ignore_errors=True)
        build_cpu[key] = round(cpu, 1)
        print(f"  vl build {key}: {'ok' if ok else 'FAILED'} ({secs:.0f} s, {cpu:.0f} s CPU)", flush=True)
        sources = compiled_sources(mdir, root) if ok else set()
        return item, (os.path.join(mdir, "vsim") if ok else None), sources

    def run_case(job):
        case, sim = job
        tag = f"{case['name']}.s{case['seed']}.{sim}"
        plus = [f"+seed={case['seed']}"] + case["plusargs"]
        data = None
        if sim == "py":
            cmd = ["python3", case["top"], "--build", os.path.join(build, "py_" + case["name"])]
        elif sim == "sim":
            cmd = sim_run + [sim_file, case["bench"], sim_top, case["top"]]
            # Take the plain form for a listed case, and for every later run of a bench whose cache a run
            # has marked as spoiled
            key = cache_key(case, plain_cases)
            fast = not key.endswith(".plain")
            with spoiled_lock:
                if fast and key in spoiled:
                    key, fast = key + ".plain", False
            if not fast and plain_env:
                cmd = ["env"] + plain_env + cmd
            if sim_cache:
                # Make the cache folder here, because the simulator makes no parent folders and then runs
                # without its cache, silently. A random start compiles the bench in another form, which
                # would replace the plain compile, so it has a folder of its own.
                folder = os.path.join(build, "simcache", key)
                os.makedirs(folder, exist_ok=True)
                cmd += [sim_cache, folder]
            if "random_start" in case["flags"]:
                cmd += [word.replace("{seed}", str(case["seed"])) for word in random_start]
            cmd += plus
        else:
            binary = vl_builds.get((case["bench"], case["top"]))
            if binary is None:
                return job, False, "Verilator build failed", 0.0, 0.0, [], None
            cmd = [binary] + plus
            if "random_start" in case["flags"]:
                cmd += [f"+verilator+seed+{case['seed']}", "+verilator+rand+reset+2"]
            if coverage:
                data = os.path.join(coverage, "dat", f"{case['name']}.s{case['seed']}.dat")
                cmd.append(f"+verilator+coverage+file+{data}")
        # Run the cases below the Verilator builds, whose longest compile is the critical path of the list
        cmd = ["nice", "-n", "10"] + cmd
        code, output, timed_out, secs, cpu = run_measured(cmd, os.path.join(build, tag + ".log"), args.timeout, root)
        ok, why = judge(code, output, timed_out)
        if ok and data and not os.path.exists(data):
            ok, why = False, "passed but wrote no coverage data"
        figures = [match.group(1) for match in map(FIGURE_RE.match, output.splitlines()) if match]
        if sim == "sim" and sim_cache and fast and spoiled_mark and glob.glob(os.path.join(folder, spoiled_mark)):
            with spoiled_lock:
                first = key not in spoiled
                spoiled[key] = spoiled.get(key) or tag
            if first:
                print(f"  note: {tag} spoiled the simulator cache {key}, so the later runs of its bench take the "
                      "plain form", flush=True)
        return job, ok, why, secs, cpu, figures, data

    def run_then_release(job):
        # Queue the rest of a bench's simulator runs once its first run has filled the cache
        try:
            return run_case(job)
        finally:
            waiting = first_runs.pop(id(job), [])
            for other in waiting:
                scheduler.add(estimate(other[0], other[1], history), other)
            scheduler.cancel(len(waiting))

    # Leave a later seed out of the simulator leg only where the Verilator leg runs that seed
    first_seed = {}
    for case in cases:
        first_seed.setdefault(case["name"], case["seed"])
    jobs = []
    left_out = []
    for case in cases:
        if case["bench"] == "script":
            jobs.append((case, "py"))
            continue
        in_vl = "vl" in sims and "novl" not in case["flags"]
        for sim in sims:
            if sim == "vl" and not in_vl:
                continue
            if sim == "sim" and args.sim_seeds == "first" and in_vl and case["seed"] != first_seed[case["name"]]:
                left_out.append(case)
                continue
            jobs.append((case, sim))
    left_out_text = []
    for case in left_out:
        if left_out_text and left_out_text[-1][0] == case["name"]:
            left_out_text[-1][1].append(str(case["seed"]))
        else:
            left_out_text.append((case["name"], [str(case["seed"])]))
    left_out_text = ", ".join(f"{name} seed{'s' if len(seeds) > 1 else ''} {','.join(seeds)}"
                              for name, seeds in left_out_text)
    if left_out:
        print(f"simulator leg on each case's first seed only: {len(left_out)} runs left out, which Verilator "
              f"runs and make regress runs in both ({left_out_text})", flush=True)

    # Start the simulator runs at once and each bench's Verilator runs when its build is done
    # With a compile cache, the shortest simulator run of each bench goes first and alone, so that the
    # other runs of that bench load its compile instead of each compiling the bench again.
    vl_builds = {}
    build_cpu = {}
    spoiled = {}
    spoiled_lock = threading.Lock()
    bench_sources = {}
    scheduler = Scheduler(jobs_n, run_then_release)
    vl_jobs = {}
    sim_jobs = {}
    for job in jobs:
        if job[1] == "vl":
            vl_jobs.setdefault((job[0]["bench"], job[0]["top"]), []).append(job)
        elif job[1] == "sim" and sim_cache:
            sim_jobs.setdefault(cache_key(job[0], plain_cases), []).append(job)
        else:
            scheduler.add(estimate(job[0], job[1], history), job)
    scheduler.expect(sum(len(items) for items in vl_jobs.values()))
    # Weigh each first run by all the runs it holds back, so that the caches fill before the long runs start
    first_runs = {}
    for item, items in sim_jobs.items():
        items.sort(key=lambda job: estimate(job[0], job[1], history))
        first_runs[id(items[0])] = items[1:]
        scheduler.expect(len(items) - 1)
        scheduler.add(sum(estimate(job[0], "sim", history) for job in items), items[0])

    def release(future):
        item = future.item
        try:
            _, binary, sources = future.result()
        except Exception as exc:
            print(f"  vl build {bench_key(*item)}: FAILED ({exc})", flush=True)
            binary, sources = None, set()
        vl_builds[item] = binary
        bench_sources[item] = sources
        for job in vl_jobs[item]:
            scheduler.add(estimate(job[0], job[1], history), job)
        scheduler.cancel(len(vl_jobs[item]))

    build_pool = None
    if vl_jobs:
        benches = sorted(vl_jobs, key=lambda item: (not item[0].startswith("dv/tb"), item))
        print(f"building {len(benches)} benches in Verilator{' with coverage' if coverage else ''}", flush=True)
        build_pool = concurrent.futures.ThreadPoolExecutor(max_workers=max(1, jobs_n // 4))
        for item in benches:
            future = build_pool.submit(build_bench, item)
            future.item = item
            future.add_done_callback(release)

    passed = failed = known_failed = 0
    vl_passed = vl_failed = vl_known = 0
    figures_all = []
    failures = []
    data_files = []
    measured = set()
    times = dict(history)
    run_cpu = {}
    results = []
    print(f"running {len(jobs)} cases with {jobs_n} jobs", flush=True)
    for job, ok, why, secs, cpu, figures, data in scheduler.results():
        case, sim = job
        tag = f"{case['name']} seed {case['seed']} [{sim}]"
        times[f"{case['name']}.s{case['seed']}.{sim}"] = round(secs, 1)
        run_cpu[f"{case['name']}.s{case['seed']}.{sim}"] = round(cpu, 1)
        results.append(f"{case['name']} {case['seed']} {sim} {'PASS' if ok else 'FAIL'}\n")
        reason = known.get((case["name"], sim)) or known.get((case["name"], "both"))
        for figure in figures:
            figures_all.append(f"{case['name']} seed {case['seed']} [{sim}]: {figure}")
        if ok:
            passed += 1
            vl_passed += sim == "vl"
            if data:
                data_files.append(data)
                measured |= bench_sources.get((case["bench"], case["top"]), set())
            note = "  (listed as a known issue, now passes)" if reason else ""
            print(f"PASS  {tag}  {why}  {secs:.0f} s{note}", flush=True)
        elif reason:
            known_failed += 1
            vl_known += sim == "vl"
            print(f"KNOWN {tag}  {why}  {secs:.0f} s  known issue: {reason}", flush=True)
        else:
            failed += 1
            vl_failed += sim == "vl"
            failures.append(tag)
            print(f"FAIL  {tag}  {why}  {secs:.0f} s  log: {os.path.join(args.build, case['name'])}"
                  f".s{case['seed']}.{sim}.log", flush=True)
    if build_pool:
        build_pool.shutdown()
    results += [f"{case['name']} {case['seed']} sim NOTRUN\n" for case in left_out]

    with open(history_path, "w") as handle:
        json.dump(times, handle, indent=0, sort_keys=True)
    with open(os.path.join(build, "cpu.json"), "w") as handle:
        json.dump({"builds": build_cpu, "runs": run_cpu}, handle, indent=0, sort_keys=True)
    with open(os.path.join(build, "figures.txt"), "w") as handle:
        handle.write("\n".join(figures_all) + ("\n" if figures_all else ""))
    with open(os.path.join(build, "results.txt"), "w") as handle:
        handle.write(f"# started {started:.0f}\n")
        handle.writelines(sorted(results))

    # Record the coverage data of the passing Verilator runs for make coverage
    if digest:
        with open(os.path.join(coverage, "data.txt"), "w") as handle:
            handle.write("".join(path + "\n" for path in sorted(data_files)))
        with open(os.path.join(coverage, "compiled.txt"), "w") as handle:
            handle.write("".join(path + "\n" for path in sorted(measured)))
        with open(os.path.join(coverage, "cases.txt"), "w") as handle:
            handle.write(f"{vl_passed} {vl_failed} {vl_known}\n")
        with open(os.path.join(coverage, "stamp.json"), "w") as handle:
            json.dump({"digest": digest, "whole_list": not args.only}, handle)
        print(f"coverage data of {len(data_files)} Verilator runs in {coverage}")

    if figures_all:
        print("measured figures:")
        for line in figures_all:
            print("  " + line)
    # Give the CPU time of each leg, which the CI budget counts
    for sim in sims:
        total = sum(value for key, value in run_cpu.items() if key.endswith("." + sim))
        builds = f"builds {sum(build_cpu.values()):.0f} s, " if sim == "vl" else ""
        print(f"CPU time of the {sim} leg: {builds}runs {total:.0f} s")
    for key, tag in sorted(spoiled.items()):
        print(f"simulator cache {key} spoiled by {tag}, later runs of its bench in the plain form")
    if left_out:
        print(f"simulator runs left out (seeds after each case's first, run in Verilator only): {len(left_out)} "
              f"({left_out_text})")
    if failures:
        print("failed: " + ", ".join(failures))
    print(f"known issues that failed as listed (not counted): {known_failed}")
    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
