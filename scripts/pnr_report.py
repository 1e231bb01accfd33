#!/usr/bin/env python3

import argparse
import glob
import json
import os
import re
import sys

CORNERS = ("WC", "BC")
DELAYS = {"max": "setup", "min": "hold"}


class ReportError(Exception):
    pass


def read_text(path):
    if not os.path.isfile(path):
        raise ReportError(f"missing report {path}")
    with open(path, encoding="utf-8", errors="replace") as handle:
        return handle.read()


def read_metrics(path):
    try:
        return json.loads(read_text(path))
    except json.JSONDecodeError as error:
        raise ReportError(f"{path}: not JSON ({error})") from error


def metric(metrics, path, key):
    if key not in metrics:
        raise ReportError(f"{path}: no {key}")
    value = metrics[key]
    if not isinstance(value, (int, float)) or isinstance(value, bool):
        raise ReportError(f"{path}: {key} is not a number ({value!r})")
    return value


def corner_slacks(path):
    """Worst slack of each corner and delay, over the path groups of report_checks -format end."""
    slacks = {}
    section = None
    known = (r"(min_delay/hold|max_delay/setup) group .+", r"Required\s+Actual", r"Endpoint\s+Delay\s+Delay\s+Slack",
             r"-+")
    for line in read_text(path).splitlines():
        line = line.strip()
        if not line:
            continue
        head = re.fullmatch(r"corner (\S+) (max|min)", line)
        if head:
            section = (head.group(1), head.group(2))
            if section in slacks:
                raise ReportError(f"{path}: corner {section[0]} {section[1]} twice")
            slacks[section] = None
            continue
        if section is None:
            raise ReportError(f"{path}: cannot read '{line}' before the first corner")
        row = re.fullmatch(r"\S+ \(\S+\)\s+-?\d+\.\d+\s+-?\d+\.\d+\s+(-?\d+\.\d+) \((MET|VIOLATED)\)", line)
        if row:
            value = float(row.group(1))
            if (value < 0) != (row.group(2) == "VIOLATED"):
                raise ReportError(f"{path}: slack and verdict disagree in '{line}'")
            if slacks[section] is None or value < slacks[section]:
                slacks[section] = value
        elif not any(re.fullmatch(pattern, line) for pattern in known):
            raise ReportError(f"{path}: cannot read '{line}'")
    for corner in CORNERS:
        for delay in DELAYS:
            if slacks.get((corner, delay)) is None:
                raise ReportError(f"{path}: no {delay} slack at corner {corner}")
    return slacks


def route_violations(path):
    """Violations in the router's last DRC report, one 'violation type' line each."""
    text = read_text(path)
    count = 0
    for line in text.splitlines():
        if line.startswith("violation type:"):
            count += 1
        elif line.strip() and not line.startswith((" ", "\t")):
            raise ReportError(f"{path}: cannot read '{line.strip()}'")
    return count


def routing(path):
    found = {}
    for line in read_text(path).splitlines():
        if not line.strip():
            continue
        match = re.fullmatch(r"(routed|unrouted) nets (\d+)", line.strip())
        if not match:
            raise ReportError(f"{path}: cannot read '{line.strip()}'")
        found[match.group(1)] = int(match.group(2))
    for key in ("routed", "unrouted"):
        if key not in found:
            raise ReportError(f"{path}: no count of {key} nets")
    return found["routed"], found["unrouted"]


def constraint_findings(path):
    """Lines of check_setup; an empty report means every port and endpoint is timed."""
    return [line.rstrip() for line in read_text(path).splitlines() if line.strip()]


def elapsed_seconds(log):
    match = None
    for match in re.finditer(r"^Elapsed time: (?:(\d+):)?(\d+):(\d+(?:\.\d+)?)\[h:\]min:sec\.",
                             read_text(log), re.MULTILINE):
        pass
    if match is None:
        raise ReportError(f"{log}: no elapsed time")
    hours = int(match.group(1) or 0)
    return hours * 3600 + int(match.group(2)) * 60 + float(match.group(3))


def main():
    parser = argparse.ArgumentParser(description="Summary of a routed block")
    parser.add_argument("--reports", required=True, help="the flow's reports folder")
    parser.add_argument("--logs", required=True, help="the flow's logs folder")
    args = parser.parse_args()

    failures = []
    rows = []

    def check(label, function):
        try:
            return function()
        except ReportError as error:
            failures.append(str(error))
            rows.append((label, "unreadable", "FAIL"))
            return None

    # SIZE
    final_json = os.path.join(args.logs, "6_report.json")
    metrics = check("cells", lambda: read_metrics(final_json))
    if metrics is not None:
        for label, key, form in (
                ("cells", "finish__design__instance__count", "{:.0f}"),
                ("macros", "finish__design__instance__count__macros", "{:.0f}"),
                ("area um2", "finish__design__instance__area", "{:.1f}"),
                ("utilization %", "finish__design__instance__utilization", None)):
            value = check(label, lambda key=key: metric(metrics, final_json, key))
            if value is not None:
                text = f"{100 * value:.1f}" if form is None else form.format(value)
                rows.append((label, text, ""))

    # TIMING
    slacks = check("slack", lambda: corner_slacks(os.path.join(args.reports, "6_corners.rpt")))
    if slacks is not None:
        for corner in CORNERS:
            for delay, kind in DELAYS.items():
                value = slacks[(corner, delay)]
                verdict = "ok" if value >= 0 else "FAIL"
                if value < 0:
                    failures.append(f"{kind} slack at {corner} is {value:.2f} ps")
                rows.append((f"worst {kind} slack {corner} ps", f"{value:.2f}", verdict))

    # ROUTING
    drc = check("router DRC violations",
                lambda: route_violations(os.path.join(args.reports, "5_route_drc.rpt")))
    route_json = os.path.join(args.logs, "5_2_route.json")
    drc_metric = check("router DRC violations",
                       lambda: metric(read_metrics(route_json), route_json,
                                      "detailedroute__route__drc_errors"))
    if drc is not None and drc_metric is not None:
        if drc != drc_metric:
            failures.append(f"router DRC report lists {drc} violations, its metric says {drc_metric}")
        verdict = "ok" if drc == 0 and drc_metric == 0 else "FAIL"
        if drc:
            failures.append(f"{drc} router DRC violations")
        rows.append(("router DRC violations", str(drc), verdict))

    counts = check("unrouted nets", lambda: routing(os.path.join(args.reports, "6_routing.rpt")))
    if counts is not None:
        routed, unrouted = counts
        if unrouted:
            failures.append(f"{unrouted} unrouted nets")
        if routed == 0:
            failures.append("no routed net")
        rows.append(("routed nets", str(routed), ""))
        rows.append(("unrouted nets", str(unrouted), "ok" if unrouted == 0 and routed else "FAIL"))

    # CONSTRAINTS
    findings = check("untimed ports and endpoints",
                     lambda: constraint_findings(os.path.join(args.reports, "6_check_setup.rpt")))
    if findings is not None:
        rows.append(("check_setup findings", str(len(findings)), "ok" if not findings else "FAIL"))
        failures.extend(f"check_setup: {line}" for line in findings[:20])

    width = max(len(label) for label, _, _ in rows)
    for label, value, verdict in rows:
        print(f"{label:<{width}}  {value:>12}  {verdict}")

    # STEP TIMES
    logs = sorted(glob.glob(os.path.join(args.logs, "[0-9]_*.log")))
    if not logs:
        failures.append(f"no step logs in {args.logs}")
    total = 0.0
    print()
    for log in logs:
        try:
            seconds = elapsed_seconds(log)
        except ReportError as error:
            failures.append(str(error))
            continue
        total += seconds
        print(f"{os.path.basename(log)[:-4]:<{width}}  {seconds:>10.1f} s")
    print(f"{'layout steps':<{width}}  {total:>10.1f} s")

    if failures:
        print()
        for failure in failures:
            print(f"FAIL: {failure}")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
