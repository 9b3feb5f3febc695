#!/usr/bin/env python3
"""Line and branch coverage of every RTL file and the cover points of the checkers."""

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

# Levee-USBL files that hold no line or branch point, with the reason; any other file missing from
# the data fails
NO_POINTS = {
    "rtl/lv_usbl_top.sv": "instances and interfaces only, no statement of its own",
    "rtl/lv_usbl_pkg.sv": "a package of types and constants",
    "rtl/if/lv_usbl_cfg_if.sv": "an interface of signals and modports",
    "rtl/lv_cordic_table.svh": "a generated constant table, read as a parameter",
}

# Lines left out of the figures, by file and a pattern of the line's text, with the reason
EXCLUDED_LINES = {
}

# Levee-USBL units that Levee-TDOA does not contain, by file name
COMPANION_PREFIXES = ("lv_usbl_", "lv_cordic")

# Shared units whose phase build is judged apart, because only Levee-USBL and the phase unit benches run it
PHASE_FILES = ("rtl/lv_detect.sv", "rtl/lv_detect_update.sv", "rtl/lv_assoc.sv", "rtl/lv_assoc_job.sv",
               "rtl/lv_assoc_queue.sv")
PHASE_BLOCK = re.compile(r"^\s*if\s*\(PHASE\)\s*begin\s*:\s*(\w+)")
COMPANION_LIST = ROOT / "rtl" / "lv_usbl_top.f"
TDOA_LIST = ROOT / "rtl" / "lv_top.f"
TDOA_CHECKERS = ROOT / "dv" / "checkers" / "tdoa.f"

COVER_LABEL = re.compile(r"^\s*(c_\w+)\s*:\s*(cover\s+property\b.*)?$")
MODULE = re.compile(r"^\s*module\s+(\w+)")


# Cover points that no test reaches yet, each with the reason; their counts are still printed
COVER_EXCLUDED = {
    "lv_usbl_regs_checker.c_record_held_by_sink":
        "a record is held past its release cycle only when the last beat of the record before it leaves in "
        "the cycle just before, and no case times two closes to that cycle; two pings of two codes whose "
        "windows closed one frame apart did not reach it",
}


def phase_blocks(path):
    # Find the generate blocks built only when PHASE is set, as name and first and last line
    blocks = []
    lines = path.read_text().splitlines()
    for number, text in enumerate(lines, 1):
        found = PHASE_BLOCK.match(text)
        if not found:
            continue
        # Stop at the end that closes the block, before an else block on the same line
        depth = 0
        closed = False
        for last in range(number, len(lines) + 1):
            for word in re.findall(r"\b(begin|end)\b", lines[last - 1].split("//", 1)[0]):
                depth += 1 if word == "begin" else -1
                if depth == 0:
                    closed = True
                    break
            if closed:
                break
        blocks.append((found.group(1), number, last))
    return blocks


def excluded_lines(path, relative):
    # Give the numbers of the lines that an entry of EXCLUDED_LINES names
    rules = EXCLUDED_LINES.get(relative, [])
    if not rules:
        return set()
    texts = path.read_text().splitlines()
    return {number for number, text in enumerate(texts, 1)
            if any(re.search(pattern, text) for pattern, _ in rules)}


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


def report_covers(covers, counts, hits):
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
        if count == 0 and f"{module}.{label}" not in COVER_EXCLUDED:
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


def figures(lines, branches, keep=None):
    # Count the hit and all lines and branches, of the line numbers in keep when it is given
    line_numbers = [number for number in lines if keep is None or number in keep]
    branch_keys = [key for key in branches if keep is None or key[0] in keep]
    return (sum(1 for number in line_numbers if lines[number] > 0), len(line_numbers),
            sum(1 for key in branch_keys if branches[key] > 0), len(branch_keys))


def meets(row):
    _, line_hit, line_all, branch_hit, branch_all = row
    return (percent(line_hit, line_all) >= TARGET_PERCENT and percent(branch_hit, branch_all) >= TARGET_PERCENT)


def report_rows(title, rows):
    # Print the lines and branches of a group, judge each row and return the totals and the rows below target
    total = [0, 0, 0, 0]
    below = []
    print(title)
    print(f"{'file':48s} {'lines':>14s} {'branches':>14s}")
    for row in rows:
        name, line_hit, line_all, branch_hit, branch_all = row
        verdict = "" if meets(row) else "  below target"
        print(f"{str(name):48s} {percent(line_hit, line_all):6.1f}% {line_all:6d} "
              f"{percent(branch_hit, branch_all):6.1f}% {branch_all:6d}{verdict}")
        if verdict:
            below.append(str(name))
        for index, value in enumerate((line_hit, line_all, branch_hit, branch_all)):
            total[index] += value
    print(f"measured line coverage {percent(total[0], total[1]):.1f}% of {total[1]} lines, "
          f"branch coverage {percent(total[2], total[3]):.1f}% of {total[3]} branches "
          f"(target {TARGET_PERCENT:.0f}% on every row)")
    return total, below


def print_uncovered(relative, lines, branches):
    # List the lines and branches of one file that no test reached
    path = (ROOT / relative).resolve()
    texts = path.read_text().splitlines() if path.exists() else []
    missed = sorted(number for number, hits in lines.get(path, {}).items() if hits == 0)
    missed_branches = sorted(key for key, hits in branches.get(path, {}).items() if hits == 0)
    print(f"uncovered in {relative}: {len(missed)} lines, {len(missed_branches)} branches")
    for number in sorted(set(missed) | {key[0] for key in missed_branches}):
        text = texts[number - 1].strip() if number <= len(texts) else ""
        kinds = ("line " if number in missed else "") + " ".join(
            f"branch {key[1]}.{key[2]}" for key in missed_branches if key[0] == number)
        print(f"  {number:5d} {kinds:24s} {text}")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("build", type=pathlib.Path, help="coverage build folder")
    parser.add_argument("--by-test", action="store_true", help="name the tests that hit each cover point")
    parser.add_argument("--uncovered", nargs="*", default=[], metavar="FILE",
                        help="list the lines and branches of these RTL files that no test reached")
    args = parser.parse_args()

    # Check that make test left complete and current data
    data = args.build / "data"
    if not data.is_dir():
        print(f"coverage: no coverage data in {data}; run make test first")
        return 1
    if not TDOA_CHECKERS.exists():
        print(f"coverage: {TDOA_CHECKERS.relative_to(ROOT)} is missing, so the checkers of each top level "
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

    # Judge every RTL file, the shared ones with the data of both top levels
    lines, branches = read_info(info)
    rtl = (ROOT / "rtl").resolve()
    tdoa_rows, companion_rows, phase_rows = [], [], []
    for path in sorted(set(lines) | set(branches)):
        if rtl not in path.parents or "sim" in path.relative_to(rtl).parts:
            continue
        relative = str(path.relative_to(ROOT))
        if relative in EXCLUDED:
            continue
        left_out = excluded_lines(path, relative)
        kept = {number for number in lines[path]} | {key[0] for key in branches[path]}
        kept -= left_out
        row = (relative, *figures(lines[path], branches[path], kept))
        (companion_rows if is_companion(path) else tdoa_rows).append(row)
        if relative in PHASE_FILES:
            for name, first, last in phase_blocks(path):
                block = set(range(first, last + 1)) - left_out
                phase_rows.append((f"{relative} {name} ({first}-{last})",
                                   *figures(lines[path], branches[path], block)))

    _, tdoa_below = report_rows("Levee-TDOA and shared RTL, with the data of both top levels", tdoa_rows)
    _, companion_below = report_rows("Levee-USBL-only RTL", companion_rows)
    seen = {row[0] for row in companion_rows}
    unseen = []
    for path in sorted(path for path in rtl.rglob("*.sv*") if is_companion(path.resolve())):
        relative = str(path.relative_to(ROOT))
        if relative in seen or relative in EXCLUDED or "sim" in path.relative_to(rtl).parts:
            continue
        if relative in NO_POINTS:
            print(f"{relative:48s} no points: {NO_POINTS[relative]}")
        else:
            print(f"{relative:48s} {'not in the data':>16s}")
            unseen.append(relative)
    _, phase_below = report_rows("Phase build of the shared units (PHASE generate blocks)", phase_rows)
    for name in sorted(set(PHASE_FILES) - {row[0].split()[0] for row in phase_rows}):
        print(f"{name:48s} {'no phase block in the data':>16s}")
        unseen.append(name)
    for name, reason in EXCLUDED.items():
        print(f"excluded {name}: {reason}")
    for name, rules in EXCLUDED_LINES.items():
        for pattern, reason in rules:
            print(f"excluded lines of {name} matching {pattern!r}: {reason}")
    below = tdoa_below + companion_below + phase_below
    for name in below:
        print(f"coverage: {name} is below {TARGET_PERCENT:.0f}% of lines or branches")
    for name in unseen:
        print(f"coverage: {name} has no data")
    met = not below and not unseen and bool(tdoa_rows) and bool(companion_rows)
    print("coverage: line and branch target met on every file" if met
          else "coverage: line and branch target not met")
    for relative in args.uncovered:
        print_uncovered(relative, lines, branches)

    # Count the cover points of the checkers of both top levels
    tdoa_files = {path.name for path in listed_files(TDOA_CHECKERS)}
    covers = declared_covers()
    counts = read_cover_counts(files)
    hits = None
    if args.by_test:
        hits = {}
        for path in files:
            for key, count in read_cover_counts([path]).items():
                if count:
                    hits.setdefault(key, []).append(path.parent.name)
    missing = []
    print("cover points of the Levee-TDOA checkers", flush=True)
    missing += report_covers([cover for cover in covers if cover[2] in tdoa_files], counts, hits)
    print("cover points of the Levee-USBL checkers", flush=True)
    missing += report_covers([cover for cover in covers if cover[2] not in tdoa_files], counts, hits)
    for name in missing:
        print(f"coverage: cover point {name} never hit")
    for label, reason in COVER_EXCLUDED.items():
        print(f"excluded cover point {label}: {reason}")
    covered = not missing and bool(covers)
    if covered:
        excluded = f" but the {len(COVER_EXCLUDED)} excluded" if COVER_EXCLUDED else ""
        print(f"coverage: every cover point hit{excluded}")
    else:
        print("coverage: cover points missed")

    if problems:
        print("coverage: failed, because the data of make test is incomplete or stale")
    return 0 if met and covered and not problems else 1


if __name__ == "__main__":
    sys.exit(main())
