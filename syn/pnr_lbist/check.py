#!/usr/bin/env python3
"""Pass check of the ol_lbist layout, from the flow's reports."""

import argparse
import json
import pathlib
import re
import sys

# clock periods in ns: 64 MHz clk_i, 32 MHz scan_clk_i, 16 MHz tck_i, and the two test clocks
# that the multiplexer passes on
PERIODS = {
    "clk_i": 15.625,
    "scan_clk_i": 31.25,
    "tck_i": 62.5,
    "test_clk_fast": 15.625,
    "test_clk_scan": 31.25,
}
CORNERS = ("slow", "fast")

# Crossings that the SDC bounds and that must be timed at every corner
CROSSINGS = (
    ("tck_i", "clk_i"),
    ("clk_i", "tck_i"),
    ("clk_i", "test_clk_scan"),
    ("scan_clk_i", "test_clk_fast"),
    ("test_clk_fast", "clk_i"),
)

# cut_clk_o is the CUT clock and carries no data, so it has no output delay. The CUT's data
# ports are timed against the test clocks instead. Any other gap fails.
ACCEPTED_GAPS = {
    ("output port missing set_output_delay", "cut_clk_o"),
    ("unconstrained endpoint", "cut_clk_o"),
}


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("reports", type=pathlib.Path, help="the flow's reports folder")
    parser.add_argument("logs", type=pathlib.Path, help="the flow's logs folder")
    args = parser.parse_args()

    failures = []
    figures = {}

    def read(path):
        if not path.is_file():
            failures.append(f"missing {path}")
            return None
        return path.read_text()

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
    counts = {}
    gaps = []
    for line in lines:
        if match := re.fullmatch(r"clock (\S+) period ([-0-9.]+)", line):
            clocks[match[1]] = float(match[2])
        elif match := re.fullmatch(r"corner (\S+) setup (\S+) hold (\S+)", line):
            corners[match[1]] = (match[2], match[3])
        elif match := re.fullmatch(r"crossing (\S+) (\S+) (\S+) setup (\S+) hold (\S+)", line):
            crossings[(match[1], match[2], match[3])] = (match[4], match[5])
        elif match := re.fullmatch(r"(constraint gaps|unrouted nets) (\d+)", line):
            counts[match[1]] = int(match[2])
        elif match := re.fullmatch(r"constraint gap: (.*)", line):
            gaps.append(match[1])
        else:
            failures.append(f"6_signoff.rpt: cannot read '{line}'")

    if text is not None:
        for clock, period in PERIODS.items():
            if clock not in clocks:
                failures.append(f"no period for {clock}")
            elif abs(clocks[clock] - period) > 1e-3:
                failures.append(f"{clock} period {clocks[clock]} ns, not {period} ns")
        for clock in clocks:
            if clock not in PERIODS:
                failures.append(f"unexpected clock {clock}")

        for corner in CORNERS:
            if corner not in corners:
                failures.append(f"no slack for corner {corner}")
                continue
            for kind, value in zip(("setup", "hold"), corners[corner]):
                slack(value, f"{kind} slack, {corner} corner (ns)")

        for corner in CORNERS:
            for launch, capture in CROSSINGS:
                key = (corner, launch, capture)
                if key not in crossings:
                    failures.append(f"no figures from {launch} to {capture} at {corner}")
                    continue
                for kind, value in zip(("setup", "hold"), crossings[key]):
                    slack(value, f"{launch} to {capture} {kind}, {corner} (ns)")

        # Gap lines come as a warning followed by the names it applies to.
        kind = None
        accepted = 0
        for gap in gaps:
            if match := re.fullmatch(r"Warning: There (?:is|are) \d+ (.*?)s?\.", gap):
                kind = match[1]
            elif gap.startswith("  ") and kind is not None:
                name = gap.strip()
                if (kind, name) in ACCEPTED_GAPS:
                    accepted += 1
                else:
                    failures.append(f"constraint gap, {kind}: {name}")
            else:
                failures.append(f"cannot read constraint gap '{gap}'")
        if gaps:
            figures["accepted constraint gaps"] = f"{accepted} (cut_clk_o)"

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
    route = read(args.logs / "5_2_route.json")
    if route is not None:
        errors = json.loads(route).get("detailedroute__route__drc_errors")
        if errors is None:
            failures.append("5_2_route.json has no DRC count")
        elif errors:
            failures.append(f"{errors} router DRC violations")
        else:
            figures["router DRC violations"] = "0"

    # cells and area
    final = read(args.logs / "6_report.json")
    if final is not None:
        metrics = json.loads(final)
        for key, name in (("finish__design__instance__count__stdcell", "standard cells, no fill"),
                          ("finish__design__instance__area__stdcell", "standard cell area (um2)"),
                          ("finish__design__core__area", "core area (um2)"),
                          ("finish__design__die__area", "die area (um2)")):
            if key not in metrics:
                failures.append(f"6_report.json has no {key}")
            else:
                figures[name] = f"{metrics[key]:.0f}"

    for name, value in figures.items():
        print(f"{name:44} {value}")
    for failure in failures:
        print(f"FAIL: {failure}")
    print("layout check", "failed" if failures else "passed")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
