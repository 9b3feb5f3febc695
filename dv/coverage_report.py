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

# Levee-USBL units that Levee-TDOA does not contain, by file name
COMPANION_PREFIXES = ("lv_usbl_", "lv_cordic")
COMPANION_LIST = ROOT / "rtl" / "lv_usbl_top.f"
TDOA_LIST = ROOT / "rtl" / "lv_top.f"
TDOA_CHECKERS = ROOT / "dv" / "checkers" / "tdoa.f"

COVER_LABEL = re.compile(r"^\s*(c_\w+)\s*:\s*(cover\s+property\b.*)?$")
MODULE = re.compile(r"^\s*module\s+(\w+)")


# Cover points that no test reaches yet, each with the reason; their counts are still printed
COVER_EXCLUDED = {
}


def listed_files(path):
    # Read the source files of a file list, options left out
    if not path.exists():
        return set()
    words = path.read_text().split()
    return {(ROOT / word).resolve() for word in words if not word.startswith(("+", "-", "//"))}


def is_companion(path):
    # Tell a Levee-USBL-only RTL file from one that Levee-TDOA contains
    if path.name.startswith(COMPANION_PREFIXES):
        return True
    return path in listed_files(COMPANION_LIST) and path not in listed_files(TDOA_LIST)


def declared_covers():
    # List every labelled cover property in the checkers, as module and label
    covers = []
    for path in sorted((ROOT / "dv" / "checkers").rglob("*.sv")):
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


def report_covers(covers, counts, hits, judged):
    # Print the count of every cover point and return those that fail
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
        if hits is not None:
            print(f"    hit by {' '.join(sorted(hits.get((file_name, label), []))) or 'no test'}")
        hit += count > 0
        if count == 0 and not (judged and label in COVER_EXCLUDED):
            missing.append(f"{module}.{label}")
    print(f"measured {hit} of {len(covers)} cover points hit")
    return missing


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


def collect_data(data):
    # Find the data of every test of make test and say what is missing or stale
    sources = [path for folder in ("rtl", "dv/checkers") for path in (ROOT / folder).rglob("*")
               if path.is_file()]
    newest = max(sources, key=lambda path: path.stat().st_mtime)
    suite = run_tests.suite_tests()
    files, problems, empty = [], [], []
    for name in suite:
        folder = data / name
        found = sorted(folder.glob("*.dat"))
        files += found
        verdict_path = folder / "verdict.txt"
        verdict = verdict_path.read_text().strip() if verdict_path.exists() else None
        if name in run_tests.PLAIN_BUILD:
            print(f"coverage: {name} runs without coverage in make test, because "
                  f"{run_tests.PLAIN_BUILD[name]}")
            continue
        if name in run_tests.NO_COVERAGE_DATA and not found:
            print(f"coverage: {name} leaves no data, because {run_tests.NO_COVERAGE_DATA[name]}")
            continue
        if not found:
            empty.append(name)
            continue
        if verdict is None:
            problems.append(f"{name} has data but no verdict, so its run did not finish")
        elif verdict != "PASS":
            print(f"coverage: note: {name} gave {verdict} in make test, and its data is counted")
        oldest = min(path.stat().st_mtime for path in found)
        if oldest < newest.stat().st_mtime:
            problems.append(f"{name} has data older than {newest.relative_to(ROOT)}")
    if empty:
        problems.append(f"{len(empty)} tests left no data in {data}: {' '.join(empty)}")
    for folder in sorted(path for path in data.iterdir() if path.name not in suite):
        print(f"coverage: {folder.name} is not a test of make test, so its data is left out")
    return files, problems


def percent(hit, count):
    return 100.0 * hit / count if count else 100.0


def report_lines(title, rows):
    # Print the lines and branches of a group of files and return the totals
    total = [0, 0, 0, 0]
    print(title)
    print(f"{'file':40s} {'lines':>14s} {'branches':>14s}")
    for name, line_hit, line_all, branch_hit, branch_all in rows:
        print(f"{str(name):40s} {percent(line_hit, line_all):6.1f}% {line_all:6d} "
              f"{percent(branch_hit, branch_all):6.1f}% {branch_all:6d}")
        for index, value in enumerate((line_hit, line_all, branch_hit, branch_all)):
            total[index] += value
    return total


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("build", type=pathlib.Path, help="coverage build folder")
    parser.add_argument("--by-test", action="store_true", help="name the tests that hit each cover point")
    args = parser.parse_args()

    # Check that make test left complete and current data
    data = args.build / "data"
    if not data.is_dir():
        print(f"coverage: no coverage data in {data}; run make test first")
        return 1
    if not TDOA_CHECKERS.exists():
        print(f"coverage: {TDOA_CHECKERS.relative_to(ROOT)} is missing, so the judged cover points "
              "are unknown")
        return 1
    files, problems = collect_data(data)
    for problem in problems:
        print(f"coverage: unusable data: {problem}")
    if not files:
        print("coverage: no coverage files found")
        return 1

    # Merge the data of both top levels and their unit tests
    info = args.build / "coverage.info"
    print(f"coverage: merging {len(files)} files", flush=True)
    result = subprocess.run(["verilator_coverage", "--write-info", str(info), *map(str, files)],
                            capture_output=True, text=True)
    if result.returncode != 0 or not info.exists():
        print(result.stdout + result.stderr)
        print("coverage: merge failed")
        return 1

    # Split the RTL into the judged files and the companion's own
    lines, branches = read_info(info)
    rtl = (ROOT / "rtl").resolve()
    judged_rows, companion_rows = [], []
    for path in sorted(set(lines) | set(branches)):
        if rtl not in path.parents or "sim" in path.relative_to(rtl).parts:
            continue
        if str(path.relative_to(ROOT)) in EXCLUDED:
            continue
        row = (path.relative_to(ROOT), sum(1 for hits in lines[path].values() if hits > 0),
               len(lines[path]), sum(1 for hits in branches[path].values() if hits > 0),
               len(branches[path]))
        (companion_rows if is_companion(path) else judged_rows).append(row)

    total = report_lines("Levee-TDOA RTL, shared units with the data of both top levels", judged_rows)
    for name, reason in EXCLUDED.items():
        print(f"excluded {name}: {reason}")
    line_percent = percent(total[0], total[1])
    branch_percent = percent(total[2], total[3])
    print(f"measured line coverage {line_percent:.1f}% of {total[1]} lines, "
          f"branch coverage {branch_percent:.1f}% of {total[3]} branches "
          f"(target {TARGET_PERCENT:.0f}%)")
    met = line_percent >= TARGET_PERCENT and branch_percent >= TARGET_PERCENT and total[1] > 0
    print("coverage: line and branch target met" if met else "coverage: line and branch target not met")

    # Count the cover points of both groups of checkers
    judged_files = {path.name for path in listed_files(TDOA_CHECKERS)}
    covers = declared_covers()
    counts = read_cover_counts(files)
    hits = None
    if args.by_test:
        hits = {}
        for path in files:
            for key, count in read_cover_counts([path]).items():
                if count:
                    hits.setdefault(key, []).append(path.parent.name)
    judged_covers = [cover for cover in covers if cover[2] in judged_files]
    print("cover points of the Levee-TDOA checkers", flush=True)
    missing = report_covers(judged_covers, counts, hits, True)
    for name in missing:
        print(f"coverage: cover point {name} never hit")
    for label, reason in COVER_EXCLUDED.items():
        print(f"excluded cover point {label}: {reason}")
    covered = not missing and bool(judged_covers)
    if covered:
        excluded = f" but the {len(COVER_EXCLUDED)} excluded" if COVER_EXCLUDED else ""
        print(f"coverage: every cover point hit{excluded}")
    else:
        print("coverage: cover points missed")

    # Print the companion's figures without judging them
    print("coverage: the Levee-USBL-only RTL and cover points below are printed but not yet judged")
    companion = report_lines("Levee-USBL-only RTL", companion_rows)
    seen = {ROOT / row[0] for row in companion_rows}
    for path in sorted(path for path in rtl.rglob("*.sv*") if is_companion(path.resolve())):
        if path.resolve() not in seen and "sim" not in path.relative_to(rtl).parts:
            print(f"{str(path.relative_to(ROOT)):40s} {'no data':>14s}")
    if companion_rows:
        print(f"measured line coverage {percent(companion[0], companion[1]):.1f}% of {companion[1]} "
              f"lines, branch coverage {percent(companion[2], companion[3]):.1f}% of {companion[3]} "
              "branches, not judged")
    else:
        print("no Levee-USBL-only RTL file in the data")
    companion_covers = [cover for cover in covers if cover[2] not in judged_files]
    print("cover points of the Levee-USBL-only checkers, not judged", flush=True)
    unhit = report_covers(companion_covers, counts, hits, False)
    if unhit:
        print(f"coverage: {len(unhit)} Levee-USBL cover points not hit, not judged: {' '.join(unhit)}")

    if problems:
        print("coverage: failed, because the data of make test is incomplete or stale")
    return 0 if met and covered and not problems else 1


if __name__ == "__main__":
    sys.exit(main())
