# Post-processing unit tests

import os
import random
from collections import deque
from fractions import Fraction

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge

FRAC_W = 40
FRAC_MASK = (1 << FRAC_W) - 1
MANT_MIN = -(1 << 31)
MANT_MAX = (1 << 31) - 1
SHIFT1_MAX = 10
SHIFT2_MAX = 34
TRANSFORM_SLOT = {7: 384, 8: 544, 9: 896, 10: 1728, 11: 3584, 12: 7424}
R_LIMIT = (1 << 39) - 1
NUM_BEAMS = 8
BEAM_W = 3
LAG_W = 12
XF_W = 40

RCORR = int(os.environ.get("BLR_RCORR", "1"))
SEED = int(os.environ.get("BLR_SEED", "1"))


def signed(value, width):
    value = int(value)
    return value - (1 << width) if value >> (width - 1) else value


# Reference model, written from the interface specification


def fits(mantissa):
    return MANT_MIN <= mantissa <= MANT_MAX


def smallest_shift(values, limit):
    """Smallest shift at which every rounded value fits 32 bits."""
    for shift in range(limit + 1):
        scale = Fraction(1, 1 << shift)
        if all(fits(round(x * scale)) for x in values):
            return shift
    raise AssertionError(f"no shift up to {limit} fits")


def model_beam(r, m, bg_lo, bg_hi):
    n = (1 << m) - 1
    width = bg_hi - bg_lo + 1
    window = range(bg_lo, bg_hi + 1)
    total = sum(r[d] for d in window)
    mean = Fraction(total, width)
    mean_q = (total << FRAC_W) // width
    noise_q = sum(abs((r[d] << FRAC_W) - mean_q) for d in window) // width
    v = [r[d] - mean for d in range(n)]
    shift1 = smallest_shift(v, SHIFT1_MAX)
    m1 = [round(x / (1 << shift1)) for x in v]
    if RCORR:
        v2 = [v[d] * d * d for d in range(n)]
        shift2 = smallest_shift(v2, SHIFT2_MAX)
        m2 = [round(x / (1 << shift2)) for x in v2]
        e2 = shift2 - (m - 1)
    else:
        shift2 = 0
        m2 = [0] * n
        e2 = 0
    header = {
        "e1": shift1 - (m - 1),
        "e2": e2,
        "mean_int": mean_q >> FRAC_W,
        "mean_frac": mean_q & FRAC_MASK,
        "noise_int": noise_q >> FRAC_W,
        "noise_frac": noise_q & FRAC_MASK,
        "echo_count": 0,
    }
    words = [(d, m1[d], m2[d], d == n - 1) for d in range(n)]
    return words, header, shift1, shift2


def model_diag(samples):
    header = {"e1": 0, "e2": 0, "mean_int": 0, "mean_frac": 0, "noise_int": 0,
              "noise_frac": 0, "echo_count": 0}
    words = [(i, value, 0, i == len(samples) - 1) for i, value in enumerate(samples)]
    return words, header


class Frame:
    def __init__(self, m, bg_lo, bg_hi, beams, diag=False, drop=False, echo_k=6, name=""):
        self.m = m
        self.n = (1 << m) - 1
        self.bg_lo = bg_lo
        self.bg_hi = bg_hi
        self.beams = beams
        self.diag = diag
        self.drop = drop
        self.echo_k = echo_k
        self.name = name
        self.shifts = []

    def expected(self):
        result = []
        self.shifts = []
        for b, values in enumerate(self.beams):
            if self.diag:
                words, header = model_diag(values)
                self.shifts.append((0, 0))
            else:
                words, header, shift1, shift2 = model_beam(values, self.m, self.bg_lo, self.bg_hi)
                self.shifts.append((shift1, shift2))
            header["beam"] = b
            result.append((words, header))
        return result

    def stream_items(self, stream):
        items = []
        for b, values in enumerate(self.beams):
            if self.diag:
                if stream != 2:
                    continue
                lags = range(len(values))
            elif stream == 0:
                lags = range(self.bg_lo, self.bg_hi + 1)
            else:
                lags = range(self.n)
            lags = list(lags)
            for i, d in enumerate(lags):
                items.append((b, d, values[d], i == 0, i == len(lags) - 1))
        return items


# Stimulus


def random_beam(rng, n, bits=None):
    if bits is None:
        bits = rng.randint(0, 39)
    bound = min(R_LIMIT, (1 << bits) - 1) if bits else 0
    style = rng.random()
    if style < 0.1:
        base = rng.randint(-bound, bound)
        return [base] * n
    return [rng.randint(-bound, bound) for _ in range(n)]


def random_frame(rng, m, name):
    n = (1 << m) - 1
    bg_lo = rng.randint(0, n - 1)
    bg_hi = rng.randint(bg_lo, n - 1)
    beams = [random_beam(rng, n) for _ in range(NUM_BEAMS)]
    return Frame(m, bg_lo, bg_hi, beams, name=name)


def diag_frame(rng, m, name):
    count = rng.randint(1, 300)
    beams = [[rng.randint(0, 4095) for _ in range(count)] for _ in range(NUM_BEAMS)]
    return Frame(m, 0, 0, beams, diag=True, name=name)


def half_distance(value_num, value_den):
    """Twice the distance of num/den from the half below or above, as (num mod 2den) - den."""
    return (value_num % (2 * value_den)) - value_den


def tie_beam(rng, m, shift, bg_lo, bg_hi):
    """A beam whose range-corrected values at the given shift sit exactly on, just above
    and just below a rounding tie, with the smallest shift forced to that value."""
    n = (1 << m) - 1
    width = bg_hi - bg_lo + 1
    assert width == 6
    small = max(1, (1 << (shift + 26)) // (n * n))
    while True:
        win = [rng.randint(-small, small) for _ in range(width)]
        total = sum(win)
        if shift == 0:
            good = total % 2 == 1 and total % 3 != 0
        else:
            good = total % 2 == 0 and (total // 2) % 3 != 0
        if good:
            break
    mean = Fraction(total, width)
    r = [rng.randint(-small, small) for _ in range(n)]
    r[bg_lo:bg_hi + 1] = win
    used = set(range(bg_lo, bg_hi + 1))
    if shift > 0:
        d_scale = bg_lo - 1
        sign = rng.choice([-1, 1])
        r[d_scale] = round(mean + sign * Fraction(3, 2) * (1 << (30 + shift)) / (d_scale * d_scale))
        used.add(d_scale)
    den = width << shift

    # 2 x (v d^2 / 2^s) = num / den with num = 2 (6 r - total) d^2
    def num_of(value, d):
        return 2 * (width * value - total) * d * d

    span = 2 * den + width
    found = {}
    candidates = [d for d in range(3, bg_lo - 1) if d not in used]
    rng.shuffle(candidates)
    for kind in ("tie", "above", "below"):
        for d in candidates:
            if d in used:
                continue
            target = rng.randint(1 << 20, 1 << 28) * rng.choice([-1, 1])
            start = round(mean + Fraction(target << shift, d * d))
            best = None
            for value in range(start, start + span):
                dist = half_distance(num_of(value, d), den)
                if kind == "tie" and dist == 0:
                    best = (0, value)
                    break
                if kind == "above" and dist > 0 and (best is None or dist < best[0]):
                    best = (dist, value)
                if kind == "below" and dist < 0 and (best is None or -dist < best[0]):
                    best = (-dist, value)
            if best is not None and abs(best[1]) <= R_LIMIT:
                r[d] = best[1]
                used.add(d)
                found[kind] = (d, best[0])
                break
        assert kind in found, f"no {kind} case for shift {shift}"
    return r, found


def tie_frame(rng, m, shifts, name):
    n = (1 << m) - 1
    bg_lo, bg_hi = n - 6, n - 1
    beams = []
    notes = []
    for b in range(NUM_BEAMS):
        shift = shifts[b % len(shifts)]
        r, found = tie_beam(rng, m, shift, bg_lo, bg_hi)
        beams.append(r)
        notes.append((shift, found))
    frame = Frame(m, bg_lo, bg_hi, beams, name=name)
    frame.tie_notes = notes
    return frame


def m1_tie_frame(rng, m, name):
    """Window of two lags: an odd window sum puts every p1 value on a tie at shift 0, an
    even one with a large lag gives ties and near ties at shift 8."""
    n = (1 << m) - 1
    bg_lo, bg_hi = n - 2, n - 1
    beams = []
    for b in range(NUM_BEAMS):
        if b % 2 == 0:
            small = 1 << rng.randint(3, 17)
            r = [rng.randint(-small, small) for _ in range(n)]
            if (r[bg_lo] + r[bg_hi]) % 2 == 0:
                r[bg_hi] += 1
        else:
            small = 1 << 12
            r = [rng.randint(-small, small) for _ in range(n)]
            if (r[bg_lo] + r[bg_hi]) % 2 == 1:
                r[bg_hi] += 1
            mean = (r[bg_lo] + r[bg_hi]) // 2
            r[1] = mean + rng.choice([-1, 1]) * 3 * (1 << 37)
            for d in range(2, 20):
                k = rng.randint(-(1 << 20), 1 << 20)
                r[d] = mean + (2 * k + 1) * (1 << 7) + (d % 3) - 1
        beams.append(r)
    return Frame(m, bg_lo, bg_hi, beams, name=name)


def extreme_frames(rng):
    frames = []
    m = 7
    n = (1 << m) - 1
    # Single-lag window at the most negative value against the most positive lag
    beams = []
    for b in range(NUM_BEAMS):
        sign = 1 if b % 2 == 0 else -1
        r = [rng.randint(-1000, 1000) for _ in range(n)]
        r[40] = -sign * R_LIMIT
        r[rng.randint(41, n - 1)] = sign * R_LIMIT
        if b >= 4:
            r[rng.randint(0, 39)] = sign * (R_LIMIT - rng.randint(0, 1 << 12))
        beams.append(r)
    frames.append(Frame(m, 40, 40, beams, name="extreme single lag"))
    # Window over every lag, flat and zero beams
    beams = [[0] * n, [R_LIMIT] * n, [-R_LIMIT] * n]
    beams += [random_beam(rng, n, 39) for _ in range(NUM_BEAMS - 3)]
    frames.append(Frame(m, 0, n - 1, beams, name="extreme full window"))
    m = 8
    n = (1 << m) - 1
    beams = [random_beam(rng, n, 39) for _ in range(NUM_BEAMS)]
    for b in range(NUM_BEAMS):
        beams[b][n - 1] = R_LIMIT if b % 2 else -R_LIMIT
    frames.append(Frame(m, 0, 0, beams, name="extreme last lag"))
    return frames


# Testbench


class PostTb:
    def __init__(self, dut, rng, prof_ready_prob=0.8, hdr_ready_prob=0.5, gap_prob=0.2):
        self.dut = dut
        self.rng = rng
        self.prof_ready_prob = prof_ready_prob
        self.hdr_ready_prob = hdr_ready_prob
        self.gap_prob = gap_prob
        self.queues = [deque(), deque(), deque()]
        self.profs = []
        self.hdrs = []
        self.cycle = 0
        self.fire_cycles = []

    async def reset(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
        dut.rst_n.value = 0
        dut.frame_fire.value = 0
        dut.frame_drop.value = 0
        dut.frame_m.value = 7
        dut.frame_diag.value = 0
        dut.frame_echo_k.value = 0
        dut.frame_bg_lo.value = 0
        dut.frame_bg_hi.value = 0
        dut.frame_win_len.value = 1
        dut.lag_valid.value = 0
        dut.lag_beam.value = 0
        dut.lag_lag.value = 0
        dut.lag_value.value = 0
        dut.lag_first.value = 0
        dut.lag_last.value = 0
        dut.prof_ready.value = 0
        dut.hdr_ready.value = 0
        await ClockCycles(dut.clk, 5)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        cocotb.start_soon(self.streams())
        cocotb.start_soon(self.outputs())

    async def streams(self):
        dut = self.dut
        pending = [None, None, None]
        while True:
            await FallingEdge(dut.clk)
            valid = beam = lag = value = first = last = 0
            ready = int(dut.lag_ready.value)
            for s in range(3):
                if pending[s] is None and self.queues[s] and self.rng.random() >= self.gap_prob:
                    pending[s] = self.queues[s].popleft()
                if pending[s] is None:
                    continue
                b, d, v, f, la = pending[s]
                valid |= 1 << s
                beam |= b << (s * BEAM_W)
                lag |= d << (s * LAG_W)
                value |= (v & ((1 << XF_W) - 1)) << (s * XF_W)
                first |= int(f) << s
                last |= int(la) << s
                if ready >> s & 1:
                    pending[s] = None
            dut.lag_valid.value = valid
            dut.lag_beam.value = beam
            dut.lag_lag.value = lag
            dut.lag_value.value = value
            dut.lag_first.value = first
            dut.lag_last.value = last

    async def outputs(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            self.cycle += 1
            prof_ready = int(self.rng.random() < self.prof_ready_prob)
            hdr_ready = int(self.rng.random() < self.hdr_ready_prob)
            dut.prof_ready.value = prof_ready
            dut.hdr_ready.value = hdr_ready
            if prof_ready and int(dut.prof_valid.value):
                self.profs.append((
                    self.cycle,
                    int(dut.prof_beam.value),
                    int(dut.prof_lag.value),
                    signed(dut.prof_m1.value, 32),
                    signed(dut.prof_m2.value, 32),
                    int(dut.prof_last.value),
                ))
            if hdr_ready and int(dut.hdr_valid.value):
                self.hdrs.append((self.cycle, {
                    "beam": int(dut.hdr_beam.value),
                    "e1": signed(dut.hdr_e1.value, 8),
                    "e2": signed(dut.hdr_e2.value, 8),
                    "mean_int": signed(dut.hdr_mean_int.value, 64),
                    "mean_frac": int(dut.hdr_mean_frac.value),
                    "noise_int": signed(dut.hdr_noise_int.value, 64),
                    "noise_frac": int(dut.hdr_noise_frac.value),
                    "echo_count": int(dut.hdr_echo_count.value),
                    "echoes": int(dut.hdr_echoes.value),
                }))

    async def fire(self, frame):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            if int(dut.ready.value):
                break
        self.fire_cycles.append(self.cycle)
        dut.frame_fire.value = 1
        dut.frame_drop.value = int(frame.drop)
        dut.frame_m.value = frame.m
        dut.frame_diag.value = int(frame.diag)
        dut.frame_echo_k.value = frame.echo_k
        dut.frame_bg_lo.value = frame.bg_lo
        dut.frame_bg_hi.value = frame.bg_hi
        dut.frame_win_len.value = frame.bg_hi - frame.bg_lo + 1
        if not frame.drop:
            for s in range(3):
                self.queues[s].extend(frame.stream_items(s))
        await FallingEdge(dut.clk)
        dut.frame_fire.value = 0
        dut.frame_drop.value = 0

    async def run(self, frames, pause_max=50):
        dut = self.dut
        self.profs = []
        self.hdrs = []
        self.fire_cycles = []
        expected = []
        for frame in frames:
            if not frame.drop:
                expected.append((frame, frame.expected()))
        n_words = sum(len(words) for _, beams in expected for words, _ in beams)
        n_hdrs = sum(len(beams) for _, beams in expected)
        budget = 200 + sum(NUM_BEAMS * (3 * frame.n + 400) for frame in frames)
        budget = int(budget / min(self.prof_ready_prob, 1 - self.gap_prob))
        start = self.cycle
        for i, frame in enumerate(frames):
            dut._log.info("frame %d: %s, m = %d, window %d..%d%s%s", i, frame.name, frame.m,
                          frame.bg_lo, frame.bg_hi, ", diagnostic" if frame.diag else "",
                          ", dropped" if frame.drop else "")
            await self.fire(frame)
            await ClockCycles(dut.clk, self.rng.randint(0, pause_max))
        while len(self.profs) < n_words or len(self.hdrs) < n_hdrs or not int(dut.idle.value):
            await ClockCycles(dut.clk, 50)
            assert self.cycle - start < budget, (
                f"timed out after {self.cycle - start} cycles with {len(self.profs)} of "
                f"{n_words} profile words and {len(self.hdrs)} of {n_hdrs} headers")
        await ClockCycles(dut.clk, 100)
        self.check(expected)

    def check(self, expected):
        log = self.dut._log
        errors = []
        assert len(self.profs) == sum(len(w) for _, beams in expected for w, _ in beams), \
            f"{len(self.profs)} profile words received, more than expected"
        pi = 0
        hi = 0
        for fi, (frame, beams) in enumerate(expected):
            for b, (words, header) in enumerate(beams):
                last_cycle = None
                for d, m1, m2, last in words:
                    got = self.profs[pi]
                    pi += 1
                    want = (b, d, m1, m2, int(last))
                    if got[1:] != want:
                        errors.append(f"frame {fi} beam {b} lag {d}: got beam {got[1]} lag {got[2]} "
                                      f"m1 {got[3]} m2 {got[4]} last {got[5]}, expected m1 {m1} "
                                      f"m2 {m2} last {int(last)}")
                    if last:
                        last_cycle = got[0]
                cycle, got_hdr = self.hdrs[hi]
                hi += 1
                want_hdr = dict(header)
                want_hdr["echoes"] = 0
                if got_hdr != want_hdr:
                    errors.append(f"frame {fi} beam {b} header: got {got_hdr}, expected {want_hdr}")
                if last_cycle is None or cycle <= last_cycle:
                    errors.append(f"frame {fi} beam {b}: header in cycle {cycle} before the "
                                  f"last profile word in cycle {last_cycle}")
            shifts = ", ".join(f"{s1}/{s2}" for s1, s2 in frame.shifts)
            log.info("frame %d checked: %d beams, shifts s1/s2 %s", fi, len(beams), shifts)
        assert hi == len(self.hdrs), f"{len(self.hdrs) - hi} headers more than expected"
        for line in errors[:20]:
            log.error(line)
        assert not errors, f"{len(errors)} mismatches"
        log.info("%d profile words and %d headers match the model", pi, hi)


def make_rng(salt):
    return random.Random(SEED * 1000 + salt)


@cocotb.test()
async def test_random_frames(dut):
    """Random profiles at m = 7 and 8, back to back, with a diagnostic and a dropped frame."""
    rng = make_rng(1)
    tb = PostTb(dut, rng)
    await tb.reset()
    frames = [random_frame(rng, 7, "random"), random_frame(rng, 8, "random")]
    frames.append(diag_frame(rng, 7, "raw capture"))
    frames.append(random_frame(rng, 7, "random"))
    dropped = random_frame(rng, 8, "random")
    dropped.drop = True
    frames.append(dropped)
    frames.append(random_frame(rng, 8, "random"))
    frames.append(diag_frame(rng, 8, "raw capture"))
    frames.append(random_frame(rng, 7, "random"))
    await tb.run(frames, pause_max=20)


@cocotb.test()
async def test_ties(dut):
    """Range-corrected values on, just above and just below a tie at shifts 0, 8 and 14,
    and p1 ties at shifts 0 and 8."""
    rng = make_rng(2)
    tb = PostTb(dut, rng)
    await tb.reset()
    frames = []
    for m in (7, 8):
        frame = tie_frame(rng, m, (0, 8, 14), "ties at shifts 0, 8 and 14")
        frames.append(frame)
        frames.append(m1_tie_frame(rng, m, "p1 ties at shifts 0 and 8"))
    for frame in frames:
        if not hasattr(frame, "tie_notes"):
            continue
        frame.expected()
        for b, (shift, found) in enumerate(frame.tie_notes):
            dut._log.info("frame %s beam %d: shift %d, tie at lag %d, above at lag %d, below at lag %d",
                          frame.name, b, shift, found["tie"][0], found["above"][0], found["below"][0])
            if RCORR:
                assert frame.shifts[b][1] == shift, \
                    f"beam {b}: construction gave s2 = {frame.shifts[b][1]}, not {shift}"
    await tb.run(frames, pause_max=5)


@cocotb.test()
async def test_extremes(dut):
    """Largest correlation values, single-lag and full windows, flat and zero beams."""
    rng = make_rng(3)
    tb = PostTb(dut, rng)
    await tb.reset()
    frames = extreme_frames(rng)
    await tb.run(frames, pause_max=0)
    shift1 = [s1 for frame in frames for s1, _ in frame.shifts]
    assert max(shift1) == SHIFT1_MAX, f"largest s1 reached is {max(shift1)}"


@cocotb.test()
async def test_backpressure(dut):
    """Sparse stream items and a slow consumer of profile words and headers."""
    rng = make_rng(4)
    tb = PostTb(dut, rng, prof_ready_prob=0.3, hdr_ready_prob=0.2, gap_prob=0.6)
    await tb.reset()
    frames = [random_frame(rng, 7, "random"), diag_frame(rng, 7, "raw capture"),
              random_frame(rng, 7, "random")]
    await tb.run(frames, pause_max=0)


@cocotb.test()
async def test_full_rate(dut):
    """Output pass at one word per cycle and a frame within its share of the transform slots,
    with every stream item available and the consumer always ready."""
    rng = make_rng(5)
    tb = PostTb(dut, rng, prof_ready_prob=1.0, hdr_ready_prob=1.0, gap_prob=0.0)
    await tb.reset()
    for m in (7, 8):
        frame = random_frame(rng, m, "random")
        await tb.run([frame], pause_max=0)
        runs = []
        for b in range(NUM_BEAMS):
            cycles = [p[0] for p in tb.profs if p[1] == b]
            runs.append(cycles[-1] - cycles[0] + 1)
        dut._log.info("m = %d: output pass lengths in cycles %s for %d lags", m, runs, frame.n)
        assert all(run == frame.n for run in runs), f"output pass not at full rate: {runs}"
        frame_cycles = tb.hdrs[-1][0] - tb.fire_cycles[0]
        budget = NUM_BEAMS * TRANSFORM_SLOT[m]
        dut._log.info("m = %d: frame done %d cycles after its handoff, budget %d", m, frame_cycles,
                      budget)
        assert frame_cycles <= budget, f"frame took {frame_cycles} cycles, budget {budget}"


@cocotb.test()
async def test_degree_12(dut):
    """Longest code with the largest range-corrected values at the far lags."""
    rng = make_rng(6)
    tb = PostTb(dut, rng, prof_ready_prob=0.9, hdr_ready_prob=0.5, gap_prob=0.1)
    await tb.reset()
    m = 12
    n = (1 << m) - 1
    bg_lo, bg_hi = 3840, n - 2
    beams = []
    for b in range(NUM_BEAMS):
        sign = 1 if b % 2 == 0 else -1
        if b < 4:
            r = [rng.randint(-1000, 1000) for _ in range(n)]
            r[bg_lo:bg_hi + 1] = [-sign * R_LIMIT] * (bg_hi - bg_lo + 1)
            r[n - 1] = sign * R_LIMIT
        else:
            r = random_beam(rng, n, rng.randint(20, 39))
        beams.append(r)
    frame = Frame(m, bg_lo, bg_hi, beams, name="degree 12")
    await tb.run([frame], pause_max=0)
    if RCORR:
        shift2 = max(s2 for _, s2 in frame.shifts)
        assert shift2 == 33, f"largest s2 reached is {shift2}"
