#!/usr/bin/env python3
"""Levee-TDOA test runner."""

import argparse
import concurrent.futures
import hashlib
import importlib.metadata
import json
import os
import pathlib
import re
import shutil
import signal
import subprocess
import sys
import threading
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
    "unit_run_start": ["make --no-print-directory unit-run-start JOBS=2"],
    "unit_solver_program": ["make --no-print-directory unit-solver-program"],
    "unit_solve": ["make --no-print-directory unit-solve JOBS=2"],
    "tables": ["make --no-print-directory check-tables"],
    "unit_cordic": ["make --no-print-directory unit-cordic JOBS=2"],
    "unit_unwrap": ["make --no-print-directory unit-unwrap JOBS=2"],
    "unit_dir": ["make --no-print-directory unit-dir JOBS=2"],
    "unit_dir_program": ["make --no-print-directory unit-dir-program"],
    "model_usbl_selftest": ["PYTHONPATH=dv/model python3 -m lvmodel.usbl_selftest"],
    "reduced_cases": ["python3 dv/tests/reduced_cases.py --check"],
}

# Top-level cases of lv_top in make test, each a definition in dv/tests/cases
TOP_CASES = [
    "ping_63",
    "netlist_ping",
    "sweep_63",
    "close_burst",
    "abort_burst",
    "abort_reenable",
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
    "reset_one_cycle",
    "snr_0db",
    "gap_near",
    "gap_far",
    "gap_2e47",
    "gap_2e47_extent",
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
    "sweep_32k",
    "sweep_switched_24k",
    "multipath_127",
    "duplicate",
    "cand_overflow",
    "diverged",
    "queue_full",
]

# Cases that run for tens of minutes, outside the regular run (make test-long).
# The 511-chip cases take from 1,200 s to 1,700 s of one core in the plain build
# and more than twice that with coverage, near the whole wall time of make test
# on 8 cores. make test keeps the arrival sweeps at the band's edges (18 and
# 32 kHz), the hard-switched sweeps at 21.5 and 24 kHz and the 127-chip sweep;
# the band-limited sweeps inside the band run here.
LONG_CASES = ["ping_511", "realrate_8x511", "commit_1km", "sweep_255", "ping_511_18k", "multipath_511",
              "latency_real", "sweep_21k", "sweep_22k7", "sweep_24k", "sweep_27k", "sweep_30k", "sweep_127",
              "multipath_255"]

# Seed of each lv_top case, kept when a case moves between make test and make test-long
TOP_SEEDS = {
    "ping_511": 1, "ping_63": 2, "netlist_ping": 3, "sweep_63": 4, "close_burst": 5, "abort_burst": 6,
    "backpressure_random": 7, "backpressure_stall": 8, "coplanar": 9, "coplanar_tilted": 10, "few": 11,
    "run_toggle": 12, "code_disable": 13, "commit_overlap": 14, "reset_mid": 15, "reset_in_flight": 16,
    "reset_record": 17, "snr_0db": 18, "gap_near": 19, "gap_far": 20, "stale_wrap": 21,
    "window_edge": 22, "carrier_32k": 23, "carrier_18k": 24, "multipath": 25, "multipath_direct": 26,
    "two_beacons": 27, "full_scale": 28, "regs_map": 29, "irq_queue": 30, "sweep_18k": 31,
    "sweep_21k": 32, "sweep_22k7": 33, "sweep_24k": 34, "sweep_27k": 35, "sweep_30k": 36,
    "sweep_32k": 37, "sweep_switched_24k": 38, "sweep_127": 39, "multipath_127": 40,
    "multipath_255": 41, "duplicate": 42, "cand_overflow": 43, "diverged": 44, "queue_full": 45,
    "realrate_8x511": 1, "commit_1km": 2, "sweep_255": 3, "ping_511_18k": 4, "multipath_511": 5,
    "latency_real": 6
}
# A case added after these takes its seed from its name, as a Levee-USBL case does

# Testbench of each top level: make target, binary under the build folder, model and checker
TOPS = {
    "tdoa": {"target": "tb", "binary": "tb/Vlv_tb",
             "cases": "lvmodel.cases", "check": "lvmodel.check"},
    "usbl": {"target": "usbl-tb", "binary": "usbl_tb/Vlv_usbl_tb",
             "cases": "lvmodel.usbl_cases", "check": "lvmodel.usbl_check"},
}

# Tests started ahead of the rest because they take the longest, longest first
FIRST = ["top_multipath_255", "top_sweep_127", "top_usbl_snr_0db", "top_snr_0db", "top_sweep_63",
         "top_sweep_18k", "top_sweep_32k", "top_sweep_switched_24k", "top_usbl_snr_slip_16of64",
         "top_usbl_sweep_3d_18k_16of64", "top_usbl_sweep_3d_25k_16of64", "top_usbl_sweep_3d_32k_16of64",
         "top_usbl_sweep_planar_18k_16of64", "top_usbl_sweep_planar_25k_16of64",
         "top_usbl_sweep_planar_32k_16of64",
         # make test-long
         "top_ping_511", "top_ping_511_18k", "top_multipath_511", "top_realrate_8x511",
         "top_usbl_ping_511", "top_usbl_realrate_8x511", "top_usbl_snr_slip", "top_usbl_sweep_3d_18k",
         "top_usbl_sweep_3d_25k", "top_usbl_sweep_3d_32k", "top_usbl_sweep_planar_18k",
         "top_usbl_sweep_planar_25k", "top_usbl_sweep_planar_32k", "top_usbl_echo_255", "top_commit_1km",
         "top_sweep_255"]

# Tests that run in the plain build when coverage is collected, with the reason.
# No Levee-TDOA test of make test needs one since top_ping_511 moved to make test-long.
MEASURE_REASON = ("it measures a target over many pings, and the lines, branches and cover points it "
                  "reaches are all reached by the other tests of make test, so coverage would only "
                  "make it about twice as slow")
PLAIN_BUILD = {f"top_{case}": MEASURE_REASON for case in (
    "snr_0db", "sweep_18k", "sweep_32k", "sweep_63", "sweep_switched_24k", "usbl_snr_0db",
    "usbl_snr_slip_16of64", "usbl_sweep_3d_18k_16of64", "usbl_sweep_3d_25k_16of64",
    "usbl_sweep_3d_32k_16of64", "usbl_sweep_planar_18k_16of64", "usbl_sweep_planar_25k_16of64",
    "usbl_sweep_planar_32k_16of64")}

# Tests that run no simulation, so they leave no coverage data, with the reason
NO_COVERAGE_DATA = {
    "unit_solver_program": "it checks the solver program in Python",
    "tables": "it compares the generated tables with their generators",
    "unit_dir_program": "it checks the direction program in Python",
    "model_usbl_selftest": "it checks the Levee-USBL reference model in Python",
    "reduced_cases": "it compares the reduced sweep cases of make test with the full sweeps they come from",
}

TIMEOUT_SECONDS = 3000
_RUNNING = set()
_RUNNING_LOCK = threading.Lock()

# Files the model step reads besides the case definition. A case folder is
# reused while these, the definition, Python and the packages are unchanged,
# from the model cache (LV_MODEL_CACHE, by default build/model_cache) where the
# build folder does not hold it, as in the mutant runs' copies.
MODEL_INPUTS = ["dv/model/**/*.py", "scripts/gen_ddc_tables.py", "scripts/lv_asm.py",
                "scripts/lv_usbl_dir_asm.py", "rtl/lv_detect_bias.svh"]
MODEL_PACKAGES = ["numpy", "softfloatpy"]
MODEL_STAMP = ".model_key"
_MODEL_DIGEST = []

# Sources whose lines and branches make coverage does not judge, left out of
# the coverage build with the files it excludes; cover points still count
COVERAGE_OFF = ["dv/*", "rtl/sim/*"]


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
    for case in LONG_CASES if long else TOP_CASES:
        seed = TOP_SEEDS.get(case) or usbl_seed(case)
        tests[f"top_{case}"] = {"kind": "top", "top": "tdoa", "case": case, "seed": seed}
    for case in long_usbl if long else regular_usbl:
        tests[f"top_{case}"] = {"kind": "top", "top": "usbl", "case": case, "seed": usbl_seed(case)}
    return tests


def model_digest():
    # Digest of every model input but the case definition, read once a run
    if not _MODEL_DIGEST:
        digest = hashlib.sha256(sys.version.encode())
        for package in MODEL_PACKAGES:
            try:
                version = importlib.metadata.version(package)
            except importlib.metadata.PackageNotFoundError:
                version = "missing"
            digest.update(f"\0{package} {version}".encode())
        paths = sorted({path for pattern in MODEL_INPUTS for path in ROOT.glob(pattern) if path.is_file()})
        for path in paths:
            digest.update(f"\0{path.relative_to(ROOT)}\0".encode())
            digest.update(path.read_bytes())
        _MODEL_DIGEST.append(digest.hexdigest())
    return _MODEL_DIGEST[0]


def model_key(test):
    # Key of the case folder that the model step writes for a top-level test
    definition = CASES / f"{test['case']}.json"
    text = definition.read_bytes() if definition.exists() else b"missing"
    digest = hashlib.sha256(f"{model_digest()} {TOPS[test['top']]['cases']} {test['case']}\0".encode())
    digest.update(text)
    return digest.hexdigest()[:40]


def model_cache():
    return pathlib.Path(os.environ.get("LV_MODEL_CACHE") or BUILD / "model_cache")


def read_stamp(folder):
    # Key and file names of the model output that a case folder holds, or None
    stamp = folder / MODEL_STAMP
    if not stamp.exists():
        return None, []
    lines = stamp.read_text().splitlines()
    return (lines[0], lines[1:]) if lines else (None, [])


def reuse_case_folder(key, folder, log):
    # Put the model's case folder of this key in place without running the model,
    # with nothing left in it from an earlier run; say whether it could
    stamped, names = read_stamp(folder)
    if stamped == key and all((folder / name).is_file() for name in names):
        kept = {name.split("/")[0] for name in names} | {MODEL_STAMP}
        for item in folder.iterdir():
            if item.name not in kept:
                shutil.rmtree(item) if item.is_dir() else item.unlink()
        log.write(f"model: the case folder holds the model output of key {key}, model step skipped\n")
        return True
    cached = model_cache() / key
    stamped, names = read_stamp(cached)
    if stamped != key or not all((cached / name).is_file() for name in names):
        return False
    shutil.rmtree(folder, ignore_errors=True)
    shutil.copytree(cached, folder)
    log.write(f"model: case folder copied from {shown(cached)}, model step skipped\n")
    return True


def keep_case_folder(key, folder):
    # Stamp a case folder that the model has just written and keep a copy in the cache
    names = sorted(str(path.relative_to(folder)) for path in folder.rglob("*") if path.is_file())
    (folder / MODEL_STAMP).write_text("\n".join([key] + names) + "\n")
    cache = model_cache()
    if read_stamp(cache / key)[0] == key:
        return
    cache.mkdir(parents=True, exist_ok=True)
    part = cache / f".{key}.{os.getpid()}.{threading.get_ident()}"
    shutil.rmtree(part, ignore_errors=True)
    shutil.copytree(folder, part)
    try:
        part.rename(cache / key)
    except OSError:
        shutil.rmtree(part, ignore_errors=True)


def coverage_config(folder):
    # Write the Verilator configuration that leaves COVERAGE_OFF uncounted, with
    # each pattern as a path from the repository root and as an absolute path
    excluded = []
    try:
        sys.path.insert(0, str(ROOT / "dv"))
        import coverage_report  # pylint: disable=import-outside-toplevel
        excluded = list(coverage_report.EXCLUDED)
    except (ImportError, AttributeError):
        pass
    lines = ["`verilator_config", "// Written by dv/run_tests.py: count the lines and branches of the RTL alone"]
    for pattern in COVERAGE_OFF + excluded:
        for name in (pattern, f"{ROOT}/{pattern}"):
            lines.append(f'coverage_off -file "{name}"')
    folder.mkdir(parents=True, exist_ok=True)
    path = folder / "coverage_rtl_only.vlt"
    text = "\n".join(lines) + "\n"
    if not path.exists() or path.read_text() != text:
        path.write_text(text)
    return path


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


def stop_group(process):
    # End a command and everything that it started: the shell alone would leave the simulation running
    try:
        os.killpg(process.pid, signal.SIGKILL)
    except ProcessLookupError:
        pass


def run_command(command, env, log):
    # Run a command in its own process group, so that a time-out or an interrupted run ends all of it
    log.write(f"$ {command}\n")
    log.flush()
    process = subprocess.Popen(command, shell=True, cwd=ROOT, env=env, stdout=log,
                               stderr=subprocess.STDOUT, start_new_session=True)
    with _RUNNING_LOCK:
        _RUNNING.add(process)
    try:
        code = process.wait(timeout=TIMEOUT_SECONDS)
    except subprocess.TimeoutExpired:
        stop_group(process)
        process.wait()
        log.write(f"time-out after {TIMEOUT_SECONDS} s\n")
        return "timeout"
    finally:
        with _RUNNING_LOCK:
            _RUNNING.discard(process)
    if code != 0:
        log.write(f"exit code {code}\n")
    return code


def stop_all(*_):
    # End every command still running, on an interrupt or a termination of the runner
    with _RUNNING_LOCK:
        running = list(_RUNNING)
    for process in running:
        stop_group(process)
    raise SystemExit(130)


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


def run_top_case(name, commands, env_extra, excused, key=None):
    # Run a top-level case in three steps and tell the model, the testbench and the checker apart;
    # with a key, reuse the model's case folder of that key where there is one
    env = dict(os.environ)
    env.update(env_extra)
    model_command, tb_command, check_command, folder = commands
    folder = pathlib.Path(folder)
    start = time.monotonic()
    log_path = LOGS / f"{name}.log"
    failed_path = folder / "failed_checks.txt"
    with log_path.open("w") as log:
        if not (key and reuse_case_folder(key, folder, log)):
            # Start from an empty folder, so that the folder holds the model output alone
            shutil.rmtree(folder, ignore_errors=True)
            code = run_command(model_command, env, log)
            if code != 0:
                reason = "model time-out" if code == "timeout" else "model failed to build the case"
                return {"state": "fail", "reason": reason}, time.monotonic() - start
            if key:
                keep_case_folder(key, folder)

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
    parser.add_argument("--no-model-cache", action="store_true",
                        help="run the model step of every top-level case, reusing no case folder")
    args = parser.parse_args()
    signal.signal(signal.SIGINT, stop_all)
    signal.signal(signal.SIGTERM, stop_all)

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
    coverage_env = {"COVERAGE_FLAGS": f"{COVERAGE_FLAGS} {coverage_config(coverage_build)}"} if coverage else {}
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
            jobs_of[name] = ("unit", commands, env, None, None)
            continue
        data_file = data / name / f"{name}.dat" if covered else None
        key = (test["top"], covered)
        builds.setdefault(key, [])
        builds[key].append(name)
        jobs_of[name] = ("top", top_case_commands(test, build, data_file), {**MODEL_ENV, **env}, key,
                         None if args.no_model_cache else model_key(test))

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
                kind, commands, env, _, model = jobs_of[name]
                if kind == "top":
                    future = pool.submit(run_top_case, name, commands, env, known.get(name, {}), model)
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
