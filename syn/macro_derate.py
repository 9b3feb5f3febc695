#!/usr/bin/env python3
"""Memory macro derate ratios."""

import argparse
import gzip
import math
import os
import pathlib
import re
import sys

SEQ_LIB = "asap7sc7p5t_SEQ_RVT_{}_nldm_220123.lib"
INVBUF_LIB = "asap7sc7p5t_INVBUF_RVT_{}_nldm_220122.lib.gz"
FLOP_CELLS = re.compile(r"DFFHQNx\d_ASAP7_75t_R$")
BUFFER_CELLS = re.compile(r"(BUFx\d+f?|INVx\d+)_ASAP7_75t_R$")
TABLES = ("cell_rise", "cell_fall", "rise_constraint", "fall_constraint")
GROUPS = {
    "rising_edge": "flop clock-to-output",
    "combinational": "buffer and inverter delay",
    "setup_rising": "flop setup",
    "hold_rising": "flop hold",
}

# Ratios of checks smaller than this are left out, because the setup and hold
# tables cross zero and a ratio of a few ps says nothing of a 50 ps check.
MIN_CHECK_PS = 20.0


def read_text(path):
    opener = gzip.open if path.suffix == ".gz" else open
    with opener(path, "rt") as handle:
        return handle.read()


def group_end(text, start):
    depth = 0
    for index in range(start, len(text)):
        if text[index] == "{":
            depth += 1
        elif text[index] == "}":
            depth -= 1
            if depth == 0:
                return index
    raise ValueError("unbalanced braces")


def groups(text, name):
    for match in re.finditer(r"\b" + name + r"\s*\(([^)]*)\)\s*\{", text):
        end = group_end(text, match.end() - 1)
        yield match.group(1).strip().strip('"'), text[match.end():end]


def read_tables(path, cells):
    """Return the delay and check tables of the chosen cells, by arc."""
    tables = {}
    for cell, cell_body in groups(read_text(path), "cell"):
        if not cells.match(cell):
            continue
        for pin, pin_body in groups(cell_body, "pin"):
            for _, timing_body in groups(pin_body, "timing"):
                related = re.search(r'related_pin\s*:\s*"?(\w+)', timing_body).group(1)
                kind = re.search(r"timing_type\s*:\s*(\w+)", timing_body)
                kind = kind.group(1) if kind else "combinational"
                if kind not in GROUPS:
                    continue
                for table in TABLES:
                    for _, table_body in groups(timing_body, table):
                        values = re.search(r"values\s*\((.*?)\)\s*;", table_body, re.S).group(1)
                        numbers = [float(x) for x in re.findall(r"-?\d+\.?\d*(?:e-?\d+)?", values)]
                        tables[(cell, pin, related, kind, table)] = numbers
    return tables


def ratios(typical, corner):
    found = {kind: [] for kind in GROUPS}
    for key, values in typical.items():
        kind = key[3]
        for base, other in zip(values, corner[key]):
            if kind in ("setup_rising", "hold_rising") and (base < MIN_CHECK_PS or other <= 0):
                continue
            found[kind].append(other / base)
    return found


def main():
    parser = argparse.ArgumentParser()
    default_lib = pathlib.Path(os.environ.get("FLOW_HOME", "")) / "platforms/asap7/lib/NLDM"
    parser.add_argument("--lib-dir", type=pathlib.Path, default=default_lib)
    args = parser.parse_args()
    if not (args.lib_dir / SEQ_LIB.format("TT")).is_file():
        print(f"derate: no ASAP7 libraries in {args.lib_dir}")
        return 1

    # Read the typical tables and those of each corner
    print(f"derate: reading the RVT flops, buffers and inverters from {args.lib_dir}")
    results = {}
    for corner in ("TT", "SS", "FF"):
        tables = read_tables(args.lib_dir / SEQ_LIB.format(corner), FLOP_CELLS)
        tables.update(read_tables(args.lib_dir / INVBUF_LIB.format(corner), BUFFER_CELLS))
        results[corner] = tables
        print(f"derate: {corner}: {len(tables)} tables")
    for corner in ("SS", "FF"):
        if results[corner].keys() != results["TT"].keys():
            print(f"derate: the {corner} tables do not match the typical ones")
            return 1

    # Report the spread of each group at each corner
    print(f"{'corner':6} {'group':28} {'entries':>7} {'min':>6} {'max':>6}")
    spread = {}
    for corner in ("SS", "FF"):
        for kind, found in ratios(results["TT"], results[corner]).items():
            spread[(corner, kind)] = (min(found), max(found))
            print(f"{corner:6} {GROUPS[kind]:28} {len(found):7d} {min(found):6.3f} {max(found):6.3f}")

    # Round the worst ratios outward to 0.05
    delays = ("rising_edge", "combinational")
    late_delay = max(spread[("SS", kind)][1] for kind in delays)
    early_delay = min(spread[("FF", kind)][0] for kind in delays)
    setup = spread[("SS", "setup_rising")][1]
    hold = max(spread[(corner, "hold_rising")][1] for corner in ("SS", "FF"))
    print(f"derate: clock-to-output late {math.ceil(late_delay * 20) / 20:.2f} ({late_delay:.3f})")
    print(f"derate: clock-to-output early {math.floor(early_delay * 20) / 20:.2f} ({early_delay:.3f})")
    print(f"derate: setup check {math.ceil(setup * 20) / 20:.2f} ({setup:.3f})")
    print(f"derate: hold check {math.ceil(hold * 20) / 20:.2f} ({hold:.3f})")
    return 0


if __name__ == "__main__":
    sys.exit(main())
