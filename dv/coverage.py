#!/usr/bin/env python3
"""Merges the suite's coverage data and reports line, branch and cover-point coverage."""
import argparse
import collections
import glob
import os
import re
import shlex
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
sys.path.insert(0, os.path.join(ROOT, "dv"))
import tests as test_list  # noqa: E402

UNITS = ["csr", "ctx", "evpipe", "rpalu", "recip", "twheel", "txacct", "np", "pacer", "txarb",
         "stats", "top"]
BRANCH_KINDS = {"if", "else", "elsif", "case"}
LIMIT = 90.0


def read_points(path):
    """Yields (fields, count) for every point of a coverage data file."""
    with open(path, encoding="utf-8", errors="replace") as src:
        for line in src:
            if not line.startswith("C '"):
                continue
            key, count = line[3:].rstrip().rsplit("' ", 1)
            fields = dict(item.split("\x02", 1) for item in key.split("\x01") if "\x02" in item)
            yield fields, int(count)


def source_lines(spec):
    """Line numbers of a point's statement list, such as '12,14-16'."""
    lines = set()
    for part in spec.split(","):
        if "-" in part:
            first, last = part.split("-")
            lines.update(range(int(first), int(last) + 1))
        elif part:
            lines.add(int(part))
    return lines


def relative(path):
    path = os.path.normpath(path if os.path.isabs(path) else os.path.join(ROOT, path))
    return os.path.relpath(path, ROOT)


def unit_of(path):
    name = os.path.basename(path)
    for unit in UNITS:
        if name == f"vg_{unit}.sv" or name.startswith(f"vg_{unit}_"):
            return unit
    return "shared"


def block_end(text, first):
    """Last line of the block opened on line `first`: a conditional to its `endif, else begin
    to end."""
    opener, closer = ("`if", "`endif") if "`if" in text[first - 1] else ("begin", "end")
    depth = 0
    for number in range(first, len(text) + 1):
        for word in re.findall(r"`?\w+", text[number - 1].split("//")[0]):
            if word.startswith(opener):
                depth += 1
            elif word == closer:
                depth -= 1
                if depth == 0:
                    return number
    return len(text)


def read_exclusions(path, problems):
    """Rows of file pattern, lines, anchor text and reason, as (file, first, last, row, reason).
    Lines are N or N-M with the anchor on line N, * for the whole file (first and last None),
    or block for every block opened on a line holding the anchor."""
    spans = []
    with open(path) as src:
        for number, line in enumerate(src, 1):
            if not line.strip() or line.startswith("#"):
                continue
            cols = line.rstrip("\n").split("\t")
            if len(cols) != 4 or not cols[3].strip():
                problems.append(f"{relative(path)}:{number}: need file, lines, anchor and reason")
                continue
            pattern, span, anchor, reason = cols
            files = sorted(relative(p) for p in glob.glob(os.path.join(ROOT, pattern)))
            found = 0
            for file_name in files:
                with open(os.path.join(ROOT, file_name)) as rtl:
                    text = rtl.read().splitlines()
                if span == "*":
                    spans.append((file_name, None, None, number, reason))
                    found += 1
                elif span == "block":
                    for first, content in enumerate(text, 1):
                        if anchor in content:
                            spans.append((file_name, first, block_end(text, first), number,
                                          reason))
                            found += 1
                else:
                    first, _, last = span.partition("-")
                    first, last = int(first), int(last or first)
                    if first <= len(text) and anchor in text[first - 1]:
                        spans.append((file_name, first, last, number, reason))
                        found += 1
            if not found:
                problems.append(f"exclusion on line {number} of {relative(path)} matches no "
                                f"source line: {pattern} {span} '{anchor}'")
    return spans


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("--build", default=os.path.join(ROOT, "build", "coverage"))
    ap.add_argument("--tool", default="verilator_coverage",
                    help="command of the coverage merger")
    ap.add_argument("--exclusions", default=os.path.join(ROOT, "dv", "cover", "exclusions.tsv"))
    ap.add_argument("names", nargs="*", help="tests whose data is expected (default: all)")
    args = ap.parse_args()
    problems = []

    # Data of every simulated test
    tests = [t for t in test_list.TESTS if t.top and (not args.names or t.name in args.names
                                                       or t.group in args.names)]
    data = {}
    for t in tests:
        path = os.path.join(args.build, "tests", t.name, "coverage.dat")
        if os.path.exists(path):
            data[t.name] = path
        elif t.known("verilator"):
            print(f"coverage: no data from {t.name}, which is listed as a known issue")
        else:
            problems.append(f"no coverage data from test {t.name}")
    if not data:
        print("coverage: no data")
        return 1

    out = os.path.join(args.build, "report")
    os.makedirs(out, exist_ok=True)
    merged = os.path.join(out, "merged.dat")
    tool = shlex.split(args.tool)
    for cmd in (tool + ["-write", merged] + sorted(data.values()),
                tool + ["--annotate", os.path.join(out, "annotated"), "--annotate-min", "1",
                        merged]):
        res = subprocess.run(cmd, capture_output=True, text=True)
        if res.returncode != 0:
            print(res.stdout + res.stderr)
            print(f"coverage: {' '.join(cmd[:2])} failed")
            return 1

    # Lines and branches of rtl/, each point merged over instances
    line_count = collections.defaultdict(int)
    branch_count = collections.defaultdict(int)
    for fields, count in read_points(merged):
        if fields.get("t") not in ("line", "branch"):
            continue
        path = relative(fields["f"])
        if not path.startswith("rtl" + os.sep):
            continue
        for number in source_lines(fields.get("S", "")):
            line_count[(path, number)] = max(line_count[(path, number)], count)
        if fields["t"] == "branch" or fields.get("o") in BRANCH_KINDS:
            branch_count[(path, int(fields["l"]), fields.get("n"), fields["o"])] += count

    exclusions = read_exclusions(args.exclusions, problems)
    excluded_files = {span[0] for span in exclusions if span[1] is None}
    excluded_points = collections.defaultdict(int)

    def excluded(path, number):
        for span in exclusions:
            if span[0] == path and (span[1] is None or span[1] <= number <= span[2]):
                excluded_points[span] += 1
                return True
        return False

    line_count = {k: v for k, v in line_count.items() if not excluded(*k)}
    branch_count = {k: v for k, v in branch_count.items() if not excluded(k[0], k[1])}

    # Per file, unit and overall
    sources = sorted(relative(p) for p in glob.glob(os.path.join(ROOT, "rtl", "**", "*.sv*"),
                                                     recursive=True))
    table = {}
    for path in sources:
        lines = [v for (p, _), v in line_count.items() if p == path]
        branches = [v for k, v in branch_count.items() if k[0] == path]
        if path in excluded_files:
            continue
        if not lines:
            problems.append(f"no coverage data for {path}")
        table[path] = (sum(v > 0 for v in lines), len(lines),
                       sum(v > 0 for v in branches), len(branches))

    def row(name, lh, lt, bh, bt):
        return (f"{name:36s} {percent(lh, lt):6.1f}% {lh:6d}/{lt:<6d} "
                f"{percent(bh, bt):6.1f}% {bh:6d}/{bt:<6d}")

    report = [f"{'file':36s} {'lines':>22s} {'branches':>22s}"]
    units = collections.defaultdict(lambda: [0, 0, 0, 0])
    for path, counts in table.items():
        report.append(row(path, *counts))
        for index, value in enumerate(counts):
            units[unit_of(path)][index] += value
    report.append("")
    for unit in UNITS + ["shared"]:
        if unit in units:
            report.append(row(f"unit {unit}", *units[unit]))
    total = [sum(c[i] for c in table.values()) for i in range(4)]
    report.append(row("overall", *total))
    report.append("")
    report.append("lines and branches not hit")
    for path, number in sorted(k for k, v in line_count.items() if v == 0):
        report.append(f"{path}:{number} line")
    for path, number, _, kind in sorted(k for k, v in branch_count.items() if v == 0):
        report.append(f"{path}:{number} {kind}")
    report.append("")
    report.append("exclusions (file, lines, points, reason)")
    for span in exclusions:
        lines = "whole file" if span[1] is None else f"{span[1]}-{span[2]}"
        report.append(f"{span[0]} {lines} {excluded_points[span]}: {span[4]}")

    # Cover points of dv/cover, summed over instances, with the tests that hit each
    hits = collections.defaultdict(int)
    by_test = collections.defaultdict(list)
    for name, path in sorted(data.items()):
        seen = collections.defaultdict(int)
        for fields, count in read_points(path):
            if fields.get("t") not in ("user", "covergroup"):
                continue
            if not relative(fields.get("f", "")).startswith(os.path.join("dv", "cover")):
                continue
            point = fields["o"] if fields["t"] == "user" else fields["h"]
            seen[point] += count
        for point, count in seen.items():
            hits[point] += count
            if count:
                by_test[point].append(name)
    if not hits:
        problems.append("no cover points in the coverage data")
    report.append("")
    report.append(f"{'cover point':44s} {'hits':>10s}  tests")
    for point in sorted(hits):
        names = by_test[point]
        shown = " ".join(names[:4]) + (f" and {len(names) - 4} more" if len(names) > 4 else "")
        report.append(f"{point:44s} {hits[point]:10d}  {shown}")
        if hits[point] == 0:
            problems.append(f"cover point {point} never hit")

    if percent(total[0], total[1]) < LIMIT:
        problems.append(f"line coverage {percent(total[0], total[1]):.1f}% is below {LIMIT}%")
    if percent(total[2], total[3]) < LIMIT:
        problems.append(f"branch coverage {percent(total[2], total[3]):.1f}% is below {LIMIT}%")

    with open(os.path.join(out, "coverage.txt"), "w") as dst:
        dst.write("\n".join(report + problems) + "\n")
    print("\n".join(report))
    for problem in problems:
        print(f"coverage: {problem}")
    print(f"coverage: {'FAIL' if problems else 'PASS'}, report in {relative(out)}")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
