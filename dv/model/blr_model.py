# Bichir-LRP reference model

from dataclasses import dataclass, field
from fractions import Fraction

import numpy as np

NUM_BEAMS = 8
M_MIN = 7
M_MAX = 12
DMAX = 64
F = 40
ADC_MAX = 4095
PERIODS_MAX = 65536
CHIP_DIVS = (1, 2, 4, 8)
ENTRY_BYTES = 0x41000
RING_ENTRIES = 16
DIAG_SAMPLES = 4096
MAX_ECHOES = 4
MANT_MIN = -(1 << 31)
MANT_MAX = (1 << 31) - 1

# Rounding window of the hardware tie rule, in 2^-F correlation LSB
TIE_WINDOW = 1 << 24

TRANSFORM_SLOT = {7: 384, 8: 544, 9: 896, 10: 1728, 11: 3584, 12: 7424}

DESC_OFF = 0x0000
HDR_OFF = 0x0080
HDR_STRIDE = 0x0080
HDR_WORDS = 16
PROF_OFF = 0x1000
PROF_STRIDE = 0x8000

DESC_VALID_BIT = 32
DESC_ERROR_BIT = 33
DESC_DIAG_BIT = 34

MASK64 = (1 << 64) - 1
FRAC_MASK = (1 << F) - 1


def to_unsigned(value, width):
    return value & ((1 << width) - 1)


def to_signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


# Frame configuration
@dataclass
class FrameConfig:
    m: int = 12
    chip_div: int = 1
    periods: int = 64
    poly: int = 0x1053
    phase: int = 0
    bg_lo: int = 3840
    bg_hi: int = 4094
    echo_k: int = 6
    delay: list = field(default_factory=lambda: [0] * NUM_BEAMS)
    diag: bool = False
    # Byte addresses, multiples of 4 KiB (the register fields are bits 31:12)
    ring_base: int = 0
    ring_stride: int = ENTRY_BYTES

    @property
    def n(self):
        return (1 << self.m) - 1

    @property
    def win_len(self):
        return self.bg_hi - self.bg_lo + 1

    @property
    def period_len(self):
        return self.n * self.chip_div

    @property
    def frame_len(self):
        return self.periods * self.n * self.chip_div

    @property
    def poly_masked(self):
        return self.poly & self.n

    @property
    def start_state(self):
        return start_state_for_phase(self.m, self.poly, self.phase)

    @property
    def bg_lo_addr(self):
        return readout_addr(self.m, self.poly, self.bg_lo)

    def guard_key(self):
        return (self.m, self.poly_masked, self.phase, self.chip_div, bool(self.diag))


# Code generator
def parity(value):
    return bin(value).count("1") & 1


def lfsr_step(m, poly, state):
    mask = (1 << m) - 1
    feedback = parity(state & poly & mask)
    return (state >> 1) | (feedback << (m - 1))


def lfsr_states(m, poly, start_state, count):
    states = []
    state = start_state
    for _ in range(count):
        states.append(state)
        state = lfsr_step(m, poly, state)
    return states


def start_state_for_phase(m, poly, phase):
    state = 1
    for _ in range(phase):
        state = lfsr_step(m, poly, state)
    return state


def code_states(m, poly, phase):
    n = (1 << m) - 1
    return lfsr_states(m, poly, start_state_for_phase(m, poly, phase), n)


def code_bits(m, poly, phase):
    return [state & 1 for state in code_states(m, poly, phase)]


def lfsr_period_ok(m, poly):
    n = (1 << m) - 1
    state = 1
    for step in range(1, n + 1):
        state = lfsr_step(m, poly, state)
        if state == 1:
            return step == n
    return False


def readout_step(m, poly, addr):
    mask = (1 << m) - 1
    taps = (1 << (m - 1)) | ((poly & mask) >> 1)
    return (addr >> 1) ^ (taps if addr & 1 else 0)


def readout_addrs(m, poly):
    # Word address of lag d after the transform, r(d) = -H[c_d]
    n = (1 << m) - 1
    addrs = []
    addr = 1
    for _ in range(n):
        addrs.append(addr)
        addr = readout_step(m, poly, addr)
    return addrs


def readout_addr(m, poly, lag):
    addr = 1
    for _ in range(lag):
        addr = readout_step(m, poly, addr)
    return addr


# Diagnostic alignment pattern, one bit per chip from the start of a frame or guard
def diag_chip(chip):
    pos = chip % 100
    group = pos // 10 + 1
    return 1 if pos % 10 >= 10 - group else 0


def diag_bits(count):
    return [diag_chip(chip) for chip in range(count)]


# Configuration check
def check_config(cfg, m_max=M_MAX):
    reasons = []
    m_ok = M_MIN <= cfg.m <= m_max
    if not m_ok:
        reasons.append(f"M {cfg.m} outside {M_MIN} to {m_max}")
    if cfg.chip_div not in CHIP_DIVS:
        reasons.append(f"CHIP_DIV {cfg.chip_div} not 1, 2, 4 or 8")
    if cfg.periods == 0 or cfg.periods > PERIODS_MAX:
        reasons.append(f"PERIODS {cfg.periods} zero or above {PERIODS_MAX}")
    elif cfg.periods * cfg.chip_div > PERIODS_MAX:
        reasons.append(f"PERIODS x D {cfg.periods * cfg.chip_div} above {PERIODS_MAX}")
    if cfg.bg_hi < cfg.bg_lo:
        reasons.append(f"BG_HI {cfg.bg_hi} below BG_LO {cfg.bg_lo}")
    if cfg.ring_stride < ENTRY_BYTES:
        reasons.append(f"RING_STRIDE {cfg.ring_stride:#x} below {ENTRY_BYTES:#x}")
    if cfg.ring_base + RING_ENTRIES * cfg.ring_stride > (1 << 32):
        reasons.append("RING_BASE + 16 x RING_STRIDE above 2^32")
    if m_ok:
        n = cfg.n
        if cfg.phase >= n:
            reasons.append(f"PHASE {cfg.phase} not below N {n}")
        if cfg.bg_hi >= n:
            reasons.append(f"BG_HI {cfg.bg_hi} not below N {n}")
        if cfg.bg_hi >= cfg.bg_lo:
            need = 8 * TRANSFORM_SLOT[cfg.m] + cfg.win_len
            if cfg.periods * n * cfg.chip_div < need:
                reasons.append(f"frame of {cfg.periods * n * cfg.chip_div} samples below {need}")
        if not lfsr_period_ok(cfg.m, cfg.poly):
            reasons.append(f"POLY {cfg.poly:#x} has no period {n} from state 1")
    return (not reasons, reasons)


def guard_periods(prev_period_len, new_period_len):
    return max(1, -(-prev_period_len // new_period_len))


# Emitter timeline
def emitter_chip_bits(cfg, chips):
    # Chip bits from the start of a frame or guard
    if cfg.diag:
        return diag_bits(chips)
    code = code_bits(cfg.m, cfg.poly, cfg.phase)
    return [code[chip % cfg.n] for chip in range(chips)]


def emitter_samples(cfg, prev_period_len, frames):
    # e(n) from the first guard sample for a start from idle, guard then frames
    guard = guard_periods(prev_period_len, cfg.period_len)
    bits = []
    for length in [guard * cfg.period_len] + [cfg.frame_len] * frames:
        chips = emitter_chip_bits(cfg, length // cfg.chip_div)
        for bit in chips:
            bits.extend([bit] * cfg.chip_div)
    return bits


def frame_starts(cfg, prev_period_len, frames):
    # Emitter sample index of every frame start, counted from the first guard sample
    guard_len = guard_periods(prev_period_len, cfg.period_len) * cfg.period_len
    return [guard_len + index * cfg.frame_len for index in range(frames)]


# Receive rule
def frame_samples_from_stream(cfg, adc, frame_start):
    # Samples of each beam that the receive rule assigns to the frame, in order
    out = []
    for beam, stream in enumerate(adc):
        first = frame_start + cfg.delay[beam]
        out.append(list(stream[first:first + cfg.frame_len]))
    return out


# Receive windows and incomplete frames, all in clock cycles
GAP_REPORT_CYCLES = 100


def receive_windows(cfg, frame_start):
    # [first, end) cycle of every beam's window, frame_start being the frame's first emitter cycle
    return [(frame_start + delay, frame_start + delay + cfg.frame_len) for delay in cfg.delay]


def windows_close(cfg, frame_start):
    # First cycle after the windows of every beam
    return frame_start + cfg.frame_len + max(cfg.delay)


def gap_cycles(cfg, frame_start, valid):
    # Cycles without valid in the frame's windows, per beam
    out = []
    for first, end in receive_windows(cfg, frame_start):
        if end > len(valid):
            raise ValueError(f"valid known up to cycle {len(valid)}, window ends at {end}")
        out.append([first + int(index) for index in np.flatnonzero(np.asarray(valid[first:end]) == 0)])
    return out


def frame_complete(cfg, frame_start, valid):
    return not any(gap_cycles(cfg, frame_start, valid))


def frame_clip_counts(cfg, frame_start, adc, valid):
    # Valid samples at 0 or 4095 in the frame's window of every beam
    counts = []
    for beam, (first, end) in enumerate(receive_windows(cfg, frame_start)):
        values = np.asarray(adc[beam][first:end], dtype=np.int64)
        taken = np.asarray(valid[first:end]) != 0
        counts.append(int(np.count_nonzero(taken & ((values == 0) | (values == ADC_MAX)))))
    return counts


@dataclass
class FrameOutcome:
    number: int
    start: int
    cfg: FrameConfig
    complete: bool
    clips: list
    gaps: list
    # The discard is counted in one cycle from closes to deadline, both included
    closes: int
    deadline: int


def frame_outcomes(frames, adc, valid):
    """Outcome of every frame timed, frames being (number, first emitter cycle, configuration)."""
    out = []
    for number, start, cfg in frames:
        gaps = gap_cycles(cfg, start, valid)
        out.append(FrameOutcome(
            number=number,
            start=start,
            cfg=cfg,
            complete=not any(gaps),
            clips=frame_clip_counts(cfg, start, adc, valid),
            gaps=gaps,
            closes=windows_close(cfg, start),
            deadline=start + cfg.frame_len - 1 + GAP_REPORT_CYCLES,
        ))
    return out


def clip_totals(outcomes):
    # CLIP[b] over the frames given: a sample in two windows counts in both
    return [sum(outcome.clips[beam] for outcome in outcomes) for beam in range(NUM_BEAMS)]


def chip_sums(cfg, samples, kind="auto"):
    """x[b][k] for every beam given.

    kind "periodic": per beam N x D samples of one period of the received
    waveform, sample i arriving DELAY[b] + i samples after the emitter's
    chip 0, repeated for every period of the frame.
    kind "frame": per beam the PERIODS x N x D samples that the receive rule
    assigns to the frame, in order.
    """
    n, div = cfg.n, cfg.chip_div
    out = []
    for beam_samples in samples:
        values = np.asarray(beam_samples, dtype=np.int64)
        mode = kind
        if mode == "auto":
            if len(values) == n * div:
                mode = "periodic"
            elif len(values) == cfg.frame_len:
                mode = "frame"
            else:
                raise ValueError(f"{len(values)} samples fit neither a period nor a frame")
        if mode == "periodic":
            if len(values) != n * div:
                raise ValueError("a periodic scene holds N x D samples")
            sums = values.reshape(n, div).sum(axis=1) * cfg.periods
        elif mode == "frame":
            if len(values) != cfg.frame_len:
                raise ValueError("a frame holds PERIODS x N x D samples")
            sums = values.reshape(cfg.periods, n, div).sum(axis=(0, 2))
        else:
            raise ValueError(f"unknown kind {kind}")
        out.append([int(value) for value in sums])
    return out


def clip_counts(cfg, samples, kind="auto"):
    counts = []
    for beam_samples in samples:
        values = np.asarray(beam_samples, dtype=np.int64)
        clipped = int(np.count_nonzero((values == 0) | (values == ADC_MAX)))
        periodic = kind == "periodic" or (kind == "auto" and len(values) == cfg.period_len)
        counts.append(clipped * cfg.periods if periodic else clipped)
    return counts


def diag_capture(cfg, samples, kind="auto"):
    # Raw samples of a diagnostic frame, the first min(4096, frame length) per beam
    count = min(DIAG_SAMPLES, cfg.frame_len)
    out = []
    for beam_samples in samples:
        values = list(beam_samples)
        periodic = kind == "periodic" or (kind == "auto" and len(values) == cfg.period_len)
        if periodic:
            reps = -(-count // len(values))
            values = values * reps
        out.append([int(value) for value in values[:count]])
    return out


def bank_words(cfg, x):
    # Bank image of one beam: word S holds x[k] for the chip whose state is S
    words = [0] * (1 << cfg.m)
    for k, state in enumerate(code_states(cfg.m, cfg.poly, cfg.phase)):
        words[state] = x[k]
    return words


# Correlation
def correlate(x, code):
    values = np.asarray(x, dtype=np.int64)
    bipolar = 2 * np.asarray(code, dtype=np.int64) - 1
    n = len(values)
    out = []
    for lag in range(n):
        out.append(int(np.dot(values, np.roll(bipolar, lag))))
    return out


def walsh_hadamard(words):
    # H[u] = sum over S of X[S] (-1)^parity(u & S)
    data = [int(value) for value in words]
    size = len(data)
    step = 1
    while step < size:
        for base in range(0, size, 2 * step):
            for index in range(base, base + step):
                a, b = data[index], data[index + step]
                data[index], data[index + step] = a + b, a - b
        step *= 2
    return data


# Rounding
def rne_div(num, den):
    # Round num/den to the nearest integer, ties to even (den > 0)
    quot, rem = divmod(num, den)
    twice = 2 * rem
    if twice > den or (twice == den and quot & 1):
        quot += 1
    return quot


def round_hw(value_scaled, shift):
    # Tie rule of the specification on a value in 2^-F correlation LSB
    total = shift + F
    quot = value_scaled >> total
    discarded = value_scaled - (quot << total)
    half = 1 << (total - 1)
    if half <= discarded < half + TIE_WINDOW:
        return quot + (quot & 1)
    if discarded >= half + TIE_WINDOW:
        return quot + 1
    return quot


def smallest_shift(numerators, den):
    # Smallest s >= 0 with RNE(v / 2^s) in the 32-bit range for every v = num / den
    high = max(numerators)
    low = min(numerators)
    shift = 0
    while True:
        scale = den << shift
        if rne_div(high, scale) <= MANT_MAX and rne_div(low, scale) >= MANT_MIN:
            return shift
        shift += 1


# Post-processing
@dataclass
class BeamResult:
    e1: int = 0
    e2: int = 0
    m1: list = field(default_factory=list)
    m2: list = field(default_factory=list)
    mean_int: int = 0
    mean_frac: int = 0
    noise_int: int = 0
    noise_frac: int = 0
    echoes: list = field(default_factory=list)
    s1: int = 0
    s2: int = 0
    r: list = field(default_factory=list)
    mean_scaled: int = 0
    noise_scaled: int = 0
    window_sum: int = 0

    @property
    def mean_t(self):
        return Fraction(self.mean_scaled, 1 << F)

    @property
    def noise_t(self):
        return Fraction(self.noise_scaled, 1 << F)


def window_stats(r, cfg):
    # Window sum, mean_t and noise_t, both in 2^-F units
    width = cfg.win_len
    window = r[cfg.bg_lo:cfg.bg_hi + 1]
    total = sum(window)
    mean_scaled = (total << F) // width
    deviation = sum(abs((value << F) - mean_scaled) for value in window)
    noise_scaled = deviation // width
    return total, mean_scaled, noise_scaled


def echo_offset(y_minus, y_zero, y_plus):
    diff = y_plus - y_minus
    den = 2 * y_zero - y_minus - y_plus
    magnitude = (128 * abs(diff)) // den
    return magnitude if diff > 0 else -magnitude


def echo_list(r, cfg, mean_scaled, noise_scaled, m1):
    n = len(r)
    found = []
    for lag in range(n):
        value = r[lag]
        before = r[(lag - 1) % n]
        after = r[(lag + 1) % n]
        if not (value > before and value >= after):
            continue
        excess = (value << F) - mean_scaled
        if excess > cfg.echo_k * noise_scaled:
            found.append(lag)
    found.sort(key=lambda lag: (-r[lag], lag))
    echoes = []
    for lag in found[:MAX_ECHOES]:
        offset = echo_offset(r[(lag - 1) % n], r[lag], r[(lag + 1) % n])
        echoes.append((lag, offset, m1[lag]))
    return echoes


def post_beam(r, cfg, rcorr=True, echo=True):
    r = [int(value) for value in r]
    n = len(r)
    width = cfg.win_len
    total, mean_scaled, noise_scaled = window_stats(r, cfg)

    # Profile 1, exact v(d) = (r(d) W - sum) / W
    v_num = [value * width - total for value in r]
    s1 = smallest_shift(v_num, width)
    m1 = [rne_div(num, width << s1) for num in v_num]
    e1 = s1 - (cfg.m - 1)

    # Profile 2, v(d) d^2 with lag 0 zero
    if rcorr:
        v2_num = [num * lag * lag for lag, num in enumerate(v_num)]
        s2 = smallest_shift(v2_num, width)
        m2 = [rne_div(num, width << s2) for num in v2_num]
        e2 = s2 - (cfg.m - 1)
    else:
        s2, e2 = 0, 0
        m2 = [0] * n

    echoes = echo_list(r, cfg, mean_scaled, noise_scaled, m1) if echo else []
    return BeamResult(
        e1=e1,
        e2=e2,
        m1=m1,
        m2=m2,
        mean_int=mean_scaled >> F,
        mean_frac=mean_scaled & FRAC_MASK,
        noise_int=noise_scaled >> F,
        noise_frac=noise_scaled & FRAC_MASK,
        echoes=echoes,
        s1=s1,
        s2=s2,
        r=r,
        mean_scaled=mean_scaled,
        noise_scaled=noise_scaled,
        window_sum=total,
    )


def post_beam_hw(r, cfg, s1, s2):
    # Profiles by the hardware tie rule from v_t, for the self-check of the rule
    _, mean_scaled, _ = window_stats(r, cfg)
    v_t = [(int(value) << F) - mean_scaled for value in r]
    m1 = [round_hw(value, s1) for value in v_t]
    m2 = [round_hw(value * lag * lag, s2) for lag, value in enumerate(v_t)]
    return m1, m2


def model_frame(cfg, x, rcorr=True, echo=True):
    code = code_bits(cfg.m, cfg.poly, cfg.phase)
    return [post_beam(correlate(beam_x, code), cfg, rcorr, echo) for beam_x in x]


# Float reference
def numpy_reference(x, code, cfg):
    values = np.asarray(x, dtype=np.float64)
    bipolar = 2.0 * np.asarray(code, dtype=np.float64) - 1.0
    r = np.real(np.fft.ifft(np.fft.fft(values) * np.conj(np.fft.fft(bipolar))))
    mean = r[cfg.bg_lo:cfg.bg_hi + 1].mean()
    p1 = (r - mean) / float(1 << (cfg.m - 1))
    lags = np.arange(len(r), dtype=np.float64)
    p2 = p1 * lags * lags
    return p1, p2


# Record layout
def descriptor_words(cfg, frame_num, valid=True, error=False):
    word0 = to_unsigned(frame_num, 32)
    word0 |= int(valid) << DESC_VALID_BIT
    word0 |= int(error) << DESC_ERROR_BIT
    word0 |= int(bool(cfg.diag)) << DESC_DIAG_BIT
    word0 |= (cfg.m & 0xF) << 40
    word0 |= (cfg.chip_div & 0xF) << 48
    word1 = to_unsigned(cfg.periods, 17)
    word1 |= (cfg.bg_lo & 0xFFF) << 32
    word1 |= (cfg.bg_hi & 0xFFF) << 48
    return [word0, word1]


def header_words(beam, result, clip):
    words = [0] * HDR_WORDS
    word0 = to_unsigned(result.e1, 8)
    word0 |= to_unsigned(result.e2, 8) << 8
    word0 |= len(result.echoes) << 16
    word0 |= beam << 24
    word0 |= to_unsigned(clip, 28) << 32
    words[0] = word0
    words[1] = to_unsigned(result.mean_int, 64)
    words[2] = result.mean_frac
    words[3] = to_unsigned(result.noise_int, 64)
    words[4] = result.noise_frac
    for index, (lag, offset, amplitude) in enumerate(result.echoes):
        words[8 + index] = lag | (to_unsigned(offset, 16) << 16) | (to_unsigned(amplitude, 32) << 32)
    return words


def profile_word(m1, m2):
    return to_unsigned(m1, 32) | (to_unsigned(m2, 32) << 32)


def diag_header_words(beam, clip):
    words = [0] * HDR_WORDS
    words[0] = (beam << 24) | (to_unsigned(clip, 28) << 32)
    return words


def diag_profile_words(raw):
    words = []
    for base in range(0, len(raw), 4):
        word = 0
        for index, value in enumerate(raw[base:base + 4]):
            word |= (value & 0xFFF) << (16 * index)
        words.append(word)
    return words


def frame_record(cfg, beams, clip_counts, frame_num, error=False):
    """Every word of one entry, byte offset within the entry -> 64-bit value.

    For a diagnostic configuration, beams holds the raw samples of every beam
    (see diag_capture) instead of BeamResult objects.
    """
    record = {}
    for index, word in enumerate(descriptor_words(cfg, frame_num, True, error)):
        record[DESC_OFF + 8 * index] = word
    for beam in range(NUM_BEAMS):
        header_base = HDR_OFF + HDR_STRIDE * beam
        profile_base = PROF_OFF + PROF_STRIDE * beam
        if cfg.diag:
            header = diag_header_words(beam, clip_counts[beam])
            profile = diag_profile_words(beams[beam])
        else:
            result = beams[beam]
            header = header_words(beam, result, clip_counts[beam])
            profile = [profile_word(a, b) for a, b in zip(result.m1, result.m2)]
        for index, word in enumerate(header):
            record[header_base + 8 * index] = word
        for index, word in enumerate(profile):
            record[profile_base + 8 * index] = word
    return record


def entry_address(cfg, index):
    return cfg.ring_base + (index % RING_ENTRIES) * cfg.ring_stride


# Decoding
def decode_descriptor(word0, word1):
    return {
        "frame_num": word0 & 0xFFFFFFFF,
        "valid": (word0 >> DESC_VALID_BIT) & 1,
        "error": (word0 >> DESC_ERROR_BIT) & 1,
        "diag": (word0 >> DESC_DIAG_BIT) & 1,
        "m": (word0 >> 40) & 0xF,
        "chip_div": (word0 >> 48) & 0xF,
        "periods": word1 & 0x1FFFF,
        "bg_lo": (word1 >> 32) & 0xFFF,
        "bg_hi": (word1 >> 48) & 0xFFF,
    }


def decode_header(words):
    word0 = words[0]
    count = (word0 >> 16) & 0x7
    echoes = []
    for index in range(min(count, MAX_ECHOES)):
        word = words[8 + index]
        echoes.append((word & 0xFFF, to_signed(word >> 16, 16), to_signed(word >> 32, 32)))
    return {
        "e1": to_signed(word0, 8),
        "e2": to_signed(word0 >> 8, 8),
        "echo_count": count,
        "beam": (word0 >> 24) & 0x7,
        "clip": (word0 >> 32) & ((1 << 28) - 1),
        "mean_int": to_signed(words[1], 64),
        "mean_frac": words[2] & FRAC_MASK,
        "noise_int": to_signed(words[3], 64),
        "noise_frac": words[4] & FRAC_MASK,
        "echoes": echoes,
    }


def decode_profile_word(word):
    return to_signed(word, 32), to_signed(word >> 32, 32)


def decode_diag_word(word):
    return [(word >> (16 * index)) & 0xFFFF for index in range(4)]
