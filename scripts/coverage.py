#!/usr/bin/env python3

import argparse
import collections
import concurrent.futures
import glob
import os
import re
import shutil
import subprocess
import sys
import threading
import time

FIELD = re.compile("\x01([^\x02]*)\x02([^\x01]*)")
RECORD = re.compile(r"^C '(.*)' (\d+)$")
RUN_TIMEOUT_S = 3 * 3600


# RUNS
def read_groups(text, folder):
    # Test name to group, from the TB_TEST lines of each group's dispatch files.
    groups = {}
    for item in text.split():
        name, _, files = item.partition(":")
        for file in files.split(","):
            with open(os.path.join(folder, file), encoding="utf-8") as handle:
                for test in re.findall(r"`TB_TEST\((\w+)\)", handle.read()):
                    groups[test] = name
    return groups


def read_list(path, builds):
    runs = []
    with open(path, encoding="utf-8") as handle:
        for number, text in enumerate(handle, 1):
            words = text.split()
            if not words or words[0].startswith("#"):
                continue
            if len(words) < 3:
                sys.exit(f"{path}:{number}: expected 'TEST BUILD SEED [PLUSARGS]', got: {text.strip()}")
            name, build, seed, extra = words[0], words[1], words[2], words[3:]
            defines = [word for word in extra if word.startswith("+define+")]
            if defines:
                # The model is shared by every run of a build, so a define
                # would be dropped without notice.
                sys.exit(f"{path}:{number}: {' '.join(defines)} needs a model of its own; "
                         "give the option as a plusarg")
            if build not in builds:
                continue
            runs.append({"name": name, "build": build, "seed": seed, "extra": extra,
                         "top": "tb_top", "tag": f"{name}.b{build}.s{seed}",
                         "pass": re.compile(r"^TEST PASSED", re.M)})
    return runs


def read_units(text, builds):
    runs = []
    for number, item in enumerate(text.split(), 1):
        parts = item.split(":", 3)
        if len(parts) < 3:
            sys.exit(f"coverage: unit run {item} is not NAME:TOP:BUILD[:PLUSARGS]")
        name, top, build = parts[:3]
        extra = parts[3].split(",") if len(parts) > 3 and parts[3] else []
        if build not in builds:
            continue
        runs.append({"name": top, "build": build, "seed": "1", "extra": extra, "top": top,
                     "tag": f"{top}.{number}.b{build}",
                     "pass": re.compile(rf"^(PASS {top}|{top}: PASS)", re.M)})
    return runs


def run_one(run, out, python, rand_reset):
    model = os.path.join(out, "obj", f"{run['model']}.b{run['build']}", "Vtb")
    data = os.path.join(out, "data", f"b{run['build']}", f"{run['tag']}.dat")
    scratch = os.path.join(out, "run", run["tag"])
    log = os.path.join(out, "log", f"{run['tag']}.log")
    os.makedirs(scratch, exist_ok=True)
    command = [model, f"+TEST={run['name']}", f"+SEED={run['seed']}", f"+PYTHON={python}",
               f"+OUTDIR={scratch}", f"+verilator+seed+{run['seed']}", f"+verilator+rand+reset+{rand_reset}",
               *run["extra"], f"+verilator+coverage+file+{data}"]
    start = time.monotonic()
    cpu = memory = 0.0
    with open(log, "w", encoding="utf-8") as handle:
        handle.write(" ".join(command) + "\n")
        handle.flush()
        try:
            process = subprocess.Popen(command, stdout=handle, stderr=subprocess.STDOUT)
        except OSError as error:
            handle.write(f"coverage: cannot start the model: {error}\n")
            status = "no model"
        else:
            # wait4 gives the run's own CPU time and peak memory, which the
            # shared machine does not distort as it does the wall time.
            timer = threading.Timer(RUN_TIMEOUT_S, process.kill)
            timer.start()
            _, code, usage = os.wait4(process.pid, 0)
            timer.cancel()
            process.returncode = os.waitstatus_to_exitcode(code)
            status = "timeout" if time.monotonic() - start >= RUN_TIMEOUT_S else process.returncode
            cpu = usage.ru_utime + usage.ru_stime
            memory = usage.ru_maxrss / 1024
    took = time.monotonic() - start
    with open(log, "a", encoding="utf-8") as handle:
        handle.write(f"coverage: exit {status}, wall {took:.1f} s, cpu {cpu:.1f} s, "
                     f"peak memory {memory:.0f} MB\n")
    with open(log, encoding="utf-8", errors="replace") as handle:
        passed = status == 0 and bool(run["pass"].search(handle.read()))
    if not passed and os.path.exists(data):
        os.remove(data)
    return passed, took, cpu, memory


def command_run(args):
    builds = args.builds.split()
    groups = read_groups(args.groups, os.path.dirname(args.list) or ".")
    runs = read_list(args.list, builds)
    for run in runs:
        if not args.groups.strip():
            run["model"] = "tb_top"
        elif run["name"] in groups:
            run["model"] = f"tb_top-{groups[run['name']]}"
        else:
            sys.exit(f"coverage: {run['name']} is in no group of the dispatch")
    units = read_units(args.units, builds)
    for run in units:
        run["model"] = run["top"]
    runs += units
    if not runs:
        sys.exit("coverage: no run in the list")
    known = read_known(args.known)
    for folder in ("data", "log", "run"):
        shutil.rmtree(os.path.join(args.out, folder), ignore_errors=True)
    for build in builds:
        os.makedirs(os.path.join(args.out, "data", f"b{build}"), exist_ok=True)
    os.makedirs(os.path.join(args.out, "log"), exist_ok=True)

    # Longest first, by the CPU times of the previous run, so that the slow
    # tests do not end up alone at the tail.
    times_path = os.path.join(args.out, "times.txt")
    previous = {}
    if os.path.exists(times_path):
        with open(times_path, encoding="utf-8") as handle:
            for text in handle:
                words = text.split()
                if len(words) >= 2 and not words[0].startswith("#"):
                    previous[words[0]] = float(words[-2] if len(words) >= 4 else words[1])
    order = sorted(runs, key=lambda run: -previous.get(run["tag"], 1e9))

    failures = 0
    times = {}
    start = time.monotonic()
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = {pool.submit(run_one, run, args.out, args.python, args.rand_reset): run for run in order}
        for future in concurrent.futures.as_completed(futures):
            run = futures[future]
            passed, took, cpu, memory = future.result()
            times[run["tag"]] = (took, cpu, memory)
            if passed:
                verdict = "PASS"
            elif run["name"] in known:
                verdict = "KNOWN-FAIL"
            else:
                verdict = "FAIL"
                failures += 1
            print(f"{verdict:<10} {run['name']:<32} build {run['build']} seed {run['seed']:<6} "
                  f"{' '.join(run['extra'])[:40]:<40} {took:6.0f}s {cpu:6.0f}s cpu", flush=True)
    with open(times_path, "w", encoding="utf-8") as handle:
        handle.write("# run wall_s cpu_s peak_mb\n")
        for tag, (took, cpu, memory) in sorted(times.items()):
            handle.write(f"{tag} {took:.1f} {cpu:.1f} {memory:.0f}\n")
    load = os.getloadavg()
    print(f"coverage: {len(runs)} runs on {args.jobs} jobs in {time.monotonic() - start:.0f}s, "
          f"{failures} unexpected failures, longest {max(entry[0] for entry in times.values()):.0f}s, "
          f"sum {sum(entry[0] for entry in times.values()):.0f}s wall and "
          f"{sum(entry[1] for entry in times.values()):.0f}s cpu, "
          f"load average {load[0]:.1f} {load[1]:.1f} {load[2]:.1f}")
    return 1 if failures else 0


def command_time(args):
    start = time.monotonic()
    try:
        process = subprocess.Popen(args.argv)
    except OSError as error:
        sys.exit(f"coverage: cannot start {args.argv[0]}: {error}")
    _, code, usage = os.wait4(process.pid, 0)
    process.returncode = os.waitstatus_to_exitcode(code)
    load = os.getloadavg()
    with open(args.out, "w", encoding="utf-8") as handle:
        handle.write(f"wall {time.monotonic() - start:.0f} s, cpu {usage.ru_utime + usage.ru_stime:.0f} s, "
                     f"peak {usage.ru_maxrss / 1048576:.1f} GB, load {load[0]:.1f}\n")
    return process.returncode


# COVERAGE DATA
def span_lines(fields):
    span = fields.get("S", fields.get("l", "0"))
    lines = set()
    for part in span.split(","):
        first, _, last = part.partition("-")
        if first.isdigit():
            lines.update(range(int(first), int(last or first) + 1))
    return lines


def read_points(path):
    # A line counts once however many blocks or instances cover it, and is
    # hit if any of them is. A branch is one arm of an if, case or ?:, and
    # the instances of a module are folded into one.
    points = collections.OrderedDict()
    user = collections.OrderedDict()
    groups = collections.OrderedDict()
    with open(path, encoding="latin-1") as handle:
        for number, text in enumerate(handle, 1):
            match = RECORD.match(text.rstrip("\n"))
            if not match:
                if text.startswith("#") or not text.strip():
                    continue
                sys.exit(f"coverage: {path}:{number}: cannot read the record: {text.strip()[:80]}")
            fields = dict(FIELD.findall("\x01" + match.group(1).lstrip("\x01")))
            count = int(match.group(2))
            kind = fields.get("t", "")
            source = fields.get("f", "")
            if kind == "covergroup":
                key = fields.get("h", "")
                groups[key] = groups.get(key, 0) + count
                continue
            if kind == "user":
                key = (source, int(fields.get("l", 0)), fields.get("o", ""))
                user[key] = user.get(key, 0) + count
                continue
            if kind not in ("line", "branch") or not source.startswith("rtl/"):
                continue
            if kind == "line":
                for line in span_lines(fields):
                    key = (source, line, 0, kind, "")
                    points[key] = points.get(key, 0) + count
                # Verilator files case items under lines, but each is an arm.
                if fields.get("o") != "case":
                    continue
                kind = "branch"
            key = (source, int(fields.get("l", 0)), int(fields.get("n", 0)), kind,
                   fields.get("o", ""))
            points[key] = points.get(key, 0) + count
    return points, user, groups


def read_exclusions(path):
    rules = []
    with open(path, encoding="utf-8") as handle:
        for number, text in enumerate(handle, 1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            parts = text.split(None, 2)
            if len(parts) < 3 or ":" not in parts[0] or parts[1] not in ("line", "branch", "any"):
                sys.exit(f"{path}:{number}: expected 'FILE:LINE[-LAST] KIND REASON', got: {text}")
            source, _, lines = parts[0].rpartition(":")
            first, _, last = lines.partition("-")
            if not first.isdigit() or not (last or first).isdigit():
                sys.exit(f"{path}:{number}: line or line range missing in {parts[0]}")
            rules.append({"source": source, "first": int(first), "last": int(last or first),
                          "kind": parts[1], "reason": parts[2], "where": f"{path}:{number}",
                          "used": 0, "reached": []})
    return rules


def read_known(path):
    if not path or not os.path.exists(path):
        return set()
    with open(path, encoding="utf-8") as handle:
        return {text.split("#")[0].strip() for text in handle} - {""}


def excluded(key, rules):
    source, line, _, kind, _ = key
    for rule in rules:
        if (rule["source"] == source and rule["first"] <= line <= rule["last"]
                and rule["kind"] in (kind, "any")):
            rule["used"] += 1
            return rule
    return None


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def tally(points, rules):
    units = collections.OrderedDict()
    total = {"line": [0, 0], "branch": [0, 0]}
    misses = []
    for key in sorted(points):
        source, line, _, kind, comment = key
        rule = excluded(key, rules)
        if rule:
            if points[key] > 0:
                rule["reached"].append(f"{source}:{line} {kind}")
            continue
        unit = source.rsplit("/", 1)[-1].rsplit(".", 1)[0]
        counts = units.setdefault(unit, {"line": [0, 0], "branch": [0, 0]})
        hit = points[key] > 0
        for target in (counts[kind], total[kind]):
            target[0] += hit
            target[1] += 1
        if not hit:
            misses.append((source, line, kind, comment))
    return units, total, misses


def regions(misses):
    # Missed points no more than three lines apart form one region.
    found = []
    for source, line, _, _ in sorted(misses):
        if found and found[-1][0] == source and line - found[-1][2] <= 3:
            found[-1][2] = line
            found[-1][3] += 1
        else:
            found.append([source, line, line, 1])
    return sorted(found, key=lambda region: -region[3])


def merge(tool, files, out):
    if not files:
        return False
    result = subprocess.run([tool, "--write", out, *files], stdout=subprocess.PIPE,
                            stderr=subprocess.STDOUT, text=True)
    if result.returncode != 0 or not os.path.exists(out):
        print(result.stdout)
        sys.exit(f"coverage: {tool} could not merge into {out}")
    return True


def row(label, line, branch):
    return (f"{label:<16} {line[0]:>7}/{line[1]:<7} {percent(*line):>6.1f} "
            f"{branch[0]:>7}/{branch[1]:<7} {percent(*branch):>6.1f}")


def command_report(args):
    builds = args.builds.split()
    failed = False
    merged = {}

    # MERGE
    for build in builds:
        files = sorted(glob.glob(os.path.join(args.out, "data", f"b{build}", "*.dat")))
        target = os.path.join(args.out, f"merged.b{build}.dat")
        if merge(args.merge_tool, files, target):
            merged[f"build {build}"] = target
        else:
            print(f"coverage: no passing run of build {build}, so it has no figure")
            failed = True
    all_files = sorted(glob.glob(os.path.join(args.out, "data", "b*", "*.dat")))
    target = os.path.join(args.out, "merged.dat")
    if not merge(args.merge_tool, all_files, target):
        sys.exit("coverage: no passing run, nothing to report")
    merged["merged"] = target

    # PER BUILD
    results = {}
    for label, path in merged.items():
        points, user, groups = read_points(path)
        if not points:
            sys.exit(f"coverage: no RTL coverage points in {path}")
        rules = read_exclusions(args.exclude)
        results[label] = (tally(points, rules), user, groups, rules)

    (units, total, misses), user, groups, rules = results["merged"]
    print(f"{'unit':<16} {'lines':>15} {'%':>7} {'branches':>15} {'%':>7}")
    for unit, counts in units.items():
        print(row(unit, counts["line"], counts["branch"]))
    print()
    for label, ((_, build_total, _), _, _, _) in results.items():
        print(row(label, build_total["line"], build_total["branch"]))
    print(f"excluded by {len(rules)} exclusions: {sum(rule['used'] for rule in rules)} points")

    # COVER POINTS
    print()
    group_hit = sum(1 for count in groups.values() if count)
    print(f"test-plan cover points: {group_hit}/{len(groups)} bins hit")
    for name, count in groups.items():
        print(f"  {name:<60} {count:>10}{'' if count else '  never hit'}")
    if not groups:
        print("coverage: no covergroup bin in the data")
        failed = True
    elif group_hit < len(groups):
        failed = True
    user_hit = sum(1 for count in user.values() if count)
    print(f"checker cover properties: {user_hit}/{len(user)} hit")
    for (source, line, name), count in user.items():
        if not count:
            print(f"  never hit: {source}:{line} {name}")

    if args.misses:
        for source, line, kind, comment in misses:
            print(f"  missed: {source}:{line} {kind} {comment}")
    if args.regions:
        print()
        print(f"largest regions of missed lines and branches (at most {args.regions}):")
        for source, first, last, count in regions(misses)[:args.regions]:
            print(f"  {source}:{first}-{last} {count} points")

    # VERDICT
    for rule in rules:
        if not rule["used"]:
            print(f"coverage: {rule['where']} matches no coverage point")
            failed = True
        if rule["reached"]:
            print(f"coverage: {rule['where']} excludes points that a run reached: "
                  f"{', '.join(rule['reached'][:4])}")
            failed = True
    line_pct = percent(*total["line"])
    branch_pct = percent(*total["branch"])
    for kind, value in (("line", line_pct), ("branch", branch_pct)):
        if value < args.target:
            print(f"coverage: {kind} coverage {value:.1f} % is below the target of {args.target:g} %")
            failed = True
    if not failed:
        print(f"coverage: lines {line_pct:.1f} %, branches {branch_pct:.1f} %, "
              f"{group_hit} cover bins, target {args.target:g} % met")
    return 1 if failed else 0


def main():
    parser = argparse.ArgumentParser(description="Verilator coverage runs and report of the RTL.")
    commands = parser.add_subparsers(dest="command", required=True)

    run = commands.add_parser("run", help="run the test list and unit runs on the built models")
    run.add_argument("--out", required=True, help="coverage folder with obj/<top>.b<build>/Vtb")
    run.add_argument("--jobs", type=int, default=os.cpu_count())
    run.add_argument("--list", required=True, help="regression list, TEST BUILD SEED [PLUSARGS]")
    run.add_argument("--units", default="", help="unit runs, NAME:TOP:BUILD[:PLUSARGS,...]")
    run.add_argument("--groups", default="", help="test groups of tb_top, NAME:DISPATCH,... "
                     "with the dispatch files beside the list; none for one model of every test")
    run.add_argument("--known", help="known-failure list")
    run.add_argument("--builds", default="0 1")
    run.add_argument("--python", default="python3", help="interpreter for the tests' NumPy checks")
    run.add_argument("--rand-reset", default="2", choices=("0", "1", "2"),
                     help="initial state of the runs: 0 zeros, 1 ones, 2 random")

    report = commands.add_parser("report", help="merge the runs' data and check the targets")
    report.add_argument("--out", required=True)
    report.add_argument("--builds", default="0 1")
    report.add_argument("--exclude", required=True,
                        help="exclusion list, lines of FILE:LINE[-LAST] KIND REASON")
    report.add_argument("--target", type=float, default=90.0, help="percent for lines and branches")
    report.add_argument("--merge-tool", default="verilator_coverage")
    report.add_argument("--misses", action="store_true", help="list every point never hit")
    report.add_argument("--regions", type=int, default=0,
                        help="list this many of the largest regions of missed points")

    timed = commands.add_parser("time", help="run a command and write its wall and CPU time")
    timed.add_argument("--out", required=True, help="file for the figures")
    timed.add_argument("argv", nargs=argparse.REMAINDER, metavar="COMMAND")

    args = parser.parse_args()
    return {"run": command_run, "report": command_report, "time": command_time}[args.command](args)


if __name__ == "__main__":
    sys.exit(main())
