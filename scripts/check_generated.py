#!/usr/bin/env python3
"""Regenerates every generated file of the repository and compares it with the committed copy."""
import argparse
import filecmp
import os
import re
import subprocess
import sys
import time

# GENERATORS
# Each command writes below OUT, where the files take their repository paths.
# {out} is that folder, {work} a scratch folder for the netlists and {jobs}
# the number of processes a generator may use.
GENERATORS = [
    ("dv/model/crc_cases.py", ["--out", "{out}/dv/tests/cases/crc"]),
    ("dv/model/img_cases.py", ["--out", "{out}/dv/tests/cases/img"]),
    ("dv/model/sup_cases.py", ["--out", "{out}/dv/tests/cases/sup"]),
    ("dv/model/repair_cases.py", ["--out", "{out}/dv/tests/cases/repair"]),
    ("scripts/gen_lbist_tables.py", ["--out", "{out}/rtl/include/mb_lbist_tables.vh"]),
    ("dv/model/lbist_model.py", ["golden", "--out", "{out}/rtl/include/mb_pm_golden.vh",
                                 "--work", "{work}"]),
    ("dv/model/lbist_model.py", ["cases", "--out", "{out}/dv/tests/cases/lbist", "--work", "{work}"]),
    ("dv/model/lbist_tb_cases.py", ["--full", "--out", "{out}/dv/tests/cases/lbist", "--work", "{work}"]),
]

# Files written from measurements rather than from sources, so a run of their
# generator here cannot reproduce them
MEASURED = {
    "dv/tests/run_times.txt": "CPU times of the runs of the last make check",
}

FIRST_LINE = re.compile(r"^\S+\s+generated\b.*?\bby\s+(\S+?\.py)\b", re.IGNORECASE)


def committed():
    """Committed files whose first line names their generator, with that generator."""
    names = subprocess.run(["git", "ls-files", "-z"], capture_output=True, check=True).stdout
    found = {}
    for path in names.decode().split("\0"):
        if not path or not os.path.isfile(path):
            continue
        with open(path, "rb") as handle:
            first = handle.readline(400).decode(errors="replace")
        match = FIRST_LINE.match(first)
        if match:
            found[path] = match.group(1)
    return found


def regenerate(out, work, jobs):
    failed = []
    for script, arguments in GENERATORS:
        command = [sys.executable, script] + [a.format(out=out, work=work, jobs=jobs) for a in arguments]
        target = command[command.index("--out") + 1]
        os.makedirs(target if not os.path.splitext(target)[1] else os.path.dirname(target), exist_ok=True)
        start = time.time()
        result = subprocess.run(command, capture_output=True, text=True)
        took = time.time() - start
        words = " ".join([script] + [a for a in arguments[:1] if not a.startswith("-")])
        if result.returncode != 0:
            print("CRASH      %s (exit %d, %.0f s)" % (words, result.returncode, took))
            print(result.stderr.strip()[-2000:])
            failed.append(script)
        else:
            print("ran        %s (%.0f s)" % (words, took))
    return failed


def produced(out):
    files = set()
    for folder, _, names in os.walk(out):
        for name in names:
            files.add(os.path.relpath(os.path.join(folder, name), out))
    return files


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", default=os.path.join(os.environ.get("BUILD", "build"), "generated"))
    parser.add_argument("--jobs", type=int, default=1, help="processes a generator may use")
    args = parser.parse_args()

    start = time.time()
    out = os.path.abspath(os.path.join(args.out, "tree"))
    work = os.path.abspath(os.path.join(args.out, "cut"))
    if os.path.exists(out):
        subprocess.run(["rm", "-rf", out], check=True)
    os.makedirs(out)

    failures = len(regenerate(out, work, args.jobs))
    expected = committed()
    fresh = produced(out)
    known = {script for script, _ in GENERATORS}

    # every committed generated file must come back unchanged from a listed generator
    for path, generator in sorted(expected.items()):
        if path in MEASURED:
            print("MEASURED   %s (%s, not compared)" % (path, MEASURED[path]))
        elif generator not in known:
            print("NO RULE    %s (generator %s is not run here)" % (path, generator))
            failures += 1
        elif path not in fresh:
            print("MISSING    %s (not written by %s)" % (path, generator))
            failures += 1
        elif not filecmp.cmp(path, os.path.join(out, path), shallow=False):
            print("DIFFERS    %s (from %s)" % (path, generator))
            failures += 1

    # and a generator must write no file that is not committed
    for path in sorted(fresh - set(expected)):
        print("NEW        %s (not committed)" % path)
        failures += 1

    if failures:
        print("generated: %d problems among %d files (%.0f s)" % (failures, len(expected), time.time() - start))
        return 1
    print("generated: %d files match their generators (%.0f s)"
          % (len(set(expected) - set(MEASURED)), time.time() - start))
    return 0


if __name__ == "__main__":
    sys.exit(main())
