#!/usr/bin/env python3
"""Coverage data of the regression"""

import argparse
import json
import os
import shutil
import subprocess
import sys
import time

# Share the list reader and the source hash of the test runner
sys.dont_write_bytecode = True
sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))
import run_tests  # noqa: E402


def reusable(build, list_path):
    # Tell whether make test left coverage data of this very tree and of the whole list
    stamp_path = os.path.join(build, "stamp.json")
    if not os.path.exists(stamp_path):
        return False, "make test left no coverage data"
    with open(stamp_path) as handle:
        stamp = json.load(handle)
    if not stamp.get("whole_list"):
        return False, "the last make test ran part of the list"
    if stamp.get("digest") != run_tests.source_digest(list_path):
        return False, "the sources or the list changed after the last make test"
    with open(os.path.join(build, "data.txt")) as handle:
        missing = [line.strip() for line in handle if line.strip() and not os.path.exists(line.strip())]
    if missing:
        return False, f"{len(missing)} data files of the last make test are gone"
    return True, "reading the data of the last make test"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--list", required=True)
    parser.add_argument("--known", required=True)
    parser.add_argument("--build", required=True)
    parser.add_argument("--test-build", required=True)
    parser.add_argument("--jobs", type=int, default=0)
    args = parser.parse_args()

    root = os.getcwd()
    build = os.path.abspath(args.build)
    verilator_coverage = os.environ.get("VERILATOR_COVERAGE", "verilator_coverage")
    start = time.time()

    # Run the Verilator leg with coverage only when make test left no usable data
    ok, why = reusable(build, args.list)
    print(f"coverage: {why}", flush=True)
    if not ok:
        cmd = [sys.executable, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "run_tests.py"),
               "--list", args.list, "--known", args.known, "--build", args.test_build, "--sims", "vl",
               "--coverage", build, "--jobs", str(args.jobs)]
        print("coverage: running the Verilator leg of the regression with coverage", flush=True)
        subprocess.run(cmd, cwd=root)
        if not os.path.exists(os.path.join(build, "stamp.json")):
            print("the Verilator leg left no coverage data")
            print("0 passed, 1 failed")
            return 1

    # Merge the data of the passing runs
    with open(os.path.join(build, "data.txt")) as handle:
        data_files = [line.strip() for line in handle if line.strip()]
    with open(os.path.join(build, "cases.txt")) as handle:
        passed, failed, known_failed = (int(word) for word in handle.read().split())
    merged = os.path.join(build, "merged.dat")
    if os.path.exists(merged):
        os.remove(merged)
    if data_files:
        cmd = [verilator_coverage, "--write", merged] + data_files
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

    print(f"coverage data took {time.time() - start:.0f} s")
    print(f"Verilator runs: {passed} passed, {failed} failed, {known_failed} known failures without data")
    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 and data_files else 1


if __name__ == "__main__":
    sys.exit(main())
