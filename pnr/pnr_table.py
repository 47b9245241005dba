#!/usr/bin/env python3
"""Results of make pnr as one table; a missing report, an unparsed line or a miss fails it."""
import json
import re
import sys
from pathlib import Path

FAIL_PATTERN = re.compile(r"(%Error|%Fatal|TEST FAILED|Assertion failed|\bERROR\b)")
CORNERS = ("WC", "BC")


class Miss(Exception):
    pass


def read(path):
    if not path.is_file():
        raise Miss(f"missing {path}")
    return path.read_text(errors="replace")


def simulation(run_dir):
    """Result of one gate-level run: exit 0, a TEST PASSED line and no failure message."""
    log = read(run_dir / "test.log")
    status = read(run_dir / "status.txt").strip()
    measured = [line for line in log.splitlines() if "cycles checked" in line or
                line.startswith("MEASURED")]
    if status != "exit 0":
        return False, f"simulator {status}"
    if FAIL_PATTERN.search(log):
        return False, "failure message in test.log"
    if "TEST PASSED" not in log:
        return False, "no TEST PASSED line"
    return True, "; ".join(measured) or "passed"


def synthesis(pnr_dir, top):
    summary = read(pnr_dir / f"synth/{top}/summary.txt")
    values = dict(line.split(" ", 1) for line in summary.splitlines() if " " in line)
    if values.get("status") != "synthesized":
        raise Miss(f"synthesis status {values.get('status')}")
    return values


def layout(pnr_dir, top):
    base = pnr_dir / "flow"
    reports = base / f"reports/asap7/{top}/base"
    logs = base / f"logs/asap7/{top}/base"
    rows = {}

    text = read(reports / "6_layout.rpt")
    for corner in CORNERS:
        for check in ("setup", "hold"):
            match = re.search(rf"^slack {corner} {check} (\S+) (\S+)$", text, re.M)
            if not match:
                raise Miss(f"no {corner} {check} slack in 6_layout.rpt")
            rows[(corner, check)] = (float(match[1]), float(match[2]))
    match = re.search(r"^nets routed (\d+) unrouted (\d+)$", text, re.M)
    if not match:
        raise Miss("no net count in 6_layout.rpt")
    nets = (int(match[1]), int(match[2]))

    route = json.loads(read(logs / "5_2_route.json"))
    key = "detailedroute__route__drc_errors"
    if key not in route:
        raise Miss(f"no {key} in 5_2_route.json")
    drc = int(route[key])

    paths = read(reports / "6_corner_paths.rpt")
    return rows, nets, drc, paths


def worst_path(paths, corner, check):
    """Start and end of the first path printed for a corner and check."""
    for block in paths.split("Startpoint: ")[1:]:
        start = block.split()[0]
        end = re.search(r"Endpoint: (\S+)", block)
        scene = re.search(r"(?:Corner|Scene): (\S+)", block)
        kind = re.search(r"Path Type: (\S+)", block)
        if scene and kind and scene[1] == corner and kind[1] == ("max" if check == "setup" else "min"):
            return f"{start} -> {end[1] if end else '?'}"
    return "?"


def main():
    if sys.argv[1] == "--sim":
        run_dir = Path(sys.argv[2])
        ok, note = simulation(run_dir)
        print(f"{run_dir.name}: {'pass' if ok else 'FAIL'} ({note})")
        return 0 if ok else 1

    pnr_dir = Path(sys.argv[1])
    top = sys.argv[2] if len(sys.argv) > 2 else "vg_top"
    failures = []
    lines = []

    def row(item, value, ok=True):
        lines.append(f"| {item:<34} | {value}")
        if not ok:
            failures.append(item)

    try:
        values = synthesis(pnr_dir, top)
        row(f"{top} cells after synthesis", values.get("cells", "?"))
        row("registers", values.get("registers", "?"))
        row("macros", values.get("macros", "?"))
    except Miss as miss:
        row("synthesis", str(miss), False)

    try:
        rows, nets, drc, paths = layout(pnr_dir, top)
        for (corner, check), (slack, tns) in rows.items():
            row(f"{corner} {check} slack, tns (ps)", f"{slack:.1f}, {tns:.1f}  "
                f"{worst_path(paths, corner, check)}", slack >= 0)
        row("nets routed, unrouted", f"{nets[0]}, {nets[1]}", nets[1] == 0 and nets[0] > 0)
        row("router DRC violations", str(drc), drc == 0)
    except (Miss, ValueError) as miss:
        row("layout", str(miss), False)

    try:
        status = read(pnr_dir / "equiv/status.txt").strip()
        row("equivalence, routed netlist", status, status == "exit 0")
    except Miss as miss:
        row("equivalence, routed netlist", str(miss), False)

    for name, label in (("gate", "top-level test, synthesized"), ("reset", "reset from X, routed")):
        if top != "vg_top":
            row(label, "not run, the gate-level runs are of the top only")
            continue
        try:
            ok, note = simulation(pnr_dir / name)
            row(label, f"{'pass' if ok else 'FAIL'} ({note})", ok)
        except Miss as miss:
            row(label, str(miss), False)

    table = "\n".join(lines)
    (pnr_dir / "summary.txt").write_text(table + "\n")
    print(table)
    if failures:
        print("make pnr failed: " + ", ".join(failures))
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
