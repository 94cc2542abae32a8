#!/usr/bin/env python3

import argparse
import collections
import re
import sys

FIELD = re.compile("\x01([^\x02]*)\x02([^\x01]*)")
RECORD = re.compile(r"^C '(.*)' (\d+)$")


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
    with open(path, encoding="latin-1") as handle:
        for text in handle:
            match = RECORD.match(text.rstrip("\n"))
            if not match:
                continue
            fields = dict(FIELD.findall("\x01" + match.group(1).lstrip("\x01")))
            count = int(match.group(2))
            kind = fields.get("t", "")
            source = fields.get("f", "")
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
    return points, user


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
                          "kind": parts[1],
                          "reason": parts[2], "where": f"{path}:{number}", "used": 0})
    return rules


def excluded(key, rules):
    source, line, _, kind, _ = key
    for rule in rules:
        if (rule["source"] == source and rule["first"] <= line <= rule["last"]
                and rule["kind"] in (kind, "any")):
            rule["used"] += 1
            return True
    return False


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser(
        description="Line and branch coverage of the RTL from a merged Verilator coverage file.")
    parser.add_argument("data", help="merged coverage file from verilator_coverage --write")
    parser.add_argument("--exclude", required=True,
                        help="exclusion list, lines of FILE:LINE[-LAST] KIND REASON, KIND line, branch or any")
    parser.add_argument("--target", type=float, default=90.0, help="percent for lines and branches")
    parser.add_argument("--misses", action="store_true", help="list every point never hit")
    parser.add_argument("--known", help="known-issues list; a miss named there as coverage-line "
                        "or coverage-branch is reported and does not fail")
    args = parser.parse_args()

    points, user = read_points(args.data)
    if not points:
        sys.exit(f"coverage: no RTL coverage points in {args.data}")
    rules = read_exclusions(args.exclude)

    # TALLY PER UNIT
    tally = collections.OrderedDict()
    total = {"line": [0, 0], "branch": [0, 0]}
    misses = []
    skipped = 0
    for key in sorted(points):
        source, line, _, kind, comment = key
        if excluded(key, rules):
            skipped += 1
            continue
        unit = source.rsplit("/", 1)[-1].rsplit(".", 1)[0]
        counts = tally.setdefault(unit, {"line": [0, 0], "branch": [0, 0]})
        hit = points[key] > 0
        counts[kind][0] += hit
        counts[kind][1] += 1
        total[kind][0] += hit
        total[kind][1] += 1
        if not hit:
            misses.append(f"{source}:{line} {kind} {comment}")

    # REPORT
    print(f"{'unit':<16} {'lines':>15} {'%':>7} {'branches':>15} {'%':>7}")
    for unit, counts in tally.items():
        line_hit, line_all = counts["line"]
        branch_hit, branch_all = counts["branch"]
        print(f"{unit:<16} {line_hit:>7}/{line_all:<7} {percent(line_hit, line_all):>6.1f} "
              f"{branch_hit:>7}/{branch_all:<7} {percent(branch_hit, branch_all):>6.1f}")
    line_pct = percent(*total["line"])
    branch_pct = percent(*total["branch"])
    print(f"{'total':<16} {total['line'][0]:>7}/{total['line'][1]:<7} {line_pct:>6.1f} "
          f"{total['branch'][0]:>7}/{total['branch'][1]:<7} {branch_pct:>6.1f}")
    print(f"excluded lines and branches: {skipped} by {len(rules)} exclusions")

    user_hit = sum(1 for count in user.values() if count)
    print(f"cover properties and bins: {user_hit}/{len(user)} hit")
    for (source, line, name), count in user.items():
        if not count:
            print(f"  never hit: {source}:{line} {name}")

    if args.misses:
        for miss in misses:
            print(f"  missed: {miss}")

    # VERDICT
    failed = False
    for rule in rules:
        if not rule["used"]:
            print(f"coverage: {rule['where']} matches no coverage point")
            failed = True
    known = set()
    if args.known:
        with open(args.known) as handle:
            known = {text.split("#")[0].strip() for text in handle}
    for kind, value in (("line", line_pct), ("branch", branch_pct)):
        if value < args.target:
            listed = f"coverage-{kind}" in known
            print(f"coverage: {kind} coverage {value:.1f} % is below the target of {args.target:g} %"
                  + (" (a listed known issue)" if listed else ""))
            failed = failed or not listed
    if failed:
        return 1
    if min(line_pct, branch_pct) >= args.target:
        print(f"coverage: lines {line_pct:.1f} %, branches {branch_pct:.1f} %, target {args.target:g} % met")
    return 0


if __name__ == "__main__":
    sys.exit(main())
