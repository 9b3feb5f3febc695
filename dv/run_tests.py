#!/usr/bin/env python3
"""Levee-TDOA test runner."""

import argparse
import concurrent.futures
import os
import pathlib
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
    "ping_63",
    "sweep_63",
    "close_burst",
    "abort_burst",
    "backpressure_random",
    "backpressure_stall",
    "coplanar",
    "few",
    "run_toggle",
    "code_disable",
    "commit_overlap",
    "reset_mid",
    "snr_0db",
    "gap_near",
    "gap_far",
    "stale_wrap",
    "window_edge",
    "carrier_32k",
    "carrier_18k",
    "multipath",
    "two_beacons",
    "full_scale",
    "regs_map",
    "irq_queue",
    "diverged",
    "queue_full",
]

# Cases that run for tens of minutes, outside the regular run (make test-long)
LONG_CASES = ["ping_511", "realrate_8x511", "commit_1km", "latency_real"]

TIMEOUT_SECONDS = 3000


def read_known_issues():
    known = {}
    path = ROOT / "dv" / "tests" / "known_issues.txt"
    if path.exists():
        for line in path.read_text().splitlines():
            line = line.strip()
            if line and not line.startswith("#"):
                name, _, reason = line.partition(" ")
                known[name] = reason.strip()
    return known


def run_commands(name, commands, env_extra=None):
    env = dict(os.environ)
    if env_extra:
        env.update(env_extra)
    log_path = LOGS / f"{name}.log"
    start = time.monotonic()
    with log_path.open("w") as log:
        for command in commands:
            log.write(f"$ {command}\n")
            log.flush()
            try:
                result = subprocess.run(command, shell=True, cwd=ROOT, env=env, stdout=log,
                                        stderr=subprocess.STDOUT, timeout=TIMEOUT_SECONDS)
            except subprocess.TimeoutExpired:
                log.write(f"time-out after {TIMEOUT_SECONDS} s\n")
                return False, time.monotonic() - start
            if result.returncode != 0:
                log.write(f"exit code {result.returncode}\n")
                return False, time.monotonic() - start
    return True, time.monotonic() - start


def top_case_commands(case, seed, build, coverage_dir=None):
    out = build / "cases" / case
    coverage = f" +verilator+coverage+file+{coverage_dir}/top_{case}.dat" if coverage_dir else ""
    return [
        f"{sys.executable} -m lvmodel.cases --case {case} --out {out}",
        f"{build}/tb/Vlv_tb +case={out} +verilator+rand+reset+2 +verilator+seed+{seed}{coverage}",
        f"{sys.executable} -m lvmodel.check {out}",
    ]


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
    known = read_known_issues()

    tests = {}
    unit_tests = {} if args.long else UNIT_TESTS
    top_cases = LONG_CASES if args.long else TOP_CASES
    for name, commands in unit_tests.items():
        commands = [command + make_extra if command.startswith("make ") else command
                    for command in commands]
        tests[name] = (commands, dict(coverage_env))
    for index, case in enumerate(top_cases):
        tests[f"top_{case}"] = (top_case_commands(case, index + 1, build, coverage_dir),
                                {**MODEL_ENV, **coverage_env})
    if args.only:
        tests = {name: value for name, value in tests.items() if name in args.only}
    if not tests:
        print("no tests selected")
        return 1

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

    print(f"running {len(tests)} tests on {args.jobs} workers", flush=True)
    passed, failed, known_failed = [], [], []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = {pool.submit(run_commands, name, commands, env): name
                   for name, (commands, env) in tests.items()}
        for future in concurrent.futures.as_completed(futures):
            name = futures[future]
            ok, seconds = future.result()
            if ok:
                passed.append(name)
                state = "PASS"
            elif name in known:
                known_failed.append(name)
                state = "FAIL (known issue)"
            else:
                failed.append(name)
                state = "FAIL"
            print(f"{state:20s} {name} ({seconds:.0f} s, log {LOGS.relative_to(ROOT)}/{name}.log)",
                  flush=True)
            for line in summary_lines(name):
                print(f"    {line}", flush=True)

    for name in known_failed:
        print(f"known issue: {name}: {known[name]}")
    for name in known:
        if name in passed:
            print(f"note: {name} is listed as a known issue but passed")
    if known_failed:
        print(f"{len(known_failed)} of the failures are listed known issues and do not fail the run")
    print(f"{len(passed)} passed, {len(failed) + len(known_failed)} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
