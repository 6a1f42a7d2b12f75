# FFT unit tests

import json
import math
import os
import random

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, Timer

import chirp_model as cm

CLOCK_NS = 10
ACC_W = 26
FFT_OUT_W = cm.fft_out_width(cm.LOG_N_MAX_MAX)
MAX_CHANNELS = 8
SEED = int(os.environ.get("COCOTB_RANDOM_SEED", "1"))

# Packed records of the package, most significant field first
JOB_FIELDS = [("set", 1), ("log_n", 4), ("win_en", 1), ("bg_lo", 12), ("bg_hi", 12),
              ("echo_k", 8), ("headroom", 5 * MAX_CHANNELS)]
BIN_FIELDS = [("re", FFT_OUT_W), ("im", FFT_OUT_W), ("channel", 3), ("bin", 12), ("first", 1),
              ("last", 1), ("frame_last", 1), ("log_n", 4), ("headroom", 5), ("bg_lo", 12),
              ("bg_hi", 12), ("echo_k", 8)]

def width_of(fields):
    return sum(width for _, width in fields)


def pack(fields, values):
    word = 0
    for name, width in fields:
        value = values.get(name, 0)
        assert 0 <= value < (1 << width), f"{name}={value} does not fit {width} bits"
        word = (word << width) | value
    return word


def unpack(fields, word):
    values = {}
    for name, width in reversed(fields):
        values[name] = word & ((1 << width) - 1)
        word >>= width
    return values


# Bank word: the real part in the low half, as the accumulator writes it
def bank_word(re_, im_):
    return (cm.to_unsigned(im_, ACC_W) << ACC_W) | cm.to_unsigned(re_, ACC_W)


# ---------------------------------------------------------------------------
# Stimulus


class Frame:
    """One job: its set, configuration and the record of every channel."""

    count = 0

    def __init__(self, bench, log_n, records, win_en=0, headroom=None, set_index=None):
        self.num = Frame.count
        Frame.count += 1
        self.set = self.num % 2 if set_index is None else set_index
        self.log_n = log_n
        self.n = 1 << log_n
        self.records = records
        self.win_en = win_en
        self.h = headroom or [cm.headroom(rec) for rec in records]
        rng = bench.rng
        self.bg_lo = rng.randrange(0, self.n // 2)
        self.bg_hi = rng.randrange(self.bg_lo, self.n // 2)
        self.echo_k = rng.randrange(1, 256)
        # Channels above NUM_CHANNELS carry junk headroom that the unit must ignore
        self.job_h = self.h + [rng.randrange(32) for _ in range(MAX_CHANNELS - len(self.h))]

    def job_word(self):
        packed_h = 0
        for c, h in enumerate(self.job_h):
            packed_h |= h << (5 * c)
        return pack(JOB_FIELDS, {"set": self.set, "log_n": self.log_n, "win_en": self.win_en,
                                 "bg_lo": self.bg_lo, "bg_hi": self.bg_hi,
                                 "echo_k": self.echo_k, "headroom": packed_h})

    def expected(self, win_table, n_max):
        out = []
        table = win_table if self.win_en else None
        for rec, h in zip(self.records, self.h):
            out.append(cm.fft_fixed(cm.window_input(rec, h, table, n_max)))
        return out


def random_record(rng, n, kind):
    if kind == "full":
        rec = [(rng.randint(-(1 << 25), (1 << 25) - 1), rng.randint(-(1 << 25), (1 << 25) - 1))
               for _ in range(n)]
        rec[rng.randrange(n)] = (-(1 << 25), (1 << 25) - 1)
        return rec
    if kind == "zero":
        return [(0, 0)] * n
    if kind == "sign":
        return [(rng.choice((0, -1)), rng.choice((0, -1))) for _ in range(n)]
    if kind == "one":
        return [(rng.choice((0, 1)), rng.choice((0, -1))) for _ in range(n)]
    bits = rng.randrange(2, 24)
    return [(rng.randint(-(1 << bits), (1 << bits) - 1), rng.randint(-(1 << bits), (1 << bits) - 1))
            for _ in range(n)]


def impulse_record(n, pos, value):
    rec = [(0, 0)] * n
    rec[pos] = value
    return rec


def tone_record(n, bin_value, amplitude):
    return [(round(amplitude * math.cos(2 * math.pi * bin_value * m / n)),
             round(amplitude * math.sin(2 * math.pi * bin_value * m / n))) for m in range(n)]


def rounding_bound(exact, xw, log_n):
    """Per-bin bound on |fixed FFT of xw - DFT of exact|, where exact is the
    windowed record in float64 and xw the rounded FFT input.

    The error is carried through the stages as magnitudes: the window rounding
    |xw - x| at the input, then at every butterfly the bound of u plus that of v,
    the twiddle's own error times |v| and half an LSB per component of product
    rounding, which exact twiddles (j = 0 and j = M/4) do not add."""
    n = 1 << log_n
    xw = np.array([complex(a, b) for a, b in xw])
    order = [cm.bitrev(i, log_n) for i in range(n)]
    value = exact[order]
    bound = np.abs(xw - exact)[order]
    half_lsb = 0.5 * math.sqrt(2)
    for s in range(1, log_n + 1):
        m = 1 << s
        half = m >> 1
        k = np.array([j * (cm.TWIDDLE_N // m) for j in range(half)])
        tc = np.array([cm.TWIDDLE_TC[i] for i in k], dtype=float)
        ts = np.array([cm.TWIDDLE_TS[i] for i in k], dtype=float)
        w = np.exp(-2j * np.pi * k / cm.TWIDDLE_N)
        w_error = np.abs((tc - 1j * ts) / 2.0 ** cm.TWIDDLE_SHIFT - w)
        exact_twiddle = (np.abs(tc) + np.abs(ts) == 2.0 ** cm.TWIDDLE_SHIFT) & \
            ((tc == 0) | (ts == 0))
        rounding = np.where(exact_twiddle, 0.0, half_lsb)
        value = value.reshape(n // m, 2, half)
        bound = bound.reshape(n // m, 2, half)
        u, v = value[:, 0, :], value[:, 1, :] * w
        eu, ev = bound[:, 0, :], bound[:, 1, :]
        grown = eu + ev + w_error * (np.abs(value[:, 1, :]) + ev) + rounding
        value = np.concatenate([u + v, u - v], axis=1).reshape(n)
        bound = np.concatenate([grown, grown], axis=1).reshape(n)
    # Allow for the float64 rounding of the reference itself
    return bound + 1e-12 * np.max(np.abs(value)) * log_n + 1e-9


def random_table(rng, n_max):
    table = [rng.randrange(0, 32769) for _ in range(n_max)]
    for i in rng.sample(range(n_max), 8):
        table[i] = rng.choice((0, 32768, 1, 32767))
    return table


# ---------------------------------------------------------------------------
# Testbench


class FftBench:
    def __init__(self, dut):
        self.dut = dut
        self.rng = random.Random(SEED)
        self.channels = int(dut.num_channels.value)
        self.n_max = int(dut.n_max.value)
        self.log_n_max = self.n_max.bit_length() - 1
        self.win_table = None
        self.frames = []
        self.log_start = 0
        self.stats = []
        self.bound_use = 0.0

    async def start(self, stall_pct=0, hold_max=0):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start())
        for name in ("load_en", "load_set", "win_load", "job_push", "job_data", "flush_log"):
            getattr(dut, name).value = 0
        dut.stall_pct.value = stall_pct
        dut.hold_max.value = hold_max
        dut.rst_n.value = 0
        await ClockCycles(dut.clk, 5)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        assert int(dut.job_bits.value) == width_of(JOB_FIELDS), "chirp_job_t differs from the test"
        assert int(dut.bin_bits.value) == width_of(BIN_FIELDS), "chirp_bin_t differs from the test"
        await self.flush()
        self.log_start = os.path.getsize("fft_events.txt")
        dut._log.info(f"bench: {self.channels} channels, N_MAX {self.n_max}, seed {SEED}, "
                      f"enable holds {stall_pct} % up to {hold_max} cycles")

    async def flush(self):
        await FallingEdge(self.dut.clk)
        self.dut.flush_log.value = 1
        await FallingEdge(self.dut.clk)
        self.dut.flush_log.value = 0
        await FallingEdge(self.dut.clk)

    async def wait_for(self, condition, timeout, what):
        waited = 0
        while not condition():
            await Timer(64 * CLOCK_NS, unit="ns")
            waited += 64
            assert waited < timeout, f"timed out after {waited} cycles waiting for {what}"

    async def load_window(self, table):
        # Table writes go in only while the unit is idle
        await self.wait_for(lambda: int(self.dut.idle.value) == 1, 200_000, "idle before the window")
        with open("fft_win.hex", "w") as hexfile:
            hexfile.write("\n".join(f"{w:04x}" for w in table) + "\n")
        await FallingEdge(self.dut.clk)
        self.dut.win_load.value = 1
        await FallingEdge(self.dut.clk)
        self.dut.win_load.value = 0
        await self.wait_for(lambda: int(self.dut.win_busy.value) == 0, 10_000, "window load")
        self.win_table = list(table)

    async def load_set(self, frame):
        words = []
        for c in range(self.channels):
            rec = frame.records[c]
            for a in range(self.n_max):
                if a < frame.n:
                    words.append(bank_word(*rec[a]))
                else:
                    words.append(self.rng.getrandbits(2 * ACC_W))
        with open(f"fft_set{frame.set}.hex", "w") as hexfile:
            hexfile.write("\n".join(f"{w:013x}" for w in words) + "\n")
        await FallingEdge(self.dut.clk)
        self.dut.load_set.value = frame.set
        self.dut.load_en.value = 1
        await FallingEdge(self.dut.clk)
        self.dut.load_en.value = 0

    async def push(self, frame):
        await self.wait_for(lambda: int(self.dut.job_queued.value) < 4, 200_000, "queue space")
        await FallingEdge(self.dut.clk)
        self.dut.job_data.value = frame.job_word()
        self.dut.job_push.value = 1
        await FallingEdge(self.dut.clk)
        self.dut.job_push.value = 0

    def sizes(self, *wanted):
        # Clip sizes to the supported 256 to N_MAX, so a small N_MAX repeats a size
        clipped = [min(max(log_n, 8), self.log_n_max) for log_n in wanted]
        if clipped != list(wanted):
            self.dut._log.info(f"sizes 2^{list(wanted)} clipped to 2^{clipped} at N_MAX "
                               f"{self.n_max}")
        return clipped

    def new_frame(self, log_n, kinds=None, records=None, **kw):
        assert 8 <= log_n <= self.log_n_max, f"N = 2^{log_n} outside 256 to N_MAX"
        n = 1 << log_n
        if records is None:
            kinds = kinds or ["mid"] * self.channels
            records = [random_record(self.rng, n, kinds[c % len(kinds)])
                       for c in range(self.channels)]
        frame = Frame(self, log_n, records, **kw)
        return frame

    # Frames back to back: each set is loaded again once its previous job has released it
    async def run(self, frames, timeout=100_000):
        first_release = int(self.dut.releases_seen.value)
        base_bins = int(self.dut.bins_seen.value)
        user = {}
        for i, frame in enumerate(frames):
            previous = user.get(frame.set)
            if previous is not None:
                await self.wait_for(lambda p=previous: int(self.dut.releases_seen.value)
                                    > first_release + p, timeout, f"release of job {previous}")
            await self.load_set(frame)
            await self.push(frame)
            user[frame.set] = i
        bins = sum(self.channels * f.n for f in frames)
        await self.wait_for(lambda: int(self.dut.bins_seen.value) >= base_bins + bins and
                            int(self.dut.releases_seen.value) >= first_release + len(frames),
                            timeout, f"{bins} bins")
        await self.wait_for(lambda: int(self.dut.idle.value) == 1, 20_000, "idle")
        await ClockCycles(self.dut.clk, 32)
        assert int(self.dut.bins_seen.value) == base_bins + bins, "extra bins after the last frame"
        assert int(self.dut.job_ready.value) == 1, "job not ready while idle"
        assert int(self.dut.faults.value) == 0, "protocol faults, see the event log"
        self.frames.extend(frames)
        await self.flush()
        self.check(frames)

    def events(self):
        with open("fft_events.txt") as log:
            log.seek(self.log_start)
            text = log.read()
        self.log_start += len(text)
        return [line.split(" ", 2) for line in text.splitlines() if line]

    # Compare every bin and event with the model and with NumPy
    def check(self, frames):
        log = self.dut._log
        events = self.events()
        faults = [" ".join(e) for e in events if e[0] == "E"]
        assert not faults, f"{len(faults)} protocol faults, first: {faults[0]}"
        jobs = [(int(e[1]), int(e[2])) for e in events if e[0] == "J"]
        firsts = [(int(e[1]), int(e[2])) for e in events if e[0] == "F"]
        releases = [tuple(int(v) for v in (e[1],) + tuple(e[2].split())) for e in events
                    if e[0] == "R"]
        bins = [(int(e[1]), unpack(BIN_FIELDS, int(e[2], 16))) for e in events if e[0] == "B"]
        assert [s for _, s in jobs] == [f.set for f in frames], "jobs taken out of order"
        assert len(releases) == len(frames), f"{len(releases)} releases for {len(frames)} jobs"
        pos = 0
        worst_ratio = 0.0
        for i, frame in enumerate(frames):
            cycle, rset, reads, last_read = releases[i]
            assert rset == frame.set, f"job {frame.num}: release of set {rset}"
            assert reads == self.channels * frame.n, (
                f"job {frame.num}: {reads} bank reads, expected {self.channels * frame.n}")
            expected = frame.expected(self.win_table, self.n_max)
            first_bin_cycle = bins[pos][0] if pos < len(bins) else None
            for c in range(self.channels):
                for k in range(frame.n):
                    assert pos < len(bins), f"job {frame.num}: bins end at channel {c} bin {k}"
                    got = bins[pos][1]
                    pos += 1
                    want = {"re": cm.to_unsigned(expected[c][k][0], FFT_OUT_W),
                            "im": cm.to_unsigned(expected[c][k][1], FFT_OUT_W),
                            "channel": c, "bin": k, "first": int(k == 0),
                            "last": int(k == frame.n - 1),
                            "frame_last": int(k == frame.n - 1 and c == self.channels - 1),
                            "log_n": frame.log_n, "headroom": frame.h[c], "bg_lo": frame.bg_lo,
                            "bg_hi": frame.bg_hi, "echo_k": frame.echo_k}
                    if got != want:
                        self.dump_case(frame, c, bins, pos - 1 - k, expected[c])
                        diff = {name: (got[name], want[name]) for name in want
                                if got[name] != want[name]}
                        for name in ("re", "im"):
                            if name in diff:
                                diff[name] = tuple(cm.to_signed(v, FFT_OUT_W) for v in diff[name])
                        raise AssertionError(
                            f"job {frame.num} (N={frame.n}, win_en={frame.win_en}, set "
                            f"{frame.set}) channel {c} bin {k}: (seen, expected) {diff}")
                worst_ratio = max(worst_ratio, self.check_numpy(frame, c, expected[c]))
            last_bin_cycle = bins[pos - 1][0]
            job_cycle = jobs[i][0]
            first_read = firsts[i][0] if i < len(firsts) else None
            self.stats.append((frame.n, job_cycle, first_read, first_bin_cycle, last_bin_cycle,
                               cycle))
            log.info(f"job {frame.num}: N={frame.n} win_en={frame.win_en} h={frame.h} taken "
                     f"{job_cycle}, first read {first_read}, release {cycle}, first bin "
                     f"{first_bin_cycle} (latency {first_bin_cycle - first_read} from the first "
                     f"read), last bin {last_bin_cycle}")
        assert pos == len(bins), f"{len(bins) - pos} bins beyond the jobs"
        assert worst_ratio <= 1.0, f"power target missed by {worst_ratio:.3g}"
        log.info(f"check: {len(frames)} jobs, {pos} bins bit-exact to the model and within the "
                 f"rounding bounds of NumPy (largest use {self.bound_use:.3f}); worst power "
                 f"error / allowance {worst_ratio:.3g}")

    def dump_case(self, frame, c, bins, start, spectrum):
        # Write the failing channel's stimulus and both spectra for a short report
        seen = []
        for _, got in bins[start:start + frame.n]:
            seen.append((cm.to_signed(got["re"], FFT_OUT_W), cm.to_signed(got["im"], FFT_OUT_W)))
        case = {"job": frame.num, "n": frame.n, "channel": c, "headroom": frame.h[c],
                "win_en": frame.win_en, "record": frame.records[c],
                "window": self.win_table if frame.win_en else None,
                "expected": spectrum, "seen": seen, "n_max": self.n_max}
        name = f"fft_case_job{frame.num}_channel{c}.json"
        with open(name, "w") as out:
            json.dump(case, out)
        bad = sum(1 for a, b in zip(seen, spectrum) if tuple(a) != tuple(b))
        self.dut._log.error(f"job {frame.num} channel {c}: {bad} of {frame.n} bins differ, "
                            f"case in {name}")

    def check_numpy(self, frame, c, spectrum):
        # Complex bins against the float64 FFT of the windowed record, and the power
        # target against the float64 FFT of the FFT input xw
        rec = frame.records[c]
        n = frame.n
        h = frame.h[c]
        if frame.win_en:
            w = np.array([min(self.win_table[m * (self.n_max // n)], 32768) for m in range(n)],
                         dtype=float) / 32768
        else:
            w = np.ones(n)
        x = np.array([complex(a, b) for a, b in rec]) * w * 2.0 ** (h + cm.GUARD_W)
        ref = np.fft.fft(x)
        got = np.array([complex(a, b) for a, b in spectrum])
        xw = cm.window_input(rec, h, self.win_table if frame.win_en else None, self.n_max)
        bound = rounding_bound(x, xw, frame.log_n)
        err = np.abs(got - ref)
        worst = int(np.argmax(err / bound))
        assert err[worst] <= bound[worst], (
            f"job {frame.num} channel {c}: bin {worst} NumPy error {err[worst]:.4g} above "
            f"its rounding bound {bound[worst]:.4g}")
        self.bound_use = max(self.bound_use, float(err[worst] / bound[worst]))
        # Skip the power target for a record that sits only under coefficients 0 and 1.
        # Its xw is near 2^15, where the FFT rounding exceeds the allowance (an impulse
        # of 1 under a coefficient of 1 misses by 1.7 at N = 4,096), and the smallest
        # Blackman-Harris coefficient is 2.
        nonzero = [m for m, v in enumerate(rec) if v != (0, 0)]
        if frame.win_en and nonzero and all(w[m] < 2 / 32768 for m in nonzero):
            self.dut._log.info(f"job {frame.num} channel {c}: record only under window "
                               f"coefficients 0 and 1, power target not asserted")
            return 0.0
        ref_xw = np.fft.fft(np.array([complex(a, b) for a, b in xw]))
        scale = 2.0 ** (-2 * h - 2 * cm.GUARD_W)
        p_ref = (np.abs(ref_xw[:n // 2]) ** 2) * scale
        p_got = np.array([cm.float32_value(cm.float32_bits(a * a + b * b, 2 * h + 2 * cm.GUARD_W))
                          for a, b in spectrum[:n // 2]])
        if p_ref.max() == 0:
            assert not p_got.any()
            return 0.0
        allowance = 1e-4 * p_ref + 1e-10 * p_ref.max()
        return float(np.max(np.abs(p_got - p_ref) / np.maximum(allowance, 1e-300)))


# ---------------------------------------------------------------------------
# Tests


@cocotb.test()
async def test_sizes_random(dut):
    """Every N from 256 to N_MAX, random records of mixed size, both windows."""
    bench = FftBench(dut)
    await bench.start()
    await bench.load_window(random_table(bench.rng, bench.n_max))
    frames = []
    kinds = ["full", "mid", "one", "sign", "zero"]
    for log_n in range(8, bench.log_n_max + 1):
        start = bench.rng.randrange(len(kinds))
        frames.append(bench.new_frame(log_n, [kinds[(start + c) % len(kinds)]
                                              for c in range(bench.channels)],
                                      win_en=log_n % 2))
    await bench.run(frames)


@cocotb.test()
async def test_impulses_and_windows(dut):
    """Impulses at both ends and inside, a tone, headroom 0 and large, both windows."""
    bench = FftBench(dut)
    await bench.start()
    rng = bench.rng
    for table in (cm.blackman_harris_table(bench.n_max), random_table(rng, bench.n_max)):
        await bench.load_window(table)
        frames = []
        for log_n in (8, bench.log_n_max):
            n = 1 << log_n
            cases = [impulse_record(n, 0, (-(1 << 25), (1 << 25) - 1)),
                     impulse_record(n, n - 1, ((1 << 25) - 1, -(1 << 25))),
                     impulse_record(n, rng.randrange(n), (1, 0)),
                     impulse_record(n, rng.randrange(n), (0, -1)),
                     tone_record(n, 3.25, (1 << 25) - 2),
                     tone_record(n, n // 2 - 1, 1000)]
            for win_en in (0, 1):
                records = [cases[(c + win_en) % len(cases)] for c in range(bench.channels)]
                frames.append(bench.new_frame(log_n, records=records, win_en=win_en))
        await bench.run(frames)


@cocotb.test()
async def test_headroom_below_the_record(dut):
    """A job's shift smaller than the record's redundancy, and the largest shift."""
    bench = FftBench(dut)
    await bench.start()
    await bench.load_window(cm.blackman_harris_table(bench.n_max))
    frames = []
    for log_n in (8, bench.log_n_max):
        records = [random_record(bench.rng, 1 << log_n, "mid") for _ in range(bench.channels)]
        shifts = [max(0, cm.headroom(r) - bench.rng.randrange(0, 4)) for r in records]
        frames.append(bench.new_frame(log_n, records=records, headroom=shifts, win_en=1))
    records = [random_record(bench.rng, 256, "sign") for _ in range(bench.channels)]
    frames.append(bench.new_frame(8, records=records, headroom=[25] * bench.channels))
    await bench.run(frames)


@cocotb.test()
async def test_enable_holds(dut):
    """Random holds of the enable over frames back to back."""
    bench = FftBench(dut)
    await bench.start(stall_pct=8, hold_max=24)
    await bench.load_window(random_table(bench.rng, bench.n_max))
    sizes = bench.sizes(8, bench.log_n_max - 1, bench.log_n_max, 9)
    frames = [bench.new_frame(log_n, ["mid", "full"], win_en=bench.rng.randrange(2))
              for log_n in sizes]
    await bench.run(frames)


@cocotb.test()
async def test_back_to_back(dut):
    """Channels and frames back to back with no enable hold; the rate is logged."""
    bench = FftBench(dut)
    await bench.start()
    log_n = bench.log_n_max
    frames = [bench.new_frame(log_n, ["mid"]) for _ in range(4)]
    await bench.run(frames)
    stats = bench.stats[-4:]
    span = stats[-1][4] - stats[0][2] + 1
    bins = 4 * bench.channels * (1 << log_n)
    dut._log.info(f"rate: {bins} bins in {span} cycles from the first read, "
                  f"{span / bins:.3f} cycles per bin")
    for prev, cur in zip(stats, stats[1:]):
        dut._log.info(f"gap between frames: last bin {prev[4]} to first bin {cur[3]}")


@cocotb.test()
async def test_size_decrease(dut):
    """N falls from N_MAX to 256 with the second job waiting on the first, then rises."""
    bench = FftBench(dut)
    await bench.start()
    await bench.load_window(cm.blackman_harris_table(bench.n_max))
    top = bench.log_n_max
    below, = bench.sizes(top - 1)
    frames = [bench.new_frame(top, ["full", "mid"], win_en=1),
              bench.new_frame(8, ["mid", "full"], win_en=1),
              bench.new_frame(below, ["mid"], win_en=0),
              bench.new_frame(8, ["one"], win_en=1),
              bench.new_frame(top, ["mid"], win_en=1)]
    await bench.run(frames)
    # The smaller frame's first bin follows the larger one's last bin
    stats = bench.stats[-5:]
    for prev, cur in zip(stats, stats[1:]):
        assert cur[3] > prev[4], "frames overlap at the output"


@cocotb.test()
async def test_size_decrease_with_holds(dut):
    """The same fall of N with enable holds, and both sets waiting."""
    bench = FftBench(dut)
    await bench.start(stall_pct=5, hold_max=40)
    await bench.load_window(random_table(bench.rng, bench.n_max))
    top = bench.log_n_max
    second, = bench.sizes(9)
    frames = [bench.new_frame(top, ["mid"], win_en=1), bench.new_frame(8, ["mid"], win_en=1),
              bench.new_frame(second, ["full"], win_en=0)]
    await bench.run(frames)
