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
    "tables": ["make --no-print-directory check-tables"],
}

# Top-level cases, each a definition in dv/tests/cases
TOP_CASES = ["ping_63", "sweep_63"]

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


def top_case_commands(case, seed):
    out = BUILD / "cases" / case
    return [
        f"{sys.executable} -m lvmodel.cases --case {case} --out {out}",
        f"{BUILD}/tb/Vlv_tb +case={out} +verilator+rand+reset+2 +verilator+seed+{seed}",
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
    args = parser.parse_args()

    LOGS.mkdir(parents=True, exist_ok=True)
    known = read_known_issues()

    tests = {}
    for name, commands in UNIT_TESTS.items():
        tests[name] = (commands, None)
    for index, case in enumerate(TOP_CASES):
        tests[f"top_{case}"] = (top_case_commands(case, index + 1), MODEL_ENV)
    if args.only:
        tests = {name: value for name, value in tests.items() if name in args.only}
    if not tests:
        print("no tests selected")
        return 1

    if any(name.startswith("top_") for name in tests):
        print("building the top-level testbench", flush=True)
        build = subprocess.run(["make", "--no-print-directory", "tb", f"JOBS={args.jobs}"], cwd=ROOT)
        if build.returncode != 0:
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
            print(f"{state:20s} {name} ({seconds:.0f} s, log build/logs/{name}.log)", flush=True)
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
