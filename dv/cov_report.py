#!/usr/bin/env python3
"""Reports merged Verilator coverage of the RTL per unit, and the covergroup bins.

Usage: cov_report.py MERGED.dat ROOT WAIVERS [HOLES_OUT]

Line coverage counts each source line that a line coverage point covers, and a line is hit
when one of its points is. Branch coverage counts the arms of if and case statements,
which Verilator gives as line points named after the arm. Only files under rtl/ count.
Prints one PASS or FAIL line per check and exits 1 if any check fails.
"""
import fnmatch
import os
import re
import sys
from collections import defaultdict

LINE_TARGET = 90.0
BRANCH_TARGET = 90.0


def parse_points(path):
    points = []
    with open(path, encoding="utf-8", errors="replace") as f:
        for raw in f:
            if not raw.startswith("C '"):
                continue
            body, count = raw.rstrip("\n").rsplit("' ", 1)
            fields = {}
            for item in body[3:].split("\x01"):
                if "\x02" in item:
                    key, value = item.split("\x02", 1)
                    fields[key] = value
            fields["count"] = int(count)
            points.append(fields)
    return points


def line_set(spec):
    lines = set()
    for part in spec.split(","):
        if not part:
            continue
        if "-" in part:
            lo, hi = part.split("-", 1)
            lines.update(range(int(lo), int(hi) + 1))
        else:
            lines.add(int(part))
    return lines


def read_waivers(path):
    """Lines: 'PATH LINES REASON' with LINES as N, N-M or /REGEX/, or 'bin GLOB REASON'."""
    waivers = []
    with open(path, encoding="utf-8") as f:
        for number, raw in enumerate(f, 1):
            text = raw.strip()
            if not text or text.startswith("#"):
                continue
            parts = text.split(None, 2)
            if len(parts) < 3:
                raise SystemExit(f"FAIL  waiver line {number} has no reason: {text}")
            waivers.append({"where": parts[0], "what": parts[1], "reason": parts[2],
                            "number": number, "used": 0})
    return waivers


def main():
    merged, root, waiver_path = sys.argv[1:4]
    holes_out = sys.argv[4] if len(sys.argv) > 4 else None
    rtl = os.path.join(os.path.abspath(root), "rtl") + os.sep
    waivers = read_waivers(waiver_path)
    points = parse_points(merged)
    if not points:
        print("FAIL  coverage data holds no points")
        return 1

    # Source text, for waivers given by pattern
    source = {}

    def text_of(rel, line):
        if rel not in source:
            with open(os.path.join(root, rel), encoding="utf-8", errors="replace") as f:
                source[rel] = f.read().split("\n")
        lines = source[rel]
        return lines[line - 1] if 0 < line <= len(lines) else ""

    def waiver_for(rel, line):
        for w in waivers:
            if w["where"] == "bin" or not fnmatch.fnmatch(rel, w["where"]):
                continue
            what = w["what"]
            if what.startswith("/") and what.endswith("/") and len(what) > 2:
                if re.search(what[1:-1], text_of(rel, line)):
                    return w
            elif "-" in what:
                lo, hi = what.split("-", 1)
                if int(lo) <= line <= int(hi):
                    return w
            elif what.isdigit() and int(what) == line:
                return w
        return None

    lines = defaultdict(int)  # (file, line) -> hits
    arms = defaultdict(int)  # (file, line, column, arm) -> hits
    bins = defaultdict(int)  # covergroup bin -> hits
    design_covers = defaultdict(int)  # cover properties of the RTL, by module and name
    for p in points:
        kind = p.get("t", "")
        if kind == "covergroup":
            bins[p.get("h", "?")] += p["count"]
            continue
        if kind == "user":
            design_covers[p.get("page", "?").split("/")[-1] + "." + p.get("o", "?")] += p["count"]
            continue
        if kind not in ("line", "branch"):
            continue
        path = os.path.normpath(os.path.join(root, p.get("f", "")))
        if not path.startswith(rtl):
            continue
        rel = os.path.relpath(path, root)
        for line in line_set(p.get("S", "")):
            lines[(rel, line)] += p["count"]
        arm = p.get("o", "block")
        if kind == "branch" or arm != "block":
            arms[(rel, int(p.get("l", "0")), p.get("n", ""), arm)] += p["count"]

    def unit_of(rel):
        parts = rel.split(os.sep)
        return parts[1] if len(parts) > 2 else "top"

    line_tot = defaultdict(lambda: [0, 0, 0])  # unit -> hit, total, waived
    arm_tot = defaultdict(lambda: [0, 0, 0])
    holes = []
    for (rel, line), hits in sorted(lines.items()):
        t = line_tot[unit_of(rel)]
        if hits == 0:
            w = waiver_for(rel, line)
            if w:
                w["used"] += 1
                t[2] += 1
                continue
            holes.append(f"line {rel}:{line}")
        t[1] += 1
        t[0] += hits != 0
    for (rel, line, column, arm), hits in sorted(arms.items()):
        t = arm_tot[unit_of(rel)]
        if hits == 0:
            w = waiver_for(rel, line)
            if w:
                w["used"] += 1
                t[2] += 1
                continue
            holes.append(f"branch {rel}:{line} ({arm})")
        t[1] += 1
        t[0] += hits != 0

    def pct(hit, total):
        return 100.0 * hit / total if total else 0.0

    print(f"{'unit':10} {'lines hit':>12} {'%':>6} {'waived':>7}   {'branches hit':>13} {'%':>6} {'waived':>7}")
    units = sorted(set(line_tot) | set(arm_tot))
    sums = [0, 0, 0, 0, 0, 0]
    for u in units:
        lh, lt, lw = line_tot[u]
        bh, bt, bw = arm_tot[u]
        for i, v in enumerate((lh, lt, lw, bh, bt, bw)):
            sums[i] += v
        print(f"{u:10} {lh:>5}/{lt:<6} {pct(lh, lt):6.1f} {lw:>7}   {bh:>6}/{bt:<6} {pct(bh, bt):6.1f} {bw:>7}")
    lh, lt, lw, bh, bt, bw = sums
    print(f"{'overall':10} {lh:>5}/{lt:<6} {pct(lh, lt):6.1f} {lw:>7}   {bh:>6}/{bt:<6} {pct(bh, bt):6.1f} {bw:>7}")

    failed = 0

    def check(ok, text):
        nonlocal failed
        print(("PASS  " if ok else "FAIL  ") + text)
        failed += not ok

    check(lt > 0 and pct(lh, lt) >= LINE_TARGET,
          f"line coverage of rtl/ {pct(lh, lt):.1f}% ({lh} of {lt} lines), target {LINE_TARGET:.0f}%")
    check(bt > 0 and pct(bh, bt) >= BRANCH_TARGET,
          f"branch coverage of rtl/ {pct(bh, bt):.1f}% ({bh} of {bt} arms), target {BRANCH_TARGET:.0f}%")

    # Covergroup bins: each is hit or waived with its reason
    print("covergroup bins:")
    missed = 0
    waived = 0
    for name, hits in sorted(bins.items()):
        note = ""
        if hits == 0:
            w = next((w for w in waivers if w["where"] == "bin" and fnmatch.fnmatch(name, w["what"])), None)
            if w:
                w["used"] += 1
                waived += 1
                note = f"  waived: {w['reason']}"
            else:
                missed += 1
                note = "  MISSED"
        print(f"  {name} {hits}{note}")
    check(len(bins) > 0 and missed == 0,
          f"covergroup bins: {len(bins) - missed - waived} hit, {waived} waived, {missed} missed of {len(bins)}")

    # The design's own cover properties, for information
    print("design cover properties (not a check):")
    for name, hits in sorted(design_covers.items()):
        print(f"  {name} {hits}{'  never hit' if hits == 0 else ''}")

    for w in waivers:
        if not w["used"]:
            check(False, f"waiver on line {w['number']} matches nothing: {w['where']} {w['what']}")

    if holes_out:
        with open(holes_out, "w", encoding="utf-8") as f:
            f.write("\n".join(holes) + "\n")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
