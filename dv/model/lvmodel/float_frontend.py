# Float64 front-end reference

# The same DDC, correlator, CFAR, first-path and parabolic steps as the block, carried in float64.
# Integer bookkeeping (indices, run lengths, window counts) stays exact, every value on the signal
# path is a real number, and times are kept in input samples from the scene's first index.

import argparse
import json
import math
import sys

import numpy as np

from . import frontend, signal

FIRST_PATH_RATIO = 10.0 ** -1.2
RATIO_LIMIT = 1.25
# Per-sample SNR must come out this close to the definition's, in dB
SNR_TOLERANCE_DB = 0.1
# A model arrival further than this from every ping of its code counts as a miss
MATCH_LIMIT_US = 100.0


class FloatDdc:
    def __init__(self, ingest, config, coefficients=None):
        if coefficients is None:
            coefficients = frontend.ddc_coefficients()
        taps = np.asarray(coefficients, dtype=float)
        index = np.array(ingest.index, dtype=np.int64)

        # Mix with the exact phase of the same frequency word
        phase = ((index % (1 << 32)) * config.nco_fword) % (1 << 32)
        angle = 2.0 * np.pi * phase.astype(float) / 2.0**32
        x = ingest.samples.astype(float)
        mixed_i = x * np.cos(angle)[:, None]
        mixed_q = -x * np.sin(angle)[:, None]

        # Filter and scale without rounding or saturation
        self.frames = len(index)
        self.channel = (index % 8).astype(np.int64)
        self.i = np.zeros(self.frames)
        self.q = np.zeros(self.frames)
        scale = 2.0 ** -config.ddc_shift
        for ch in range(config.channels):
            take = np.nonzero(self.channel == ch)[0]
            if len(take) == 0:
                continue
            self.i[take] = np.convolve(mixed_i[:, ch], taps)[:self.frames][take] * scale
            self.q[take] = np.convolve(mixed_q[:, ch], taps)[:self.frames][take] * scale


class FloatCorrelator:
    def __init__(self, ddc, config):
        shape = (config.codes, ddc.frames)
        self.ci = np.zeros(shape)
        self.cq = np.zeros(shape)
        self.energy = np.zeros(shape)
        for ch in range(config.channels):
            take = np.nonzero(ddc.channel == ch)[0]
            if len(take) == 0:
                continue
            i = ddc.i[take]
            q = ddc.q[take]
            power = i * i + q * q
            for code in range(config.codes):
                length = config.code_len[code]
                if length == 0:
                    continue
                kernel = frontend.code_kernel(config.chips[code], length).astype(float)
                self.ci[code, take] = np.convolve(i, kernel)[:len(take)]
                self.cq[code, take] = np.convolve(q, kernel)[:len(take)]
                self.energy[code, take] = np.convolve(power, np.ones(4 * length))[:len(take)]


IDLE, WINDOW, HOLDOFF = range(3)


class FloatDetector:
    def __init__(self, code, ch, length, bias):
        self.code = code
        self.ch = ch
        self.length = length
        self.bias = bias
        self.history = []
        self.updates = 0
        self.mode = IDLE
        self.w = 0
        self.count = 0
        self.candidates = []
        self.newest_phase = 0.0

    def arrival(self, cut):
        if not self.candidates:
            return None
        out = {"code": self.code, "ch": self.ch, "time": self.candidates[0][1], "cut": cut,
               "level": self.candidates[0][0] / self.candidates[-1][0]}
        # Carrier phase build
        if len(self.candidates[0]) > 2:
            out["phase"] = self.candidates[0][2]
        return out

    def offer(self, value, time, phase=None):
        entry = (value, time) if phase is None else (value, time, phase)
        if not self.candidates:
            self.candidates.append(entry)
            return
        if value <= self.candidates[-1][0]:
            return
        if len(self.candidates) == frontend.CANDIDATES:
            self.candidates[-1] = entry
        else:
            self.candidates.append(entry)
        while self.candidates[0][0] < value * FIRST_PATH_RATIO:
            self.candidates.pop(0)

    def correct(self, delta):
        # Look the table up at the same index as the block, from the unrounded fraction
        if delta == 0.0:
            return delta
        index = min(int(abs(delta) * frontend.FRAC) >> frontend.BIAS_SHIFT, frontend.BIAS_ENTRIES - 1)
        step = self.bias[index] / frontend.FRAC
        return delta - step if delta > 0 else delta + step

    def crosses(self, value, energy, config):
        reference = sum(self.history[frontend.CFAR_GUARD:frontend.CFAR_CELLS])
        if value * 4096.0 <= config.alpha * reference:
            return False
        if value <= float(config.floor_mant << config.floor_exp):
            return False
        if config.gate_shift < 32 and value * 2.0**config.gate_shift < 4 * self.length * energy:
            return False
        return True

    def update(self, value, energy, time, run_len, config, phase=None):
        length = self.length
        out = None
        clean = run_len >= 32 * length + 54
        armed = run_len >= 32 * length + 310 and self.updates >= frontend.CFAR_CELLS
        if not clean:
            if self.mode == WINDOW:
                out = self.arrival(True)
            self.mode = IDLE
        else:
            closed = False
            if self.mode == WINDOW:
                a = self.history[1]
                b = self.history[0]
                if a < b >= value:
                    delta = (value - a) / (2.0 * (2.0 * b - a - value))
                    held = None if phase is None else self.newest_phase
                    self.offer(b, time - 8.0 + 8.0 * self.correct(delta), held)
                if self.w == 4 * length + config.w_det:
                    out = self.arrival(False)
                    self.mode = HOLDOFF
                    self.count = config.holdoff
                    closed = True
                else:
                    self.w += 1

            # Count holdoff from the update after the close
            if self.mode == HOLDOFF and not closed:
                if self.count == 0:
                    self.mode = IDLE
                else:
                    self.count -= 1
            if self.mode == IDLE and armed and self.crosses(value, energy, config):
                self.mode = WINDOW
                self.w = 1
                self.candidates = []
        self.history.insert(0, value)
        del self.history[frontend.CFAR_CELLS:]
        if phase is not None:
            self.newest_phase = phase
        self.updates += 1
        return out


class FloatFrontEnd:
    def __init__(self, indices, samples, config, base_index, coefficients=None, phase=False):
        self.config = config
        self.ingest = frontend.Ingest(indices, samples, config)
        self.ddc = FloatDdc(self.ingest, config, coefficients)
        self.corr = FloatCorrelator(self.ddc, config)

        # Carrier phase build, in turns from 0 to 1
        self.phase = np.mod(np.arctan2(self.corr.cq, self.corr.ci) / (2.0 * np.pi), 1.0) if phase else None
        bias = frontend.bias_table()
        self.detectors = [[FloatDetector(code, ch, config.code_len[code], bias) for ch in range(config.channels)]
                          for code in range(config.codes)]
        self.base_index = base_index

    def corr_time(self, position, ch, code):
        # Unwrap the index against the scene's first index, then remove the fixed delays
        whole = frontend.signed(self.ingest.index[position] - self.base_index, 48)
        delay = self.config.cable[ch] / frontend.FRAC + frontend.DDC_DELAY + 32 * self.config.code_len[code] - 4
        return self.base_index + whole - delay

    def arrivals(self):
        config = self.config
        out = []
        for position in range(self.ddc.frames):
            ch = int(self.ddc.channel[position])
            run_len = self.ingest.run_len[position]
            for code in range(config.codes):
                if not (config.code_en >> code) & 1:
                    continue
                ci = self.corr.ci[code, position]
                cq = self.corr.cq[code, position]
                energy = self.corr.energy[code, position]
                detector = self.detectors[code][ch]
                phase = None if self.phase is None else float(self.phase[code, position])
                arrival = detector.update(ci * ci + cq * cq, energy, self.corr_time(position, ch, code), run_len,
                                          config, phase)
                if arrival is not None:
                    arrival["position"] = self.ingest.source[position]
                    out.append(arrival)
        return out


def signal_snr_db(scene):
    # Mean power of each noise-free ping over its own span, against the noise power
    powers = []
    for ping in scene.pings:
        arrive = scene.arrivals(ping)
        length = len(ping.chips) * signal.SAMPLES_PER_CHIP
        for ch in range(scene.channels):
            delay = arrive[ch] + scene.cable_samples(ch)
            times = np.arange(math.ceil(delay), math.floor(delay + length), dtype=float)
            wave = scene.ping_wave(ping, times, delay, ping.amplitude)
            powers.append(float(np.mean(wave**2)))
    return 10.0 * math.log10(np.mean(powers) / scene.noise_rms**2)


def ping_errors_us(arrivals, truth, channels, error_of):
    # Error of the arrival nearest each ping, per channel, or None where there is none
    table = [[None] * channels for _ in truth]
    for arrival in arrivals:
        best = None
        for number, ping in enumerate(truth):
            if ping["code"] != arrival["code"]:
                continue
            error = error_of(arrival, ping["arrival"][arrival["ch"]])
            if best is None or abs(error) < abs(best[1]):
                best = (number, error)
        if best is None:
            continue
        error_us = best[1] / signal.SAMPLE_RATE * 1e6
        number = best[0]
        if abs(error_us) > MATCH_LIMIT_US:
            continue
        previous = table[number][arrival["ch"]]
        if previous is None or abs(error_us) < abs(previous):
            table[number][arrival["ch"]] = error_us
    return table


def rms(table):
    values = [value for row in table for value in row]
    if not values or any(value is None for value in values):
        return float("nan")
    return math.sqrt(sum(value * value for value in values) / len(values))


def model_errors(definition, result):
    """Per-ping, per-channel errors of the bit-exact model and of the float64 model, in us."""
    scene = result["scene"]
    truth = scene.truth()
    exact = [m for m in result["messages"] if m["kind"] == "arrival"]
    exact_table = ping_errors_us(exact, truth, scene.channels, lambda a, t: signal.tag_error(a["tag"], t))
    front = FloatFrontEnd(result["indices"], result["samples"], result["config"], scene.start_index)
    floating = [a for a in front.arrivals() if a["position"] < result["frames"]]
    float_table = ping_errors_us(floating, truth, scene.channels, lambda a, t: a["time"] - t)
    return exact_table, float_table


def reference(definition, result):
    """Float64 figures stored with the case for the checker."""
    scene = result["scene"]
    print("running the float64 front end", flush=True)
    exact_table, float_table = model_errors(definition, result)
    snr = signal_snr_db(scene)
    figures = {
        "snr_db": snr,
        "snr_target_db": float(definition.get("snr_db", snr)),
        "float_errors_us": float_table,
        "model_errors_us": exact_table,
        "ratio_limit": float(definition.get("expect", {}).get("rms_ratio", RATIO_LIMIT)),
    }
    print(f"measured per-sample SNR {snr:.2f} dB over {len(scene.pings)} pings", flush=True)
    print(f"model rms arrival error {rms(exact_table):.3f} us, float64 {rms(float_table):.3f} us, "
          f"ratio {rms(exact_table) / rms(float_table):.3f}", flush=True)
    return figures


def check(tally, figures, entries, pings, nearest_ping, channels):
    """Compare the block's arrivals in its records with the float64 model of the same samples."""
    print("rms arrival error against the float64 model", flush=True)
    tally.check(abs(figures["snr_db"] - figures["snr_target_db"]) <= SNR_TOLERANCE_DB,
                f"per-sample SNR {figures['snr_db']:.2f} dB, wanted {figures['snr_target_db']:.2f} dB", kind="snr")

    # Collect the block's error for every ping and channel
    block_table = [[None] * channels for _ in pings]
    for entry in entries:
        ping = nearest_ping(pings, entry)
        if ping is None:
            continue
        for ch in range(channels):
            if (entry["mask"] >> ch) & 1:
                tag = (entry["t_ref"] + entry["dt"][ch]) % (1 << 60)
                block_table[ping["ping"]][ch] = signal.tag_error(tag, ping["arrival"][ch]) / signal.SAMPLE_RATE * 1e6
    float_table = figures["float_errors_us"]
    missing_block = sum(value is None for row in block_table for value in row)
    missing_float = sum(value is None for row in float_table for value in row)
    tally.check(missing_block == 0, f"block timed {len(pings) * channels - missing_block} of "
                f"{len(pings) * channels} ping arrivals", kind="rms_arrivals")
    tally.check(missing_float == 0, f"float64 model timed {len(pings) * channels - missing_float} of "
                f"{len(pings) * channels} ping arrivals", kind="rms_arrivals")
    block_rms = rms(block_table)
    float_rms = rms(float_table)
    ratio = block_rms / float_rms if float_rms > 0 else float("inf")
    tally.check(ratio <= figures["ratio_limit"],
                f"rms error {block_rms:.3f} us against float64 {float_rms:.3f} us, ratio {ratio:.3f} "
                f"(limit {figures['ratio_limit']})", kind="rms_ratio")
    print(f"measured rms arrival error {block_rms:.3f} us, float64 {float_rms:.3f} us, ratio {ratio:.3f}")
    return ratio


def spread(name, seeds, first_seed):
    """Ratio of the bit-exact to the float64 rms error over independent noise seeds."""
    from . import cases

    definition = cases.load_definition(name)
    ratios = []
    rows = []
    for seed in range(first_seed, first_seed + seeds):
        definition["seed"] = seed
        result = cases.model_case(definition)
        exact_table, float_table = model_errors(definition, result)
        exact_rms = rms(exact_table)
        float_rms = rms(float_table)
        ratios.append(exact_rms / float_rms)
        rows.append((seed, exact_rms, float_rms))
        print(f"seed {seed}: model rms {exact_rms:.3f} us, float64 rms {float_rms:.3f} us, "
              f"ratio {ratios[-1]:.4f}", flush=True)
    ratios = np.array(ratios)
    exact = np.array([row[1] for row in rows])
    floating = np.array([row[2] for row in rows])
    print(f"measured over {seeds} seeds: ratio mean {ratios.mean():.4f}, sd {ratios.std(ddof=1):.4f}, "
          f"max {ratios.max():.4f}")
    print(f"measured rms sd across seeds: model {exact.std(ddof=1):.3f} us, float64 {floating.std(ddof=1):.3f} us")
    return {"seeds": rows, "ratios": ratios.tolist()}


def main(argv=None):
    parser = argparse.ArgumentParser(description="Spread of the bit-exact to float64 rms ratio over noise seeds.")
    parser.add_argument("--case", default="snr_0db")
    parser.add_argument("--seeds", type=int, default=10)
    parser.add_argument("--first-seed", type=int, default=100)
    parser.add_argument("--out", help="write the figures as JSON")
    args = parser.parse_args(argv)
    figures = spread(args.case, args.seeds, args.first_seed)
    if args.out:
        with open(args.out, "w") as handle:
            json.dump(figures, handle, indent=1)
    return 0


if __name__ == "__main__":
    sys.exit(main())
