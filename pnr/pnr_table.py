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
    base = pnr_dir / "flow" / top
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
    for corner in CORNERS:
        for check in ("recovery", "removal"):
            match = re.search(rf"^slack {corner} {check} (\S+)$", text, re.M)
            if not match:
                raise Miss(f"no {corner} {check} slack in 6_layout.rpt")
            rows[(corner, check)] = (None if match[1] == "none" else float(match[1]), None)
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
    """Start and end of the worst clocked path printed for a corner and check."""
    worst = None
    for block in paths.split("Startpoint: ")[1:]:
        start = block.split()[0]
        end = re.search(r"Endpoint: (\S+)", block)
        scene = re.search(r"(?:Corner|Scene): (\S+)", block)
        kind = re.search(r"Path Type: (\S+)", block)
        slack = re.search(r"(-?[0-9.]+)\s+slack \(", block)
        if re.search(r"Path Group: asynchronous", block) or not (scene and kind and slack):
            continue
        if scene[1] == corner and kind[1] == ("max" if check == "setup" else "min"):
            if worst is None or float(slack[1]) < worst[0]:
                worst = (float(slack[1]), f"{start} -> {end[1] if end else '?'}")
    return worst[1] if worst else "?"


def unit_row(pnr_dir, top, failures, notes):
    """One table row for a unit laid out alone; every miss goes into failures."""
    cells = []

    def miss(what):
        failures.append(f"{top} {what}")

    try:
        values = synthesis(pnr_dir, top)
        cells.append(values.get("cells", "?"))
    except Miss as error:
        cells.append("no netlist")
        miss(str(error))

    try:
        rows, nets, drc, paths = layout(pnr_dir, top)
        for corner in CORNERS:
            for check in ("setup", "hold"):
                slack, tns = rows[(corner, check)]
                cells.append(f"{slack:.1f}")
                if slack < 0:
                    miss(f"{corner} {check} slack {slack:.1f}, tns {tns:.1f}")
                notes.append(f"{top} {corner} {check} {slack:.1f} ps, tns {tns:.1f}: "
                             f"{worst_path(paths, corner, check)}")
        for corner in CORNERS:
            for check in ("recovery", "removal"):
                slack = rows[(corner, check)][0]
                if slack is None:
                    cells.append("none")
                    miss(f"{corner} {check}: no path to an asynchronous pin was timed")
                    continue
                cells.append(f"{slack:.1f}")
                if slack < 0:
                    miss(f"{corner} {check} slack {slack:.1f}")
        cells.append(f"{nets[0]}, {nets[1]}")
        if nets[1] != 0 or nets[0] == 0:
            miss(f"nets routed {nets[0]}, unrouted {nets[1]}")
        cells.append(str(drc))
        if drc != 0:
            miss(f"{drc} router DRC violations")
    except (Miss, ValueError) as error:
        cells.extend(["-"] * 10)
        miss(f"layout: {error}")

    try:
        status = read(pnr_dir / f"equiv/{top}/status.txt").strip()
        cells.append("proved" if status == "exit 0" else status)
        if status != "exit 0":
            miss(f"equivalence {status}")
    except Miss as error:
        cells.append("not run")
        miss(f"equivalence: {error}")
    return cells


def main():
    if sys.argv[1] == "--sim":
        run_dir = Path(sys.argv[2])
        ok, note = simulation(run_dir)
        print(f"{run_dir.name}: {'pass' if ok else 'FAIL'} ({note})")
        return 0 if ok else 1

    pnr_dir = Path(sys.argv[1])
    units = sys.argv[2:]
    failures = []
    notes = []
    header = ["unit", "cells", "WC setup", "WC hold", "BC setup", "BC hold", "WC recovery",
              "WC removal", "BC recovery", "BC removal", "nets routed, unrouted", "DRC",
              "equivalence"]
    lines = ["| " + " | ".join(header) + " |", "|" + "---|" * len(header)]
    for top in units:
        lines.append("| " + " | ".join([top] + unit_row(pnr_dir, top, failures, notes)) + " |")

    lines.append("")
    try:
        values = synthesis(pnr_dir, "vg_top")
        lines.append(f"vg_top after synthesis: {values.get('cells', '?')} cells, "
                     f"{values.get('registers', '?')} registers, {values.get('macros', '?')} macros")
    except Miss as error:
        lines.append(f"vg_top synthesis: {error}")
        failures.append(f"vg_top synthesis: {error}")
    for name, label in (("gate", "top-level test on the synthesized top"),
                        ("reset", "synthesized top from unknown state through reset")):
        try:
            ok, note = simulation(pnr_dir / name)
            lines.append(f"{label}: {'pass' if ok else 'FAIL'} ({note})")
            if not ok:
                failures.append(f"{label}: {note}")
        except Miss as error:
            lines.append(f"{label}: {error}")
            failures.append(f"{label}: {error}")

    lines.append("")
    lines.append("Worst paths (ps):")
    lines.extend(notes)
    table = "\n".join(lines)
    (pnr_dir / "summary.txt").write_text(table + "\n")
    print(table)
    if failures:
        print("make pnr failed:\n  " + "\n  ".join(failures))
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
