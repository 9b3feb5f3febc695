# Simulation result checker

import argparse
import json
import pathlib
import sys

import numpy as np

from . import record, signal, solver

RATE = 192000.0
FRAC = 4096.0


class Tally:
    def __init__(self):
        self.passed = 0
        self.failed = 0

    def check(self, ok, text):
        if ok:
            self.passed += 1
            print(f"  ok    {text}", flush=True)
        else:
            self.failed += 1
            print(f"  FAIL  {text}", flush=True)
        return ok


SIM_KEYS = ("records", "mismatches", "apb_errors")


def read_sim(path):
    values = {}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        parts = line.split()
        if not parts:
            continue
        if len(parts) != 2 or not parts[1].isdigit():
            raise ValueError(f"{path.name} line {number} is not a key and a count: {line[:60]!r}")
        values.setdefault(parts[0], []).append(int(parts[1]))
    for key in SIM_KEYS:
        if len(values.get(key, [])) != 1:
            raise ValueError(f"{path.name} does not give {key} exactly once")
    return values


def nearest_ping(pings, entry):
    best = None
    for ping in pings:
        if ping["code"] != entry["code"]:
            continue
        error = abs(signal.tag_error(entry["t_ref"], ping["arrival"][entry["ref_ch"]]))
        if best is None or error < best[0]:
            best = (error, ping)
    return best[1] if best else None


def float64_fix(model, entry):
    # Solve the record's own offsets in float64
    positions = np.array(model["geometry"], dtype=float) / FRAC
    diffs = np.zeros(model["channels"])
    for ch in range(model["channels"]):
        dt = entry["dt"][ch]
        diffs[ch] = ((dt * model["scale"] + (1 << 31)) >> 32) / 2.0**20
    return solver.reference_solve(positions, entry["mask"], entry["ref_ch"], diffs)


def main(argv=None):
    parser = argparse.ArgumentParser(description="Check a simulated case against the model and the truth.")
    parser.add_argument("folder")
    args = parser.parse_args(argv)
    folder = pathlib.Path(args.folder)
    tally = Tally()

    print(f"checking {folder}", flush=True)
    needed = ["expected.hex", "records.hex", "sim.txt", "truth.json", "model.json"]
    missing = [name for name in needed if not (folder / name).exists()]
    if missing:
        print(f"  FAIL  missing {', '.join(missing)}")
        print("0 passed, 1 failed")
        return 1

    # Read every input, failing on any that does not parse
    try:
        expected = record.read_beats(folder / "expected.hex")
        received = record.read_beats(folder / "records.hex")
        sim = read_sim(folder / "sim.txt")
        truth = json.loads((folder / "truth.json").read_text())
        model = json.loads((folder / "model.json").read_text())
        expect = model["expect"]
        pings = truth["pings"]
    except (OSError, ValueError, KeyError, TypeError) as error:
        print(f"  FAIL  unreadable input: {error}")
        print("0 passed, 1 failed")
        return 1
    beats = record.BEATS

    # Check the testbench summary
    print("testbench summary", flush=True)
    reported = sim["records"][0]
    tally.check(reported == len(received) // beats, f"testbench counted {reported} records")
    tally.check(sim["mismatches"][0] == 0, f"testbench found {sim['mismatches'][0]} beat mismatches")
    tally.check(sim["apb_errors"][0] == 0, f"testbench found {sim['apb_errors'][0]} APB errors")

    # Compare records bit for bit
    print("records against the model", flush=True)
    tally.check(len(expected) > 0 and len(expected) % beats == 0,
                f"{len(expected) // beats} whole records expected")
    tally.check(len(received) % beats == 0, f"{len(received)} beats received, whole records")
    tally.check(len(received) == len(expected),
                f"{len(received) // beats} records received, {len(expected) // beats} expected")
    for number in range(min(len(received), len(expected)) // beats):
        got = received[number * beats:(number + 1) * beats]
        want = expected[number * beats:(number + 1) * beats]
        wrong = [beat for beat in range(beats) if got[beat] != want[beat]]
        text = f"record {number} equal" if not wrong else f"record {number} differs in beats {wrong}"
        tally.check(not wrong, text)

    # Decode what the block sent
    entries = [record.unpack(received[n * beats:(n + 1) * beats]) for n in range(len(received) // beats)]

    # Check status bits
    print("status", flush=True)
    want_status = record.status_word(expect["status"])
    for number, entry in enumerate(entries):
        names = record.status_names(entry["status"])
        tally.check(entry["status"] == want_status,
                    f"record {number} status {'|'.join(names) or 'none'}, expected {'|'.join(expect['status'])}")
        tally.check(entry["sequence"] == number, f"record {number} sequence number {entry['sequence']}")

    # Check arrival times against the truth
    print("arrival times against the synthetic truth", flush=True)
    worst_arrival = 0.0
    arrivals = 0
    for number, entry in enumerate(entries):
        ping = nearest_ping(pings, entry)
        if ping is None:
            tally.check(False, f"record {number} code {entry['code']} matches no ping")
            continue
        tally.check(entry["mask"] == expect["mask"], f"record {number} channel mask {entry['mask']:02x}")
        errors = []
        for ch in range(model["channels"]):
            if not (entry["mask"] >> ch) & 1:
                continue
            tag = (entry["t_ref"] + entry["dt"][ch]) % (1 << 60)
            error_us = signal.tag_error(tag, ping["arrival"][ch]) / RATE * 1e6
            errors.append(error_us)
        worst = max((abs(e) for e in errors), default=float("inf"))
        worst_arrival = max(worst_arrival, worst)
        arrivals += len(errors)
        tally.check(worst <= expect["arrival_us"],
                    f"record {number} ping {ping['ping']} worst channel error {worst:.3f} us "
                    f"(limit {expect['arrival_us']} us)")

    # Check fixes against the float64 solve
    worst_fix = None
    if expect.get("fix_mm") is not None:
        print("fixes against the float64 solve", flush=True)
        worst_fix = 0.0
        for number, entry in enumerate(entries):
            reference = float64_fix(model, entry)
            if reference.get("fix") is None or not entry["status"] & 1:
                tally.check(False, f"record {number} has no fix to compare")
                continue
            fix = [solver.bits_to_float(entry[key]) for key in ("x", "y", "z")]
            error_mm = solver.distance_mm(fix, reference["fix"])
            worst_fix = max(worst_fix, error_mm)
            tally.check(error_mm <= float(expect["fix_mm"]),
                        f"record {number} fix {error_mm:.3f} mm from float64 (limit {expect['fix_mm']} mm)")

    print(f"measured worst arrival error {worst_arrival:.3f} us over {arrivals} channel arrivals")
    if worst_fix is not None:
        print(f"measured worst fix error {worst_fix:.3f} mm against float64")
    print(f"{tally.passed} passed, {tally.failed} failed")
    return 1 if tally.failed else 0


if __name__ == "__main__":
    sys.exit(main())
