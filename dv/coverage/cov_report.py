#!/usr/bin/env python3
"""Coverage report"""

import argparse
import os
import re
import sys

POINT_RE = re.compile(r"^C '(.*)' (\d+)$")
COVER_RE = re.compile(r"(?:(\w+)\s*:\s*)?\bcover\s+property\b")
# Verilator files an if or case arm under type line when the arm has lines of its own, and under type
# branch (with ternary arms and implicit elses) otherwise, so arms are taken from both types.
ARM_COMMENTS = {"if", "else", "elsif", "case"}


def parse_lines(text):
    # Expand a span such as 117,119,126-131
    lines = set()
    for part in text.split(","):
        if not part:
            continue
        low, _, high = part.partition("-")
        lines.update(range(int(low), int(high or low) + 1))
    return lines


def normal(path, root):
    return os.path.relpath(os.path.normpath(os.path.join(root, path)), root)


def read_data(path, root, errors):
    points = []
    with open(path, errors="replace") as handle:
        for line_no, line in enumerate(handle, 1):
            line = line.rstrip("\n")
            if line.startswith("#") and line_no == 1:
                continue
            match = POINT_RE.match(line)
            if not match:
                errors.append(f"{path}:{line_no}: unparsed line")
                continue
            fields = {}
            for item in match.group(1).split("\x01"):
                if item:
                    key, _, value = item.partition("\x02")
                    fields[key] = value
            if "f" not in fields or "l" not in fields or "t" not in fields:
                errors.append(f"{path}:{line_no}: point without file, line or type")
                continue
            try:
                fields["lines"] = parse_lines(fields.get("S", ""))
                fields["l"] = int(fields["l"])
            except ValueError:
                errors.append(f"{path}:{line_no}: bad line number or span")
                continue
            fields["f"] = normal(fields["f"], root)
            fields["count"] = int(match.group(2))
            points.append(fields)
    return points


def find_text(source, text):
    # Find every run of whole lines that reads as the text, taking runs of white space as one space
    want = " ".join(text.split())
    found = []
    for start, line in enumerate(source):
        joined = " ".join(line.split())
        if not joined:
            continue
        end = start
        while joined != want and want.startswith(joined + " ") and end + 1 < len(source):
            end += 1
            more = " ".join(source[end].split())
            if more:
                joined += " " + more
        if joined == want:
            found.append(set(range(start + 1, end + 2)))
    return found


def read_exclusions(path, root, errors):
    entries = []
    with open(path) as handle:
        for line_no, line in enumerate(handle, 1):
            text = line.strip()
            if not text or text.startswith("#"):
                continue
            where = f"{path}:{line_no}"
            file_name, rest = (text.split(None, 1) + [""])[:2]
            if rest.startswith("*"):
                anchor, reason = None, rest[1:].strip()
            elif rest.startswith('"') and rest.find('"', 1) > 1:
                close = rest.find('"', 1)
                anchor, reason = rest[1:close], rest[close + 1:].strip()
            else:
                errors.append(f"{where}: give the excluded lines as their text in double quotes, or * for the "
                              "whole file")
                continue
            if not reason:
                errors.append(f"{where}: each exclusion needs a file, its lines or *, and a reason")
                continue
            if not os.path.isfile(os.path.join(root, file_name)):
                errors.append(f"{where}: no file {file_name}")
                continue
            lines = None
            if anchor is not None:
                with open(os.path.join(root, file_name), errors="replace") as source:
                    found = find_text(source.read().splitlines(), anchor)
                if len(found) != 1:
                    places = ", ".join(span_text(match) for match in found)
                    errors.append(f"{where}: the text \"{anchor}\" matches {len(found)} places in {file_name}"
                                  + (f" (lines {places})" if places else "") + ", and it must match exactly one")
                    continue
                lines = found[0]
            entries.append({"file": normal(file_name, root), "lines": lines, "anchor": anchor, "reason": reason,
                            "where": where, "used": False})
    return entries


def declared_covers(dv_dir, root):
    # Find every cover property in the testbench sources, skipping comments
    found = []
    for folder, _, names in os.walk(dv_dir):
        for name in sorted(names):
            if not name.endswith((".sv", ".svh", ".v")):
                continue
            path = normal(os.path.join(folder, name), root)
            in_block = False
            with open(os.path.join(root, path), errors="replace") as handle:
                for line_no, line in enumerate(handle, 1):
                    code = ""
                    rest = line
                    while rest:
                        if in_block:
                            end = rest.find("*/")
                            if end < 0:
                                rest = ""
                            else:
                                in_block, rest = False, rest[end + 2:]
                        else:
                            start = rest.find("/*")
                            code += rest if start < 0 else rest[:start]
                            rest = "" if start < 0 else rest[start + 2:]
                            in_block = start >= 0
                    match = COVER_RE.search(code.split("//", 1)[0])
                    if match:
                        found.append((path, line_no, match.group(1) or "unnamed"))
    return found


def span_text(lines):
    ranges = []
    for line in sorted(lines):
        if ranges and line == ranges[-1][1] + 1:
            ranges[-1][1] = line
        else:
            ranges.append([line, line])
    return ",".join(str(low) if low == high else f"{low}-{high}" for low, high in ranges)


def percent(hit, total):
    return f"{100.0 * hit / total:5.1f}%" if total else "    -"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--data", required=True)
    parser.add_argument("--compiled", required=True)
    parser.add_argument("--cases", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--rtl", default="rtl")
    parser.add_argument("--dv", default="dv")
    parser.add_argument("--min", type=float, default=90.0)
    parser.add_argument("--details", default="")
    args = parser.parse_args()

    root = os.getcwd()
    errors = []
    checks = []

    # Read the run's outputs
    for path in (args.data, args.compiled, args.cases):
        if not os.path.isfile(path):
            errors.append(f"missing {path}: the coverage run produced no data")
    if errors:
        for error in errors:
            print("ERROR " + error)
        print("0 passed, 1 failed")
        return 1
    print(f"reading {args.data}", flush=True)
    points = read_data(args.data, root, errors)
    with open(args.compiled) as handle:
        compiled = {line.strip() for line in handle if line.strip()}
    with open(args.cases) as handle:
        words = handle.read().split()
    if len(words) != 3 or words[1] != "0":
        errors.append(f"{args.cases}: the coverage run had failing cases")
    exclusion_errors = []
    exclusions = read_exclusions(args.exclusions, root, exclusion_errors)

    # Sum each RTL point over instances and runs
    rtl_prefix = args.rtl.rstrip("/") + "/"
    code = {}
    covers = {}
    for point in points:
        path = point["f"]
        if path.startswith(rtl_prefix) and point["t"] in ("line", "branch"):
            key = (path, point["l"], point.get("n", ""), point["t"], point.get("o", ""))
            entry = code.setdefault(key, {"count": 0, "lines": set()})
            entry["count"] += point["count"]
            entry["lines"] |= point["lines"]
        elif path.startswith(args.dv.rstrip("/") + "/") and point["t"] in ("user", "covergroup"):
            if point["t"] == "user":
                name = f"{path}:{point['l']} {point.get('o', '')}"
            else:
                name = f"{path}:{point['l']} covergroup bin {point.get('h', '')}"
            entry = covers.setdefault(name, {"count": 0, "file": path, "line": point["l"]})
            entry["count"] += point["count"]

    # Collect lines and branch arms per file
    # A source line counts once and is hit when any point that spans it was hit.
    files = {}
    for (path, line, column, kind, comment), entry in code.items():
        record = files.setdefault(path, {"lines": {}, "arms": {}})
        for number in entry["lines"]:
            record["lines"][number] = record["lines"].get(number, False) or entry["count"] > 0
        if kind == "branch" or comment in ARM_COMMENTS:
            record["arms"][(line, comment, column, kind)] = {"hit": entry["count"] > 0, "lines": entry["lines"]}

    # Apply exclusions
    excluded_lines = excluded_arms = 0
    whole_files = set()
    for item in exclusions:
        record = files.get(item["file"])
        if item["lines"] is None:
            whole_files.add(item["file"])
            item["used"] = True
            if record:
                excluded_lines += len(record["lines"])
                excluded_arms += len(record["arms"])
                del files[item["file"]]
            continue
        if not record:
            continue
        for number in sorted(item["lines"] & set(record["lines"])):
            del record["lines"][number]
            excluded_lines += 1
            item["used"] = True
        for key in list(record["arms"]):
            arm = record["arms"][key]
            if key[0] in item["lines"] or (arm["lines"] and arm["lines"] <= item["lines"]):
                del record["arms"][key]
                excluded_arms += 1
                item["used"] = True
    for item in exclusions:
        if not item["used"]:
            exclusion_errors.append(f"{item['where']}: exclusion matches no measured line or branch")

    # Print the table per file, unit and in total
    expected = set()
    for folder, _, names in os.walk(args.rtl):
        expected |= {normal(os.path.join(folder, name), root) for name in names if name.endswith((".v", ".sv"))}
    units = {}
    for path in sorted(set(files) | expected):
        unit = path[len(rtl_prefix):].split("/", 1)[0] if "/" in path[len(rtl_prefix):] else "."
        units.setdefault(unit, []).append(path)
    width = max((len(path) for paths in units.values() for path in paths), default=24)
    print(f"{'unit':6} {'file':{width}} {'lines':>13} {'':6} {'branches':>13} {'':6}")
    total = [0, 0, 0, 0]
    unmeasured = []
    for unit in sorted(units):
        sums = [0, 0, 0, 0]
        for path in units[unit]:
            if path in whole_files:
                print(f"{unit:6} {path:{width}} {'excluded':>13}")
                continue
            if path not in files:
                if path in compiled:
                    print(f"{unit:6} {path:{width}} {'no points':>13}")
                else:
                    print(f"{unit:6} {path:{width}} {'not in a bench that gave data':>31}")
                    unmeasured.append(path)
                continue
            record = files[path]
            row = [sum(record["lines"].values()), len(record["lines"]),
                   sum(arm["hit"] for arm in record["arms"].values()), len(record["arms"])]
            sums = [a + b for a, b in zip(sums, row)]
            print(f"{unit:6} {path:{width}} {row[0]:6}/{row[1]:<6} {percent(row[0], row[1])} "
                  f"{row[2]:6}/{row[3]:<6} {percent(row[2], row[3])}")
        if sums[1] or sums[3]:
            print(f"{unit:6} {'unit ' + unit:{width}} {sums[0]:6}/{sums[1]:<6} {percent(sums[0], sums[1])} "
                  f"{sums[2]:6}/{sums[3]:<6} {percent(sums[2], sums[3])}")
        total = [a + b for a, b in zip(total, sums)]
    print(f"{'total':6} {'measured RTL':{width}} {total[0]:6}/{total[1]:<6} {percent(total[0], total[1])} "
          f"{total[2]:6}/{total[3]:<6} {percent(total[2], total[3])}")
    print(f"excluded: {excluded_lines} lines and {excluded_arms} branch arms from {len(exclusions)} entries")
    for item in exclusions:
        if item["lines"] is None:
            print(f"  {item['file']} *: {item['reason']}")
        else:
            print(f"  {item['file']} {span_text(item['lines'])} [{item['anchor']}]: {item['reason']}")

    # Write the uncovered lines and arms for review
    if args.details:
        with open(args.details, "w") as handle:
            for path in sorted(files):
                record = files[path]
                lines = {number for number, hit in record["lines"].items() if not hit}
                arms = sorted(f"{key[0]}:{key[1]}" for key, arm in record["arms"].items() if not arm["hit"])
                if lines or arms:
                    handle.write(f"{path}\n  lines: {span_text(lines) or '-'}\n  arms: {' '.join(arms) or '-'}\n")
        print(f"uncovered lines and arms: {args.details}")

    # Check the cover points declared in the testbench
    declared = declared_covers(args.dv, root)
    hit_covers = sorted(name for name, entry in covers.items() if entry["count"] > 0)
    never_hit = sorted(name for name, entry in covers.items() if entry["count"] == 0)
    seen = {(entry["file"], entry["line"]) for entry in covers.values()}
    not_run = [f"{path}:{line} {name}" for path, line, name in declared if (path, line) not in seen]
    print(f"cover points: {len(hit_covers)} of {len(covers)} hit, {len(declared)} cover properties declared in "
          f"{args.dv}/")
    if not covers:
        print("  no cover property or covergroup bin in the testbench reached the data")
    for name in never_hit:
        print(f"  never hit: {name}")
    for name in not_run:
        print(f"  not in the data: {name}")

    # Judge
    lines_ok = total[1] > 0 and 100.0 * total[0] / total[1] >= args.min
    arms_ok = total[3] > 0 and 100.0 * total[2] / total[3] >= args.min
    checks.append(("every case passed and its data parsed", not errors))
    checks.append(("every exclusion well formed, with a reason, and in use", not exclusion_errors))
    checks.append(("every RTL file in a bench that gave data", not unmeasured))
    checks.append((f"line coverage at least {args.min:g}%", lines_ok))
    checks.append((f"branch coverage at least {args.min:g}%", arms_ok))
    checks.append(("cover points declared, run and hit", bool(covers) and not never_hit and not not_run))
    for error in (errors + exclusion_errors)[:50]:
        print("ERROR " + error)
    if len(errors) + len(exclusion_errors) > 50:
        print(f"ERROR ... and {len(errors) + len(exclusion_errors) - 50} more")
    for name, ok in checks:
        print(f"{'PASS' if ok else 'FAIL'}  {name}")
    passed = sum(ok for _, ok in checks)
    print(f"{passed} passed, {len(checks) - passed} failed")
    return 0 if passed == len(checks) else 1


if __name__ == "__main__":
    sys.exit(main())
