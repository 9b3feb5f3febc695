# Noise-free arrival bias over the decimation period

import argparse
import sys

import numpy as np

from . import frontend, signal

PERIOD = 8
CARRIER_HZ = 25000.0
TABLE_AMPLITUDE = 1 << 22
STUDY_CARRIERS = [18000.0, 21000.0, 21500.0, 22700.0, 24000.0, 25000.0, 27000.0, 30000.0, 32000.0]
STUDY_CODES = [("kasami63", member) for member in range(8)] + [("gold127", 0), ("gold127", 5), ("mseq255", 0),
                                                                 ("mseq255", 3), ("gold511", 0), ("gold511", 5)]
# Envelope low-passes (pass and stop edges in Hz) of pings rolled off inside the signal band
STUDY_SHAPES = [(12000.0, 18000.0), (6000.0, 12000.0), (3000.0, 9000.0)]
DIGITIZER_BAND_HZ = 80000.0
FIRST_PATH_RATIO = 10.0 ** -1.2
GRID_CARRIERS = [18000.0, 21000.0, 24000.0, 27000.0, 30000.0]
EDGE_PHASES_DEG = [0.0, 2.0, 4.0, 6.0, 8.0, 10.0, 15.0, 45.0]
EDGE_LIMIT_US = 1.0
MULTIPATH_CODES = [("gold127", 2), ("mseq255", 1), ("gold511", 4)]
NOISE_RUNS = 600


def measure(steps=64, family="single", member=0, carrier_hz=CARRIER_HZ, waveform="shaped", amplitude=TABLE_AMPLITUDE,
            corrected=False):
    """Error of the bit-exact detector against the truth, for arrivals spread over one input sample
    in `steps` steps on all eight channels, so 8 * steps points over the decimation period.
    The table generator measures without the correction, so its output never depends on the table."""
    chips = signal.code_chips(family, member)
    length = len(chips)
    points = []
    for step in range(steps):
        definition = {
            "seed": 1,
            "carrier_hz": carrier_hz,
            "waveform": waveform,
            "sound_speed": 1500.0,
            "aperture": 10.0,
            "hydrophones": [[0.0, 0.0, 0.0]] * PERIOD,
            "cable_delay": [0.0] * PERIOD,
            "start_index": 0,
            "frames": 3000 + 64 * length + 1600,
            "codes": [{"slot": 0, "family": family, "member": member}],
            "pings": [{"code": 0, "emit": 3000.0 + step / steps, "target": [0.0, 0.0, 0.0],
                       "amplitude": amplitude, "phase": 0.7 + 0.1 * step}],
        }
        scene = signal.Scene(definition)
        indices, samples = scene.synthesize()
        config = frontend.Config()
        config.nco_fword = int(round(carrier_hz / signal.SAMPLE_RATE * 2**32))
        config.code_len[0] = length
        config.chips = [scene.codes[0]] + [np.zeros(0, dtype=np.uint8)] * 7
        config.w_det = 64
        config.holdoff = 4 * length + 64
        config.floor_mant = 1
        config.floor_exp = 40
        config.code_en = 1
        truth = scene.arrivals(scene.pings[0])
        for message in frontend.FrontEnd(indices, samples, config, correct_bias=corrected).messages():
            if message["kind"] != "arrival":
                continue
            ch = message["ch"]
            estimate = message["tag"] / frontend.FRAC
            fraction = ((truth[ch] - ch) % PERIOD) / PERIOD
            points.append((fraction, estimate - truth[ch]))
    if len(points) != PERIOD * steps:
        raise RuntimeError(f"expected {PERIOD * steps} arrivals, the detector gave {len(points)}")
    points.sort()
    return np.array(points)


def grid_offsets(points):
    """Fractions against the correlator tag grid, in baseband samples from -0.5, and the raw estimates."""
    offset = (frontend.DDC_DELAY - 4) % PERIOD
    grid = ((points[:, 0] * PERIOD + offset) % PERIOD) / PERIOD
    grid = np.where(grid >= 0.5, grid - 1.0, grid)
    order = np.argsort(grid)
    grid = grid[order]
    return grid, grid + points[order, 1] / PERIOD


def correction_table(points, shift):
    """Correction in 2**-12 baseband samples for every |delta| >> shift, subtracted with the sign of delta."""
    grid, raw = grid_offsets(points)
    entries = (2048 >> shift) + 1
    centres = np.minimum((np.arange(entries) << shift) + (1 << shift) // 2, 2048) / 4096.0
    magnitude = np.abs(raw)
    order = np.argsort(magnitude)
    bias = (np.sign(raw) * (raw - grid))[order]
    table = np.rint(np.interp(centres, magnitude[order], bias) * 4096).astype(int)
    delta = np.rint(raw * 4096).astype(int)
    corrected = (delta - np.sign(delta) * table[np.abs(delta) >> shift]) / 4096.0
    residual_us = np.abs(corrected - grid) * PERIOD / signal.SAMPLE_RATE * 1e6
    return table, float(residual_us.max())


# Float64 study of the causes

def bandlimited_switched(chips, carrier_hz, phase, times, delay, oversample=64, half_span=48):
    # Sample the switched ping on a fine grid, low-pass it with a centred windowed sinc and take every
    # sample instant, which is a linear-phase digitizer of zero group delay
    fine = times[0] + np.arange(len(times) * oversample) / oversample
    local = fine - delay
    length = len(chips) * signal.SAMPLES_PER_CHIP
    signs = 1.0 - 2.0 * chips.astype(float)
    chip = np.clip(np.floor(local / signal.SAMPLES_PER_CHIP).astype(np.int64), 0, len(chips) - 1)
    wave = np.where((local >= 0.0) & (local < length), signs[chip], 0.0)
    wave *= np.cos(2.0 * np.pi * carrier_hz / signal.SAMPLE_RATE * local + phase)
    tau = np.arange(-half_span * oversample, half_span * oversample + 1) / oversample
    kernel = np.sinc(2.0 * DIGITIZER_BAND_HZ / signal.SAMPLE_RATE * tau) * np.kaiser(len(tau), 8.0)
    kernel /= kernel.sum()
    size = len(wave) + len(kernel) - 1
    nfft = 1 << (size - 1).bit_length()
    out = np.fft.irfft(np.fft.rfft(wave, nfft) * np.fft.rfft(kernel, nfft), nfft)[:size]
    return out[half_span * oversample::oversample][:len(times)]


def study_wave(kind, chips, carrier_hz, phase, times, delay, shape=None):
    if kind == "boxcar":
        return signal.switched_wave(chips, carrier_hz, phase, times, delay)
    if kind == "digitizer":
        return bandlimited_switched(chips, carrier_hz, phase, times, delay)
    if kind == "analytic":
        # The switched ping without its negative-frequency half, so the mixer makes no image
        real = signal.switched_wave(chips, carrier_hz, phase, times, delay)
        imag = signal.switched_wave(chips, carrier_hz, phase - np.pi / 2.0, times, delay)
        return real + 1j * imag
    shaper = signal.EnvelopeFilter(*shape) if shape else None
    return signal.shaped_wave(chips, carrier_hz, phase, times, delay, shaper=shaper)


def first_peak(power):
    # Take the earliest local peak within 12 dB of the highest, as the detector does
    inner = np.arange(1, len(power) - 1)
    peaks = inner[(power[inner - 1] < power[inner]) & (power[inner] >= power[inner + 1])]
    return int(peaks[np.nonzero(power[peaks] >= power[peaks].max() * FIRST_PATH_RATIO)[0][0]])


def float_arrival(wave, times, carrier_hz, taps, chips, table=None):
    """Arrival in input samples from the float64 DDC, correlator, first-path choice and three-point
    interpolation, decimating on the frames with index 0 mod 8."""
    mixed = wave * np.exp(-2j * np.pi * carrier_hz / signal.SAMPLE_RATE * times)
    filtered = np.convolve(mixed, taps)[:len(times)]
    take = np.nonzero(times.astype(np.int64) % PERIOD == 0)[0]
    kernel = frontend.code_kernel(chips, len(chips)).astype(float)
    power = np.abs(np.convolve(filtered[take], kernel)[:len(take)])**2
    n = first_peak(power)
    a, b, c = power[n - 1], power[n], power[n + 1]
    delta = (c - a) / (2.0 * (2.0 * b - a - c))
    if table is not None and delta != 0.0:
        index = min(int(abs(delta) * frontend.FRAC) >> frontend.BIAS_SHIFT, frontend.BIAS_ENTRIES - 1)
        step = table[index] / frontend.FRAC
        delta = delta - step if delta > 0.0 else delta + step
    tag = times[take[n]] - frontend.DDC_DELAY - (32 * len(chips) - 4)
    return tag + PERIOD * delta


def float_points(kind, chips, carrier_hz, taps, table=None, steps=64, shape=None, phase=None):
    """(fraction of the decimation period, error in input samples) for `steps` delays."""
    times = np.arange(len(chips) * signal.SAMPLES_PER_CHIP + 1200, dtype=float)
    points = []
    for step in range(steps):
        delay = 400.0 + PERIOD * step / steps
        start = 0.7 + 0.1 * step if phase is None else phase
        wave = study_wave(kind, chips, carrier_hz, start, times, delay, shape)
        points.append(((delay % PERIOD) / PERIOD, float_arrival(wave, times, carrier_hz, taps, chips, table) - delay))
    return np.array(sorted(points))


def float_sweep(kind, chips, carrier_hz, taps, table=None, steps=64, shape=None, phase=None):
    """Peak error in us over `steps` delays spread over one decimation period."""
    points = float_points(kind, chips, carrier_hz, taps, table, steps, shape, phase)
    return float(np.max(np.abs(points[:, 1]))) / signal.SAMPLE_RATE * 1e6


def float_table(taps, steps):
    # Measure the correction on a single shaped chip, as the table generator does in fixed point
    points = float_points("shaped", signal.code_chips("single", 0), CARRIER_HZ, taps, None, steps)
    return correction_table(points, frontend.BIAS_SHIFT)[0]


def multipath_error(taps, table, chips, steps):
    # Add an echo 10 dB stronger and 8 ms later, at four echo phases, and time the direct path
    times = np.arange(len(chips) * signal.SAMPLES_PER_CHIP + 3000, dtype=float)
    lag = 8e-3 * signal.SAMPLE_RATE
    worst = 0.0
    for step in range(steps // 4):
        delay = 400.0 + PERIOD * step / (steps // 4)
        for echo_phase in (0.0, 0.5 * np.pi, np.pi, 1.5 * np.pi):
            wave = (signal.shaped_wave(chips, 24000.0, 0.7 + 0.1 * step, times, delay)
                    + 10.0**0.5 * signal.shaped_wave(chips, 24000.0, 0.7 + 0.1 * step + echo_phase, times, delay + lag))
            error = float_arrival(wave, times, 24000.0, taps, chips, table) - delay
            worst = max(worst, abs(error))
    return worst / signal.SAMPLE_RATE * 1e6


def noise_sd(taps, table, runs, seed=5):
    # Time shaped pings at 0 dB per-sample SNR and remove each run's noise-free error
    rng = np.random.default_rng(seed)
    chips = signal.code_chips("kasami63", 0)
    times = np.arange(len(chips) * signal.SAMPLES_PER_CHIP + 1200, dtype=float)
    errors = []
    for run in range(runs):
        delay = 400.0 + PERIOD * (run % 16) / 16
        clean = signal.shaped_wave(chips, CARRIER_HZ, rng.uniform(0.0, 2.0 * np.pi), times, delay)
        reference = float_arrival(clean, times, CARRIER_HZ, taps, chips, table)
        noisy = clean + rng.normal(0.0, np.sqrt(0.5), len(clean))
        errors.append(float_arrival(noisy, times, CARRIER_HZ, taps, chips, table) - reference)
    return float(np.std(errors)) / signal.SAMPLE_RATE * 1e6


def candidate_filters():
    """The committed filter and two rejected designs of the same length, each with its DC gain of 1."""
    size = frontend.DDC_TAPS
    n = np.arange(size) - (size - 1) / 2
    spread = signal.SAMPLE_RATE / (2.0 * np.pi * 2800.0)
    gaussian = np.exp(-0.5 * (n / spread)**2) * np.kaiser(size, 3.0)

    # Least squares, flat to 6 kHz, free from 6 to 18 kHz, weighted 1,000 from 18 kHz
    freq = np.linspace(0.0, signal.SAMPLE_RATE / 2.0, 4000)
    basis = np.cos(np.outer(2.0 * np.pi * freq / signal.SAMPLE_RATE, np.arange((size + 1) // 2)))
    weight = np.sqrt(np.where(freq <= 6000.0, 1.0, np.where(freq >= 18000.0, 1000.0, 0.0)))
    amplitude = np.linalg.lstsq(basis * weight[:, None], (freq <= 6000.0) * weight, rcond=None)[0]
    wide = np.concatenate((amplitude[:0:-1] / 2.0, [amplitude[0]], amplitude[1:] / 2.0))
    committed = frontend.ddc_coefficients().astype(float)
    return {"committed": committed / committed.sum(), "gaussian 2.8 kHz": gaussian / gaussian.sum(),
            "wide 6 kHz": wide / wide.sum()}


def study(steps=64):
    taps = frontend.ddc_coefficients().astype(float)
    table = frontend.bias_table()
    reference = signal.code_chips("kasami63", 3)
    print(f"float64 front end, {steps} delays over one decimation period, peak error in us", flush=True)

    # Separate the causes without the bias table
    print("causes, no bias table, 63-chip Kasami code 3")
    print("carrier kHz   box-car  digitizer 80 kHz  analytic mix  shaped")
    for carrier in STUDY_CARRIERS:
        row = [float_sweep(kind, reference, carrier, taps, None, steps)
               for kind in ("boxcar", "digitizer", "analytic", "shaped")]
        print(f"{carrier / 1000:11.1f}  " + "  ".join(f"{value:8.3f}" for value in row), flush=True)

    # Show what the committed filter and table leave
    print("committed filter and bias table, shaped ping")
    worst = 0.0
    for carrier in STUDY_CARRIERS:
        value = float_sweep("shaped", reference, carrier, taps, table, steps)
        boxcar = float_sweep("boxcar", reference, carrier, taps, table, steps)
        worst = max(worst, value)
        print(f"carrier {carrier / 1000:5.1f} kHz: shaped {value:.3f} us, box-car {boxcar:.3f} us", flush=True)
    print(f"measured residual over carriers {worst:.3f} us peak")
    worst = 0.0
    for family, member in STUDY_CODES:
        value = float_sweep("shaped", signal.code_chips(family, member), CARRIER_HZ, taps, table, steps)
        worst = max(worst, value)
        print(f"code {family} {member}: {value:.3f} us", flush=True)
    print(f"measured residual over codes {worst:.3f} us peak")
    for shape in STUDY_SHAPES:
        value = float_sweep("shaped", reference, CARRIER_HZ, taps, table, steps, shape)
        print(f"measured residual for a ping flat to {shape[0] / 1000:g} kHz, stopband from {shape[1] / 1000:g} kHz: "
              f"{value:.3f} us", flush=True)

    # Find how close to a carrier peak or zero crossing a hard-switched chip edge must fall
    print("hard-switched box-car pings, committed filter and table, by carrier phase psi at the chip edges")
    tolerance = None
    within = True
    for psi in EDGE_PHASES_DEG:
        worst = 0.0
        for mirror in (psi, 90.0 - psi):
            for carrier in GRID_CARRIERS:
                worst = max(worst, float_sweep("boxcar", reference, carrier, taps, table, steps, None,
                                               np.radians(mirror)))
        print(f"psi {psi:4.1f} and {90.0 - psi:4.1f} degrees: {worst:.3f} us over the grid carriers", flush=True)
        within = within and worst <= EDGE_LIMIT_US
        if within:
            tolerance = psi
    print(f"measured chip-edge tolerance for {EDGE_LIMIT_US:g} us: {tolerance} degrees from a carrier peak or zero "
          "crossing")

    # Compare the committed filter with the designs it replaced
    print("filter trade, float64, each filter with its own single-chip table")
    for name, candidate in candidate_filters().items():
        own = float_table(candidate, steps)
        shapes = max(float_sweep("shaped", reference, CARRIER_HZ, candidate, own, steps, shape)
                     for shape in STUDY_SHAPES)
        echoes = [multipath_error(candidate, own, signal.code_chips(family, member), steps)
                  for family, member in MULTIPATH_CODES]
        spread = noise_sd(candidate, own, NOISE_RUNS)
        lengths = [len(signal.code_chips(family, member)) for family, member in MULTIPATH_CODES]
        echo_text = ", ".join(f"{length} chips {error:.2f} us" for length, error in zip(lengths, echoes))
        print(f"measured {name}: worst residual over ping shapes {shapes:.3f} us, multipath {echo_text}, "
              f"0 dB sd {spread:.2f} us", flush=True)
    return 0


def main(argv=None):
    parser = argparse.ArgumentParser(description="Measure the noise-free arrival bias of the detector.")
    parser.add_argument("--steps", type=int, default=16, help="steps per input sample")
    parser.add_argument("--table", type=int, metavar="SHIFT", help="also derive a correction table over |delta| >> SHIFT")
    parser.add_argument("--corrected", action="store_true", help="apply the committed correction table")
    parser.add_argument("--family", default="single", help="code family of the measured ping")
    parser.add_argument("--study", type=int, metavar="DELAYS",
                        help="separate the causes of the bias in float64 over DELAYS delays, and measure what the "
                        "design leaves")
    args = parser.parse_args(argv)
    if args.study:
        return study(args.study)
    state = "with" if args.corrected else "without"
    print(f"measuring {8 * args.steps} fractional delays over one decimation period, {state} the correction",
          flush=True)
    points = measure(args.steps, family=args.family, corrected=args.corrected)
    error_us = points[:, 1] / signal.SAMPLE_RATE * 1e6
    for fraction, error in zip(points[:, 0], error_us):
        print(f"fraction {fraction:8.5f}  error {error:+7.3f} us")
    print(f"measured bias {np.max(np.abs(error_us)):.3f} us peak, {np.sqrt(np.mean(error_us**2)):.3f} us rms")
    if args.table is not None:
        table, residual = correction_table(points, args.table)
        print(f"correction table, {len(table)} entries over |delta| >> {args.table}:")
        print(" ".join(str(v) for v in table))
        print(f"measured residual after correction {residual:.3f} us peak")
    return 0


if __name__ == "__main__":
    sys.exit(main())
