# Compact-array plane-wave source

import math

import numpy as np

from . import signal

ELEMENTS = 8
ELEM_SCALE = 1 << 24
TRIM_SCALE = 1 << 16
ELEM_LIMIT_M = 1.0
DECIMATION = 8


def quantize_element(metres):
    return int(round(float(metres) * ELEM_SCALE))


def quantize_trim(turns):
    value = int(round(float(turns) * TRIM_SCALE))
    return (value + TRIM_SCALE // 2) % TRIM_SCALE - TRIM_SCALE // 2


def unit(vector):
    vector = np.asarray(vector, dtype=float)
    norm = float(np.linalg.norm(vector))
    if norm == 0.0:
        raise ValueError("a direction must not be the zero vector")
    return vector / norm


def direction(off_axis_deg, azimuth_deg=0.0, below=False):
    """Unit vector at off_axis_deg from +z (or -z when below), azimuth measured from +x towards +y."""
    theta = math.radians(off_axis_deg)
    phi = math.radians(azimuth_deg)
    z = math.cos(theta)
    return [math.sin(theta) * math.cos(phi), math.sin(theta) * math.sin(phi), -z if below else z]


def aperture_of(elements, mask):
    chosen = [np.asarray(elements[ch], dtype=float) for ch in range(len(elements)) if (mask >> ch) & 1]
    return max((float(np.linalg.norm(a - b)) for a in chosen for b in chosen), default=0.0)


def array_word(mask, planar=False, below=False):
    return (mask & 0xFF) | int(bool(planar)) << 8 | int(bool(below)) << 9


class Scene(signal.Scene):
    """A Levee-TDOA scene with elements in place of hydrophones and a direction in place of each target.

    The wavefront of a ping crosses the array frame's origin at its emit time. Keys beyond the
    Levee-TDOA ones: elements (metres, up to 8), direction, range (metres, for a curved wavefront),
    radial_speed (m/s, positive while the source comes nearer), true_sound_speed, array (mask, planar,
    below), phase_trim (turns, the values written to PHASE_TRIM), snr_db (per-sample) and silent. A ping
    may override direction, range and radial_speed, and its echo may carry its own direction and range.
    """

    def __init__(self, definition):
        given = [[float(v) for v in entry] for entry in definition["elements"]]
        if not 1 <= len(given) <= ELEMENTS:
            raise ValueError(f"a scene has 1 to {ELEMENTS} elements, not {len(given)}")
        for ch, entry in enumerate(given):
            if len(entry) != 3 or float(np.linalg.norm(entry)) > ELEM_LIMIT_M:
                raise ValueError(f"element {ch} at {entry} is not a point within {ELEM_LIMIT_M} m of the origin")
        elements = given + [[0.0, 0.0, 0.0]] * (ELEMENTS - len(given))
        array = definition.get("array", {})
        mask = int(array.get("mask", (1 << len(given)) - 1))

        # Let the Levee-TDOA scene read everything it knows, then replace its geometry
        base = dict(definition)
        base["hydrophones"] = elements
        base.setdefault("waveform", "shaped")
        base.setdefault("aperture", aperture_of(elements, mask))
        base["pings"] = [dict(entry, target=[0.0, 0.0, 0.0]) for entry in definition["pings"]]
        base.pop("fraction_sweep", None)
        super().__init__(base)
        self.definition = definition

        self.elem = [[quantize_element(v) for v in entry] for entry in elements]
        self.elements = np.array(self.elem, dtype=float) / ELEM_SCALE
        self.mask = mask
        self.planar = bool(array.get("planar", False))
        self.below = bool(array.get("below", False))
        trims = [float(v) for v in definition.get("phase_trim", [])]
        self.trim_reg = [quantize_trim(v) for v in trims + [0.0] * (ELEMENTS - len(trims))]
        self.true_speed = float(definition.get("true_sound_speed", self.sound_speed))
        self.silent = {int(ch) for ch in definition.get("silent", [])}

        # Keep times from an origin on the decimation grid, because float64 rounds absolute times
        # near 2**48 to 1/16 sample
        self.origin = self.start_index - self.start_index % DECIMATION

        # Give each ping its own path
        for ping, entry in zip(self.pings, definition["pings"]):
            ping.offset = self.start_index % DECIMATION + float(entry["emit"])
            ping.direction = unit(entry.get("direction", definition.get("direction", [0.0, 0.0, 1.0])))
            source_range = entry.get("range", definition.get("range"))
            ping.range = None if source_range is None else float(source_range)
            ping.radial_speed = float(entry.get("radial_speed", definition.get("radial_speed", 0.0)))

        if definition.get("fraction_sweep"):
            self.align_fraction_sweep()
        if definition.get("snr_db") is not None:
            self.noise_rms = math.sqrt(self.ping_power() / 10.0 ** (float(definition["snr_db"]) / 10.0))

    # Paths

    def path_samples(self, unit_vector, source_range):
        # Travel time beyond that to the origin, in input samples
        b = self.elements
        if source_range is None:
            metres = -(b @ unit_vector)
        else:
            source = source_range * unit_vector
            metres = np.linalg.norm(b - source[None, :], axis=1) - source_range
        return metres / self.true_speed * signal.SAMPLE_RATE

    def relative_arrivals(self, ping, base=0):
        return (ping.offset - base) + self.path_samples(ping.direction, ping.range) + ping.channel_delay

    def arrivals(self, ping):
        return self.origin + self.relative_arrivals(ping)

    def echo_path(self, ping):
        echo = ping.echo
        unit_vector = unit(echo["direction"]) if "direction" in echo else ping.direction
        source_range = echo.get("range", ping.range if "direction" not in echo else None)
        return unit_vector, source_range

    def relative_echo_arrivals(self, ping, base=0):
        lag = float(ping.echo["delay_ms"]) * 1e-3 * signal.SAMPLE_RATE
        return (ping.offset - base) + lag + self.path_samples(*self.echo_path(ping)) + ping.channel_delay

    def align_fraction_sweep(self):
        # As the Levee-TDOA sweep, on times from the origin
        first = self.pings[0]
        for ping in self.pings[1:]:
            if (not np.allclose(ping.direction, first.direction) or ping.range != first.range
                    or ping.radial_speed != first.radial_speed):
                raise ValueError("a fraction sweep needs every ping on one path")
        period = float(DECIMATION)
        arrive = self.relative_arrivals(first) - first.offset
        cables = []
        for ch in range(self.channels):
            base = self.cable_samples(ch)
            want = ch + ch / 8.0 * period
            offset = (want - (arrive[ch] + base)) % period
            cables.append(signal.quantize_cable(base + offset) - self.digitizer_reg)
        self.cable_reg = cables
        for number, ping in enumerate(self.pings):
            ping.offset = period * math.floor(ping.offset / period) + number / 64.0 * period
            ping.emit = self.origin + ping.offset

    def relative_times(self, indices):
        # Exact sample times from the origin, unwrapped as Scene.time_of does
        offsets = signal.unwrapped_offsets(indices, self.start_index)
        return (offsets + self.start_index % DECIMATION).astype(float)

    # Synthesis

    def trim_turn(self, ch):
        # The element's carrier leads by -trim, which PHASE_TRIM adds back
        return -2.0 * math.pi * self.trim_reg[ch] / TRIM_SCALE

    def doppler_delay(self, ping, times, delay):
        # Compress the ping about its arrival, so a source closing at v is heard at f * c / (c - v)
        if ping.radial_speed == 0.0:
            return delay
        return times - (times - delay) / (1.0 - ping.radial_speed / self.true_speed)

    def element_wave(self, ping, ch, times):
        out = np.zeros(len(times))
        if ch in self.silent:
            return out
        turn = self.trim_turn(ch)

        # Take whole multiples of 2**32 samples off both times and delays, because after a gap near
        # 2**47 samples float64 holds them only to 1/32 sample
        base = math.floor(ping.offset) - math.floor(ping.offset) % (1 << 32)
        times = times - base
        delay = self.relative_arrivals(ping, base)[ch] + self.cable_samples(ch)
        out += self.ping_wave(ping, times, self.doppler_delay(ping, times, delay), ping.amplitude, turn)
        if ping.echo:
            echo_delay = self.relative_echo_arrivals(ping, base)[ch] + self.cable_samples(ch)
            gain = ping.amplitude * 10.0 ** (float(ping.echo["gain_db"]) / 20.0)
            out += self.ping_wave(ping, times, self.doppler_delay(ping, times, echo_delay), gain,
                                  turn + signal.echo_phase(ping.echo))
        return out

    def clean_wave(self, times):
        wave = np.zeros((len(times), self.channels))
        for ping in self.pings:
            for ch in range(self.channels):
                wave[:, ch] += self.element_wave(ping, ch, times)
        return wave

    def ping_power(self):
        # Mean power of each direct ping over its own span, as the float64 model measures SNR
        powers = []
        for ping in self.pings:
            arrive = self.relative_arrivals(ping)
            length = len(ping.chips) * signal.SAMPLES_PER_CHIP
            for ch in range(self.channels):
                if ch in self.silent:
                    continue
                delay = arrive[ch] + self.cable_samples(ch)
                times = np.arange(math.ceil(delay), math.floor(delay + length), dtype=float)
                wave = self.ping_wave(ping, times, delay, ping.amplitude)
                powers.append(float(np.mean(wave ** 2)))
        return float(np.mean(powers))

    def synthesize(self, noise=True):
        indices = self.frame_indices()
        times = self.relative_times(indices)
        wave = self.clean_wave(times)
        if noise and self.noise_rms > 0.0:
            wave += self.rng.normal(0.0, self.noise_rms, size=wave.shape)
        limit = (1 << (signal.SAMPLE_BITS - 1)) - 1
        samples = np.clip(np.rint(wave), -limit - 1, limit).astype(np.int64)
        return indices, samples

    # Registers and truth

    def bank(self):
        """The shadowed registers of one geometry bank, as integers."""
        return {
            "elements": [list(entry) for entry in self.elem],
            "sound_speed": self.sound_speed_reg,
            "aperture": self.aperture_reg,
            "mask": self.mask,
            "planar": self.planar,
            "below": self.below,
            "trim": list(self.trim_reg),
        }

    def heard(self):
        return [ch for ch in range(self.channels) if ch not in self.silent]

    def truth(self):
        # Add the true direction and fine differences against the earliest element that hears the ping.
        # Times from start_index are exact, while the Levee-TDOA arrival is rounded far from index 0.
        out = super().truth()
        carrier = self.carrier_hz / signal.SAMPLE_RATE
        shift = self.start_index % DECIMATION
        for entry, ping in zip(out, self.pings):
            tau = self.relative_arrivals(ping) - shift
            reference = min(self.heard(), key=lambda ch: tau[ch])
            entry["direction"] = [float(v) for v in ping.direction]
            entry["range"] = ping.range
            entry["radial_speed"] = ping.radial_speed
            entry["ref_ch"] = reference
            entry["tau"] = [float(v) for v in tau]
            entry["from_start"] = [float(tau[ch] - self.register_offset[ch] / signal.CABLE_SCALE)
                                   for ch in range(self.channels)]
            entry["fine"] = [float(carrier * (tau[ch] - tau[reference])) for ch in range(self.channels)]
            if ping.echo:
                echo_tau = self.relative_echo_arrivals(ping) - shift
                echo_reference = min(self.heard(), key=lambda ch: echo_tau[ch])
                entry["echo_direction"] = [float(v) for v in self.echo_path(ping)[0]]
                entry["echo_ref_ch"] = echo_reference
                entry["echo_tau"] = [float(v) for v in echo_tau]
                entry["echo_from_start"] = [float(echo_tau[ch] - self.register_offset[ch] / signal.CABLE_SCALE)
                                            for ch in range(self.channels)]
        return out


def true_fine(entry, reference, carrier_hz, path="tau"):
    """Exact F_i = f_c (tau_i - tau_ref) in cycles, against any reference element (path "echo_tau" for an echo)."""
    tau = entry[path]
    return [carrier_hz / signal.SAMPLE_RATE * (tau[ch] - tau[reference]) for ch in range(len(tau))]
