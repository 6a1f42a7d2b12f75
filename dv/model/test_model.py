# Self-checks of the reference model

import itertools
import random
from fractions import Fraction

import galois
import numpy as np
import pytest

from . import blr_model as bm

M_VALUES = list(range(7, 13))
X_MAX = 4095 * 65536


def poly_int(poly):
    return int(poly)


def some_primitive_polys(m, count):
    return [poly_int(poly) for poly in itertools.islice(galois.primitive_polys(2, m), count)]


def field_powers(m, poly):
    # x^k mod f(x) as integers, k = 0 to N-1, by polynomial arithmetic over GF(2)
    full = poly_int(poly) | (1 << m)
    n = (1 << m) - 1
    power = 1
    out = []
    for _ in range(n):
        out.append(power)
        power <<= 1
        if power >> m:
            power ^= full
    return out


def field_sequence(m, poly):
    # a[k] = bit 0 of x^k mod f(x) satisfies the recurrence of f, an M-sequence when f is primitive
    return [power & 1 for power in field_powers(m, poly)]


def cyclic_shift_of(seq, ref):
    n = len(ref)
    doubled = ref + ref
    for shift in range(n):
        if doubled[shift:shift + n] == seq:
            return shift
    return None


def lone_echo(code, lag, amplitude):
    n = len(code)
    return [amplitude * code[(k - lag) % n] for k in range(n)]


def test_code_matches_galois_field_sequence():
    for m in M_VALUES:
        polys = [poly_int(galois.primitive_poly(2, m))] + some_primitive_polys(m, 2)
        for poly in polys:
            ref = field_sequence(m, poly)
            bits = bm.code_bits(m, poly, 0)
            assert cyclic_shift_of(bits, ref) is not None, f"m {m} poly {poly:#x}"
            # State 1 means a[0] = 1 and a[1..m-1] = 0
            assert bits[:m] == [1] + [0] * (m - 1)
            assert sum(bits) == (1 << (m - 1))
        print(f"m {m}: {len(polys)} polynomials match GF(2^{m}) sequences")


def test_field_powers_match_galois_field():
    # galois compiles every field on first use, so one degree cross-checks the arithmetic above
    m = 7
    poly = galois.primitive_poly(2, m)
    field = galois.GF(2**m, irreducible_poly=poly, verify=False)
    powers = field(2) ** np.arange((1 << m) - 1)
    assert [int(value) for value in powers] == field_powers(m, int(poly))


def test_code_matches_galois_flfsr():
    # The galois shift register is slow to compile, so it runs at one degree
    for m in (7,):
        poly = galois.primitive_poly(2, m)
        n = (1 << m) - 1
        lfsr = galois.FLFSR(poly.reverse())
        assert int(lfsr.characteristic_poly) == int(poly)
        ref = [int(bit) for bit in lfsr.step(n)]
        assert cyclic_shift_of(bm.code_bits(m, int(poly), 0), ref) is not None


def test_phase_start():
    rng = random.Random(1)
    for m in M_VALUES:
        poly = poly_int(galois.primitive_poly(2, m))
        n = (1 << m) - 1
        base = bm.code_bits(m, poly, 0)
        for phase in [0, 1, m, n - 1] + [rng.randrange(n) for _ in range(3)]:
            bits = bm.code_bits(m, poly, phase)
            assert bits == base[phase:] + base[:phase]
            states = bm.code_states(m, poly, phase)
            assert states[0] == bm.start_state_for_phase(m, poly, phase)
            # a[k] is bit 0 of S[k] and S[k] = sum a[k+i] 2^i
            for k in (0, 5, n - 1):
                assert states[k] == sum(bits[(k + i) % n] << i for i in range(m))


def test_recurrence():
    m, poly = 9, poly_int(galois.primitive_poly(2, 9))
    bits = bm.code_bits(m, poly, 17)
    n = len(bits)
    for k in range(n):
        feedback = 0
        for i in range(m):
            feedback ^= ((poly >> i) & 1) & bits[(k + i) % n]
        assert bits[(k + m) % n] == feedback


def test_lone_echo_and_background():
    rng = random.Random(2)
    for m in M_VALUES:
        poly = poly_int(galois.primitive_poly(2, m))
        n = (1 << m) - 1
        code = bm.code_bits(m, poly, rng.randrange(n))
        lag = rng.randrange(n)
        amplitude = rng.randrange(1, 4096)
        r = bm.correlate(lone_echo(code, lag, amplitude), code)
        assert r[lag] == amplitude * (n + 1) // 2
        assert all(value == 0 for d, value in enumerate(r) if d != lag)
        background = rng.randrange(1, X_MAX)
        assert bm.correlate([background] * n, code) == [background] * n


def test_correlation_equals_transform_readout():
    rng = random.Random(3)
    for m in M_VALUES:
        for poly in some_primitive_polys(m, 2):
            n = (1 << m) - 1
            phase = rng.randrange(n)
            cfg = bm.FrameConfig(m=m, poly=poly, phase=phase, bg_lo=0, bg_hi=n - 1)
            code = bm.code_bits(m, poly, phase)
            x = [rng.randrange(X_MAX) for _ in range(n)]
            r = bm.correlate(x, code)
            words = bm.walsh_hadamard(bm.bank_words(cfg, x))
            addrs = bm.readout_addrs(m, poly)
            assert sorted(addrs) == list(range(1, n + 1))
            assert [-words[addr] for addr in addrs] == r
            # Parseval of the Walsh-Hadamard transform
            assert sum(v * v for v in r) + sum(x) ** 2 == (1 << m) * sum(v * v for v in x)


def test_correlation_against_float():
    rng = np.random.default_rng(4)
    for m in M_VALUES:
        poly = poly_int(galois.primitive_poly(2, m))
        n = (1 << m) - 1
        code = bm.code_bits(m, poly, 0)
        x = rng.integers(0, 1 << 20, n)
        r = np.array(bm.correlate(x, code), dtype=np.float64)
        c = 2.0 * np.array(code) - 1.0
        direct = np.array([np.dot(x.astype(np.float64), np.roll(c, d)) for d in range(n)])
        assert np.array_equal(r, direct)


def check_half_lsb(cfg, x, code, result):
    p1, p2 = bm.numpy_reference(x, code, cfg)
    slack = 1e-12 * float(np.sum(np.abs(x))) * cfg.m / float(1 << (cfg.m - 1))
    lags = np.arange(cfg.n, dtype=np.float64)
    lsb1 = 2.0 ** result.e1
    lsb2 = 2.0 ** result.e2
    err1 = np.abs(np.array(result.m1, dtype=np.float64) * lsb1 - p1)
    err2 = np.abs(np.array(result.m2, dtype=np.float64) * lsb2 - p2)
    assert np.all(err1 <= 0.5 * lsb1 + slack)
    assert np.all(err2 <= 0.5 * lsb2 + slack * lags * lags)
    # The shift is the smallest: one less would overflow (or the shift is zero)
    for mant, shift in ((result.m1, result.s1), (result.m2, result.s2)):
        assert all(bm.MANT_MIN <= value <= bm.MANT_MAX for value in mant)
        if shift > 0:
            assert max(mant) > (1 << 30) - 2 or min(mant) < -(1 << 30) + 1


def test_profiles_within_half_lsb():
    rng = random.Random(5)
    for m in M_VALUES:
        for trial in range(3):
            poly = rng.choice(some_primitive_polys(m, 4))
            n = (1 << m) - 1
            low = rng.randrange(n)
            high = rng.randrange(low, n)
            cfg = bm.FrameConfig(m=m, poly=poly, phase=rng.randrange(n), bg_lo=low, bg_hi=high)
            code = bm.code_bits(m, poly, cfg.phase)
            scale = rng.choice([4095, 1 << 16, X_MAX])
            x = [rng.randrange(scale) for _ in range(n)]
            if trial == 2:
                x = [value + v2 for value, v2 in zip(lone_echo(code, rng.randrange(n), X_MAX // 2), x)]
                x = [min(value, X_MAX) for value in x]
            result = bm.post_beam(bm.correlate(x, code), cfg)
            check_half_lsb(cfg, x, code, result)
            assert result.m2[0] == 0
            assert 0 <= result.s1 <= 10 and 0 <= result.s2 <= 34
            assert result.e1 == result.s1 - (m - 1)
            # The hardware tie rule on v_t gives the same mantissas
            hw1, hw2 = bm.post_beam_hw(result.r, cfg, result.s1, result.s2)
            assert hw1 == result.m1 and hw2 == result.m2


def test_largest_correlation_shift():
    # Full-scale echo: r(L) = 2048 x 4095 x 65536, just below 2^39
    m, poly = 12, 0x1053
    n = 4095
    cfg = bm.FrameConfig(m=m, poly=poly, bg_lo=0, bg_hi=0)
    code = bm.code_bits(m, poly, 0)
    x = lone_echo(code, n - 1, X_MAX)
    r = bm.correlate(x, code)
    assert r[n - 1] == 2048 * X_MAX < (1 << 39)
    result = bm.post_beam(r, cfg)
    assert result.s1 == 8
    check_half_lsb(cfg, x, code, result)


def test_rne_ties_by_hand():
    # Window lags 0 and 1 hold 0 and 1, so the mean is exactly 1/2 and v = r - 1/2
    cfg = bm.FrameConfig(m=7, poly=0x83, bg_lo=0, bg_hi=1)
    r = [0, 1, 5, 6] + [0] * 123
    result = bm.post_beam(r, cfg)
    assert result.s1 == 0
    # -0.5 -> 0, 0.5 -> 0, 4.5 -> 4, 5.5 -> 6
    assert result.m1[:4] == [0, 0, 4, 6]
    assert (result.mean_int, result.mean_frac) == (0, 1 << 39)
    # p2 at s2 = 0: 0, 0.5 x 1 -> 0, 4.5 x 4 = 18, 5.5 x 9 = 49.5 -> 50
    assert result.s2 == 0
    assert result.m2[:4] == [0, 0, 18, 50]
    # -0.5 x 4 = -2 at lag 4
    assert result.m2[4] == -8


def test_near_tie_with_truncated_mean():
    # Window r = 1, 0, 0 (W = 3): mean 1/3 and mean_t = floor(2^40 / 3) / 2^40, below it
    cfg = bm.FrameConfig(m=7, poly=0x83, bg_lo=0, bg_hi=2)
    r = [1, 0, 0, 4] + [0] * 122 + [190000]
    result = bm.post_beam(r, cfg)
    assert result.mean_scaled == ((1 << 40) - 1) // 3
    # v(126) x 126^2 = (190000 - 1/3) x 15876 is above 2^31 - 1, so s2 = 1
    assert result.s2 == 1 and result.s1 == 0
    # v(3) = 11/3, v(3) x 9 / 2 = 16.5 is an exact tie and rounds to 16
    assert result.m2[3] == 16
    assert result.m1[3] == 4
    # v_t(3) x 9 / 2 lies 1.5 x 2^-40 above the tie, inside the tie window
    v_t = (4 << 40) - result.mean_scaled
    assert bm.round_hw(v_t * 9, 1) == 16
    assert (v_t * 9) % (1 << 41) - (1 << 40) == 3
    # Without the tie window the value would round up
    assert ((v_t * 9) + (1 << 40)) >> 41 == 17
    # v(126) x 126^2 / 2 = 1,508,217,354 - 15876/6 = 1508214708, no fraction
    assert result.m2[126] == (190000 * 3 - 1) * 15876 // 6


def test_hw_rule_on_random_near_ties():
    rng = random.Random(6)
    checked = 0
    for _ in range(3000):
        width = rng.randrange(1, 4096)
        total = rng.randrange(-(1 << 45), 1 << 45)
        value = rng.randrange(-(1 << 39), 1 << 39)
        lag = rng.randrange(4096)
        shift = rng.randrange(0, 35)
        num = (value * width - total) * lag * lag
        exact = bm.rne_div(num, width << shift)
        mean_scaled = (total << bm.F) // width
        v_t = ((value << bm.F) - mean_scaled) * lag * lag
        assert bm.round_hw(v_t, shift) == exact
        checked += 1
    # Constructed ties: v d^2 / 2^s = q + 1/2 exactly
    for _ in range(2000):
        width = rng.choice([3, 5, 7, 255, 4095])
        shift = rng.randrange(1, 20)
        lag = width * rng.randrange(1, 4095 // width + 1)
        half_units = rng.randrange(-(1 << 20), 1 << 20) * 2 + 1
        target = Fraction(half_units * (1 << (shift - 1)))
        v = target / (lag * lag)
        value = rng.randrange(-(1 << 20), 1 << 20)
        total_frac = value - v
        if (total_frac * width).denominator != 1:
            continue
        total = int(total_frac * width)
        num = (value * width - total) * lag * lag
        assert Fraction(num, width << shift).denominator == 2
        exact = bm.rne_div(num, width << shift)
        assert exact % 2 == 0
        mean_scaled = (total << bm.F) // width
        v_t = ((value << bm.F) - mean_scaled) * lag * lag
        assert bm.round_hw(v_t, shift) == exact
        checked += 1
    print(f"{checked} values agree with the tie rule")


def test_echo_threshold_truncated_mean():
    # m = 7, 64 periods, window 100..102, ECHO_K = 6
    cfg = bm.FrameConfig(m=7, poly=0x83, periods=64, bg_lo=100, bg_hi=102, echo_k=6)
    assert bm.check_config(cfg)[0]
    n = cfg.n
    code = bm.code_bits(cfg.m, cfg.poly, cfg.phase)
    # One period of the received samples: 1 LSB at lag 100 and 3 LSB at lag 20
    scene = [code[(i - 100) % n] + 3 * code[(i - 20) % n] for i in range(n)]
    x = bm.chip_sums(cfg, [scene])[0]
    r = bm.correlate(x, code)
    assert r[100] == 64 * 64 and r[20] == 3 * 64 * 64
    assert all(value == 0 for d, value in enumerate(r) if d not in (20, 100))
    # Exact mean 4096/3, exact noise (2 x 4096/3 + 2 x 4096/3) / 3 = 16384/9
    # 6 x noise = 32768/3 = v(20) exactly, so the exact rule lists no echo
    mean = Fraction(4096, 3)
    noise = (abs(4096 - mean) + 2 * mean) / 3
    assert 12288 - mean == 6 * noise
    # Truncation puts mean_t below 4096/3 by e1 and noise_t below by 2 e1 / 3 + e2,
    # so v_t(20) = 32768/3 + e1 exceeds 6 noise_t = 32768/3 - 2 e1 - 6 e2
    result = bm.post_beam(r, cfg)
    mean_scaled = (4096 << 40) // 3
    noise_scaled = ((4096 << 40) + mean_scaled) // 3
    assert result.mean_scaled == mean_scaled and result.noise_scaled == noise_scaled
    assert (12288 << 40) - mean_scaled > 6 * noise_scaled
    assert result.s1 == 0
    # M1(20) = RNE(32768/3) = 10923, OFF = 0 with equal neighbours, lag 100 is below threshold
    assert result.echoes == [(20, 0, 10923)]
    assert result.mean_int == 1365 and result.noise_int == 1820


def test_echo_order_and_offset():
    cfg = bm.FrameConfig(m=7, poly=0x83, bg_lo=0, bg_hi=9, echo_k=1)
    r = [0] * 127
    # Five peaks, two of equal height, plus a plateau that is no local maximum
    for lag, height in ((30, 500), (50, 800), (70, 800), (90, 300), (110, 900)):
        r[lag] = height
    r[49], r[51] = 400, 100
    r[126], r[0] = 1000, 1000
    result = bm.post_beam(r, cfg)
    lags = [echo[0] for echo in result.echoes]
    # Lag 126 ties its right neighbour (lag 0, circular) and is a maximum, lag 0 is not
    assert lags == [126, 110, 50, 70]
    offsets = {lag: off for lag, off, _ in result.echoes}
    # y- 400, y0 800, y+ 100: -floor(128 x 300 / 1100) = -34
    assert offsets[50] == -34
    # y- 0, y0 1000, y+ 1000: floor(128 x 1000 / 1000) = 128
    assert offsets[126] == 128
    assert offsets[110] == 0
    assert all(amp == result.m1[lag] for lag, _, amp in result.echoes)
    assert bm.post_beam(r, cfg, echo=False).echoes == []


def test_rcorr_off():
    cfg = bm.FrameConfig(m=7, poly=0x83, bg_lo=0, bg_hi=126)
    r = list(range(127))
    result = bm.post_beam(r, cfg, rcorr=False)
    assert result.e2 == 0 and result.m2 == [0] * 127


def test_check_config():
    ok, reasons = bm.check_config(bm.FrameConfig())
    assert ok, reasons
    default = bm.FrameConfig()
    assert (default.m, default.chip_div, default.periods, default.poly) == (12, 1, 64, 0x1053)
    assert (default.bg_lo, default.bg_hi, default.win_len) == (3840, 4094, 255)

    def rejects(**changes):
        cfg = bm.FrameConfig(**changes)
        ok, reasons = bm.check_config(cfg)
        assert not ok, changes
        print(f"rejected {changes}: {'; '.join(reasons)}")
        return "; ".join(reasons)

    assert "M" in rejects(m=6)
    assert "M" in rejects(m=13)
    assert "CHIP_DIV" in rejects(chip_div=3)
    assert "CHIP_DIV" in rejects(chip_div=0)
    assert "PERIODS" in rejects(periods=0)
    assert "PERIODS" in rejects(periods=65537)
    assert "PERIODS x D" in rejects(periods=32769, chip_div=2)
    assert bm.check_config(bm.FrameConfig(periods=32768, chip_div=2))[0]
    assert bm.check_config(bm.FrameConfig(periods=65536))[0]
    assert "PHASE" in rejects(phase=4095)
    assert bm.check_config(bm.FrameConfig(phase=4094))[0]
    assert "BG_HI" in rejects(bg_hi=4095)
    assert "BG_HI" in rejects(bg_lo=100, bg_hi=99)
    assert "STRIDE" in rejects(ring_stride=0x40000)
    assert "2^32" in rejects(ring_base=0xFFFFF000)
    assert bm.check_config(bm.FrameConfig(ring_base=(1 << 32) - 16 * 0x41000))[0]
    assert "2^32" in rejects(ring_base=(1 << 32) - 16 * 0x41000 + 0x1000)
    # Frame length: 15 periods of 4095 pass and 14 fail with the default window
    assert "frame" in rejects(periods=14)
    assert bm.check_config(bm.FrameConfig(periods=15))[0]
    # m = 7, W = 1: 8 x 384 + 1 = 3073 samples, 25 periods of 127 pass, 24 fail
    small = dict(m=7, poly=0x83, bg_lo=0, bg_hi=0)
    assert bm.check_config(bm.FrameConfig(periods=25, **small))[0]
    assert "frame" in rejects(periods=24, **small)
    assert bm.check_config(bm.FrameConfig(periods=13, chip_div=2, **small))[0]
    assert "frame" in rejects(periods=12, chip_div=2, **small)
    # Polynomial period: reducible, irreducible but not primitive, and t_0 = 0
    assert "POLY" in rejects(m=7, poly=0x81, bg_lo=0, bg_hi=0)
    non_primitive = [int(p) for p in galois.irreducible_polys(2, 8) if not p.is_primitive()]
    assert "POLY" in rejects(m=8, poly=non_primitive[0], bg_lo=0, bg_hi=0)
    assert "POLY" in rejects(m=7, poly=0x82, bg_lo=0, bg_hi=0)
    # Bits m and above are ignored, so the galois integer value is accepted as it is
    for m in M_VALUES:
        for poly in some_primitive_polys(m, 3):
            assert bm.check_config(bm.FrameConfig(m=m, poly=poly, bg_lo=0, bg_hi=0, periods=64))[0]
            assert bm.check_config(bm.FrameConfig(m=m, poly=poly & ((1 << m) - 1), bg_lo=0,
                                                  bg_hi=0, periods=64))[0]


def test_transform_slot_rule_at_m12():
    # (m + 2) x 2^m / 8 cycles per transform gives the same shortest frame at m = 12
    need = 8 * ((12 + 2) * 4096 // 8) + 255
    assert -(-need // 4095) == 15


def test_guard_periods():
    assert bm.guard_periods(0, 127) == 1
    assert bm.guard_periods(127, 127) == 1
    assert bm.guard_periods(4095, 127) == 33
    assert bm.guard_periods(4095 * 8, 255) == 129
    assert bm.guard_periods(128, 127) == 2
    assert bm.guard_periods(127, 4095) == 1


def test_chip_sums_forms_agree():
    rng = random.Random(7)
    cfg = bm.FrameConfig(m=7, poly=0x83, chip_div=4, periods=3, bg_lo=0, bg_hi=0,
                         delay=[rng.randrange(64) for _ in range(8)])
    period = [[rng.randrange(4096) for _ in range(cfg.period_len)] for _ in range(8)]
    periodic = bm.chip_sums(cfg, period)
    frame = bm.chip_sums(cfg, [p * cfg.periods for p in period])
    assert periodic == frame
    assert periodic[0][5] == 3 * sum(period[0][20:24])
    # A stream with the frame starting at emitter sample 1000
    start = 1000
    stream = []
    for beam in range(8):
        values = [rng.randrange(4096) for _ in range(start + 64 + cfg.frame_len + 10)]
        stream.append(values)
    samples = bm.frame_samples_from_stream(cfg, stream, start)
    assert samples[3][0] == stream[3][start + cfg.delay[3]]
    x = bm.chip_sums(cfg, samples, kind="frame")
    first = start + cfg.delay[2]
    expect = sum(stream[2][first + p * cfg.period_len + 4 * 9 + j] for p in range(3) for j in range(4))
    assert x[2][9] == expect
    assert bm.clip_counts(cfg, [[0, 4095, 1, 4094] * 126 + [5] * 4]) == [3 * 252]


def test_clip_counts_and_diag_capture():
    cfg = bm.FrameConfig(m=7, poly=0x83, periods=40, bg_lo=0, bg_hi=0)
    period = [0, 4095] + [7] * 125
    assert bm.clip_counts(cfg, [period]) == [80]
    raw = bm.diag_capture(cfg, [period])
    assert len(raw[0]) == 4096 and raw[0][127] == 0 and raw[0][128] == 4095
    short = bm.FrameConfig(m=7, poly=0x83, periods=25, bg_lo=0, bg_hi=0)
    assert len(bm.diag_capture(short, [period])[0]) == 25 * 127


def test_diag_pattern():
    bits = bm.diag_bits(200)
    assert bits[:10] == [0] * 9 + [1]
    assert bits[10:20] == [0] * 8 + [1] * 2
    assert bits[90:100] == [1] * 10
    assert bits[100:200] == bits[:100]
    cfg = bm.FrameConfig(m=7, poly=0x83, periods=25, chip_div=2, diag=True, bg_lo=0, bg_hi=0)
    emitted = bm.emitter_samples(cfg, 0, 1)
    # The pattern restarts at the frame after a guard of one period (254 samples)
    assert emitted[254:254 + 20] == [0] * 18 + [1] * 2
    assert emitted[0:20] == [0] * 18 + [1] * 2
    assert emitted[200:220] == [0] * 18 + [1] * 2


def test_emitter_and_frame_starts():
    cfg = bm.FrameConfig(m=7, poly=0x83, periods=25, chip_div=2, bg_lo=0, bg_hi=0)
    code = bm.code_bits(7, 0x83, 0)
    emitted = bm.emitter_samples(cfg, 4095, 1)
    guard = bm.guard_periods(4095, 254)
    assert guard == 17
    starts = bm.frame_starts(cfg, 4095, 2)
    assert starts == [17 * 254, 17 * 254 + 25 * 254]
    assert len(emitted) == starts[1]
    assert emitted[0:2] == [code[0]] * 2
    assert emitted[starts[0] + 2 * 5] == code[5]


def test_record_layout():
    cfg = bm.FrameConfig(m=7, poly=0x83, periods=64, chip_div=2, bg_lo=5, bg_hi=100, echo_k=2)
    code = bm.code_bits(cfg.m, cfg.poly, cfg.phase)
    rng = random.Random(8)
    x = [bm.chip_sums(cfg, [[rng.randrange(200) + 3000 * (code[(i // 2 - 40) % 127])
                              for i in range(254)]])[0] for _ in range(8)]
    beams = bm.model_frame(cfg, x)
    clips = [beam * 1000 + 3 for beam in range(8)]
    record = bm.frame_record(cfg, beams, clips, 0x1234_5678)
    assert len(record) == 2 + 8 * 16 + 8 * 127
    desc = bm.decode_descriptor(record[0], record[8])
    assert desc == {"frame_num": 0x12345678, "valid": 1, "error": 0, "diag": 0, "m": 7,
                    "chip_div": 2, "periods": 64, "bg_lo": 5, "bg_hi": 100}
    assert record[0] == 0x12345678 | (1 << 32) | (7 << 40) | (2 << 48)
    assert record[8] == 64 | (5 << 32) | (100 << 48)
    for beam in range(8):
        words = [record[0x80 + 0x80 * beam + 8 * i] for i in range(16)]
        header = bm.decode_header(words)
        assert header["beam"] == beam and header["clip"] == clips[beam]
        assert header["e1"] == beams[beam].e1 and header["e2"] == beams[beam].e2
        assert header["echoes"] == beams[beam].echoes
        assert header["mean_int"] == beams[beam].mean_int
        assert header["noise_frac"] == beams[beam].noise_frac
        assert all(words[i] == 0 for i in (5, 6, 7))
        for lag in (0, 1, 126):
            word = record[0x1000 + 0x8000 * beam + 8 * lag]
            assert bm.decode_profile_word(word) == (beams[beam].m1[lag], beams[beam].m2[lag])
        assert 0x1000 + 0x8000 * beam + 8 * 127 not in record
    assert len(beams[0].echoes) >= 1 and beams[0].echoes[0][0] == 40
    # Negative fields use two's complement in their bits
    neg = bm.BeamResult(e1=-6, e2=-1, m1=[-1], m2=[-2], mean_int=-3, mean_frac=5,
                        echoes=[(7, -100, -9)])
    words = bm.header_words(2, neg, 0)
    assert words[0] & 0xFFFF == 0xFFFA and words[1] == (1 << 64) - 3
    assert words[8] == 7 | (((1 << 16) - 100) << 16) | (((1 << 32) - 9) << 32)
    assert bm.profile_word(-1, -2) == 0xFFFFFFFE_FFFFFFFF
    error = bm.frame_record(cfg, beams, clips, 3, error=True)
    assert error[0] >> 33 & 1 == 1


def test_diag_record():
    cfg = bm.FrameConfig(m=7, poly=0x83, periods=25, bg_lo=0, bg_hi=0, diag=True)
    raw = [[(beam * 100 + i) & 0xFFF for i in range(3175)] for beam in range(8)]
    record = bm.frame_record(cfg, raw, [1] * 8, 9)
    assert record[0] >> 34 & 1 == 1
    words_per_beam = (3175 + 3) // 4
    assert len(record) == 2 + 8 * 16 + 8 * words_per_beam
    last = record[0x1000 + 0x8000 * 1 + 8 * (words_per_beam - 1)]
    assert bm.decode_diag_word(last) == [raw[1][3172], raw[1][3173], raw[1][3174], 0]
    assert record[0x80 + 0x80 * 3] == (3 << 24) | (1 << 32)
    assert all(record[0x80 + 0x80 * 3 + 8 * i] == 0 for i in range(1, 16))


def timeline_config(delay):
    cfg = bm.FrameConfig(m=7, poly=0x83, periods=2, bg_lo=64, bg_hi=126, delay=list(delay))
    return cfg


def test_windows_follow_each_beam_delay():
    cfg = timeline_config([0, 5, 9, 17, 30, 41, 50, 63])
    start = 100
    length = cfg.frame_len
    valid = np.ones(start + length + 200, dtype=np.uint8)
    assert bm.receive_windows(cfg, start)[7] == (start + 63, start + 63 + length)
    assert bm.windows_close(cfg, start) == start + length + 63
    # First and last cycle of a window, and the cycles just outside
    cases = [(start, False), (start - 1, True), (start + length + 62, False), (start + length + 63, True),
             (start + 62, False)]
    for cycle, complete in cases:
        trial = valid.copy()
        trial[cycle] = 0
        assert bm.frame_complete(cfg, start, trial) == complete, cycle
    trial = valid.copy()
    trial[start + length + 20] = 0
    gaps = bm.gap_cycles(cfg, start, trial)
    assert [bool(beam) for beam in gaps] == [False, False, False, False, True, True, True, True]


def test_gap_in_two_windows():
    cfg = timeline_config([0] * 7 + [63])
    start, length = 50, cfg.frame_len
    boundary = start + length
    valid = np.ones(start + 3 * length + 200, dtype=np.uint8)
    valid[boundary + 10] = 0
    frames = [(0, start, cfg), (1, boundary, cfg), (2, boundary + length, cfg)]
    adc = np.zeros((bm.NUM_BEAMS, len(valid)), dtype=np.int64)
    outcomes = bm.frame_outcomes(frames, adc, valid)
    assert [outcome.complete for outcome in outcomes] == [False, False, True]
    # Past the windows of the earlier frame only the later one is hit
    valid[boundary + 10] = 1
    valid[boundary + 63] = 0
    outcomes = bm.frame_outcomes(frames, adc, valid)
    assert [outcome.complete for outcome in outcomes] == [True, False, True]


def test_delay_change_overlap_and_hole():
    before = timeline_config([40] * 8)
    after = timeline_config([10] * 8)
    start, length = 0, before.frame_len
    boundary = start + length
    valid = np.ones(3 * length, dtype=np.uint8)
    valid[boundary + 20] = 0
    adc = np.zeros((bm.NUM_BEAMS, len(valid)), dtype=np.int64)
    # From 40 to 10 cycles B + 10 to B + 39 lie in both windows
    outcomes = bm.frame_outcomes([(0, start, before), (1, boundary, after)], adc, valid)
    assert [outcome.complete for outcome in outcomes] == [False, False]
    # From 10 to 40 they lie in neither
    outcomes = bm.frame_outcomes([(0, start, after), (1, boundary, before)], adc, valid)
    assert [outcome.complete for outcome in outcomes] == [True, True]


def test_gap_in_guard():
    old = timeline_config([0] * 7 + [63])
    new = replace_cfg(old, m=8, poly=0x11D)
    start = 0
    boundary = start + old.frame_len
    guard = bm.guard_periods(old.period_len, new.period_len) * new.period_len
    valid = np.ones(boundary + guard + new.frame_len + 100, dtype=np.uint8)
    adc = np.zeros((bm.NUM_BEAMS, len(valid)), dtype=np.int64)
    frames = [(0, start, old), (1, boundary + guard, new)]
    for cycle, want in ((boundary + 62, [False, True]), (boundary + 63, [True, True]),
                        (boundary + guard - 1, [True, True])):
        trial = valid.copy()
        trial[cycle] = 0
        assert [outcome.complete for outcome in bm.frame_outcomes(frames, adc, trial)] == want, cycle


def replace_cfg(cfg, **changes):
    from dataclasses import replace
    return replace(cfg, delay=list(cfg.delay), **changes)


def test_clip_counts_take_valid_samples_only():
    before = timeline_config([40] + [0] * 7)
    after = timeline_config([10] + [0] * 7)
    length = before.frame_len
    cycles = 2 * length + 100
    rng = np.random.default_rng(3)
    adc = rng.integers(1, 4095, (bm.NUM_BEAMS, cycles))
    valid = np.ones(cycles, dtype=np.uint8)
    # Junk at 0 and 4095 without valid is never counted
    adc[:, 30:40] = 4095
    valid[30:40] = 0
    # A valid clipped sample of beam 0 in the overlap counts in both frames
    adc[0, length + 20] = 0
    adc[3, length + 20] = 4095
    outcomes = bm.frame_outcomes([(0, 0, before), (1, length, after)], adc, valid)
    assert outcomes[0].clips[0] == 1 and outcomes[1].clips[0] == 1
    assert outcomes[0].clips[3] == 0 and outcomes[1].clips[3] == 1
    assert outcomes[0].clips[1] == 0, "junk without valid counted"
    assert not outcomes[0].complete and outcomes[1].complete
    totals = bm.clip_totals(outcomes)
    assert totals[0] == 2 and totals[3] == 1 and sum(totals) == 3


def test_discard_deadline():
    cfg = timeline_config([63] * 8)
    outcome = bm.frame_outcomes([(4, 10, cfg)], np.zeros((8, 10 + cfg.frame_len + 63)),
                                np.ones(10 + cfg.frame_len + 63, dtype=np.uint8))[0]
    assert outcome.closes == 10 + cfg.frame_len + 63
    assert outcome.deadline == 10 + cfg.frame_len - 1 + 100
    assert outcome.closes <= outcome.deadline
