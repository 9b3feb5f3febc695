#!/usr/bin/env python3
"""Levee-TDOA test runner."""

import argparse
import concurrent.futures
import os
import pathlib
import re
import subprocess
import sys
import time

ROOT = pathlib.Path(__file__).resolve().parent.parent
BUILD = ROOT / "build"
LOGS = BUILD / "logs"
MODEL_ENV = {"PYTHONPATH": str(ROOT / "dv" / "model")}

# Unit testbenches: name, then the commands run in order from the repository root
UNIT_TESTS = {
    "unit_fpe": ["make --no-print-directory unit-fpe JOBS=2"],
    "unit_corr": ["make --no-print-directory unit-corr JOBS=2"],
    "unit_detect_full": ["make --no-print-directory unit-detect-full JOBS=2"],
    "unit_detect_proof": ["make --no-print-directory unit-detect-proof JOBS=2"],
    "unit_assoc_full": ["make --no-print-directory unit-assoc-full JOBS=2"],
    "unit_assoc_proof": ["make --no-print-directory unit-assoc-proof JOBS=2"],
    "unit_solver_program": ["make --no-print-directory unit-solver-program"],
    "unit_solve": ["make --no-print-directory unit-solve JOBS=2"],
    "tables": ["make --no-print-directory check-tables"],
}

# Top-level cases, each a definition in dv/tests/cases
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

# Tests started ahead of the rest because they take the longest
FIRST = ["top_ping_511", "top_multipath_255", "top_sweep_127", "top_snr_0db", "top_sweep_63"]

# Tests left out of the coverage run, with the reason
COVERAGE_LEFT_OUT = {
    "top_ping_511": "it runs in make test already, and its 134 million cycles would more than double "
                    "the coverage run",
}

TIMEOUT_SECONDS = 3000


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


def top_case_commands(case, seed, build, coverage_dir=None):
    out = build / "cases" / case
    coverage = f" +verilator+coverage+file+{coverage_dir}/top_{case}.dat" if coverage_dir else ""
    return [
        f"{sys.executable} -m lvmodel.cases --case {case} --out {out}",
        f"{build}/tb/Vlv_tb +case={out} +verilator+rand+reset+2 +verilator+seed+{seed}{coverage}",
        f"{sys.executable} -m lvmodel.check {out}",
        out,
    ]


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
    lines = (LOGS / f"{name}.log").read_text(errors="replace").splitlines()
    keep = [line for line in lines if "measured" in line or "passed" in line.lower()]
    return keep[-3:]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--only", nargs="*", default=None)
    parser.add_argument("--long", action="store_true", help="run only the long cases")
    parser.add_argument("--coverage", action="store_true",
                        help="build with line and branch coverage into build/cov")
    args = parser.parse_args()

    global LOGS
    build = BUILD
    coverage_env = {}
    make_extra = ""
    coverage_dir = None
    if args.coverage:
        build = BUILD / "cov"
        LOGS = build / "logs"
        coverage_dir = build / "data"
        coverage_dir.mkdir(parents=True, exist_ok=True)
        for stale in coverage_dir.glob("*.dat"):
            stale.unlink()
        coverage_env = {"COVERAGE_FLAGS": "--coverage-line --coverage-user",
                        "COVERAGE_DIR": str(coverage_dir)}
        make_extra = f" BUILD={build}"
    LOGS.mkdir(parents=True, exist_ok=True)
    try:
        known = read_known_issues()
    except ValueError as error:
        print(f"known issues: {error}")
        return 1

    tests = {}
    unit_tests = {} if args.long else UNIT_TESTS
    top_cases = LONG_CASES if args.long else TOP_CASES
    for name, commands in unit_tests.items():
        commands = [command + make_extra if command.startswith("make ") else command
                    for command in commands]
        tests[name] = ("unit", commands, dict(coverage_env))
    for index, case in enumerate(top_cases):
        tests[f"top_{case}"] = ("top", top_case_commands(case, index + 1, build, coverage_dir),
                                {**MODEL_ENV, **coverage_env})
    if args.coverage:
        for name, reason in COVERAGE_LEFT_OUT.items():
            if tests.pop(name, None):
                print(f"coverage: {name} left out, because {reason}")
    if args.only:
        unknown = sorted(set(args.only) - set(tests))
        if unknown:
            print(f"unknown tests: {' '.join(unknown)}")
            return 1
        tests = {name: value for name, value in tests.items() if name in args.only}
    if not tests:
        print("no tests selected")
        return 1
    stale = sorted(name for name in known if name.startswith("top_") and name[4:] not in
                   TOP_CASES + LONG_CASES)
    for name in stale:
        print(f"note: known issue entry {name} names no test of this suite, so it excuses nothing")

    if any(name.startswith("top_") for name in tests):
        print("building the top-level testbench", flush=True)
        command = ["make", "--no-print-directory", "tb", f"JOBS={args.jobs}"]
        if args.coverage:
            command.append(f"BUILD={build}")
        result = subprocess.run(command, cwd=ROOT, env={**os.environ, **coverage_env})
        if result.returncode != 0:
            print("testbench build failed")
            print(f"0 passed, {len(tests)} failed")
            return 1

    # Start the longest tests first so that they overlap the short ones
    order = sorted(tests, key=lambda name: name not in FIRST)
    print(f"running {len(tests)} tests on {args.jobs} workers", flush=True)
    passed, failed, known_failed = [], [], []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = {}
        for name in order:
            kind, commands, env = tests[name]
            if kind == "top":
                future = pool.submit(run_top_case, name, commands, env, known.get(name, {}))
            else:
                future = pool.submit(run_commands, name, commands, env)
            futures[future] = name
        for future in concurrent.futures.as_completed(futures):
            name = futures[future]
            outcome, seconds = future.result()
            state = {"pass": "PASS", "fail": "FAIL", "known": "FAIL (known issue)"}[outcome["state"]]
            {"pass": passed, "fail": failed, "known": known_failed}[outcome["state"]].append(name)
            print(f"{state:20s} {name} ({seconds:.0f} s, log {LOGS.relative_to(ROOT)}/{name}.log)",
                  flush=True)
            if outcome.get("reason"):
                print(f"    {outcome['reason']}", flush=True)
            for kind in sorted(outcome.get("failed", {})):
                if kind in known.get(name, {}):
                    print(f"    excused {kind}: {excused_figures(name, kind)}", flush=True)
            for line in summary_lines(name):
                print(f"    {line}", flush=True)

    for name in sorted(known_failed):
        for kind, reason in known[name].items():
            print(f"known issue: {name} {kind}: {reason}")
    for name in sorted(known):
        if name in passed:
            print(f"note: {name} passed, though {', '.join(known[name])} is listed as a known issue")
    if known_failed:
        print(f"{len(known_failed)} of the failures fail only listed known-issue checks and do not "
              "fail the run")
    print(f"{len(passed)} passed, {len(failed) + len(known_failed)} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
