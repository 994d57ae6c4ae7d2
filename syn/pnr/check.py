#!/usr/bin/env python3
"""Pass check of a finished layout, from the flow's reports."""

import argparse
import json
import pathlib
import re
import sys

# clock periods in ns (64 MHz and 16 MHz)
PERIODS = {"clk_i": 15.625, "tck_i": 62.5}
CORNERS = ("slow", "fast")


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

    # signoff figures
    text = read(args.reports / "6_signoff.rpt")
    lines = text.splitlines() if text is not None else []
    clocks = {}
    corners = {}
    crossings = {}
    counts = {}
    for line in lines:
        if match := re.fullmatch(r"clock (\S+) period ([-0-9.]+)", line):
            clocks[match[1]] = float(match[2])
        elif match := re.fullmatch(r"corner (\S+) setup (\S+) hold (\S+)", line):
            corners[match[1]] = (match[2], match[3])
        elif match := re.fullmatch(r"crossing (\S+) (\S+) (\S+) setup (\S+) hold (\S+)", line):
            crossings[(match[1], match[2], match[3])] = (match[4], match[5])
        elif match := re.fullmatch(r"(constraint gaps|unrouted nets) (\d+)", line):
            counts[match[1]] = int(match[2])
        elif not line.startswith("constraint gap: "):
            failures.append(f"6_signoff.rpt: cannot read '{line}'")
    if text is not None:
        for clock, period in PERIODS.items():
            if clock not in clocks:
                failures.append(f"no period for {clock}")
            elif abs(clocks[clock] - period) > 1e-3:
                failures.append(f"{clock} period {clocks[clock]} ns, not {period} ns")
        for corner in CORNERS:
            if corner not in corners:
                failures.append(f"no slack for corner {corner}")
                continue
            for kind, value in zip(("setup", "hold"), corners[corner]):
                try:
                    slack = float(value)
                except ValueError:
                    failures.append(f"{corner} {kind} slack is '{value}'")
                    continue
                figures[f"{kind} slack, {corner} corner (ns)"] = f"{slack:.2f}"
                if slack < 0:
                    failures.append(f"{corner} {kind} slack {slack} ns")
        # The TAP crossing must be timed both ways, at every corner.
        for corner in CORNERS:
            for launch, capture in (("tck_i", "clk_i"), ("clk_i", "tck_i")):
                key = (corner, launch, capture)
                if key not in crossings:
                    failures.append(f"no crossing figures from {launch} to {capture} at {corner}")
                    continue
                for kind, value in zip(("setup", "hold"), crossings[key]):
                    try:
                        slack = float(value)
                    except ValueError:
                        failures.append(f"{launch} to {capture} {kind} slack at {corner} is '{value}'")
                        continue
                    figures[f"{launch} to {capture} {kind}, {corner} (ns)"] = f"{slack:.2f}"
                    if slack < 0:
                        failures.append(f"{launch} to {capture} {kind} slack {slack} ns at {corner}")
        for name in ("constraint gaps", "unrouted nets"):
            if name not in counts:
                failures.append(f"no count of {name}")
            elif counts[name]:
                failures.append(f"{counts[name]} {name}")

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
                          ("finish__design__instance__count__macros", "SRAM macros"),
                          ("finish__design__instance__area__macros", "SRAM macro area (um2)"),
                          ("finish__design__die__area", "die area (um2)")):
            if key not in metrics:
                failures.append(f"6_report.json has no {key}")
            else:
                figures[name] = f"{metrics[key]:.0f}"

    for name, value in figures.items():
        print(f"{name:36} {value}")
    for failure in failures:
        print(f"FAIL: {failure}")
    print("layout check", "failed" if failures else "passed")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
