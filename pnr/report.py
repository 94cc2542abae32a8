#!/usr/bin/env python3
import json
import re
import sys
from pathlib import Path

CORNERS = ("slow", "fast")


class Missing(Exception):
    pass


def read(path):
    if not path.is_file():
        raise Missing(f"no {path}")
    return path.read_text()


def figure(pattern, text, where):
    found = re.findall(pattern, text, re.M)
    if not found:
        raise Missing(f"no figure for /{pattern}/ in {where}")
    return found[-1]


def run_figures(run_dir, top):
    base = f"ihp-sg13g2/{top}/base"
    flow = run_dir / "flow"
    figures = {}

    # cells as synthesized (instances of the netlist given to the flow)
    netlist = read(flow / "results" / base / "1_2_yosys.v")
    figures["cells_in"] = len(re.findall(r"^\s+\w+\s+(?:\\\S+|[\w$]+)\s*\($", netlist, re.M))
    if figures["cells_in"] == 0:
        raise Missing("no cell in the synthesized netlist")

    # cells and area as routed, fill cells aside
    metrics_path = flow / "logs" / base / "6_report.json"
    metrics = json.loads(read(metrics_path))
    for key, name in (("finish__design__instance__count__stdcell", "cells"),
                      ("finish__design__instance__area__stdcell", "area"),
                      ("finish__design__instance__utilization", "utilization")):
        if key not in metrics:
            raise Missing(f"no {key} in {metrics_path}")
        figures[name] = float(metrics[key])

    # router violations: the last count of the detailed router and its report
    route_log = flow / "logs" / base / "5_2_route.log"
    figures["drc"] = int(figure(r"Number of violations = (\d+)", read(route_log), route_log))
    drc_report = read(flow / "reports" / base / "5_route_drc.rpt")
    if figures["drc"] == 0 and drc_report.strip():
        raise Missing("the router's DRC report lists faults that its log does not count")

    # slack at each corner, worst paths and routed nets
    checks_path = flow / "reports" / base / "6_checks.rpt"
    checks = read(checks_path)
    for corner in CORNERS:
        found = re.findall(rf"^corner {corner} setup (\S+) hold (\S+)$", checks, re.M)
        if not found:
            raise Missing(f"no corner {corner} in {checks_path}")
        setup, hold = found[-1]
        figures[f"setup_{corner}"] = float(setup)
        figures[f"hold_{corner}"] = float(hold)
    routed, unrouted = figure(r"^nets routed (\d+) unrouted (\d+)$", checks, checks_path)
    figures["routed"] = int(routed)
    figures["unrouted"] = int(unrouted)
    figures["paths"] = re.findall(r"^path (\S+) (max|min) from (\S+) to (\S+) slack (\S+)$",
                                  checks, re.M)

    # equivalence: only exit 0 is a proof
    figures["equiv"] = int(figure(r"^(\d+)$", read(run_dir / "equiv" / "status"),
                                  run_dir / "equiv" / "status"))

    times = read(run_dir / "times")
    steps = ("synthesis", "layout", "equivalence")
    figures["minutes"] = sum(int(figure(rf"^{step} (\d+)$", times, run_dir / "times"))
                             for step in steps) / 60
    return figures


def main():
    if len(sys.argv) < 3:
        sys.exit("usage: report.py BUILD_DIR RUN[:TOP]..")
    build = Path(sys.argv[1])
    failed = 0
    print(f"{'run':12} {'synth':>7} {'cells':>7} {'area um2':>10} {'util':>5} {'routed':>7} {'open':>4} {'drc':>4} "
          f"{'setup s':>7} {'hold s':>7} {'setup f':>7} {'hold f':>7} {'equiv':>6} {'min':>5}")
    # a run is named by its folder, and by its top where the two differ
    for run in sys.argv[2:]:
        name, _, top = run.partition(":")
        try:
            f = run_figures(build / name, top or name)
        except (Missing, ValueError, json.JSONDecodeError) as error:
            print(f"{name:12} FAIL {error}")
            failed += 1
            continue
        slacks = [f[f"{kind}_{corner}"] for corner in CORNERS for kind in ("setup", "hold")]
        good = (f["unrouted"] == 0 and f["drc"] == 0 and min(slacks) >= 0 and f["equiv"] == 0)
        verdict = "equal" if f["equiv"] == 0 else f"exit {f['equiv']}"
        print(f"{name:12} {f['cells_in']:7.0f} {f['cells']:7.0f} {f['area']:10.0f} {100 * f['utilization']:4.1f}% "
              f"{f['routed']:7} {f['unrouted']:4} "
              f"{f['drc']:4} {f['setup_slow']:7.3f} {f['hold_slow']:7.3f} {f['setup_fast']:7.3f} "
              f"{f['hold_fast']:7.3f} {verdict:>6} {f['minutes']:5.1f} {'PASS' if good else 'FAIL'}")
        for corner, delay, start, end, slack in f["paths"]:
            if float(slack) < 0:
                kind = "setup" if delay == "max" else "hold"
                print(f"  {kind} {corner}: {start} -> {end} slack {slack}")
        failed += not good
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
