#!/usr/bin/env python3
import argparse
import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
PLATFORM = "asap7"


class ReportError(Exception):
    pass


def read_text(path):
    if not path.is_file():
        raise ReportError(f"missing {path}")
    return path.read_text()


def read_metric(path, key):
    metrics = json.loads(read_text(path))
    if key not in metrics:
        raise ReportError(f"no {key} in {path}")
    return metrics[key]


def route_violations(log_path):
    counts = re.findall(r"Number of violations = (\d+)", read_text(log_path))
    if not counts:
        raise ReportError(f"no violation count in {log_path}")
    return int(counts[-1])


def corner_figures(report_path):
    text = read_text(report_path)

    nets = re.search(r"^nets (\d+) routed (\d+)$", text, re.M)
    if not nets:
        raise ReportError(f"no net count in {report_path}")

    # each section ends where the next one starts, so a section without a slack line never takes the
    # slack of the next
    sections = dict(
        ((corner, check), body)
        for corner, check, body in re.findall(r"^corner (\S+) (setup|hold)\n(.*?)(?=^corner |^\S+_delay/|\Z)", text, re.M | re.S)
    )
    slack = {}
    for corner in CORNERS:
        for check in ("setup", "hold"):
            value = re.search(r"^i_clk\s+(-?[\d.]+)\s*$", sections.get((corner, check), ""), re.M)
            if not value:
                raise ReportError(f"no {corner} {check} slack in {report_path}")
            slack[corner, check] = float(value.group(1))
    return int(nets.group(1)), int(nets.group(2)), slack


def worst_paths(report_path):
    paths = {}
    for start, end, delay, corner in re.findall(
        r"^Startpoint: (\S+).*?\nEndpoint: (\S+).*?\n.*?^Path Type: (max|min)\n^Corner: (\S+)$",
        read_text(report_path),
        re.M | re.S,
    ):
        paths[corner, "setup" if delay == "max" else "hold"] = (start, end)
    return paths


def run_figures(work, variant, run):
    logs = work / "logs" / PLATFORM / run / variant
    reports = work / "reports" / PLATFORM / run / variant

    cells = read_metric(logs / "2_1_floorplan.json", "floorplan__design__instance__count__stdcell")
    macros = read_metric(logs / "2_1_floorplan.json", "floorplan__design__instance__count__macros")
    violations = route_violations(logs / "5_2_route.log")
    nets, routed, slack = corner_figures(reports / "6_corners.rpt")
    paths = worst_paths(reports / "6_corners.rpt")
    return {
        "cells": int(cells),
        "macros": int(macros),
        "nets": nets,
        "routed": routed,
        "violations": violations,
        "slack": slack,
        "paths": paths,
    }


def main():
    parser = argparse.ArgumentParser(description="Summarize finished OpenROAD flow runs.")
    parser.add_argument("--work", type=Path, default=Path("build/syn"), help="flow WORK_HOME")
    parser.add_argument("--variant", default="base", help="flow FLOW_VARIANT")
    parser.add_argument("runs", nargs="*", help="design nicknames (default: every run found)")
    args = parser.parse_args()

    runs = args.runs
    if not runs:
        run_root = args.work / "logs" / PLATFORM
        runs = sorted(path.name for path in run_root.iterdir()) if run_root.is_dir() else []
    if not runs:
        print(f"error: no flow runs under {args.work}", file=sys.stderr)
        return 1

    slack_columns = [f"{corner} {check}" for corner in CORNERS for check in ("setup", "hold")]
    print(f"{'run':<20} {'cells':>8} {'macros':>6} {'nets':>8} {'routed':>8} {'drc':>5} "
          + " ".join(f"{column:>10}" for column in slack_columns) + "  result")

    failed = False
    for run in runs:
        try:
            figures = run_figures(args.work, args.variant, run)
        except (ReportError, ValueError) as error:
            print(f"{run:<20} error: {error}")
            failed = True
            continue

        slack = figures["slack"]
        passed = (
            figures["routed"] == figures["nets"]
            and figures["violations"] == 0
            and min(slack.values()) >= 0.0
        )
        failed |= not passed
        print(f"{run:<20} {figures['cells']:>8} {figures['macros']:>6} {figures['nets']:>8} "
              f"{figures['routed']:>8} {figures['violations']:>5} "
              + " ".join(f"{slack[corner, check]:>10.1f}"
                         for corner in CORNERS for check in ("setup", "hold"))
              + ("  pass" if passed else "  FAIL"))

        # older corner reports carry no path ends
        for (corner, check), value in slack.items():
            if value < 0.0 and (corner, check) in figures["paths"]:
                start, end = figures["paths"][corner, check]
                print(f"{'':<20} {corner} {check} {value:.1f} ps from {start} to {end}")

    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
