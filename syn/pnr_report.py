#!/usr/bin/env python3
"""Layout figures of each unit, read from the reports of the flow."""

import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")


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
        if words[0] in ("setup", "hold") and len(words) == 3:
            key, value = f"{words[0]} {words[1]}", words[2]
        elif len(words) == 2:
            key, value = words
        else:
            raise Missing(f"{path}: line '{line}' is not understood")
        try:
            figures[key] = float(value)
        except ValueError:
            raise Missing(f"{path}: '{value}' of {key} is not a number") from None
    wanted = ["cells", "area", "utilization", "unrouted"]
    wanted += [f"{check} {corner}" for corner in CORNERS for check in ("setup", "hold")]
    for key in wanted:
        if key not in figures:
            raise Missing(f"{path}: no figure for {key}")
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
    header = ["unit", "cells", "area um2", "util %", "setup WC", "hold WC",
              "setup BC", "hold BC", "DRC", "unrouted"]
    print("{:<11}{:>9}{:>10}{:>8}{:>10}{:>9}{:>10}{:>9}{:>6}{:>10}".format(*header))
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
        print("{:<11}{:>9.0f}{:>10.1f}{:>8.1f}{:>10.1f}{:>9.1f}{:>10.1f}{:>9.1f}{:>6d}{:>10.0f}".format(
            folder.name, row["cells"], row["area"], row["utilization"],
            row["setup WC"], row["hold WC"], row["setup BC"], row["hold BC"],
            row["drc"], row["unrouted"]))
        commits.append((folder.name, row["rtl"]))
        for corner in CORNERS:
            for check in ("setup", "hold"):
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
