# Bichir-LRP independent references

import galois
import numpy as np

import blr_model as model

GF2 = galois.GF(2)


def characteristic_poly(m, poly):
    # CFG_POLY as a galois polynomial, bits m and above ignored
    n = (1 << m) - 1
    return galois.Poly.Int((poly & n) | (1 << m))


def galois_sequence(m, poly):
    """One period of the sequence from state 1 by the recurrence of the
    characteristic polynomial, written from galois' coefficients alone."""
    char = characteristic_poly(m, poly)
    taps = [int(c) for c in char.coeffs[::-1]][:m]
    n = (1 << m) - 1
    seq = [1] + [0] * (m - 1)
    while len(seq) < n:
        k = len(seq) - m
        seq.append(sum(taps[i] * seq[k + i] for i in range(m)) & 1)
    return seq


def check_code_period(chips, m, poly, phase):
    """One observed period of chips against galois: minimal polynomial,
    period and phase."""
    n = (1 << m) - 1
    assert len(chips) == n, f"period of {len(chips)} chips, want {n}"
    char = characteristic_poly(m, poly)
    found = galois.berlekamp_massey(GF2(list(chips) * 2))
    assert found == char, f"emitter sequence has minimal polynomial {found}, want {char}"
    assert char.is_primitive(), f"{char} is not primitive"
    ref = galois_sequence(m, poly)
    want = ref[phase:] + ref[:phase]
    assert list(chips) == want, f"emitter period does not start at phase {phase}"


def check_float_reference(record, x, cfg, rcorr):
    """Profiles against the float64 reference within 0.5 output LSB.

    Float64 is allowed a rounding error of 4 m ulp of the sum of |x[k]| (in
    correlation LSB, times d^2 for p2). The FFT's error grows with the size of
    the input, not of the result, so a flat background with small echoes needs
    this bound. It stays far below the half LSB of any output."""
    code = model.code_bits(cfg.m, cfg.poly, cfg.phase)
    scale = float(1 << (cfg.m - 1))
    eps = np.finfo(np.float64).eps
    lags = np.arange(cfg.n, dtype=np.float64)
    for beam in range(model.NUM_BEAMS):
        p1, p2 = model.numpy_reference(x[beam], code, cfg)
        header_base = model.HDR_OFF + model.HDR_STRIDE * beam
        header = model.decode_header([record[header_base + 8 * i] for i in range(model.HDR_WORDS)])
        profile_base = model.PROF_OFF + model.PROF_STRIDE * beam
        words = [model.decode_profile_word(record[profile_base + 8 * d]) for d in range(cfg.n)]
        m1 = np.array([w[0] for w in words], dtype=np.float64)
        m2 = np.array([w[1] for w in words], dtype=np.float64)
        x_sum = float(np.sum(np.abs(np.asarray(x[beam], dtype=np.float64))))
        slack = 4 * cfg.m * eps * max(x_sum, 1.0) / scale
        lsb1 = 2.0 ** header["e1"]
        err1 = np.abs(m1 * lsb1 - p1)
        worst = int(np.argmax(err1 - 0.5 * lsb1))
        assert err1[worst] <= 0.5 * lsb1 + slack, (
            f"beam {beam} lag {worst}: p1 {m1[worst] * lsb1} vs float {p1[worst]}, LSB {lsb1}")
        if rcorr:
            lsb2 = 2.0 ** header["e2"]
            err2 = np.abs(m2 * lsb2 - p2)
            bound = 0.5 * lsb2 + slack * lags * lags
            worst = int(np.argmax(err2 - bound))
            assert err2[worst] <= bound[worst], (
                f"beam {beam} lag {worst}: p2 {m2[worst] * lsb2} vs float {p2[worst]}, LSB {lsb2}")
        else:
            assert not m2.any() and header["e2"] == 0, f"beam {beam}: range correction left out but p2 written"
