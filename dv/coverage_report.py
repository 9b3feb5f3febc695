#!/usr/bin/env python3
"""Line and branch coverage of the RTL from the simulators' coverage files."""

import argparse
import collections
import pathlib
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parent.parent
TARGET_PERCENT = 90.0

# Files left out of the figures, with the reason
EXCLUDED = {
    "rtl/lv_ddc_tables.svh": "generated constant tables; each entry is a case item reached only by "
                             "its own index, and make check-tables compares them with the generator",
    "rtl/lv_detect_bias.svh": "generated constant table; each entry is a case item reached only by "
                              "its own index, and the detector unit test reads it back",
}


def read_info(path):
    lines = collections.defaultdict(dict)
    branches = collections.defaultdict(dict)
    current = None
    for text in path.read_text().splitlines():
        if text.startswith("SF:"):
            current = pathlib.Path(text[3:]).resolve()
        elif text.startswith("DA:") and current:
            number, hits = text[3:].split(",")[:2]
            lines[current][int(number)] = max(lines[current].get(int(number), 0), int(hits))
        elif text.startswith("BRDA:") and current:
            number, block, branch, hits = text[5:].split(",")
            key = (int(number), block, branch)
            count = 0 if hits == "-" else int(hits)
            branches[current][key] = max(branches[current].get(key, 0), count)
    return lines, branches


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("build", type=pathlib.Path, help="coverage build folder")
    args = parser.parse_args()

    data = sorted((args.build / "data").glob("*.dat"))
    if not data:
        print("coverage: no coverage files found")
        return 1
    info = args.build / "coverage.info"
    print(f"coverage: merging {len(data)} files", flush=True)
    result = subprocess.run(["verilator_coverage", "--write-info", str(info), *map(str, data)],
                            capture_output=True, text=True)
    if result.returncode != 0 or not info.exists():
        print(result.stdout + result.stderr)
        print("coverage: merge failed")
        return 1

    lines, branches = read_info(info)
    rtl = (ROOT / "rtl").resolve()
    rows = []
    total = [0, 0, 0, 0]
    for path in sorted(set(lines) | set(branches)):
        if rtl not in path.parents or "sim" in path.relative_to(rtl).parts:
            continue
        if str(path.relative_to(ROOT)) in EXCLUDED:
            continue
        line_hit = sum(1 for hits in lines[path].values() if hits > 0)
        line_all = len(lines[path])
        branch_hit = sum(1 for hits in branches[path].values() if hits > 0)
        branch_all = len(branches[path])
        rows.append((path.relative_to(ROOT), line_hit, line_all, branch_hit, branch_all))
        for index, value in enumerate((line_hit, line_all, branch_hit, branch_all)):
            total[index] += value

    def percent(hit, count):
        return 100.0 * hit / count if count else 100.0

    print(f"{'file':40s} {'lines':>14s} {'branches':>14s}")
    for name, line_hit, line_all, branch_hit, branch_all in rows:
        print(f"{str(name):40s} {percent(line_hit, line_all):6.1f}% {line_all:6d} "
              f"{percent(branch_hit, branch_all):6.1f}% {branch_all:6d}")
    for name, reason in EXCLUDED.items():
        print(f"excluded {name}: {reason}")
    line_percent = percent(total[0], total[1])
    branch_percent = percent(total[2], total[3])
    print(f"measured line coverage {line_percent:.1f}% of {total[1]} lines, "
          f"branch coverage {branch_percent:.1f}% of {total[3]} branches "
          f"(target {TARGET_PERCENT:.0f}%)")
    met = line_percent >= TARGET_PERCENT and branch_percent >= TARGET_PERCENT
    print("coverage: target met" if met else "coverage: target not met")
    return 0 if met else 1


if __name__ == "__main__":
    sys.exit(main())
