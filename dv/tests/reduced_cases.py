#!/usr/bin/env python3
"""Reduced sweep cases."""

import argparse
import copy
import json
import pathlib
import sys

CASES = pathlib.Path(__file__).resolve().parent / "cases"
DECIMATION = 8
STEP = 2208.125

# Keep 16 of the 64 pings. Ping k of a full sweep has code k mod 8 and fraction
# k/64 of the decimation period, and its direction goes round and out with k, so
# an every-fourth pick would keep two codes; this one keeps every code twice and
# spreads the fractions and directions over the whole sweep.
KEPT = [4 * j + (j // 2) % 4 for j in range(16)]

# Full sweep, then the reduced case written from it
REDUCED = {f"usbl_sweep_{array}_{carrier}": f"usbl_sweep_{array}_{carrier}_16of64"
           for array in ("3d", "planar") for carrier in ("18k", "25k", "32k")}
REDUCED["usbl_snr_slip"] = "usbl_snr_slip_16of64"


def reduce(full_name, definition):
    # Emit the kept pings 2,208 samples apart plus their own fraction, so that each
    # keeps its fraction and no two come closer than in the full sweep
    pings = definition["pings"]
    first = pings[0]["emit"]
    for k, ping in enumerate(pings):
        if ping["code"] != k % 8 or abs(ping["emit"] - (first + STEP * k)) > 1e-9:
            raise ValueError(f"{full_name}: ping {k} is not code {k % 8} at {first} + {STEP} k")
    whole = STEP - (STEP % DECIMATION)
    out = {key: copy.deepcopy(value) for key, value in definition.items() if key not in ("pings", "long")}
    out["description"] = (
        f"Sixteen of the 64 pings of {full_name} (make test-long), written by "
        f"dv/tests/reduced_cases.py: pings k = {', '.join(map(str, KEPT))}, so every code twice, "
        f"fractions k/64 of the decimation period spread over the period, and the directions of "
        f"the full sweep. Each kept ping is emitted {whole:.0f} samples after the one before plus "
        f"its own fraction. The full sweep: {definition['description']}")
    out["pings"] = []
    for j, k in enumerate(KEPT):
        ping = copy.deepcopy(pings[k])
        ping["emit"] = first + whole * j + (STEP % DECIMATION) * k
        out["pings"].append(ping)
    return out


def text(definition):
    return json.dumps(definition, indent=1) + "\n"


def main():
    parser = argparse.ArgumentParser(description="Write or check the reduced sweep cases of make test.")
    parser.add_argument("--check", action="store_true", help="compare instead of writing")
    args = parser.parse_args()
    stale = 0
    for full_name, reduced_name in REDUCED.items():
        full = json.loads((CASES / f"{full_name}.json").read_text())
        if full.get("long") is not True:
            print(f"{full_name} does not carry \"long\": true, so it would also run in make test")
            stale += 1
        want = text(reduce(full_name, full))
        path = CASES / f"{reduced_name}.json"
        if args.check:
            same = path.exists() and path.read_text() == want
            print(f"{'PASS' if same else 'FAIL'}  {path.name} {'matches' if same else 'differs from'} "
                  f"{full_name} reduced")
            stale += not same
        else:
            path.write_text(want)
            print(f"wrote {path.name}")
    if args.check:
        print(f"{len(REDUCED) * 2 - stale} passed, {stale} failed")
    return 1 if stale else 0


if __name__ == "__main__":
    sys.exit(main())
