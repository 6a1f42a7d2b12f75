# Self-checks of the chirped ranging engine model

import math
import os
import random
import re
from fractions import Fraction

import numpy as np
import pytest

import chirp_model as cm

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", "..", ".."))
TABLES_PKG = os.path.join(ROOT, "rtl", "blr_chirp_tables_pkg.sv")

SPEC_ATAN = [524288, 309505, 163534, 83012, 41667, 20854, 10430, 5215, 2608, 1304, 652, 326,
             163, 81, 41, 20]


# ---------------------------------------------------------------------------
# Scenes


def chirp_turns(cfg, x):
    # Phase of the continuous chirp at sweep time x, in turns modulo one
    return math.fmod((cfg.f0 * x + cfg.rate * x * (x - 1) / 2) / 2.0 ** 32, 1.0)


def scene_codes(cfg, count, targets, dc=0.0, noise=0.0, rng=None):
    """ADC codes of product samples t = 0 to count - 1 of a sweep, for targets
    (amplitude in LSB, delay in cycles). The previous sweep is the same chirp."""
    out = []
    sweep_len = cfg.sweep_len
    for t in range(count):
        value = 2048.0 + dc
        for amplitude, tau in targets:
            x = t - tau
            if x < 0:
                x += sweep_len
            value += amplitude * math.sin(2 * math.pi * chirp_turns(cfg, x))
        if noise:
            value += rng.gauss(0.0, noise)
        out.append(min(4095, max(0, int(math.floor(value + 0.5)))))
    return out


def sweep_z(cfg, codes):
    cos_list, sin_list = cm.sweep_reference(cfg.f0, cfg.rate, cfg.sweep_len)
    prod_i, prod_q = cm.mix_stream(codes, [1] * len(codes), cos_list, sin_list)
    return cm.sweep_record(prod_i, prod_q, cfg.log_r, cfg.fir, cfg.skip, cfg.n)


def float_power(record, win):
    n = len(record)
    x = np.array([complex(re, im) for re, im in record])
    w = np.ones(n) if win is None else np.array(win, dtype=float) / cm.WIN_ONE
    spec = np.fft.fft(x * w)
    return (spec.real ** 2 + spec.imag ** 2)[:n // 2]


def fft_variant(xw, frac):
    # The FFT of the specification with twiddles of frac fraction bits
    n = len(xw)
    log_n = n.bit_length() - 1
    re_ = np.empty(n, dtype=object)
    im_ = np.empty(n, dtype=object)
    re_[:] = [xw[cm.bitrev(i, log_n)][0] for i in range(n)]
    im_[:] = [xw[cm.bitrev(i, log_n)][1] for i in range(n)]
    for s in range(1, log_n + 1):
        m = 1 << s
        half = m >> 1
        k = [j * (4096 // m) for j in range(half)]
        wr = np.array([round((1 << frac) * math.cos(2 * math.pi * i / 4096)) for i in k],
                      dtype=object)
        ws = np.array([round((1 << frac) * math.sin(2 * math.pi * i / 4096)) for i in k],
                      dtype=object)
        re_ = re_.reshape(n // m, 2, half)
        im_ = im_.reshape(n // m, 2, half)
        tr = (wr * re_[:, 1, :] + ws * im_[:, 1, :] + (1 << (frac - 1))) >> frac
        ti = (wr * im_[:, 1, :] - ws * re_[:, 1, :] + (1 << (frac - 1))) >> frac
        new_re = np.empty_like(re_)
        new_im = np.empty_like(im_)
        new_re[:, 0, :] = re_[:, 0, :] + tr
        new_re[:, 1, :] = re_[:, 0, :] - tr
        new_im[:, 0, :] = im_[:, 0, :] + ti
        new_im[:, 1, :] = im_[:, 0, :] - ti
        re_ = new_re.reshape(n)
        im_ = new_im.reshape(n)
    return [(int(a), int(b)) for a, b in zip(re_, im_)]


def profile_of(record, win, n_max, fft=cm.fft_fixed):
    h = cm.headroom(record)
    spectrum = fft(cm.window_input(record, h, win, n_max))
    power = cm.powers(spectrum)
    return h, power, [cm.float32_bits(p, cm.profile_shift(h)) for p in power]


def xw_power(record, win_table, n_max):
    # Float64 power of the FFT input xw, in squared record units
    h = cm.headroom(record)
    xw = cm.window_input(record, h, win_table, n_max)
    n = len(xw)
    spec = np.fft.fft(np.array([complex(a, b) for a, b in xw]))
    return (spec.real ** 2 + spec.imag ** 2)[:n // 2] * 2.0 ** (-2 * h - 12)


def power_target_ratio(record, win_table, n_max, fft=cm.fft_fixed):
    # Worst ratio of a bin's error to its allowance
    h, power, profile = profile_of(record, win_table, n_max, fft)
    ref = xw_power(record, win_table, n_max)
    got = np.array([cm.float32_value(b) for b in profile])
    allowance = 1e-4 * ref + 1e-10 * ref.max()
    return float(np.max(np.abs(got - ref) / np.maximum(allowance, 1e-300)))


def check_power_target(record, win_table, n_max, label):
    h, power, profile = profile_of(record, win_table, n_max)
    ref = xw_power(record, win_table, n_max)
    got = np.array([cm.float32_value(b) for b in profile])
    allowance = 1e-4 * ref + 1e-10 * ref.max()
    err = np.abs(got - ref)
    worst = int(np.argmax(err / np.maximum(allowance, 1e-300)))
    assert np.all(err <= allowance), (
        f"{label}: bin {worst} power {got[worst]:.6g} against {ref[worst]:.6g}, allowance "
        f"{allowance[worst]:.3g}")
    return h, power, ref


# ---------------------------------------------------------------------------
# Constant tables


def read_table(text, name):
    match = re.search(name + r"\s*(?:\[[^\]]*\])?\s*=\s*('\{(.*?)\}|(-?\d+))\s*;", text, re.S)
    assert match, f"{name} not found in the tables package"
    if match.group(3) is not None:
        return int(match.group(3))
    values = []
    for item in match.group(2).split(","):
        item = item.strip()
        sign = -1 if item.startswith("-") else 1
        values.append(sign * int(re.sub(r"^-?\d*'s?d", "", item)))
    return values


def test_tables_match_package():
    with open(TABLES_PKG) as pkg:
        text = pkg.read()
    assert read_table(text, "CORDIC_STEPS") == cm.CORDIC_STEPS
    assert read_table(text, "CORDIC_X0") == cm.CORDIC_X0
    assert read_table(text, "CORDIC_ATAN") == list(cm.CORDIC_ATAN)
    assert read_table(text, "FIR_RESET") == list(cm.FIR_RESET)
    twiddles = read_table(text, "TWIDDLE_COS")
    assert len(twiddles) == 1025
    assert twiddles == list(cm.TWIDDLE_COS)
    print(f"tables: X0 {cm.CORDIC_X0}, 16 arctangents, 16 FIR, 1,025 twiddles agree")


def test_tables_match_spec_text():
    assert list(cm.CORDIC_ATAN) == SPEC_ATAN
    assert cm.CORDIC_X0 == 318366
    # Reset coefficients: DC gain exactly 7/8, and within the check bound
    assert 2 * sum(cm.FIR_RESET) * 8 == 7 * 65536
    assert 2 * sum(abs(c) for c in cm.FIR_RESET) <= cm.FIR_ABS_MAX
    # No twiddle lies on a tie, every one fits 26 bits, and the derived sine follows
    # the definition
    scale = 1 << cm.TWIDDLE_SHIFT
    for k in range(2048):
        exact = scale * math.cos(2 * math.pi * k / 4096)
        assert abs(abs(exact - math.floor(exact)) - 0.5) > 1e-6
        assert cm.TWIDDLE_TC[k] == round(scale * math.cos(2 * math.pi * k / 4096))
        assert cm.TWIDDLE_TS[k] == round(scale * math.sin(2 * math.pi * k / 4096))
        assert -(1 << 25) <= cm.TWIDDLE_TC[k] < 1 << 25
    assert cm.TWIDDLE_SHIFT == 24 and cm.TWIDDLE_COS[0] == 1 << 24


# ---------------------------------------------------------------------------
# NCO, CORDIC and DAC


def cordic_error(phase):
    c, s = cm.cordic(phase)
    angle = 2 * math.pi * ((phase >> 14) / 2.0 ** 18)
    return max(abs(c - 32767 * math.cos(angle)), abs(s - 32767 * math.sin(angle))), c, s


def test_cordic_accuracy():
    rng = random.Random(1)
    phases = [rng.getrandbits(32) for _ in range(20000)]
    phases += list(range(0, 1 << 32, 1 << 20))
    # Quarter boundaries and the rounding points of the quarter selection
    for q in range(8):
        centre = q << 29
        phases += [(centre + d) & cm.MASK32 for d in range(-(1 << 16), 1 << 16, 1 << 12)]
        phases += [(centre + (d << 14)) & cm.MASK32 for d in range(-3, 4)]
    worst = 0.0
    for phase in phases:
        err, c, s = cordic_error(phase)
        assert -32767 <= c <= 32767 and -32767 <= s <= 32767
        worst = max(worst, err)
    print(f"cordic: worst error {worst:.3f} LSB over {len(phases)} phases")
    assert worst <= 3.0
    assert cm.cordic(0)[0] >= 32765 and abs(cm.cordic(0)[1]) <= 1


def test_dac_code_range():
    assert cm.dac_code(32767) == 16383
    assert cm.dac_code(-32767) == 0
    assert cm.dac_code(0) == 0x2000
    assert cm.dac_code(-1) == 0x1FFF
    for phase in range(0, 1 << 32, 1 << 22):
        assert 0 <= cm.dac_code(cm.cordic(phase)[1]) <= 16383


def test_sweep_phase_recursive():
    rng = random.Random(2)
    for f0, rate in [(1 << 28, 0x100), (7 << 28, 1), (rng.getrandbits(32), rng.getrandbits(32)),
                     (0xFFFF_FFFF, 0xFFFF_FFFF)]:
        phase, freq = 0, f0
        for t in range(5000):
            assert cm.sweep_phase(f0, rate, t) == phase, (f0, rate, t)
            assert cm.sweep_freq(f0, rate, t) == freq
            phase = (phase + freq) & cm.MASK32
            freq = (freq + rate) & cm.MASK32
    cos_list, sin_list = cm.sweep_reference(1 << 28, 12345, 300)
    assert (cos_list[77], sin_list[77]) == cm.cordic(cm.sweep_phase(1 << 28, 12345, 77))


# ---------------------------------------------------------------------------
# Mixer and filters


def test_mix_rounding():
    rng = random.Random(3)
    values = [(0, 32767), (4095, 32767), (0, -32767), (4095, -32767), (2048, 32767)]
    values += [(rng.randrange(4096), rng.randint(-32767, 32767)) for _ in range(5000)]
    for code, ref in values:
        i, q = cm.mix(code, 1, ref, -ref)
        exact = Fraction((code - 2048) * ref, 2048)
        assert i == math.floor(exact + Fraction(1, 2))
        assert q == math.floor(-exact + Fraction(1, 2))
        assert -32767 <= i <= 32767 and -32767 <= q <= 32767
        assert cm.mix(code, 0, ref, ref) == (0, 0)


def cic_reference(products, log_r, history=()):
    r = 1 << log_r
    g = np.array(cm.cic_coefficients(log_r), dtype=np.int64)
    p = np.array(list(history) + list(products), dtype=np.int64)
    v = np.convolve(p, g)
    off = len(history)
    s = 5 * log_r
    out = []
    for u in range(len(products) // r):
        value = int(v[off + u * r + r - 1])
        assert abs(value) < 1 << 40
        out.append((value + (1 << (s - 1))) >> s)
    return out


@pytest.mark.parametrize("log_r", [3, 4, 5])
def test_cic_against_convolution(log_r):
    rng = random.Random(log_r)
    assert sum(cm.cic_coefficients(log_r)) == 1 << (5 * log_r)
    assert len(cm.cic_coefficients(log_r)) == 5 * ((1 << log_r) - 1) + 1
    products = [rng.randint(-32767, 32767) for _ in range(4000)]
    assert cm.cic_outputs(products, log_r) == cic_reference(products, log_r)
    history = [rng.randint(-32767, 32767) for _ in range(300)]
    assert cm.cic_outputs(products, log_r, history) == cic_reference(products, log_r, history)
    # Full-scale DC passes at unity gain
    assert cm.cic_outputs([32767] * 2000, log_r)[-1] == 32767
    assert cm.cic_outputs([-32767] * 2000, log_r)[-1] == -32767
    pairs = list(zip(products, history * 14))
    assert cm.cic_outputs(pairs, log_r) == list(zip(cic_reference(products, log_r),
                                                    cic_reference(history * 14, log_r)[:500]))


def fir_reference(cic, fir16):
    taps = np.array(cm.fir_taps(fir16), dtype=np.int64)
    v = np.convolve(np.array(cic, dtype=np.int64), taps)
    return [(int(v[2 * k + 1]) + (1 << 14)) >> 15 for k in range(len(cic) // 2)]


def test_fir_against_convolution():
    rng = random.Random(4)
    cic = [rng.randint(-32767, 32767) for _ in range(3000)]
    assert cm.fir_outputs(cic, cm.FIR_RESET) == fir_reference(cic, cm.FIR_RESET)
    fir = [rng.randint(-4096, 4096) for _ in range(16)]
    assert cm.fir_outputs(cic, fir) == fir_reference(cic, fir)
    # DC gain of the reset set is 7/8, doubled in units of half an LSB
    assert cm.fir_outputs([16384] * 200, cm.FIR_RESET)[-1] == 28672
    # Worst-case accepted set at full-scale DC fits 18 bits
    worst = [4096] * 16
    assert 2 * sum(worst) == cm.FIR_ABS_MAX
    y = cm.fir_outputs([32767] * 200, worst)[-1]
    assert y == 4 * 32767 and y < 1 << 17
    y = cm.fir_outputs([-32767] * 200, worst)[-1]
    assert y == -4 * 32767 and y >= -(1 << 17)


def test_sweep_record_and_settling():
    cfg = cm.ChirpConfig(log_n=8, log_r=3, skip=24, f0=1 << 28, rate=200000)
    assert not cm.check(cfg, 1, 4096)
    tau_max = (2 * cfg.skip - 34) * cfg.r + 4
    assert tau_max == 116
    codes = scene_codes(cfg, cfg.sweep_len, [(900, tau_max), (300, 40.5)])
    z = sweep_z(cfg, codes)
    assert len(z) == cfg.n
    # The same record from the continuous stream with the previous sweep as history
    cos_list, sin_list = cm.sweep_reference(cfg.f0, cfg.rate, cfg.sweep_len)
    prod_i, prod_q = cm.mix_stream(codes, [1] * len(codes), cos_list, sin_list)
    rng = random.Random(5)
    noise_i = [rng.randint(-32767, 32767) for _ in range(cfg.sweep_len)]
    noise_q = [rng.randint(-32767, 32767) for _ in range(cfg.sweep_len)]
    # Garbage before t = 0 reaches no record sample when SKIP >= SKIP_MIN
    hist_i = noise_i[:-tau_max] + prod_i[-tau_max:]
    hist_q = noise_q[:-tau_max] + prod_q[-tau_max:]
    c_i = cm.cic_outputs(prod_i, cfg.log_r, history=hist_i)
    c_q = cm.cic_outputs(prod_q, cfg.log_r, history=hist_q)
    hc_i = cm.cic_outputs(hist_i, cfg.log_r)
    hc_q = cm.cic_outputs(hist_q, cfg.log_r)
    y_i = cm.fir_outputs(c_i, cfg.fir, history=hc_i)
    y_q = cm.fir_outputs(c_q, cfg.fir, history=hc_q)
    assert list(zip(y_i[cfg.skip:], y_q[cfg.skip:])) == z
    # A product below the bound leaves record sample 0 alone
    touched = list(prod_i)
    touched[tau_max - 1] += 1000
    y3 = cm.fir_outputs(cm.cic_outputs(touched, cfg.log_r), cfg.fir)
    assert y3[cfg.skip] == z[0][0]


def combined_weight(log_r, skip, t):
    # Weight of product t in the unrounded record sample 0 (CIC then FIR)
    r = 1 << log_r
    g = cm.cic_coefficients(log_r)
    taps = cm.fir_taps(cm.FIR_RESET)
    total = 0
    for k, tap in enumerate(taps):
        u = 2 * skip + 1 - k
        j = u * r + r - 1 - t
        if u >= 0 and 0 <= j < len(g):
            total += tap * g[j]
    return total


def test_settling_bound_exact():
    # Record sample 0 depends on product t = (2 SKIP - 34) R + 4 and on none below it
    for log_r in (3, 4, 5):
        for skip in (24, 40):
            first = (2 * skip - 34) * (1 << log_r) + 4
            assert combined_weight(log_r, skip, first) != 0
            assert all(combined_weight(log_r, skip, t) == 0 for t in range(first))


# ---------------------------------------------------------------------------
# Headroom, window and FFT


def test_headroom():
    assert cm.headroom([(0, 0)] * 4) == 25
    assert cm.headroom([(-1, 0), (0, -1)]) == 25
    assert cm.headroom([(1, 0)]) == 24
    assert cm.headroom([(0, -2)]) == 24
    assert cm.headroom([(0, -3)]) == 23
    assert cm.headroom([((1 << 25) - 1, 0)]) == 0
    assert cm.headroom([(0, -(1 << 25))]) == 0
    rng = random.Random(6)
    for _ in range(500):
        rec = [(rng.randint(-(1 << 20), 1 << 20) >> rng.randrange(20),
                rng.randint(-(1 << 20), 1 << 20) >> rng.randrange(20)) for _ in range(8)]
        h = cm.headroom(rec)
        for re_, im_ in rec:
            for x in (re_ << h, im_ << h):
                assert -(1 << 25) <= x < 1 << 25
        assert h == 0 or any(not (-(1 << 25) <= x << (h + 1) < 1 << 25)
                             for pair in rec for x in pair)


def test_window_input():
    n_max = 1024
    table = [(7 * i) % 32769 for i in range(n_max)]
    table[0] = 40000
    rec = [(100 - i, i - 3) for i in range(256)]
    out = cm.window_input(rec, 3, table, n_max)
    for m in (0, 1, 100, 255):
        w = min(table[4 * m], 32768)
        assert out[m][0] == ((rec[m][0] << 3) * w + 256) >> 9
        assert out[m][1] == ((rec[m][1] << 3) * w + 256) >> 9
    full = cm.window_input([(-(1 << 25), (1 << 25) - 1)], 0, None, 1)
    assert full == [(-(1 << 31), (1 << 31) - 64)]


def fft_error_bound(xw):
    # Rounding of a few input LSB times sqrt(N log N), plus the quantization of the
    # twiddles, which scales with the input's norm
    n = len(xw)
    log_n = n.bit_length() - 1
    norm = math.sqrt(sum(a * a + b * b for a, b in xw))
    return 2 * math.sqrt(n * log_n) + 4e-5 * 2.0 ** (16 - cm.TWIDDLE_SHIFT) * math.sqrt(log_n) \
        * norm


@pytest.mark.parametrize("log_n", [8, 9, 10, 11, 12])
def test_fft_against_numpy(log_n):
    n = 1 << log_n
    rng = np.random.default_rng(log_n)
    re_ = rng.integers(-(1 << 31), 1 << 31, n, dtype=np.int64)
    im_ = rng.integers(-(1 << 31), 1 << 31, n, dtype=np.int64)
    xw = [(int(a), int(b)) for a, b in zip(re_, im_)]
    out = cm.fft_fixed(xw)
    ref = np.fft.fft(re_.astype(float) + 1j * im_.astype(float))
    err = max(max(abs(o[0] - r.real), abs(o[1] - r.imag)) for o, r in zip(out, ref))
    bound = fft_error_bound(xw)
    print(f"fft N={n}: worst error {err:.1f} input LSB, bound {bound:.0f}")
    assert err <= bound
    width = cm.fft_out_width(log_n)
    assert all(-(1 << (width - 1)) <= v < 1 << (width - 1) for pair in out for v in pair)
    if log_n <= 9:
        assert out == cm.fft_fixed_scalar(xw)


def test_fft_extremes_fit():
    # A full-scale constant and a full-scale tone reach the output bound without overflow
    n = 4096
    for xw in ([(-(1 << 31), -(1 << 31))] * n,
               [((1 << 31) - 1, -(1 << 31))] * n,
               [(round(((1 << 31) - 1) * math.cos(2 * math.pi * 5 * m / n)),
                 round(((1 << 31) - 1) * math.sin(2 * math.pi * 5 * m / n))) for m in range(n)]):
        out = cm.fft_fixed(xw)
        peak = max(max(abs(a), abs(b)) for a, b in out)
        assert peak < 1 << 44


def test_fft_impulse():
    n = 512
    for pos in (0, 1, 77, n - 1):
        xw = [(0, 0)] * n
        xw[pos] = (1 << 30, -(1 << 29))
        out = cm.fft_fixed(xw)
        ref = np.fft.fft(np.array([complex(*v) for v in xw]))
        assert max(abs(complex(*o) - r) for o, r in zip(out, ref)) <= fft_error_bound(xw)
    small = [(0, 0)] * 1024
    small[5] = (3000, -1000)
    ref = np.fft.fft(np.array([complex(*v) for v in small]))
    err = max(abs(complex(*o) - r) for o, r in zip(cm.fft_fixed(small), ref))
    assert err <= 2 * math.sqrt(1024 * 10)
    assert cm.fft_fixed([(5, -3)] + [(0, 0)] * 255) == [(5, -3)] * 256


# ---------------------------------------------------------------------------
# Power target (weak targets and noise bins)

CR1_CFG = cm.ChirpConfig(log_n=10, log_r=3, skip=64, f0=1 << 28, rate=65536)


@pytest.fixture(scope="module")
def cr1_records():
    cfg = CR1_CFG
    assert not cm.check(cfg, 1, 1024)
    weak = sweep_z(cfg, scene_codes(cfg, cfg.sweep_len, [(100.0, 301.3)]))
    pair = sweep_z(cfg, scene_codes(cfg, cfg.sweep_len, [(2000.0, 150.2), (1.0, 250.6)]))
    return weak, pair


def target_cases(records):
    weak, pair = records
    rng = random.Random(7)
    return [("100 LSB, one sweep", weak),
            ("100 LSB, 256 sweeps", [(256 * a, 256 * b) for a, b in weak]),
            ("100 LSB, 256 sweeps with record noise",
             [(256 * a + rng.randint(-300, 300), 256 * b + rng.randint(-300, 300))
              for a, b in weak]),
            ("1 LSB beside 2,000 LSB, one sweep", pair),
            ("1 LSB beside 2,000 LSB, 256 sweeps", [(256 * a, 256 * b) for a, b in pair])]


def random_records():
    rng = random.Random(8)
    out = []
    for log_n, amp in ((8, 1 << 24), (10, 3), (12, 1 << 10), (9, 0)):
        rec = [(rng.randint(-amp, amp), rng.randint(-amp, amp)) for _ in range(1 << log_n)]
        out.append((f"random N={1 << log_n} amplitude {amp}", rec))
    return out


def test_fft_variant_is_the_model():
    rng = random.Random(14)
    xw = [(rng.randint(-(1 << 31), (1 << 31) - 1), rng.randint(-(1 << 31), (1 << 31) - 1))
          for _ in range(1024)]
    assert fft_variant(xw, cm.TWIDDLE_SHIFT) == cm.fft_fixed(xw)


@pytest.mark.parametrize("window", ["rect", "bh"])
def test_power_target(cr1_records, window):
    worst = []
    for label, rec in target_cases(cr1_records) + random_records():
        n_max = max(1024, len(rec))
        win = None if window == "rect" else cm.blackman_harris_table(n_max)
        ratio = power_target_ratio(rec, win, n_max)
        worst.append(ratio)
        print(f"power target {window}, {label}: worst error / allowance {ratio:.3g}")
    assert max(worst) <= 1.0


@pytest.mark.parametrize("window", ["rect", "bh"])
def test_power_target_misses_at_16_bits(cr1_records, window):
    # The same rounding with 16 twiddle fraction bits misses the target
    worst = 0.0
    for label, rec in target_cases(cr1_records)[:1] + target_cases(cr1_records)[3:4]:
        ratio = power_target_ratio(rec, None if window == "rect" else
                                   cm.blackman_harris_table(1024), 1024,
                                   lambda xw: fft_variant(xw, 16))
        worst = max(worst, ratio)
    print(f"power target {window} at 16 fraction bits: worst error / allowance {worst:.3g}")
    assert worst > 1.0


def guard_ratio(record, win_table, n_max, guard):
    # Worst error / allowance of the profile with guard fraction bits in place of the
    # specification's, window rounding and profile scale following them
    n = len(record)
    h = cm.headroom(record)
    shift = cm.WIN_SHIFT + cm.GUARD_W - guard
    xw = []
    for m, (a, b) in enumerate(record):
        w = cm.window_coefficient(win_table, m, n, n_max)
        xw.append((((a << h) * w + (1 << (shift - 1))) >> shift,
                   ((b << h) * w + (1 << (shift - 1))) >> shift))
    if guard == cm.GUARD_W:
        assert xw == cm.window_input(record, h, win_table, n_max)
    power = cm.powers(cm.fft_fixed(xw))
    got = np.array([cm.float32_value(cm.float32_bits(p, 2 * h + 2 * guard)) for p in power])
    spec = np.fft.fft(np.array([complex(a, b) for a, b in xw]))
    ref = (spec.real ** 2 + spec.imag ** 2)[:n // 2] * 2.0 ** (-2 * h - 2 * guard)
    allowance = 1e-4 * ref + 1e-10 * ref.max()
    return float(np.max(np.abs(got - ref) / allowance))


@pytest.mark.parametrize("log_n", [10, 12])
def test_power_target_impulse_guard_bits(log_n):
    # Check the impulse under the last window coefficients (2 in Q1.15), whose small xw
    # makes the FFT rounding large beside it. Four guard bits miss, six meet it by three.
    n = 1 << log_n
    win = cm.blackman_harris_table(n)
    assert cm.GUARD_W == 6 and cm.WIN_SHIFT == 9
    for pos in (n - 1, n - 2):
        for value in (((1 << 25) - 1, 0), (-(1 << 25), 0), (0, (1 << 25) - 1)):
            record = [(0, 0)] * n
            record[pos] = value
            six = guard_ratio(record, win, n, 6)
            four = guard_ratio(record, win, n, 4)
            print(f"impulse N={n} m={pos} {value} w={win[pos]}: worst error / allowance "
                  f"{six:.3f} at six guard bits, {four:.3f} at four")
            assert six <= 1 / 3
            assert four > 1.0


def test_weak_target_listed(cr1_records):
    # The 100-LSB target is listed within 1/8 bin of its beat bin with the window
    weak, _ = cr1_records
    win = cm.blackman_harris_table(1024)
    beat = CR1_CFG.rate * 301.3 * 1024 * 16 / 2.0 ** 32
    h, power, _ = profile_of(weak, win, 1024)
    echoes = cm.echo_list(power, 96, 127, 24, h)
    assert echoes["count"] >= 1
    assert abs(echoes["echoes"][0]["pos"] / 64 - beat) <= 1 / 8


def test_one_lsb_beside_2000_listed(cr1_records):
    _, pair = cr1_records
    win = cm.blackman_harris_table(1024)
    h, power, _ = profile_of(pair, win, 1024)
    echoes = cm.echo_list(power, 400, 500, 24, h)
    bins = [e["pos"] / 64 for e in echoes["echoes"]]
    for tau in (150.2, 250.6):
        beat = CR1_CFG.rate * tau * 1024 * 16 / 2.0 ** 32
        assert any(abs(b - beat) <= 1 / 8 for b in bins), (tau, bins)


# ---------------------------------------------------------------------------
# Binary32


def f32_reference(value):
    # Nearest binary32 of an exact Fraction, by exhaustive neighbour search
    if value == 0:
        return 0
    x = np.float32(float(value))
    best = None
    for cand in (np.nextafter(x, np.float32(-np.inf)), x, np.nextafter(x, np.float32(np.inf))):
        dist = abs(Fraction(float(cand)) - value)
        bits = int(np.array([cand], dtype=np.float32).view(np.uint32)[0])
        key = (dist, bits & 1)
        if best is None or key < best[0]:
            best = (key, bits)
    return best[1]


def test_float32_against_numpy():
    rng = random.Random(9)
    values = [(0, 0), (1, 0), (3, 1), (1, 58), ((1 << 24) + 1, 0), ((1 << 24) + 3, 0),
              ((1 << 25) + 2, 3), ((1 << 25) + 6, 3), ((1 << 24) - 1, 0), ((1 << 53) - 1, 10)]
    values += [(rng.getrandbits(rng.randrange(1, 54)), rng.randrange(0, 60)) for _ in range(3000)]
    # Ties: 24 significant bits and a half
    values += [(((rng.getrandbits(23) | (1 << 23)) << 1 | 1) << rng.randrange(0, 20),
                rng.randrange(0, 58)) for _ in range(500)]
    for num, shift in values:
        got = cm.float32_bits(num, shift)
        exact = float(num) * 2.0 ** -shift
        assert float(num) == num
        want = int(np.array([np.float32(exact)], dtype=np.float32).view(np.uint32)[0])
        assert got == want, (num, shift, hex(got), hex(want))
    print(f"float32: {len(values)} values agree with NumPy")


def test_float32_large_and_rational():
    rng = random.Random(10)
    for _ in range(2000):
        num = rng.getrandbits(rng.randrange(54, 90))
        shift = rng.randrange(8, 60)
        assert cm.float32_bits(num, shift) == f32_reference(Fraction(num, 1 << shift))
    for _ in range(2000):
        s = rng.getrandbits(rng.randrange(1, 90))
        length = rng.randrange(1, 2048)
        h = rng.randrange(0, 26)
        got = cm.noise_mean_bits(s, length, h)
        assert got == f32_reference(Fraction(s, length << (2 * h + 12)))
    # Exact ties of a rational: 3 x (2^24 + 1) / 3 rounds to even
    assert cm.float32_of_fraction(3 * ((1 << 24) + 1), 3) == cm.float32_bits((1 << 24) + 1, 0)
    assert cm.float32_bits(0, 8) == 0
    assert cm.float32_bits(1, 149) == 1
    assert cm.float32_bits(1, 150) == 0
    assert cm.float32_bits(3, 150) == 2
    assert cm.float32_bits(1 << 128, 0) == 0x7F800000


# ---------------------------------------------------------------------------
# Echoes


def test_parabola_within_a_64th():
    rng = random.Random(11)
    for _ in range(5000):
        bits = rng.choice([10, 30, 47, 48, 49, 60, 85])
        pc = rng.getrandbits(bits) | (1 << (bits - 1))
        pl = rng.randrange(0, pc)
        pr = rng.randrange(0, pc + 1)
        off = cm.parabola_offset(pl, pc, pr)
        assert -32 <= off <= 32
        den = 2 * (2 * pc - pl - pr)
        d = (pr - pl) / den if den else 0.0
        assert abs(off / 64 - d) <= 1 / 64 + 1e-12, (pl, pc, pr, off, d)
    # Half away from zero at exact halves
    assert cm.parabola_offset(0, 64, 1) == 0
    assert cm.parabola_offset(96, 128, 97) == 1
    assert cm.parabola_offset(0, 1, 1) == 32
    assert cm.parabola_offset(1, 1, 0) == -32
    assert cm.parabola_offset(5, 5, 5) == 0


def test_parabola_ties():
    # 64 num / den on an exact half rounds away from zero
    for a, c, b, want in ((0, 65, 2, 1), (2, 65, 0, -1), (0, 67, 6, 2), (6, 67, 0, -2)):
        num, den = b - a, 2 * (2 * c - a - b)
        assert Fraction(64 * num, den) - Fraction(64 * num, den).__floor__() == Fraction(1, 2)
        assert cm.parabola_offset(a, c, b) == want
    # The common shift keeps 48 bits of the centre
    big = 1 << 70
    assert cm.parabola_offset(big >> 1, big, big >> 1) == 0
    assert cm.parabola_offset(0, big, big) == 32


def test_echo_list_rules():
    P = [10] * 128
    # Candidates at 5, 20, 40, 60, 80 and a plateau at 100 (P[k] >= P[k + 1])
    for k, value in ((5, 500), (20, 900), (40, 900), (60, 700), (80, 400), (100, 800)):
        P[k] = value
    P[101] = 800
    P[1] = 9999
    P[0] = 99999
    P[127] = 10 ** 6
    result = cm.echo_list(P, 96, 127, 24, 3)
    assert result["kept"] == [20, 40, 100, 60]
    S = sum(P[96:128])
    L = 32
    listed = [k for k in result["kept"] if 4 * P[k] * L > 24 * S]
    assert [e["bin"] for e in result["echoes"]] == listed
    assert result["count"] == len(listed)
    assert result["noise"] == cm.noise_mean_bits(S, L, 3)
    # Threshold boundary: 4 P L == K S is not listed, one less K is
    P2 = [0] * 64
    P2[10], P2[9], P2[11], P2[12] = 200, 100, 100, 0
    S2 = 400
    L2 = 4
    k_eq = 4 * 200 * L2 // S2
    assert 4 * 200 * L2 == k_eq * S2
    assert cm.echo_list(P2, 9, 12, k_eq, 0)["count"] == 0
    assert cm.echo_list(P2, 9, 12, k_eq - 1, 0)["count"] == 1
    echo = cm.echo_list(P2, 9, 12, 1, 2)["echoes"][0]
    assert echo["pos"] == 640 and echo["power"] == cm.float32_bits(200, 16)


# ---------------------------------------------------------------------------
# Configuration check


def rules_of(cfg, channels=1, n_max=4096):
    return cm.check(cfg, channels, n_max)


def test_reset_config_passes():
    for n_max in (256, 512, 1024, 2048, 4096):
        for channels in range(1, 9):
            assert cm.check(cm.ChirpConfig(), channels, n_max) == []


def with_(cfg=None, **fields):
    base = cm.ChirpConfig() if cfg is None else cfg
    out = cm.ChirpConfig(**{**base.__dict__, "delay": list(base.delay), "fir": list(base.fir)})
    for name, value in fields.items():
        setattr(out, name, value)
    return out


def test_check_bounds():
    # Rules that need room: a long enough ring and a slow chirp
    base = with_(ring_stride=0x11, rate=1, bg_lo=10, bg_hi=20)
    assert rules_of(base) == []
    cases = [
        ("log_n", dict(log_n=8), dict(log_n=7)),
        ("log_n", dict(log_n=12), dict(log_n=13)),
        ("log_r", dict(log_r=3), dict(log_r=2)),
        ("log_r", dict(log_r=5), dict(log_r=6)),
        ("sweeps", dict(sweeps=1), dict(sweeps=0)),
        ("sweeps", dict(sweeps=256), dict(sweeps=257)),
        ("skip", dict(skip=24), dict(skip=23)),
        ("rate", dict(rate=1), dict(rate=0)),
        ("f0", dict(f0=1 << 28), dict(f0=(1 << 28) - 1)),
        ("echo_k", dict(echo_k=1), dict(echo_k=0)),
        ("bg_hi", dict(bg_hi=127), dict(bg_hi=128)),
        ("bg_order", dict(bg_lo=127, bg_hi=127), dict(bg_lo=127, bg_hi=126)),
        ("bg_order", dict(bg_lo=0, bg_hi=0), dict(bg_lo=1, bg_hi=0)),
    ]
    for rule, good, bad in cases:
        assert rules_of(with_(base, **good)) == [], (rule, good)
        assert rules_of(with_(base, **bad)) == [rule], (rule, bad, rules_of(with_(base, **bad)))
    # End frequency at 7 x 2^28 exactly, and one above
    sweep_len = base.sweep_len
    rate = ((7 << 28) - (1 << 28)) // (sweep_len - 1)
    f0 = (7 << 28) - rate * (sweep_len - 1)
    assert rules_of(with_(base, f0=f0, rate=rate)) == []
    assert rules_of(with_(base, f0=f0 + 1, rate=rate)) == ["f_end"]
    assert rules_of(with_(base, f0=7 << 28, rate=1)) == ["f_end"]
    assert rules_of(with_(base, f0=(7 << 28) + 1, rate=1)) == ["f0", "f_end"]
    # FIR absolute sum at 2.0 and one LSB above
    fir = [4096] * 16
    assert rules_of(with_(base, fir=fir)) == []
    fir[3] = -4097
    assert rules_of(with_(base, fir=fir)) == ["fir"]
    # Ring: the smallest stride that holds the entry, and the top of memory
    for channels, log_n in ((1, 8), (8, 12), (3, 10), (8, 8)):
        need = cm.entry_bytes(channels, log_n)
        stride = -(-need // 4096)
        cfg = with_(base, log_n=log_n, ring_stride=stride)
        assert cm.check(cfg, channels, 4096) == []
        assert cm.check(with_(cfg, ring_stride=stride - 1), channels, 4096) == ["ring_stride"]
        top = ((1 << 32) - 16 * (stride << 12)) >> 12
        assert cm.check(with_(cfg, ring_base=top), channels, 4096) == []
        assert cm.check(with_(cfg, ring_base=top + 1), channels, 4096) == ["ring_end"]
    # LOG_N above N_MAX of a smaller build
    assert cm.check(with_(base, log_n=10), 1, 1024) == []
    assert cm.check(with_(base, log_n=11), 1, 1024) == ["log_n"]


# ---------------------------------------------------------------------------
# Packing


def test_packing_round_trips():
    rng = random.Random(12)
    for _ in range(200):
        cfg = cm.ChirpConfig(log_n=rng.randrange(8, 13), log_r=rng.randrange(3, 6),
                             sweeps=rng.randrange(1, 257), skip=rng.randrange(24, 4096),
                             f0=rng.getrandbits(32), rate=rng.getrandbits(32),
                             win_en=rng.randrange(2), bg_lo=rng.getrandbits(12),
                             bg_hi=rng.getrandbits(12), echo_k=rng.getrandbits(8))
        channels = rng.randrange(1, 9)
        clips = [rng.getrandbits(32) for _ in range(channels)]
        frame = rng.getrandbits(32)
        gaps = rng.choice([0, 5, 65535, 70000])
        overruns = rng.choice([0, 1, 65536, 123])
        valid, error = rng.randrange(2), rng.randrange(2)
        words = cm.descriptor_words(frame, cfg, channels, gaps, overruns, clips, valid, error)
        assert len(words) == 8 and all(0 <= w < 1 << 64 for w in words)
        d = cm.parse_descriptor(words)
        assert d["frame_num"] == frame and d["valid"] == valid and d["error"] == error
        for name in ("win_en", "log_n", "log_r", "sweeps", "f0", "rate", "skip", "bg_lo",
                     "bg_hi", "echo_k"):
            assert d[name] == getattr(cfg, name), name
        assert d["num_channels"] == channels
        assert d["gaps_before"] == min(gaps, 65535)
        assert d["overruns_before"] == min(overruns, 65535)
        assert d["clips"] == clips + [0] * (8 - channels)
        assert d["reserved"] == [0, 0, 0]
        count = rng.randrange(0, 5)
        header = {"noise": rng.getrandbits(32), "count": count, "headroom": rng.randrange(26),
                  "echoes": [{"power": rng.getrandbits(32), "pos": rng.getrandbits(18)}
                             for _ in range(count)]}
        channel = rng.randrange(8)
        hw = cm.header_words(channel, header)
        parsed = cm.parse_header(hw)
        assert parsed["channel"] == channel and parsed["count"] == count
        assert parsed["noise"] == header["noise"] and parsed["headroom"] == header["headroom"]
        assert parsed["echoes"] == [(e["power"], e["pos"]) for e in header["echoes"]]
        assert all(u == 0 or u == (0, 0) for u in parsed["unused"])
        bits = [rng.getrandbits(32) for _ in range(1 << (cfg.log_n - 1))]
        pw = cm.profile_words(bits)
        assert len(pw) == (1 << cfg.log_n) // 4
        assert cm.parse_profile(pw) == bits
    # Field positions of word 0
    cfg = cm.ChirpConfig(log_n=12, log_r=5, sweeps=256, win_en=1)
    w0 = cm.descriptor_words(7, cfg, 8, 0, 0, [0] * 8, 1, 0)[0]
    assert w0 == 7 | 1 << 32 | 1 << 34 | 12 << 36 | 5 << 40 | 7 << 48 | 256 << 55


def test_entry_image_round_trip():
    cfg = cm.ChirpConfig(log_n=8, bg_lo=10, bg_hi=40, echo_k=8)
    rng = random.Random(13)
    channels = []
    for c in range(3):
        rec = [(rng.randint(-5000, 5000), rng.randint(-5000, 5000)) for _ in range(256)]
        channels.append(cm.channel_spectrum(rec, cfg, None, 256, c))
    result = cm.FrameResult(False, [1, 2, 3], channels)
    words = cm.entry_words(42, cfg, 3, 1, 2, result)
    image = bytearray(cm.entry_bytes(3, 8))
    for off, word in words.items():
        image[off:off + 8] = word.to_bytes(8, "little")
    entry = cm.parse_entry(bytes(image))
    assert entry["descriptor"]["frame_num"] == 42 and entry["descriptor"]["clips"][:3] == [1, 2, 3]
    for c in range(3):
        assert entry["profiles"][c] == channels[c].profile
        hdr = entry["headers"][c]
        assert hdr["channel"] == c and hdr["headroom"] == channels[c].headroom
        assert hdr["count"] == channels[c].header["count"]


# ---------------------------------------------------------------------------
# Frame


def test_frame_result_targets_gap_and_clips():
    cfg = cm.ChirpConfig(log_n=8, log_r=3, skip=40, sweeps=2, f0=1 << 28, rate=300000,
                         delay=[0, 17, 63, 5, 0, 0, 0, 0], win_en=1, bg_lo=100, bg_hi=127)
    assert not cm.check(cfg, 3, 256)
    win = cm.blackman_harris_table(256)
    tau = 60.25
    beat = cfg.rate * tau * cfg.n * cfg.decimation / 2.0 ** 32
    s0 = 1000
    codes = scene_codes(cfg, cfg.sweep_len, [(700.0, tau)])
    total = cfg.frame_len + 200
    valid = [1] * (s0 + total)
    data = []
    for c in range(3):
        ch = [2048] * (s0 + total)
        for w in range(cfg.sweeps):
            start = s0 + w * cfg.sweep_len + cfg.delay[c]
            ch[start:start + cfg.sweep_len] = codes
        data.append(ch)
    # Clips inside channel 1's cycles, and one clip outside every sweep window
    data[1][s0 + 17 + 5] = 0
    data[1][s0 + 17 + cfg.sweep_len + 9] = 4095
    data[2][s0 + 10] = 4095
    trace = cm.AdcTrace(0, valid, data)
    result = cm.frame_result(trace, s0, cfg, 3, win, 256)
    assert not result.gap
    assert result.clips == [0, 2, 0]
    for c in (0, 2):
        ch = result.channels[c]
        assert ch.header["count"] >= 1
        assert abs(ch.header["echoes"][0]["pos"] / 64 - beat) <= 1 / 8, (c, beat)
    assert result.channels[0].profile == result.channels[2].profile
    # A low valid in one channel's window only is a gap of the frame
    valid[s0 + cfg.frame_len + 62] = 0
    assert cm.frame_result(cm.AdcTrace(0, valid, data), s0, cfg, 3, win, 256).gap
    valid[s0 + cfg.frame_len + 62] = 1
    valid[s0 + cfg.frame_len + 63] = 0
    assert not cm.frame_result(cm.AdcTrace(0, valid, data), s0, cfg, 3, win, 256).gap
    # The callable form gives the same result
    same = cm.frame_result(lambda u: (valid[u], [d[u] for d in data]), s0, cfg, 3, win, 256)
    assert [ch.profile for ch in same.channels] == [ch.profile for ch in result.channels]
