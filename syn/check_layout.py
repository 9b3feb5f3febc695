#!/usr/bin/env python3
"""Check the layout of each unit against the sign-off rules."""

import argparse
import pathlib
import re
import sys

CORNERS = ("WC", "BC")
CORNER_KEYS = ("setup_slack", "hold_slack", "setup_tns", "hold_tns")
COUNT_KEYS = ("signal_nets", "unrouted_nets", "macros", "unplaced_macros", "halo_intrusions", "cells")
DRC_ENTRY = re.compile(r"^\s*violation type:", re.IGNORECASE)


def read_signoff(path):
    """Read signoff.txt, refusing any line it cannot parse."""
    figures = {}
    faults = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        words = line.split()
        if len(words) == 3 and words[0] in CORNER_KEYS and words[1] in CORNERS:
            key = (words[0], words[1])
            text = words[2]
        elif len(words) == 2 and (words[0] in COUNT_KEYS or words[0] == "area"):
            key = words[0]
            text = words[1]
        else:
            faults.append(f"{path.name} line {number} not understood: {line!r}")
            continue
        try:
            figures[key] = float(text)
        except ValueError:
            faults.append(f"{path.name} line {number} holds no number: {line!r}")
    wanted = [(key, corner) for key in CORNER_KEYS for corner in CORNERS] + list(COUNT_KEYS) + ["area"]
    for key in wanted:
        if key not in figures:
            faults.append(f"{path.name} lacks {key}")
    return figures, faults


def count_drc(path):
    """Count the router's DRC entries; an empty report holds none."""
    lines = [line for line in path.read_text().splitlines() if line.strip()]
    count = sum(1 for line in lines if DRC_ENTRY.match(line))
    if lines and not count:
        return None
    return count


def check_unit(flow_dir, unit):
    base = f"asap7/lv_{unit}/base"
    reports = flow_dir / unit / "reports" / base
    results = flow_dir / unit / "results" / base
    faults = []
    row = {"unit": unit}

    # Check that every report is there
    needed = [reports / "signoff.txt", reports / "5_route_drc.rpt", results / "6_final.v"]
    missing = [str(path) for path in needed if not path.is_file()]
    if missing:
        return row, [f"missing {path}" for path in missing]

    figures, faults = read_signoff(reports / "signoff.txt")
    if faults:
        return row, faults
    drc = count_drc(reports / "5_route_drc.rpt")
    if drc is None:
        return row, ["5_route_drc.rpt holds text but no violation entry that can be read"]

    # Apply the sign-off rules
    for corner in CORNERS:
        for kind in ("setup", "hold"):
            slack = figures[(f"{kind}_slack", corner)]
            row[f"{kind}_{corner}"] = slack
            if slack < 0:
                faults.append(f"{kind} slack {slack:.1f} ps at {corner}")
    if figures["unrouted_nets"]:
        faults.append(f"{figures['unrouted_nets']:.0f} of {figures['signal_nets']:.0f} nets unrouted")
    if drc:
        faults.append(f"{drc} router DRC violations")
    if figures["unplaced_macros"]:
        faults.append(f"{figures['unplaced_macros']:.0f} macros not placed")
    if figures["halo_intrusions"]:
        faults.append(f"{figures['halo_intrusions']:.0f} cells inside a macro halo")
    row.update(cells=figures["cells"], area=figures["area"], nets=figures["signal_nets"],
               unrouted=figures["unrouted_nets"], drc=drc, macros=figures["macros"])
    return row, faults


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--flow", type=pathlib.Path, required=True)
    parser.add_argument("--summary", type=pathlib.Path)
    parser.add_argument("units", nargs="+")
    args = parser.parse_args()

    header = (f"{'unit':11} {'cells':>7} {'area_um2':>9} {'macros':>6} {'setup_WC':>9} {'hold_WC':>8} "
              f"{'setup_BC':>9} {'hold_BC':>8} {'nets':>7} {'unrouted':>8} {'drc':>4}  result")
    lines = [header]
    print(header, flush=True)
    failed = 0
    for unit in args.units:
        row, faults = check_unit(args.flow, unit)
        if "cells" in row:
            line = (f"{unit:11} {row['cells']:7.0f} {row['area']:9.1f} {row['macros']:6.0f} "
                    f"{row['setup_WC']:9.1f} {row['hold_WC']:8.1f} {row['setup_BC']:9.1f} "
                    f"{row['hold_BC']:8.1f} {row['nets']:7.0f} {row['unrouted']:8.0f} {row['drc']:4d}")
        else:
            line = f"{unit:11} {'-':>7}"
        line += "  pass" if not faults else "  FAIL: " + "; ".join(faults)
        failed += bool(faults)
        lines.append(line)
        print(line, flush=True)

    text = "\n".join(lines) + "\n"
    if args.summary:
        args.summary.parent.mkdir(parents=True, exist_ok=True)
        args.summary.write_text(text)
    if failed:
        print(f"check: {failed} of {len(args.units)} units fail the sign-off rules")
        return 1
    print(f"check: all {len(args.units)} units pass")
    return 0


if __name__ == "__main__":
    sys.exit(main())
