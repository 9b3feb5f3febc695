# Synthetic hydrophone scenes

# A ping is either switched, with instantaneous phase steps and each sample the average of the signal
# over one sample period centred on its instant, or shaped, with its envelope band-limited by a
# linear-phase low-pass and each sample taken at its instant after the digitizer's group delay.

import math

import numpy as np

SAMPLE_RATE = 192000.0
SAMPLES_PER_CHIP = 32
SAMPLE_BITS = 24
INDEX_MODULUS = 1 << 48
TAG_FRAC = 4096
TAG_MODULUS = INDEX_MODULUS * TAG_FRAC
COORD_SCALE = 4096
CABLE_SCALE = 4096
Q16 = 65536


def lfsr_sequence(taps, degree, length):
    # Fibonacci form of a[i + degree] = xor of a[i + t] for every nonzero term x^t below x^degree
    state = [1] + [0] * (degree - 1)
    out = []
    for _ in range(length):
        out.append(state[0])
        feedback = 0
        for t in taps:
            feedback ^= state[t]
        state = state[1:] + [feedback]
    return np.array(out, dtype=np.uint8)


def kasami_small_set():
    # Small Kasami set of degree 6 (Kasami, 1966): an m-sequence u from the primitive
    # x^6 + x + 1, its decimation w by 2^3 + 1 (period 7), and u xor every shift of w.
    u = lfsr_sequence([0, 1], 6, 63)
    w = u[(9 * np.arange(63)) % 63]
    codes = [u]
    for shift in range(7):
        codes.append(u ^ np.roll(w, -shift))
    return codes


def gold_codes(taps, degree, count):
    # Take an m-sequence u, its decimation v by 3, and u xor every shift of v
    length = (1 << degree) - 1
    u = lfsr_sequence(taps, degree, length)
    v = u[(3 * np.arange(length)) % length]
    codes = [u, v]
    shift = 0
    while len(codes) < count:
        codes.append(u ^ np.roll(v, -shift))
        shift += 1
    return codes


def gold_set(count=8):
    # Gold codes of degree 9 (Gold, 1967): the m-sequence u from the primitive x^9 + x^4 + 1
    # and its decimation v by 2^1 + 1 form a preferred pair because 9 is odd.
    return gold_codes([0, 4], 9, count)


def gold127_set(count=8):
    # Gold codes of degree 7: the m-sequence from the primitive x^7 + x^3 + 1 and its decimation by 3
    return gold_codes([0, 3], 7, count)


# Decimations of one m-sequence of degree 8, one from each cyclotomic coset, so each is an m-sequence of
# its own. There are no Gold pairs of degree 8.
M255_DECIMATIONS = [1, 7, 11, 13, 19, 23, 29, 31]


def m255_set():
    u = lfsr_sequence([0, 2, 3, 4], 8, 255)
    return [u[(q * np.arange(255)) % 255] for q in M255_DECIMATIONS]


# The 7-chip Barker code, whose aperiodic sidelobes are all at most one chip
BARKER7 = [0, 0, 0, 1, 1, 0, 1]


def code_chips(family, member):
    if family == "barker7":
        return np.array(BARKER7, dtype=np.uint8)
    if family == "kasami63":
        return kasami_small_set()[member]
    if family == "gold127":
        return gold127_set(member + 1)[member]
    if family == "mseq255":
        return m255_set()[member]
    if family == "gold511":
        return gold_set(member + 1)[member]
    if family == "single":
        return np.zeros(1, dtype=np.uint8)
    raise ValueError(f"unknown code family {family}")


class EnvelopeFilter:
    """Linear-phase low-pass of a shaped ping's envelope: a Kaiser-windowed sinc, centred on zero."""

    STEPS_PER_SAMPLE = 256

    def __init__(self, pass_hz=12000.0, stop_hz=18000.0, attenuation_db=70.0):
        self.cutoff = (pass_hz + stop_hz) / 2.0 / SAMPLE_RATE
        width = (stop_hz - pass_hz) / SAMPLE_RATE
        self.beta = 0.1102 * (attenuation_db - 8.7)
        self.half = math.ceil((attenuation_db - 7.95) / (2.285 * 2.0 * np.pi * width) / 2.0) + 1

        # Tabulate the step response and its derivative on a fine grid
        grid = self.STEPS_PER_SAMPLE
        t = np.arange(-self.half * grid, self.half * grid + 1) / grid
        g = self.impulse(t)
        step = np.concatenate(([0.0], np.cumsum((g[1:] + g[:-1]) / 2.0) / grid))
        self.slope = g / step[-1]
        self.step_table = step / step[-1]

    def impulse(self, t):
        r = np.clip(t / self.half, -1.0, 1.0)
        window = np.i0(self.beta * np.sqrt(1.0 - r * r)) / np.i0(self.beta)
        return 2.0 * self.cutoff * np.sinc(2.0 * self.cutoff * t) * window

    def step(self, u):
        # Interpolate with cubic Hermite pieces, whose slopes are the impulse response itself
        grid = self.STEPS_PER_SAMPLE
        x = (np.clip(u, -self.half, self.half) + self.half) * grid
        k = np.minimum(np.floor(x).astype(np.int64), len(self.step_table) - 2)
        f = x - k
        h = 1.0 / grid
        f2 = f * f
        f3 = f2 * f
        return ((2 * f3 - 3 * f2 + 1) * self.step_table[k] + (f3 - 2 * f2 + f) * self.slope[k] * h
                + (3 * f2 - 2 * f3) * self.step_table[k + 1] + (f3 - f2) * self.slope[k + 1] * h)


_ENVELOPE_FILTER = None


def envelope_filter():
    global _ENVELOPE_FILTER
    if _ENVELOPE_FILTER is None:
        _ENVELOPE_FILTER = EnvelopeFilter()
    return _ENVELOPE_FILTER


def periodic_correlation(a, b):
    sa = 1 - 2 * a.astype(np.int64)
    sb = 1 - 2 * b.astype(np.int64)
    return np.array([int(np.dot(sa, np.roll(sb, k))) for k in range(len(a))])


def tag_error(tag, arrival):
    # Split off the whole samples before going to float, because adding a float offset near 2**47
    # to wrap the difference would round it to 1/64 of a sample
    whole = math.floor(arrival)
    units = (int(tag) - whole * TAG_FRAC) % TAG_MODULUS
    if units >= TAG_MODULUS // 2:
        units -= TAG_MODULUS
    return units / TAG_FRAC - (arrival - whole)


def unwrapped_offsets(indices, start):
    # Sum the signed 48-bit steps between frames, exactly, as sample offsets from start
    out = np.empty(len(indices), dtype=np.int64)
    offset = 0
    last = start
    for position, index in enumerate(indices):
        step = (index - last) % INDEX_MODULUS
        if step >= INDEX_MODULUS // 2:
            step -= INDEX_MODULUS
        offset += step
        last = index
        out[position] = offset
    return out


def quantize_coordinate(metres):
    return int(round(metres * COORD_SCALE))


def quantize_cable(samples):
    return int(round(samples * CABLE_SCALE))


def switched_wave(chips, carrier_hz, phase, times, delay, gain=1.0):
    # Integrate the chips piecewise over each sample period
    omega = 2.0 * np.pi * carrier_hz / SAMPLE_RATE
    length = len(chips) * SAMPLES_PER_CHIP
    signs = 1.0 - 2.0 * chips.astype(float)
    edges = np.arange(len(chips) + 1) * SAMPLES_PER_CHIP
    chip_area = signs * (np.sin(omega * edges[1:] + phase) - np.sin(omega * edges[:-1] + phase)) / omega
    cumulative = np.concatenate(([0.0], np.cumsum(chip_area)))

    def primitive(u):
        u = np.clip(u, 0.0, float(length))
        chip = np.minimum((u // SAMPLES_PER_CHIP).astype(np.int64), len(chips) - 1)
        start = chip * SAMPLES_PER_CHIP
        partial = signs[chip] * (np.sin(omega * u + phase) - np.sin(omega * start + phase)) / omega
        return cumulative[chip] + partial

    local = times - delay
    inside = (local > -1.0) & (local < length + 1.0)
    out = np.zeros(len(times))
    u = local[inside]
    out[inside] = gain * (primitive(u + 0.5) - primitive(u - 0.5))
    return out


def shaped_envelope(chips, u, shaper=None):
    # Add each chip edge's filtered step to the level left by the edges that have settled
    shaper = shaper or envelope_filter()
    count = len(chips)
    levels = np.concatenate(([0.0], 1.0 - 2.0 * chips.astype(float), [0.0]))
    steps = np.diff(levels)
    settled = np.cumsum(steps)
    chip = np.floor(u / SAMPLES_PER_CHIP).astype(np.int64)
    reach = math.ceil(shaper.half / SAMPLES_PER_CHIP) + 1
    envelope = np.where(chip - reach - 1 >= 0, settled[np.clip(chip - reach - 1, 0, count)], 0.0)
    for offset in range(-reach, reach + 1):
        edge = chip - offset
        valid = (edge >= 0) & (edge <= count)
        edge = np.clip(edge, 0, count)
        envelope += np.where(valid, steps[edge] * shaper.step(u - SAMPLES_PER_CHIP * edge), 0.0)
    return envelope


def shaped_wave(chips, carrier_hz, phase, times, delay, gain=1.0, shaper=None):
    shaper = shaper or envelope_filter()
    omega = 2.0 * np.pi * carrier_hz / SAMPLE_RATE
    local = times - delay
    inside = (local > -shaper.half - 1.0) & (local < len(chips) * SAMPLES_PER_CHIP + shaper.half + 1.0)
    u = local[inside]
    out = np.zeros(len(times))
    out[inside] = gain * shaped_envelope(chips, u, shaper) * np.cos(omega * u + phase)
    return out


def echo_phase(echo):
    # An echo is the ping delayed and scaled, with its carrier turned by phase_deg at the reflection
    return math.radians(float(echo.get("phase_deg", 0.0)))


class Ping:
    def __init__(self, code, chips, emit, target, amplitude, phase, echo=None, channel_delay=None):
        self.code = code
        self.chips = chips
        self.emit = emit
        self.target = np.asarray(target, dtype=float)
        self.amplitude = amplitude
        self.phase = phase
        self.echo = echo
        self.channel_delay = np.asarray(channel_delay if channel_delay is not None else 0.0, dtype=float)


class Scene:
    def __init__(self, definition):
        self.definition = definition
        self.seed = int(definition.get("seed", 1))
        self.rng = np.random.default_rng(self.seed)
        self.carrier_hz = float(definition["carrier_hz"])
        self.sound_speed_reg = int(round(float(definition["sound_speed"]) * Q16))
        self.sound_speed = self.sound_speed_reg / Q16
        self.aperture_reg = int(round(float(definition["aperture"]) * Q16))
        self.geom = [[quantize_coordinate(v) for v in h] for h in definition["hydrophones"]]
        self.hydrophones = np.array(self.geom, dtype=float) / COORD_SCALE
        self.channels = len(self.geom)
        self.waveform = definition.get("waveform", "switched")
        if self.waveform not in ("switched", "shaped"):
            raise ValueError(f"unknown waveform {self.waveform}")
        # The digitizer's group delay delays every sample and is part of CABLE_DELAY
        self.digitizer_reg = quantize_cable(float(definition.get("digitizer_delay", 0.0)))
        self.cable_reg = [quantize_cable(v) for v in definition.get("cable_delay", [0.0] * self.channels)]
        # Register-only part of CABLE_DELAY, in tag units, which does not delay the signal
        self.register_offset = [0] * self.channels
        self.start_index = int(definition.get("start_index", 0))
        self.frame_count = int(definition.get("frames", 0))
        self.noise_rms = float(definition.get("noise_rms", 0.0))
        self.codes = {}
        for slot in definition["codes"]:
            self.codes[int(slot["slot"])] = code_chips(slot["family"], int(slot["member"]))
        self.pings = []
        for entry in definition["pings"]:
            code = int(entry["code"])
            phase = entry.get("phase")
            if phase is None:
                phase = float(self.rng.uniform(0.0, 2.0 * np.pi))
            self.pings.append(Ping(code, self.codes[code], self.start_index + float(entry["emit"]),
                                   entry["target"], float(entry.get("amplitude", 1 << 20)), float(phase),
                                   entry.get("echo"), entry.get("channel_delay")))
        if definition.get("fraction_sweep"):
            self.align_fraction_sweep()

    def cable_samples(self, ch):
        return (self.cable_reg[ch] + self.digitizer_reg) / CABLE_SCALE

    def travel_samples(self, target):
        distance = np.linalg.norm(self.hydrophones - target[None, :], axis=1)
        return distance / self.sound_speed * SAMPLE_RATE

    def arrivals(self, ping):
        # A ping's own channel delay moves its arrival on that channel alone, as a wrong cable would
        return ping.emit + self.travel_samples(ping.target) + ping.channel_delay

    def align_fraction_sweep(self):
        # Place the digitizer-side arrivals on the 64 fractions k/64 of each channel's own
        # decimation period. The cable delays set channel ch to ch/8 of the period and the
        # emission times add ping p's p/64, so every ping must come from one target.
        first = self.pings[0]
        for ping in self.pings[1:]:
            if not np.allclose(ping.target, first.target):
                raise ValueError("a fraction sweep needs every ping from one target")
        period = 8.0
        arrive = self.arrivals(first) - first.emit
        cables = []
        for ch in range(self.channels):
            base = self.cable_samples(ch)
            want = ch + ch / 8.0 * period
            offset = (want - (arrive[ch] + base)) % period
            cables.append(quantize_cable(base + offset) - self.digitizer_reg)
        self.cable_reg = cables
        for number, ping in enumerate(self.pings):
            ping.emit = period * np.floor(ping.emit / period) + number / 64.0 * period

    def sweep_fractions(self):
        out = []
        for ping in self.pings:
            arrive = self.arrivals(ping)
            for ch in range(self.channels):
                position = (arrive[ch] + self.cable_samples(ch) - ch) % 8.0
                out.append(position / 8.0)
        return out

    def frame_indices(self):
        # Build the index sequence with gaps, stale repeats and wrap
        gaps = {int(g[0]): int(g[1]) for g in self.definition.get("gaps", [])}
        stale = {int(s[0]): int(s[1]) for s in self.definition.get("stale", [])}
        indices = []
        index = self.start_index
        for position in range(self.frame_count):
            if position in stale:
                indices.append((index - stale[position]) % INDEX_MODULUS)
                continue
            if position in gaps:
                index += gaps[position]
            indices.append(index % INDEX_MODULUS)
            index += 1
        return indices

    def time_of(self, indices):
        # Unwrap indices to absolute sample times, one frame at a time, so a gap of up to 2**47 - 1 moves
        # time forward
        return self.start_index + unwrapped_offsets(indices, self.start_index).astype(float)

    def ping_wave(self, ping, times, delay, gain, turn=0.0):
        if self.waveform == "shaped":
            return shaped_wave(ping.chips, self.carrier_hz, ping.phase + turn, times, delay, gain)
        return switched_wave(ping.chips, self.carrier_hz, ping.phase + turn, times, delay, gain)

    def synthesize(self):
        indices = self.frame_indices()
        times = self.time_of(indices)
        wave = np.zeros((len(indices), self.channels))
        for ping in self.pings:
            arrive = self.arrivals(ping)
            for ch in range(self.channels):
                delay = arrive[ch] + self.cable_samples(ch)
                wave[:, ch] += self.ping_wave(ping, times, delay, ping.amplitude)
                if ping.echo:
                    echo_delay = delay + float(ping.echo["delay_ms"]) * 1e-3 * SAMPLE_RATE
                    echo_gain = ping.amplitude * 10.0 ** (float(ping.echo["gain_db"]) / 20.0)
                    wave[:, ch] += self.ping_wave(ping, times, echo_delay, echo_gain, echo_phase(ping.echo))
        if self.noise_rms > 0.0:
            wave += self.rng.normal(0.0, self.noise_rms, size=wave.shape)
        limit = (1 << (SAMPLE_BITS - 1)) - 1
        samples = np.clip(np.rint(wave), -limit - 1, limit).astype(np.int64)
        return indices, samples

    def cable_register(self, ch):
        return self.cable_reg[ch] + self.digitizer_reg + self.register_offset[ch]

    def truth(self):
        # A register offset moves the time that the block must report by the same amount
        out = []
        for number, ping in enumerate(self.pings):
            arrive = self.arrivals(ping)
            reported = [float(arrive[ch]) - self.register_offset[ch] / CABLE_SCALE for ch in range(self.channels)]
            out.append({
                "ping": number,
                "code": ping.code,
                "emit": ping.emit,
                "target": [float(v) for v in ping.target],
                "arrival": reported,
            })
        return out
