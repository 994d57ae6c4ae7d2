#!/usr/bin/env python3
"""Pass check of a finished layout, from the flow's reports and the layout's check settings."""

import argparse
import json
import pathlib
import re
import sys

CORNERS = ("slow", "fast")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("settings", type=pathlib.Path,
                        help="the layout's check_settings.json (clocks, crossings, gaps, metrics)")
    parser.add_argument("reports", type=pathlib.Path, help="the flow's reports folder")
    parser.add_argument("logs", type=pathlib.Path, help="the flow's logs folder")
    args = parser.parse_args()

    settings = json.loads(args.settings.read_text())
    periods = settings["periods"]
    crossing_pairs = [tuple(pair) for pair in settings["crossings"]]
    accepted_gaps = {(gap["kind"], gap["name"]) for gap in settings["accepted_gaps"]}
    metric_labels = [tuple(metric) for metric in settings["metrics"]]

    failures = []
    figures = {}

    def read(path):
        if not path.is_file():
            failures.append(f"missing {path}")
            return None
        return path.read_text()

    def read_json(path):
        text = read(path)
        if text is None:
            return None
        try:
            return json.loads(text)
        except ValueError:
            failures.append(f"cannot parse {path.name}")
            return None

    def slack(value, label):
        try:
            number = float(value)
        except ValueError:
            failures.append(f"{label} is '{value}'")
            return
        figures[label] = f"{number:.2f}"
        if number < 0:
            failures.append(f"{label}: {number}")

    # signoff figures
    text = read(args.reports / "6_signoff.rpt")
    lines = text.splitlines() if text is not None else []
    clocks = {}
    corners = {}
    crossings = {}
    synchronizers = {}
    counts = {}
    gaps = []
    for line in lines:
        if match := re.fullmatch(r"clock (\S+) period ([-0-9.]+)", line):
            clocks[match[1]] = float(match[2])
        elif match := re.fullmatch(r"corner (\S+) setup (\S+) hold (\S+)", line):
            corners[match[1]] = (match[2], match[3])
        elif match := re.fullmatch(r"crossing (\S+) (\S+) (\S+) setup (\S+) hold (\S+)", line):
            crossings[(match[1], match[2], match[3])] = (match[4], match[5])
        elif match := re.fullmatch(r"synchronizer (\S+) setup (\S+) hold (\S+)", line):
            synchronizers[match[1]] = (match[2], match[3])
        elif match := re.fullmatch(r"(constraint gaps|unrouted nets) (\d+)", line):
            counts[match[1]] = int(match[2])
        elif match := re.fullmatch(r"constraint gap: (.*)", line):
            gaps.append(match[1])
        else:
            failures.append(f"6_signoff.rpt: cannot read '{line}'")

    if text is not None:
        for clock, period in periods.items():
            if clock not in clocks:
                failures.append(f"no period for {clock}")
            elif abs(clocks[clock] - period) > 1e-3:
                failures.append(f"{clock} period {clocks[clock]} ns, not {period} ns")
        for clock in clocks:
            if clock not in periods:
                failures.append(f"unexpected clock {clock}")

        for corner in CORNERS:
            if corner not in corners:
                failures.append(f"no slack for corner {corner}")
                continue
            for kind, value in zip(("setup", "hold"), corners[corner]):
                slack(value, f"{kind} slack, {corner} corner (ns)")

        for corner in CORNERS:
            for launch, capture in crossing_pairs:
                key = (corner, launch, capture)
                if key not in crossings:
                    failures.append(f"no crossing figures from {launch} to {capture} at {corner}")
                    continue
                for kind, value in zip(("setup", "hold"), crossings[key]):
                    slack(value, f"{launch} to {capture} {kind}, {corner} (ns)")

        # Every layout has synchronizers, so a corner without a timed path between their two
        # flops fails.
        for corner in CORNERS:
            if corner not in synchronizers:
                failures.append(f"no synchronizer figures at {corner}")
                continue
            for kind, value in zip(("setup", "hold"), synchronizers[corner]):
                slack(value, f"synchronizer {kind}, {corner} (ns)")

        # Gap lines come as a warning followed by the names it applies to. A warning with no
        # names under it fails too, so that a layout with no accepted gaps fails on any gap.
        kind = None
        named = True
        accepted = 0
        for gap in gaps:
            if match := re.fullmatch(r"Warning: There (?:is|are) \d+ (.*?)s?\.", gap):
                if not named:
                    failures.append(f"constraint gap, {kind}, with no names")
                kind = match[1]
                named = False
            elif gap.startswith("  ") and kind is not None:
                named = True
                name = gap.strip()
                if (kind, name) in accepted_gaps:
                    accepted += 1
                else:
                    failures.append(f"constraint gap, {kind}: {name}")
            else:
                failures.append(f"cannot read constraint gap '{gap}'")
        if not named:
            failures.append(f"constraint gap, {kind}, with no names")
        if gaps:
            names = ", ".join(sorted({name for _, name in accepted_gaps}))
            figures["accepted constraint gaps"] = f"{accepted} ({names})"

        if "constraint gaps" not in counts:
            failures.append("no count of constraint gaps")
        elif counts["constraint gaps"] != len(gaps):
            failures.append(f"{counts['constraint gaps']} constraint gaps, {len(gaps)} listed")
        if "unrouted nets" not in counts:
            failures.append("no count of unrouted nets")
        elif counts["unrouted nets"]:
            failures.append(f"{counts['unrouted nets']} unrouted nets")
        else:
            figures["unrouted nets"] = "0"

    # router DRC
    route = read_json(args.logs / "5_2_route.json")
    if route is not None:
        errors = route.get("detailedroute__route__drc_errors")
        if errors is None:
            failures.append("5_2_route.json has no DRC count")
        elif errors:
            failures.append(f"{errors} router DRC violations")
        else:
            figures["router DRC violations"] = "0"

    # cells and area
    metrics = read_json(args.logs / "6_report.json")
    if metrics is not None:
        for key, label in metric_labels:
            if key not in metrics:
                failures.append(f"6_report.json has no {key}")
            else:
                figures[label] = f"{metrics[key]:.0f}"

    width = max(map(len, figures), default=0)
    for label, value in figures.items():
        print(f"{label:{width}} {value}")
    for failure in failures:
        print(f"FAIL: {failure}")
    print("layout check", "failed" if failures else "passed")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
