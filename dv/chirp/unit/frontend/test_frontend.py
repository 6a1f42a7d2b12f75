# Front-end unit tests: NCO, mixer, CIC and FIR

import random
from dataclasses import dataclass, field

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, First, ReadOnly, RisingEdge

import chirp_model as model

CLOCK_NS = 2
LOG_N = 8
N = 1 << LOG_N
SKIP = 24
MASK32 = (1 << 32) - 1
DELAY_W = 6
FIR_COEF_W = 18
CLIP_W = 32
DEC_W = 18
FRAME_TIMEOUT = 200_000


async def wait_edge(dut, edge, what, cycles=FRAME_TIMEOUT):
    """Wait for an edge, and fail the test when it has not come within cycles clock cycles."""
    limit = ClockCycles(dut.clk, cycles)
    if await First(edge, limit) is limit:
        assert False, f"watchdog: no {what} within {cycles} cycles"


def hash32(value):
    x = value & MASK32
    x ^= x >> 16
    x = (x * 0x7FEB352D) & MASK32
    x ^= x >> 15
    x = (x * 0x846CA68B) & MASK32
    x ^= x >> 16
    return x


@dataclass
class Adc:
    """The testbench's ADC source: a hash of cycle and channel."""
    seed: int = 1
    clip_en: bool = False
    gap_lo: int = 0
    gap_hi: int = 0

    def code(self, u, c):
        word = hash32(self.seed + (((u & 0x1FFFFFFF) << 3) | c))
        if self.clip_en and ((word >> 12) & 0xF) == 0:
            return 0xFFF if (word >> 16) & 1 else 0
        return word & 0xFFF

    def valid(self, u):
        return not (self.gap_lo <= u < self.gap_hi)


@dataclass
class Frame:
    log_r: int = 3
    sweeps: int = 1
    f0: int = 0x1000_0000
    rate: int = 0x100
    delay: list = field(default_factory=lambda: [0] * model.MAX_CHANNELS)
    fir: tuple = model.FIR_RESET
    skip: int = SKIP
    log_n: int = LOG_N
    # Filled in from the run
    boundary: int = None
    strobes: list = field(default_factory=list)

    @property
    def sweep_len(self):
        return (self.skip + (1 << self.log_n)) * (2 << self.log_r)

    @property
    def first(self):
        return self.boundary + model.NCO_LEAD


def check_frame_config(frame, num_channels):
    """Keep the test's own frames within the configuration check."""
    cfg = model.ChirpConfig(log_n=frame.log_n, log_r=frame.log_r, sweeps=frame.sweeps,
                            skip=frame.skip, f0=frame.f0, rate=frame.rate,
                            delay=list(frame.delay), fir=list(frame.fir))
    failed = model.check(cfg, num_channels, 1 << frame.log_n)
    assert not failed, f"test frame fails the check: {failed}"


def random_fir(rng):
    """A coefficient set with the 32-tap magnitude sum just within 2.0."""
    raw = [rng.randint(-20000, 20000) for _ in range(model.FIR_COEFS)]
    total = 2 * sum(abs(v) for v in raw)
    scale = (1 << 17) / total
    return tuple(int(v * scale) for v in raw)


def to_signed(value, width):
    return value - (1 << width) if value >> (width - 1) else value


@dataclass
class Output:
    cycle: int
    channel: int
    q: int
    y: int
    frame_first: int
    record: int
    index: int
    first_sweep: int
    last_sweep: int
    frame_last: int
    gap: int


class Frontend:
    def __init__(self, dut):
        self.dut = dut
        self.channels = None
        self.adc = Adc()
        self.boundaries = []
        self.strobes = []
        self.dac = {}
        self.outputs = []
        self.clips = []
        self.clip_inc_total = 0
        self.log_dac = False

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start())
        dut.rst_n.value = 0
        dut.run.value = 0
        self.apply_adc()
        self.apply(Frame())
        await ClockCycles(dut.clk, 4)
        dut.rst_n.value = 1
        await RisingEdge(dut.clk)
        await ReadOnly()
        self.channels = int(dut.num_channels.value)
        cocotb.start_soon(self.monitor())
        await RisingEdge(dut.clk)

    def apply_adc(self):
        dut = self.dut
        dut.adc_seed.value = self.adc.seed
        dut.adc_clip_en.value = int(self.adc.clip_en)
        dut.gap_lo.value = self.adc.gap_lo
        dut.gap_hi.value = self.adc.gap_hi

    def apply(self, frame):
        dut = self.dut
        dut.cfg_log_n.value = frame.log_n
        dut.cfg_log_r.value = frame.log_r
        dut.cfg_sweeps.value = frame.sweeps
        dut.cfg_skip.value = frame.skip
        dut.cfg_f0.value = frame.f0
        dut.cfg_rate.value = frame.rate
        delay = 0
        for c, d in enumerate(frame.delay):
            delay |= d << (DELAY_W * c)
        dut.cfg_delay.value = delay
        fir = 0
        for i, h in enumerate(frame.fir):
            fir |= (h & ((1 << FIR_COEF_W) - 1)) << (FIR_COEF_W * i)
        dut.cfg_fir.value = fir

    async def monitor(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            cycle = int(dut.cycle.value)
            if int(dut.boundary.value):
                self.boundaries.append(cycle)
            if int(dut.sweep.value):
                self.strobes.append(cycle)
            if self.log_dac:
                self.dac[cycle] = (int(dut.dac.value), int(dut.tx_en.value))
            if int(dut.fir_valid.value):
                # The history holds no samples yet in the first outputs after reset
                y = dut.fir_y.value
                y = to_signed(y.to_unsigned(), DEC_W) if y.is_resolvable else None
                self.outputs.append(Output(
                    cycle, int(dut.fir_channel.value), int(dut.fir_q.value), y,
                    int(dut.tag_frame_first.value),
                    int(dut.tag_record.value), int(dut.tag_index.value),
                    int(dut.tag_first_sweep.value), int(dut.tag_last_sweep.value),
                    int(dut.tag_frame_last.value), int(dut.tag_gap.value)))
            if int(dut.clip_valid.value):
                word = int(dut.clips.value)
                self.clips.append([(word >> (CLIP_W * c)) & MASK32 for c in range(self.channels)])
            self.clip_inc_total += int(dut.clip_inc.value)

    async def run_frames(self, frames, on_boundary=None):
        """Send frames back to back, then stop and wait for the drain to end.

        on_boundary(i, frame) is called after frame i's boundary, before its first sweep."""
        dut = self.dut
        for frame in frames:
            check_frame_config(frame, self.channels)
        await RisingEdge(dut.clk)
        self.apply(frames[0])
        dut.run.value = 1
        for i, frame in enumerate(frames):
            await wait_edge(dut, RisingEdge(dut.boundary), f"boundary of frame {i}")
            await ReadOnly()
            frame.boundary = int(dut.cycle.value)
            dut._log.info("frame %d: boundary at cycle %d, R = %d, %d sweeps", i, frame.boundary,
                          1 << frame.log_r, frame.sweeps)
            await ClockCycles(dut.clk, 3)
            if on_boundary:
                on_boundary(i, frame)
            if i + 1 < len(frames):
                self.apply(frames[i + 1])
            else:
                dut.run.value = 0
        await self.wait_idle(frames)

    async def wait_boundary(self, frame):
        dut = self.dut
        await wait_edge(dut, RisingEdge(dut.boundary), "frame boundary")
        await ReadOnly()
        frame.boundary = int(dut.cycle.value)
        dut._log.info("boundary at cycle %d, R = %d, %d sweeps", frame.boundary,
                      1 << frame.log_r, frame.sweeps)
        await ClockCycles(dut.clk, 3)

    async def wait_idle(self, frames):
        """Wait for the drain to end, then note the sweep strobes of every frame."""
        dut = self.dut
        for _ in range(FRAME_TIMEOUT // 1000):
            await ClockCycles(dut.clk, 1000)
            await ReadOnly()
            if int(dut.idle.value) and not int(dut.tx_en.value):
                break
        else:
            assert False, "front end not idle after the last frame"
        await ClockCycles(dut.clk, 400)
        for frame in frames:
            frame.strobes = [s for s in self.strobes
                             if frame.first <= s < frame.first + frame.sweeps * frame.sweep_len]
        dut._log.info("idle at cycle %d", int(dut.cycle.value))


# ---------------------------------------------------------------------------
# Expected values from the model


_reference_cache = {}


def reference(f0, rate, length):
    key = (f0, rate, length)
    if key not in _reference_cache:
        _reference_cache[key] = [model.cordic(model.sweep_phase(f0, rate, t))
                                 for t in range(length)]
    return _reference_cache[key]


def sweep_products(adc, frame, s0, c):
    ref = reference(frame.f0, frame.rate, frame.sweep_len)
    prod_i = []
    prod_q = []
    for t, (cos, sin) in enumerate(ref):
        u = s0 + t + frame.delay[c]
        i, q = model.mix(adc.code(u, c), adc.valid(u), cos, sin)
        prod_i.append(i)
        prod_q.append(q)
    return prod_i, prod_q


def expected_records(adc, frame, channels):
    """Record samples per sweep and channel: out[s][c] = [(i, q), ...]."""
    out = []
    for s0 in frame.strobes:
        per_channel = []
        for c in range(channels):
            prod_i, prod_q = sweep_products(adc, frame, s0, c)
            per_channel.append(model.sweep_record(prod_i, prod_q, frame.log_r, list(frame.fir),
                                                  frame.skip, 1 << frame.log_n))
        out.append(per_channel)
    return out


def expected_gaps(adc, frame, channels):
    """Decimated samples (sweep, v) whose tag must carry the gap bit."""
    gaps = set()
    d = 2 << frame.log_r
    for s, s0 in enumerate(frame.strobes):
        for u in range(adc.gap_lo, adc.gap_hi):
            for c in range(channels):
                t = u - s0 - frame.delay[c]
                if 0 <= t < frame.sweep_len:
                    gaps.add((s, t // d))
    return gaps


# ---------------------------------------------------------------------------
# Checks


def check_timing(log, frames, strobes):
    for i, frame in enumerate(frames):
        assert frame.boundary is not None, f"frame {i}: no boundary"
        expect = [frame.first + k * frame.sweep_len for k in range(frame.sweeps)]
        assert frame.strobes == expect, \
            f"frame {i}: sweep strobes {frame.strobes[:4]} expected {expect[:4]}"
        if i > 0:
            prev = frames[i - 1]
            assert frame.first == prev.first + prev.sweeps * prev.sweep_len, \
                f"frame {i}: not back to back with the previous frame"
    end = frames[-1].first + frames[-1].sweeps * frames[-1].sweep_len
    extra = [s for s in strobes if s < frames[0].first or s >= end]
    assert not extra, f"sweep strobes outside the frames: {extra[:4]}"
    log.info("timing: %d boundaries, each %d cycles before its frame's first strobe, "
             "%d strobes at the sweep length", len(frames), model.NCO_LEAD,
             sum(f.sweeps for f in frames))


def check_dac(log, frames, dac):
    first = frames[0].first
    end = frames[-1].first + frames[-1].sweeps * frames[-1].sweep_len
    checked = 0
    for frame in frames:
        ref = reference(frame.f0, frame.rate, frame.sweep_len)
        codes = [model.dac_code(sin) for _, sin in ref]
        for s0 in frame.strobes:
            for t in range(frame.sweep_len):
                got, tx_en = dac[s0 + t]
                assert tx_en == 1, f"tx_en low at sweep sample {t} (cycle {s0 + t})"
                assert got == codes[t], \
                    f"DAC code {got} expected {codes[t]} at sample {t}, F0 {frame.f0:#x}, " \
                    f"RATE {frame.rate:#x}"
                checked += 1
    for cycle, (got, tx_en) in dac.items():
        if cycle < first or cycle >= end:
            assert tx_en == 0, f"tx_en high outside the frames at cycle {cycle}"
            assert got == model.DAC_MID, f"DAC code {got:#x} off mid-scale at cycle {cycle}"
    log.info("DAC: %d sweep samples bit-exact, mid-scale and tx_en low elsewhere", checked)


def check_records(log, fe, frames, adc, gaps_expected=None):
    outputs = fe.outputs
    channels = fe.channels
    firsts = [k for k, o in enumerate(outputs) if o.frame_first]
    assert len(firsts) == 2 * channels * len(frames), \
        f"{len(firsts)} outputs with frame_first, expected {2 * channels * len(frames)}"
    records = [o for o in outputs if o.record]
    position = 0
    for f, frame in enumerate(frames):
        n = 1 << frame.log_n
        expect = expected_records(adc, frame, channels)
        mismatches = 0
        for s in range(frame.sweeps):
            for j in range(n):
                for c in range(channels):
                    for q in range(2):
                        assert position < len(records), f"frame {f}: record outputs missing"
                        o = records[position]
                        position += 1
                        want = expect[s][c][j][q]
                        assert (o.channel, o.q, o.index) == (c, q, j), \
                            f"frame {f} sweep {s}: output order {o} expected c {c} q {q} j {j}"
                        assert o.first_sweep == int(s == 0) and o.last_sweep == int(
                            s == frame.sweeps - 1), f"frame {f} sweep {s}: sweep flags {o}"
                        assert o.frame_last == int(s == frame.sweeps - 1 and j == n - 1), \
                            f"frame {f} sweep {s} sample {j}: frame_last {o.frame_last}"
                        if o.y != want:
                            mismatches += 1
                            if mismatches <= 5:
                                log.error("frame %d sweep %d sample %d channel %d %s: got %d "
                                          "expected %d", f, s, j, c, "IQ"[q], o.y, want)
        assert mismatches == 0, f"frame {f}: {mismatches} record outputs differ from the model"
        log.info("frame %d: %d record outputs bit-exact (R = %d, %d sweeps, delays %s)",
                 f, frame.sweeps * n * 2 * channels, 1 << frame.log_r, frame.sweeps,
                 frame.delay[:channels])
    assert position == len(records), f"{len(records) - position} record outputs too many"

    # Frame markers come before the frame's records, and the gap bits where expected
    for f, frame in enumerate(frames):
        k = firsts[2 * channels * f]
        o = outputs[k]
        assert not o.record and o.first_sweep, f"frame {f}: frame_first tag {o}"
        log.info("frame %d: first output with frame_first %d cycles after the boundary", f,
                 o.cycle - frame.boundary)
    check_gap_bits(log, outputs, frames, channels, gaps_expected or [set() for _ in frames])


def check_gap_bits(log, outputs, frames, channels, gaps_expected):
    # Walk the decimated samples of every frame in output order
    firsts = [k for k, o in enumerate(outputs) if o.frame_first and o.channel == 0 and o.q == 0]
    for f, frame in enumerate(frames):
        per_sweep = frame.skip + (1 << frame.log_n)
        start = firsts[f]
        found = set()
        for v_all in range(frame.sweeps * per_sweep):
            group = outputs[start + 2 * channels * v_all: start + 2 * channels * (v_all + 1)]
            bits = {o.gap for o in group}
            assert len(group) == 2 * channels and len(bits) == 1, \
                f"frame {f}: outputs of decimated sample {v_all} disagree on the gap bit"
            if bits.pop():
                found.add((v_all // per_sweep, v_all % per_sweep))
        assert found == gaps_expected[f], \
            f"frame {f}: gap bits on {sorted(found)} expected {sorted(gaps_expected[f])}"
        if found:
            log.info("frame %d: gap bits on decimated samples %s as expected", f, sorted(found))


def check_clips(log, fe, frames, adc):
    assert len(fe.clips) == len(frames), f"{len(fe.clips)} clip hand-overs for {len(frames)} frames"
    total = 0
    for f, frame in enumerate(frames):
        want = []
        for c in range(fe.channels):
            count = 0
            for s0 in frame.strobes:
                for t in range(frame.sweep_len):
                    u = s0 + t + frame.delay[c]
                    count += int(adc.valid(u) and model.is_clipped(adc.code(u, c)))
            want.append(count)
        assert fe.clips[f] == want, f"frame {f}: clip counts {fe.clips[f]} expected {want}"
        total += sum(want)
        log.info("frame %d: clip counts %s as expected", f, want)
    assert fe.clip_inc_total == total, \
        f"clip increments add up to {fe.clip_inc_total}, expected {total}"


def random_delays(rng):
    return [rng.randint(0, 63) for _ in range(model.MAX_CHANNELS)]


# ---------------------------------------------------------------------------
# Tests


@cocotb.test()
async def test_dac_sweeps(dut):
    """DAC codes over whole sweeps, sweep strobes and the boundary lead."""
    fe = Frontend(dut)
    fe.log_dac = True
    await fe.start()
    frames = [Frame(log_r=3, sweeps=2, f0=0x1000_0000, rate=0x100),
              Frame(log_r=3, sweeps=1, f0=0x2345_6789, rate=0x1_2345),
              Frame(log_r=3, sweeps=2, f0=0x1000_0000, rate=0x4_0000)]
    await fe.run_frames(frames)
    check_timing(dut._log, frames, fe.strobes)
    check_dac(dut._log, frames, fe.dac)


@cocotb.test()
async def test_records(dut):
    """Record samples bit-exact at R = 8, 16 and 32, with a custom FIR set."""
    rng = random.Random(11)
    fe = Frontend(dut)
    fe.adc = Adc(seed=rng.getrandbits(32))
    await fe.start()
    frames = [Frame(log_r=3, sweeps=2, f0=0x1800_0000, rate=0x2_0000, delay=random_delays(rng)),
              Frame(log_r=4, sweeps=1, f0=0x1234_5678, rate=0x1_0001, delay=random_delays(rng),
                    fir=random_fir(rng)),
              Frame(log_r=5, sweeps=1, f0=0x1000_0000, rate=0x3000, delay=random_delays(rng))]
    # The extremes of the offsets on the first channels
    frames[0].delay[0] = 63
    frames[1].delay[0] = 0
    if fe.channels > 1:
        frames[0].delay[1] = 0
    await fe.run_frames(frames)
    check_timing(dut._log, frames, fe.strobes)
    check_records(dut._log, fe, frames, fe.adc)


@cocotb.test()
async def test_gap_clips_restart(dut):
    """Gap bits and clip counts, and a restart from idle after a stop."""
    rng = random.Random(23)
    fe = Frontend(dut)
    fe.adc = Adc(seed=rng.getrandbits(32), clip_en=True)
    await fe.start()
    delays = [5, 40, 63, 0, 21, 33, 12, 50]
    frames = [Frame(log_r=3, sweeps=2, f0=0x1400_0000, rate=0x1_8000, delay=list(delays))]

    # A two-cycle gap in the record of the second sweep, across the end of a decimated sample
    # of channel 0 (t = 2015 and 2016)
    def place_gap(i, frame):
        gap = frame.first + frame.sweep_len + frame.delay[0] + 2015
        fe.adc.gap_lo, fe.adc.gap_hi = gap, gap + 2
        fe.apply_adc()

    await fe.run_frames(frames, on_boundary=place_gap)
    assert len(frames[0].strobes) == 2 and frames[0].strobes[1] < fe.adc.gap_lo
    check_timing(dut._log, frames, fe.strobes)
    check_records(dut._log, fe, frames, fe.adc, [expected_gaps(fe.adc, frames[0], fe.channels)])
    check_clips(dut._log, fe, frames, fe.adc)

    # Start again from idle with another decimation
    fe.outputs.clear()
    fe.clips.clear()
    fe.clip_inc_total = 0
    fe.adc.gap_lo = fe.adc.gap_hi = 0
    fe.apply_adc()
    again = [Frame(log_r=4, sweeps=1, f0=0x1100_0000, rate=0x8000, delay=random_delays(rng))]
    await fe.run_frames(again)
    check_timing(dut._log, again, [s for s in fe.strobes if s >= again[0].first])
    check_records(dut._log, fe, again, fe.adc)
    check_clips(dut._log, fe, again, fe.adc)


@cocotb.test()
async def test_run_during_drain(dut):
    """A run request during the drain starts the next frame from idle after the drain."""
    rng = random.Random(31)
    fe = Frontend(dut)
    fe.adc = Adc(seed=rng.getrandbits(32))
    await fe.start()
    first = Frame(log_r=4, sweeps=1, f0=0x1600_0000, rate=0x1_0000, delay=random_delays(rng))
    second = Frame(log_r=3, sweeps=1, f0=0x1200_0000, rate=0x2_4000, delay=random_delays(rng),
                   fir=random_fir(rng))
    for frame in (first, second):
        check_frame_config(frame, fe.channels)

    # Stop after the first frame, and ask again as soon as its last sample has left
    await RisingEdge(dut.clk)
    fe.apply(first)
    dut.run.value = 1
    await fe.wait_boundary(first)
    dut.run.value = 0
    await wait_edge(dut, FallingEdge(dut.tx_en), "end of the first frame's transmission")
    await RisingEdge(dut.clk)
    fe.apply(second)
    dut.run.value = 1
    await fe.wait_boundary(second)
    dut.run.value = 0
    await fe.wait_idle([first, second])

    last = [o.cycle for o in fe.outputs if o.frame_last][2 * fe.channels - 1]
    assert second.boundary > last, \
        f"second boundary at cycle {second.boundary} before the first frame's last output {last}"
    dut._log.info("second boundary at cycle %d, after the first frame's last output at %d",
                  second.boundary, last)
    check_timing(dut._log, [first], [s for s in fe.strobes if s < second.boundary])
    check_timing(dut._log, [second], [s for s in fe.strobes if s > second.boundary])
    check_records(dut._log, fe, [first, second], fe.adc)
