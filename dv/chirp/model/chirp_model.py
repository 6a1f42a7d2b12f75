# Chirped ranging engine reference model

import math
from dataclasses import dataclass, field
from fractions import Fraction
from functools import lru_cache
from itertools import accumulate

import numpy as np

# Sizes and limits
MAX_CHANNELS = 8
LOG_N_MIN = 8
LOG_N_MAX_MAX = 12
LOG_R_MIN = 3
LOG_R_MAX = 5
SWEEPS_MAX = 256
SKIP_MIN = 24
DMAX = 64
NCO_LEAD = 24
ADC_MID = 2048
ADC_CODE_MAX = 4095
DAC_MID = 0x2000
REF_PEAK = 32767
MIX_SHIFT = 11
CIC_ORDER = 5
CIC_W = 41
FIR_COEFS = 16
FIR_TAPS = 32
FIR_SHIFT = 15
DEC_W = 18
ACC_W = 26
HEADROOM_MAX = ACC_W - 1
WIN_ONE = 32768
WIN_SHIFT = 9
GUARD_W = 6
FFT_IN_W = ACC_W + GUARD_W
TWIDDLE_SHIFT = 24
TWIDDLE_W = 26
TWIDDLE_N = 4096
MAX_ECHOES = 4
PARABOLA_W = 48
POS_FRAC_W = 6
LOST_MAX = 65535

# Chirp limits in 2^-32 cycle
F_LO = 1 << 28
F_HI = 7 << 28
FIR_ABS_MAX = 1 << 17

# Ring entry layout in bytes
RING_ENTRIES = 16
RING_INDEX_MOD = 32
RING_OUTSTANDING_MAX = 17
DESC_OFF = 0x0000
DESC_WORDS = 8
HDR_OFF = 0x0040
HDR_STRIDE = 0x0040
HDR_WORDS = 8
PROFILE_OFF = 0x1000
PAGE = 0x1000

MASK32 = (1 << 32) - 1
MASK64 = (1 << 64) - 1

# Reset FIR coefficients, h[k] = h[31 - k] = FIR[min(k, 31 - k)] in 2^-16
FIR_RESET = (-67, 3, 273, 106, -606, -355, 1132, 853,
             -1915, -1794, 3075, 3655, -4895, -8242, 7892, 29557)


def to_signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def to_unsigned(value, width):
    return value & ((1 << width) - 1)


def bitrev(value, bits):
    out = 0
    for _ in range(bits):
        out = (out << 1) | (value & 1)
        value >>= 1
    return out


def log2_exact(value):
    assert value > 0 and value & (value - 1) == 0, f"{value} is not a power of two"
    return value.bit_length() - 1


# ---------------------------------------------------------------------------
# Constant tables, from their definitions


def cordic_gain(steps=16):
    gain = 1.0
    for i in range(steps):
        gain *= math.sqrt(1.0 + 2.0 ** (-2 * i))
    return gain


CORDIC_STEPS = 16
CORDIC_ATAN = tuple(round((1 << 22) * math.atan(2.0 ** -i) / (2 * math.pi))
                    for i in range(CORDIC_STEPS))
# Start value that makes the peak output REF_PEAK after the final shift by four
CORDIC_X0 = round(16 * REF_PEAK / cordic_gain(CORDIC_STEPS))

TWIDDLE_COS = tuple(round((1 << TWIDDLE_SHIFT) * math.cos(2 * math.pi * k / TWIDDLE_N))
                    for k in range(TWIDDLE_N // 4 + 1))


def twiddle(k):
    # TC(k) and TS(k) for k = 0 to 2,047 from the quarter-wave table
    assert 0 <= k < TWIDDLE_N // 2
    quarter = TWIDDLE_N // 4
    if k <= quarter:
        return TWIDDLE_COS[k], TWIDDLE_COS[quarter - k]
    return -TWIDDLE_COS[2 * quarter - k], TWIDDLE_COS[k - quarter]


TWIDDLE_TC = tuple(twiddle(k)[0] for k in range(TWIDDLE_N // 2))
TWIDDLE_TS = tuple(twiddle(k)[1] for k in range(TWIDDLE_N // 2))


# ---------------------------------------------------------------------------
# NCO, CORDIC and DAC


def clamp_ref(value):
    return max(-REF_PEAK, min(REF_PEAK, value))


def cordic(phase):
    """Cosine and sine of a 32-bit phase, 16 bits signed each."""
    a = (phase & MASK32) >> 14
    q = ((a + (1 << 15)) >> 16) & 3
    z0 = to_signed(a - (q << 16), 18)
    x, y, z = CORDIC_X0, 0, 16 * z0
    for i in range(CORDIC_STEPS):
        if z >= 0:
            x, y, z = x - (y >> i), y + (x >> i), z - CORDIC_ATAN[i]
        else:
            x, y, z = x + (y >> i), y - (x >> i), z + CORDIC_ATAN[i]
    if q == 0:
        c, s = x, y
    elif q == 1:
        c, s = -y, x
    elif q == 2:
        c, s = -x, -y
    else:
        c, s = y, -x
    return clamp_ref((c + 8) >> 4), clamp_ref((s + 8) >> 4)


def dac_code(sin):
    return (sin >> 2) + DAC_MID


def sweep_phase(f0, rate, t):
    return (f0 * t + rate * (t * (t - 1) // 2)) & MASK32


def sweep_freq(f0, rate, t):
    return (f0 + rate * t) & MASK32


@lru_cache(maxsize=8)
def _sweep_reference(f0, rate, length):
    cos_list = []
    sin_list = []
    phase = 0
    freq = f0 & MASK32
    for _ in range(length):
        c, s = cordic(phase)
        cos_list.append(c)
        sin_list.append(s)
        phase = (phase + freq) & MASK32
        freq = (freq + rate) & MASK32
    return tuple(cos_list), tuple(sin_list)


def sweep_reference(f0, rate, length):
    """Lists of cos and sin of DAC samples t = 0 to length - 1 of a sweep."""
    return _sweep_reference(f0 & MASK32, rate & MASK32, length)


def sweep_dac(f0, rate, length):
    return [dac_code(s) for s in sweep_reference(f0, rate, length)[1]]


# ---------------------------------------------------------------------------
# Mixer, CIC and FIR


def mix(code, valid, cos, sin):
    a = code - ADC_MID if valid else 0
    return (a * cos + 1024) >> MIX_SHIFT, (a * sin + 1024) >> MIX_SHIFT


def mix_stream(codes, valids, cos_list, sin_list):
    """Product streams I and Q of one channel, one sample per reference sample."""
    a = [c - ADC_MID if v else 0 for c, v in zip(codes, valids)]
    prod_i = [(x * c + 1024) >> MIX_SHIFT for x, c in zip(a, cos_list)]
    prod_q = [(x * s + 1024) >> MIX_SHIFT for x, s in zip(a, sin_list)]
    return prod_i, prod_q


def is_clipped(code):
    return code == 0 or code == ADC_CODE_MAX


@lru_cache(maxsize=None)
def cic_coefficients(log_r):
    """g_R[k], the coefficients of (1 + z^-1 + ... + z^-(R-1))^5."""
    r = 1 << log_r
    poly = [1]
    for _ in range(CIC_ORDER):
        out = [0] * (len(poly) + r - 1)
        for i, value in enumerate(poly):
            for j in range(r):
                out[i + j] += value
        poly = out
    return tuple(poly)


def _cic_component(products, log_r, history):
    r = 1 << log_r
    shift = CIC_ORDER * log_r
    seq = list(history) + list(products)
    offset = len(history)
    integ = seq
    for _ in range(CIC_ORDER):
        integ = list(accumulate(integ))
    count = len(products) // r
    # Integrator output at the dump samples, from five dumps before output 0
    dumps = []
    for u in range(-CIC_ORDER, count):
        pos = offset + u * r + r - 1
        dumps.append(integ[pos] if pos >= 0 else 0)
    for _ in range(CIC_ORDER):
        dumps = [b - a for a, b in zip(dumps, dumps[1:])]
    half = 1 << (shift - 1)
    return [(v + half) >> shift for v in dumps]


def cic_outputs(products, log_r, history=()):
    """CIC outputs c[0], c[1], ... of a product stream that starts at t = 0.

    The products before t = 0 are taken from history (oldest first) and are zero
    before it. A stream of (I, Q) pairs gives a list of pairs."""
    if products and isinstance(products[0], tuple):
        hist_i = [p[0] for p in history]
        hist_q = [p[1] for p in history]
        out_i = _cic_component([p[0] for p in products], log_r, hist_i)
        out_q = _cic_component([p[1] for p in products], log_r, hist_q)
        return list(zip(out_i, out_q))
    return _cic_component(products, log_r, history)


def fir_taps(fir16):
    return [fir16[min(k, FIR_TAPS - 1 - k)] for k in range(FIR_TAPS)]


def _fir_component(cic, fir16, history):
    pad = FIR_TAPS - 2
    hist = list(history)[-pad:] if history else []
    cp = [0] * (pad - len(hist)) + hist + list(cic)
    count = len(cic) // 2
    acc = [0] * count
    for k in range(FIR_COEFS):
        coef = fir16[k]
        if coef == 0:
            continue
        late = cp[FIR_TAPS - 1 - k::2]
        early = cp[k::2]
        acc = [s + coef * (a + b) for s, a, b in zip(acc, late, early)]
    half = 1 << (FIR_SHIFT - 1)
    return [(s + half) >> FIR_SHIFT for s in acc]


def fir_outputs(cic, fir16, history=()):
    """FIR outputs y[0], y[1], ... of a CIC output stream that starts at u = 0."""
    assert len(fir16) == FIR_COEFS
    if cic and isinstance(cic[0], tuple):
        out_i = _fir_component([c[0] for c in cic], fir16, [h[0] for h in history])
        out_q = _fir_component([c[1] for c in cic], fir16, [h[1] for h in history])
        return list(zip(out_i, out_q))
    return _fir_component(cic, fir16, history)


def sweep_record(prod_i, prod_q, log_r, fir16, skip, n):
    """Record samples z[0] to z[n - 1] of one sweep from its product streams."""
    need = (skip + n) * (2 << log_r)
    assert len(prod_i) >= need and len(prod_q) >= need, "product stream shorter than the sweep"
    y_i = fir_outputs(cic_outputs(prod_i[:need], log_r), fir16)
    y_q = fir_outputs(cic_outputs(prod_q[:need], log_r), fir16)
    return list(zip(y_i[skip:skip + n], y_q[skip:skip + n]))


# ---------------------------------------------------------------------------
# Headroom, window and FFT


def headroom(record):
    m = 0
    for re, im in record:
        m |= (~re if re < 0 else re) | (~im if im < 0 else im)
    h = HEADROOM_MAX - m.bit_length()
    assert h >= 0, "record component outside 26 bits"
    return h


def window_coefficient(win_table, m, n, n_max):
    if win_table is None:
        return WIN_ONE
    return min(win_table[m * (n_max // n)], WIN_ONE)


def window_input(record, h, win_table, n_max):
    """FFT input xw[m] in natural order, 32 bits signed per component."""
    n = len(record)
    assert n <= n_max and n_max % n == 0
    half = 1 << (WIN_SHIFT - 1)
    out = []
    for m, (re, im) in enumerate(record):
        w = window_coefficient(win_table, m, n, n_max)
        out.append((((re << h) * w + half) >> WIN_SHIFT, ((im << h) * w + half) >> WIN_SHIFT))
    return out


@lru_cache(maxsize=None)
def _bitrev_order(log_n):
    return np.array([bitrev(i, log_n) for i in range(1 << log_n)], dtype=np.int64)


@lru_cache(maxsize=None)
def _stage_twiddles(s):
    m = 1 << s
    half = m >> 1
    wr = np.array([TWIDDLE_TC[j * (TWIDDLE_N // m)] for j in range(half)], dtype=object)
    ws = np.array([TWIDDLE_TS[j * (TWIDDLE_N // m)] for j in range(half)], dtype=object)
    return wr, ws


def fft_fixed(xw):
    """Radix-2 decimation-in-time FFT with the rounding of the specification.

    Returns X[k] = (re, im) in natural order, exact Python integers."""
    n = len(xw)
    log_n = log2_exact(n)
    assert log_n <= LOG_N_MAX_MAX
    order = _bitrev_order(log_n)
    re = np.empty(n, dtype=object)
    im = np.empty(n, dtype=object)
    re[:] = [x[0] for x in xw]
    im[:] = [x[1] for x in xw]
    re = re[order]
    im = im[order]
    rnd = 1 << (TWIDDLE_SHIFT - 1)
    for s in range(1, log_n + 1):
        m = 1 << s
        half = m >> 1
        wr, ws = _stage_twiddles(s)
        re = re.reshape(n // m, 2, half)
        im = im.reshape(n // m, 2, half)
        ur, vr = re[:, 0, :], re[:, 1, :]
        ui, vi = im[:, 0, :], im[:, 1, :]
        tr = (wr * vr + ws * vi + rnd) >> TWIDDLE_SHIFT
        ti = (wr * vi - ws * vr + rnd) >> TWIDDLE_SHIFT
        new_re = np.empty_like(re)
        new_im = np.empty_like(im)
        new_re[:, 0, :] = ur + tr
        new_re[:, 1, :] = ur - tr
        new_im[:, 0, :] = ui + ti
        new_im[:, 1, :] = ui - ti
        re = new_re.reshape(n)
        im = new_im.reshape(n)
    return [(int(a), int(b)) for a, b in zip(re, im)]


def fft_fixed_scalar(xw):
    """The same FFT, one butterfly at a time, for cross-checks."""
    n = len(xw)
    log_n = log2_exact(n)
    b = [xw[bitrev(i, log_n)] for i in range(n)]
    for s in range(1, log_n + 1):
        m = 1 << s
        half = m >> 1
        for g in range(0, n, m):
            for j in range(half):
                k = j * (TWIDDLE_N // m)
                wr, ws = TWIDDLE_TC[k], TWIDDLE_TS[k]
                ur, ui = b[g + j]
                vr, vi = b[g + j + half]
                tr = (wr * vr + ws * vi + (1 << (TWIDDLE_SHIFT - 1))) >> TWIDDLE_SHIFT
                ti = (wr * vi - ws * vr + (1 << (TWIDDLE_SHIFT - 1))) >> TWIDDLE_SHIFT
                b[g + j] = (ur + tr, ui + ti)
                b[g + j + half] = (ur - tr, ui - ti)
    return b


def fft_out_width(log_n):
    return FFT_IN_W + 1 + log_n


def powers(spectrum):
    """Exact powers of bins 0 to N/2 - 1."""
    n = len(spectrum)
    return [re * re + im * im for re, im in spectrum[:n // 2]]


# ---------------------------------------------------------------------------
# Binary32 rounding


def float32_of_fraction(num, den=1):
    """Bits of the binary32 value nearest to num / den, ties to even."""
    assert den > 0
    if num == 0:
        return 0
    sign = 0
    if num < 0:
        sign = 1 << 31
        num = -num
    # Exponent e with 2^e <= num / den < 2^(e + 1)
    e = num.bit_length() - den.bit_length()
    if (num << max(0, -e)) < (den << max(0, e)):
        e -= 1
    e = max(e, -126)
    # Mantissa in units of 2^(e - 23), rounded half to even
    shift = 23 - e
    if shift >= 0:
        num <<= shift
    else:
        den <<= -shift
    q, r = divmod(num, den)
    if 2 * r > den or (2 * r == den and q & 1):
        q += 1
    if q >> 24:
        q >>= 1
        e += 1
    if e > 127:
        return sign | 0x7F800000
    if q >> 23:
        return sign | ((e + 127) << 23) | (q & 0x7FFFFF)
    return sign | q


def float32_bits(value_numerator, exponent_shift):
    """Bits of the binary32 value nearest to value_numerator x 2^-exponent_shift."""
    if exponent_shift >= 0:
        return float32_of_fraction(value_numerator, 1 << exponent_shift)
    return float32_of_fraction(value_numerator << -exponent_shift, 1)


def float32_value(bits):
    return float(np.array([bits], dtype=np.uint32).view(np.float32)[0])


def profile_shift(h):
    return 2 * h + 2 * GUARD_W


def noise_mean_bits(S, L, h):
    return float32_of_fraction(S, L << profile_shift(h))


# ---------------------------------------------------------------------------
# Echoes


def parabola_offset(pl, pc, pr):
    """Offset of the vertex in 1/64 bin, rounded half away from zero."""
    n = max(0, pc.bit_length() - PARABOLA_W)
    a, c, b = pl >> n, pc >> n, pr >> n
    num = b - a
    den = 2 * (2 * c - a - b)
    assert den >= 0
    if den == 0:
        return 0
    mag = (128 * abs(num) + den) // (2 * den)
    return -mag if num < 0 else mag


def echo_list(P, bg_lo, bg_hi, echo_k, h):
    """Noise mean and listed echoes of one channel from its exact powers."""
    half = len(P)
    length = bg_hi - bg_lo + 1
    total = sum(P[bg_lo:bg_hi + 1])
    shift = profile_shift(h)
    candidates = [k for k in range(1, half - 1) if P[k] > P[k - 1] and P[k] >= P[k + 1]]
    kept = sorted(candidates, key=lambda k: (-P[k], k))[:MAX_ECHOES]
    echoes = []
    for k in kept:
        if 4 * P[k] * length > echo_k * total:
            off = parabola_offset(P[k - 1], P[k], P[k + 1])
            echoes.append({"bin": k, "off": off, "pos": 64 * k + off, "p": P[k],
                           "power": float32_bits(P[k], shift)})
    return {"noise": noise_mean_bits(total, length, h), "count": len(echoes), "headroom": h,
            "echoes": echoes, "noise_sum": total, "noise_len": length, "kept": kept}


# ---------------------------------------------------------------------------
# Configuration and check


@dataclass
class ChirpConfig:
    """The staged frame configuration, reset values of the register table.

    ring_base and ring_stride hold register bits 31:12 (units of 4 KiB), as the
    registers and chirp_cfg_t do."""
    log_n: int = 8
    log_r: int = 3
    sweeps: int = 1
    skip: int = 64
    f0: int = 0x1000_0000
    rate: int = 0x100
    delay: list = field(default_factory=lambda: [0] * MAX_CHANNELS)
    fir: list = field(default_factory=lambda: list(FIR_RESET))
    win_en: int = 0
    bg_lo: int = 96
    bg_hi: int = 127
    echo_k: int = 24
    ring_base: int = 0
    ring_stride: int = 0x11

    @property
    def n(self):
        return 1 << self.log_n

    @property
    def r(self):
        return 1 << self.log_r

    @property
    def decimation(self):
        return 2 << self.log_r

    @property
    def sweep_len(self):
        return (self.skip + self.n) * self.decimation

    @property
    def frame_len(self):
        return self.sweeps * self.sweep_len

    @property
    def ring_base_bytes(self):
        return self.ring_base << 12

    @property
    def ring_stride_bytes(self):
        return self.ring_stride << 12


CHECK_RULES = ("log_n", "log_r", "sweeps", "skip", "rate", "f0", "f_end", "fir", "bg_hi",
               "bg_order", "echo_k", "ring_stride", "ring_end")


def entry_bytes(num_channels, log_n):
    return PROFILE_OFF + num_channels * (2 << log_n)


def check(cfg, num_channels, n_max):
    """Names of the check rules that the configuration fails, empty when it passes."""
    failed = []
    n = 1 << cfg.log_n
    sweep_len = (cfg.skip + n) * (2 << cfg.log_r)
    if not LOG_N_MIN <= cfg.log_n <= log2_exact(n_max):
        failed.append("log_n")
    if not LOG_R_MIN <= cfg.log_r <= LOG_R_MAX:
        failed.append("log_r")
    if not 1 <= cfg.sweeps <= SWEEPS_MAX:
        failed.append("sweeps")
    if cfg.skip < SKIP_MIN:
        failed.append("skip")
    if cfg.rate == 0:
        failed.append("rate")
    if not F_LO <= cfg.f0 <= F_HI:
        failed.append("f0")
    if cfg.f0 + cfg.rate * (sweep_len - 1) > F_HI:
        failed.append("f_end")
    if 2 * sum(abs(c) for c in cfg.fir) > FIR_ABS_MAX:
        failed.append("fir")
    if cfg.bg_hi >= n // 2:
        failed.append("bg_hi")
    if cfg.bg_hi < cfg.bg_lo:
        failed.append("bg_order")
    if cfg.echo_k == 0:
        failed.append("echo_k")
    if cfg.ring_stride_bytes < entry_bytes(num_channels, cfg.log_n):
        failed.append("ring_stride")
    if cfg.ring_base_bytes + 16 * cfg.ring_stride_bytes > 1 << 32:
        failed.append("ring_end")
    return failed


# ---------------------------------------------------------------------------
# Record packing


def descriptor_words(frame_num, cfg, num_channels, gaps_before, overruns_before, clips,
                     valid, error):
    """The eight descriptor words of an entry."""
    w0 = (frame_num & MASK32) | (int(bool(valid)) << 32) | (int(bool(error)) << 33)
    w0 |= (cfg.win_en & 1) << 34
    w0 |= (cfg.log_n & 0xF) << 36
    w0 |= (cfg.log_r & 0x7) << 40
    w0 |= ((num_channels - 1) & 0x7) << 48
    w0 |= (cfg.sweeps & 0x1FF) << 55
    w1 = (cfg.f0 & MASK32) | ((cfg.rate & MASK32) << 32)
    w2 = (cfg.skip & 0xFFF) | ((cfg.bg_lo & 0xFFF) << 16) | ((cfg.bg_hi & 0xFFF) << 32)
    w2 |= (cfg.echo_k & 0xFF) << 48
    w3 = min(gaps_before, LOST_MAX) | (min(overruns_before, LOST_MAX) << 16)
    clip_words = [0] * 4
    for c in range(num_channels):
        clip_words[c // 2] |= (clips[c] & MASK32) << (32 * (c % 2))
    return [w0, w1, w2, w3] + clip_words


def _echo_fields(echo):
    if isinstance(echo, dict):
        return echo["power"], echo["pos"]
    return echo[0], echo[1]


def header_words(channel, header):
    """The eight words of a channel header from an echo_list result."""
    w0 = (header["noise"] & MASK32) | ((channel & 0x7) << 32)
    w0 |= (header["count"] & 0x7) << 40
    w0 |= (header["headroom"] & 0x1F) << 48
    words = [w0, 0, 0, 0, 0, 0, 0, 0]
    for j, echo in enumerate(header["echoes"][:header["count"]]):
        power, pos = _echo_fields(echo)
        words[4 + j] = (power & MASK32) | ((pos & 0x3FFFF) << 32)
    return words


def profile_words(profile_bits):
    """Profile words, bin 2i in the low and bin 2i + 1 in the high half of word i."""
    return [(profile_bits[2 * i] & MASK32) | ((profile_bits[2 * i + 1] & MASK32) << 32)
            for i in range(len(profile_bits) // 2)]


# Descriptor bits that no field uses
DESC_W0_RESERVED = (1 << 35) | (0x1F << 43) | (0xF << 51)
DESC_W2_RESERVED = MASK64 & ~(0xFFF | (0xFFF << 16) | (0xFFF << 32) | (0xFF << 48))


def parse_descriptor(words):
    w0, w1, w2, w3 = words[:4]
    num_channels = ((w0 >> 48) & 0x7) + 1
    clips = [(words[4 + c // 2] >> (32 * (c % 2))) & MASK32 for c in range(MAX_CHANNELS)]
    return {
        "frame_num": w0 & MASK32,
        "valid": (w0 >> 32) & 1,
        "error": (w0 >> 33) & 1,
        "win_en": (w0 >> 34) & 1,
        "log_n": (w0 >> 36) & 0xF,
        "log_r": (w0 >> 40) & 0x7,
        "num_channels": num_channels,
        "sweeps": (w0 >> 55) & 0x1FF,
        "f0": w1 & MASK32,
        "rate": w1 >> 32,
        "skip": w2 & 0xFFF,
        "bg_lo": (w2 >> 16) & 0xFFF,
        "bg_hi": (w2 >> 32) & 0xFFF,
        "echo_k": (w2 >> 48) & 0xFF,
        "gaps_before": w3 & 0xFFFF,
        "overruns_before": (w3 >> 16) & 0xFFFF,
        "clips": clips,
        "reserved": [w0 & DESC_W0_RESERVED, w2 & DESC_W2_RESERVED, w3 >> 32],
    }


def parse_header(words):
    w0 = words[0]
    count = (w0 >> 40) & 0x7
    echoes = [((words[4 + j]) & MASK32, (words[4 + j] >> 32) & 0x3FFFF) for j in range(MAX_ECHOES)]
    return {
        "noise": w0 & MASK32,
        "channel": (w0 >> 32) & 0x7,
        "count": count,
        "headroom": (w0 >> 48) & 0x1F,
        "echoes": echoes[:count],
        "unused": [echoes[j] for j in range(count, MAX_ECHOES)] + list(words[1:4]),
    }


def parse_profile(words):
    bits = []
    for word in words:
        bits.append(word & MASK32)
        bits.append((word >> 32) & MASK32)
    return bits


def words_of_bytes(data, offset, count):
    return [int.from_bytes(data[offset + 8 * i:offset + 8 * i + 8], "little") for i in range(count)]


def parse_entry(data, base=0):
    """Descriptor, headers and profiles of a ring entry from memory bytes.

    data is a bytes-like image of memory (or of the entry alone, base 0)."""
    desc = parse_descriptor(words_of_bytes(data, base + DESC_OFF, DESC_WORDS))
    n = 1 << desc["log_n"]
    headers = []
    profiles = []
    for c in range(desc["num_channels"]):
        headers.append(parse_header(words_of_bytes(data, base + HDR_OFF + HDR_STRIDE * c,
                                                   HDR_WORDS)))
        profiles.append(parse_profile(words_of_bytes(data, base + PROFILE_OFF + 2 * n * c,
                                                     n // 4)))
    return {"descriptor": desc, "headers": headers, "profiles": profiles}


# ---------------------------------------------------------------------------
# Frame


class AdcTrace:
    """ADC samples of cycles start onwards: valid[i] and codes[c][i] of cycle start + i."""

    def __init__(self, start, valid, codes):
        self.start = start
        self.valid = valid
        self.codes = codes

    def __getitem__(self, cycle):
        i = cycle - self.start
        if i < 0 or i >= len(self.valid):
            return 0, [ADC_MID] * len(self.codes)
        return self.valid[i], [ch[i] for ch in self.codes]

    def window(self, first, count, channel):
        """valid and codes of one channel for cycles first to first + count - 1."""
        lo = first - self.start
        assert lo >= 0 and lo + count <= len(self.valid), "cycles outside the trace"
        return self.valid[lo:lo + count], self.codes[channel][lo:lo + count]


@dataclass
class ChannelResult:
    record: list
    headroom: int
    spectrum: list
    powers: list
    profile: list
    header: dict


@dataclass
class FrameResult:
    gap: bool
    clips: list
    channels: list


def _adc_window(adc, first, count, channel):
    if isinstance(adc, AdcTrace):
        return adc.window(first, count, channel)
    valid = []
    codes = []
    for u in range(first, first + count):
        v, data = adc(u) if callable(adc) else adc[u]
        valid.append(v)
        codes.append(data[channel])
    return valid, codes


def channel_spectrum(record, cfg, win_table, n_max, channel=0):
    """Headroom, spectrum, powers, profile and header of one channel's record."""
    h = headroom(record)
    xw = window_input(record, h, win_table if cfg.win_en else None, n_max)
    spectrum = fft_fixed(xw)
    P = powers(spectrum)
    shift = profile_shift(h)
    profile = [float32_bits(p, shift) for p in P]
    header = echo_list(P, cfg.bg_lo, cfg.bg_hi, cfg.echo_k, h)
    header["channel"] = channel
    return ChannelResult(record, h, spectrum, P, profile, header)


def frame_result(adc, s0, cfg, num_channels, win_table, n_max):
    """Gap flag, clip counts and every channel's result of one frame.

    adc gives (valid, codes) of an absolute cycle: an AdcTrace, a callable or a
    sequence indexed by cycle. s0 is the cycle of the frame's first o_sweep strobe.
    Every sweep is filtered from zero history, which the settling rule makes
    exact for SKIP of at least SKIP_MIN."""
    n = cfg.n
    sweep_len = cfg.sweep_len
    cos_list, sin_list = sweep_reference(cfg.f0, cfg.rate, sweep_len)
    gap = False
    clips = []
    channels = []
    for c in range(num_channels):
        delay = cfg.delay[c]
        clip_count = 0
        record = [(0, 0)] * n
        for w in range(cfg.sweeps):
            valid, codes = _adc_window(adc, s0 + w * sweep_len + delay, sweep_len, c)
            if not all(valid):
                gap = True
            clip_count += sum(1 for v, code in zip(valid, codes) if v and is_clipped(code))
            prod_i, prod_q = mix_stream(codes, valid, cos_list, sin_list)
            z = sweep_record(prod_i, prod_q, cfg.log_r, cfg.fir, cfg.skip, n)
            record = [(a + x, b + y) for (a, b), (x, y) in zip(record, z)]
        clips.append(clip_count)
        channels.append(channel_spectrum(record, cfg, win_table, n_max, c))
    return FrameResult(gap, clips, channels)


def entry_words(frame_num, cfg, num_channels, gaps_before, overruns_before, result, error=False):
    """Final words of an entry by byte offset: descriptor, headers and profiles."""
    words = {}
    desc = descriptor_words(frame_num, cfg, num_channels, gaps_before, overruns_before,
                            result.clips, True, error)
    for i, word in enumerate(desc):
        words[DESC_OFF + 8 * i] = word
    for c, ch in enumerate(result.channels):
        for i, word in enumerate(header_words(c, ch.header)):
            words[HDR_OFF + HDR_STRIDE * c + 8 * i] = word
        for i, word in enumerate(profile_words(ch.profile)):
            words[PROFILE_OFF + 2 * cfg.n * c + 8 * i] = word
    return words


# ---------------------------------------------------------------------------
# Windows for tests


def blackman_harris_table(n_max):
    """4-term Blackman-Harris window in Q1.15, N_MAX entries (periodic form)."""
    a = (0.35875, 0.48829, 0.14128, 0.01168)
    out = []
    for i in range(n_max):
        x = 2 * math.pi * i / n_max
        w = a[0] - a[1] * math.cos(x) + a[2] * math.cos(2 * x) - a[3] * math.cos(3 * x)
        out.append(min(WIN_ONE, max(0, round(w * WIN_ONE))))
    return out
