#!/usr/bin/env python3
"""Coverage regression"""

import argparse
import concurrent.futures
import os
import shutil
import sys
import time

# Share the list reader and judge of the test runner
sys.dont_write_bytecode = True
sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))
import run_tests  # noqa: E402

COVERAGE_FLAGS = ["--coverage-line", "--coverage-user"]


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


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--list", required=True)
    parser.add_argument("--known", required=True)
    parser.add_argument("--build", required=True)
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--timeout", type=int, default=1800)
    args = parser.parse_args()

    root = os.getcwd()
    build = os.path.abspath(args.build)
    data_dir = os.path.join(build, "dat")
    verilator = os.environ.get("VERILATOR", "verilator")
    verilator_coverage = os.environ.get("VERILATOR_COVERAGE", "verilator_coverage")
    start = time.time()

    # Clear data from earlier runs so that a missing case cannot hide
    shutil.rmtree(data_dir, ignore_errors=True)
    for name in ("merged.dat", "compiled.txt", "cases.txt"):
        if os.path.exists(os.path.join(build, name)):
            os.remove(os.path.join(build, name))
    os.makedirs(data_dir)

    # Pick the cases that run in Verilator
    cases = run_tests.read_list(args.list)
    known = run_tests.read_known(args.known)
    runnable = []
    for case in cases:
        if case["bench"] == "script":
            print(f"skip  {case['name']} seed {case['seed']}: script case, no RTL", flush=True)
        elif "novl" in case["flags"]:
            print(f"skip  {case['name']} seed {case['seed']}: marked novl, not run in Verilator", flush=True)
        else:
            runnable.append(case)
    if not runnable:
        print("no case runs in Verilator")
        print("0 passed, 1 failed")
        return 1

    # Build each bench once with coverage on
    benches = sorted({(case["bench"], case["top"]) for case in runnable})
    print(f"building {len(benches)} benches with coverage", flush=True)

    def build_bench(item):
        bench, top = item
        key = run_tests.bench_key(bench, top)
        mdir = os.path.join(build, "vl", key)
        os.makedirs(mdir, exist_ok=True)
        cmd = [verilator, "--binary", "--timing", "--assert", "-Wno-fatal", "-Wno-lint", "-Wno-style",
               "--x-assign", "unique", "--x-initial", "unique"] + COVERAGE_FLAGS + [
               "-F", bench, "--top-module", top, "-Mdir", mdir, "-o", "vsim", "-j", os.environ.get("VL_BUILD_JOBS", "4"),
                   "-MAKEFLAGS", "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"]
        code, _, timed_out, secs = run_tests.run(cmd, os.path.join(build, f"vl_build_{key}.log"), 3600, root)
        ok = code == 0 and not timed_out
        print(f"  build {key}: {'ok' if ok else 'FAILED'} ({secs:.0f} s)", flush=True)
        if not ok:
            return item, None, set()
        return item, os.path.join(mdir, "vsim"), compiled_sources(mdir, root)

    binaries = {}
    bench_sources = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs // 2)) as pool:
        for item, binary, sources in pool.map(build_bench, benches):
            binaries[item] = binary
            bench_sources[item] = sources

    # Run every case with its own data file
    def run_case(case):
        tag = f"{case['name']}.s{case['seed']}"
        binary = binaries[(case["bench"], case["top"])]
        if binary is None:
            return case, False, "build failed", 0.0, None
        data = os.path.join(data_dir, tag + ".dat")
        cmd = [binary, f"+seed={case['seed']}"] + case["plusargs"] + [f"+verilator+coverage+file+{data}"]
        if "random_start" in case["flags"]:
            cmd += [f"+verilator+seed+{case['seed']}", "+verilator+rand+reset+2"]
        code, output, timed_out, secs = run_tests.run(cmd, os.path.join(build, tag + ".log"), args.timeout, root)
        ok, why = run_tests.judge(code, output, timed_out)
        if ok and not os.path.exists(data):
            ok, why = False, "passed but wrote no coverage data"
        return case, ok, why, secs, data if ok else None

    passed = failed = known_failed = 0
    data_files = []
    measured = set()
    print(f"running {len(runnable)} cases with {args.jobs} jobs", flush=True)
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for case, ok, why, secs, data in pool.map(run_case, runnable):
            tag = f"{case['name']} seed {case['seed']}"
            reason = known.get((case["name"], "vl")) or known.get((case["name"], "both"))
            if ok:
                passed += 1
                data_files.append(data)
                measured |= bench_sources[(case["bench"], case["top"])]
                print(f"PASS  {tag}  {why}  {secs:.0f} s", flush=True)
            elif reason:
                known_failed += 1
                print(f"KNOWN {tag}  {why}  {secs:.0f} s  no data counted, known issue: {reason}", flush=True)
            else:
                failed += 1
                print(f"FAIL  {tag}  {why}  {secs:.0f} s  log: {os.path.join(build, case['name'])}"
                      f".s{case['seed']}.log", flush=True)

    # Merge the data of the passing cases
    merged = os.path.join(build, "merged.dat")
    if data_files:
        cmd = [verilator_coverage, "--write", merged] + sorted(data_files)
        code, _, _, _ = run_tests.run(cmd, os.path.join(build, "merge.log"), 600, root)
        if code != 0 or not os.path.exists(merged):
            print(f"merging failed, see {os.path.join(build, 'merge.log')}")
            failed += 1
        else:
            annotate = os.path.join(build, "annotate")
            shutil.rmtree(annotate, ignore_errors=True)
            cmd = [verilator_coverage, "--annotate", annotate, "--annotate-points", merged]
            code, _, _, _ = run_tests.run(cmd, os.path.join(build, "annotate.log"), 600, root)
            print(f"merged {len(data_files)} data files into {merged}, annotated sources in {annotate}"
                  + ("" if code == 0 else " (annotation failed)"), flush=True)
    # List the sources of every bench that gave data
    with open(os.path.join(build, "compiled.txt"), "w") as handle:
        handle.write("".join(path + "\n" for path in sorted(measured)))
    with open(os.path.join(build, "cases.txt"), "w") as handle:
        handle.write(f"{passed} {failed} {known_failed}\n")

    print(f"coverage run took {time.time() - start:.0f} s")
    print(f"known issues that failed as listed (not counted): {known_failed}")
    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
