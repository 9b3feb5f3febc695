# Ingest, DDC, correlator and detector model

import importlib.util
import pathlib
import re

import numpy as np

TAG_MOD = 1 << 60
FRAC = 4096
INDEX_MOD = 1 << 48
RUN_LEN_MAX = 65535
SINE_SIZE = 1024
SINE_AMPLITUDE = 32767
DDC_TAPS = 63
DDC_DELAY = 31
CFAR_GUARD = 8
CFAR_CELLS = 32
CELL_MANT_BITS = 33
CANDIDATES = 4
FIRST_PATH_NUM = 4135
FIRST_PATH_SHIFT = 16
BIAS_SHIFT = 4
BIAS_ENTRIES = (2048 >> BIAS_SHIFT) + 1
BIAS_LINE = re.compile(r"^\s*8'd(\d+):\s*return\s+(-?)13'sd(\d+)\s*;")
BIAS_SHIFT_LINE = re.compile(r"localparam\s+int\s+unsigned\s+BIAS_SHIFT\s*=\s*(\d+)\s*;")

REPO = pathlib.Path(__file__).resolve().parents[3]


def signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def tag_diff(a, b):
    return signed(a - b, 60)


def saturate(values, bits):
    top = (1 << (bits - 1)) - 1
    return np.clip(values, -top - 1, top)


def quarter_sine():
    k = np.arange(SINE_SIZE // 4)
    return np.rint(SINE_AMPLITUDE * np.sin(2.0 * np.pi * (k + 0.5) / SINE_SIZE)).astype(np.int64)


def load_generator():
    path = REPO / "scripts" / "gen_ddc_tables.py"
    if not path.exists():
        raise FileNotFoundError(f"{path} is missing, so the DDC coefficients are unknown")
    spec = importlib.util.spec_from_file_location("gen_ddc_tables", path)
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return module


def ddc_coefficients():
    coefficients = np.asarray(load_generator().fir_coefficients(), dtype=np.int64)
    if len(coefficients) != DDC_TAPS:
        raise ValueError(f"expected {DDC_TAPS} filter coefficients, got {len(coefficients)}")
    return coefficients


def bias_table(path=None):
    path = pathlib.Path(path) if path else REPO / "rtl" / "lv_detect_bias.svh"
    if not path.exists():
        raise FileNotFoundError(f"{path} is missing, so the bias correction is unknown")
    text = path.read_text()
    shift = BIAS_SHIFT_LINE.search(text)
    if shift and int(shift.group(1)) != BIAS_SHIFT:
        raise ValueError(f"{path.name} indexes by |delta| >> {shift.group(1)}, expected >> {BIAS_SHIFT}")

    # Collect the case items, one per index
    entries = {}
    for line in text.splitlines():
        match = BIAS_LINE.match(line)
        if not match:
            continue
        index = int(match.group(1))
        if index in entries:
            raise ValueError(f"{path.name} gives bias entry {index} twice")
        entries[index] = -int(match.group(3)) if match.group(2) else int(match.group(3))
    if sorted(entries) != list(range(BIAS_ENTRIES)):
        raise ValueError(f"{path.name} holds {len(entries)} bias entries, expected indices 0 to {BIAS_ENTRIES - 1}")
    return [entries[index] for index in range(BIAS_ENTRIES)]


def sine_lookup(p, quarter):
    quadrant = p >> 8
    k = p & 255
    mirrored = quarter[255 - k]
    direct = quarter[k]
    value = np.where((quadrant & 1) == 0, direct, mirrored)
    return np.where(quadrant >= 2, -value, value)


class Config:
    def __init__(self, channels=8, codes=8):
        self.channels = channels
        self.codes = codes
        self.nco_fword = 0
        self.ddc_shift = 17
        self.cable = [0] * channels
        self.code_len = [0] * codes
        self.chips = [np.zeros(0, dtype=np.uint8)] * codes
        self.w_det = 384
        self.holdoff = 2428
        self.alpha = 2048
        self.floor_mant = 0
        self.floor_exp = 0
        self.gate_shift = 4
        self.code_en = 0
        self.epoch = 1


class Ingest:
    """Accepted frames in order, as parallel lists."""

    def __init__(self, indices, samples, config):
        self.index = []
        self.source = []
        self.run_len = []
        self.gap_lo = []
        self.samples = []
        self.gaps = []
        self.stale = []
        self.wraps = []
        last = None
        run_len = 0
        for position, index in enumerate(indices):
            if last is None:
                run_len = 0
                gap_lo = (index - 1) % INDEX_MOD
            else:
                d = signed(index - last, 48)
                if d <= 0:
                    self.stale.append(position)
                    continue
                if d == 1:
                    run_len = min(run_len + 1, RUN_LEN_MAX)
                    if index == 0:
                        self.wraps.append(position)
                else:
                    run_len = 0
                    self.gaps.append(position)
                gap_lo = last
            self.index.append(index)
            self.source.append(position)
            self.run_len.append(run_len)
            self.gap_lo.append(gap_lo)
            self.samples.append(samples[position])
            last = index
        self.samples = np.array(self.samples, dtype=np.int64).reshape(-1, config.channels)
        self.cable = config.cable

    def tag(self, position, ch):
        return (self.index[position] * FRAC - self.cable[ch]) % TAG_MOD


class Ddc:
    """Baseband channel-samples, one per accepted frame."""

    def __init__(self, ingest, config, coefficients=None):
        if coefficients is None:
            coefficients = ddc_coefficients()
        quarter = quarter_sine()
        index = np.array(ingest.index, dtype=np.int64)
        phase = ((index % (1 << 32)) * config.nco_fword) % (1 << 32)
        p = phase >> 22
        sin = sine_lookup(p, quarter)
        cos = sine_lookup((p + 256) % SINE_SIZE, quarter)
        x = ingest.samples
        mixed_i = (x * cos[:, None] + (1 << 14)) >> 15
        mixed_q = (-x * sin[:, None] + (1 << 14)) >> 15
        self.frames = len(index)
        self.channel = (index % 8).astype(np.int64)
        self.i = np.zeros(self.frames, dtype=np.int64)
        self.q = np.zeros(self.frames, dtype=np.int64)
        shift = config.ddc_shift
        # Filter each channel with zero history before the first frame
        for ch in range(config.channels):
            take = np.nonzero(self.channel == ch)[0]
            if len(take) == 0:
                continue
            yi = np.convolve(mixed_i[:, ch], coefficients)[:self.frames][take]
            yq = np.convolve(mixed_q[:, ch], coefficients)[:self.frames][take]
            if shift > 0:
                yi = (yi + (1 << (shift - 1))) >> shift
                yq = (yq + (1 << (shift - 1))) >> shift
            self.i[take] = saturate(yi, 24)
            self.q[take] = saturate(yq, 24)
        self.ingest = ingest

    def tag(self, position):
        ch = int(self.channel[position])
        return (self.ingest.tag(position, ch) - DDC_DELAY * FRAC) % TAG_MOD


def code_kernel(chips, length):
    signs = 1 - 2 * np.asarray(chips[:length], dtype=np.int64)
    k = np.arange(4 * length)
    return signs[length - 1 - k // 4]


class Correlator:
    """Per code, ci, cq and energy of every channel-sample."""

    def __init__(self, ddc, config):
        frames = ddc.frames
        self.ci = np.zeros((config.codes, frames), dtype=np.int64)
        self.cq = np.zeros((config.codes, frames), dtype=np.int64)
        self.energy = np.zeros((config.codes, frames), dtype=np.int64)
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
                kernel = code_kernel(config.chips[code], length)
                self.ci[code, take] = np.convolve(i, kernel)[:len(take)]
                self.cq[code, take] = np.convolve(q, kernel)[:len(take)]
                self.energy[code, take] = np.convolve(power, np.ones(4 * length, dtype=np.int64))[:len(take)]


def cell_value(power):
    shift = max(0, power.bit_length() - CELL_MANT_BITS)
    return (power >> shift) << shift


IDLE, WINDOW, HOLDOFF = range(3)


class Detector:
    __slots__ = ("code", "ch", "length", "bias", "history", "updates", "mode", "w", "count", "candidates",
                 "overflow", "epoch", "newest_phase")

    def __init__(self, code, ch, length, bias=None):
        self.code = code
        self.ch = ch
        self.length = length
        self.bias = bias
        self.reset(None)

    def reset(self, epoch):
        self.history = []
        self.updates = 0
        self.mode = IDLE
        self.w = 0
        self.count = 0
        self.candidates = []
        self.overflow = False
        self.epoch = epoch
        self.newest_phase = 0

    def arrival(self, cut):
        if not self.candidates:
            return None
        out = {"code": self.code, "ch": self.ch, "tag": self.candidates[0][1], "epoch": self.epoch, "cut": cut,
               "overflow": self.overflow}
        # Carrier phase build
        if len(self.candidates[0]) > 2:
            out["phase"] = self.candidates[0][2]
        return out

    def offer(self, value, tag, phase=None):
        entry = (value, tag) if phase is None else (value, tag, phase)
        if not self.candidates:
            self.candidates.append(entry)
            return
        if value <= self.candidates[-1][0]:
            return
        if len(self.candidates) == CANDIDATES:
            self.candidates[-1] = entry
            self.overflow = True
        else:
            self.candidates.append(entry)
        while self.candidates[0][0] << FIRST_PATH_SHIFT < value * FIRST_PATH_NUM:
            self.candidates.pop(0)

    def update(self, value, energy, tag, run_len, config, phase=None):
        # With a phase, a candidate takes the phase of its centre sample, which is the newest one held
        length = self.length
        out = None
        clean = run_len >= 32 * length + 54
        armed = run_len >= 32 * length + 310 and self.updates >= CFAR_CELLS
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
                    numerator = value - a
                    denominator = 2 * b - a - value
                    delta = (FRAC * abs(numerator) + denominator) // (2 * denominator)
                    if numerator < 0:
                        delta = -delta
                    held = None if phase is None else self.newest_phase
                    self.offer(b, (tag - 8 * FRAC + 8 * self.correct(delta)) % TAG_MOD, held)
                if self.w == 4 * length + config.w_det:
                    out = self.arrival(False)
                    self.mode = HOLDOFF
                    self.count = config.holdoff
                    closed = True
                else:
                    self.w += 1
            # Count holdoff from the update after the close, so HOLDOFF updates open nothing
            if self.mode == HOLDOFF and not closed:
                if self.count == 0:
                    self.mode = IDLE
                else:
                    self.count -= 1
            if self.mode == IDLE and armed and self.crosses(value, energy, config):
                self.mode = WINDOW
                self.w = 1
                self.candidates = []
                self.overflow = False
        self.history.insert(0, value)
        del self.history[CFAR_CELLS:]
        if phase is not None:
            self.newest_phase = phase
        self.updates += 1
        return out

    def correct(self, delta):
        if self.bias is None or delta == 0:
            return delta
        step = self.bias[abs(delta) >> BIAS_SHIFT]
        return delta - step if delta > 0 else delta + step

    def crosses(self, value, energy, config):
        reference = sum(self.history[CFAR_GUARD:CFAR_CELLS])
        if value * 4096 <= config.alpha * reference:
            return False
        if value <= config.floor_mant << config.floor_exp:
            return False
        if config.gate_shift < 32 and value << config.gate_shift < 4 * self.length * energy:
            return False
        return True


class FrontEnd:
    """Runs the chain and yields the detector messages in emission order."""

    def __init__(self, indices, samples, config, coefficients=None, correct_bias=True, phase_of=None):
        self.config = config
        self.ingest = Ingest(indices, samples, config)
        self.ddc = Ddc(self.ingest, config, coefficients)
        self.corr = Correlator(self.ddc, config)

        # Carrier phase build, with phase_of mapping the correlation arrays to turns
        self.phase = None if phase_of is None else phase_of(self.corr.ci, self.corr.cq)

        # The bias measurement runs without the table, because the table is derived from it
        self.bias = bias_table() if correct_bias else None
        self.detectors = [[Detector(code, ch, config.code_len[code], self.bias) for ch in range(config.channels)]
                          for code in range(config.codes)]

    def corr_tag(self, position, code):
        return (self.ddc.tag(position) - (32 * self.config.code_len[code] - 4) * FRAC) % TAG_MOD

    def messages(self):
        config = self.config
        ingest = self.ingest
        out = []
        run_start_lo = None
        for position in range(self.ddc.frames):
            ch = int(self.ddc.channel[position])
            run_len = ingest.run_len[position]
            index = ingest.index[position]
            if run_len == 0:
                run_start_lo = ingest.gap_lo[position]
            for code in range(config.codes):
                detector = self.detectors[code][ch]
                if not (config.code_en >> code) & 1:
                    continue
                if detector.epoch != config.epoch:
                    detector.reset(config.epoch)
                ci = int(self.corr.ci[code, position])
                cq = int(self.corr.cq[code, position])
                value = cell_value(ci * ci + cq * cq)
                energy = int(self.corr.energy[code, position])
                phase = None if self.phase is None else int(self.phase[code, position])
                arrival = detector.update(value, energy, self.corr_tag(position, code), run_len, config, phase)
                if arrival is not None:
                    arrival["kind"] = "arrival"
                    arrival["position"] = ingest.source[position]
                    arrival["count"] = 0
                    out.append(arrival)
            held = run_len < 8
            out.append({
                "kind": "marker",
                "ch": ch,
                "position": ingest.source[position],
                "disc": run_len == 0,
                "gap_lo": ingest.gap_lo[position] * FRAC % TAG_MOD,
                "gap_hi": index * FRAC % TAG_MOD,
                "time": (run_start_lo if held else index) * FRAC % TAG_MOD,
                "epoch": config.epoch,
            })
        return out
