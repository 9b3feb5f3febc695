#!/usr/bin/env python3
"""Line and branch coverage of the RTL and the cover points of the checkers."""

import argparse
import collections
import pathlib
import re
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parent.parent
sys.path.insert(0, str(ROOT / "dv"))

import run_tests  # noqa: E402  pylint: disable=wrong-import-position
TARGET_PERCENT = 90.0

# Files left out of the figures, with the reason
EXCLUDED = {
    "rtl/lv_ddc_tables.svh": "generated constant tables; each entry is a case item reached only by "
                             "its own index, and make check-tables compares them with the generator",
    "rtl/lv_detect_bias.svh": "generated constant table; each entry is a case item reached only by "
                              "its own index, and the detector unit test reads it back",
}


COVER_LABEL = re.compile(r"^\s*(c_\w+)\s*:\s*(cover\s+property\b.*)?$")
MODULE = re.compile(r"^\s*module\s+(\w+)")


# Cover points that no test reaches yet, each with the reason; their counts are still printed
COVER_EXCLUDED = {
}


def declared_covers():
    # List every labelled cover property in the checkers, as module and label
    covers = []
    for path in sorted((ROOT / "dv" / "checkers").glob("*.sv")):
        lines = path.read_text().splitlines()
        module = None
        for number, text in enumerate(lines):
            found = MODULE.match(text)
            if found:
                module = found.group(1)
            label = COVER_LABEL.match(text)
            if not label:
                continue
            following = label.group(2) or (lines[number + 1] if number + 1 < len(lines) else "")
            if "cover property" in following:
                covers.append((module, label.group(1), path.name))
    return covers


def read_cover_counts(files):
    # Sum the user cover points of every file and instance, by checker file and label, because a
    # parameterized checker's page carries a suffix that changes with its parameters
    counts = collections.Counter()
    for path in files:
        for text in path.read_text(errors="replace").splitlines():
            if not text.startswith("C '"):
                continue
            key, _, count = text[3:].rpartition("' ")
            fields = dict(item.split("\x02", 1) for item in key.split("\x01") if "\x02" in item)
            if fields.get("t") != "user" or not fields.get("page", "").startswith("v_user/"):
                continue
            counts[(pathlib.Path(fields.get("f", "")).name, fields.get("o", ""))] += int(count)
    return counts


def report_covers(files, by_test=False):
    covers = declared_covers()
    counts = read_cover_counts(files)
    hits = {}
    if by_test:
        for path in files:
            for key, count in read_cover_counts([path]).items():
                if count:
                    hits.setdefault(key, []).append(path.stem)
    print(f"{'checker':24s} {'cover point':32s} {'count':>10s}")
    missing = []
    hit = 0
    for module, label, file_name in covers:
        if (file_name, label) not in counts:
            print(f"{module:24s} {label:32s} {'not found':>10s}")
            missing.append(f"{module}.{label}")
            continue
        count = counts[(file_name, label)]
        print(f"{module:24s} {label:32s} {count:10d}")
        if by_test:
            print(f"    hit by {' '.join(sorted(hits.get((file_name, label), []))) or 'no test'}")
        hit += count > 0
        if count == 0 and label not in COVER_EXCLUDED:
            missing.append(f"{module}.{label}")
    print(f"measured {hit} of {len(covers)} cover points hit")
    for name in missing:
        print(f"coverage: cover point {name} never hit")
    for label, reason in COVER_EXCLUDED.items():
        print(f"excluded cover point {label}: {reason}")
    return not missing and bool(covers)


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
    parser.add_argument("--by-test", action="store_true", help="name the tests that hit each cover point")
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
    for name, reason in run_tests.COVERAGE_LEFT_OUT.items():
        print(f"test left out of the coverage run: {name}, because {reason}")
    line_percent = percent(total[0], total[1])
    branch_percent = percent(total[2], total[3])
    print(f"measured line coverage {line_percent:.1f}% of {total[1]} lines, "
          f"branch coverage {branch_percent:.1f}% of {total[3]} branches "
          f"(target {TARGET_PERCENT:.0f}%)")
    met = line_percent >= TARGET_PERCENT and branch_percent >= TARGET_PERCENT
    print("coverage: line and branch target met" if met else "coverage: line and branch target not met")

    print("cover points of the checkers", flush=True)
    covered = report_covers(data, args.by_test)
    if covered:
        excluded = f" but the {len(COVER_EXCLUDED)} excluded" if COVER_EXCLUDED else ""
        print(f"coverage: every cover point hit{excluded}")
    else:
        print("coverage: cover points missed")
    return 0 if met and covered else 1


if __name__ == "__main__":
    sys.exit(main())
