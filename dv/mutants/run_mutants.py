#!/usr/bin/env python3
"""Run the mutant table"""

import argparse
import concurrent.futures
import glob
import os
import re
import shutil
import subprocess
import sys
import threading

# Read the regression list as make test does
sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), os.pardir))
from run_tests import read_list, run_measured  # noqa: E402

KILL_EXIT = 1
BUILD_ERROR_RE = re.compile(r"^\S+\.s?v:\d+: error:", re.M)
FORMAL_PREFIX = "formal:"
EQUIV_PREFIX = "equivalent"
EQUIV_FILE_RE = re.compile(r"\(([^()\s]+\.(?:eqy|sby))\)")
# Run-time guesses in seconds for jobs with no recorded time, to start the longest first
UNKNOWN_PROOF_ESTIMATE = 100000
EQUIV_ESTIMATE = 1000
RESTORE_RE = re.compile(r"^restores M\d+:\s*")
SBY_MODE_RE = re.compile(r"^(?:[\w ]+:\s*)?mode\s+(\S+)")


# CPU seconds of the commands that each thread has run, to report the cost of each row
usage = threading.local()


def run_command(cmd, cwd, timeout):
    # Run one command and add its CPU time, with its children's, to the calling thread's count
    code, output, timed_out, _, cpu = run_measured(cmd, os.devnull, timeout, cwd)
    usage.cpu = getattr(usage, "cpu", 0.0) + cpu
    return subprocess.CompletedProcess(cmd, code, output), timed_out


def row_status(row):
    # Read a restored row by the status that follows its note
    return RESTORE_RE.sub("", row[8])


def sby_job_problem(job):
    # Accept a miter job only when every task proves and every file it reads lies in gold/ or gate/
    section = ""
    modes = []
    with open(job) as handle:
        for line in handle:
            text = line.split("#", 1)[0].strip()
            if text.startswith("[") and text.endswith("]"):
                section = text[1:-1].split()[0]
                continue
            match = SBY_MODE_RE.match(text)
            if section == "options" and match:
                modes.append(match.group(1))
            if section == "files" and text:
                source = text.split()[-1]
                if os.path.isabs(source) or ".." in source.split("/") or \
                        not source.startswith(("gold/", "gate/")):
                    return f"its file {source} is not a relative path in gold/ or gate/"
    if not modes:
        return "it sets no mode"
    if any(mode != "prove" for mode in modes):
        return f"it runs mode {', '.join(sorted(set(modes)))}, and only a proof counts"
    return ""


def run_equiv(work, source, row, timeout):
    # Prove the mutated copy equal to the unmutated tree with the row's eqy or SymbiYosys miter job
    # The job reads gold/ and gate/ beside it, so both trees are placed in the job's own folder.
    match = EQUIV_FILE_RE.search(row[8])
    if not match:
        return "NORUN", "an equivalent row must name its eqy or sby job in parentheses"
    job = os.path.join(source, match.group(1))
    name = os.path.basename(job)
    if not os.path.exists(job):
        return "NORUN", f"no equivalence job {match.group(1)}"
    tool = "sby" if job.endswith(".sby") else "eqy"
    if tool == "sby":
        problem = sby_job_problem(job)
        if problem:
            return "NORUN", f"{name} cannot prove the row, because {problem}"
    folder = os.path.join(work, "equiv")
    os.makedirs(folder)
    os.symlink(os.path.abspath(source), os.path.join(folder, "gold"))
    os.symlink(os.path.abspath(work), os.path.join(folder, "gate"))
    shutil.copy(job, os.path.join(folder, "job." + tool))
    cmd = ["eqy", "-f", "-j", "2", "job.eqy"] if tool == "eqy" else ["sby", "-f", "job.sby"]
    proc, timed_out = run_command(cmd, folder, timeout)
    if timed_out:
        return "NORUN", f"the {tool} job {name} ran past {timeout} s, which decides nothing"
    last = proc.stdout.strip().splitlines()[-1:] or ["no output"]
    if tool == "eqy":
        if proc.returncode == 0 and "Successfully proved designs equivalent" in proc.stdout:
            return "EQUIV", f"proved equivalent by eqy ({name})"
        return "NORUN", f"the eqy job {name} did not prove it (exit {proc.returncode}: {last[0][:120]})"

    # Read every task's status; each must be PASS
    statuses = []
    for path in sorted(glob.glob(os.path.join(folder, "job*", "status"))):
        with open(path) as handle:
            statuses.append((handle.read().split() or ["none"])[0])
    if proc.returncode == 0 and statuses and all(status == "PASS" for status in statuses):
        return "EQUIV", f"proved equivalent by sby ({name}, {len(statuses)} proof task(s))"
    return "NORUN", (f"the sby job {name} did not prove it (exit {proc.returncode}, status "
                     f"{' '.join(statuses) or 'missing'}: {last[0][:120]})")


def run_formal(work, test, timeout):
    # Run one SymbiYosys task of dv/formal in the copy and read its status
    # A FAIL counts only with a counterexample trace. An error or a time-out decides nothing.
    _, sby_path, task = test.split(":", 2)
    folder = os.path.join(work, "dv", "formal", os.path.dirname(sby_path))
    out = os.path.abspath(os.path.join(work, "build", "formal", os.path.basename(sby_path)[:-4] + "_" + task))
    os.makedirs(os.path.dirname(out), exist_ok=True)
    cmd = ["sby", "-f", os.path.basename(sby_path), "-d", out, task]
    proc, timed_out = run_command(cmd, folder, timeout)
    if timed_out:
        return "TIMEOUT", f"{test} ran past {timeout} s"
    output = proc.stdout
    status = ""
    if os.path.exists(os.path.join(out, "status")):
        with open(os.path.join(out, "status")) as handle:
            status = (handle.read().split() or [""])[0]
    traces = glob.glob(os.path.join(out, "engine_*", "trace*.vcd"))
    if status == "PASS":
        return "PASS", "proof holds"
    if status == "FAIL" and traces:
        return "FAIL", f"counterexample {os.path.relpath(traces[0], work)}"
    if status == "FAIL":
        return "NORUN", f"{test} failed without a counterexample"
    last = output.strip().splitlines()[-1:] or ["no output"]
    return "NORUN", f"{test} ended {status or 'without a status'} ({last[0][:120]})"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--enabled", default="dv/mutants/enabled.txt")
    parser.add_argument("--build", default="build/mutants")
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--formal-timeout", type=int, default=1800)
    parser.add_argument("--jobs", type=int, default=0, help="parallel mutants, 0 for one per core")
    parser.add_argument("--only", default="", help="regular expression on the mutant id")
    parser.add_argument("--formal-summary", default="", help="summary of a make formal run on this tree")
    parser.add_argument("--test-results", default="", help="results of a make test run on this tree")
    args = parser.parse_args()
    if args.jobs <= 0:
        args.jobs = len(os.sched_getaffinity(0))

    with open(args.enabled) as handle:
        enabled = {line.split("#", 1)[0].strip() for line in handle} - {""}
    with open(args.table) as handle:
        rows = [line.rstrip("\n").split("\t") for line in handle
                if line.strip() and not line.startswith("#")][1:]

    def copy_tree(work):
        shutil.rmtree(work, ignore_errors=True)
        os.makedirs(work)
        for item in ("rtl", "dv", "tools", "Makefile"):
            if os.path.isdir(item):
                shutil.copytree(item, os.path.join(work, item), ignore=shutil.ignore_patterns("__pycache__"))
            else:
                shutil.copy(item, os.path.join(work, item))

    def test_seeds(work, test):
        # Read the test's seeds in list order from the copy's regression list
        return [case["seed"] for case in read_list(os.path.join(work, "dv", "tests", "cases", "regress.txt"))
                if case["name"] == test]

    def run_test(work, test, seed):
        # Run one seed of the test in the simulator
        with open(os.path.join(work, "dv", "tests", "cases", "regress.txt")) as handle:
            entries = [line.split("#", 1)[0].split() for line in handle]
        lines = [" ".join(words[:4] + [str(seed)] + words[5:]) + "\n" for words in entries
                 if len(words) >= 5 and words[0] == test and str(seed) in words[4].split(",")]
        seed_list = os.path.join(work, "build", f"seed_list_{seed}.txt")
        os.makedirs(os.path.dirname(seed_list), exist_ok=True)
        with open(seed_list, "w") as handle:
            handle.writelines(lines)
        cmd = ["python3", "dv/run_tests.py", "--list", os.path.abspath(seed_list), "--known", "/dev/null",
               "--build", "build/test", "--jobs", "1", "--sims", "sim", "--only", f"^{test}$",
               "--timeout", str(args.timeout)]
        # The runner applies the time-out to the run itself; this one only stops a runner that hangs
        proc, _ = run_command(cmd, work, 4 * args.timeout)
        logs = ""
        for log in glob.glob(os.path.join(work, "build", "test", f"{test}.s{seed}.*.log")):
            with open(log, errors="replace") as handle:
                logs += handle.read()
        return proc, logs

    # Take the unmutated proofs from make formal when its summary is newer than every source it reads. Its
    # times only order the jobs, so they are read from an older summary too.
    formal_passed = set()
    formal_failed = set()
    formal_seconds = {}
    if args.formal_summary and os.path.exists(args.formal_summary):
        stamp = os.path.getmtime(args.formal_summary)
        sources = [os.path.join(top, name) for folder in ("rtl", os.path.join("dv", "formal"))
                   for top, _, names in os.walk(folder) for name in names]
        fresh = all(os.path.getmtime(path) < stamp for path in sources)
        with open(args.formal_summary) as handle:
            for line in handle:
                words = line.split()
                if len(words) > 2 and words[2].rstrip("s").isdigit():
                    formal_seconds[words[0]] = int(words[2].rstrip("s"))
                if fresh and len(words) > 1 and words[1] == "PASS":
                    formal_passed.add(words[0])
                if fresh and len(words) > 1 and words[1] == "FAIL":
                    formal_failed.add(words[0])

    # Take the unmutated simulator runs of make test when the run started after the last change to any
    # source it reads. make test runs each case's first seed in the simulator, so a later seed's unmutated
    # run is made here, once a row reaches that seed.
    test_outcome = {}
    if args.test_results and os.path.exists(args.test_results):
        with open(args.test_results) as handle:
            lines = handle.read().splitlines()
        started = float(lines[0].split()[-1]) if lines and lines[0].startswith("# started") else 0.0
        sources = [os.path.join(top, name) for folder in ("rtl", "dv", "tools")
                   for top, dirs, names in os.walk(folder) for name in names if "__pycache__" not in top]
        if started and all(os.path.getmtime(path) < started for path in sources + ["Makefile"]):
            for line in lines[1:]:
                name, seed, sim, verdict = line.split()
                if sim == "sim":
                    test_outcome[(name, int(seed))] = verdict

    # Run each seed of a named test at most once on the unmutated tree, in one copy per test so that its
    # seeds share the simulator's compile
    base_seed = {}
    base_locks = {}
    base_guard = threading.Lock()
    base_failed = set()
    base_cpu = {}

    def base_of(test, seed):
        with base_guard:
            lock = base_locks.setdefault(test, threading.Lock())
        with lock:
            if (test, seed) in base_seed:
                return base_seed[(test, seed)]
            if test_outcome.get((test, seed)) == "PASS":
                ok, why = True, "taken from the make test run"
            else:
                work = os.path.join(args.build, "base_" + re.sub(r"[^\w.-]", "_", test))
                if not os.path.isdir(os.path.join(work, "dv")):
                    copy_tree(work)
                # Count this run apart from the row that asked for it
                row_cpu = getattr(usage, "cpu", 0.0)
                usage.cpu = 0.0
                proc, _ = run_test(work, test, seed)
                base_cpu[f"{test} seed {seed}"] = usage.cpu
                usage.cpu = row_cpu
                ok = proc.returncode == 0
                why = "; ".join(line for line in proc.stdout.splitlines() if line.startswith(("FAIL", "SIM_RUN")))
                if not ok:
                    base_failed.add(test)
                    why += f"; its run is kept in {work}"
            base_seed[(test, seed)] = (ok, why)
            print(f"{'BASE' if ok else 'BASEFAIL':8s} {test} seed {seed} {'passes' if ok else 'fails'} without a "
                  f"mutant" + (f" ({why})" if why else ""), flush=True)
            return ok, why

    def formal_job_name(test):
        _, sby_path, task = test.split(":", 2)
        return os.path.basename(sby_path)[:-4] + "_" + task

    # Run each named proof once on the unmutated tree. A proof that already fails there cannot kill.
    def run_base(test):
        work = os.path.join(args.build, "base_" + re.sub(r"[^\w.-]", "_", test))
        copy_tree(work)
        verdict, why = run_formal(work, test, args.formal_timeout)
        ok = verdict == "PASS"
        why = "" if ok else f"proof did not pass: {verdict}, {why}"
        # Keep a failing base run, whose logs or trace show why no row of its test can be counted
        if ok:
            shutil.rmtree(work, ignore_errors=True)
        else:
            why += f"; its run is kept in {work}"
        return ok, why

    def run_one(row):
        mid, unit, path, line_no, kind, old, new, test, status = row
        with open(path) as handle:
            lines = handle.readlines()
        index = int(line_no) - 1
        if index >= len(lines) or lines[index].strip() != old:
            return "GONE", "the line no longer reads as in the table"
        lines[index] = lines[index].replace(old, new, 1)
        work = os.path.join(args.build, mid)
        copy_tree(work)
        target = os.path.join(work, path)
        with open(target, "w") as handle:
            handle.writelines(lines)
        if row_status(row).startswith(EQUIV_PREFIX):
            verdict, why = run_equiv(work, os.getcwd(), row, args.formal_timeout)
            shutil.rmtree(work, ignore_errors=True)
            return verdict, why
        if test.startswith(FORMAL_PREFIX):
            result, why = run_formal(work, test, args.formal_timeout)
            shutil.rmtree(work, ignore_errors=True)
            if result == "FAIL":
                return "KILLED", f"by {test}, {why}"
            if result == "PASS":
                return "SURVIVED", f"{test} still proves"
            return "NORUN", why + ", which is not a kill"
        verdict, why = run_seeds(work, test)
        shutil.rmtree(work, ignore_errors=True)
        return verdict, why

    def run_seeds(work, test):
        # Run the seeds in list order and stop at the first failure. A failure is a kill only when the same
        # seed passes in the same simulator without the mutant.
        seeds = test_seeds(work, test)
        if not seeds:
            return "NORUN", f"{test} is not in the regression list"
        for seed in seeds:
            proc, logs = run_test(work, test, seed)
            if "time-out" in proc.stdout:
                return "NORUN", f"wall-clock time-out on seed {seed}, which is not a kill"
            if "cannot run" in proc.stdout:
                return "NORUN", "the test could not run, which is not a kill"
            if BUILD_ERROR_RE.search(logs):
                return "NORUN", "the mutant does not build"
            if proc.returncode == KILL_EXIT:
                ok, _ = base_of(test, seed)
                if ok:
                    return "KILLED", f"by {test} seed {seed}"
                return "BASEFAIL", f"{test} seed {seed} fails without the mutant too, so it cannot kill it"
            if proc.returncode != 0:
                return "NORUN", f"the runner ended with exit {proc.returncode} on seed {seed}"

        # A survivor counts only where every seed passes without the mutant too
        failing = [seed for seed in seeds if not base_of(test, seed)[0]]
        if failing:
            return "BASEFAIL", (f"{test} seed{'s' if len(failing) > 1 else ''} {','.join(map(str, failing))} "
                                f"fail{'' if len(failing) > 1 else 's'} without the mutant, so the run judges nothing")
        return "SURVIVED", f"{test} still passes, seed{'s' if len(seeds) > 1 else ''} {','.join(map(str, seeds))}"

    # Pick the rows. Every row of the table runs, the waived ones too, whose survival is counted as waived.
    only = re.compile(args.only) if args.only else None
    selected = [row for row in rows if not only or only.search(row[0])]
    waived_all = [row[0] for row in rows if row_status(row).startswith("waived")]
    not_run = []
    todo = []
    for row in selected:
        if row[1] not in enabled:
            not_run.append(row[0])
            print(f"NOT RUN  {row[0]} {row[1]} {row[2]}:{row[3]}  its unit is not in {args.enabled}", flush=True)
        else:
            todo.append(row)

    # A proof's base is needed for every named proof that make formal did not already decide. The bases of
    # the simulated tests are taken seed by seed as the rows reach them (base_of).
    def needs_proof(row):
        return not row_status(row).startswith(EQUIV_PREFIX) and row[7].startswith(FORMAL_PREFIX)

    base_ok = {}
    base_jobs = []
    for test in sorted({row[7] for row in todo if needs_proof(row)}):
        if formal_job_name(test) in formal_passed:
            base_ok[test] = True
            print(f"BASE     {test} passes without a mutant (taken from the make formal run)", flush=True)
        elif formal_job_name(test) in formal_failed:
            base_ok[test] = False
            print(f"BASEFAIL {test} fails without a mutant (taken from the make formal run)", flush=True)
        else:
            base_jobs.append(test)

    # Start the longest jobs first: proofs of unknown length, then proofs by their last time, then the
    # equivalence jobs, then the simulations in table order
    def estimate(test, row=None):
        if row is not None and row_status(row).startswith(EQUIV_PREFIX):
            return EQUIV_ESTIMATE
        if test.startswith(FORMAL_PREFIX):
            return formal_seconds.get(formal_job_name(test), UNKNOWN_PROOF_ESTIMATE)
        return 0

    # A row whose test already fails without a mutant cannot be judged, so its mutant is not run
    unjudged = [row for row in todo if needs_proof(row) and base_ok.get(row[7]) is False]
    todo = [row for row in todo if row not in unjudged]

    jobs = [(estimate(test), "base", test) for test in base_jobs]
    jobs += [(estimate(row[7], row), "row", row) for row in todo]
    jobs.sort(key=lambda job: -job[0])
    print(f"mutants: {len(selected)} of {len(rows)} rows selected, {len(todo)} to run and {len(base_jobs)} "
          f"unmutated proofs, with {args.jobs} jobs", flush=True)

    results = {}
    pending = []
    row_cpu = {}

    def counted(work, item):
        # Run one job and return its result with the CPU time of the commands it ran
        usage.cpu = 0.0
        outcome = work(item)
        return outcome, usage.cpu

    def report(row, verdict, why):
        test = row[7]
        if needs_proof(row) and not base_ok.get(test, False):
            verdict, why = "BASEFAIL", f"{test} fails without the mutant, so it cannot kill it"
        results[row[0]] = (verdict, why)
        note = ""
        if verdict == "SURVIVED" and row_status(row).startswith(("known", "waived")):
            note = f"; listed as {row_status(row)}"
        elif verdict == "KILLED" and row_status(row).startswith(("known", "waived")):
            note = "; its status in the table is out of date"
        cost = f", {row_cpu[row[0]]:.1f} s CPU" if row[0] in row_cpu else ""
        print(f"{verdict:8s} {row[0]} {row[1]} {row[2]}:{row[3]}  {row[5]}  ->  {row[6]}  ({why}{note}{cost})",
              flush=True)

    for row in unjudged:
        report(row, "BASEFAIL", "not run")

    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = {}
        for _, kind, item in jobs:
            future = pool.submit(counted, run_base if kind == "base" else run_one, item)
            futures[future] = (kind, item)
        for future in concurrent.futures.as_completed(futures):
            kind, item = futures[future]
            try:
                outcome, cpu = future.result()
                if kind == "base":
                    base_cpu[item] = cpu
                else:
                    row_cpu[item[0]] = cpu
            except Exception as error:
                outcome = (False, f"the runner failed: {error}") if kind == "base" else \
                    ("NORUN", f"the runner failed: {error}")
            if kind == "base":
                passed, why = outcome
                base_ok[item] = passed
                print(f"{'BASE' if passed else 'BASEFAIL':8s} {item} {'passes' if passed else 'fails'} without "
                      f"a mutant" + (f" ({why})" if why else ""), flush=True)
                for row, verdict, reason in [entry for entry in pending if entry[0][7] == item]:
                    report(row, verdict, reason)
                pending = [entry for entry in pending if entry[0][7] != item]
                continue
            verdict, why = outcome
            if needs_proof(item) and item[7] not in base_ok:
                pending.append((item, verdict, why))
                print(f"WAITING  {item[0]} ran ({verdict.lower()}), and its verdict waits for the unmutated run of "
                      f"{item[7]}", flush=True)
            else:
                report(item, verdict, why)

    for row, verdict, why in pending:
        report(row, verdict, why)

    # Keep the copy of a test whose unmutated run failed, whose logs show why its rows were not judged
    for test in {test for test, _ in base_seed} - base_failed:
        shutil.rmtree(os.path.join(args.build, "base_" + re.sub(r"[^\w.-]", "_", test)), ignore_errors=True)

    # Count every selected row once, in table order
    order = {row[0]: index for index, row in enumerate(rows)}
    results = dict(sorted(results.items(), key=lambda item: order[item[0]]))
    killed = [mid for mid, (verdict, _) in results.items() if verdict == "KILLED"]
    equiv = {tool: [mid for mid, (verdict, why) in results.items() if verdict == "EQUIV" and f"by {tool} " in why]
             for tool in ("eqy", "sby")}
    known_ids = {row[0] for row in selected if row_status(row).startswith("known")}
    waived_ids = {row[0] for row in selected if row_status(row).startswith("waived")}
    waived = [mid for mid, (verdict, _) in results.items() if verdict == "SURVIVED" and mid in waived_ids]
    survived_known = [mid for mid, (verdict, _) in results.items() if verdict == "SURVIVED" and mid in known_ids]
    survived_new = [mid for mid, (verdict, _) in results.items()
                    if verdict == "SURVIVED" and mid not in known_ids | waived_ids]
    # A row listed as known whose test fails without a mutant is counted apart, and does not fail the run
    unjudged_known = [mid for mid, (verdict, _) in results.items() if verdict == "BASEFAIL" and mid in known_ids]
    not_run += [mid for mid, (verdict, _) in results.items()
                if verdict not in ("KILLED", "EQUIV", "SURVIVED") and mid not in unjudged_known]

    not_run.sort(key=lambda mid: order[mid])

    def listed(ids):
        return f"{len(ids)}" + (f" ({' '.join(ids)})" if ids else "")

    # Give the CPU time of the rows and of the unmutated runs, the costliest first
    costliest = sorted(row_cpu.items(), key=lambda item: -item[1])[:8]
    print(f"mutants: CPU time of the rows {sum(row_cpu.values()):.0f} s, of the unmutated runs "
          f"{sum(base_cpu.values()):.0f} s; costliest rows: " + ", ".join(f"{mid} {cpu:.0f} s" for mid, cpu in costliest))
    print("mutants: counts")
    print(f"  killed                                 {len(killed)}")
    print(f"  proved equivalent                      {len(equiv['eqy']) + len(equiv['sby'])} (by eqy "
          f"{listed(equiv['eqy'])}, by sby {listed(equiv['sby'])})")
    print(f"  survived, waived                       {listed(waived)}")
    print(f"  survived, listed as known              {listed(survived_known)}")
    print(f"  survived, not listed as known (fails)  {listed(survived_new)}")
    print(f"  not judged, its test fails unmutated   {listed(unjudged_known)} (listed as known)")
    print(f"  not run (fails)                        {listed(not_run)}")

    failures = []
    if len(waived_all) > 2:
        failures.append(f"{len(waived_all)} rows of the table are waived ({' '.join(waived_all)}), "
                        f"and at most two may be")
    if survived_new:
        failures.append(f"{len(survived_new)} survivor(s) not listed as known")
    if not_run:
        failures.append(f"{len(not_run)} row(s) not run")
    if failures:
        print("mutants: FAIL: " + "; ".join(failures))
        return 1
    print("mutants: PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
