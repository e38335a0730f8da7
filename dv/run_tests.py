#!/usr/bin/env python3
"""Regression runner

Runs every case of a test list under the simulator and under Verilator, reads each case's closing
"N passed, N failed" line, and prints one summary. The tool commands come from the environment
(SIM_RUN and friends, set by the Makefile).
"""

import argparse
import concurrent.futures
import os
import re
import shlex
import subprocess
import sys
import time

RESULT_RE = re.compile(r"^\s*(?:\w+:\s*)?(\d+) passed, (\d+) failed")
FIGURE_RE = re.compile(r"^\s*FIGURE\s+(.*)$")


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
    start = time.time()
    timed_out = False
    with open(log_path, "w") as log:
        log.write("$ " + " ".join(shlex.quote(word) for word in cmd) + "\n")
        log.flush()
        try:
            proc = subprocess.run(cmd, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                                  timeout=timeout, cwd=cwd, text=True, errors="replace")
            output, code = proc.stdout, proc.returncode
        except subprocess.TimeoutExpired as exc:
            output = exc.stdout.decode(errors="replace") if isinstance(exc.stdout, bytes) else (exc.stdout or "")
            code, timed_out = -1, True
        log.write(output)
    return code, output, timed_out, time.time() - start


def bench_key(bench, top):
    return bench.replace("/", "_").replace(".f", "") + "__" + top


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--list", required=True)
    parser.add_argument("--known", required=True)
    parser.add_argument("--build", required=True)
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--only", default="")
    parser.add_argument("--sims", default="sim,vl")
    args = parser.parse_args()

    root = os.getcwd()
    build = os.path.abspath(args.build)
    os.makedirs(build, exist_ok=True)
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
    random_start = shlex.split(os.environ.get("SIM_RANDOM_START", ""))
    verilator = os.environ.get("VERILATOR", "verilator")

    jobs = []

    # Build each bench once in Verilator
    vl_builds = {}
    if "vl" in sims:
        benches = sorted({(case["bench"], case["top"]) for case in cases if case["bench"] != "script"},
                         key=lambda item: (not item[0].startswith("dv/tb"), item))
        print(f"building {len(benches)} benches in Verilator", flush=True)

        def build_bench(item):
            bench, top = item
            key = bench_key(bench, top)
            mdir = os.path.join(build, "vl", key)
            os.makedirs(mdir, exist_ok=True)
            cmd = [verilator, "--binary", "--timing", "--assert", "-Wno-fatal", "-Wno-lint", "-Wno-style",
                   "--x-assign", "unique", "--x-initial", "unique",
                   "-F", bench, "--top-module", top, "-Mdir", mdir, "-o", "vsim", "-j", os.environ.get("VL_BUILD_JOBS", "4"),
                   "-MAKEFLAGS", "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"]
            code, output, timed_out, secs = run(cmd, os.path.join(build, f"vl_build_{key}.log"), 1800, root)
            ok = code == 0 and not timed_out
            print(f"  vl build {key}: {'ok' if ok else 'FAILED'} ({secs:.0f} s)", flush=True)
            return item, (os.path.join(mdir, "vsim") if ok else None)

        with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs // 2)) as pool:
            for item, binary in pool.map(build_bench, benches):
                vl_builds[item] = binary

    for case in cases:
        if case["bench"] == "script":
            jobs.append((case, "py"))
            continue
        for sim in sims:
            if sim == "vl" and "novl" in case["flags"]:
                continue
            jobs.append((case, sim))

    def run_case(job):
        case, sim = job
        tag = f"{case['name']}.s{case['seed']}.{sim}"
        plus = [f"+seed={case['seed']}"] + case["plusargs"]
        if sim == "py":
            cmd = ["python3", case["top"], "--build", os.path.join(build, "py_" + case["name"])]
        elif sim == "sim":
            cmd = sim_run + [sim_file, case["bench"], sim_top, case["top"]]
            if sim_cache:
                cmd += [sim_cache, os.path.join(build, "simcache", bench_key(case["bench"], case["top"]))]
            if "random_start" in case["flags"]:
                cmd += [word.replace("{seed}", str(case["seed"])) for word in random_start]
            cmd += plus
        else:
            binary = vl_builds.get((case["bench"], case["top"]))
            if binary is None:
                return job, False, "Verilator build failed", 0.0, []
            cmd = [binary] + plus
            if "random_start" in case["flags"]:
                cmd += [f"+verilator+seed+{case['seed']}", "+verilator+rand+reset+2"]
        code, output, timed_out, secs = run(cmd, os.path.join(build, tag + ".log"), args.timeout, root)
        ok, why = judge(code, output, timed_out)
        figures = [match.group(1) for match in map(FIGURE_RE.match, output.splitlines()) if match]
        return job, ok, why, secs, figures

    passed = failed = known_failed = 0
    figures_all = []
    failures = []
    print(f"running {len(jobs)} cases with {args.jobs} jobs", flush=True)
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for job, ok, why, secs, figures in pool.map(run_case, jobs):
            case, sim = job
            tag = f"{case['name']} seed {case['seed']} [{sim}]"
            reason = known.get((case["name"], sim)) or known.get((case["name"], "both"))
            for figure in figures:
                figures_all.append(f"{case['name']} seed {case['seed']} [{sim}]: {figure}")
            if ok:
                passed += 1
                note = "  (listed as a known issue, now passes)" if reason else ""
                print(f"PASS  {tag}  {why}  {secs:.0f} s{note}", flush=True)
            elif reason:
                known_failed += 1
                print(f"KNOWN {tag}  {why}  {secs:.0f} s  known issue: {reason}", flush=True)
            else:
                failed += 1
                failures.append(tag)
                print(f"FAIL  {tag}  {why}  {secs:.0f} s  log: {os.path.join(args.build, case['name'])}"
                      f".s{case['seed']}.{sim}.log", flush=True)

    with open(os.path.join(build, "figures.txt"), "w") as handle:
        handle.write("\n".join(figures_all) + ("\n" if figures_all else ""))
    if figures_all:
        print("measured figures:")
        for line in figures_all:
            print("  " + line)
    if failures:
        print("failed: " + ", ".join(failures))
    print(f"known issues that failed as listed (not counted): {known_failed}")
    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
