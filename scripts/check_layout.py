#!/usr/bin/env python3
# ============================================================================
# check_layout.py  Pass or fail the layout reports of each unit
# ============================================================================
"""Reads corners.rpt, route.json and equivalence.rpt of every unit folder given
and prints one line a unit. A unit fails on a missing report, a missing field, a line that
does not parse, an unrouted net, a router DRC violation, negative setup,
hold, recovery or removal slack at either corner, or a routed netlist not
proved equal to the RTL."""

import json
import os
import re
import sys

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")
RESET_CHECKS = ("recovery", "removal")
PATTERNS = [
    (re.compile(r"^signal nets (\d+)$"), "nets"),
    (re.compile(r"^unrouted nets (\d+)$"), "unrouted"),
    (re.compile(r"^core cells (\d+)$"), "cells"),
    (re.compile(r"^area um2 ([0-9.]+)$"), "area"),
    (re.compile(r"^slack (WC|BC) (setup|hold) ps (-?[0-9.]+)$"), "slack"),
    (re.compile(r"^reset (WC|BC) (recovery|removal) ps (-?[0-9.]+)$"), "slack"),
]


def read_unit(folder):
    figures = {}
    errors = []
    path = os.path.join(folder, "corners.rpt")
    if not os.path.exists(path):
        return None, [f"missing {path}"]
    with open(path) as handle:
        for line in handle:
            line = line.strip()
            if not line:
                continue
            for pattern, key in PATTERNS:
                match = pattern.match(line)
                if match:
                    if key == "slack":
                        figures[(match.group(1), match.group(2))] = float(match.group(3))
                    else:
                        figures[key] = float(match.group(1))
                    break
            else:
                errors.append(f"unparsed line in {path}: {line}")
    needed = ["nets", "unrouted", "cells", "area"] + [
        (c, k) for c in CORNERS for k in CHECKS + RESET_CHECKS]
    for key in needed:
        if key not in figures:
            errors.append(f"{path} lacks {key}")

    path = os.path.join(folder, "route.json")
    if not os.path.exists(path):
        errors.append(f"missing {path}")
    else:
        with open(path) as handle:
            route = json.load(handle)
        key = "detailedroute__route__drc_errors"
        if key not in route:
            errors.append(f"{path} lacks {key}")
        else:
            figures["drc"] = int(route[key])
    path = os.path.join(folder, "equivalence.rpt")
    if not os.path.exists(path):
        errors.append(f"missing {path}")
    else:
        with open(path) as handle:
            verdict = handle.read().strip()
        if verdict != "equivalence proved":
            errors.append(f"netlist not proved equal to the RTL: {verdict or 'no verdict'}")
        else:
            figures["equal"] = True
    return figures, errors


def main():
    folders = sys.argv[1:]
    if not folders:
        sys.exit("usage: check_layout.py UNIT_FOLDER...")
    failed = 0
    print(f"{'Unit':<22} {'Cells':>8} {'Area um2':>10} {'DRC':>4} {'Open':>5}"
          f" {'WC setup':>9} {'WC hold':>8} {'BC setup':>9} {'BC hold':>8}"
          f" {'Recovery':>9} {'Removal':>8}  Result")
    for folder in folders:
        name = os.path.relpath(folder, os.path.dirname(os.path.dirname(folder)))
        figures, errors = read_unit(folder)
        if figures is not None and not errors:
            if figures["unrouted"] > 0:
                errors.append(f"{int(figures['unrouted'])} unrouted nets")
            if figures["drc"] > 0:
                errors.append(f"{figures['drc']} router DRC violations")
            for corner in CORNERS:
                for check in CHECKS + RESET_CHECKS:
                    if figures[(corner, check)] < 0:
                        errors.append(f"negative {check} slack at {corner}")
        if figures is not None and not any(e.startswith(("missing", "unparsed")) or " lacks " in e
                                           for e in errors):
            print(f"{name:<22} {int(figures['cells']):>8,} {figures['area']:>10,.1f}"
                  f" {figures['drc']:>4} {int(figures['unrouted']):>5}"
                  f" {figures[('WC', 'setup')]:>9.1f} {figures[('WC', 'hold')]:>8.1f}"
                  f" {figures[('BC', 'setup')]:>9.1f} {figures[('BC', 'hold')]:>8.1f}"
                  f" {min(figures[(c, 'recovery')] for c in CORNERS):>9.1f}"
                  f" {min(figures[(c, 'removal')] for c in CORNERS):>8.1f}"
                  f"  {'FAIL' if errors else 'PASS'}")
        else:
            print(f"{name:<22} {'':>8} {'':>10} {'':>4} {'':>5} {'':>9} {'':>8} {'':>9} {'':>8}"
                  f" {'':>9} {'':>8}  FAIL")
        for error in errors:
            print(f"  {error}")
        failed += bool(errors)
    if failed:
        print(f"FAIL layout: {failed} of {len(folders)} units")
        sys.exit(1)
    print(f"PASS layout: {len(folders)} units")


if __name__ == "__main__":
    main()
