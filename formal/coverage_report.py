#!/usr/bin/env python3
# =============================================================================
# coverage_report.py
# Waivers and limits on the merged RTL coverage
# =============================================================================
"""Merges the runs' data with verilator_coverage, drops the waived points,
reads verilator_coverage's summary and checks it against the minimum, the
waiver reasons and the test plan's cover points."""

import argparse
import os
import re
import subprocess
import sys

RTL_PREFIX = "rtl/"
COVER_FILE = "dbs_cover_bind.sv"
# One point per source place: the hierarchy and the parameter set are left
# out, so the instances of a module count once
PLACE_FIELDS = ("f", "l", "n", "t", "o", "S")


def parse_point(text):
    key, _, count = text.rstrip("\n").rpartition(" ")
    fields = {}
    for item in key[3:-1].split("\x01"):
        if "\x02" in item:
            name, _, value = item.partition("\x02")
            fields[name] = value
    return fields, int(count)


def place_point(fields, count):
    fields = dict(fields, f=os.path.relpath(os.path.abspath(fields.get("f", ""))))
    kept = [(name, fields[name]) for name in PLACE_FIELDS if name in fields]
    module = os.path.splitext(os.path.basename(fields["f"]))[0]
    kept.append(("page", f"v_{fields.get('t', '')}/{module}"))
    return "C '" + "".join(f"\x01{name}\x02{value}" for name, value in kept) + f"' {count}\n", fields


def read_waivers(path, problems):
    waivers = []
    with open(path, encoding="utf-8") as handle:
        for number, text in enumerate(handle, 1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            parts = [part.strip() for part in text.split("|")]
            if len(parts) != 3 or not all(parts):
                problems.append(f"waiver line {number} needs file | fragment | reason")
                continue
            waivers.append({"file": parts[0], "fragment": parts[1], "line": number,
                            "points": 0, "span": None})
    return waivers


def source_lines(cache, path):
    if path not in cache:
        try:
            with open(path, encoding="utf-8", errors="replace") as handle:
                cache[path] = handle.read().split("\n")
        except OSError:
            cache[path] = []
    return cache[path]


def function_span(lines, fragment):
    """A fragment "function NAME" stands for the lines of that function."""
    match = re.fullmatch(r"function\s+(\w+)", fragment)
    if not match:
        return None
    start = None
    for number, text in enumerate(lines, 1):
        if start is None and re.search(r"\bfunction\b.*\b" + match.group(1) + r"\s*\(", text):
            start = number
        elif start is not None and re.search(r"\bendfunction\b", text):
            return (start, number)
    return (0, -1)


def waived(waivers, cache, path, line):
    hit = False
    for waiver in waivers:
        if waiver["file"] != path:
            continue
        lines = source_lines(cache, path)
        if waiver["span"] is None:
            waiver["span"] = function_span(lines, waiver["fragment"]) or ()
        span = waiver["span"]
        text = lines[line - 1] if 0 < line <= len(lines) else ""
        if (span and span[0] <= line <= span[1]) or (not span and waiver["fragment"] in text):
            waiver["points"] += 1
            hit = True
    return hit


def summary(path):
    result = subprocess.run(["verilator_coverage", "--report", "summary", path],
                            capture_output=True, text=True, check=True)
    figures = {}
    for text in result.stdout.splitlines():
        match = re.fullmatch(r"\s*(\w+)\s*:\s*[\d.]+%\s*\(\s*(\d+)/\s*(\d+)\)", text)
        if match:
            figures[match.group(1)] = (int(match.group(2)), int(match.group(3)))
    return result.stdout, figures


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", required=True)
    parser.add_argument("--dat", required=True)
    parser.add_argument("--waivers", required=True)
    parser.add_argument("--minimum", type=float, required=True)
    parser.add_argument("--filelist", default="rtl/dbs_top.f")
    parser.add_argument("runs", nargs="+")
    args = parser.parse_args()
    problems = []
    os.makedirs(args.build, exist_ok=True)

    # Data of every run
    data = []
    for run in args.runs:
        path = os.path.join(args.dat, run + ".dat")
        if os.path.exists(path) and os.path.getsize(path) > 0:
            data.append(path)
        else:
            problems.append(f"run {run} left no coverage data")
    if not data:
        print("coverage: no coverage data at all, FAIL")
        return 1
    merged = os.path.join(args.build, "merged.dat")
    subprocess.run(["verilator_coverage", "--write", merged] + data, check=True)

    # Source places of the RTL, without the waived ones
    waivers = read_waivers(args.waivers, problems)
    cache = {}
    covers = {}
    files = set()
    rtl = os.path.join(args.build, "rtl.dat")
    with open(merged, encoding="utf-8", errors="replace") as source, \
            open(rtl, "w", encoding="utf-8") as target:
        for text in source:
            if not text.startswith("C '"):
                target.write(text)
                continue
            fields, count = parse_point(text)
            point, fields = place_point(fields, count)
            if fields.get("t") == "user" and os.path.basename(fields["f"]) == COVER_FILE:
                name = fields.get("o", "?")
                covers[name] = covers.get(name, 0) + count
                continue
            if fields.get("t") not in ("line", "branch") or not fields["f"].startswith(RTL_PREFIX):
                continue
            files.add(fields["f"])
            if not waived(waivers, cache, fields["f"], int(fields.get("l", 0))):
                target.write(point)
    for waiver in waivers:
        if waiver["points"] == 0:
            problems.append(f"waiver line {waiver['line']} matches no point: {waiver['fragment']}")

    # A file of the engine without any point was never simulated
    with open(args.filelist, encoding="utf-8") as handle:
        listed = [text.strip() for text in handle if re.fullmatch(r"rtl/(?!pkg/)\S+\.sv", text.strip())]
    for path in listed:
        if path not in files:
            problems.append(f"{path} has no coverage data, so no run simulated it")

    # Figures from verilator_coverage
    report, figures = summary(rtl)
    subprocess.run(["verilator_coverage", "--annotate", os.path.join(args.build, "annotated"),
                    "--annotate-min", "1", rtl], check=True, stdout=subprocess.DEVNULL)
    subprocess.run(["verilator_coverage", "--write-info", os.path.join(args.build, "rtl.info"), rtl],
                   check=True)
    percent = {}
    for kind in ("line", "branch"):
        if kind not in figures or figures[kind][1] == 0:
            problems.append(f"verilator_coverage reported no {kind} figure")
            percent[kind] = 0.0
        else:
            percent[kind] = 100.0 * figures[kind][0] / figures[kind][1]
            if percent[kind] < args.minimum:
                problems.append(f"{kind} coverage {percent[kind]:.1f}% is below {args.minimum:g}%")

    # Cover points of the test plan
    if not covers:
        problems.append("no cover point of the test plan was recorded")
    for name in sorted(covers):
        if covers[name] == 0:
            problems.append(f"cover point {name} was not hit")

    out = [f"Runs: {len(data)} of {len(args.runs)} with data", "", report.rstrip(), ""]
    out.append(f"Waived points: {sum(waiver['points'] for waiver in waivers)} "
               f"by {len(waivers)} waivers")
    out.append("")
    out.append("Cover points of the test plan")
    for name in sorted(covers):
        out.append(f"  {name:<40} {'hit' if covers[name] else 'MISSED':<7} {covers[name]}")
    out.append("")
    out.extend("problem: " + problem for problem in problems)
    verdict = "PASS" if not problems else "FAIL"
    out.append(f"coverage: line {percent['line']:.1f}% ({figures.get('line', (0, 0))[0]}/"
               f"{figures.get('line', (0, 0))[1]}), branch {percent['branch']:.1f}% "
               f"({figures.get('branch', (0, 0))[0]}/{figures.get('branch', (0, 0))[1]}), "
               f"minimum {args.minimum:g}%, {verdict}")
    with open(os.path.join(args.build, "summary.txt"), "w", encoding="utf-8") as handle:
        handle.write("\n".join(out) + "\n")
    print("\n".join(out))
    print(f"Uncovered lines are marked in {args.build}/annotated")
    return 0 if not problems else 1


if __name__ == "__main__":
    sys.exit(main())
