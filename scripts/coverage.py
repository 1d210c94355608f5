#!/usr/bin/env python3
# ============================================================================
# coverage.py  Merge and report the Verilator pass's coverage
# ============================================================================
"""Merges the coverage data that the Verilator pass of make test leaves, one
file a test, and reports line and branch coverage of rtl/ per unit and in
total, and the hit count of every cover point.

verilator_coverage merges the data and computes every figure. This script
checks that each test of the list left data from the current tree, keeps the
points of rtl/ files, takes out the exclusions of dv/cover/exclusions.tsv,
writes one data file a unit and reads the figures from verilator_coverage's
summary. The run fails below the target, on a cover point never hit, on an
exclusion that matches nothing, and on missing or stale data.
"""

import argparse
import os
import re
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
sys.path.insert(0, os.path.join(ROOT, "scripts"))
import run_tests  # noqa: E402

TARGET = 90.0
EXCLUSIONS = os.path.join(ROOT, "dv", "cover", "exclusions.tsv")

# Units in report order, each with the rtl/ files that make it
UNITS = [
    ("hw_access", r"rtl/hub/hw_access"),
    ("hw_sched", r"rtl/hub/hw_sched"),
    ("hw_pdma", r"rtl/hub/hw_pdma"),
    ("hw_alloc", r"rtl/hub/hw_alloc"),
    ("hw_ni", r"rtl/ni/"),
    ("hw_rtr", r"rtl/rtr/"),
    ("hw_scanhost", r"rtl/tile/hw_scanhost"),
    ("hw_mbist", r"rtl/tile/hw_mbist"),
    ("hw_bira", r"rtl/tile/hw_bira"),
    ("hw_lrc", r"rtl/tile/hw_lrc"),
    ("common", r"rtl/(common|pkg|include)/"),
    ("top glue", r"rtl/top/"),
]


def unit_of(path):
    cover = re.match(r"dv/cover/(hw_[a-z]+)_cover\.sv$", path)
    if cover:
        return cover.group(1)
    for name, pattern in UNITS:
        if re.match(pattern, path):
            return name
    return None


# ============================================================================
# Data files
# ============================================================================

def parse_key(key):
    fields = {}
    for item in key.split("\x01"):
        if "\x02" in item:
            name, value = item.split("\x02", 1)
            fields[name] = value
    return fields


def make_key(fields):
    return "".join(f"\x01{name}\x02{value}" for name, value in fields.items())


def read_points(path):
    points = {}
    pattern = re.compile(r"^C '(.*)' (\d+)$")
    with open(path, encoding="latin-1") as handle:
        for line in handle:
            if line.startswith("#") or not line.strip():
                continue
            match = pattern.match(line.rstrip("\n"))
            if not match:
                sys.exit(f"coverage: unparsed line in {path}: {line.strip()[:80]}")
            points[match.group(1)] = points.get(match.group(1), 0) + int(match.group(2))
    return points


def write_points(path, points):
    with open(path, "w", encoding="latin-1") as handle:
        handle.write("# SystemC::Coverage-3\n")
        for key in sorted(points):
            handle.write(f"C '{key}' {points[key]}\n")


def summary(path):
    """Line and branch figures of one data file, as verilator_coverage
    prints them: {kind: (hit, total)}."""
    result = subprocess.run(["verilator_coverage", "--report", "summary", path],
                            capture_output=True, text=True)
    if result.returncode != 0:
        sys.exit(f"coverage: verilator_coverage failed on {path}:\n{result.stderr}")
    figures = {}
    for kind in ("line", "branch"):
        match = re.search(rf"^\s*{kind}\s*:\s*[\d.]+%\s*\(\s*(\d+)\s*/\s*(\d+)\)",
                          result.stdout, re.M)
        if not match:
            sys.exit(f"coverage: no {kind} figure in the summary of {path}")
        figures[kind] = (int(match.group(1)), int(match.group(2)))
    return figures


# ============================================================================
# Exclusions
# ============================================================================

def read_exclusions():
    """Rows of file, kind (line, branch or both), source text and reason. A
    row takes out every point of its kind whose first line holds the text."""
    rows = []
    with open(EXCLUSIONS) as handle:
        for number, line in enumerate(handle, 1):
            if line.startswith("#") or not line.strip():
                continue
            fields = [f.strip() for f in line.rstrip("\n").split("\t") if f.strip()]
            if len(fields) != 4 or fields[1] not in ("line", "branch", "both"):
                sys.exit(f"coverage: bad row {number} in {EXCLUSIONS}")
            rows.append({"file": fields[0], "kind": fields[1], "text": fields[2],
                         "reason": fields[3], "row": number, "points": set()})
    return rows


class Sources:
    def __init__(self):
        self.lines = {}

    def line(self, path, number):
        if path not in self.lines:
            with open(os.path.join(ROOT, path), errors="replace") as handle:
                self.lines[path] = handle.read().split("\n")
        lines = self.lines[path]
        return lines[number - 1] if 0 < number <= len(lines) else ""


# ============================================================================
# Main
# ============================================================================

def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--list", default=os.path.join(ROOT, "dv", "tests.list"))
    parser.add_argument("--only", default="", help="regular expression of test names")
    parser.add_argument("--partial", action="store_true",
                        help="report over the tests that left current data, and list the rest")
    parser.add_argument("--data", nargs="+", default=[],
                        help="report over these data files alone, unchecked against the manifest")
    parser.add_argument("--all", action="store_true",
                        help="count every row but those of make test-full alone, after a whole "
                             "Verilator pass (make test-verilator)")
    parser.add_argument("--out", default=os.path.join(ROOT, "build", "coverage"))
    args = parser.parse_args()

    # Data of the tests that make test runs in Verilator, from the current tree
    rows = [t for t in run_tests.read_list(args.list) if re.search(args.only, t["name"])]
    tests = [t["name"] for t in rows if t["sim"] == "verilator" or (args.all and t["sim"] != "full")]
    others = len(rows) - len(tests)
    if others:
        print(f"coverage: {others} rows that make test runs in the team's simulator, or that only "
              f"make test-full runs, are not counted")
    manifest = {}
    path = os.path.join(run_tests.COVER_DATA, "manifest.tsv")
    if os.path.exists(path):
        with open(path) as handle:
            for line in handle:
                fields = line.rstrip("\n").split("\t")
                manifest[fields[0]] = fields
    digest = run_tests.source_digest()
    missing, stale, files = [], [], []
    if args.data:
        tests = []
        files = args.data
    for name in tests:
        entry = manifest.get(name)
        if entry is None or entry[3] == "-" or not os.path.exists(entry[3]):
            missing.append(name)
        elif entry[2] != digest:
            stale.append(name)
        else:
            files.append(entry[3])
    if (missing or stale) and args.partial and files:
        print(f"coverage: partial report, {len(missing) + len(stale)} of {len(tests)} tests "
              f"left no current data: {' '.join(missing + stale)}")
    elif missing or stale:
        if missing:
            print(f"coverage: no data from {len(missing)} tests: {' '.join(missing)}")
        if stale:
            print(f"coverage: data of {len(stale)} tests is from an older tree: {' '.join(stale)}")
        print("coverage: run make test (coverage is on by default) first")
        return 1

    # Merge
    os.makedirs(args.out, exist_ok=True)
    merged = os.path.join(args.out, "merged.dat")
    result = subprocess.run(["verilator_coverage", "--write", merged] + files,
                            capture_output=True, text=True)
    if result.returncode != 0:
        sys.exit(f"coverage: verilator_coverage could not merge:\n{result.stderr}")

    # Points of rtl/ and the cover points, summed over instances
    exclusions = read_exclusions()
    sources = Sources()
    unit_points = {name: {} for name, _ in UNITS}
    excluded = {}
    covers = {}
    for key, count in read_points(merged).items():
        fields = parse_key(key)
        path = os.path.relpath(fields.get("f", ""), ROOT)
        kind = fields.get("t", "")
        if kind == "user":
            if path.startswith("rtl/") or path.startswith("dv/cover/"):
                name = (unit_of(path) or path, fields.get("o", "?"))
                covers[name] = covers.get(name, 0) + count
            continue
        if kind not in ("line", "branch") or not path.startswith("rtl/"):
            continue
        unit = unit_of(path)
        if unit is None:
            sys.exit(f"coverage: {path} belongs to no unit")
        # Verilator names each parameter set of a module apart (name__C1 and
        # so on). A point is the same source point in every set and instance.
        kind_page, _, module = fields.get("page", "").partition("/")
        module = re.sub(r"__.*$", "", module)
        fields["page"] = f"{kind_page}/{module}"
        fields["h"] = module
        text = sources.line(path, int(fields.get("l", "0")))
        rule = next((r for r in exclusions if r["file"] == path and r["text"] in text
                     and r["kind"] in (kind, "both")), None)
        target = unit_points[unit]
        normal = make_key(fields)
        if rule is not None:
            rule["points"].add(normal)
            target = excluded
        target[normal] = target.get(normal, 0) + count

    # Figures of each unit, from verilator_coverage
    report = []
    total = {"line": [0, 0], "branch": [0, 0]}
    report.append(f"Coverage of rtl/ over {len(files)} tests (target {TARGET:.0f}% of lines "
                  "and of branches)")
    report.append("")
    report.append(f"{'Unit':14s} {'Lines':>18s} {'Branches':>18s}")
    for name, _ in UNITS:
        data = os.path.join(args.out, "unit_" + name.replace(" ", "_") + ".dat")
        write_points(data, unit_points[name])
        figures = summary(data) if unit_points[name] else {"line": (0, 0), "branch": (0, 0)}
        cells = []
        for kind in ("line", "branch"):
            hit, count = figures[kind]
            total[kind][0] += hit
            total[kind][1] += count
            cells.append(f"{100.0 * hit / max(count, 1):5.1f}% {hit:5d}/{count:<5d}")
        report.append(f"{name:14s} {cells[0]:>18s} {cells[1]:>18s}")
    everything = {}
    for name, _ in UNITS:
        everything.update(unit_points[name])
    whole = os.path.join(args.out, "rtl.dat")
    write_points(whole, everything)
    figures = summary(whole)
    for kind in ("line", "branch"):
        if tuple(total[kind]) != figures[kind]:
            sys.exit(f"coverage: unit {kind} figures do not add up to the total")
    cells = [f"{100.0 * h / max(n, 1):5.1f}% {h:5d}/{n:<5d}" for h, n in
             (figures["line"], figures["branch"])]
    report.append(f"{'Total':14s} {cells[0]:>18s} {cells[1]:>18s}")

    # Annotated sources, for reading the holes
    annotate = os.path.join(args.out, "annotate")
    subprocess.run(["verilator_coverage", "--annotate", annotate, "--annotate-min", "1",
                    whole], capture_output=True, text=True, check=False)

    # Exclusions
    report.append("")
    report.append(f"Exclusions ({len(excluded)} points)")
    unused = [r for r in exclusions if not r["points"]]
    for row in exclusions:
        report.append(f"  {row['file']}: {row['kind']:6s} {len(row['points']):3d} points  "
                      f"\"{row['text']}\"")

    # Cover points
    report.append("")
    report.append(f"Cover points ({len(covers)})")
    never = []
    for (unit, name), count in sorted(covers.items()):
        report.append(f"  {unit:14s} {name:36s} {count:10d}")
        if count == 0:
            never.append(f"{unit} {name}")

    # Verdict
    report.append("")
    failures = []
    for kind, label in (("line", "lines"), ("branch", "branches")):
        hit, count = figures[kind]
        if count == 0 or 100.0 * hit / count < TARGET:
            failures.append(f"{label} at {100.0 * hit / max(count, 1):.1f}%, "
                            f"below {TARGET:.0f}%")
    if never:
        failures.append(f"{len(never)} cover points never hit: {', '.join(never)}")
    if not covers:
        failures.append("no cover point in the data")
    for row in unused:
        failures.append(f"exclusion row {row['row']} matches no point")
    if args.only:
        report.append(f"Partial: only the tests matching '{args.only}'.")
    if missing or stale:
        report.append(f"Partial: {len(missing) + len(stale)} of {len(tests)} tests left no "
                      "current data.")
        failures.append("data missing from some tests")
    if args.data:
        report.append(f"Partial: {len(files)} data files given, not checked against the list.")
        failures.append("data files given by hand")
    for failure in failures:
        report.append("FAIL coverage: " + failure)
    if not failures:
        report.append("PASS coverage")

    text = "\n".join(report) + "\n"
    with open(os.path.join(args.out, "report.txt"), "w") as handle:
        handle.write(text)
    print(text, end="")
    print(f"Report in {os.path.relpath(args.out, ROOT)}/report.txt, annotated sources in "
          f"{os.path.relpath(annotate, ROOT)}/")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
