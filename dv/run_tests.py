#!/usr/bin/env python3
"""Levee-TDOA test runner."""

import argparse
import concurrent.futures
import json
import os
import pathlib
import re
import shutil
import subprocess
import sys
import time
import zlib

ROOT = pathlib.Path(__file__).resolve().parent.parent
DEFAULT_BUILD = ROOT / "build"
BUILD = DEFAULT_BUILD
LOGS = BUILD / "logs"
CASES = ROOT / "dv" / "tests" / "cases"
MODEL_ENV = {"PYTHONPATH": str(ROOT / "dv" / "model")}

# Split the generated functions in the coverage build, because otherwise one
# function declares every coverage point and takes the compiler about ten minutes
COVERAGE_FLAGS = "--coverage-line --coverage-user --output-split-cfuncs 500"

# Unit testbenches: name, then the commands run in order from the repository root
UNIT_TESTS = {
    "unit_fpe": ["make --no-print-directory unit-fpe JOBS=2"],
    "unit_corr": ["make --no-print-directory unit-corr JOBS=2"],
    "unit_detect_full": ["make --no-print-directory unit-detect-full JOBS=2"],
    "unit_detect_proof": ["make --no-print-directory unit-detect-proof JOBS=2"],
    "unit_assoc_full": ["make --no-print-directory unit-assoc-full JOBS=2"],
    "unit_assoc_proof": ["make --no-print-directory unit-assoc-proof JOBS=2"],
    "unit_assoc_phase": ["make --no-print-directory unit-assoc-phase JOBS=2"],
    "unit_solver_program": ["make --no-print-directory unit-solver-program"],
    "unit_solve": ["make --no-print-directory unit-solve JOBS=2"],
    "tables": ["make --no-print-directory check-tables"],
    "unit_cordic": ["make --no-print-directory unit-cordic JOBS=2"],
    "unit_unwrap": ["make --no-print-directory unit-unwrap JOBS=2"],
    "unit_dir": ["make --no-print-directory unit-dir JOBS=2"],
    "unit_dir_program": ["make --no-print-directory unit-dir-program"],
    "model_usbl_selftest": ["PYTHONPATH=dv/model python3 -m lvmodel.usbl_selftest"],
}

# Top-level cases of lv_top, each a definition in dv/tests/cases
TOP_CASES = [
    "ping_511",
    "ping_63",
    "netlist_ping",
    "sweep_63",
    "close_burst",
    "abort_burst",
    "backpressure_random",
    "backpressure_stall",
    "coplanar",
    "coplanar_tilted",
    "few",
    "run_toggle",
    "code_disable",
    "commit_overlap",
    "reset_mid",
    "reset_in_flight",
    "reset_record",
    "snr_0db",
    "gap_near",
    "gap_far",
    "stale_wrap",
    "window_edge",
    "carrier_32k",
    "carrier_18k",
    "multipath",
    "multipath_direct",
    "two_beacons",
    "full_scale",
    "regs_map",
    "irq_queue",
    "sweep_18k",
    "sweep_21k",
    "sweep_22k7",
    "sweep_24k",
    "sweep_27k",
    "sweep_30k",
    "sweep_32k",
    "sweep_switched_24k",
    "sweep_127",
    "multipath_127",
    "multipath_255",
    "duplicate",
    "cand_overflow",
    "diverged",
    "queue_full",
]

# Cases that run for tens of minutes, outside the regular run (make test-long)
LONG_CASES = ["realrate_8x511", "commit_1km", "sweep_255", "ping_511_18k", "multipath_511", "latency_real"]

# Testbench of each top level: make target, binary under the build folder, model and checker
TOPS = {
    "tdoa": {"target": "tb", "binary": "tb/Vlv_tb",
             "cases": "lvmodel.cases", "check": "lvmodel.check"},
    "usbl": {"target": "usbl-tb", "binary": "usbl_tb/Vlv_usbl_tb",
             "cases": "lvmodel.usbl_cases", "check": "lvmodel.usbl_check"},
}

# Tests started ahead of the rest because they take the longest
FIRST = ["top_ping_511", "top_usbl_ping_511", "top_multipath_255", "top_sweep_127", "top_snr_0db",
         "top_sweep_63", "top_usbl_snr_0db", "top_usbl_snr_slip", "top_usbl_sweep_3d_18k",
         "top_usbl_sweep_3d_25k", "top_usbl_sweep_3d_32k", "top_usbl_sweep_planar_18k",
         "top_usbl_sweep_planar_25k", "top_usbl_sweep_planar_32k", "top_usbl_echo_255"]

# Tests that run in the plain build when coverage is collected, with the reason
PLAIN_BUILD = {
    "top_ping_511": "its 134 million cycles take about 1,700 s in the plain build, and coverage made "
                    "top_ping_63 2.3 times slower (312 s of CPU time against 135 s), which would take "
                    "this case past the 3,000 s time-out of a test",
    "top_usbl_ping_511": "its 106 million cycles take about 1,200 s in the plain build, and coverage at "
                         "2.3 times that would bring it near the 3,000 s time-out of a test",
}

# Tests that run no simulation, so they leave no coverage data, with the reason
NO_COVERAGE_DATA = {
    "unit_solver_program": "it checks the solver program in Python",
    "tables": "it compares the generated tables with their generators",
    "unit_dir_program": "it checks the direction program in Python",
    "model_usbl_selftest": "it checks the Levee-USBL reference model in Python",
}

TIMEOUT_SECONDS = 3000


def usbl_cases():
    # Sort the lv_usbl_top cases into the regular and the long run
    regular, long_cases, notes = [], [], []
    for path in sorted(CASES.glob("usbl_*.json")):
        try:
            flag = json.loads(path.read_text()).get("long", False)
        except (OSError, ValueError, AttributeError) as error:
            notes.append(f"{path.name} is not a readable case definition ({error}), so it runs in "
                         "make test, where its model step will fail")
            flag = False
        if not isinstance(flag, bool):
            notes.append(f"{path.name} gives \"long\" as {flag!r}, not true or false, so it runs in "
                         "make test")
            flag = False
        (long_cases if flag else regular).append(path.stem)
    return regular, long_cases, notes


def usbl_seed(case):
    # Take the seed from the case name, so that adding a case leaves the others' seeds alone
    return zlib.crc32(case.encode()) % 1000000 + 1


def suite_tests(long=False):
    # List every test of make test, or of make test-long, in a fixed order
    regular_usbl, long_usbl, _ = usbl_cases()
    tests = {}
    if not long:
        for name, commands in UNIT_TESTS.items():
            tests[name] = {"kind": "unit", "commands": commands}
    for index, case in enumerate(LONG_CASES if long else TOP_CASES):
        tests[f"top_{case}"] = {"kind": "top", "top": "tdoa", "case": case, "seed": index + 1}
    for case in long_usbl if long else regular_usbl:
        tests[f"top_{case}"] = {"kind": "top", "top": "usbl", "case": case, "seed": usbl_seed(case)}
    return tests


def read_known_issues():
    # Each entry excuses one named check of one test: test, check, reason
    known = {}
    path = ROOT / "dv" / "tests" / "known_issues.txt"
    if path.exists():
        for number, line in enumerate(path.read_text().splitlines(), 1):
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            parts = line.split(None, 2)
            if len(parts) < 3:
                raise ValueError(f"{path.name} line {number} does not give a test, a check and a reason")
            known.setdefault(parts[0], {})[parts[1]] = parts[2]
    return known


def shown(path):
    # Name a path from the repository root where it lies inside it
    path = pathlib.Path(path)
    return str(path.relative_to(ROOT)) if ROOT in path.parents else str(path)


def run_command(command, env, log):
    log.write(f"$ {command}\n")
    log.flush()
    try:
        result = subprocess.run(command, shell=True, cwd=ROOT, env=env, stdout=log,
                                stderr=subprocess.STDOUT, timeout=TIMEOUT_SECONDS)
    except subprocess.TimeoutExpired:
        log.write(f"time-out after {TIMEOUT_SECONDS} s\n")
        return "timeout"
    if result.returncode != 0:
        log.write(f"exit code {result.returncode}\n")
    return result.returncode


def run_commands(name, commands, env_extra=None):
    # Run a unit test: every command must exit with 0
    env = dict(os.environ)
    if env_extra:
        env.update(env_extra)
    start = time.monotonic()
    with (LOGS / f"{name}.log").open("w") as log:
        for command in commands:
            code = run_command(command, env, log)
            if code != 0:
                reason = "time-out" if code == "timeout" else f"exit code {code}"
                return {"state": "fail", "reason": reason}, time.monotonic() - start
    return {"state": "pass"}, time.monotonic() - start


def testbench_failure(tail):
    # Name why the testbench stopped, from what it wrote
    if re.search(r"tb: watchdog", tail):
        return "testbench cycle watchdog"
    if re.search(r"[Aa]ssertion failed|%Error: .*(assert|checker)", tail):
        return "assertion"
    if "tb: FAIL" in tail:
        return "testbench comparison with the model"
    return "testbench error"


def run_top_case(name, commands, env_extra, excused):
    # Run a top-level case in three steps and tell the model, the testbench and the checker apart
    env = dict(os.environ)
    env.update(env_extra)
    model_command, tb_command, check_command, folder = commands
    start = time.monotonic()
    log_path = LOGS / f"{name}.log"
    failed_path = pathlib.Path(folder) / "failed_checks.txt"
    with log_path.open("w") as log:
        code = run_command(model_command, env, log)
        if code != 0:
            reason = "model time-out" if code == "timeout" else "model failed to build the case"
            return {"state": "fail", "reason": reason}, time.monotonic() - start

        log.flush()
        tb_start = log.tell()
        tb_code = run_command(tb_command, env, log)
        log.flush()
        tb_end = log.tell()

        # Run the checker even after a testbench failure, for its diagnostics
        if failed_path.exists():
            failed_path.unlink()
        check_code = run_command(check_command, env, log)
    seconds = time.monotonic() - start

    if tb_code == "timeout":
        return {"state": "fail", "reason": "testbench wall-clock time-out"}, seconds
    if tb_code != 0:
        with log_path.open("rb") as log:
            log.seek(tb_start)
            tb_output = log.read(tb_end - tb_start).decode(errors="replace")
        reason = testbench_failure(tb_output)
        return {"state": "fail", "reason": f"{reason} (exit code {tb_code})"}, seconds
    if check_code == "timeout":
        return {"state": "fail", "reason": "checker time-out"}, seconds
    if not failed_path.exists():
        return {"state": "fail", "reason": "checker wrote no failed_checks.txt"}, seconds
    failed = {}
    for line in failed_path.read_text().splitlines():
        parts = line.split()
        if len(parts) != 2 or not parts[1].isdigit():
            return {"state": "fail", "reason": f"unparsed line in failed_checks.txt: {line!r}"}, seconds
        failed[parts[0]] = int(parts[1])
    if check_code == 0 and not failed:
        return {"state": "pass"}, seconds
    if check_code == 0 or not failed:
        return {"state": "fail", "reason": f"checker exit code {check_code} disagrees with "
                                           f"failed_checks.txt ({len(failed)} names)"}, seconds
    unexcused = sorted(kind for kind in failed if kind not in excused)
    if unexcused:
        listing = ", ".join(f"{kind} x{failed[kind]}" for kind in unexcused)
        return {"state": "fail", "reason": f"failed checks: {listing}", "failed": failed}, seconds
    return {"state": "known", "failed": failed}, seconds


def top_case_commands(test, build, data_file=None):
    top = TOPS[test["top"]]
    out = build / "cases" / test["case"]
    coverage = f" +verilator+coverage+file+{data_file}" if data_file else ""
    return [
        f"{sys.executable} -m {top['cases']} --case {test['case']} --out {out}",
        f"{build / top['binary']} +case={out} +verilator+rand+reset+2 "
        f"+verilator+seed+{test['seed']}{coverage}",
        f"{sys.executable} -m {top['check']} {out}",
        out,
    ]


def make_command(target, jobs, build):
    # Pass the build folder on only where it is not the default, because the
    # floating-point unit's own makefile takes BUILD as its object folder
    command = f"make --no-print-directory {target} JOBS={jobs}"
    return command if build == DEFAULT_BUILD else f"{command} BUILD={build}"


def run_build(target, jobs, build, env_extra, log_path):
    # Build one top-level testbench, its output in its own log
    env = {**os.environ, **env_extra}
    start = time.monotonic()
    with log_path.open("w") as log:
        code = run_command(make_command(target, jobs, build), env, log)
    return code, time.monotonic() - start


LIMITED = re.compile(r"(-?\d+(?:\.\d+)?)\s*(\S*)\s*\(limit ([^)]*)\)")


def excused_figures(name, kind):
    # Give the worst measured figure of an excused check against its limit
    lines = (LOGS / f"{name}.log").read_text(errors="replace").splitlines()
    failures = [line.strip() for line in lines if f"FAIL  [{kind}]" in line]
    worst = None
    for line in failures:
        match = LIMITED.search(line)
        if match and (worst is None or abs(float(match.group(1))) > abs(float(worst.group(1)))):
            worst = match
    if worst:
        return (f"{len(failures)} failed, worst {worst.group(1)} {worst.group(2)} "
                f"against a limit of {worst.group(3)}")
    return f"{len(failures)} failed, for example: {failures[0] if failures else 'no line found'}"


def summary_lines(name):
    path = LOGS / f"{name}.log"
    if not path.exists():
        return []
    lines = path.read_text(errors="replace").splitlines()
    keep = [line for line in lines if "measured" in line or "passed" in line.lower()]
    return keep[-3:]


def prepare_data(data, tests, whole_suite):
    # Clear the data of the tests about to run; a whole run clears every folder
    data.mkdir(parents=True, exist_ok=True)
    if whole_suite:
        for item in data.iterdir():
            if item.is_dir():
                shutil.rmtree(item)
            else:
                item.unlink()
    for name in tests:
        shutil.rmtree(data / name, ignore_errors=True)
        (data / name).mkdir()


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--only", nargs="*", default=None)
    parser.add_argument("--long", action="store_true",
                        help="run only the long cases, without coverage")
    parser.add_argument("--no-coverage", action="store_true",
                        help="build without coverage and keep no coverage data")
    parser.add_argument("--build", type=pathlib.Path, default=DEFAULT_BUILD,
                        help="build folder, by default build/ of the repository")
    args = parser.parse_args()

    global BUILD, LOGS
    BUILD = args.build.resolve()
    LOGS = BUILD / "logs"
    LOGS.mkdir(parents=True, exist_ok=True)
    coverage = not (args.no_coverage or args.long)
    coverage_build = BUILD / "cov"
    data = coverage_build / "data"
    try:
        known = read_known_issues()
    except ValueError as error:
        print(f"known issues: {error}")
        return 1

    _, _, case_notes = usbl_cases()
    for note in case_notes:
        print(f"note: {note}")
    tests = suite_tests(args.long)
    whole_suite = not args.only
    if args.only:
        unknown = sorted(set(args.only) - set(tests))
        if unknown:
            print(f"unknown tests: {' '.join(unknown)}")
            return 1
        tests = {name: value for name, value in tests.items() if name in args.only}
    if not tests:
        print("no tests selected")
        return 1
    listed = set(suite_tests(False)) | set(suite_tests(True))
    for name in sorted(name for name in known if name.startswith("top_") and name not in listed):
        print(f"note: known issue entry {name} names no test of this suite, so it excuses nothing")

    # Choose the build of every test
    if coverage:
        print(f"collecting line, branch and cover-point coverage in {shown(data)}", flush=True)
        prepare_data(data, tests, whole_suite)
        for reason in dict.fromkeys(PLAIN_BUILD.values()):
            names = [name for name in tests if PLAIN_BUILD.get(name) == reason]
            if names:
                shown_names = (f"{names[0]} runs" if len(names) == 1
                               else f"{len(names)} tests ({' '.join(names)}) run")
                print(f"{shown_names} in the plain build without coverage, because {reason}",
                      flush=True)
    elif args.long:
        print("running the long cases in the plain build, without coverage", flush=True)
    else:
        print("running in the plain build, without coverage", flush=True)
    coverage_env = {"COVERAGE_FLAGS": COVERAGE_FLAGS}
    jobs_of = {}
    builds = {}
    for name, test in tests.items():
        covered = coverage and name not in PLAIN_BUILD
        build = coverage_build if covered else BUILD
        env = dict(coverage_env, COVERAGE_DIR=str(data / name)) if covered else {}
        if test["kind"] == "unit":
            extra = "" if build == DEFAULT_BUILD else f" BUILD={build}"
            commands = [command + extra if command.startswith("make ") else command
                        for command in test["commands"]]
            jobs_of[name] = ("unit", commands, env, None)
            continue
        data_file = data / name / f"{name}.dat" if covered else None
        key = (test["top"], covered)
        builds.setdefault(key, [])
        builds[key].append(name)
        jobs_of[name] = ("top", top_case_commands(test, build, data_file), {**MODEL_ENV, **env}, key)

    # Start the longest tests first so that they overlap the short ones
    def priority(name):
        return (FIRST.index(name) if name in FIRST else len(FIRST), list(tests).index(name))

    outcomes = {}
    passed, failed, known_failed = [], [], []

    def report(name, outcome, seconds):
        outcomes[name] = outcome
        state = {"pass": "PASS", "fail": "FAIL", "known": "FAIL (known issue)"}[outcome["state"]]
        {"pass": passed, "fail": failed, "known": known_failed}[outcome["state"]].append(name)
        print(f"{state:20s} {name} ({seconds:.0f} s, log {shown(LOGS / f'{name}.log')})", flush=True)
        if outcome.get("reason"):
            print(f"    {outcome['reason']}", flush=True)
        for kind in sorted(outcome.get("failed", {})):
            if kind in known.get(name, {}):
                print(f"    excused {kind}: {excused_figures(name, kind)}", flush=True)
        for line in summary_lines(name):
            print(f"    {line}", flush=True)
        if coverage and (data / name).is_dir():
            (data / name / "verdict.txt").write_text(f"{state}\n")

    print(f"running {len(tests)} tests and {len(builds)} testbench builds on {args.jobs} workers",
          flush=True)
    queue = sorted((name for name in tests if jobs_of[name][0] == "unit"), key=priority)
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        running = {}
        for key in sorted(builds, key=lambda key: min(priority(name) for name in builds[key])):
            top, covered = key
            target = TOPS[top]["target"]
            label = f"{target}{' with coverage' if covered else ''}"
            log_path = LOGS / f"build_{target}{'_cov' if covered else ''}.log"
            count = len(builds[key])
            print(f"building {label} for {count} case{'s' if count > 1 else ''}", flush=True)
            future = pool.submit(run_build, target, args.jobs, coverage_build if covered else BUILD,
                                 coverage_env if covered else {}, log_path)
            running[future] = ("build", key, (label, log_path))

        def fill():
            while queue and len(running) < args.jobs:
                name = queue.pop(0)
                kind, commands, env, _ = jobs_of[name]
                if kind == "top":
                    future = pool.submit(run_top_case, name, commands, env, known.get(name, {}))
                else:
                    future = pool.submit(run_commands, name, commands, env)
                running[future] = ("test", name, None)

        fill()
        while running:
            done, _ = concurrent.futures.wait(running, return_when=concurrent.futures.FIRST_COMPLETED)
            for future in done:
                kind, key, extra = running.pop(future)
                if kind == "test":
                    outcome, seconds = future.result()
                    report(key, outcome, seconds)
                    continue
                label, log_path = extra
                code, seconds = future.result()
                if code == 0:
                    print(f"built {label} ({seconds:.0f} s, log {shown(log_path)})", flush=True)
                    queue.extend(builds[key])
                    queue.sort(key=priority)
                    continue
                print(f"build of {label} failed ({seconds:.0f} s, log {shown(log_path)})", flush=True)
                for name in builds[key]:
                    reason = f"testbench build failed, see {shown(log_path)}"
                    (LOGS / f"{name}.log").write_text(f"{reason}\n")
                    report(name, {"state": "fail", "reason": reason}, 0)
            fill()

    for name in sorted(known_failed):
        for kind, reason in known[name].items():
            print(f"known issue: {name} {kind}: {reason}")
    for name in sorted(known):
        if name in passed:
            print(f"note: {name} passed, though {', '.join(known[name])} is listed as a known issue")
    if known_failed:
        print(f"{len(known_failed)} of the failures fail only listed known-issue checks and do not "
              "fail the run")
    if coverage:
        print(f"coverage data kept in {shown(data)}; make coverage reports it")
    print(f"{len(passed)} passed, {len(failed) + len(known_failed)} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
