# Levee-USBL model self-test

import sys

import numpy as np

from . import assoc, frontend, selftest, usbl_float, usbl_front, usbl_source

# The table of the Carrier phase section, typed in from the specification
SPEC_TABLE = [131072, 77376, 40884, 20753, 10417, 5213, 2607, 1304, 652, 326, 163, 81, 41, 20, 10, 5]
CORDIC_LIMIT_LSB = 2.0
FINE_LIMIT = 0.001
ARRAY = [[0.035, 0.035, 0.0], [-0.035, 0.035, 0.0], [-0.035, -0.035, 0.0], [0.035, -0.035, 0.0],
         [0.0, 0.0, 0.04], [0.0, 0.0, -0.04]]
TRIMS = [0.1, -0.2, 0.05, 0.0, 0.3, -0.45]


def scene_definition(carrier, start_index=1000000, trims=TRIMS, count=3):
    pings = [{"code": 0, "emit": 1000.0 + 9000.0 * k + 0.29 * k, "amplitude": 1 << 20,
              "direction": usbl_source.direction(15.0 + 20.0 * k, 70.0 * k)} for k in range(count)]
    return {
        "seed": 7, "start_index": start_index, "carrier_hz": carrier, "sound_speed": 1500.0,
        "elements": ARRAY, "phase_trim": trims, "silent": [6, 7],
        "cable_delay": [0.0, 1.25, 2.5, 0.75, 3.0, 5.5, 0.0, 0.0],
        "registers": {"w_det": 64, "holdoff": 316, "gate_shift": 2},
        "codes": [{"slot": 0, "family": "kasami63", "member": 3}],
        "pings": pings,
    }


def test_cordic(tally):
    print("CORDIC")
    tally.check(usbl_front.cordic_table() == SPEC_TABLE, "arctangent table from the formula equals the specification's")
    rng = np.random.default_rng(3)
    count = 200000
    i = rng.integers(-(1 << 34), 1 << 34, count) >> rng.integers(0, 35, count)
    q = rng.integers(-(1 << 34), 1 << 34, count) >> rng.integers(0, 35, count)
    corners = np.array([[-1, 0], [0, -1], [-1, -1], [1, 0], [-(1 << 34), 0], [(1 << 34) - 1, -(1 << 34)]])
    i = np.concatenate([i, corners[:, 0]])
    q = np.concatenate([q, corners[:, 1]])
    phase = usbl_front.cordic_phase(i, q)
    exact = np.mod(np.arctan2(q.astype(float), i.astype(float)) / (2.0 * np.pi), 1.0) * 65536.0
    error = (phase - exact + 32768.0) % 65536.0 - 32768.0
    keep = (i != 0) | (q != 0)
    worst = float(np.max(np.abs(error[keep])))
    tally.check(worst <= CORDIC_LIMIT_LSB, f"{int(keep.sum())} pairs within {worst:.3f} LSB of atan2")
    tally.check(int(usbl_front.cordic_phase(np.array([0]), np.array([0]))[0]) == 0, "I = Q = 0 gives phase 0")


def test_window(tally):
    print("phase-build association window")
    cases = [(0, 2), (15, 17), (16, 19), (64, 70), ((1 << 20) - 1, 1114112)]
    tally.check(all(assoc.phase_window(w) == want for w, want in cases),
                "Wp = W + (W >> 4) + 2 at W = 0, 15, 16, 64 and 2**20 - 1")


def fine_errors(result, reference):
    worst_exact = 0.0
    worst_float = 0.0
    margins = 0
    for job, entry in zip(result["jobs"], reference):
        fine = np.array([usbl_front.fine_cycles(v) for v in job["fine"]])
        exact = np.array(usbl_source.true_fine(entry_truth(result, job), job["ref_ch"], result["scene"].carrier_hz))
        taking = [ch for ch in range(len(fine)) if (job["mask"] >> ch) & 1]
        worst_exact = max(worst_exact, float(np.max(np.abs(fine[taking] - exact[taking]))))
        worst_float = max(worst_float, max(abs(entry["fine_error"][ch]) for ch in taking))
        margins += bool(job["margin"])
    return worst_exact, worst_float, margins


def entry_truth(result, job):
    # Find the ping whose reference arrival lies nearest the job's reference tag
    truth = result["scene"].truth()
    start = result["scene"].start_index
    seen = frontend.signed((job["t_ref"] >> 12) - start, 48) + (job["t_ref"] & 0xFFF) / 4096.0
    return min(truth, key=lambda entry: abs(entry["from_start"][job["ref_ch"]] - seen))


def test_plane_wave(tally):
    print("plane wave through the bit-exact and float64 models")
    for carrier, start in ((18000.0, 1000000), (32000.0, (1 << 48) - 5000)):
        definition = scene_definition(carrier, start)
        result = usbl_front.model_case(definition)
        reference = usbl_float.reference(result)
        worst_exact, worst_float, margins = fine_errors(result, reference)
        tally.check(len(result["jobs"]) == 3 and all(job["mask"] == 0x3F for job in result["jobs"]),
                    f"{carrier / 1000:g} kHz from index {start}: three jobs with all six elements")
        tally.check(worst_exact <= FINE_LIMIT and margins == 0,
                    f"bit-exact F within {worst_exact:.6f} cycle of the truth, {margins} MARGIN")
        directions = [entry["direction_error_deg"] for entry in reference]
        tally.check(worst_float <= 1e-4 and max(directions) <= 1e-4,
                    f"float64 F within {worst_float:.2e} cycle, direction within {max(directions):.2e} degree")


def test_trim_sign(tally):
    print("PHASE_TRIM sign")
    definition = scene_definition(25000.0, count=1)
    result = usbl_front.model_case(definition)
    job = result["jobs"][0]
    bank = result["bank"]

    # Unwrap again without the trims, so each element keeps its phase error of -trim
    plain = usbl_front.unwrap(job, bank.mask, [0] * 8, result["config"].nco_fword, result["config"].cable,
                              usbl_front.MARGIN_LIMIT_DEFAULT)
    reference = job["ref_ch"]
    shifts = []
    for ch in range(6):
        if ch == reference:
            continue
        want = ((bank.trim[ch] - bank.trim[reference]) * 16 + (1 << 19)) % (1 << 20) - (1 << 19)
        seen = ((plain["fine"][ch] - job["fine"][ch]) + (1 << 19)) % (1 << 20) - (1 << 19)
        shifts.append(seen - want)
    tally.check(max(abs(value) for value in shifts) == 0,
                "without PHASE_TRIM, F moves by trim_i - trim_ref, so writing the scene's trims removes the error")


def main(argv=None):
    tally = selftest.Tally()
    test_cordic(tally)
    test_window(tally)
    test_plane_wave(tally)
    test_trim_sign(tally)
    print(f"{tally.passed} passed, {tally.failed} failed")
    return 1 if tally.failed else 0


if __name__ == "__main__":
    sys.exit(main())
