#!/usr/bin/env python3
"""Draw and run RTL mutants."""

import argparse
import concurrent.futures
import functools
import hashlib
import math
import os
import pathlib
import re
import shlex
import shutil
import signal
import subprocess
import sys
import time

ROOT = pathlib.Path(__file__).resolve().parent.parent
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
BUILD = ROOT / "build" / "mutants"
RESULTS = BUILD / "results.tsv"

SEED = "levee-tdoa mutants"
PER_CLASS = 15
COLUMNS = ["id", "unit", "file", "line", "class", "old", "new", "test", "note"]
TITLE = ("# RTL mutants: deliberate test bugs, each applied by scripts/mutants.py to a copy of "
         "the repository and never to the product. Rows are drawn by 'mutants.py draw'.")

# Fault operators, tried in this order; the first that matches the line is applied once
OPERATORS = [
    ("==", r"(?<![=!<>])==(?!=)", "!="),
    ("!=", r"!=(?!=)", "=="),
    ("&&", r"&&", "||"),
    ("||", r"\|\|", "&&"),
    ("<", r"(?<![<=])<(?![<=])", "<="),
    (">", r"(?<![->=<])>(?![>=])", ">="),
    ("+", r"(?<![+'])\+(?![+:=])", "-"),
    ("-", r"(?<![-'])-(?![-:=>])", "+"),
    ("1'b1", r"\b1'b1\b", "1'b0"),
    ("1'b0", r"\b1'b0\b", "1'b1"),
    ("!", r"!(?!=)", ""),
]

# Lines never drawn: declarations, ports, loops, reset conditions and assertions
SKIP_LINE = re.compile(
    r"^\s*(//|`|module\b|endmodule\b|import\b|parameter\b|localparam\b|typedef\b|input\b|"
    r"output\b|inout\b|function\b|genvar\b|for\s*\(|assert\b|assume\b|cover\b|\$)"
    r"|\brst_n\b")
CONTROL = re.compile(
    r"^\s*(if|else if|end else if|unique case|priority case|case)\b"
    r"|valid|ready|state|count|_cnt|enable|_en\b|busy|pending|start|done|flush|full|empty|"
    r"ptr|last|first|stall|hold|fire|phase|step|head|tail|level|credit|open|close|pop|push|"
    r"active|idle|mode|armed|issue|accept|inflight|room|queued|gate|ev_|req\b|ack\b|"
    r"\bce\b|\bwe\b|\bre\b|psel|penable|<=\s*1'b[01];")

ELABORATION_CHECK = re.compile(r"\$(error|fatal|warning)\b")

# Constant ranges and top-bit indices, whose + and - are never mutated
CONSTANT_RANGE = re.compile(r"\[[^\[\]]*:[^\[\]]*\]|\[\s*[A-Z][A-Z0-9_]*\s*[-+]\s*\d+\s*\]")

# Files of each draw. The Levee-TDOA draw takes the units of the lv_top file list
# that the companion does not own. The Levee-USBL draw takes the companion's own
# units and, in the shared detector and association units, only the lines that
# exist for the phase build: those inside an 'if (PHASE) begin' generate branch.
COMPANION_FILES = ["rtl/lv_cordic.sv", "rtl/lv_usbl_unwrap.sv", "rtl/lv_usbl_dir.sv",
                   "rtl/lv_usbl_regs.sv", "rtl/lv_regs_core.sv", "rtl/lv_fpe_seq.sv"]
PHASE_BUILD_FILES = ["rtl/lv_detect.sv", "rtl/lv_assoc.sv"]
SCOPES = ("tdoa", "usbl")

# Units named otherwise than by the second word of their file name
UNIT_NAMES = {
    "lv_usbl_unwrap": "unwrap",
    "lv_usbl_dir": "dir",
    "lv_usbl_regs": "usbl_regs",
    "lv_regs_core": "regs_core",
    "lv_fpe_seq": "fpe_seq",
}

# Assigned test of each unit in the Levee-USBL draw
USBL_UNIT_TEST = {
    "cordic": "unit-cordic",
    "unwrap": "unit-unwrap",
    "dir": "unit-dir",
    "usbl_regs": "top_usbl_reset_record",
    "regs_core": "top_regs_map",
    "fpe_seq": "unit-solve",
    "detect": "unit-detect-phase",
    "assoc": "unit-assoc-phase",
}

# Assigned test of each unit in the Levee-TDOA draw
UNIT_TEST = {
    "fpe": "unit-fpe",
    "corr": "unit-corr",
    "detect": "unit-detect-full",
    "assoc": "unit-assoc",
    "fifo": "unit-corr",
    "ram_sp": "unit-corr",
    "ram_1r1w": "unit-assoc",
    "ingest": "top_ping_63",
    "ddc": "top_ping_63",
    "regs": "top_ping_63",
    "solve": "top_ping_63",
}

ASSOC_BUILD = ("verilator --binary --timing --assert --x-assign unique --x-initial unique "
               "-Wno-fatal -Wno-lint -Wno-style -O2 -CFLAGS -O2 --top-module lv_assoc_tb "
               "-GN_CH={n} -GN_CODES={n} -f dv/unit/assoc/lv_assoc_tb.f "
               "--Mdir build/assoc/mutant_{n}x{n} -o lv_assoc_tb -j 2")
ASSOC_RUN = "build/assoc/mutant_{n}x{n}/lv_assoc_tb +verilator+rand+reset+2 +verilator+seed+1"

# Build step, test step and wall-clock limit of each test, run from the copy. A test
# given in stages builds and runs each stage in turn.
TESTS = {
    # Give the engine's makefile a relative root, because the simulator writes each source's
    # path into its output and an absolute one would differ from copy to copy
    "unit-fpe": {
        "build": ["make --no-print-directory -C dv/unit/fpe ROOT=../../.. ../../../build/fpe/obj/Vtb_lv_fpe "
                  "JOBS=2"],
        "run": ["make --no-print-directory unit-fpe JOBS=2"],
        "limit": 1200,
    },
    "unit-corr": {
        "build": ["{python} {script} lint-corr"],
        "run": ["{python} dv/unit/corr/run.py --jobs 2"],
        "limit": 1800,
    },
    "unit-detect-full": {
        "build": ["{python} {script} lint-detect"],
        "run": ["make --no-print-directory unit-detect-full JOBS=2"],
        "limit": 1200,
    },
    "unit-assoc": {
        "stages": [{"build": [ASSOC_BUILD.replace("{n}", size)], "run": [ASSOC_RUN.replace("{n}", size)]}
                   for size in ("8", "2")],
        "limit": 900,
    },
    "formal-order-ddc": {
        "build": [],
        "run": ["make --no-print-directory formal FORMAL_TASKS=order:ddc"],
        "limit": 600,
    },
    "unit-solve": {
        "build": [],
        "run": ["make --no-print-directory unit-solve JOBS=2"],
        "limit": 1200,
    },
    "unit-cordic": {
        "build": [],
        "run": ["make --no-print-directory unit-cordic JOBS=2"],
        "limit": 1500,
    },
    "unit-unwrap": {
        "build": [],
        "run": ["make --no-print-directory unit-unwrap JOBS=2"],
        "limit": 900,
    },
    "unit-dir": {
        "build": [],
        "run": ["make --no-print-directory unit-dir JOBS=2"],
        "limit": 1200,
    },
    "unit-assoc-phase": {
        "build": [],
        "run": ["make --no-print-directory unit-assoc-phase JOBS=2"],
        "limit": 900,
    },
    "unit-detect-phase": {
        "build": [],
        "run": ["{python} {script} detect-phase full", "{python} {script} detect-phase proof"],
        "limit": 1500,
    },
}

# A test named top_CASE runs that top-level case alone, built with its own testbench
TOP_BUILD = {"tdoa": "tb", "usbl": "usbl-tb"}
TOP_LIMIT = 1800


@functools.lru_cache(maxsize=None)
def top_suite():
    sys.path.insert(0, str(ROOT / "dv"))
    import run_tests  # pylint: disable=import-outside-toplevel
    return {**run_tests.suite_tests(False), **run_tests.suite_tests(True)}


def top_of(test):
    entry = top_suite().get(test)
    return entry["top"] if entry and entry["kind"] == "top" else None


def test_of(row):
    if row["test"].startswith("top_"):
        return {
            "build": [f"make --no-print-directory {TOP_BUILD[top_of(row['test'])]} JOBS=2"],
            "run": ["{python} dv/run_tests.py --only {test} --jobs 1 --no-coverage"],
            "limit": TOP_LIMIT,
        }
    return TESTS[row["test"]]


def cache_env():
    # Share compiled objects between the copies through a compiler cache where one is on
    # the path. The precompiled headers need the sloppiness below, or every compile misses.
    if not shutil.which("ccache"):
        return {}
    return {"OBJCACHE": "ccache", "CCACHE_DIR": str(BUILD / "ccache"), "CCACHE_BASEDIR": str(BUILD),
            "CCACHE_NOHASHDIR": "1", "CCACHE_MAXSIZE": "8G",
            "CCACHE_SLOPPINESS": "pch_defines,time_macros,include_file_mtime,include_file_ctime"}


PROOF_SIZE = {"N_CH": 2, "N_CODES": 2, "MAX_TAPS": 8, "MIN_READS": 64}

LINT = ("verilator --lint-only --timing -Wno-fatal -Wno-lint -Wno-style -Wno-MULTITOP "
        "--top-module {top} {sources}")

# Rows that are not run: marked as not building, gone, proved equivalent or waived
SKIPPED_NOTES = ("no-build", "line-gone", "equivalent", "waived")

BUILD_FAILURE = re.compile(r"%Error: Exiting due to|build failed|%Error: make ")
FAILED_LINE = re.compile(r"^\s*\d+ passed, [1-9]\d* failed\s*$", re.MULTILINE)


def unit_of(path):
    name = pathlib.Path(path).stem
    if name in UNIT_NAMES:
        return UNIT_NAMES[name]
    if name.startswith("lv_ram_"):
        return name[len("lv_"):]
    return name.split("_")[1]


def source_files(scope):
    if scope == "usbl":
        return [ROOT / f for f in COMPANION_FILES + PHASE_BUILD_FILES]
    listed = (ROOT / "rtl" / "lv_top.f").read_text().split()
    return [ROOT / f for f in listed
            if re.fullmatch(r"rtl/(ram/)?lv_\w+\.sv", f) and not f.endswith(("_pkg.sv", "lv_top.sv"))
            and f not in COMPANION_FILES]


def phase_build_lines(lines):
    # Number the lines inside every 'if (PHASE) begin' generate branch, counting begin and end
    inside, depth = set(), None
    for number, text in enumerate(lines, start=1):
        code = text.split("//")[0]
        if depth is None:
            if not re.match(r"\s*(end\s+else\s+)?if\s*\(\s*PHASE\s*\)\s*begin\b", code):
                continue
            depth = sum(1 if word == "begin" else -1 for word in re.findall(r"\b(begin|end)\b", code))
            continue
        for word in re.findall(r"\b(begin|end)\b", code):
            depth += 1 if word == "begin" else -1
            if depth == 0:
                break
        if depth == 0:
            depth = None
        else:
            inside.add(number)
    return inside


def mutate(code):
    ranges = [m.span() for m in CONSTANT_RANGE.finditer(code)]
    for name, pattern, replacement in OPERATORS:
        for match in re.finditer(pattern, code):
            start = match.start()
            if name in ("+", "-") and any(low <= start < high for low, high in ranges):
                continue
            return name, code[:start] + replacement + code[match.end():]
    return None, None


def candidates(scope):
    rows = []
    for path in source_files(scope):
        relative = path.relative_to(ROOT).as_posix()
        lines = path.read_text().splitlines()
        allowed = phase_build_lines(lines) if scope == "usbl" and relative in PHASE_BUILD_FILES else None
        for number, text in enumerate(lines, start=1):
            if allowed is not None and number not in allowed:
                continue
            code = text.split("//")[0].rstrip()
            if not code.strip() or "\t" in text or '"' in code or SKIP_LINE.search(code):
                continue

            # Skip the condition of an elaboration check, whose fault only stops the build
            following = next((line.strip() for line in lines[number:] if line.strip()), "")
            if ELABORATION_CHECK.match(following):
                continue
            operator, new = mutate(code.strip())
            if operator is None:
                continue
            kind = "control" if CONTROL.search(code) else "data"
            rows.append((relative, number, kind, code.strip(), new))
    return rows


def random_source(path):
    # Expand the fixed seed into a byte stream so that shuf draws the same lines every time
    with path.open("wb") as out:
        for block in range(1 << 14):
            out.write(hashlib.sha256(f"{SEED} {block}".encode()).digest())


def read_table():
    rows = []
    for text in TABLE.read_text().splitlines():
        if text.startswith("#") or not text.strip():
            continue
        fields = text.split("\t")
        fields += [""] * (len(COLUMNS) - len(fields))
        rows.append(dict(zip(COLUMNS, fields)))
    return rows


def write_table(rows):
    TABLE.parent.mkdir(parents=True, exist_ok=True)
    lines = [TITLE, "# " + "\t".join(COLUMNS)]
    lines += ["\t".join(str(row[c]) for c in COLUMNS) for row in rows]
    TABLE.write_text("\n".join(lines) + "\n")


def draw(args):
    existing = read_table() if TABLE.exists() else []
    if existing and not args.add:
        print(f"draw: {TABLE.relative_to(ROOT)} already holds {len(existing)} rows; "
              "later draws only add rows (--add N)")
        return 1
    taken = {(row["file"], int(row["line"])) for row in existing}
    pool = [c for c in candidates(args.scope) if (c[0], c[1]) not in taken]
    print(f"draw: {len(pool)} candidate lines in {len(source_files(args.scope))} files of the "
          f"{args.scope} draw", flush=True)

    # Shuffle every candidate once
    BUILD.mkdir(parents=True, exist_ok=True)
    source = BUILD / "random-source"
    random_source(source)
    listing = "".join(f"{i}\n" for i in range(len(pool)))
    order = subprocess.run(["shuf", f"--random-source={source}"], input=listing, text=True,
                           capture_output=True, check=True).stdout.split()
    shuffled = [pool[int(i)] for i in order]

    # Take lines in shuffled order, capping each unit's share of a class
    wanted = {"control": PER_CLASS, "data": PER_CLASS}
    if args.add:
        wanted = {"control": (args.add + 1) // 2, "data": args.add // 2}
    picked = []
    for kind, count in wanted.items():
        of_kind = [c for c in shuffled if c[2] == kind]
        units = {unit_of(c[0]) for c in of_kind}
        cap = math.ceil(count / max(len(units), 1))
        chosen = []
        while len(chosen) < count and len(chosen) < len(of_kind):
            per_unit = {}
            for c in chosen:
                per_unit[unit_of(c[0])] = per_unit.get(unit_of(c[0]), 0) + 1
            for c in of_kind:
                if len(chosen) == count:
                    break
                unit = unit_of(c[0])
                if c not in chosen and per_unit.get(unit, 0) < cap:
                    chosen.append(c)
                    per_unit[unit] = per_unit.get(unit, 0) + 1
            cap += 1
        picked += chosen

    # Number the new rows after the existing ones
    rows = list(existing)
    first = len(existing) + 1
    for index, (relative, number, kind, old, new) in enumerate(picked):
        unit = unit_of(relative)
        rows.append({"id": f"m{first + index:02d}", "unit": unit, "file": relative,
                     "line": number, "class": kind, "old": old, "new": new,
                     "test": (USBL_UNIT_TEST if args.scope == "usbl" else UNIT_TEST)[unit],
                     "note": ""})
        print(f"draw: m{first + index:02d} {kind:7s} {relative}:{number}", flush=True)
    write_table(rows)
    print(f"draw: wrote {len(picked)} rows to {TABLE.relative_to(ROOT)}")
    return 0


def make_variable(name, root, *assignments):
    # Print the value as make holds it, so that a quoted group of flags stays one word
    command = ["make", "--no-print-directory", "-s", "-C", str(root),
               f"--eval=print-variable: ; @:$(info $({name}))", "print-variable", *assignments]
    return shlex.split(subprocess.run(command, capture_output=True, text=True, check=True).stdout)


def lint(top, sources, root):
    command = LINT.format(top=top, sources=" ".join(sources))
    print(f"lint: {top}", flush=True)
    return subprocess.run(command, shell=True, cwd=root).returncode


def lint_corr():
    sys.path.insert(0, str(ROOT / "dv" / "unit" / "corr"))
    import run as corr_run  # pylint: disable=import-outside-toplevel
    return lint("tb_corr", corr_run.RTL, ROOT)


def lint_detect():
    return lint("lv_detect_tb", make_variable("DETECT_SOURCES", ROOT), ROOT)


def detect_phase(size):
    # Build the detector's phase build and replay the detector cases through it
    out = pathlib.Path("build") / "detect_phase" / size
    (ROOT / out).mkdir(parents=True, exist_ok=True)
    sizes = ["--n-ch", "2", "--n-codes", "2"] if size == "proof" else []
    print(f"detect-phase: writing the {size}-size cases", flush=True)
    subprocess.run([sys.executable, "dv/unit/detect/detect_cases.py", "--out", str(out), *sizes],
                   cwd=ROOT, check=True)
    print(f"detect-phase: building at {size} size", flush=True)
    command = make_variable("VERILATOR_BUILD", ROOT, "JOBS=2") + [
        "--top-module", "lv_detect_tb", "-Mdir", str(out / "obj"), "-o", "Vtb", "-GPHASE=1",
        *(["-GN_CH=2", "-GN_CODES=2"] if size == "proof" else []),
        *make_variable("DETECT_SOURCES", ROOT)]
    with (ROOT / out / "build.log").open("w") as log:
        built = subprocess.run(command, cwd=ROOT, stdout=log, stderr=subprocess.STDOUT).returncode
    if built != 0:
        print("\n".join((ROOT / out / "build.log").read_text(errors="replace").splitlines()[-30:]))
        print("detect-phase: build failed")
        return 1
    print(f"detect-phase: running at {size} size", flush=True)
    return subprocess.run([str(out / "obj" / "Vtb"), f"+stim={out / 'stim.txt'}",
                           f"+expect={out / 'expect.txt'}", "+verilator+rand+reset+2"],
                          cwd=ROOT).returncode


def locate(row, lines):
    # Find the drawn line by its text, following it if edits above have moved it
    number = int(row["line"])
    if number <= len(lines) and lines[number - 1].split("//")[0].strip() == row["old"]:
        return number
    matches = [n for n, text in enumerate(lines, start=1)
               if text.split("//")[0].strip() == row["old"]]
    return matches[0] if len(matches) == 1 else None


def line_state(row):
    # Tell a vanished line from one whose text now appears more than once
    path = ROOT / row["file"]
    if not path.exists():
        return "line-gone"
    lines = path.read_text().split("\n")
    if locate(row, lines) is not None:
        return "found"
    matches = sum(1 for text in lines if text.split("//")[0].strip() == row["old"])
    return "line-gone" if matches == 0 else "ambiguous"


def plant(row, lines, number):
    text = lines[number - 1]
    lines[number - 1] = text[:len(text) - len(text.lstrip())] + row["new"]
    return "\n".join(lines)


def run_step(commands, cwd, log, deadline):
    env = {**os.environ, **cache_env()}
    for command in commands:
        log.write(f"$ {command}\n")
        log.flush()
        started = time.monotonic()
        process = subprocess.Popen(command, shell=True, cwd=cwd, stdout=log, env=env,
                                   stderr=subprocess.STDOUT, start_new_session=True)
        try:
            code = process.wait(timeout=max(deadline - time.monotonic(), 1))
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return "timeout"
        log.write(f"{'exit code ' + str(code) if code else 'done'} after "
                  f"{time.monotonic() - started:.0f} s\n")
        if code != 0:
            return "failed"
    return "ok"


def ignore_tree(directory, names):
    if pathlib.Path(directory) == ROOT:
        return [n for n in names if n in (".git", "build")]
    return [n for n in names if n == "__pycache__"]


def fresh_copy(copy):
    if copy.exists():
        shutil.rmtree(copy)
    shutil.copytree(ROOT, copy, ignore=ignore_tree)

    # Create the output folders first because Verilator makes only the last level of --Mdir
    for folder in ("fpe", "assoc", "logs"):
        (copy / "build" / folder).mkdir(parents=True)


def warm_up(top, keep):
    # Build the unchanged testbench once, so that the mutants' builds take its objects from the cache
    copy = BUILD / f"clean-{top}"
    start = time.monotonic()
    fresh_copy(copy)
    with (BUILD / f"clean-{top}.log").open("w") as log:
        built = run_step([f"make --no-print-directory {TOP_BUILD[top]} JOBS=2"], copy, log,
                         start + TOP_LIMIT)
    if not keep:
        shutil.rmtree(copy)
    return built, time.monotonic() - start


def run_mutant(row, keep):
    copy = BUILD / row["id"]
    log_path = BUILD / f"{row['id']}.log"
    test = test_of(row)
    start = time.monotonic()

    # Copy the repository
    fresh_copy(copy)

    # Plant the fault if its line is still there
    target = copy / row["file"]
    lines = target.read_text().split("\n")
    number = locate(row, lines)
    if number is None:
        shutil.rmtree(copy)
        return line_state(row), 0.0
    target.write_text(plant(row, lines, number))

    # Build, then run the assigned test against its own wall-clock limit
    deadline = start + test["limit"]
    fields = {"copy": copy, "python": sys.executable, "script": copy / "scripts" / "mutants.py",
              "test": row["test"]}
    with log_path.open("w") as log:
        log.write(f"{row['id']} {row['file']}:{number} (drawn at line {row['line']})\n"
                  f"- {row['old']}\n+ {row['new']}\n")

        # Stop at the first stage that fails, because its kill is enough
        for stage in test.get("stages", [test]):
            built = run_step([c.format(**fields) for c in stage["build"]], copy, log, deadline)
            if built != "ok":
                break
            log.flush()
            tested = run_step([c.format(**fields) for c in stage["run"]], copy, log, deadline)
            log.flush()
            if tested != "ok" or FAILED_LINE.search(log_path.read_text(errors="replace")):
                break
    if built == "timeout":
        result = "timeout"
    elif built != "ok":
        result = "no-build"
    elif tested == "timeout":
        result = "timeout"
    elif BUILD_FAILURE.search(log_path.read_text(errors="replace")):
        result = "no-build"
    elif row["test"].startswith("top_"):
        # The case must have run; a runner error is no kill, and a failed known-issue check no kill either
        text = log_path.read_text(errors="replace")
        if re.search(rf"^FAIL\s+{row['test']} \(", text, re.MULTILINE):
            result = "killed"
        elif re.search(rf"^(PASS|FAIL \(known issue\))\s+{row['test']} \(", text, re.MULTILINE):
            result = "survived"
        else:
            result = "error"
    elif tested != "ok" or FAILED_LINE.search(log_path.read_text(errors="replace")):
        # A testbench that reports failures but exits 0 still caught the fault
        result = "killed"
    else:
        result = "survived"
    if not keep:
        shutil.rmtree(copy)
    return result, time.monotonic() - start


def shown(path):
    return pathlib.Path(path).relative_to(ROOT).as_posix()


def known_issues():
    # A surviving mutant can be listed as test mutant_ID with the check 'survived'
    known = {}
    path = ROOT / "dv" / "tests" / "known_issues.txt"
    if path.exists():
        for text in path.read_text().splitlines():
            parts = text.strip().split(None, 2)
            if len(parts) == 3 and not parts[0].startswith("#") and parts[1] == "survived":
                known[parts[0]] = parts[2]
    return known


def read_results():
    results = {}
    if RESULTS.exists():
        for text in RESULTS.read_text().splitlines()[1:]:
            fields = text.split("\t")
            results[fields[0]] = fields
    return results


def run(args):
    if not TABLE.exists():
        print("run: no mutant table; draw it first")
        return 1
    rows = read_table()
    if args.ids:
        unknown = set(args.ids) - {row["id"] for row in rows}
        if unknown:
            print(f"run: unknown ids {' '.join(sorted(unknown))}")
            return 1
        rows = [row for row in rows if row["id"] in args.ids]
    if args.units:
        rows = [row for row in rows if row["unit"] in args.units]
    if args.tests:
        rows = [row for row in rows if row["test"] in args.tests]
    if args.against:
        rows = [dict(row, test=args.against) for row in rows]
    unknown_tests = sorted({row["test"] for row in rows if not row["test"].startswith("top_")
                            and row["test"] not in TESTS})
    unknown_tests += sorted({row["test"] for row in rows if row["test"].startswith("top_")
                             and top_of(row["test"]) is None})
    if unknown_tests:
        print(f"run: the table names tests that do not exist: {' '.join(unknown_tests)}")
        return 1
    marked = [row for row in rows if row["note"].startswith(SKIPPED_NOTES)]
    rows = [row for row in rows if row not in marked]
    for row in marked:
        print(f"skip {row['id']}: {row['note']}")
    if not rows:
        print("run: no mutants selected")
        print("0 passed, 0 failed")
        return 1
    BUILD.mkdir(parents=True, exist_ok=True)
    print(f"run: {len(rows)} mutants on {args.jobs} workers", flush=True)

    # Run the mutants and record each outcome
    results = read_results()
    outcome = {}
    workers = max(1, args.jobs // 2)
    print(f"run: {workers} mutants at a time, two cores each", flush=True)
    tops = sorted({top_of(row["test"]) for row in rows if row["test"].startswith("top_")})
    if cache_env():
        print(f"run: compiler cache in {shown(BUILD / 'ccache')}", flush=True)
    else:
        tops = []
        print("run: no compiler cache on the path, so every mutant builds its testbench whole",
              flush=True)

    # Start the longest first, from the last run's times where there are any
    def expected(row):
        if row["id"] in results and results[row["id"]][3] == row["test"]:
            return float(results[row["id"]][5])
        return test_of(row)["limit"] / 2

    waiting = sorted(rows, key=expected, reverse=True)
    warming, running, warm = {}, {}, set()
    with concurrent.futures.ThreadPoolExecutor(max_workers=workers) as pool:
        for top in tops:
            print(f"run: building the unchanged {TOP_BUILD[top]} testbench once", flush=True)
            warming[pool.submit(warm_up, top, args.keep)] = top
        while waiting or running or warming:
            # Hold a top-level mutant back until its clean build has filled the cache
            while waiting and len(running) + len(warming) < workers:
                ready = [row for row in waiting if not row["test"].startswith("top_")
                         or top_of(row["test"]) not in tops or top_of(row["test"]) in warm]
                if not ready:
                    break
                waiting.remove(ready[0])
                running[pool.submit(run_mutant, ready[0], args.keep)] = ready[0]
            done, _ = concurrent.futures.wait(list(running) + list(warming),
                                              return_when=concurrent.futures.FIRST_COMPLETED)
            for future in done:
                if future in warming:
                    top = warming.pop(future)
                    built, seconds = future.result()
                    warm.add(top)
                    print(f"run: unchanged {TOP_BUILD[top]} testbench built: {built} "
                          f"({seconds:.0f} s)", flush=True)
                    continue
                row = running.pop(future)
                result, seconds = future.result()
                outcome[row["id"]] = result
                results[row["id"]] = [row["id"], row["unit"], row["class"], row["test"], result,
                                      f"{seconds:.0f}"]
                print(f"{result:9s} {row['id']} {row['unit']:9s} {row['test']:22s} "
                      f"{row['file']}:{row['line']} ({seconds:.0f} s)", flush=True)
                header = "id\tunit\tclass\ttest\tresult\tseconds\n"
                RESULTS.write_text(header + "".join("\t".join(results[k]) + "\n"
                                                    for k in sorted(results)))

    # Mark rows whose line has vanished, so that they leave the run as the rules allow
    gone = [row for row in rows if outcome[row["id"]] == "line-gone"]
    if gone:
        table = read_table()
        for entry in table:
            if entry["id"] in {row["id"] for row in gone} and not entry["note"]:
                entry["note"] = f"line-gone: the drawn text is no longer in {entry['file']}"
        write_table(table)
        for row in gone:
            print(f"line-gone {row['id']}: '{row['old']}' is no longer in {row['file']}; "
                  f"marked in {TABLE.relative_to(ROOT)}")

    # Fail on any mutant left alive that is not a listed known issue
    known = known_issues()
    failing = []
    for row in sorted(rows, key=lambda r: r["id"]):
        name = f"mutant_{row['id']}"
        if outcome[row["id"]] in ("killed", "line-gone"):
            continue
        if name in known:
            print(f"known issue: {name}: {known[name]}")
        else:
            failing.append(row["id"])
    if failing:
        print(f"not killed: {' '.join(failing)}")
    passed = sum(1 for r in outcome.values() if r == "killed")
    run_count = sum(1 for r in outcome.values() if r != "line-gone")
    print(f"{passed} passed, {run_count - passed} failed")
    return 1 if failing else 0


def eqy_job(row, size, folder):
    # Read every RTL file in the top-level list, with the mutated copy in place of its file
    gate_file = folder / "gate" / pathlib.Path(row["file"]).name
    gate_file.parent.mkdir(parents=True, exist_ok=True)
    lines = (ROOT / row["file"]).read_text().split("\n")
    number = locate(row, lines)
    if number is None:
        return None
    gate_file.write_text(plant(row, lines, number))

    sources, includes = [], []
    for entry in (ROOT / "rtl" / "lv_top.f").read_text().split() + \
            (ROOT / "rtl" / "sim" / "macros.f").read_text().split():
        if entry.startswith("+incdir+"):
            includes.append(f"-I {ROOT / entry[len('+incdir+'):]}")
        elif not entry.startswith("+"):
            sources.append(ROOT / entry)
    mutated = ROOT / row["file"]
    if mutated not in sources:
        sources.append(mutated)

    # Take the unit as elaborated inside the top level, because a unit read alone gets its
    # links' default payload type, and keep the memory macros as black boxes
    params = []
    if size == "proof":
        params = [f"-G {name}={value}" for name, value in PROOF_SIZE.items() if name != "MIN_READS"]
    top = f"\\lv_{row['unit']}$lv_top.u_{row['unit']}"

    def script(files):
        return (f"read_slang --keep-hierarchy --top lv_top {' '.join(params)} "
                f"{' '.join(includes)} {' '.join(str(f) for f in files)}\n"
                f"blackbox fakeram7_* fakeregfile_*\nhierarchy -top {top}\n"
                "rename -top lv_unit\nflatten\nprep -top lv_unit\nmemory -nomap\nmemory_map\n"
                "opt_clean\n")

    gate_sources = [gate_file if f == mutated else f for f in sources]
    job = folder / "job.eqy"
    job.write_text(f"[gold]\n{script(sources)}\n[gate]\n{script(gate_sources)}\n"
                   "[strategy sat]\nuse sat\ndepth 5\n")
    return job


def prove(args):
    rows = {row["id"]: row for row in read_table()}
    ids = args.ids or [key for key, row in rows.items() if row["note"].startswith("equivalent")]
    failed = 0
    for mutant in ids:
        row = rows[mutant]
        for size in args.sizes:
            folder = BUILD / "eqy" / f"{mutant}-{size}"
            if folder.exists():
                shutil.rmtree(folder)
            folder.mkdir(parents=True)
            job = eqy_job(row, size, folder)
            if job is None:
                print(f"prove: {mutant}: the line is gone from {row['file']}")
                failed += 1
                continue

            # Only exit code 0 is a proof; a time-out or an error is not
            print(f"prove: {mutant} at {size} size", flush=True)
            with (folder / "eqy.log").open("w") as log:
                process = subprocess.Popen(["eqy", "-j", str(args.jobs), "-f", job.name], cwd=folder,
                                           stdout=log, stderr=subprocess.STDOUT,
                                           start_new_session=True)
                try:
                    code = process.wait(timeout=args.limit)
                except subprocess.TimeoutExpired:
                    os.killpg(process.pid, signal.SIGKILL)
                    process.wait()
                    code = "time-out"
            state = "equivalent" if code == 0 else f"not proved ({code})"
            failed += code != 0
            print(f"prove: {mutant} at {size} size: {state}, log {folder.relative_to(ROOT)}/eqy.log",
                  flush=True)
    return 1 if failed else 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    commands = parser.add_subparsers(dest="command", required=True)
    draw_parser = commands.add_parser("draw")
    draw_parser.add_argument("--add", type=int, default=0)
    draw_parser.add_argument("--scope", choices=SCOPES, default="tdoa")
    run_parser = commands.add_parser("run")
    run_parser.add_argument("ids", nargs="*")
    run_parser.add_argument("--units", nargs="*", default=None)
    run_parser.add_argument("--tests", nargs="*", default=None)
    run_parser.add_argument("--jobs", type=int, default=min(6, os.cpu_count() or 2))
    run_parser.add_argument("--keep", action="store_true")
    run_parser.add_argument("--against", default=None,
                            help="run the selected rows against this test instead of their own")
    prove_parser = commands.add_parser("prove")
    prove_parser.add_argument("ids", nargs="*")
    prove_parser.add_argument("--sizes", nargs="+", default=["full", "proof"])
    prove_parser.add_argument("--limit", type=int, default=1800)
    prove_parser.add_argument("--jobs", type=int, default=min(6, os.cpu_count() or 2))
    list_parser = commands.add_parser("list")
    list_parser.add_argument("--scope", choices=SCOPES, default="tdoa")
    phase_parser = commands.add_parser("detect-phase")
    phase_parser.add_argument("size", choices=["full", "proof"])
    commands.add_parser("lint-corr")
    commands.add_parser("lint-detect")
    args = parser.parse_args()

    if args.command == "draw":
        return draw(args)
    if args.command == "run":
        return run(args)
    if args.command == "prove":
        return prove(args)
    if args.command == "lint-corr":
        return lint_corr()
    if args.command == "lint-detect":
        return lint_detect()
    if args.command == "detect-phase":
        return detect_phase(args.size)
    for relative, number, kind, old, new in candidates(args.scope):
        print(f"{kind:7s} {relative}:{number}\t{old}\t{new}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
