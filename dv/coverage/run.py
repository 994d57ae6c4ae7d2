#!/usr/bin/env python3
"""Line, branch and cover-point coverage of rtl/ from Verilator runs of the test lists.

A suite is a test list with its RTL list, its top-level testbench, that
testbench's parameters and its C files. The first suite's options come before
any --suite, and each --suite LIST starts another with options of its own:

    run.py [options] LIST --rtl R --tb T ... --suite LIST2 --rtl R2 --tb T2 ...

A configuration of a list is either the values of the top-level testbench's
parameters joined by x (16 for NUM_MEMS, 64x4 for CHAINS,CHANNELS) or the name
of another testbench of the suite. Each is built once and every test runs on
that build with +test= and +seed=. The runs' coverage files of every suite are
merged by verilator_coverage, and the merged file is read for the figures. Each
line named in the exclusion file leaves the counts, and an exclusion that names
no line or more than one fails the run. A figure under the target, and a cover
point that no run hits, must be named in the known-issues list.
"""

import argparse
import collections
import concurrent.futures as futures
import os
import re
import resource
import shlex
import shutil
import signal
import subprocess
import sys
import time

PASS_LINE = re.compile(r"^TEST PASSED")
FAIL_LINE = re.compile(r"^(TEST FAILED|%?Error|ERROR)")


def parse_list(path, suite):
    runs, errors = [], []
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            words = text.split("#", 1)[0].split()
            if not words:
                continue
            if len(words) < 3 or not words[2].isdigit() or (words[3:] and words[3] != "known"):
                errors.append(f"{path}:{number}: expected NAME CONFIG SEED [known REASON]")
                continue
            runs.append({"test": words[0], "config": words[1], "seed": words[2],
                         "known": len(words) > 3, "suite": suite})
    return runs, errors


# An anchored exclusion takes the only line of its text within this many lines after the anchor
ANCHOR_SPAN = 12


def parse_exclusions(path):
    # FILE <tab> LINE TEXT <tab> ANCHOR TEXT or - <tab> REASON, one a line
    entries, errors = [], []
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            if text.startswith("#") or not text.strip():
                continue
            fields = [field.strip() for field in text.rstrip("\n").split("\t")]
            if len(fields) != 4 or not all(fields):
                errors.append(f"{path}:{number}: expected FILE, LINE TEXT, ANCHOR TEXT or - and "
                              "REASON, tab-separated")
                continue
            entries.append({"where": f"{path}:{number}", "file": fields[0], "text": fields[1],
                            "anchor": None if fields[2] == "-" else fields[2]})
    return entries, errors


def resolve_exclusions(entries):
    """Turn each exclusion into the one line it names, or an error.

    Without an anchor the text must stand on exactly one line of the file. With one, the anchor
    text must stand on exactly one line, and the text on exactly one of the ANCHOR_SPAN lines
    after it. A line named twice is an error too.
    """
    excluded, errors, texts = collections.defaultdict(set), [], {}
    for entry in entries:
        name = entry["file"]
        if name not in texts:
            try:
                with open(name) as handle:
                    texts[name] = [line.strip() for line in handle.read().splitlines()]
            except OSError as error:
                errors.append(f"{entry['where']}: cannot read {name}: {error}")
                texts[name] = None
        lines = texts[name]
        if lines is None:
            continue
        start, stop, scope = 0, len(lines), "the file"
        if entry["anchor"] is not None:
            anchors = [i for i, line in enumerate(lines) if line == entry["anchor"]]
            if len(anchors) != 1:
                errors.append(f"{entry['where']}: anchor {entry['anchor']!r} stands on "
                              f"{len(anchors)} lines of {name}, not one")
                continue
            start, stop = anchors[0] + 1, min(len(lines), anchors[0] + 1 + ANCHOR_SPAN)
            scope = f"the {ANCHOR_SPAN} lines after line {anchors[0] + 1}"
        found = [i + 1 for i in range(start, stop) if lines[i] == entry["text"]]
        if len(found) != 1:
            errors.append(f"{entry['where']}: {entry['text']!r} stands on {len(found)} lines of "
                          f"{scope} in {name}, not one")
            continue
        if found[0] in excluded[name]:
            errors.append(f"{entry['where']}: line {found[0]} of {name} is excluded twice")
            continue
        excluded[name].add(found[0])
    return excluded, errors


def execute(command, log_path, cwd, timeout):
    # Each command gets its own process group, so a time-out also ends its children.
    start = time.monotonic()
    with open(log_path, "w") as log:
        log.write("# " + shlex.join(command) + "\n")
        log.flush()
        try:
            process = subprocess.Popen(command, stdout=log, stderr=subprocess.STDOUT, cwd=cwd,
                                       stdin=subprocess.DEVNULL, start_new_session=True)
        except OSError as error:
            return f"could not start: {error}", time.monotonic() - start
        try:
            code = process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return f"timed out after {timeout} s", time.monotonic() - start
    if code != 0:
        return f"exit code {code}", time.monotonic() - start
    return None, time.monotonic() - start


def top_values(config, suite):
    """The parameter values of a top-level configuration, or None for another testbench."""
    values = config.split("x")
    if len(values) == len(suite.params) and all(value.isdigit() for value in values):
        return values
    return None


def build(config, suite, args, build_jobs):
    work = os.path.join(args.out, f"c{config}")
    shutil.rmtree(work, ignore_errors=True)
    os.makedirs(work)
    benches = {os.path.splitext(os.path.basename(path))[0]: path for path in suite.bench}
    values = top_values(config, suite)
    if values is not None:
        top, sources = suite.top, ["-F", suite.tb]
        params = [f"-G{name}={value}" for name, value in zip(suite.params, values)]
    else:
        path = benches.get(config, os.path.join(suite.units, config + ".f"))
        top, sources, params = config, ["-F", path], []
    command = [args.verilator] + shlex.split(args.flags) + [
        "--top-module", top, "--Mdir", work, "-o", "sim", "-j", str(build_jobs),
        args.config_file, "-F", suite.rtl] + sources + suite.model + params
    problem, seconds = execute(command, os.path.join(args.out, f"build.c{config}.log"), None,
                               args.build_timeout)
    return config, problem, seconds


def simulate(run, args):
    work = os.path.join(args.out, f"c{run['config']}", f"{run['test']}.s{run['seed']}")
    shutil.rmtree(work, ignore_errors=True)
    os.makedirs(work)
    log_path = os.path.join(work, "run.log")
    # The seed also fills every register and memory of a unit testbench at time zero. The
    # top-level testbenches and the chain start from zeros, because their rst_ni is low from time
    # zero without a falling edge, so a random reset synchronizer could leave reset at the first
    # clock edge and fire the assertions on random state.
    suite = run["suite"]
    benches = {os.path.splitext(os.path.basename(path))[0] for path in suite.bench}
    start = "0" if top_values(run["config"], suite) is not None or run["config"] in benches else "2"
    command = [os.path.abspath(os.path.join(args.out, f"c{run['config']}", "sim")),
               f"+test={run['test']}", f"+seed={run['seed']}", f"+verilator+rand+reset+{start}",
               f"+verilator+seed+{run['seed']}", f"+scratch={os.path.abspath(work)}",
               f"+verilator+coverage+file+{os.path.abspath(os.path.join(work, 'coverage.dat'))}"]
    # Tests open the case files by paths from the top of the tree, so they run there, and write
    # their own fault lists into the run's folder.
    problem, seconds = execute(command, log_path, None, args.timeout)
    if problem is None:
        with open(log_path, errors="replace") as log:
            lines = log.read().splitlines()[1:]
        if any(FAIL_LINE.match(line) for line in lines):
            problem = next(line for line in lines if FAIL_LINE.match(line)).strip()
        elif not any(PASS_LINE.match(line) for line in lines):
            problem = "no TEST PASSED line"
        elif not os.path.isfile(os.path.join(work, "coverage.dat")):
            problem = "no coverage.dat"
    run.update(problem=problem, seconds=seconds, data=os.path.join(work, "coverage.dat"),
               log=log_path)
    return run


def read_points(path):
    # Each point is a line C '<key>\x02<value>\x01...' COUNT.
    points = []
    with open(path, errors="replace") as handle:
        for text in handle:
            if text.startswith("#") or not text.strip():
                continue
            match = re.fullmatch(r"C '(.*)' (\d+)\s*", text)
            if not match:
                raise ValueError(f"{path}: unparsed line {text[:80]!r}")
            fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if item)
            points.append((fields, int(match.group(2))))
    return points


def line_numbers(spec):
    numbers = set()
    for part in spec.split(","):
        if "-" in part:
            low, high = part.split("-")
            numbers.update(range(int(low), int(high) + 1))
        elif part:
            numbers.add(int(part))
    return numbers


def add_suite_options(parser):
    parser.add_argument("list")
    parser.add_argument("--rtl", required=True, help="RTL file list")
    parser.add_argument("--tb", required=True, help="file list of the top-level testbench")
    parser.add_argument("--top", default="tb", help="top module of the top-level testbench")
    parser.add_argument("--params", default="NUM_MEMS",
                        help="the top-level testbench's parameters, comma-separated, in the "
                        "order of the values of a configuration")
    parser.add_argument("--units", required=True, help="folder of the unit testbenches' lists")
    parser.add_argument("--bench", action="append", default=[],
                        help="file list of a further testbench, named like its top module")
    parser.add_argument("--model", action="append", required=True,
                        help="C file of the reference model or the testbench")


def parse_arguments(argv):
    # Each --suite starts the options of another suite.
    groups = [[]]
    for word in argv:
        if word == "--suite":
            groups.append([])
        else:
            groups[-1].append(word)
    parser = argparse.ArgumentParser(
        description=__doc__.splitlines()[0],
        epilog="--suite LIST [suite options] adds a suite, with the options of the first")
    add_suite_options(parser)
    parser.add_argument("--config-file", required=True, help="Verilator configuration file")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--known-issues", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--verilator", default="verilator")
    parser.add_argument("--flags", default="", help="Verilator build options")
    parser.add_argument("--target", type=float, default=90.0)
    parser.add_argument("--jobs", type=int, default=len(os.sched_getaffinity(0)))
    parser.add_argument("--timeout", type=int, default=600, help="seconds per run")
    parser.add_argument("--build-timeout", type=int, default=3600, help="seconds per build")
    args = parser.parse_args(groups[0])
    suite_parser = argparse.ArgumentParser(prog=f"{parser.prog} ... --suite")
    add_suite_options(suite_parser)
    suites = [args] + [suite_parser.parse_args(group) for group in groups[1:]]
    for suite in suites:
        suite.params = suite.params.split(",")
    return args, suites


def main():
    args, suites = parse_arguments(sys.argv[1:])

    for tool in (args.verilator, "verilator_coverage"):
        if shutil.which(tool) is None:
            print(f"coverage: {tool} is not on PATH")
            return 1
    runs, errors, owner = [], [], {}
    for suite in suites:
        more_runs, more = parse_list(suite.list, suite)
        runs += more_runs
        errors += more
        for config in {run["config"] for run in more_runs}:
            if owner.setdefault(config, suite.list) != suite.list:
                errors.append(f"{suite.list}: configuration {config} is built for "
                              f"{owner[config]} already")
    entries, more = parse_exclusions(args.exclusions)
    errors += more
    exclusions, more = resolve_exclusions(entries)
    errors += more
    if errors or not runs:
        print("\n".join(errors) or "coverage: no runs in " +
              " ".join(suite.list for suite in suites))
        return 1
    os.makedirs(args.out, exist_ok=True)
    rtl_roots = {os.path.dirname(os.path.abspath(suite.rtl)) for suite in suites}
    started = time.monotonic()

    # builds
    configs = sorted({run["config"]: run["suite"] for run in runs}.items())
    # Each build may use every core, because their compile phases rarely meet.
    build_jobs = args.jobs
    broken = set()
    with futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for config, problem, seconds in pool.map(lambda pair: build(*pair, args, build_jobs),
                                                 configs):
            print(f"build {config}: {problem or 'done'} ({seconds:.0f} s)", flush=True)
            if problem:
                broken.add(config)
    if broken:
        print(f"coverage: build failed for {' '.join(sorted(broken))}, see {args.out}/build.c*.log")
        return 1

    # runs
    with futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        done = list(pool.map(lambda run: simulate(run, args), runs))
    failed = []
    for run in done:
        verdict = "PASS" if run["problem"] is None else ("KNOWN" if run["known"] else "FAIL")
        print(f"{verdict} {run['test']} {run['config']} seed={run['seed']} "
              f"({run['seconds']:.0f} s)" + (f": {run['problem']}" if run["problem"] else ""))
        if run["problem"] and not run["known"]:
            failed.append(run)
    # A known run still counts toward the figures, so its data file must be there too.
    missing = [run for run in done if not os.path.isfile(run["data"])]
    data = [run["data"] for run in done if run not in missing]
    if not data:
        print("coverage: no run left a data file")
        return 1

    # merge
    merged = os.path.join(args.out, "merged.dat")
    problem, _ = execute(["verilator_coverage", "--write", merged] + data,
                         os.path.join(args.out, "merge.log"), None, args.timeout)
    if problem:
        print(f"coverage: verilator_coverage failed ({problem}), see {args.out}/merge.log")
        return 1
    problem, _ = execute(["verilator_coverage", "--annotate", os.path.join(args.out, "annotated"),
                          merged], os.path.join(args.out, "annotate.log"), None, args.timeout)
    if problem:
        print(f"coverage: annotation failed ({problem}), see {args.out}/annotate.log")
        return 1
    try:
        points = read_points(merged)
    except ValueError as error:
        print(f"coverage: {error}")
        return 1

    # figures of rtl/ only, instances folded together
    lines = collections.defaultdict(dict)
    branches = collections.defaultdict(dict)
    covers = collections.defaultdict(int)
    sizes = {}
    for fields, count in points:
        path = os.path.abspath(fields.get("f", ""))
        if os.path.dirname(path) not in rtl_roots:
            if fields.get("t") == "user":
                covers[(os.path.relpath(path), fields.get("o", "?"))] += count
            continue
        name = os.path.relpath(path)
        if name not in sizes:
            with open(path) as handle:
                sizes[name] = len(handle.read().splitlines())
        skipped = exclusions.get(name, set())
        kind = fields.get("t")
        if kind == "line":
            for number in line_numbers(fields.get("S", fields.get("l", ""))):
                if number <= sizes[name] and number not in skipped:
                    lines[name][number] = lines[name].get(number, 0) + count
        elif kind == "branch":
            number = int(fields["l"])
            if number not in skipped:
                key = (number, fields.get("n"), fields.get("o"))
                branches[name][key] = branches[name].get(key, 0) + count
        elif kind == "user":
            covers[(name, fields.get("o", "?"))] += count
        else:
            print(f"coverage: point of unknown type {kind!r} in {name}")
            return 1
    if not lines:
        print("coverage: no line of rtl/ in the merged data")
        return 1

    with open(args.known_issues) as handle:
        known_text = handle.read()
    report = [f"{'file':<28} {'lines':>15} {'branches':>15}"]
    shortfalls = []

    def figure(hit, total):
        return 100.0 * hit / total if total else 100.0

    def row(name, line_hit, line_total, branch_hit, branch_total):
        line_pct, branch_pct = figure(line_hit, line_total), figure(branch_hit, branch_total)
        report.append(f"{name:<28} {line_hit:>5}/{line_total:<5} {line_pct:5.1f}% "
                      f"{branch_hit:>5}/{branch_total:<5} {branch_pct:5.1f}%")
        if min(line_pct, branch_pct) < args.target:
            shortfalls.append(name)

    totals = [0, 0, 0, 0]
    for name in sorted(set(lines) | set(branches)):
        counts = [sum(1 for c in lines[name].values() if c), len(lines[name]),
                  sum(1 for c in branches[name].values() if c), len(branches[name])]
        totals = [a + b for a, b in zip(totals, counts)]
        row(name, *counts)
    row("total", *totals)
    print("\n".join(report))

    report_path = os.path.join(args.out, "report.txt")
    with open(report_path, "w") as handle:
        handle.write("\n".join(report) + "\n\nexcluded lines\n")
        for name in sorted(exclusions):
            for number in sorted(exclusions[name]):
                handle.write(f"{name}:{number}\n")
        handle.write("\ncover points\n")
        for (where, name), count in sorted(covers.items()):
            handle.write(f"{where:<36} {name:<28} {'hit' if count else 'MISSED'} {count}\n")
    print("\ncover points")
    for (where, name), count in sorted(covers.items()):
        print(f"{where:<36} {name:<28} {'hit' if count else 'MISSED'} {count}")
    print(f"{sum(1 for c in covers.values() if c)} of {len(covers)} cover points hit")

    status = 0
    unlisted = [name for name in shortfalls
                if (f"``{name}``" if name != "total" else "coverage total") not in known_text]
    if shortfalls:
        print(f"\nunder {args.target:.0f}%: {' '.join(shortfalls)}")
    if unlisted:
        print(f"coverage: not listed in {args.known_issues}: {' '.join(unlisted)}")
        status = 1
    missed = sorted(name for (_, name), count in covers.items() if not count)
    missed_unlisted = [name for name in missed if f"``{name}``" not in known_text]
    if missed_unlisted:
        print(f"coverage: cover points missed and not listed in {args.known_issues}: "
              f"{' '.join(missed_unlisted)}")
        status = 1
    if failed:
        print(f"coverage: {len(failed)} runs failed: " +
              " ".join(f"{run['test']}/{run['config']}/{run['seed']}" for run in failed))
        status = 1
    if missing:
        print(f"coverage: {len(missing)} runs left no data file: " +
              " ".join(f"{run['test']}/{run['config']}/{run['seed']}" for run in missing))
        status = 1
    usage = resource.getrusage(resource.RUSAGE_CHILDREN)
    print(f"coverage: {len(done)} runs, {time.monotonic() - started:.0f} s, "
          f"{usage.ru_utime + usage.ru_stime:.0f} s of CPU, report in {report_path}")
    return status


if __name__ == "__main__":
    sys.exit(main())
