#!/usr/bin/env python3
# =============================================================================
# coverage_report.py
# Merged line and branch coverage of the RTL
# =============================================================================
"""Merges the Verilator coverage files of the runs, writes the annotated
sources and the summary, and fails below the minimum or on a missing run."""

import argparse
import collections
import glob
import os
import re
import subprocess
import sys

RTL_PREFIX = "rtl/"
KINDS = ("line", "branch")


def read_points(path):
    """Yields (fields, count) for every point of one coverage file."""
    with open(path, encoding="utf-8", errors="replace") as handle:
        for text in handle:
            if not text.startswith("C '"):
                continue
            key, _, count = text.rstrip("\n").rpartition(" ")
            fields = {}
            for item in key[3:-1].split("\x01"):
                if "\x02" in item:
                    name, _, value = item.partition("\x02")
                    fields[name] = value
            yield fields, int(count)


def read_waivers(path):
    waivers = []
    with open(path, encoding="utf-8") as handle:
        for number, text in enumerate(handle, 1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            parts = [part.strip() for part in text.split("|")]
            if len(parts) != 3 or not all(parts):
                sys.exit(f"coverage: waiver line {number} needs file | fragment | reason")
            waivers.append({"file": parts[0], "fragment": parts[1], "reason": parts[2],
                            "line": number, "points": 0})
    return waivers


def source_line(cache, path, line):
    if path not in cache:
        try:
            with open(path, encoding="utf-8", errors="replace") as handle:
                cache[path] = handle.read().split("\n")
        except OSError:
            cache[path] = []
    lines = cache[path]
    return lines[line - 1] if 0 < line <= len(lines) else ""


def function_span(cache, path, fragment):
    """A fragment "function NAME" stands for the lines of that function."""
    match = re.fullmatch(r"function\s+(\w+)", fragment)
    if not match:
        return None
    source_line(cache, path, 1)
    start = None
    for number, text in enumerate(cache[path], 1):
        if start is None and re.search(r"\bfunction\b.*\b" + match.group(1) + r"\s*\(", text):
            start = number
        elif start is not None and re.search(r"\bendfunction\b", text):
            return (start, number)
    return (0, -1)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", required=True)
    parser.add_argument("--waivers", required=True)
    parser.add_argument("--minimum", type=float, required=True)
    parser.add_argument("--top", default="1")
    parser.add_argument("--filelist", default="rtl/dbs_top.f")
    parser.add_argument("runs", nargs="+")
    args = parser.parse_args()

    data_dir = os.path.join(args.build, "dat")
    problems = []
    run_lines = []

    # Runs and their data files
    data_files = []
    for done in args.runs:
        name = os.path.basename(done)[:-len(".done")]
        try:
            with open(done, encoding="utf-8") as handle:
                status = handle.read().strip()
        except OSError:
            status = f"{name}: not run"
        if name == "top":
            files = sorted(glob.glob(os.path.join(data_dir, "top_*.dat")))
        else:
            files = [path for path in [os.path.join(data_dir, name + ".dat")] if os.path.exists(path)]
        log = os.path.join(data_dir, name + ".log")
        result = ""
        if os.path.exists(log):
            with open(log, encoding="utf-8", errors="replace") as handle:
                summary = [text.strip() for text in handle
                           if re.fullmatch(r"\S+: \d+ passed, \d+ failed", text.strip())]
            result = summary[-1] if summary else "no result line"
        run_lines.append(f"{status:<34} {len(files):>3} data files   {result}")
        if not files:
            problems.append(f"{name} left no coverage data (see {log})")
        data_files.extend(files)

    if not data_files:
        print("coverage: no coverage data at all")
        return 1

    # Merge, annotate
    merged = os.path.join(args.build, "merged.dat")
    subprocess.run(["verilator_coverage", "--write", merged] + data_files, check=True,
                   stdout=subprocess.DEVNULL)
    subprocess.run(["verilator_coverage", "--annotate", os.path.join(args.build, "annotated"),
                    "--annotate-min", "1", merged], check=True, stdout=subprocess.DEVNULL)

    # Points of the RTL, one per source place over all instances and builds
    points = collections.defaultdict(int)
    covers = collections.defaultdict(int)
    for fields, count in read_points(merged):
        kind = fields.get("t", "")
        path = fields.get("f", "")
        if kind == "user" and os.path.basename(path) == "dbs_cover_bind.sv":
            covers[fields.get("o", "?")] += count
            continue
        if kind not in KINDS or not path.startswith(RTL_PREFIX):
            continue
        key = (path, int(fields.get("l", 0)), fields.get("n", ""), kind, fields.get("o", ""))
        points[key] += count

    waivers = read_waivers(args.waivers)
    cache = {}
    waived = set()
    for waiver in waivers:
        waiver["span"] = function_span(cache, waiver["file"], waiver["fragment"])
    for key in points:
        text = source_line(cache, key[0], key[1])
        for waiver in waivers:
            if waiver["file"] != key[0]:
                continue
            span = waiver["span"]
            if (span and span[0] <= key[1] <= span[1]) or (not span and waiver["fragment"] in text):
                waiver["points"] += 1
                waived.add(key)
    for waiver in waivers:
        if waiver["points"] == 0:
            problems.append(f"waiver line {waiver['line']} matches no point: {waiver['fragment']}")

    # Totals
    per_file = collections.defaultdict(lambda: {kind: [0, 0] for kind in KINDS})
    missed = []
    for key, count in sorted(points.items()):
        if key in waived:
            continue
        entry = per_file[key[0]][key[3]]
        entry[1] += 1
        if count > 0:
            entry[0] += 1
        else:
            missed.append(f"{key[0]}:{key[1]} {key[3]} {key[4]}")
    # A file of the engine without any point was never simulated
    with open(args.filelist, encoding="utf-8") as handle:
        listed = [text.strip() for text in handle
                  if text.strip().startswith(RTL_PREFIX) and text.strip().endswith(".sv")
                  and not text.strip().startswith(RTL_PREFIX + "pkg/")]
    unmeasured = [path for path in listed if path not in per_file]
    for path in unmeasured:
        problems.append(f"{path} has no coverage data, so it was not simulated by these runs")
    total = {kind: [sum(per_file[path][kind][0] for path in per_file),
                    sum(per_file[path][kind][1] for path in per_file)] for kind in KINDS}

    if args.top == "1":
        for name in sorted(covers):
            if covers[name] == 0:
                problems.append(f"cover point {name} was not hit")
        if not covers:
            problems.append("no cover point was recorded")

    def percent(pair):
        return 100.0 * pair[0] / pair[1] if pair[1] else 100.0

    out = []
    out.append("Coverage of rtl/ from Verilator line and branch points")
    out.append("")
    out.append("Runs")
    out.extend("  " + text for text in run_lines)
    if args.top != "1":
        out.append("  top-level testbench not included (COVERAGE_TOP=0)")
    out.append("")
    out.append(f"  {'File':<46} {'Lines':<19} {'Branches':<19}")
    for path in sorted(per_file):
        line, branch = per_file[path]["line"], per_file[path]["branch"]
        out.append(f"  {path:<46} {line[0]:>5}/{line[1]:<5} {percent(line):6.1f}%"
                   f" {branch[0]:>5}/{branch[1]:<5} {percent(branch):6.1f}%")
    out.append("")
    out.append(f"  Waived points: {len(waived)} by {len(waivers)} waivers")
    for waiver in waivers:
        out.append(f"    {waiver['file']} | {waiver['fragment']}: {waiver['points']} points")
    out.append("")
    out.append("Cover points of the test plan")
    if covers:
        for name in sorted(covers):
            out.append(f"  {name:<40} {'hit' if covers[name] else 'MISSED':<7} {covers[name]}")
    else:
        out.append("  none recorded (the top-level testbench did not run with the bind file)")
    out.append("")
    out.append("Uncovered points")
    out.extend("  " + text for text in missed)
    out.append("")
    for problem in problems:
        out.append("problem: " + problem)

    line_pct, branch_pct = percent(total["line"]), percent(total["branch"])
    ok = not problems and line_pct >= args.minimum and branch_pct >= args.minimum
    verdict = (f"coverage: line {line_pct:.1f}% ({total['line'][0]}/{total['line'][1]}), "
               f"branch {branch_pct:.1f}% ({total['branch'][0]}/{total['branch'][1]}), "
               f"minimum {args.minimum:g}%, {'PASS' if ok else 'FAIL'}")
    out.append(verdict)

    with open(os.path.join(args.build, "summary.txt"), "w", encoding="utf-8") as handle:
        handle.write("\n".join(out) + "\n")
    listing = False
    for text in out:
        if text == "Uncovered points":
            print(f"Uncovered points: {len(missed)}, listed in {args.build}/summary.txt")
            listing = True
        elif listing and text.startswith("  "):
            continue
        else:
            listing = False
            print(text)
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
