#!/usr/bin/env python3
"""Print the synthesis results of each top as one table, and save it beside the runs."""

import sys
from pathlib import Path


def read_summary(path):
    fields = {"large_array": [], "instance_slack": {}}
    if not path.exists():
        return fields
    for line in path.read_text().splitlines():
        key, _, value = line.partition(" ")
        if key == "large_array":
            fields[key].append(value)
        elif key == "instance_slack":
            instance, path_slack, start_point, end_point = value.split()
            fields[key][instance] = (path_slack, start_point, end_point)
        else:
            fields[key] = value
    return fields


def slack(fields, key):
    value = fields.get(key)
    return "-" if value is None else value


def main():
    out_dir = Path(sys.argv[1])
    tops = sys.argv[2:]
    columns = ["top", "result", "cells", "registers", "macros", "area um2",
               "setup ps", "failing ends", "reg-to-reg ps", "in top ps", "estimate ps",
               "hold ps"]
    rows = []
    notes = []
    failed = 0
    whole = read_summary(out_dir / "vg_top" / "summary.txt")

    for top in tops:
        run = read_summary(out_dir / top / "summary.txt")
        hold = read_summary(out_dir / top / "hold_summary.txt")
        status = run.get("status", "not run")
        if status != "synthesized":
            failed += 1
            rows.append([top, status] + ["-"] * (len(columns) - 2))
            if "error" in run:
                notes.append(f"{top}: {run['error']}")
            continue

        hold_slack = hold.get("hold_slack", hold.get("hold_status", "-"))
        in_top = whole["instance_slack"].get("u_" + top.removeprefix("vg_"))
        rows.append([top, status, run["cells"], run["registers"], run["macros"],
                     f"{float(run['area']):.0f}", slack(run, "setup_slack"),
                     run.get("setup_failing", "-"), slack(run, "register_slack"), in_top[0] if in_top else "-",
                     slack(run, "estimate_slack"), hold_slack])

        if run.get("clock_missed") == "yes":
            notes.append(f"{top}: missed the clock by over 15%, so synthesis aimed at a longer "
                         "period and the slacks above are against 3.0 ns")
        if float(run.get("setup_slack", 0)) < 0:
            start_point = run.get("setup_from", "?")
            end_point = run.get("setup_to", "?")
            at_port = "/" not in start_point or "/" not in end_point
            budget = ", a path through a port" if at_port else ""
            notes.append(f"{top}: setup {run['setup_slack']} ps from {start_point} "
                         f"to {end_point}{budget}")
        if float(run.get("estimate_slack", 0)) < 0:
            notes.append(f"{top}: estimate {run['estimate_slack']} ps from "
                         f"{run['estimate_from']} to {run['estimate_to']}")
        if in_top and float(in_top[0]) < 0:
            notes.append(f"{top}: in the top {in_top[0]} ps from {in_top[1]} to {in_top[2]}")
        if run["large_array"]:
            names = [array.split()[0] for array in run["large_array"]]
            bits = sum(int(array.split()[1]) for array in run["large_array"])
            notes.append(f"{top}: {len(names)} flop arrays over 4,096 bits hold {bits} bits, "
                         f"such as {names[0]}")

    widths = [max(len(str(row[i])) for row in [columns] + rows) for i in range(len(columns))]
    lines = ["  ".join(str(cell).ljust(width) for cell, width in zip(row, widths)).rstrip()
             for row in [columns] + rows]
    if notes:
        lines += [""] + notes
    text = "\n".join(lines) + "\n"

    print(text, end="")
    (out_dir / "summary.txt").write_text(text)
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
