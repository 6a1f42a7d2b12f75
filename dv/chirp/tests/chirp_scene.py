# Chirped ranging engine scene

import math

import numpy as np

TWO32 = float(1 << 32)
ADC_MAX = 4095
ADC_MID = 2048


def sweep_len(cfg):
    return (cfg.skip + (1 << cfg.log_n)) << (cfg.log_r + 1)


class Transmit:
    """Sweeps sent by the laser, by player index (index 0 is the cycle of the
    first strobe of a run). Each sweep is (start, length, f0, rate)."""

    def __init__(self):
        self.sweeps = []

    def add(self, start, length, f0, rate):
        if self.sweeps:
            last = self.sweeps[-1]
            assert start >= last[0] + last[1], f"sweep at {start} overlaps the one at {last[0]}"
        self.sweeps.append((int(start), int(length), int(f0), int(rate)))

    @property
    def end(self):
        if not self.sweeps:
            return 0
        start, length, _, _ = self.sweeps[-1]
        return start + length

    def phase(self, v):
        """Transmitted phase in turns at fractional player indices v, and the
        mask of indices inside a sweep (the DAC is at mid-scale outside)."""
        v = np.asarray(v, dtype=np.float64)
        turns = np.zeros(v.shape)
        active = np.zeros(v.shape, dtype=bool)
        if not self.sweeps:
            return turns, active
        starts = np.array([s[0] for s in self.sweeps], dtype=np.float64)
        which = np.searchsorted(starts, v, side="right") - 1
        for index in np.unique(which):
            if index < 0:
                continue
            start, length, f0, rate = self.sweeps[index]
            sel = (which == index) & (v < start + length)
            if not sel.any():
                continue
            t = v[sel] - start
            whole = np.floor(t)
            frac = t - whole
            ti = whole.astype(np.uint64)
            # Exact phase at the whole sample, modulo 2^32
            tri = (ti * (ti - np.uint64(1))) // np.uint64(2)
            exact = (np.uint64(f0) * ti + np.uint64(rate) * tri) & np.uint64(0xFFFFFFFF)
            # Quadratic phase over the fraction of a sample
            freq = f0 + rate * whole - rate / 2.0
            extra = frac * freq + rate * frac * frac / 2.0
            turns[sel] = np.mod((exact.astype(np.float64) + extra) / TWO32, 1.0)
            active[sel] = True
        return turns, active


class Scene:
    """ADC input of every channel: echoes of the transmitted chirp at
    fractional delays, a DC level for the background light, Gaussian noise,
    clipping and 12-bit quantization. path[c] is the channel's hardware delay
    in cycles, which DELAY[c] is meant to remove."""

    def __init__(self, channels, dc=ADC_MID, noise=0.0, seed=1, path=None):
        self.channels = channels
        self.dc = [float(dc)] * channels if np.isscalar(dc) else [float(x) for x in dc]
        self.noise = noise
        self.seed = seed
        self.path = list(path) if path is not None else [0] * channels
        self.echoes = [[] for _ in range(channels)]
        self.gaps = []
        self.fixed = {}

    def add_echo(self, channel, amplitude, tau):
        self.echoes[channel].append((float(amplitude), float(tau)))

    def add_gap(self, first, last):
        """ADC valid low from player index first to last, inclusive."""
        self.gaps.append((int(first), int(last)))

    def set_fixed(self, channel, code):
        """A constant code on the channel, in place of its echoes and DC."""
        self.fixed[channel] = int(code)

    def idle_codes(self):
        codes = []
        for channel in range(self.channels):
            if channel in self.fixed:
                codes.append(self.fixed[channel])
            else:
                codes.append(int(min(max(round(self.dc[channel]), 0), ADC_MAX)))
        return codes

    def samples(self, transmit, first, count):
        """Codes (count x channels, int) and valid (count) from player index first."""
        index = np.arange(first, first + count, dtype=np.float64)
        codes = np.zeros((count, self.channels), dtype=np.int64)
        rng = np.random.default_rng([self.seed, first])
        for channel in range(self.channels):
            if channel in self.fixed:
                codes[:, channel] = self.fixed[channel]
                continue
            value = np.full(count, self.dc[channel])
            for amplitude, tau in self.echoes[channel]:
                turns, active = transmit.phase(index - self.path[channel] - tau)
                value += np.where(active, amplitude * np.sin(2.0 * math.pi * turns), 0.0)
            if self.noise:
                value += rng.normal(0.0, self.noise, count)
            codes[:, channel] = np.clip(np.rint(value), 0, ADC_MAX).astype(np.int64)
        valid = np.ones(count, dtype=np.uint8)
        for lo, hi in self.gaps:
            a = max(lo, first)
            b = min(hi + 1, first + count)
            if a < b:
                valid[a - first:b - first] = 0
        return codes, valid


def bin_of(rate, tau, n, d):
    """Beat bin of a delay tau (cycles) beyond the channel's DELAY."""
    return rate * tau * n * d / TWO32


def tau_of(rate, k, n, d):
    """Delay in cycles that puts the beat at bin k."""
    return k * TWO32 / (rate * n * d)


def blackman_harris(n_max):
    """4-term Blackman-Harris window table, unsigned Q1.15."""
    a0, a1, a2, a3 = 0.35875, 0.48829, 0.14128, 0.01168
    i = np.arange(n_max)
    x = 2.0 * math.pi * i / n_max
    w = a0 - a1 * np.cos(x) + a2 * np.cos(2 * x) - a3 * np.cos(3 * x)
    return [int(v) for v in np.clip(np.rint(w * 32768.0), 0, 32768)]


def hann(n_max):
    i = np.arange(n_max)
    w = 0.5 - 0.5 * np.cos(2.0 * math.pi * i / n_max)
    return [int(v) for v in np.clip(np.rint(w * 32768.0), 0, 32768)]
