#!/usr/bin/env python3

import argparse
import csv
import fcntl
import json
import os
import re
import resource
import signal
import subprocess
import sys
import threading
import time

# A run ends as a failure after RUN_CPU_S of CPU time in any one of its
# processes, or RUN_TIMEOUT_S of wall time, well inside CI's own limit.
RUN_CPU_S = 1800
RUN_TIMEOUT_S = 3600
UNKNOWN_CPU_S = 1e6
TAIL_LINES = 12
MAX_SHOWN = 20


# LISTS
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
            if not re.fullmatch(r"\w+", name) or not build.isdigit() or not seed.isdigit():
                sys.exit(f"{path}:{number}: cannot read the test, build or seed: {text.strip()}")
            if build in builds:
                runs.append({"name": name, "build": build, "seed": seed, "extra": extra,
                             "tag": f"{name}.b{build}.s{seed}"})
    return runs


def unit_tag(top, build, extra):
    # Named by its plusargs, so that a run keeps its tag and its time when
    # runs are added before it
    words = []
    for word in extra:
        key, _, value = word.lstrip("+").partition("=")
        words.append(re.sub(r"\W", "_", os.path.splitext(os.path.basename(value))[0] if value else key))
    return ".".join([top, f"b{build}"] + words)


def read_units(text, builds):
    runs = []
    tags = set()
    for item in text.split():
        parts = item.split(":", 3)
        if len(parts) < 3:
            sys.exit(f"runs: unit run {item} is not NAME:TOP:BUILD[:PLUSARGS]")
        unit, top, build = parts[:3]
        extra = parts[3].split(",") if len(parts) > 3 and parts[3] else []
        tag = unit_tag(top, build, extra)
        if tag in tags:
            sys.exit(f"runs: two unit runs are named {tag}")
        tags.add(tag)
        if build in builds:
            runs.append({"name": top, "unit": unit, "build": build, "seed": "1", "extra": extra, "tag": tag})
    return runs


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


def read_mutants(path):
    with open(path, newline="", encoding="utf-8") as handle:
        return [row["id"] for row in csv.DictReader(handle) if row["ci"] == "yes"]


def read_times(path):
    times = {}
    if path and os.path.exists(path):
        with open(path, encoding="utf-8") as handle:
            for text in handle:
                words = text.split()
                if len(words) == 2 and not words[0].startswith("#"):
                    times[words[0]] = float(words[1])
    return times


# MAKE RULES
def command_rules(args):
    builds = args.builds.split()
    groups = read_groups(args.groups, os.path.dirname(args.list) or ".")
    tops = read_list(args.list, builds)
    if not tops:
        sys.exit(f"runs: no test of builds {args.builds} in {args.list}")
    four_state = re.compile(args.four_state)
    lines = []
    kinds = {"sim": [], "four": [], "unit": [], "ufour": [], "mutant": []}

    def add(kind, tag, model, run, label):
        item = f"{kind}/{tag}"
        kinds[kind].append(item)
        target = f"$(RESULTS)/{item}"
        if model:
            lines.append(f"{target}: $(COV_DIR)/obj/{model}/Vtb")
            lines.append(f"{target}: RUN_MODEL := {model}")
        for key in ("name", "build", "seed", "unit"):
            if key in run:
                lines.append(f"{target}: RUN_{key.upper()} := {run[key]}")
        lines.append(f"{target}: RUN_EXTRA := {' '.join(run['extra'])}")
        lines.append(f"{target}: RUN_LABEL := {label}")

    for run in tops:
        if not args.groups.strip():
            model = f"tb_top.b{run['build']}"
        elif run["name"] in groups:
            model = f"tb_top-{groups[run['name']]}.b{run['build']}"
        else:
            sys.exit(f"runs: {run['name']} is in no group of the dispatch")
        label = f"{run['name']} build {run['build']} seed {run['seed']}"
        add("sim", run["tag"], model, run, label)
        if four_state.search(run["name"]):
            add("four", run["tag"], None, run, f"{label} four-state")
    for run in read_units(args.units, builds):
        label = f"{run['name']} build {run['build']} {' '.join(run['extra'])}".rstrip()
        add("unit", run["tag"], f"{run['name']}.b{run['build']}", run, label)
        add("ufour", run["tag"], None, run, f"{label} four-state")
    for identity in read_mutants(args.mutants):
        kinds["mutant"].append(f"mutant/{identity}")

    # Longest first, by the CPU times of a full run. A run without a time
    # goes first, as it may be a long one.
    times = read_times(args.times)
    items = [item for kind in kinds.values() for item in kind] + args.others.split()
    order = sorted(items, key=lambda item: -times.get(item, UNKNOWN_CPU_S))
    for kind, found in kinds.items():
        lines.append(f"RUNS_{kind.upper()} := {' '.join(found)}")
    lines.append(f"RUNS_ORDER := {' '.join(order)}")
    with open(args.out, "w", encoding="utf-8") as handle:
        handle.write(f"# Generated by {sys.argv[0]} rules from {args.list}\n")
        handle.write("\n".join(lines) + "\n")
    return 0


# ONE RUN
class Slot:
    # One of JOBS numbered slots, held by a lock file while a run uses it, so
    # that runs started by a parallel make never share a simulator cache.
    def __init__(self, folder, count):
        self.handle = None
        self.number = ""
        if not folder:
            return
        os.makedirs(folder, exist_ok=True)
        while self.handle is None:
            for number in range(count):
                handle = open(os.path.join(folder, f"{number}.lock"), "w")
                try:
                    fcntl.flock(handle, fcntl.LOCK_EX | fcntl.LOCK_NB)
                except OSError:
                    handle.close()
                    continue
                self.handle, self.number = handle, f".{number}"
                break
            else:
                time.sleep(0.2)

    def release(self):
        if self.handle:
            self.handle.close()


def read_known(path):
    if not path or not os.path.exists(path):
        return set()
    with open(path, encoding="utf-8") as handle:
        return {text.split("#")[0].strip() for text in handle} - {""}


def write_result(path, verdict, item, took, cpu, line, log, shown=()):
    # One record per run: verdict, item, wall and CPU seconds, the printed
    # line and the log, then the log lines that --show picked
    with open(path, "w", encoding="utf-8") as handle:
        handle.write(f"{verdict}\t{item}\t{took:.1f}\t{cpu:.1f}\t{line}\t{log}\n")
        for text in shown:
            handle.write(f"\t\t\t\t  {text}\n")


def command_one(args):
    os.makedirs(os.path.dirname(args.log) or ".", exist_ok=True)
    os.makedirs(os.path.dirname(args.result) or ".", exist_ok=True)
    if os.path.exists(args.result):
        os.remove(args.result)
    slot = Slot(args.slots, args.jobs)
    environment = dict(os.environ, SIM_SLOT=slot.number)
    start = time.monotonic()
    cpu = memory = 0.0
    timed_out = False
    def limit():
        resource.setrlimit(resource.RLIMIT_CPU, (args.cpu, args.cpu + 10))

    with open(args.log, "w", encoding="utf-8") as handle:
        handle.write(args.run.strip() + "\n")
        handle.flush()
        try:
            process = subprocess.Popen(["sh", "-c", args.run], stdin=subprocess.DEVNULL, stdout=handle,
                                       stderr=subprocess.STDOUT, env=environment, start_new_session=True,
                                       preexec_fn=limit)
        except OSError as error:
            handle.write(f"runs: cannot start the run: {error}\n")
            status = None
        else:
            def stop():
                nonlocal timed_out
                timed_out = True
                os.killpg(process.pid, signal.SIGKILL)

            # The run has a session of its own, so an interrupt of make
            # must be passed on to it.
            def interrupted(number, _frame):
                try:
                    os.killpg(process.pid, signal.SIGKILL)
                except ProcessLookupError:
                    pass
                sys.exit(128 + number)

            for number in (signal.SIGINT, signal.SIGTERM, signal.SIGHUP):
                signal.signal(number, interrupted)
            timer = threading.Timer(args.timeout, stop)
            timer.daemon = True
            timer.start()
            # wait4 gives the run's own CPU time, which a shared machine does
            # not stretch as it does the wall time.
            _, code, usage = os.wait4(process.pid, 0)
            timer.cancel()
            status = os.waitstatus_to_exitcode(code)
            if status in (-signal.SIGXCPU, 128 + signal.SIGXCPU):
                handle.write(f"runs: a process of the run reached the CPU limit of {args.cpu} s\n")
            cpu = usage.ru_utime + usage.ru_stime
            memory = usage.ru_maxrss / 1024
    slot.release()
    took = time.monotonic() - start
    with open(args.log, "a", encoding="utf-8") as handle:
        handle.write(f"runs: exit {status}, wall {took:.1f} s, cpu {cpu:.1f} s, peak memory {memory:.0f} MB\n")
    with open(args.log, encoding="utf-8", errors="replace") as handle:
        text = handle.read()
    passed = status == 0 and not timed_out and (not args.passed or re.search(args.passed, text, re.M))
    if passed:
        verdict = "PASS"
    elif args.name and args.name in read_known(args.known):
        verdict = "KNOWN-FAIL"
    else:
        verdict = "FAIL"
    if not passed and args.data and os.path.exists(args.data):
        os.remove(args.data)
    note = ""
    if verdict != "PASS":
        note = f"  time-out after {args.timeout:.0f} s" if timed_out else f"  exit {status}"
        note += f", see {args.log}"
    shown = [line for line in text.splitlines() if args.show and re.search(args.show, line)]
    line = f"{verdict:<10} {args.label:<44} {took:5.0f}s {cpu:6.0f}s cpu{note}"
    write_result(args.result, verdict, args.item, took, cpu, line, args.log, shown)
    print("\n".join([line] + [f"  {text}" for text in shown]), flush=True)
    return 0


# VERDICT OF A STEP
def tail(path, count=TAIL_LINES):
    try:
        with open(path, encoding="utf-8", errors="replace") as handle:
            return [text.rstrip("\n") for text in handle][-count:]
    except OSError as error:
        return [f"cannot read the log: {error.strerror}"]


def read_result(path):
    # (verdict, line, log, shown lines), or None when there is no result
    if not os.path.exists(path):
        return None
    with open(path, encoding="utf-8") as handle:
        records = [text.rstrip("\n").split("\t") for text in handle]
    if not records or len(records[0]) < 5 or records[0][0] not in ("PASS", "KNOWN-FAIL", "FAIL"):
        return ("NO RESULT", f"{'NO RESULT':<10} {path} cannot be read", "", [])
    log = records[0][5] if len(records[0]) > 5 else ""
    return (records[0][0], records[0][4], log, [record[-1] for record in records[1:]])


def command_summary(args):
    counts = {"PASS": 0, "KNOWN-FAIL": 0, "FAIL": 0, "NO RESULT": 0}
    lines = []
    failures = []
    for path in args.results:
        result = read_result(path)
        if result is None:
            item = "/".join(path.split("/")[-2:])
            result = ("NO RESULT", f"{'NO RESULT':<10} {item}, the run did not take place", "", [])
        verdict, line, log, shown = result
        counts[verdict] += 1
        lines.append((verdict, line, shown))
        if verdict != "PASS":
            failures.append({"verdict": verdict, "line": line, "log": log,
                             "tail": tail(log) if log and verdict == "FAIL" else []})
    if not args.quiet:
        for verdict, line, shown in lines:
            print("\n".join([line] + [f"  {text.strip()}" for text in shown]))
    else:
        for failure in failures:
            print(failure["line"])
    total = len(args.results)
    print(f"{args.step}: {total} runs, {counts['PASS']} passed, {counts['FAIL']} failed, "
          f"{counts['KNOWN-FAIL']} known failures, {counts['NO RESULT']} without a result")
    failed = not total or counts["FAIL"] or counts["NO RESULT"]
    if args.record:
        os.makedirs(os.path.dirname(args.record) or ".", exist_ok=True)
        with open(args.record, "w", encoding="utf-8") as handle:
            json.dump({"step": args.step, "total": total, "counts": counts, "failed": bool(failed),
                       "failures": failures}, handle)
    return 1 if failed else 0


# VERDICT OF A STEP WITHOUT RUNS
def command_record(args):
    os.makedirs(os.path.dirname(args.result) or ".", exist_ok=True)
    line = f"{args.verdict:<10} {args.label}"
    if args.verdict != "PASS":
        line += f", see {args.log}"
    write_result(args.result, args.verdict, args.item, 0, 0, line, args.log)
    return 0


# CLOSING REPORT
def command_report(args):
    steps = []
    for path in args.records:
        try:
            with open(path, encoding="utf-8") as handle:
                steps.append(json.load(handle))
        except (OSError, ValueError) as error:
            name = os.path.basename(path)
            steps.append({"step": name, "total": 0, "failed": True,
                          "counts": {"PASS": 0, "KNOWN-FAIL": 0, "FAIL": 0, "NO RESULT": 1},
                          "failures": [{"verdict": "NO RESULT", "line": f"no verdict of {name}: {error}",
                                        "log": "", "tail": []}]})
    passed = sum(step["counts"]["PASS"] for step in steps)
    failed = sum(step["counts"]["FAIL"] + step["counts"]["NO RESULT"] + (0 if step["total"] else 1)
                 for step in steps)
    known = sum(step["counts"]["KNOWN-FAIL"] for step in steps)
    print("")
    print("SUMMARY")
    for step in steps:
        counts = step["counts"]
        state = "FAILED" if step["failed"] else "passed"
        extra = f", {counts['KNOWN-FAIL']} known failures" if counts["KNOWN-FAIL"] else ""
        print(f"  {step['step']:<12} {state:<7} {counts['PASS']} of {step['total']} runs passed{extra}")
    for step in steps:
        if not step["failed"]:
            continue
        print("")
        print(f"FAILED STEP {step['step']}")
        if not step["total"]:
            print("  the step has no run")
        shown = [failure for failure in step["failures"] if failure["verdict"] != "KNOWN-FAIL"]
        for failure in shown[:MAX_SHOWN]:
            print(f"  {failure['line'].strip()}")
            for text in failure["tail"]:
                print(f"    | {text}")
        if len(shown) > MAX_SHOWN:
            print(f"  and {len(shown) - MAX_SHOWN} more")
    if known:
        print("")
        print(f"{known} known failures, listed in the README's known issues, did not fail the check")
    print(f"check: {passed} passed, {failed} failed")
    return 1 if failed or any(step["failed"] for step in steps) else 0


def command_times(args):
    rows = []
    for path in args.results:
        if os.path.exists(path):
            with open(path, encoding="utf-8") as handle:
                words = handle.readline().split("\t")
            if len(words) >= 4 and words[0] == "PASS":
                rows.append((words[1], float(words[3])))
    os.makedirs(os.path.dirname(args.out) or ".", exist_ok=True)
    with open(args.out, "w", encoding="utf-8") as handle:
        handle.write(f"# Generated by {sys.argv[0]} times from the results of make check: "
                     "CPU seconds of each passing run\n")
        for item, cpu in sorted(rows):
            handle.write(f"{item} {cpu:.0f}\n")
    total = sum(cpu for _, cpu in rows)
    print(f"runs: {len(rows)} passing runs, {total / 60:.0f} min of CPU, written to {args.out}")
    return 0


def main():
    parser = argparse.ArgumentParser(description="Runs of the check target: make rules, one run, verdicts.")
    commands = parser.add_subparsers(dest="command", required=True)

    rules = commands.add_parser("rules", help="write the make rules of the list and unit runs")
    rules.add_argument("--out", required=True)
    rules.add_argument("--list", required=True, help="regression list, TEST BUILD SEED [PLUSARGS]")
    rules.add_argument("--units", default="", help="unit runs, NAME:TOP:BUILD[:PLUSARGS,...]")
    rules.add_argument("--groups", default="", help="test groups of tb_top, NAME:DISPATCH,...")
    rules.add_argument("--builds", default="0 1")
    rules.add_argument("--four-state", required=True, help="regular expression of the four-state tests")
    rules.add_argument("--mutants", required=True, help="mutant table")
    rules.add_argument("--times", help="CPU seconds of each run, for the order")
    rules.add_argument("--others", default="", help="further runs to order, KIND/NAME")

    one = commands.add_parser("one", help="run one command and write its verdict")
    one.add_argument("--item", required=True)
    one.add_argument("--label", required=True)
    one.add_argument("--result", required=True)
    one.add_argument("--log", required=True)
    one.add_argument("--passed", default="", help="regular expression that a passing log holds")
    one.add_argument("--name", default="", help="test name for the known-failure list")
    one.add_argument("--known", default="")
    one.add_argument("--show", default="", help="regular expression of log lines to report")
    one.add_argument("--data", default="", help="coverage data, removed unless the run passes")
    one.add_argument("--slots", default="", help="folder of the slot locks")
    one.add_argument("--jobs", type=int, default=os.cpu_count())
    one.add_argument("--timeout", type=float, default=RUN_TIMEOUT_S, help="wall seconds")
    one.add_argument("--cpu", type=int, default=RUN_CPU_S, help="CPU seconds of any one process")
    one.add_argument("run", metavar="COMMAND", help="shell command of the run")

    summary = commands.add_parser("summary", help="print the verdicts of a step")
    summary.add_argument("--step", required=True)
    summary.add_argument("--quiet", action="store_true", help="print failures only")
    summary.add_argument("--record", default="", help="file for the step's verdict, for the report")
    summary.add_argument("results", nargs="*")

    record = commands.add_parser("record", help="write the verdict of a step that is not a run")
    record.add_argument("--item", required=True)
    record.add_argument("--label", required=True)
    record.add_argument("--result", required=True)
    record.add_argument("--log", default="")
    record.add_argument("--verdict", required=True, choices=("PASS", "FAIL"))

    report = commands.add_parser("report", help="print the closing summary of the steps' verdicts")
    report.add_argument("records", nargs="*")

    times = commands.add_parser("times", help="write the CPU time of each passing run")
    times.add_argument("--out", required=True)
    times.add_argument("results", nargs="*")

    args = parser.parse_args()
    return {"rules": command_rules, "one": command_one, "summary": command_summary,
            "record": command_record, "report": command_report, "times": command_times}[args.command](args)


if __name__ == "__main__":
    sys.exit(main())
