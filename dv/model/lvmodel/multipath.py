# Multipath study in the float64 front end

import argparse
import concurrent.futures
import copy
import sys

import numpy as np

from . import assoc, cases, float_frontend, signal

# Each code length takes the carrier, code, geometry and registers of its own multipath case
STUDY_CASES = [(63, "multipath"), (127, "multipath_127"), (255, "multipath_255"), (511, "multipath_511")]
ECHO_DELAY_MS = 8.0
ECHO_GAIN_DB = 10.0
ARRIVAL_BOUND_US = 2.0


def echo_definition(name, offset, phase_deg):
    # Move the echo by offset input samples from 8 ms and turn its carrier by phase_deg
    definition = copy.deepcopy(cases.load_definition(name))
    delay_ms = ECHO_DELAY_MS + offset / signal.SAMPLE_RATE * 1e3
    for ping in definition["pings"]:
        ping["echo"] = {"delay_ms": delay_ms, "gain_db": ECHO_GAIN_DB, "phase_deg": phase_deg}
    return definition


def time_ping(task):
    """First arrival of every channel against the direct path, as (channel, error in us, path, level of the
    reported peak in dB below the highest of its window)."""
    name, offset, phase_deg = task
    definition = echo_definition(name, offset, phase_deg)
    scene = signal.Scene(definition)
    config = cases.make_config(definition, scene)
    bank = assoc.Bank(cases.FIRST_BANK, scene.geom, scene.aperture_reg, scene.sound_speed_reg)
    scene.frame_count = cases.provisional_frames(scene, config, bank)
    indices, samples = scene.synthesize()
    front = float_frontend.FloatFrontEnd(indices, samples, config, scene.start_index)

    # Keep the earliest arrival of each channel, which association would take
    first = {}
    for arrival in front.arrivals():
        first.setdefault(arrival["ch"], arrival)

    # Call an arrival direct or echo by the nearer of the two paths
    truth = scene.truth()[0]["arrival"]
    lag = definition["pings"][0]["echo"]["delay_ms"] * 1e-3 * signal.SAMPLE_RATE
    rows = []
    for ch in range(scene.channels):
        if ch not in first:
            rows.append((ch, None, "none", None))
            continue
        error = first[ch]["time"] - truth[ch]
        path = "direct" if abs(error) < lag / 2 else "echo" if abs(error - lag) < lag / 2 else "other"
        rows.append((ch, error / signal.SAMPLE_RATE * 1e6, path, 10.0 * np.log10(first[ch]["level"])))
    return rows


def study(phases, delays, jobs, lengths):
    offsets = np.linspace(-signal.SAMPLES_PER_CHIP / 2, signal.SAMPLES_PER_CHIP / 2, delays)
    angles = [360.0 * k / phases for k in range(phases)]
    print(f"float64 front end, echo {ECHO_GAIN_DB:g} dB stronger, {ECHO_DELAY_MS:g} ms plus "
          f"{', '.join(f'{o:+g}' for o in offsets)} input samples, {phases} echo phases, {jobs} jobs", flush=True)

    # Time every ping of every code length
    selected = [(length, name) for length, name in STUDY_CASES if length in lengths]
    tasks = [(name, float(offset), angle) for _, name in selected for offset in offsets for angle in angles]
    results = {}
    with concurrent.futures.ProcessPoolExecutor(max_workers=jobs) as pool:
        futures = {pool.submit(time_ping, task): task for task in tasks}
        for done, future in enumerate(concurrent.futures.as_completed(futures), 1):
            task = futures[future]
            rows = future.result()
            results[task] = rows
            direct = [abs(error) for _, error, path, _ in rows if path == "direct"]
            worst = f", worst {max(direct):.3f} us" if direct else ""
            lowest = min(level for _, _, _, level in rows if level is not None)
            print(f"[{done}/{len(tasks)}] {task[0]}, echo {task[1]:+g} samples, phase {task[2]:5.1f} deg: "
                  f"direct on {len(direct)} of {len(rows)} channels{worst}, reported peak down to "
                  f"{abs(lowest):.1f} dB below the highest", flush=True)

    # Map the direct-path channel count over phase and delay
    table = []
    for length, name in selected:
        print(f"{length} chips ({name}), channels of 8 reporting the direct path, phase down, delay across")
        print("phase deg " + " ".join(f"{o:+5g}" for o in offsets))
        for angle in angles:
            counts = [sum(path == "direct" for _, _, path, _ in results[(name, float(o), angle)]) for o in offsets]
            print(f"{angle:9.1f} " + " ".join(f"{c:5d}" for c in counts))
        rows = [row for o in offsets for angle in angles for row in results[(name, float(o), angle)]]
        pings = len(offsets) * len(angles)
        pings_direct = sum(all(path == "direct" for _, _, path, _ in results[(name, float(o), angle)])
                           for o in offsets for angle in angles)
        direct = [abs(error) for _, error, path, _ in rows if path == "direct"]
        within = sum(error <= ARRIVAL_BOUND_US for error in direct)
        echo = sum(path == "echo" for _, _, path, _ in rows)
        other = sum(path in ("none", "other") for _, _, path, _ in rows)
        table.append((length, pings, len(rows), len(direct), pings_direct, max(direct, default=float("nan")),
                      within, echo, other))

    # Summarize each code length
    print("chips  pings  arrivals  direct  pings all direct  worst direct us  direct within 2 us  echo  other")
    for length, pings, arrivals, direct, pings_direct, worst, within, echo, other in table:
        print(f"{length:5d}  {pings:5d}  {arrivals:8d}  {direct:6d}  {pings_direct:16d}  {worst:15.3f}  "
              f"{within:18d}  {echo:4d}  {other:5d}")
    for length, pings, arrivals, direct, pings_direct, worst, within, echo, other in table:
        print(f"measured {length} chips: direct path on {direct} of {arrivals} arrivals "
              f"({100.0 * direct / arrivals:.1f} %), on every channel in {pings_direct} of {pings} pings, "
              f"worst direct error {worst:.3f} us, {within} direct arrivals within {ARRIVAL_BOUND_US:g} us")
    return 0


def main(argv=None):
    parser = argparse.ArgumentParser(description="Share of pings timed on the direct path under a stronger echo.")
    parser.add_argument("--phases", type=int, default=16, help="echo carrier phases over the circle")
    parser.add_argument("--delays", type=int, default=9, help="echo delays over 8 ms plus or minus half a chip")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--lengths", type=int, nargs="*", default=[length for length, _ in STUDY_CASES])
    parser.add_argument("--one", nargs=3, metavar=("CASE", "OFFSET", "PHASE"),
                        help="time one ping: case name, echo offset in input samples, echo phase in degrees")
    args = parser.parse_args(argv)
    if args.one:
        for ch, error, path, level in time_ping((args.one[0], float(args.one[1]), float(args.one[2]))):
            text = "no arrival" if error is None else f"{error:+.3f} us, peak {abs(level):.1f} dB below the highest"
            print(f"channel {ch}: {path}, {text}")
        return 0
    return study(args.phases, args.delays, args.jobs, args.lengths)


if __name__ == "__main__":
    sys.exit(main())
