# Simulation result checker

import argparse
import json
import pathlib
import sys

import numpy as np

from . import float_frontend, latency, record, signal, solver, trace

RATE = 192000.0
FRAC = 4096.0


class Tally:
    """Counts checks by name, so that a known issue can excuse one named check."""

    def __init__(self):
        self.passed = 0
        self.failed = 0
        self.failed_kinds = {}

    def check(self, ok, text, kind="general"):
        if ok:
            self.passed += 1
            print(f"  ok    {text}", flush=True)
        else:
            self.failed += 1
            self.failed_kinds[kind] = self.failed_kinds.get(kind, 0) + 1
            print(f"  FAIL  [{kind}] {text}", flush=True)
        return ok

    def write(self, path):
        lines = [f"{kind} {count}" for kind, count in sorted(self.failed_kinds.items())]
        path.write_text("".join(line + "\n" for line in lines))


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


def check_cuts(tally, expected, received, cuts, sim, kind="general"):
    # Set aside the records that a reset cut, and compare the beats taken of each with the model
    print("records cut by a reset", flush=True)
    expected, expected_parts, _ = record.split_cuts(expected, cuts)
    received, received_parts, _ = record.split_cuts(received, cuts)
    for cut in cuts:
        number = int(cut["record"])
        want = expected_parts.get(number, [])
        got = received_parts.get(number, [])
        tally.check(len(want) == int(cut["beats"]) and got == want,
                    f"record {number} cut after {len(got)} beats, {cut['beats']} expected, "
                    f"{'equal to' if got == want else 'different from'} the model", kind=kind)
    seen_cuts = sim.get("record_cuts", [0])[0]
    tally.check(seen_cuts == len(cuts), f"testbench saw {seen_cuts} records cut by a reset, {len(cuts)} expected",
                kind=kind)
    return expected, received


def compare_beats(tally, expected, received, kind="general"):
    # Compare the whole records bit for bit
    beats = record.BEATS
    for number in range(min(len(received), len(expected)) // beats):
        got = received[number * beats:(number + 1) * beats]
        want = expected[number * beats:(number + 1) * beats]
        wrong = [beat for beat in range(beats) if got[beat] != want[beat]]
        tally.check(not wrong, f"record {number} equal" if not wrong else f"record {number} differs in beats {wrong}",
                    kind=kind)


def record_expect(expect, number):
    # Per-record entries override the case-wide expectation
    merged = {key: value for key, value in expect.items() if key != "records"}
    overrides = expect.get("records", [])
    if number < len(overrides):
        merged.update(overrides[number])
    return merged


def float64_fix(model, entry, number=None):
    # Solve the record's own offsets in float64, with the geometry bank that the record used
    geometry, scale = model["geometry"], model["scale"]
    banks = model.get("record_banks")
    if banks and number is not None and number < len(banks):
        geometry, scale = banks[number]["geometry"], banks[number]["scale"]
    positions = np.array(geometry, dtype=float) / FRAC
    diffs = np.zeros(model["channels"])
    for ch in range(model["channels"]):
        dt = entry["dt"][ch]
        diffs[ch] = ((dt * scale + (1 << 31)) >> 32) / 2.0**20
    return solver.reference_solve(positions, entry["mask"], entry["ref_ch"], diffs)


def segment_starts(model, count):
    # Sequence numbers start again from 0 after every block reset
    segments = model.get("segments") or [count]
    return [sum(segments[:k]) for k in range(len(segments))]


def expected_sequence(model, number):
    return number - max(first for first in segment_starts(model, number + 1) if first <= number)


def check_records_extra(tally, model, entries):
    expect = model["expect"]
    for number, entry in enumerate(entries):
        want = record_expect(expect, number)
        if "bank" in want:
            tally.check(entry["bank"] == want["bank"], f"record {number} geometry bank {entry['bank']}, "
                        f"expected {want['bank']}")
        if not entry["status"] & 1:
            nan = [key for key in ("x", "y", "z", "range") if entry[key] != record.QNAN]
            tally.check(not nan, f"record {number} without VALID holds the quiet NaN in its position fields")


def check_resets(tally, model, sim):
    if "reset_violations" in sim:
        tally.check(sim["reset_violations"][0] == 0,
                    f"{sim['reset_violations'][0]} cycles in reset with a port offering or accepting a transfer")
    if len(model.get("segments", [])) > 1:
        resets = sim.get("resets", [0])[0]
        tally.check(resets == len(model["segments"]) - 1, f"{resets} block resets in mid-traffic")
        print(f"measured {sim.get('reset_cycles', [0])[0]} cycles in reset after power-up")
    stall = model["expect"].get("input_stall_min")
    if stall is not None:
        seen = sim.get("longest_input_stall", [0])[0]
        tally.check(seen >= stall, f"input held off for {seen} cycles at most, at least {stall} wanted")
        print(f"measured longest input stall {seen} cycles")


def read_apb_log(path):
    values = {}
    if path.exists():
        for line in path.read_text().splitlines():
            parts = line.split()
            if len(parts) == 2 and parts[1].isdigit():
                values.setdefault(parts[0], []).append(int(parts[1]))
    return values


def check_commits(tally, model, sim, folder):
    # A commit that found both banks in use must be current within T_FIX of the close that freed its bank
    checks = model.get("commit_checks")
    if not checks:
        return
    print("commits that wait for a window", flush=True)
    log = read_apb_log(folder / "apb.log")
    commits = log.get("commit_cycle", [])
    polls = log.get("poll_cycle", [])
    closes = sim.get("close_cycle", [])
    offers = sim.get("first_offer_cycle", [])
    t_fix = int(model.get("t_fix", 20000))
    for entry in checks:
        number = entry["commit"]
        freed_by = entry["freed_by"]
        logged = number < len(commits) and number < len(polls) and freed_by < len(closes)
        tally.check(logged, f"commit {number}, its poll and the close of job {freed_by} are logged")
        if not logged:
            continue
        commit = commits[number]
        poll = polls[number]
        close = closes[freed_by]
        tally.check(commit < close, f"commit {number} written at cycle {commit}, while job {freed_by} still held "
                    f"bank {entry['bank']} until cycle {close}")
        tally.check(poll - close <= t_fix, f"commit {number} current by cycle {poll}, {poll - close} cycles after "
                    f"the close that freed its bank (limit {t_fix})")
        print(f"measured commit {number} written to current within {poll - commit} cycles")
        first = entry.get("first_record")
        if first is not None and first < len(offers):
            print(f"measured commit {number} written to the first record in bank {entry['bank']} "
                  f"{offers[first] - commit} cycles")


def main(argv=None):
    parser = argparse.ArgumentParser(description="Check a simulated case against the model and the truth.")
    parser.add_argument("folder")
    parser.add_argument("--netlist", action="store_true",
                        help="the case ran on the gate netlist, which has no engine trace")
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

    # Set aside the records that a reset cut, and compare the beats taken of each with the model
    cuts = model.get("cuts", [])
    if cuts:
        expected, received = check_cuts(tally, expected, received, cuts, sim)

    # Check the testbench summary
    print("testbench summary", flush=True)
    reported = sim["records"][0]
    tally.check(reported == len(received) // beats, f"testbench counted {reported} records")
    tally.check(sim["mismatches"][0] == 0, f"testbench found {sim['mismatches'][0]} beat mismatches")
    tally.check(sim["apb_errors"][0] == 0, f"testbench found {sim['apb_errors'][0]} APB errors")

    # Compare records bit for bit
    print("records against the model", flush=True)
    tally.check((len(expected) > 0 or not pings) and len(expected) % beats == 0,
                f"{len(expected) // beats} whole records expected")
    tally.check(len(received) % beats == 0, f"{len(received)} beats received, whole records")
    tally.check(len(received) == len(expected),
                f"{len(received) // beats} records received, {len(expected) // beats} expected")
    compare_beats(tally, expected, received)

    # Decode what the block sent
    entries = [record.unpack(received[n * beats:(n + 1) * beats]) for n in range(len(received) // beats)]

    # Check status bits
    print("status", flush=True)
    for number, entry in enumerate(entries):
        want = record_expect(expect, number)
        names = record.status_names(entry["status"])
        if want["status"] is not None:
            tally.check(entry["status"] == record.status_word(want["status"]),
                        f"record {number} status {'|'.join(names) or 'none'}, expected {'|'.join(want['status'])}",
                        kind="status")
        tally.check(entry["sequence"] == expected_sequence(model, number),
                    f"record {number} sequence number {entry['sequence']}")

    # Check arrival times against the truth
    print("arrival times against the synthetic truth", flush=True)
    worst_arrival = 0.0
    arrivals = 0
    for number, entry in enumerate(entries):
        want = record_expect(expect, number)
        ping = nearest_ping(pings, entry)
        if ping is None:
            tally.check(False, f"record {number} code {entry['code']} matches no ping")
            continue
        if want["mask"] is not None:
            tally.check(entry["mask"] == want["mask"],
                        f"record {number} channel mask {entry['mask']:02x}, expected {want['mask']:02x}")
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
        if want["arrival_us"] is None:
            continue
        tally.check(worst <= want["arrival_us"],
                    f"record {number} ping {ping['ping']} worst channel error {worst:.3f} us "
                    f"(limit {want['arrival_us']} us)", kind="arrival_bound")

    # Check fixes against the float64 solve, where the record is expected to hold one
    worst_fix = None
    checked = [number for number in range(len(entries)) if record_expect(expect, number).get("fix_mm") is not None]
    if checked:
        print("fixes against the float64 solve", flush=True)
        worst_fix = 0.0
        for number in checked:
            entry = entries[number]
            limit = float(record_expect(expect, number)["fix_mm"])
            reference = float64_fix(model, entry, number)
            if reference.get("fix") is None or not entry["status"] & 1:
                tally.check(False, f"record {number} has no fix to compare")
                continue
            fix = [solver.bits_to_float(entry[key]) for key in ("x", "y", "z")]
            error_mm = solver.distance_mm(fix, reference["fix"])
            worst_fix = max(worst_fix, error_mm)
            tally.check(error_mm <= limit, f"record {number} fix {error_mm:.3f} mm from float64 (limit {limit} mm)")

    # Check that every ping gave one record
    print("pings against the records", flush=True)
    for ping in pings:
        if ping["ping"] in expect.get("unreported_pings", []):
            continue
        matched = sum(1 for entry in entries if nearest_ping(pings, entry) is ping)
        tally.check(matched == 1, f"ping {ping['ping']} code {ping['code']} reported by {matched} records")

    check_records_extra(tally, model, entries)
    latency.check(tally, folder, model, sim)
    if args.netlist:
        # The engine's write-backs are internal to a unit of the netlist, so no trace can be logged
        print("engine operations against the model", flush=True)
        print("  SKIP  [trace] not compared on the gate netlist, which gives no engine trace; the records are "
              "compared bit for bit", flush=True)
    else:
        trace.check(tally, folder, model)
    check_resets(tally, model, sim)
    check_commits(tally, model, sim, folder)

    # Compare the rms arrival error with the float64 front end
    if "float_reference" in model:
        float_frontend.check(tally, model["float_reference"], entries, pings, nearest_ping, model["channels"])

    print(f"measured worst arrival error {worst_arrival:.3f} us over {arrivals} channel arrivals")
    if worst_fix is not None:
        print(f"measured worst fix error {worst_fix:.3f} mm against float64")
    print(f"{tally.passed} passed, {tally.failed} failed")
    tally.write(folder / "failed_checks.txt")
    return 1 if tally.failed else 0


if __name__ == "__main__":
    sys.exit(main())
