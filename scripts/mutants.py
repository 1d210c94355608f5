#!/usr/bin/env python3
# ============================================================================
# mutants.py  Draw, apply and run one-line RTL faults
# ============================================================================
"""Mutation testing of the RTL.

draw UNIT COUNT SEED   draws COUNT lines of a unit with shuf, half of them
                       control lines, picks each line's fault from the fixed
                       operator list and appends the rows to dv/mutants.tsv.
run [--only RE]        applies each row to a copy of the tree and runs the
                       row's test there, one row a core. The copy links to
                       every source but the changed file, and the row's test
                       alone is built and run in it. A row is killed when the test fails
                       by a check, an assertion or the cycle watchdog. A
                       survivor named in dv/mutants_equiv.tsv is proved
                       equal to the RTL with eqy instead.
equiv ID TOP LIST      proves a surviving row equal to the RTL with eqy, on
                       the module TOP built from the file lists LIST (comma separated).

Rows are only ever added. A row whose line no longer holds its old text is
applied to the one line of its file that does; where there is none, or more
than one, the row is reported as gone and not run.
"""

import argparse
import concurrent.futures
import csv
import os
import random
import re
import shutil
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
TABLE = os.path.join(ROOT, "dv", "mutants.tsv")
EQUIV_TABLE = os.path.join(ROOT, "dv", "mutants_equiv.tsv")
FIELDS = ["id", "unit", "file", "line", "kind", "operator", "old", "new", "test"]

# Operators, tried in a random order until one applies
OPERATORS = [
    ("eq-ne", r"(?<![=!<>])==(?!=)", "!="),
    ("ne-eq", r"!=(?!=)", "=="),
    ("and-or", r"&&", "||"),
    ("or-and", r"\|\|", "&&"),
    ("lt-le", r"(?<![<=])<(?![<=])", "<="),
    ("gt-ge", r"(?<![->=])>(?![>=])", ">="),
    ("plus-minus", r"\+ 1'b1|\+ 1\b", "- 1'b1"),
    ("one-zero", r"1'b1", "1'b0"),
    ("zero-one", r"1'b0", "1'b1"),
    ("drop-not", r"!(?=[A-Za-z_(])", ""),
    ("drop-invert", r"~(?=[A-Za-z_(])", ""),
    ("bitand-bitor", r"(?<![&])&(?![&])", "|"),
    ("bitor-bitand", r"(?<![|])\|(?![|])", "&"),
]

# Reset branches of flops are the same in every unit and left out
RESET = re.compile(r"if \(!rst_n|negedge rst_n")
CONTROL = re.compile(r"\b(if|case|state|valid|ready|grant|credit|req|ack|busy|fence|lock)\b|&&|\|\|")
SKIP = re.compile(r"^\s*(//|`|import|module|endmodule|input|output|parameter|localparam|typedef|"
                  r"logic|end|begin|else\s*$|default:|assert|\)|\(|\.|function|endfunction|for\b)")


def processors():
    """Cores that this process may use, so that taskset is honoured."""
    try:
        return len(os.sched_getaffinity(0))
    except AttributeError:
        return os.cpu_count() or 2


def candidate_lines(unit_files):
    lines = []
    for path in unit_files:
        with open(os.path.join(ROOT, path)) as handle:
            depth = 0
            for number, text in enumerate(handle, 1):
                body = text.split("//", 1)[0]
                # An assertion may span several lines: skip it to its closing parenthesis
                if "HW_ASSERT" in body or depth > 0:
                    depth += body.count("(") - body.count(")")
                    continue
                if not body.strip() or SKIP.match(body) or RESET.search(body):
                    continue
                if not any(re.search(pattern, body.split("<=", 1)[-1]) for _, pattern, _ in OPERATORS):
                    continue
                kind = "control" if CONTROL.search(body) else "data"
                lines.append((path, number, text.rstrip("\n"), kind))
    return lines


def shuf(items, count, seed):
    text = "\n".join(str(i) for i in range(len(items))) + "\n"
    source = f"<(yes {seed})"
    out = subprocess.run(["bash", "-c", f"shuf -n {count} --random-source={source}"],
                         input=text, capture_output=True, text=True, check=True).stdout
    return [items[int(i)] for i in out.split()]


def mutate(text, rng):
    # Keep the left side of a nonblocking assignment intact
    head, sep, tail = text.partition("<=") if "<=" in text.split("//")[0] else ("", "", text)
    order = list(OPERATORS)
    rng.shuffle(order)
    for name, pattern, replacement in order:
        match = re.search(pattern, tail)
        if match:
            new_tail = tail[:match.start()] + replacement + tail[match.end():]
            return name, head + sep + new_tail
    return None, None


def load():
    if not os.path.exists(TABLE):
        return []
    with open(TABLE) as handle:
        return list(csv.DictReader(handle, delimiter="\t"))


def save(rows):
    with open(TABLE, "w", newline="") as handle:
        writer = csv.DictWriter(handle, FIELDS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


def draw(args):
    rows = load()
    files = [f.strip() for f in open(os.path.join(ROOT, args.filelist))
             if f.strip().endswith(".sv") and "pkg" not in f]
    files = [f.replace("${HW_ROOT}/", "") for f in files]
    lines = candidate_lines(files)
    control = [l for l in lines if l[3] == "control"]
    data = [l for l in lines if l[3] == "data"]
    half = args.count // 2
    picked = shuf(control, min(len(control), args.count - half), args.seed)
    picked += shuf(data, min(len(data), half), args.seed + 1)
    rng = random.Random(args.seed)
    next_id = 1 + max([int(r["id"]) for r in rows] or [0])
    for path, number, text, kind in picked:
        name, new = mutate(text, rng)
        rows.append({"id": next_id, "unit": args.unit, "file": path, "line": number,
                     "kind": kind, "operator": name, "old": text.strip(), "new": new.strip(),
                     "test": args.test})
        next_id += 1
    save(rows)


def link_tree(tree, changed):
    """A tree of links to the sources, in which the file to be changed alone is
    a copy of its own."""
    for part in ("rtl", "dv", "doc", "scripts"):
        for folder, _, files in os.walk(os.path.join(ROOT, part)):
            target = os.path.join(tree, os.path.relpath(folder, ROOT))
            os.makedirs(target, exist_ok=True)
            for name in files:
                source = os.path.join(folder, name)
                if os.path.relpath(source, ROOT) == changed:
                    shutil.copyfile(source, os.path.join(target, name))
                else:
                    os.symlink(source, os.path.join(target, name))


def apply_row(row, tree):
    shutil.rmtree(tree, ignore_errors=True)
    link_tree(tree, row["file"])
    path = os.path.join(tree, row["file"])
    with open(path) as handle:
        lines = handle.readlines()
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        # Lines added above move a row's line: follow its text when it is unique
        matches = [i for i, text in enumerate(lines) if text.strip() == row["old"]]
        if len(matches) != 1:
            return False
        index = matches[0]
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    with open(path, "w") as handle:
        handle.writelines(lines)
    return True


def run(args):
    rows = [r for r in load() if re.search(args.only, r["unit"])]
    if not rows:
        sys.exit("mutants: no row selected")
    def one(row):
        tree = os.path.join(ROOT, "build", "mutants", f"m{int(row['id']):03d}")
        if not apply_row(row, tree):
            return row, "GONE"
        env = dict(os.environ, HW_ROOT=tree)
        # The copy's own build folder holds the test log read below
        env.pop("HW_SIM_BUILD", None)
        threads = max(1, processors() // args.jobs)
        proc = subprocess.run([sys.executable, os.path.join(tree, "scripts", "run_tests.py"),
                               "--sim", args.sim, "--only", f"^{row['test']}$", "--jobs", "1",
                               "--threads", str(threads), "--full",
                               "--timeout", str(args.timeout)],
                              env=env, capture_output=True, text=True)
        log = proc.stdout
        timing = re.search(r"^\S+\s+" + re.escape(row["test"]) + r"\s+([\d.]+) s\s+([\d.]+) s cpu", log, re.M)
        row["time"] = f"{float(timing.group(1)):.0f} s, {float(timing.group(2)):.0f} s cpu" if timing else "-"
        test_log = os.path.join(tree, "build", "sim", args.sim, "logs", row["test"] + ".log")
        text = open(test_log, errors="replace").read() if os.path.exists(test_log) else ""
        # A kill is a failed check, assertion or watchdog, never a build error or time-out
        caught = re.search(r"^(FAIL |ERROR: |%Error: .*[Aa]ssert|.*watchdog)", text, re.M)
        compile_error = re.search(r":\d+: error: |%Error: (?!.*[Aa]ssert)", text)
        if "BUILD FAILED" in log or (compile_error and not caught):
            verdict = "NOBUILD"
        elif not text:
            # The runner stopped before the test ran, so nothing was tried
            verdict = "NORUN"
        elif "run_tests: time-out" in text:
            verdict = "SURVIVED"
        elif (proc.returncode != 0 or re.search(r"^KNOWN-FAIL ", log, re.M)) and caught:
            verdict = "KILLED"
        else:
            verdict = "SURVIVED"
        return row, verdict

    # Survivors named in the equivalence list are proved equal to the RTL
    equal_list = {}
    if os.path.exists(EQUIV_TABLE):
        with open(EQUIV_TABLE) as handle:
            equal_list = {int(r["id"]): r for r in csv.DictReader(handle, delimiter="\t")}

    counts = {"KILLED": 0, "SURVIVED": 0, "GONE": 0, "NOBUILD": 0, "EQUAL": 0, "NORUN": 0}
    started = time.time()
    with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
        results = list(pool.map(one, rows))
    for row, verdict in results:
        if verdict == "SURVIVED" and int(row["id"]) in equal_list:
            entry = equal_list[int(row["id"])]
            proof = argparse.Namespace(id=int(row["id"]), top=entry["top"],
                                       filelist=entry["filelists"])
            if equiv(proof) == 0:
                verdict = "EQUAL"
        counts[verdict] += 1
        print(f"{verdict:8s} m{int(row['id']):03d} {row['unit']:10s} {row['file']}:{row['line']} "
              f"{row['operator']} -> {row['test']} ({row.get('time', '-')})", flush=True)
    killed, survived, gone = counts["KILLED"], counts["SURVIVED"], counts["GONE"]
    print(f"mutants: {killed} killed, {counts['EQUAL']} proved equal, {survived} survived, "
          f"{gone} gone, {counts['NOBUILD']} did not build, {counts['NORUN']} not run, "
          f"in {time.time() - started:.0f} s")
    return 1 if survived or counts["NORUN"] else 0


def files_of(listing):
    """Sources of a file list, nested lists followed."""
    sources = []
    for line in open(os.path.join(ROOT, listing)):
        word = line.strip().replace("${HW_ROOT}/", "")
        if word.startswith("-f "):
            sources += files_of(word[3:].strip())
        elif word.endswith(".sv"):
            sources.append(word)
    return sources


def equiv(args):
    """Proves a surviving row equal to the RTL with eqy, on the module it changes."""
    row = next(r for r in load() if int(r["id"]) == args.id)
    work = os.path.join(ROOT, "build", "mutants", f"equiv{args.id:03d}")
    tree = os.path.join(work, "tree")
    if not apply_row(row, tree):
        sys.exit(f"mutants: row {args.id} no longer applies")
    sources = [f for listing in args.filelist.split(",") for f in files_of(listing)]
    include = os.path.join(ROOT, "rtl", "include")
    def design(base):
        paths = " ".join(os.path.join(base, f) for f in sources)
        return (f"read_slang -DHW_NO_ASSERT -I {include} --top {args.top} {paths}\n"
                f"prep -top {args.top}\n")
    config = (f"[gold]\n{design(ROOT)}\n[gate]\n{design(tree)}\n"
              "[strategy sat]\nuse sat\ndepth 5\n\n"
              "[strategy sby]\nuse sby\ndepth 3\nengine smtbmc yices\n")
    job = os.path.join(work, f"m{args.id:03d}.eqy")
    with open(job, "w") as handle:
        handle.write(config)
    shutil.rmtree(os.path.join(work, f"m{args.id:03d}"), ignore_errors=True)
    with open(os.path.join(work, "eqy.log"), "w") as log:
        proc = subprocess.run(["eqy", "-j", str(os.cpu_count() or 2), "-f", job], cwd=work,
                              stdout=log, stderr=subprocess.STDOUT)
    print(f"mutants: row {args.id} {'proved equal' if proc.returncode == 0 else 'NOT proved'}")
    return proc.returncode


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    p_draw = sub.add_parser("draw")
    p_draw.add_argument("unit")
    p_draw.add_argument("filelist")
    p_draw.add_argument("count", type=int)
    p_draw.add_argument("seed", type=int)
    p_draw.add_argument("test")
    p_run = sub.add_parser("run")
    p_run.add_argument("--only", default=".")
    p_run.add_argument("--sim", default="team")
    p_run.add_argument("--jobs", type=int, default=processors())
    p_run.add_argument("--timeout", type=int, default=300)
    p_equiv = sub.add_parser("equiv")
    p_equiv.add_argument("id", type=int)
    p_equiv.add_argument("top")
    p_equiv.add_argument("filelist")
    args = parser.parse_args()
    if args.command == "equiv":
        return equiv(args)
    if args.command == "draw":
        draw(args)
        return 0
    return run(args)


if __name__ == "__main__":
    sys.exit(main())
