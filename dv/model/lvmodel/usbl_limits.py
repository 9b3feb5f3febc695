# Levee-USBL limits study

import argparse
import concurrent.futures
import contextlib
import copy
import io
import json
import math
import sys

import numpy as np

from . import cases, frontend, signal, usbl_float, usbl_front, usbl_source

SPEED = 1500.0
AMPLITUDE = 1 << 20
START_INDEX = 2000000
CODES = {63: ("kasami63", 3), 255: ("mseq255", 1)}
SPACING = {63: 9000, 255: 24000}
CABLES = [0.0, 1.25, 2.5, 0.75, 3.0, 5.5, 4.125, 2.0]

# Study arrays: a square of four with one element above and one below its centre, 0.099 m across,
# the same square with a centre element for planar mode, and the apex array of the review case
ARRAY_3D = [[0.035, 0.035, 0.0], [-0.035, 0.035, 0.0], [-0.035, -0.035, 0.0], [0.035, -0.035, 0.0],
            [0.0, 0.0, 0.04], [0.0, 0.0, -0.04]]
ARRAY_PLANAR = [[0.035, 0.035, 0.0], [-0.035, 0.035, 0.0], [-0.035, -0.035, 0.0], [0.035, -0.035, 0.0],
                [0.0, 0.0, 0.0]]
ARRAY_APEX = [[0.05, 0.05, 0.0], [-0.05, 0.05, 0.0], [-0.05, -0.05, 0.0], [0.05, -0.05, 0.0], [0.0, 0.0, 0.04]]

MIXER_CARRIERS = [18000.0, 19200.0, 24000.0, 25000.0, 32000.0]
DIRECTIONS = [(0.0, 0.0), (20.0, 30.0), (40.0, 135.0), (60.0, 250.0), (60.0, 10.0), (50.0, 300.0)]


def scaled(elements, aperture):
    current = usbl_source.aperture_of(elements, (1 << len(elements)) - 1)
    return [[v * aperture / current for v in entry] for entry in elements]


def definition(elements, carrier, pings, chips=63, planar=False, waveform="shaped", seed=1, gate_shift=2):
    family, member = CODES[chips]
    return {
        "seed": seed,
        "start_index": START_INDEX,
        "carrier_hz": carrier,
        "sound_speed": SPEED,
        "elements": elements,
        "array": {"mask": (1 << len(elements)) - 1, "planar": planar},
        "cable_delay": CABLES,
        "silent": list(range(len(elements), usbl_source.ELEMENTS)),
        "waveform": waveform,
        "registers": {"w_det": 64, "holdoff": 4 * chips + 64, "gate_shift": gate_shift},
        "codes": [{"slot": 0, "family": family, "member": member}],
        "pings": pings,
    }


def ping_list(chips, count, each=None, **common):
    # Space the pings so each window has closed before the next ping arrives
    out = []
    for number in range(count):
        entry = {"code": 0, "emit": 1000.0 + SPACING[chips] * number + 0.137 * number, "amplitude": AMPLITUDE}
        entry.update(common)
        if each:
            entry.update(each[number])
        out.append(entry)
    return out


def float_case(entry):
    """Synthesize a definition and run the float64 front end, unwrap and solve on it."""
    scene = usbl_source.Scene(entry)
    config = usbl_front.model_config(entry, scene)
    bank = usbl_front.UsblBank(cases.FIRST_BANK, scene.bank())
    view = copy.copy(bank)
    view.window = bank.phase_window
    scene.frame_count = cases.provisional_frames(scene, config, view)
    indices, samples = scene.synthesize()
    truth = scene.truth()
    arrivals = usbl_float.front_arrivals(indices, samples, config, scene.start_index)
    table = usbl_float.ping_arrivals(arrivals, truth, scene.channels)

    # Count an element that took the echo as lost, so every figure is of the direct path
    table = [[None if entry is None or entry["path"] != "direct" else entry for entry in row] for row in table]
    pings = [usbl_float.ping_reference(entries, ping, scene, config, scene.bank())
             for entries, ping in zip(table, truth)]

    # Phase error of every element against the carrier phase of its own arrival
    rate = usbl_float.nco_rate(config)
    start_turn = (config.nco_fword * scene.start_index % (1 << 32)) / 2.0 ** 32
    phase_errors = []
    lost = 0
    for entries, ping, source in zip(table, truth, scene.pings):
        row = []
        for ch, arrival in enumerate(entries):
            if ch in scene.silent:
                continue
            if arrival is None:
                lost += 1
                continue
            expected = source.phase / (2.0 * math.pi) - start_turn - rate * (ping["tau"][ch] + scene.cable_samples(ch))
            row.append(float(usbl_float.wrap_half(arrival["phase"] - expected)))
        phase_errors.append(row)
    return {"pings": pings, "phase_errors": phase_errors, "lost": lost,
            "arrivals": len(truth) * len(scene.heard())}


def worst(values):
    values = [abs(float(value)) for value in values if value is not None and math.isfinite(value)]
    return max(values) if values else math.nan


def fine_errors(ping):
    return [value for ch, value in enumerate(ping["fine_error"]) if (ping["mask"] >> ch) & 1]


# Doppler

def doppler_tasks():
    tasks = []
    for mode, elements in (("3D", ARRAY_3D), ("planar", ARRAY_PLANAR)):
        for carrier in (18000.0, 25000.0, 32000.0):
            for speed in (-4.0, -2.0, -1.0, -0.5, 0.5, 1.0, 2.0, 4.0):
                pings = ping_list(63, len(DIRECTIONS), radial_speed=speed,
                                  each=[{"direction": usbl_source.direction(*angles)} for angles in DIRECTIONS])
                tasks.append((("doppler", mode, carrier, speed, 63),
                              definition(elements, carrier, pings, planar=mode == "planar")))

    # Longer codes turn further over the ping
    for speed in (-1.0, -0.5, -0.25, 0.25, 0.5, 1.0):
        pings = ping_list(255, len(DIRECTIONS), radial_speed=speed,
                          each=[{"direction": usbl_source.direction(*angles)} for angles in DIRECTIONS])
        tasks.append((("doppler", "3D", 25000.0, speed, 255), definition(ARRAY_3D, 25000.0, pings, chips=255)))
    return tasks


def doppler_figures(results):
    rows = {}
    for key, outcome in results:
        if key[0] != "doppler":
            continue
        _, mode, carrier, speed, chips = key
        pings = [ping for ping in outcome["pings"] if ping]
        row = rows.setdefault((chips, mode, carrier, abs(speed)), {
            "chips": chips, "mode": mode, "carrier_hz": carrier, "speed_mps": abs(speed), "direction_deg": 0.0,
            "fine_cycles": 0.0, "slips": 0, "lost": 0, "arrivals": 0})
        row["direction_deg"] = max(row["direction_deg"], worst([ping["direction_error_deg"] for ping in pings]))
        row["fine_cycles"] = max(row["fine_cycles"], worst([v for ping in pings for v in fine_errors(ping)]))
        row["slips"] += sum(ping["slips"] for ping in pings)
        row["lost"] += outcome["lost"]
        row["arrivals"] += outcome["arrivals"]
    return sorted(rows.values(), key=lambda row: (row["chips"], row["mode"], row["carrier_hz"], row["speed_mps"]))


# Code sidelobe on the direct peak

def aperiodic_correlation(chips, lag):
    signs = 1.0 - 2.0 * np.asarray(chips, dtype=float)
    return float(np.dot(signs[lag:], signs[:len(signs) - lag])) / len(signs)


def sidelobe_tasks():
    chips = signal.code_chips(*CODES[63])
    lags = range(2, 40)
    lag = max(lags, key=lambda k: abs(aperiodic_correlation(chips, k)))
    level = abs(aperiodic_correlation(chips, lag))
    tasks = []
    for target in (0.1, 0.25, 0.5):
        gain_db = 20.0 * math.log10(target / level)
        phases = [30.0 * k for k in range(12)]
        pings = ping_list(63, len(phases), direction=usbl_source.direction(30.0, 45.0),
                          each=[{"echo": {"delay_ms": lag * signal.SAMPLES_PER_CHIP / signal.SAMPLE_RATE * 1e3,
                                          "gain_db": gain_db, "phase_deg": phase}} for phase in phases])
        tasks.append((("sidelobe", target, lag, level, gain_db), definition(ARRAY_3D, 24000.0, pings,
                                                                             gate_shift=4)))
    return tasks


def sidelobe_figures(results):
    rows = []
    for key, outcome in results:
        if key[0] != "sidelobe":
            continue
        _, target, lag, level, gain_db = key
        bend = worst([value for row in outcome["phase_errors"] for value in row])
        rows.append({"sidelobe": target, "lag_chips": lag, "code_sidelobe": level, "echo_gain_db": gain_db,
                     "bend_turns": bend, "bound_turns": math.asin(target) / (2.0 * math.pi)})
    return rows


# Echo of the requirements

def echo_tasks():
    tasks = []
    phases = [0.0, 60.0, 120.0, 180.0, 240.0, 300.0]
    for chips in (63, 255):
        for off_axis, azimuth in ((30.0, 20.0), (55.0, 200.0)):
            direct = usbl_source.direction(off_axis, azimuth)
            mirror = [direct[0], direct[1], -direct[2]]
            for name, path in (("same path", direct), ("mirrored", mirror)):
                pings = ping_list(chips, len(phases), direction=direct,
                                  each=[{"echo": {"delay_ms": 8.0, "gain_db": 10.0, "phase_deg": phase,
                                                  "direction": path}} for phase in phases])
                for carrier in (25000.0, 32000.0):
                    tasks.append((("echo", chips, name, off_axis, carrier),
                                  definition(ARRAY_3D, carrier, pings, chips=chips, gate_shift=4)))
    return tasks


def echo_figures(results):
    rows = {}
    for key, outcome in results:
        if key[0] != "echo":
            continue
        _, chips, name, _, carrier = key
        pings = [ping for ping in outcome["pings"] if ping]
        row = rows.setdefault((chips, name, carrier), {"chips": chips, "echo_path": name, "carrier_hz": carrier,
                                                       "phase_turns": 0.0, "fine_cycles": 0.0,
                                                       "direction_deg": 0.0, "slips": 0, "lost": 0,
                                                       "arrivals": 0})
        row["phase_turns"] = max(row["phase_turns"], worst([v for r in outcome["phase_errors"] for v in r]))
        row["fine_cycles"] = max(row["fine_cycles"], worst([v for ping in pings for v in fine_errors(ping)]))
        row["direction_deg"] = max(row["direction_deg"], worst([ping["direction_error_deg"] for ping in pings]))
        row["slips"] += sum(ping["slips"] for ping in pings)
        row["lost"] += outcome["lost"]
        row["arrivals"] += outcome["arrivals"]
    return list(rows.values())


# Hard-switched ping

def switched_tasks():
    tasks = []
    for edge_deg in (0.0, 45.0, 90.0):
        for group in range(8):
            fractions = [group * 8 + k for k in range(8)]
            pings = ping_list(63, 8, direction=usbl_source.direction(40.0, 60.0 + 10.0 * group),
                              phase=math.radians(edge_deg))
            for entry, fraction in zip(pings, fractions):
                entry["emit"] = 1000.0 + SPACING[63] * fractions.index(fraction) + 8.0 * fraction / 64.0
            tasks.append((("switched", edge_deg, group), definition(ARRAY_3D, 18000.0, pings,
                                                                    waveform="switched")))
    return tasks


def switched_figures(results):
    rows = {}
    for key, outcome in results:
        if key[0] != "switched":
            continue
        edge = key[1]
        pings = [ping for ping in outcome["pings"] if ping]
        row = rows.setdefault(edge, {"edge_phase_deg": edge, "phase_turns": 0.0, "fine_cycles": 0.0,
                                     "direction_deg": 0.0, "slips": 0})
        row["phase_turns"] = max(row["phase_turns"], worst([v for r in outcome["phase_errors"] for v in r]))
        row["fine_cycles"] = max(row["fine_cycles"], worst([v for ping in pings for v in fine_errors(ping)]))
        row["direction_deg"] = max(row["direction_deg"], worst([ping["direction_error_deg"] for ping in pings]))
        row["slips"] += sum(ping["slips"] for ping in pings)
    return list(rows.values())


# Rounding of the mixer, in the bit-exact model

def mixer_task(carrier):
    pings = ping_list(63, 16, each=[{"direction": usbl_source.direction(10.0 + 3.0 * k, 23.0 * k)}
                                    for k in range(16)])
    for number, entry in enumerate(pings):
        entry["emit"] = 1000.0 + SPACING[63] * number + 8.0 * (4 * number + 1) / 64.0
    entry = definition(ARRAY_3D, carrier, pings)
    with contextlib.redirect_stdout(io.StringIO()):
        result = usbl_front.model_case(entry)
    truth = result["scene"].truth()
    worst = 0.0
    for job in result["jobs"]:
        start = result["scene"].start_index
        seen = frontend.signed((job["t_ref"] >> 12) - start, 48) + (job["t_ref"] & 0xFFF) / 4096.0
        ping = min(truth, key=lambda item: abs(item["from_start"][job["ref_ch"]] - seen))
        exact = usbl_source.true_fine(ping, job["ref_ch"], carrier)
        for ch in range(len(exact)):
            if (job["mask"] >> ch) & 1:
                worst = max(worst, abs(usbl_front.fine_cycles(job["fine"][ch]) - exact[ch]))
    return {"carrier_hz": carrier, "nco_fword": result["config"].nco_fword, "jobs": len(result["jobs"]),
            "pings": len(truth), "fine_cycles": worst}


# Near source, from exact delays

def near_figures():
    rows = []
    carrier = 25000.0
    rate = carrier / signal.SAMPLE_RATE
    for aperture in (0.3, 0.5):
        elements = np.array(scaled(ARRAY_3D, aperture))
        mask = (1 << len(elements)) - 1
        for source_range in (2.0, 5.0, 10.0, 20.0, 50.0):
            direction_error = 0.0
            rho = 0.0
            for off_axis in (0.0, 15.0, 30.0, 45.0, 60.0):
                for azimuth in range(0, 360, 45):
                    u = np.array(usbl_source.direction(off_axis, azimuth))
                    source = source_range * u
                    delay = (np.linalg.norm(elements - source, axis=1) - source_range) / SPEED
                    reference = int(np.argmin(delay))
                    fine = list(carrier * (delay - delay[reference]))
                    solved = usbl_float.solve(fine, mask, elements.tolist(), SPEED, rate)
                    direction_error = max(direction_error, usbl_float.angle_deg(solved["u"], u))
                    rho = max(rho, solved["rho"])
            rows.append({"aperture_m": aperture, "range_m": source_range, "direction_deg": direction_error,
                         "rho_cycles": rho})
    return rows


# Slipped integer

def leverage(elements, mask):
    chosen = [ch for ch in range(len(elements)) if (mask >> ch) & 1]
    b = np.asarray([elements[ch] for ch in chosen], dtype=float)
    db = b - b.mean(axis=0)
    inverse = np.linalg.inv(db.T @ db)
    return {ch: float(1.0 / len(chosen) + db[k] @ inverse @ db[k]) for k, ch in enumerate(chosen)}


def slip_figures():
    rows = []
    cases_ = (("apex", ARRAY_APEX, 32000.0, (54.0, 0.0)), ("study 3D", ARRAY_3D, 32000.0, (54.0, 0.0)))
    for name, elements, carrier, angles in cases_:
        rate = carrier / signal.SAMPLE_RATE
        mask = (1 << len(elements)) - 1
        u = np.array(usbl_source.direction(*angles))
        delay = -(np.asarray(elements) @ u) / SPEED
        reference = int(np.argmin(delay))
        exact = carrier * (delay - delay[reference])
        hat = leverage(elements, mask)
        for ch in range(len(elements)):
            if ch == reference:
                continue
            fine = list(exact)
            fine[ch] += 1.0
            solved = usbl_float.solve(fine, mask, elements, SPEED, rate)

            # Compare with the residual of the unnormalized least-squares solution
            b = np.asarray(elements) - np.mean(elements, axis=0)
            r = SPEED / carrier * (np.asarray(fine) - np.mean(fine))
            fitted = (r + b @ np.asarray(solved["v"])) / (SPEED / carrier)
            rows.append({"array": name, "element": ch, "leverage": hat[ch],
                         "direction_deg": usbl_float.angle_deg(solved["u"], u), "rho_cycles": solved["rho"],
                         "norm_error": abs(solved["norm"] - 1.0),
                         "rho_least_squares": float(np.sqrt(np.mean(fitted ** 2))),
                         "rho_predicted": math.sqrt(max(0.0, 1.0 - hat[ch]) / len(elements))})
    return rows


def run_task(task):
    key, entry = task
    return key, float_case(entry)


def table(title, rows, columns):
    print(title, flush=True)
    print("  " + "  ".join(f"{name:>14s}" for name in columns))
    for row in rows:
        cells = []
        for name in columns:
            value = row[name]
            cells.append(f"{value:14.6g}" if isinstance(value, float) else f"{str(value):>14s}")
        print("  " + "  ".join(cells), flush=True)


def main(argv=None):
    parser = argparse.ArgumentParser(description="Float64 study of the Levee-USBL limits.")
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--out", help="write the figures as JSON")
    args = parser.parse_args(argv)

    tasks = doppler_tasks() + sidelobe_tasks() + echo_tasks() + switched_tasks()
    print(f"running {len(tasks)} float64 scenes on {args.jobs} workers", flush=True)
    results = []
    with concurrent.futures.ProcessPoolExecutor(max_workers=args.jobs) as pool:
        for number, outcome in enumerate(pool.map(run_task, tasks), 1):
            results.append(outcome)
            if number % 10 == 0 or number == len(tasks):
                print(f"  {number} of {len(tasks)} scenes done", flush=True)

    print("running the bit-exact model at five carriers", flush=True)
    with concurrent.futures.ProcessPoolExecutor(max_workers=args.jobs) as pool:
        mixer = list(pool.map(mixer_task, MIXER_CARRIERS))

    figures = {
        "mixer": mixer,
        "doppler": doppler_figures(results),
        "sidelobe": sidelobe_figures(results),
        "echo": echo_figures(results),
        "switched": switched_figures(results),
        "near": near_figures(),
        "slip": slip_figures(),
    }
    table("Bit-exact F against the truth, noise-free, 16 pings", figures["mixer"],
          ["carrier_hz", "nco_fword", "jobs", "pings", "fine_cycles"])
    table("Radial speed, worst over six directions and both signs", figures["doppler"],
          ["chips", "mode", "carrier_hz", "speed_mps", "direction_deg", "fine_cycles", "slips", "lost", "arrivals"])
    table("Code sidelobe on the direct peak, 63 chips, twelve echo phases", figures["sidelobe"],
          ["sidelobe", "lag_chips", "echo_gain_db", "bend_turns", "bound_turns"])
    table("Echo 10 dB stronger, 8 ms later, worst over six echo phases and two directions", figures["echo"],
          ["chips", "echo_path", "carrier_hz", "phase_turns", "fine_cycles", "direction_deg", "slips", "lost",
           "arrivals"])
    table("Hard-switched ping at 18 kHz, 64 fractional delays", figures["switched"],
          ["edge_phase_deg", "phase_turns", "fine_cycles", "direction_deg", "slips"])
    table("Near source, worst over 40 directions within 60 degrees", figures["near"],
          ["aperture_m", "range_m", "direction_deg", "rho_cycles"])
    table("One-cycle slip, source 54 degrees off the axis, 32 kHz", figures["slip"],
          ["array", "element", "leverage", "direction_deg", "rho_cycles", "rho_least_squares", "rho_predicted",
           "norm_error"])
    if args.out:
        with open(args.out, "w") as handle:
            json.dump(figures, handle, indent=1)
        print(f"wrote {args.out}", flush=True)
    return 0


if __name__ == "__main__":
    sys.exit(main())
