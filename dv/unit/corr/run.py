#!/usr/bin/env python3
"""Build and run the correlator unit testbench."""

import argparse
import os
import pathlib
import shlex
import subprocess
import sys
import time

HERE = pathlib.Path(__file__).resolve().parent
ROOT = HERE.parents[2]
sys.path.insert(0, str(HERE))

import gen_vectors  # noqa: E402

RTL = [
    "rtl/lv_pkg.sv",
    "rtl/if/lv_cfg_if.sv",
    "rtl/if/lv_stream_if.sv",
    "rtl/lv_fifo.sv",
    "rtl/sim/fakeram7_2048x39.sv",
    "rtl/sim/fakeram7_64x256.sv",
    "rtl/sim/fakeregfile_128x64.sv",
    "rtl/ram/lv_ram_sp.sv",
    "rtl/ram/lv_ram_1r1w.sv",
    "rtl/lv_corr.sv",
    "dv/checkers/lv_corr_checker.sv",
    "dv/checkers/lv_ram_checker.sv",
    "dv/checkers/lv_corr_bind.sv",
    "dv/checkers/lv_ram_bind.sv",
    "dv/unit/corr/tb_corr.sv",
]


def build(size_name, build_dir, jobs):
    size = gen_vectors.SIZES[size_name]
    obj = build_dir / f"tb_{size_name}"
    params = [
        f"-GN_CH={size['n_ch']}",
        f"-GN_CODES={size['n_codes']}",
        f"-GMAX_TAPS={size['max_taps']}",
        f"-GMIN_READS={size['min_reads']}",
    ]
    command = [
        "verilator", "--binary", "--timing", "--assert", "--top-module", "tb_corr",
        "--x-assign", "unique", "--x-initial", "unique", "-Wno-fatal", "-Wno-lint", "-Wno-style",
        "-O2", *shlex.split(os.environ.get("VERILATOR_CPP_OPT", "-CFLAGS -O2")),
        "-j", str(jobs), "--Mdir", str(obj), "-o", "Vtb_corr",
        *params, *os.environ.get("COVERAGE_FLAGS", "").split(), *[str(ROOT / f) for f in RTL],
    ]
    log = build_dir / f"build_{size_name}.log"
    print(f"corr: building the {size_name}-size testbench", flush=True)
    with log.open("w") as out:
        result = subprocess.run(command, stdout=out, stderr=subprocess.STDOUT)
    if result.returncode != 0:
        print(f"corr: build failed, see {log}", flush=True)
        return None
    return obj / "Vtb_corr"


def run_case(name, binary, build_dir, seed):
    vectors = build_dir / f"{name}.vec"
    info = gen_vectors.write_case(name, seed, vectors)
    print(f"corr: {name}: lengths {info['lengths']}, T {info['reads']}, "
          f"{info['samples']} channel-samples, stall {info['stall']}%", flush=True)
    command = [
        str(binary), f"+vectors={vectors}", f"+stall={info['stall']}", f"+seed={seed}",
        "+verilator+rand+reset+2", f"+verilator+seed+{seed}",
    ]
    if info["rate"]:
        command.append("+rate")
    if os.environ.get("COVERAGE_DIR"):
        command.append(f"+verilator+coverage+file+{os.environ['COVERAGE_DIR']}/corr_{name}.dat")
    log = build_dir / f"{name}.log"
    start = time.monotonic()
    passed = False
    with log.open("w") as out:
        process = subprocess.Popen(command, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                                   text=True)
        for line in process.stdout:
            out.write(line)
            if line.startswith("tb: ") or "%Error" in line or "Assertion" in line:
                print(f"  {line.rstrip()}", flush=True)
            if line.strip() == "tb: PASS":
                passed = True
        process.wait()
    passed = passed and process.returncode == 0
    print(f"corr: {name}: {'passed' if passed else 'FAILED'} in {time.monotonic() - start:.0f} s",
          flush=True)
    return passed


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", type=pathlib.Path, default=ROOT / "build" / "corr")
    parser.add_argument("--only", nargs="*", default=None)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    args = parser.parse_args()

    args.build.mkdir(parents=True, exist_ok=True)
    names = args.only or list(gen_vectors.CASES)
    sizes = sorted({gen_vectors.CASES[name][0] for name in names})
    binaries = {size: build(size, args.build, args.jobs) for size in sizes}

    passed = 0
    failed = 0
    for name in names:
        binary = binaries[gen_vectors.CASES[name][0]]
        if binary is not None and run_case(name, binary, args.build, args.seed):
            passed += 1
        else:
            failed += 1
    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
