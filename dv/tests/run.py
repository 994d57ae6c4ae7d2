#!/usr/bin/env python3
"""Run the test list on the simulator in parallel and report each run.

A line of the list reads NAME CONFIG SEED [known REASON | expect-error TEXT],
where CONFIG is one of the top-level configurations given with --configs (the
NUM_MEMS of ol_mbist, CHAINSxCHANNELS of ol_lbist, or dDELAYwSTATE_WORDScCOMMIT_DEPTH of
ol_lockstep, with oOUTSTANDING after it where that is not 4) or the name of another
testbench. `known` marks a listed known issue, whose result is reported apart
and does not fail the suite. `expect-error` marks a run that must end in an
error whose line contains TEXT, such as an assertion that the test provokes on
purpose. Text after # is a comment. Another testbench is a unit testbench
(NAME.f in the units folder) or one given with --bench, such as the chain of
four instances and a logic BIST. Its top module carries the name of its file list.

The build and run commands come from the Makefile as templates in which
{rtl}, {config}, {chains}, {channels}, {delay}, {words}, {depth}, {outstanding}, {list},
{test}, {seed} and {work} are
filled in, one pair
for the top-level testbench and one for the other testbenches, where {list}
is the other testbench's file list. The build command runs once per
configuration, and a configuration that does not build starts no run. Exit
codes: 0 all passed, 1 a run failed, 2 a bad or empty list, 3 a configuration
did not build.
"""

import argparse
import concurrent.futures as futures
import os
import re
import shlex
import signal
import subprocess
import sys
import time

PASS_LINE = re.compile(r"^TEST PASSED")
FAIL_LINE = re.compile(r"^(TEST FAILED|%?Error|ERROR)")


def find_benches(units, extra):
    benches = {}
    if units and os.path.isdir(units):
        for name in sorted(os.listdir(units)):
            if name.endswith(".f"):
                benches[name[:-2]] = os.path.join(units, name)
    for path in extra:
        benches[os.path.splitext(os.path.basename(path))[0]] = path
    return benches


def parse_list(path, configs, benches):
    runs, errors, seen = [], [], set()
    try:
        with open(path) as handle:
            lines = handle.readlines()
    except OSError as error:
        errors.append(f"cannot read the test list: {error}")
        lines = []
    for number, text in enumerate(lines, 1):
        words = text.split("#", 1)[0].split()
        if not words:
            continue
        where = f"{path}:{number}"
        if len(words) < 3 or not re.fullmatch(r"\w+", words[0]):
            errors.append(f"{where}: expected NAME CONFIG SEED [known REASON]")
            continue
        name, config, seed, rest = words[0], words[1], words[2], words[3:]
        if config not in configs and config not in benches:
            errors.append(f"{where}: configuration {config} is neither one of {' '.join(configs)}"
                          " nor a testbench of its own")
        if not seed.isdigit():
            errors.append(f"{where}: seed {seed} is not a number")
        if rest and (rest[0] not in ("known", "expect-error") or len(rest) < 2):
            errors.append(f"{where}: only `known REASON` or `expect-error TEXT` may follow the seed")
        if (name, config, seed) in seen:
            errors.append(f"{where}: {name} {config} {seed} is listed twice")
        seen.add((name, config, seed))
        mark = rest[0] if rest else None
        runs.append({"test": name, "config": config, "seed": seed,
                     "known": " ".join(rest[1:]) if mark == "known" else None,
                     "expect": " ".join(rest[1:]) if mark == "expect-error" else None})
    return runs, errors


SHAPE = re.compile(r"(\d+)x(\d+)")
LOCKSTEP = re.compile(r"d(\d+)w(\d+)c(\d+)(?:o(\d+))?")


def config_name(config):
    if config.isdigit():
        return f"NUM_MEMS={config}"
    shape = SHAPE.fullmatch(config)
    if shape:
        return f"CHAINS={shape.group(1)} CHANNELS={shape.group(2)}"
    lockstep = LOCKSTEP.fullmatch(config)
    if lockstep:
        return (f"DELAY={lockstep.group(1)} STATE_WORDS={lockstep.group(2)}"
                f" COMMIT_DEPTH={lockstep.group(3)} OUTSTANDING={lockstep.group(4) or 4}")
    return config


def config_fields(config):
    shape = SHAPE.fullmatch(config)
    if shape:
        return {"chains": shape.group(1), "channels": shape.group(2)}
    lockstep = LOCKSTEP.fullmatch(config)
    if lockstep:
        return {"delay": lockstep.group(1), "words": lockstep.group(2), "depth": lockstep.group(3),
                "outstanding": lockstep.group(4) or "4"}
    return {}


def fill(template, fields):
    return [re.sub(r"\{(\w+)\}", lambda match: fields[match.group(1)], word)
            for word in shlex.split(template)]


def execute(command, log_path, timeout):
    # Each run gets its own process group, so a timeout also ends its children.
    start = time.monotonic()
    with open(log_path, "w") as log:
        log.write("# " + shlex.join(command) + "\n")
        log.flush()
        try:
            process = subprocess.Popen(command, stdout=log, stderr=subprocess.STDOUT,
                                       stdin=subprocess.DEVNULL, start_new_session=True)
        except OSError as error:
            return f"could not start: {error}", time.monotonic() - start
        try:
            code = process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return f"timed out after {timeout} s", time.monotonic() - start
    if code < 0:
        return f"killed by signal {-code}", time.monotonic() - start
    return (None if code == 0 else f"exit code {code}"), time.monotonic() - start


def judge(run, timeout):
    problem, seconds = execute(run["command"], run["log"], timeout)
    if problem is None:
        try:
            with open(run["log"], errors="replace") as log:
                lines = log.read().splitlines()[1:]
        except OSError:
            lines = None
        if lines is None:
            problem = "log is missing"
        elif any(FAIL_LINE.match(line) for line in lines):
            problem = next(line for line in lines if FAIL_LINE.match(line)).strip()
        elif not any(PASS_LINE.match(line) for line in lines):
            problem = "no TEST PASSED line"
    if run["expect"] is not None:
        problem = expected_error(problem, run["log"], run["expect"])
    run["problem"], run["seconds"] = problem, seconds
    return run


def expected_error(problem, log_path, text):
    """A run marked expect-error passes only if it failed and its first error names TEXT."""
    if problem is None:
        return f"passed, but an error naming {text} was expected"
    if problem.startswith(("timed out", "killed", "could not start", "log is missing")):
        return problem
    try:
        with open(log_path, errors="replace") as log:
            errors = [line for line in log.read().splitlines()[1:] if FAIL_LINE.match(line)]
    except OSError:
        return "log is missing"
    if errors and text in errors[0]:
        return None
    first = errors[0].strip() if errors else problem
    return f"expected an error naming {text}, got: {first}"


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("list")
    parser.add_argument("--build", required=True, help="build command template")
    parser.add_argument("--run", required=True, help="run command template")
    parser.add_argument("--rtl", required=True, help="RTL file list")
    parser.add_argument("--out", required=True, help="folder for work and logs")
    parser.add_argument("--configs", default="1 16")
    parser.add_argument("--units", help="folder of the unit testbenches' file lists")
    parser.add_argument("--bench", action="append", default=[],
                        help="file list of a further testbench, run like a unit testbench")
    parser.add_argument("--unit-build", help="build command template of a unit testbench")
    parser.add_argument("--unit-run", help="run command template of a unit testbench")
    parser.add_argument("--only", help="run only the lines of this test")
    parser.add_argument("--jobs", type=int, default=len(os.sched_getaffinity(0)))
    parser.add_argument("--timeout", type=int, default=300, help="seconds per build or run")
    args = parser.parse_args()

    benches = find_benches(args.units, args.bench)
    missing = [path for path in args.bench if not os.path.isfile(path)]
    if missing:
        print(f"testbench file list not found: {' '.join(missing)}", file=sys.stderr)
        return 2
    runs, errors = parse_list(args.list, args.configs.split(), benches)
    if errors:
        print("\n".join(errors), file=sys.stderr)
        return 2
    if args.only:
        runs = [run for run in runs if run["test"] == args.only]
    if not runs:
        print(f"no runs to do in {args.list}" + (f" for {args.only}" if args.only else ""))
        print("0 passed, 0 failed")
        return 2

    # build check, once per configuration
    os.makedirs(args.out, exist_ok=True)
    rtl = os.path.abspath(args.rtl)
    configs = sorted({run["config"] for run in runs})
    unit_configs = {config for config in configs if config not in args.configs.split()}
    if unit_configs and not (args.unit_build and args.unit_run):
        print("unit testbenches are listed but no unit build and run commands were given",
              file=sys.stderr)
        return 2
    broken = set()
    with futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        builds = {}
        for config in configs:
            work = os.path.join(args.out, f"c{config}")
            os.makedirs(work, exist_ok=True)
            template = args.unit_build if config in unit_configs else args.build
            command = fill(template, {"rtl": rtl, "config": config, "work": work,
                                      "list": benches.get(config, ""), **config_fields(config)})
            builds[config] = pool.submit(execute, command, os.path.join(work, "build.log"), args.timeout)
        for config, build in builds.items():
            problem, _ = build.result()
            if problem:
                broken.add(config)
                print(f"BUILD FAILED {config_name(config)}: {problem}, see {args.out}/c{config}/build.log")

    for run in runs:
        work = os.path.join(args.out, f"c{run['config']}")
        template = args.unit_run if run["config"] in unit_configs else args.run
        run["command"] = fill(template, dict(run, rtl=rtl, work=work,
                                             list=benches.get(run["config"], ""),
                                             **config_fields(run["config"])))
        run["log"] = os.path.join(work, f"{run['test']}.s{run['seed']}.log")
        if run["config"] in broken:
            run["problem"], run["seconds"] = "not built", 0.0
            run["log"] = os.path.join(work, "build.log")

    todo = [run for run in runs if run["config"] not in broken]
    with futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        jobs = [pool.submit(judge, run, args.timeout) for run in todo]
        for job in futures.as_completed(jobs):
            run = job.result()
            verdict = "PASS" if run["problem"] is None else "FAIL"
            print(f"{verdict} {run['test']} {config_name(run['config'])} seed={run['seed']}"
                  f" ({run['seconds']:.1f} s)", flush=True)

    # summary
    listed = [run for run in runs if not run["known"]]
    failed = [run for run in listed if run["problem"]]
    known = [run for run in runs if run["known"]]
    if failed:
        print("\nfailed runs:")
        for run in failed:
            print(f"  {run['test']} {config_name(run['config'])} seed={run['seed']}: "
                  f"{run['problem']} ({run['log']})")
    if known:
        print("\nknown issues:")
        for run in known:
            state = "now passes" if run["problem"] is None else f"still fails: {run['problem']}"
            print(f"  {run['test']} {config_name(run['config'])} seed={run['seed']}: {state}"
                  f" ({run['known']})")
    print(f"\n{len(listed) - len(failed)} passed, {len(failed)} failed")
    if broken:
        return 3
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
