#!/usr/bin/env python3
"""Draws one-line RTL faults into the mutant table and runs them on copies."""
import argparse
import csv
import os
import re
import resource
import shutil
import signal
import subprocess
import sys

TABLE = "dv/mutants/table.csv"
FIELDS = ["id", "unit", "kind", "file", "line", "old", "new", "operator", "test", "ci", "note"]

# Fixed operator list, tried in this order on a drawn line.
OPERATORS = [
    ("eq-to-ne", r"(?<![=!<>])==(?!=)", "!="),
    ("ne-to-eq", r"!=(?!=)", "=="),
    ("and-to-or", r"&&", "||"),
    ("or-to-and", r"\|\|", "&&"),
    ("lt-to-ge", r"(?<![<\s])\s<\s(?![<=])", " >= "),
    ("gt-to-le", r"(?<![->])\s>\s(?![>=])", " <= "),
    ("one-to-zero", r"1'b1", "1'b0"),
    ("zero-to-one", r"1'b0", "1'b1"),
    ("drop-not", r"!(?=[A-Za-z_(])", ""),
    ("drop-invert", r"~(?=[A-Za-z_(])", ""),
    ("plus-to-minus", r"(?<=\w)\s\+\s(?=\w)", " - "),
    ("minus-to-plus", r"(?<=\w)\s-\s(?=\w)", " + "),
    ("bitand-to-or", r"(?<![&])\s&\s(?![&])", " | "),
    ("xor-to-and", r"\s\^\s", " & "),
]

CONTROL_HINTS = re.compile(r"\b(if|case|else)\b|state|_st\b|_st_|busy|done|start|abort|valid|ready|req|ack|_en\b|_en_")


def rows():
    if not os.path.exists(TABLE):
        return []
    with open(TABLE, newline="") as handle:
        return list(csv.DictReader(handle))


def write_rows(table):
    os.makedirs(os.path.dirname(TABLE), exist_ok=True)
    with open(TABLE, "w", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=FIELDS, lineterminator="\n")
        writer.writeheader()
        writer.writerows(table)


def unit_files(unit):
    names = sorted(os.listdir("rtl/units"))
    return [os.path.join("rtl/units", n) for n in names
            if re.fullmatch(r"mb_%s(_\w+)?\.v" % unit, n)]


def candidates(unit):
    found = []
    for path in unit_files(unit):
        in_reset = False
        with open(path) as handle:
            for number, text in enumerate(handle, 1):
                code = text.split("//")[0]
                stripped = code.strip()
                # Reset branches only load constants: skip them and their condition.
                if re.search(r"if\s*\(\s*!\s*rst\w*\s*\)", code):
                    in_reset = True
                    continue
                if in_reset:
                    if re.search(r"\bend\s+else\b", code):
                        in_reset = False
                    continue
                if not stripped or stripped.startswith(("input", "output", "localparam", "parameter",
                                                        "wire", "reg", "`", "module", "integer")):
                    continue
                for name, pattern, repl in OPERATORS:
                    if re.search(pattern, code):
                        kind = "control" if CONTROL_HINTS.search(code) else "data"
                        found.append((path, number, kind))
                        break
    return found


def mutate(text):
    code, sep, comment = text.partition("//")
    for name, pattern, repl in OPERATORS:
        if re.search(pattern, code):
            return name, re.sub(pattern, repl, code, count=1) + sep + comment
    return None, None


def shuf(items, count, seed):
    data = "\n".join("%s:%d:%s" % item for item in items) + "\n"
    source = subprocess.run(["sh", "-c", "yes %s | head -c 65536" % seed],
                            capture_output=True, check=True).stdout
    # The random source goes into this checkout's build folder, never a shared one.
    build = os.environ.get("BUILD", "build")
    os.makedirs(build, exist_ok=True)
    random_source = os.path.join(build, "mutant_seed.bin")
    with open(random_source, "wb") as handle:
        handle.write(source)
    out = subprocess.run(["shuf", "-n", str(count), "--random-source=" + random_source],
                         input=data.encode(), capture_output=True, check=True).stdout.decode()
    picked = []
    for line in out.split():
        path, number, kind = line.rsplit(":", 2)
        picked.append((path, int(number), kind))
    return picked


def draw(args):
    table = rows()
    taken = {(r["file"], r["line"]) for r in table}
    next_id = 1 + max([int(r["id"][1:]) for r in table] or [0])
    for spec in args.units:
        unit, count = spec.split("=")
        pool = [c for c in candidates(unit) if (c[0], str(c[1])) not in taken]
        half = int(count) // 2
        control = [c for c in pool if c[2] == "control"]
        data = [c for c in pool if c[2] == "data"]
        picks = shuf(control, int(count) - half, args.seed) + shuf(data, half, args.seed)
        for path, number, kind in picks:
            with open(path) as handle:
                old = handle.read().split("\n")[number - 1]
            operator, new = mutate(old)
            table.append({"id": "M%02d" % next_id, "unit": unit, "kind": kind, "file": path,
                          "line": number, "old": old.strip(), "new": new.strip(),
                          "operator": operator, "test": "", "ci": "no", "note": ""})
            next_id += 1
    write_rows(table)


def locate(lines, row):
    """The row's line number, or where its text moved to if it is there exactly once."""
    number = int(row["line"])
    if number <= len(lines) and lines[number - 1].strip() == row["old"]:
        return number
    found = [n for n, text in enumerate(lines, 1) if text.strip() == row["old"]]
    return found[0] if len(found) == 1 else None


def write_mutant(row, source, out):
    """Writes source with the row's line replaced to out; False if the line is gone."""
    with open(source) as handle:
        lines = handle.read().split("\n")
    number = locate(lines, row)
    if number is None:
        print("%s line gone: %s" % (row["id"], row["file"]))
        return False
    text = lines[number - 1]
    lines[number - 1] = text[:len(text) - len(text.lstrip())] + row["new"]
    with open(out, "w") as handle:
        handle.write("\n".join(lines))
    return True


def run(args):
    sim = os.environ.get("SIM_CMD")
    seed_fmt = os.environ.get("SIM_SEED_FMT", "")
    if not sim:
        print("SIM_CMD is not set: run through make mutants")
        return 1
    table = [r for r in rows() if (r["ci"] == "yes" or args.ids) and (not args.ids or r["id"] in args.ids)]
    if not table:
        print("no mutant is enabled")
        return 1
    build = os.path.abspath(os.environ.get("BUILD", "build"))
    survivors = 0
    for row in table:
        work = os.path.join(build, "mutants", row["id"])
        shutil.rmtree(work, ignore_errors=True)
        shutil.copytree("rtl", os.path.join(work, "rtl"))
        os.symlink(os.path.abspath("dv"), os.path.join(work, "dv"))
        target = os.path.join(work, row["file"])
        if not write_mutant(row, target, target):
            survivors += 1
            continue
        tests = [row["test"]] if row["test"] else args.search
        verdict = "NO TEST"
        for spec in tests:
            verdict = run_one(sim, seed_fmt, work, spec, args.timeout)
            if verdict == "killed":
                row["test"] = spec
                break
        if verdict != "killed":
            survivors += 1
        print("%s %-8s %-28s %s" % (row["id"], row["unit"], row["test"], verdict))
    print("%d mutants, %d not killed" % (len(table), survivors))
    if args.search:
        found = {r["id"]: r["test"] for r in table}
        everything = rows()
        for row in everything:
            if not row["test"] and found.get(row["id"]):
                row["test"] = found[row["id"]]
        write_rows(everything)
    return 1 if survivors else 0


def run_one(sim, seed_fmt, work, spec, timeout):
    if spec.startswith("unit/"):
        # A unit testbench: unit/NAME:BUILD[:PLUSARGS], run by the command in UNIT_CMD.
        fields = spec[5:].split(":")
        name, build_no, extra = (fields + ["0", ""][len(fields) - 1:])[:3]
        command = os.environ["UNIT_CMD"].replace("{name}", name).replace("{build}", build_no)
        command += " " + extra.replace(",", " ")
        start_mark, fail_mark = "tb_%s: start" % name, "FAIL"
    else:
        # A top-level test: NAME:BUILD:SEED[:EXTRA words separated by commas].
        fields = spec.split(":")
        test, build_no, seed, extra = fields + ["0", "1", ""][len(fields) - 1:]
        command = "%s +define+MB_TB_BUILD=%s %s +TEST=%s %s" % (
            sim, build_no, seed_fmt % seed, test, extra.replace(",", " "))
        start_mark, fail_mark = "tb: test", "TEST FAILED"
    # The limit is on CPU time, which a loaded machine does not stretch as
    # it does the wall time. It holds for the build and the run alike.
    def limit():
        resource.setrlimit(resource.RLIMIT_CPU, (timeout, timeout + 10))

    result = subprocess.run(command, shell=True, cwd=work, stdin=subprocess.DEVNULL, capture_output=True,
                            text=True, preexec_fn=limit)
    log = result.stdout + result.stderr
    status = result.returncode
    if status in (-signal.SIGXCPU, -signal.SIGKILL, 128 + signal.SIGXCPU, 128 + signal.SIGKILL):
        log += "\nCPU time limit of %d s reached\n" % timeout
        status = None
    with open(os.path.join(work, "run.log"), "w") as handle:
        handle.write(log)
    # A kill is the testbench's own verdict: a failed check, an assertion or
    # its cycle watchdog. A build error or the CPU time limit is none.
    started = start_mark in log
    if started and (fail_mark in log or status not in (0, None)):
        return "killed"
    if started and status == 0:
        return "SURVIVED"
    return "NO VERDICT (build error or CPU time limit)"


def apply(args):
    row = [r for r in rows() if r["id"] == args.id][0]
    os.makedirs(os.path.dirname(args.out) or ".", exist_ok=True)
    return 0 if write_mutant(row, row["file"], args.out) else 1


def copy(args):
    """The unit's files with the row applied and every module renamed, for a miter."""
    row = [r for r in rows() if r["id"] == args.id][0]
    os.makedirs(args.out, exist_ok=True)
    names = []
    for path in args.files:
        with open(path) as handle:
            names += re.findall(r"^\s*module\s+(\w+)", handle.read(), re.M)
    rename = re.compile(r"\b(%s)\b" % "|".join(map(re.escape, names)))
    applied = False
    for path in args.files:
        target = os.path.join(args.out, os.path.basename(path))
        if os.path.normpath(path) == os.path.normpath(row["file"]):
            if not write_mutant(row, path, target):
                return 1
            applied = True
        else:
            shutil.copyfile(path, target)
        with open(target) as handle:
            lines = handle.read().split("\n")
        # An include named after a module keeps its name.
        lines = [text if text.lstrip().startswith("`include") else rename.sub(r"\1" + args.suffix, text)
                 for text in lines]
        with open(target, "w") as handle:
            handle.write("\n".join(lines))
    if not applied:
        print("%s: %s is not among the files" % (args.id, row["file"]))
        return 1
    return 0


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    p_apply = sub.add_parser("apply", help="write one mutant's file to OUT")
    p_apply.add_argument("id")
    p_apply.add_argument("out")
    p_copy = sub.add_parser("copy", help="write the unit's FILES to OUT with the mutant applied and "
                            "each module name suffixed")
    p_copy.add_argument("id")
    p_copy.add_argument("out")
    p_copy.add_argument("files", nargs="+")
    p_copy.add_argument("--suffix", default="_mutant")
    p_draw = sub.add_parser("draw")
    p_draw.add_argument("units", nargs="+", help="unit=count, e.g. reg=3")
    p_draw.add_argument("--seed", default="macon")
    p_run = sub.add_parser("run")
    p_run.add_argument("ids", nargs="*")
    p_run.add_argument("--timeout", type=int, default=600, help="CPU seconds of one build and run")
    p_run.add_argument("--search", nargs="*", default=[], help="tests to try on rows with none")
    args = parser.parse_args()
    return {"draw": draw, "run": run, "apply": apply, "copy": copy}[args.command](args)


if __name__ == "__main__":
    sys.exit(main())
