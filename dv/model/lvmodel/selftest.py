# Model self-test

import argparse
import sys

import numpy as np

from . import assoc, bias, cases, frontend, record, signal, solver

BIAS_LIMIT_US = 1.0
FIELD = [[30.0, 25.0, 4.0], [170.0, 20.0, 9.5], [185.0, 150.0, 3.0], [35.0, 170.0, 12.0],
         [100.0, 5.0, 6.5], [195.0, 90.0, 14.0], [5.0, 95.0, 8.0], [110.0, 195.0, 2.5]]


class Tally:
    def __init__(self):
        self.passed = 0
        self.failed = 0

    def check(self, ok, text):
        self.passed += bool(ok)
        self.failed += not ok
        print(f"  {'ok  ' if ok else 'FAIL'}  {text}", flush=True)


def test_codes(tally):
    print("codes")
    kasami = signal.kasami_small_set()
    gold = signal.gold_set(8)
    for family, codes, allowed in (("Kasami 63", kasami, {-9, -1, 7}), ("Gold 511", gold, {-33, -1, 31})):
        values = set()
        for first in range(len(codes)):
            for second in range(len(codes)):
                correlation = signal.periodic_correlation(codes[first], codes[second])
                values |= set((correlation[1:] if first == second else correlation).tolist())
        tally.check(values <= allowed, f"{family}: {len(codes)} codes, off-peak correlations {sorted(values)}")


def test_tables(tally):
    print("DDC tables")
    generator = frontend.load_generator()
    tally.check(list(frontend.quarter_sine()) == list(generator.quarter_sine()),
                "quarter sine from the formula equals the generator's")
    coefficients = frontend.ddc_coefficients()
    tally.check(int(coefficients.sum()) == 1 << 17 and np.array_equal(coefficients, coefficients[::-1]),
                "63 symmetric coefficients summing to 2**17")


def test_tone(tally):
    print("DDC tone response")
    frames = 4000
    carrier = 25000.0
    offset = 1000.0
    amplitude = 1 << 20
    n = np.arange(frames)
    tone = np.rint(amplitude * np.cos(2 * np.pi * (carrier + offset) * n / signal.SAMPLE_RATE)).astype(np.int64)
    samples = np.repeat(tone[:, None], 8, axis=1)
    config = frontend.Config()
    config.nco_fword = int(round(carrier / signal.SAMPLE_RATE * 2**32))
    ingest = frontend.Ingest(list(range(frames)), samples, config)
    ddc = frontend.Ddc(ingest, config)
    settled = np.arange(frames) >= 200
    magnitude = np.hypot(ddc.i[settled], ddc.q[settled])
    expected = amplitude / 2 * frontend.SINE_AMPLITUDE / 32768
    gain_error = abs(magnitude.mean() / expected - 1.0)
    ripple_db = 20 * np.log10((magnitude.max() - magnitude.min()) / magnitude.mean())
    tally.check(gain_error < 2e-3, f"1 kHz offset tone at {magnitude.mean():.1f} LSB, gain error {gain_error:.2e}")
    tally.check(ripple_db < -60.0, f"magnitude ripple {ripple_db:.1f} dB, image and leakage below 60 dB")
    phase = np.unwrap(np.arctan2(ddc.q[settled], ddc.i[settled]))
    positions = np.nonzero(settled)[0]
    slope = np.polyfit(positions, phase, 1)[0] * signal.SAMPLE_RATE / (2 * np.pi)
    tally.check(abs(slope - offset) < 1.0, f"baseband tone at {slope:.2f} Hz")


def single_ping(emit, member=1):
    definition = {
        "seed": 3, "carrier_hz": 25000.0, "sound_speed": 1500.0, "aperture": 10.0,
        "hydrophones": [[0.0, 0.0, 0.0]] * 8, "cable_delay": [0.0] * 8, "start_index": 0, "frames": 9000,
        "codes": [{"slot": 0, "family": "kasami63", "member": member}],
        "pings": [{"code": 0, "emit": emit, "target": [0.0, 0.0, 0.0], "amplitude": 1 << 20, "phase": 1.1}],
    }
    scene = signal.Scene(definition)
    indices, samples = scene.synthesize()
    config = frontend.Config()
    config.nco_fword = int(round(25000.0 / signal.SAMPLE_RATE * 2**32))
    config.code_len[0] = 63
    config.chips = [scene.codes[0]] + [np.zeros(0, dtype=np.uint8)] * 7
    config.w_det = 64
    config.holdoff = 316
    config.floor_mant = 1
    config.floor_exp = 40
    config.code_en = 1
    return scene, frontend.FrontEnd(indices, samples, config)


def test_peak(tally):
    print("correlation peak")
    # Put the arrival on the correlator tag grid of channel 0
    emit = 3000.0 + (-(32 * 63 - 4 + 31)) % 8
    scene, front = single_ping(emit)
    truth = scene.arrivals(scene.pings[0])
    worst_peak = 0.0
    for ch in range(8):
        take = np.nonzero(front.ddc.channel == ch)[0]
        power = front.corr.ci[0, take].astype(float) ** 2 + front.corr.cq[0, take].astype(float) ** 2
        best = take[int(np.argmax(power))]
        worst_peak = max(worst_peak, abs(front.corr_tag(best, 0) / frontend.FRAC - truth[ch]))
    tally.check(worst_peak <= 4.0, f"largest power within {worst_peak:.3f} input samples of the truth on every channel")
    errors = {}
    for message in front.messages():
        if message["kind"] == "arrival":
            errors[message["ch"]] = (message["tag"] / frontend.FRAC - truth[message["ch"]]) / signal.SAMPLE_RATE * 1e6
    tally.check(len(errors) == 8, f"{len(errors)} channels give one arrival each")
    tally.check(abs(errors.get(0, 99.0)) < 0.05, f"arrival on the tag grid {errors.get(0, float('nan')):+.3f} us from truth")


def test_bias(tally, steps):
    print("arrival bias over the decimation period")
    table = frontend.bias_table()
    tally.check(len(table) == frontend.BIAS_ENTRIES, f"{len(table)} correction entries read from the detector table")

    # Measure without and with the table
    for corrected in (False, True):
        points = bias.measure(steps, corrected=corrected)
        error_us = np.abs(points[:, 1]) / signal.SAMPLE_RATE * 1e6
        state = "corrected" if corrected else "uncorrected"
        tally.check(len(points) == 8 * steps, f"{len(points)} fractional delays detected, {state}")
        print(f"  measured noise-free {state} bias {error_us.max():.3f} us peak, "
              f"{np.sqrt(np.mean(error_us**2)):.3f} us rms")
    tally.check(error_us.max() <= BIAS_LIMIT_US, f"corrected bias within {BIAS_LIMIT_US} us")

    # Apply the correction rule to single values
    detector = frontend.Detector(0, 0, 63, table)
    probes = [0, 1, -1, 15, 16, -16, 700, -700, 2047, 2048, -2048]
    wanted = [delta - int(np.sign(delta)) * table[abs(delta) >> frontend.BIAS_SHIFT] for delta in probes]
    tally.check([detector.correct(delta) for delta in probes] == wanted,
                "corrected delta is delta - sign(delta) * B[|delta| >> 4]")


def test_holdoff(tally):
    print("detector holdoff")
    config = frontend.Config()
    config.alpha = 0
    config.gate_shift = 32
    config.w_det = 20
    config.holdoff = 37
    length = 5
    detector = frontend.Detector(0, 0, length)
    detector.reset(config.epoch)
    run_len = 32 * length + 310

    # Feed a flat power that crosses whenever the detector is idle and armed
    opened = []
    closed = None
    for update in range(400):
        before = detector.mode
        detector.update(100, 0, 0, run_len, config)
        if detector.mode == frontend.WINDOW and before != frontend.WINDOW:
            opened.append(update)
        if before == frontend.WINDOW and detector.mode == frontend.HOLDOFF and closed is None:
            closed = update
    window = 4 * length + config.w_det
    tally.check(opened[:1] == [frontend.CFAR_CELLS], f"first window opens on update {opened[:1]}, once armed")
    tally.check(closed == opened[0] + window, f"window closes {window} updates after it opened")
    tally.check(len(opened) > 1 and opened[1] == closed + config.holdoff + 1,
                f"next window opens {opened[1] - closed if len(opened) > 1 else None} updates after the close, "
                f"HOLDOFF {config.holdoff}")


def association_rules_setup():
    config = frontend.Config()
    config.code_len[0] = 7
    config.w_det = 24
    config.code_en = 1
    return assoc.Association(config, assoc.Bank(1, [[0, 0, 0]] * 8, 10 << 16, 1500 << 16))


def gap_marker(gap_lo, gap_hi, time):
    return {"kind": "marker", "disc": True, "gap_lo": gap_lo * frontend.FRAC % frontend.TAG_MOD,
            "gap_hi": gap_hi * frontend.FRAC % frontend.TAG_MOD, "time": time * frontend.FRAC % frontend.TAG_MOD,
            "position": 0}


def test_association_rules(tally):
    print("association gap test and enable count")
    longest = (1 << 47) - 1
    start = 1 << 40

    # Open a window 300 and 700 samples after a gap of 2**47 - 1 samples
    for delay, want in ((300, True), (700, False)):
        unit = association_rules_setup()
        window = assoc.Window(0, (start + longest + delay) * frontend.FRAC, unit.bank)
        overlap = unit.overlaps(window, start * frontend.FRAC, (start + longest) * frontend.FRAC)
        tally.check(overlap == want, f"window {delay} samples after the longest gap overlaps it: {overlap}")

    # Close a window by the second of two such gaps, which wraps the tag past t_a
    unit = association_rules_setup()
    t_a = start * frontend.FRAC
    unit.on_arrival({"kind": "arrival", "code": 0, "ch": 0, "tag": t_a, "epoch": 1, "count": 0, "cut": False,
                     "overflow": False})
    unit.on_marker(gap_marker(start + 2000, start + 2000 + longest, start + 2000))
    unit.on_marker(gap_marker(start + 2000 + longest, start + 2000 + 2 * longest, start + 2000 + longest))
    jobs = unit.jobs
    tally.check(len(jobs) == 1 and not jobs[0]["gap"],
                f"the closing marker of the second gap gives {len(jobs)} jobs, GAP {jobs[0]['gap'] if jobs else None}")

    # Drop an arrival that carries an old enable count
    unit = association_rules_setup()
    unit.counts[0] = 1
    unit.on_arrival({"kind": "arrival", "code": 0, "ch": 0, "tag": t_a, "epoch": 1, "count": 0, "cut": False,
                     "overflow": False})
    tally.check(unit.arr_dropped == 1 and not unit.windows, "an arrival with an old enable count is dropped")


def test_engine_rules(tally):
    print("floating-point engine rules")
    document = solver.operation_list()
    last = {}
    closest = None
    for entry in sorted(document["cycles"], key=lambda item: item["cycle"]):
        main = entry.get("main")
        if not main or main["op"] != "CMP":
            continue
        if main["sticky"] and main["pred"] in last:
            spacing = entry["cycle"] - last[main["pred"]]
            closest = spacing if closest is None else min(closest, spacing)
        last[main["pred"]] = entry["cycle"]
    tally.check(closest is not None and closest >= solver.MAIN_LATENCY,
                f"sticky CMP at least {closest} cycles after the previous CMP of its predicate")

    # Check that arithmetic NaN results are the canonical quiet NaN
    engine = solver.Fpe()
    engine.regs[1:5] = [0x00000000, 0xBF800000, 0xFFC01234, 0x7F800001]
    operations = [("FMA", 3, 1, 1), ("ADD", 4, 1, 0), ("MUL", 1, 3, 0), ("FMA", 1, 3, 4)]
    for number, (name, a, b, c) in enumerate(operations):
        engine.main({"op": name, "src_a": a, "src_b": b, "src_c": c, "neg_a": 0, "neg_c": 0,
                     "dst": 10 + number}, 0)
    engine.long({"op": "DIV", "src_a": 1, "src_b": 1, "dst": 20})
    engine.advance(solver.LONG_LATENCY)
    engine.long({"op": "SQRT", "src_a": 2, "dst": 21})
    engine.advance(2 * solver.LONG_LATENCY)
    results = engine.regs[10:14] + engine.regs[20:22]
    tally.check(all(value == record.QNAN for value in results),
                f"NaN results {' '.join(f'{value:08x}' for value in results)}")


def exact_job(target, ref, mask=0xFF, speed=1490.5):
    geom = [[signal.quantize_coordinate(v) for v in h] for h in FIELD]
    positions = np.array(geom, dtype=float) / 4096.0
    speed_reg = int(round(speed * 65536))
    bank = assoc.Bank(1, geom, 205 << 16, speed_reg)
    distance = np.linalg.norm(positions - np.asarray(target), axis=1)
    diffs = [0] * 8
    for ch in range(8):
        if (mask >> ch) & 1:
            diffs[ch] = int(round((distance[ch] - distance[ref]) * 2**20))
    job = {"ref_ch": ref, "mask": mask, "count": bin(mask).count("1"), "range_diff": diffs}
    return job, bank, positions


def test_solver(tally):
    print("solver")
    targets = [[92.5, 108.25, 7.5], [61.0, 72.5, 10.0], [150.0, 40.0, 3.5], [40.0, 150.0, 13.0], [100.0, 100.0, 25.0]]
    worst_exact = 0.0
    worst_binary = 0.0
    for target in targets:
        for ref in (0, 5):
            job, bank, positions = exact_job(target, ref)
            exact = np.linalg.norm(positions - np.asarray(target), axis=1)
            reference = solver.reference_solve(positions, 0xFF, ref, exact - exact[ref])
            worst_exact = max(worst_exact, solver.distance_mm(reference["fix"], target))
            quantized = solver.reference_solve(positions, 0xFF, ref, np.array(job["range_diff"]) / 2.0**20)
            solved = solver.solve_binary32(job, bank)
            fix = [solver.bits_to_float(solved[key]) for key in ("x", "y", "z")]
            worst_binary = max(worst_binary, solver.distance_mm(fix, quantized["fix"]))
            tally.check(not solved["flags"], f"target {target} reference {ref}: flags {solved['flags'] or 'none'}")
    tally.check(worst_exact < 1e-3, f"float64 on exact range differences recovers the target to {worst_exact * 1000:.4f} um")
    tally.check(worst_binary < 5.0, f"binary32 program within {worst_binary:.3f} mm of float64")

    # Solve with five and with four arrivals
    for mask in (0x1F, 0x0F):
        job, bank, positions = exact_job(targets[0], 0, mask=mask)
        job.update(code=0, bank=1, t_ref=0, dt=[0] * 8, gap=False, aborted=False, duplicate=False,
                   few=job["count"] < 5, overflow=False)
        entry = solver.build_record(job, bank)
        names = record.status_names(entry["status"])
        valid = job["count"] >= 5
        tally.check(("VALID" in names) == valid and ("FEW" in names) != valid and (valid or entry["x"] == record.QNAN),
                    f"{job['count']} arrivals give {'|'.join(names)}")


def test_record(tally):
    print("record layout")
    entry = {"status": 0x201, "count": 8, "code": 5, "bank": 1, "ref_ch": 6, "mask": 0xFF,
             "t_ref": (1 << 60) - 12345, "x": 0x42B9008C, "y": 0xC2D87F96, "z": 0x40EF6099, "range": 0x42A8FF1F,
             "dt": [-4096, 0, 1, 2**31 - 1, -(2**31), 17, 99, -1]}
    beats = record.pack(entry, 7)
    back = record.unpack(beats)
    same = all(back[key] == entry[key] for key in entry) and back["sequence"] == 7
    tally.check(same, "pack and unpack agree on every field")
    tally.check(beats[0] == 0x00000007_FF6D8201, f"beat 0 is {beats[0]:016x}")
    tally.check(beats[1] == (1 << 60) - 12345 and beats[4] == 0x00000000_FFFFF000, "beats 1 and 4 hold the tag and dt")


def case_figures(tally, names):
    for name in names:
        print(f"case {name} from the model alone")
        result = cases.model_case(cases.load_definition(name))
        errors = np.abs(cases.arrival_errors(result["messages"], result["scene"].truth()))
        worst_fix = 0.0
        for job in result["jobs"]:
            entry = solver.build_record(job, result["bank"])
            fix = [solver.bits_to_float(entry[key]) for key in ("x", "y", "z")]
            worst_fix = max(worst_fix, solver.distance_mm(fix, entry["float64"][:3]))
        tally.check(len(result["jobs"]) == len(result["scene"].pings),
                    f"{len(result['jobs'])} records for {len(result['scene'].pings)} pings")
        banks = {job["bank"] for job in result["jobs"]}
        tally.check(banks == {cases.FIRST_BANK}, f"windows after the first commit use bank {sorted(banks)}")
        print(f"  measured worst arrival error {errors.max():.3f} us over {len(errors)} arrivals")
        print(f"  measured worst fix error {worst_fix:.4f} mm against float64")
        if result["scene"].definition.get("fraction_sweep"):
            fractions = np.sort(np.array(result["scene"].sweep_fractions()) * 64)
            spread = np.abs(fractions - np.arange(len(fractions))).max()
            tally.check(len(fractions) == 64 and spread < 1e-2, f"64 fractions k/64, largest offset {spread:.4f} / 64")


def main(argv=None):
    parser = argparse.ArgumentParser(description="Self-test of the reference model.")
    parser.add_argument("--bias-steps", type=int, default=8, help="delays per input sample in the bias sweep")
    parser.add_argument("--cases", nargs="*", default=["ping_63", "sweep_63"], help="cases to model")
    args = parser.parse_args(argv)
    tally = Tally()
    test_codes(tally)
    test_tables(tally)
    test_tone(tally)
    test_peak(tally)
    test_bias(tally, args.bias_steps)
    test_holdoff(tally)
    test_association_rules(tally)
    test_engine_rules(tally)
    test_solver(tally)
    test_record(tally)
    case_figures(tally, args.cases)
    print(f"{tally.passed} passed, {tally.failed} failed")
    return 1 if tally.failed else 0


if __name__ == "__main__":
    sys.exit(main())
