#!/usr/bin/env python3
"""Layout figures of each unit, read from the reports of the flow."""

import json
import math
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold", "recovery", "removal")
LABELS = {"setup": "setup", "hold": "hold", "recovery": "recov", "removal": "remov"}


class Missing(Exception):
    pass


def read_text(path):
    if not path.is_file():
        raise Missing(f"{path} is missing")
    return path.read_text()


def signoff_figures(path):
    figures = {}
    for line in read_text(path).splitlines():
        words = line.split()
        if not words:
            continue
        if words[0] in CHECKS and len(words) == 3:
            key, value = f"{words[0]} {words[1]}", words[2]
        elif len(words) == 2:
            key, value = words
        else:
            raise Missing(f"{path}: line '{line}' is not understood")
        try:
            figures[key] = float(value)
        except ValueError:
            raise Missing(f"{path}: '{value}' of {key} is not a number") from None
        if not math.isfinite(figures[key]):
            raise Missing(f"{path}: '{value}' of {key} is not a number")
    wanted = ["cells", "area", "utilization", "unrouted", "recovery_removal_checks"]
    wanted += [f"{check} {corner}" for corner in CORNERS for check in CHECKS]
    for key in wanted:
        if key not in figures:
            raise Missing(f"{path}: no figure for {key}")
    # Without the switch the timer leaves the asynchronous pins out, and the
    # figures above would not cover the release of reset
    if figures["recovery_removal_checks"] != 1:
        raise Missing(f"{path}: recovery and removal were not checked")
    return figures


def drc_count(reports, logs):
    # The router's own count and the entries of its report must agree
    metrics = json.loads(read_text(logs / "5_2_route.json"))
    if "detailedroute__route__drc_errors" not in metrics:
        raise Missing(f"{logs / '5_2_route.json'}: no DRC count")
    counted = int(metrics["detailedroute__route__drc_errors"])
    listed = len(re.findall(r"violation type", read_text(reports / "5_route_drc.rpt")))
    if counted != listed:
        raise Missing(f"DRC count {counted} but {listed} entries in 5_route_drc.rpt")
    return counted


def unit_row(folder):
    unit = folder.name
    base = folder / "results" / "asap7" / unit / "base"
    reports = folder / "reports" / "asap7" / unit / "base"
    logs = folder / "logs" / "asap7" / unit / "base"
    if not (base / "6_final.gds").is_file():
        raise Missing(f"{unit}: the layout did not reach GDS")
    figures = signoff_figures(reports / "6_signoff.rpt")
    figures["drc"] = drc_count(reports, logs)
    lines = read_text(folder / "rtl_commit.txt").splitlines()
    if not lines or not lines[0].strip():
        raise Missing(f"{folder / 'rtl_commit.txt'} names no commit")
    edited = len([line for line in lines[1:] if line.strip()])
    figures["rtl"] = lines[0].strip() + (f" with {edited} edited RTL files" if edited else "")
    return figures


def main():
    if len(sys.argv) < 2:
        print("usage: pnr_report.py build/pnr/UNIT..", file=sys.stderr)
        return 2
    slack_columns = [f"{check} {corner}" for corner in CORNERS for check in CHECKS]
    header = ["unit", "cells", "area um2", "util %"] + [
        f"{LABELS[check]} {corner}" for corner in CORNERS for check in CHECKS] + ["DRC", "unrouted"]
    row_format = "{:<11}{:>9}{:>10}{:>8}" + "{:>10}" * len(slack_columns) + "{:>6}{:>10}"
    print(row_format.format(*header))
    missing = False
    misses = []
    commits = []
    for argument in sys.argv[1:]:
        folder = Path(argument)
        try:
            row = unit_row(folder)
        except Missing as error:
            print(f"{folder.name:<11}figures missing: {error}")
            missing = True
            continue
        print(row_format.format(
            folder.name, f"{row['cells']:.0f}", f"{row['area']:.1f}", f"{row['utilization']:.1f}",
            *[f"{row[column]:.1f}" for column in slack_columns],
            row["drc"], f"{row['unrouted']:.0f}"))
        commits.append((folder.name, row["rtl"]))
        for corner in CORNERS:
            for check in CHECKS:
                if row[f"{check} {corner}"] < 0:
                    misses.append(f"{folder.name}: {check} slack at {corner}")
        if row["drc"] > 0:
            misses.append(f"{folder.name}: {row['drc']} DRC violations")
        if row["unrouted"] > 0:
            misses.append(f"{folder.name}: {row['unrouted']:.0f} unrouted nets")
    for folder, rtl in commits:
        print(f"{folder}: RTL of commit {rtl}")
    for miss in misses:
        print(f"missed: {miss}")
    if missing:
        return 2
    return 1 if misses else 0


if __name__ == "__main__":
    sys.exit(main())
