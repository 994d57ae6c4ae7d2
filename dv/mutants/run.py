#!/usr/bin/env python3
"""Apply each enabled mutant to a copy of the RTL and run its test.

A mutant is killed when its test fails, the testbench watchdog included. A
wall-clock time-out is no kill. A row whose test is `eqy` or `miter` is instead
proved equivalent to the unchanged unit, both read from the RTL file list as
synthesis reads them, so assertion code leaves both. `eqy` runs eqy on the two.
`miter` builds a miter of the two with shared inputs, asserts that every output
is equal, holds rst_ni low in the first cycle and proves it unbounded with sby
(abc pdr after lcorr). Only a PASS counts, and a failed, undecided or timed-out
proof fails the row. The run fails if a row survives without a waiver or a
`known` mark, if a row cannot be run (its line is gone, it does not build or
its run timed out), or if more than two rows are waived. A `known` row is a
survivor listed in the known issues, reported apart. A row that cannot be run
must leave the table.
The test runner's command line follows `--`. One table holds the rows of both
blocks, and --select picks the rows of one block by their unit's name.
"""

import argparse
import concurrent.futures as futures
import os
import re
import shutil
import subprocess
import sys

COLUMNS = ["id", "unit", "file", "line", "kind", "operator", "old", "new", "test", "status"]
MAX_WAIVED = 2
# Rows whose test column holds one of these are proved equivalent to the design instead of run
EQUIVALENCE = "eqy"
MITER = "miter"
PROOFS = (EQUIVALENCE, MITER)
MITER_TIMEOUT = 600

# Miter of the unit and its mutated copy. Each copy is flattened and renamed so that both fit
# one design, and the miter's inputs are left open in the wrapper, where they become its ports.
# Every register with an asynchronous reset is given its reset value as its initial value. The
# reset of the first cycle loads that value anyway, so nothing observable changes, but lcorr
# can then merge the registers that the two copies hold in common. pdr alone times out on a
# unit the size of ol_march.
MITER_JOB = """[options]
mode prove
multiclock on
timeout {timeout}

[engines]
abc lcorr; pdr

[script]
read_slang -F {gold} --top {unit}
flatten
sim -resetn rst_ni -n 1 -w {unit}
rename {unit} gold
design -stash gold
read_slang -F {gate} --top {unit}
flatten
sim -resetn rst_ni -n 1 -w {unit}
rename {unit} gate
design -copy-from gold -as gold gold
miter -equiv -flatten -make_assert gold gate miter
read_verilog -formal {reset}
hierarchy -top miter_reset
proc
flatten
setundef -undriven -undef -expose
prep -top miter_reset
"""

# Both copies start from reset
MITER_RESET = """module miter_reset;
  wire rst_ni;

  miter miter (.in_rst_ni(rst_ni));

  always @* if ($initstate) assume (!rst_ni);
endmodule
"""


def read_words(path):
    with open(path) as handle:
        return [line.split("#", 1)[0].strip() for line in handle if line.split("#", 1)[0].strip()]


def read_table(path):
    rows, errors = [], []
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            if text.startswith("#") or not text.strip() or text.startswith("id\t"):
                continue
            fields = text.rstrip("\n").split("\t")
            if len(fields) != len(COLUMNS):
                errors.append(f"{path}:{number}: expected {len(COLUMNS)} fields, found {len(fields)}")
                continue
            row = dict(zip(COLUMNS, fields))
            status = row["status"].split(None, 1)
            if not status or status[0] not in ("open", "waived", "known") or \
                    (status[0] in ("waived", "known") and len(status) < 2):
                errors.append(f"{path}:{number}: status must be open, `waived REASON` or"
                              " `known REASON`")
            rows.append(row)
    return rows, errors


def mutate(row, rtl_list, out):
    # Copy the folder of the file list, so includes and the list resolve in the copy.
    source = os.path.dirname(os.path.abspath(rtl_list))
    work = os.path.join(out, row["id"])
    shutil.rmtree(work, ignore_errors=True)
    shutil.copytree(source, os.path.join(work, "rtl"))
    target = os.path.join(work, "rtl", os.path.relpath(os.path.abspath(row["file"]), source))
    if not os.path.isfile(target):
        return None
    with open(target) as handle:
        lines = handle.read().split("\n")
    # Edits above a drawn line move it, so a line that moved is found by its text when that
    # text is unique in the file. A line whose text is gone, or is no longer unique, is gone.
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        matches = [number for number, text in enumerate(lines) if text.strip() == row["old"]]
        if len(matches) != 1:
            return None
        index = matches[0]
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"]
    with open(target, "w") as handle:
        handle.write("\n".join(lines))
    return os.path.join(work, "rtl", os.path.basename(rtl_list))


def run_test(runner, rtl_list, test, out, log_path):
    command = runner + ["--rtl", rtl_list, "--out", out, "--only", test, "--jobs", "2"]
    with open(log_path, "w") as log:
        return subprocess.run(command, stdout=log, stderr=subprocess.STDOUT,
                              stdin=subprocess.DEVNULL).returncode


def prove_equivalent(row, gold_list, gate_list, work):
    # read_slang defines SYNTHESIS, so assertion code leaves both sides
    sides = []
    for side, rtl_list in (("gold", gold_list), ("gate", gate_list)):
        sides.append(f"[{side}]\nread_slang -F {os.path.abspath(rtl_list)} --top {row['unit']}\n"
                     f"prep -top {row['unit']}\n")
    job = os.path.join(work, "equiv.eqy")
    with open(job, "w") as handle:
        handle.write("\n".join(sides) + "\n[strategy sat]\nuse sat\ndepth 2\n")
    with open(os.path.join(work, "equiv.log"), "w") as log:
        code = subprocess.run(["eqy", "-f", "-d", os.path.join(work, "equiv"), job], stdout=log,
                              stderr=subprocess.STDOUT, stdin=subprocess.DEVNULL).returncode
    return "equivalent" if code == 0 else "not proved equivalent"


def prove_miter(row, gold_list, gate_list, work):
    reset = os.path.abspath(os.path.join(work, "miter_reset.v"))
    with open(reset, "w") as handle:
        handle.write(MITER_RESET)
    job = os.path.join(work, "miter.sby")
    with open(job, "w") as handle:
        handle.write(MITER_JOB.format(timeout=MITER_TIMEOUT, unit=row["unit"], reset=reset,
                                      gold=os.path.abspath(gold_list),
                                      gate=os.path.abspath(gate_list)))
    log_path = os.path.join(work, "miter.log")
    with open(log_path, "w") as log:
        subprocess.run(["sby", "-f", "-d", os.path.join(work, "miter"), job], stdout=log,
                       stderr=subprocess.STDOUT, stdin=subprocess.DEVNULL)
    with open(log_path, errors="replace") as log:
        found = re.findall(r"DONE \((\w+)", log.read())
    status = found[-1] if found else "no result"
    return "equivalent" if status == "PASS" else f"not proved equivalent, sby {status}"


def judge(row, args, runner):
    work = os.path.join(args.out, row["id"])
    rtl_list = mutate(row, args.rtl, args.out)
    if rtl_list is None:
        return "line gone"
    if row["test"] == EQUIVALENCE:
        return prove_equivalent(row, args.rtl, rtl_list, work)
    if row["test"] == MITER:
        return prove_miter(row, args.rtl, rtl_list, work)
    log_path = os.path.join(work, "test.log")
    code = run_test(runner, rtl_list, row["test"], os.path.join(work, "test"), log_path)
    if code == 1:
        # Only a failure that the test itself reports is a kill, not the runner's time-out.
        with open(log_path, errors="replace") as log:
            lines = log.read().splitlines()
        failed = lines[lines.index("failed runs:") + 1:] if "failed runs:" in lines else []
        failed = [line for line in failed if line.startswith("  ")]
        if failed and all("timed out after" in line for line in failed):
            return "timed out"
    return {0: "survived", 1: "killed", 3: "no build"}.get(code, f"runner error {code}")


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--table", required=True)
    parser.add_argument("--units", required=True, help="file of enabled units")
    parser.add_argument("--rtl", required=True, help="RTL file list")
    parser.add_argument("--tests", required=True, help="test list")
    parser.add_argument("--out", required=True)
    parser.add_argument("--jobs", type=int, default=len(os.sched_getaffinity(0)))
    parser.add_argument("--select", default="", help="regular expression on the unit names of "
                        "the rows that belong to this run")
    parser.add_argument("runner", nargs="+", help="test runner command line")
    args = parser.parse_args()
    runner = args.runner + [os.path.abspath(args.tests)]

    for path in (args.table, args.units, args.tests):
        if not os.path.isfile(path):
            print(f"mutants: {path} is missing")
            return 1
    units = set(read_words(args.units))
    rows, errors = read_table(args.table)
    # The limit on waivers holds for the whole table, whichever block is run
    waived = [row for row in rows if row["status"].startswith("waived")]
    if len(waived) > MAX_WAIVED:
        errors.append(f"{len(waived)} rows of the table are waived, at most {MAX_WAIVED} may be")
    rows = [row for row in rows if re.match(args.select, row["unit"])]
    tests = {line.split()[0] for line in read_words(args.tests) if "known" not in line.split()[3:4]}
    enabled = [row for row in rows if row["unit"] in units]
    waiting = sorted({row["unit"] for row in rows} - units)
    if waiting:
        print(f"mutants: {len(rows) - len(enabled)} rows not run, their units are not yet in "
              f"{args.units}: {' '.join(waiting)}")
    for row in enabled:
        if row["test"] not in tests and row["test"] not in PROOFS:
            errors.append(f"mutant {row['id']}: test `{row['test']}` is not in {args.tests}"
                          " as a run that is not a known issue")
    if errors:
        print("\n".join(errors))
        return 1
    if not enabled:
        print(f"mutants: no unit in {args.units} has a row, so no mutant was run")
        return 0

    # The tests must pass on the unchanged RTL, or a failure would not show a kill.
    os.makedirs(args.out, exist_ok=True)
    baseline = sorted({row["test"] for row in enabled} - set(PROOFS))
    with futures.ThreadPoolExecutor(max_workers=max(1, args.jobs // 2)) as pool:
        codes = pool.map(lambda test: run_test(runner, args.rtl, test,
                                               os.path.join(args.out, "base", test),
                                               os.path.join(args.out, f"base.{test}.log")),
                         baseline)
        broken = [test for test, code in zip(baseline, codes) if code != 0]
    if broken:
        for test in broken:
            print(f"mutants: {test} fails on the unchanged RTL, see {args.out}/base.{test}.log")
        return 1

    with futures.ThreadPoolExecutor(max_workers=max(1, args.jobs // 2)) as pool:
        outcomes = list(pool.map(lambda row: judge(row, args, runner), enabled))

    counts, failures = {}, 0
    for row, outcome in zip(enabled, outcomes):
        note = ""
        if outcome == "survived" and row["status"].startswith("waived"):
            outcome, note = "waived", " (" + row["status"].split(None, 1)[1] + ")"
        elif outcome == "survived" and row["status"].startswith("known"):
            outcome, note = "known survivor", " (" + row["status"].split(None, 1)[1] + ")"
        elif outcome == "killed" and row["status"].startswith("known"):
            note = " (marked known, the mark can go)"
        elif outcome not in ("killed", "equivalent"):
            failures += 1
        counts[outcome] = counts.get(outcome, 0) + 1
        print(f"mutant {row['id']:>3} {row['unit']:<10} {row['test']:<16} {outcome}{note}")
    print("mutants: " + ", ".join(f"{count} {outcome}" for outcome, count in sorted(counts.items())))
    if counts.get("no build") or counts.get("line gone"):
        print("mutants: rows that do not build or whose line is gone must leave the table")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
