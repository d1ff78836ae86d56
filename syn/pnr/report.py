#!/usr/bin/env python3
"""Print the figures of a finished layout and check them against the pass criteria."""
import re
import sys
from pathlib import Path

FIGURES = {
    "die_width_um": float,
    "die_height_um": float,
    "core_area_um2": float,
    "cells": int,
    "macros": int,
    "physical_cells": int,
    "cell_area_um2": float,
    "unrouted_nets": int,
    "setup_violations": int,
    "hold_violations": int,
}
CORNERS = ("WC", "BC")
for corner in CORNERS:
    FIGURES[f"setup_slack_ps_{corner}"] = float
    FIGURES[f"hold_slack_ps_{corner}"] = float


def fail(message):
    print(f"report: {message}")
    sys.exit(1)


# Slacks of the steps before routing, as written by corner_slacks.tcl
STEP_FIGURES = {}
for corner in CORNERS:
    STEP_FIGURES[f"setup_slack_ps_{corner}"] = float
    STEP_FIGURES[f"hold_slack_ps_{corner}"] = float
STEPS = (("cts", "after the clock tree"), ("grt", "after global routing"))


def read_figures(path, names=FIGURES):
    if not path.is_file():
        fail(f"missing report {path}")
    figures = {}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        words = line.split()
        if len(words) != 2 or words[0] not in names:
            fail(f"{path}:{number}: unparsed line: {line!r}")
        try:
            figures[words[0]] = names[words[0]](words[1])
        except ValueError:
            fail(f"{path}:{number}: unparsed value: {line!r}")
    missing = sorted(set(names) - set(figures))
    if missing:
        fail(f"{path}: missing figures: {' '.join(missing)}")
    return figures


# The router's DRC report holds one "violation type" line for each violation,
# and is written empty when there is none.
def count_drc(path):
    if not path.is_file():
        fail(f"missing report {path}")
    count = 0
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if re.match(r"\s*violation type:", line):
            count += 1
        elif not re.match(r"\s*(srcs:|congestion information:|bbox\s*=|$)", line):
            fail(f"{path}:{number}: unparsed line: {line!r}")
    return count


def main():
    if len(sys.argv) != 2:
        fail("usage: report.py REPORTS_DIR")
    reports = Path(sys.argv[1])
    steps = {step: read_figures(reports / f"{step}_corners.rpt", STEP_FIGURES) for step, _ in STEPS}
    figures = read_figures(reports / "6_figures.rpt")
    drc = count_drc(reports / "5_route_drc.rpt")

    die_area = figures["die_width_um"] * figures["die_height_um"]
    rows = [
        ("die", f"{figures['die_width_um']:.1f} x {figures['die_height_um']:.1f} um, {die_area:,.0f} um2"),
        ("cells", f"{figures['cells']:,} ({figures['cell_area_um2']:,.0f} um2 with macros)"),
        ("macros", f"{figures['macros']}"),
        ("router DRC violations", f"{drc}"),
        ("unrouted nets", f"{figures['unrouted_nets']}"),
    ]
    for step, when in STEPS:
        for corner in CORNERS:
            slacks = steps[step]
            rows.append((f"setup / hold {corner} {when}",
                         f"{slacks[f'setup_slack_ps_{corner}']:.1f} / {slacks[f'hold_slack_ps_{corner}']:.1f} ps"))
    for corner in CORNERS:
        rows.append((f"worst setup slack {corner}", f"{figures[f'setup_slack_ps_{corner}']:.1f} ps"))
        rows.append((f"worst hold slack {corner}", f"{figures[f'hold_slack_ps_{corner}']:.1f} ps"))
    rows.append(("failing endpoints", f"setup {figures['setup_violations']}, hold {figures['hold_violations']}"))
    for name, value in rows:
        print(f"  {name:<42} {value}")

    misses = []
    if drc:
        misses.append(f"{drc} DRC violations")
    if figures["unrouted_nets"]:
        misses.append(f"{figures['unrouted_nets']} unrouted nets")
    for corner in CORNERS:
        for check in ("setup", "hold"):
            slack = figures[f"{check}_slack_ps_{corner}"]
            if slack < 0:
                misses.append(f"{check} slack {slack:.1f} ps at {corner}")
    if misses:
        print("layout misses: " + ", ".join(misses))
        sys.exit(1)
    print("layout meets every criterion")


if __name__ == "__main__":
    main()
