# Accumulator and bank tests

import random
from collections import deque
from dataclasses import dataclass, field

import cocotb
import numpy as np
from cocotb.triggers import ClockCycles, Event, FallingEdge, RisingEdge, with_timeout

try:
    from chirp_model import headroom as model_headroom
except ImportError:
    model_headroom = None

CLOCK_NS = 10
MAX_CHANNELS = 8
DEC_W = 18
ACC_W = 26
DEC_MIN = -(1 << (DEC_W - 1))
DEC_MAX = (1 << (DEC_W - 1)) - 1
LOST_MAX = 65535
SKIP_MIN = 24

# Packed records of the package, most significant field first
CFG_FIELDS = [("log_n", 4), ("log_r", 3), ("sweeps", 9), ("skip", 12), ("f0", 32), ("rate", 32),
              ("delay", 48), ("fir", 288), ("win_en", 1), ("bg_lo", 12), ("bg_hi", 12),
              ("echo_k", 8), ("ring_base", 20), ("ring_stride", 20)]
TAG_FIELDS = [("frame_first", 1), ("record", 1), ("index", 12), ("first_sweep", 1),
              ("last_sweep", 1), ("frame_last", 1), ("gap", 1)]
CFG_W = sum(width for _, width in CFG_FIELDS)
TAG_W = sum(width for _, width in TAG_FIELDS)
FRAME_FIELDS = [("set", 1), ("frame_num", 32), ("cfg", CFG_W), ("headroom", 5 * MAX_CHANNELS),
                ("clips", 32 * MAX_CHANNELS), ("gaps_before", 16), ("overruns_before", 16)]

# Script entry of the testbench's player
SAMPLE_W = 2 * DEC_W
TAG_LSB = MAX_CHANNELS * SAMPLE_W
CLIP_BIT = TAG_LSB + TAG_W
SPLIT_BIT = CLIP_BIT + 1
CFG_BIT = CLIP_BIT + 2
SCRIPT_DEPTH = 1 << 17
TABLE_DEPTH = 1024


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


def lanes(word, count, width):
    return [(word >> (width * lane)) & ((1 << width) - 1) for lane in range(count)]


def to_unsigned(value, width):
    return value & ((1 << width) - 1)


def to_signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def spec_headroom(record):
    # Stand-in for the model's headroom while the model is not there
    bits = 0
    for pair in record:
        for value in pair:
            bits |= (value ^ (-1 if value < 0 else 0)) & ((1 << (ACC_W - 1)) - 1)
    return ACC_W - 1 - bits.bit_length()


def headroom_of(record):
    if model_headroom is not None:
        return model_headroom(record)
    return spec_headroom(record)


@dataclass
class Frame:
    sweeps: int
    log_n: int
    values: np.ndarray  # sweeps x channels x N x 2
    clips: list
    cfg: dict
    kind: str = "taken"  # taken, gap or overrun
    release: str = "fft"  # fft, drop_now or drop_later
    gaps: list = field(default_factory=list)  # (sweep, position) of tags with the gap bit
    skip: int = SKIP_MIN
    split_chance: float = 0.0
    idle_after: int = 0
    num: int = None
    gaps_before: int = None
    overruns_before: int = None
    record: dict = None
    done: Event = field(default_factory=Event)

    @property
    def n(self):
        return 1 << self.log_n

    def sums(self):
        return self.values.astype(np.int64).sum(axis=0)


class AccumBench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.seed = seed
        self.rng = random.Random(seed)
        self.np_rng = np.random.default_rng(seed)
        self.errors = []
        self.expected = deque()
        self.hold_take = False
        self.hold_release = False
        self.resume = Event()
        self.max_delay = 4
        self.chain_task = None
        self.reset_counts()

    def reset_counts(self):
        self.next_num = 0
        self.lost_gaps = 0
        self.lost_overruns = 0
        self.counts = {"drained": 0, "overrun": 0, "gap": 0}
        self.expected.clear()

    def hold(self, take=False, release=False):
        self.resume.clear()
        self.hold_take = take
        self.hold_release = release

    def go(self):
        self.hold_take = False
        self.hold_release = False
        self.resume.set()

    def error(self, text):
        self.dut._log.error(text)
        self.errors.append(text)

    def check_errors(self):
        assert not self.errors, f"{len(self.errors)} errors, first: {self.errors[0]}"

    async def start(self):
        dut = self.dut
        dut.rst_n.value = 0
        await self.reset()
        self.c = int(dut.num_channels.value)
        self.n_max = int(dut.n_max.value)
        self.log_n_max = self.n_max.bit_length() - 1
        layout = {"frame_bits": width_of(FRAME_FIELDS), "cfg_bits": CFG_W, "tag_bits": TAG_W}
        for name, width in layout.items():
            assert int(getattr(dut, name).value) == width, f"{name} differs from the package"
        source = "model" if model_headroom is not None else "specification stand-in"
        dut._log.info("%d channels, N_MAX %d, seed %d, headroom from the %s", self.c, self.n_max,
                      self.seed, source)

    async def reset(self, cycles=4):
        dut = self.dut
        if self.chain_task is not None:
            self.chain_task.cancel()
            self.chain_task = None
        for name in ("play_load", "play_start", "handoff_ready", "release_fft", "release_drop",
                     "fft_en", "fft_set", "fft_channel", "fft_addr", "release_fft_set",
                     "release_drop_set", "play_length"):
            getattr(dut, name).value = 0
        dut.play_spacing.value = 16
        await FallingEdge(dut.clk)
        dut.rst_n.value = 0
        await ClockCycles(dut.clk, cycles)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        self.reset_counts()
        self.hold()
        self.chain_task = cocotb.start_soon(self.chain_loop())

    # Frames and scripts

    def frame(self, sweeps, log_n, values=None, amplitude=None, **options):
        shape = (sweeps, self.c, 1 << log_n, 2)
        if values is None:
            top = DEC_MAX if amplitude is None else amplitude
            bottom = DEC_MIN if amplitude is None else -amplitude
            values = self.np_rng.integers(bottom, top + 1, size=shape, dtype=np.int64)
        assert values.shape == shape
        cfg = {name: self.rng.getrandbits(width) for name, width in CFG_FIELDS}
        cfg["log_n"] = log_n
        cfg["sweeps"] = sweeps
        clips = [self.rng.getrandbits(32) for _ in range(self.c)]
        return Frame(sweeps=sweeps, log_n=log_n, values=values, clips=clips, cfg=cfg, **options)

    def entry(self, tag, samples=None, clip=False, split=False, cfg=False):
        word = 0
        for channel in range(MAX_CHANNELS):
            if samples is not None and channel < self.c:
                re, im = samples[channel]
            else:
                re, im = self.rng.randint(DEC_MIN, DEC_MAX), self.rng.randint(DEC_MIN, DEC_MAX)
            word |= to_unsigned(re, DEC_W) << (SAMPLE_W * channel)
            word |= to_unsigned(im, DEC_W) << (SAMPLE_W * channel + DEC_W)
        word |= pack(TAG_FIELDS, tag) << TAG_LSB
        word |= (int(clip) << CLIP_BIT) | (int(split) << SPLIT_BIT) | (int(cfg) << CFG_BIT)
        return word

    def build(self, frames, spacing, lead=2):
        # A split sample takes two cycles per output, which must fit the period
        split_chance = 1.0 if 4 * self.c <= spacing else 0.0
        entries = [self.entry({"index": self.rng.getrandbits(12)}) for _ in range(lead)]
        entries[0] |= 1 << CFG_BIT
        cfgs = []
        clips = []
        for number, frame in enumerate(frames):
            if number > 0:
                entries[-2] |= 1 << CFG_BIT
            cfgs.append(pack(CFG_FIELDS, frame.cfg))
            clips.append(sum(value << (32 * channel) for channel, value in enumerate(frame.clips)))
            span = frame.skip + frame.n
            for sweep in range(frame.sweeps):
                last_sweep = sweep == frame.sweeps - 1
                for position in range(span):
                    record = position >= frame.skip
                    index = position - frame.skip if record else self.rng.getrandbits(12)
                    tag = {"frame_first": int(sweep == 0 and position == 0),
                           "record": int(record), "index": index,
                           "first_sweep": int(sweep == 0), "last_sweep": int(last_sweep),
                           "frame_last": int(last_sweep and position == span - 1),
                           "gap": int((sweep, position) in frame.gaps)}
                    samples = None
                    if record:
                        samples = [(int(frame.values[sweep, channel, index, 0]),
                                    int(frame.values[sweep, channel, index, 1]))
                                   for channel in range(self.c)]
                    entries.append(self.entry(
                        tag, samples, clip=last_sweep and position == span - 2,
                        split=self.rng.random() < frame.split_chance * split_chance))
            # Give the chain time to read the frame before, so that the next frame finds a free set
            idle = frame.idle_after
            if number > 0:
                before = frames[number - 1]
                chain = 64 + (self.c * before.n if before.release == "fft" else 0)
                idle = max(idle, -(-(chain - frame.sweeps * span * spacing) // spacing))
            for _ in range(idle):
                entries.append(self.entry({"index": self.rng.getrandbits(12)}))
        entries.append(self.entry({"index": 0}))
        assert len(entries) <= SCRIPT_DEPTH and len(frames) <= TABLE_DEPTH
        return entries, cfgs, clips

    def expect(self, frames):
        # Frame numbers and the discards that each frame offered to the chain reports
        for frame in frames:
            frame.num = self.next_num
            self.next_num += 1
            self.counts["drained"] += 1
            if frame.kind == "overrun":
                self.counts["overrun"] += 1
                self.lost_overruns = min(self.lost_overruns + 1, LOST_MAX)
            elif frame.kind == "gap":
                self.counts["gap"] += 1
                self.lost_gaps = min(self.lost_gaps + 1, LOST_MAX)
            else:
                frame.gaps_before = self.lost_gaps
                frame.overruns_before = self.lost_overruns
                self.lost_gaps = 0
                self.lost_overruns = 0
                self.expected.append(frame)

    async def load(self, frames, spacing):
        dut = self.dut
        entries, cfgs, clips = self.build(frames, spacing)
        with open("accum_script.hex", "w") as hexfile:
            hexfile.write("\n".join(f"{word:080x}" for word in entries) + "\n")
        with open("accum_cfg.hex", "w") as hexfile:
            hexfile.write("\n".join(f"{word:0{(CFG_W + 3) // 4}x}" for word in cfgs) + "\n")
        with open("accum_clips.hex", "w") as hexfile:
            hexfile.write("\n".join(f"{word:064x}" for word in clips) + "\n")
        await FallingEdge(dut.clk)
        dut.play_load.value = 1
        await FallingEdge(dut.clk)
        dut.play_load.value = 0
        dut.play_length.value = len(entries)
        dut.play_spacing.value = spacing
        return len(entries)

    async def start_play(self, frames, spacing=16):
        length = await self.load(frames, spacing)
        self.expect(frames)
        dut = self.dut
        await FallingEdge(dut.clk)
        dut.play_start.value = 1
        await FallingEdge(dut.clk)
        dut.play_start.value = 0
        self.dut._log.info("playing %d frames, %d samples every %d cycles", len(frames), length,
                           spacing)
        return length

    async def play(self, frames, spacing=16):
        length = await self.start_play(frames, spacing)
        if int(self.dut.play_busy.value):
            await with_timeout(FallingEdge(self.dut.play_busy), (length + 8) * spacing * CLOCK_NS,
                               "ns")

    async def settle(self, frames, timeout=200_000):
        # Wait until the chain has released every frame offered to it
        for frame in frames:
            if frame.kind == "taken":
                await with_timeout(frame.done.wait(), timeout * CLOCK_NS, "ns")

    async def finish(self, frames, timeout=200_000):
        # Wait for every frame offered to the chain, then check the events and idle
        dut = self.dut
        await self.settle(frames, timeout)
        await ClockCycles(dut.clk, 4)
        await FallingEdge(dut.clk)
        for name in ("drained", "overrun", "gap"):
            seen = int(getattr(dut, f"{name}_count").value)
            if seen != self.counts[name]:
                self.error(f"{seen} {name} events, expected {self.counts[name]}")
        if not int(dut.idle.value):
            self.error("not idle after the last frame")
        if int(dut.chain_owns.value) != 0:
            self.error(f"chain still owns sets {int(dut.chain_owns.value):02b}")
        self.check_errors()

    # The chain: takes each handoff, reads the set through the FFT port and releases it

    async def chain_loop(self):
        dut = self.dut
        while True:
            if self.hold_take:
                await self.resume.wait()
                await FallingEdge(dut.clk)
                continue
            if not int(dut.handoff_valid.value):
                await RisingEdge(dut.handoff_valid)
            await FallingEdge(dut.clk)
            if self.hold_take or not int(dut.handoff_valid.value):
                continue
            for _ in range(self.rng.randint(0, self.max_delay)):
                await FallingEdge(dut.clk)
                if not int(dut.handoff_valid.value):
                    self.error("handoff withdrawn before it was taken")
            record = unpack(FRAME_FIELDS, int(dut.handoff.value))
            if not self.expected:
                self.error(f"unexpected handoff of frame {record['frame_num']}")
                frame = None
                action = "drop_now"
            else:
                frame = self.expected.popleft()
                action = frame.release
            set_index = record["set"]
            dut.handoff_ready.value = 1
            if action == "drop_now":
                dut.release_drop.value = 1
                dut.release_drop_set.value = set_index
            await FallingEdge(dut.clk)
            dut.handoff_ready.value = 0
            dut.release_drop.value = 0
            owns = (int(dut.chain_owns.value) >> set_index) & 1
            if owns != int(action != "drop_now"):
                self.error(f"set {set_index}: chain ownership {owns} after a handoff to {action}")
            if frame is None:
                continue
            frame.record = record
            self.check_record(frame, record)
            if self.hold_release:
                await self.resume.wait()
                await FallingEdge(dut.clk)
            if action == "fft":
                await self.read_set(frame, set_index)
                await self.release("release_fft", set_index)
            elif action == "drop_later":
                await ClockCycles(dut.clk, self.rng.randint(1, 20))
                await FallingEdge(dut.clk)
                await self.release("release_drop", set_index)
            frame.done.set()

    async def release(self, name, set_index):
        dut = self.dut
        getattr(dut, name).value = 1
        getattr(dut, f"{name}_set").value = set_index
        await FallingEdge(dut.clk)
        getattr(dut, name).value = 0
        if (int(dut.chain_owns.value) >> set_index) & 1:
            self.error(f"set {set_index} still owned by the chain after {name}")

    async def read_set(self, frame, set_index):
        dut = self.dut
        requests = [(channel, addr) for channel in range(self.c) for addr in range(frame.n)]
        pending = deque()
        words = {}
        for step in range(len(requests) + 2):
            if len(pending) == 2 or (step >= len(requests) and pending):
                channel, addr = pending.popleft()
                words[channel, addr] = int(dut.fft_rdata.value)
            if step < len(requests):
                channel, addr = requests[step]
                dut.fft_en.value = 1
                dut.fft_set.value = set_index
                dut.fft_channel.value = channel
                dut.fft_addr.value = addr
                pending.append((channel, addr))
            else:
                dut.fft_en.value = 0
            await FallingEdge(dut.clk)
        dut.fft_en.value = 0
        sums = frame.sums()
        wrong = 0
        for channel in range(self.c):
            for addr in range(frame.n):
                got = words[channel, addr]
                re = to_signed(got, ACC_W)
                im = to_signed(got >> ACC_W, ACC_W)
                want = (int(sums[channel, addr, 0]), int(sums[channel, addr, 1]))
                if (re, im) != want:
                    if wrong < 4:
                        self.error(f"frame {frame.num} channel {channel} word {addr}: "
                                   f"({re}, {im}), expected {want}")
                    wrong += 1
        if wrong:
            self.error(f"frame {frame.num}: {wrong} words wrong")
        else:
            self.dut._log.info("frame %d: %d sweeps of N = %d on %d channels read back exactly "
                               "from set %d", frame.num, frame.sweeps, frame.n, self.c, set_index)

    def check_record(self, frame, record):
        sums = frame.sums()
        headroom = [0] * MAX_CHANNELS
        clips = [0] * MAX_CHANNELS
        for channel in range(self.c):
            headroom[channel] = headroom_of([(int(re), int(im)) for re, im in sums[channel]])
            clips[channel] = frame.clips[channel]
        want = {"frame_num": frame.num, "cfg": pack(CFG_FIELDS, frame.cfg),
                "headroom": headroom, "clips": clips, "gaps_before": frame.gaps_before,
                "overruns_before": frame.overruns_before}
        got = dict(record)
        got["headroom"] = lanes(record["headroom"], MAX_CHANNELS, 5)
        got["clips"] = lanes(record["clips"], MAX_CHANNELS, 32)
        for name, value in want.items():
            if got[name] != value:
                self.error(f"frame {frame.num}: handoff {name} {got[name]}, expected {value}")
        self.dut._log.info("frame %d handed off: headroom %s, %d gaps and %d overruns before",
                           frame.num, headroom[:self.c], frame.gaps_before,
                           frame.overruns_before)


async def bench(dut, seed):
    tb = AccumBench(dut, seed)
    await tb.start()
    return tb


@cocotb.test()
async def test_latency(dut):
    """FIR output to bank write, and frame_last to handoff"""
    tb = await bench(dut, 1)
    frame = tb.frame(1, 8)
    fir_cycles = [[] for _ in range(tb.c)]
    write_cycles = [[] for _ in range(tb.c)]
    marks = {}

    async def monitor():
        cycle = 0
        while True:
            await FallingEdge(dut.clk)
            cycle += 1
            if int(dut.fir_valid.value) and int(dut.fir_q.value):
                channel = int(dut.fir_channel.value)
                if int(dut.fir_record.value):
                    fir_cycles[channel].append(cycle)
                if int(dut.fir_frame_last.value) and channel == tb.c - 1:
                    marks["last"] = cycle
            we = int(dut.bank_we.value)
            for channel in range(tb.c):
                if (we >> channel) & 1:
                    write_cycles[channel].append(cycle)
            if int(dut.handoff_valid.value) and "handoff" not in marks:
                marks["handoff"] = cycle
            if int(dut.drained.value):
                marks["drained"] = cycle

    task = cocotb.start_soon(monitor())
    await tb.play([frame])
    await tb.finish([frame])
    task.cancel()
    latencies = set()
    for channel in range(tb.c):
        assert len(write_cycles[channel]) == frame.n, \
            f"channel {channel}: {len(write_cycles[channel])} writes, expected {frame.n}"
        latencies |= {w - f for w, f in zip(write_cycles[channel], fir_cycles[channel])}
    assert len(latencies) == 1, f"write latency varies: {sorted(latencies)}"
    write_latency = latencies.pop()
    handoff_latency = marks["handoff"] - marks["last"]
    dut._log.info("latency: Q output to bank write %d cycles, last Q output of frame_last to "
                  "handoff valid %d cycles, o_drained %d cycle after it", write_latency,
                  handoff_latency, marks["drained"] - marks["last"])
    assert write_latency == 5, f"write latency {write_latency}, designed for 5"
    assert handoff_latency == 7, f"handoff latency {handoff_latency}, designed for 7"
    assert marks["drained"] - marks["last"] == 1


@cocotb.test()
async def test_sweeps(dut):
    """One, two and several sweeps of random samples, read back through the FFT port"""
    tb = await bench(dut, 2)
    log_ns = list(range(8, tb.log_n_max + 1))
    frames = [
        tb.frame(1, tb.rng.choice(log_ns), split_chance=0.2),
        tb.frame(2, tb.rng.choice(log_ns), split_chance=0.2),
        tb.frame(5, 8, amplitude=40, idle_after=3),
        tb.frame(3, tb.log_n_max, amplitude=0),
        tb.frame(1, 8, amplitude=1),
        tb.frame(7, tb.rng.choice(log_ns), split_chance=0.1),
    ]
    await tb.play(frames)
    await tb.finish(frames)

    # The slower decimations leave more cycles between samples
    frames = [tb.frame(2, 8, split_chance=0.5), tb.frame(3, 8, amplitude=5000)]
    await tb.play(frames, spacing=32)
    frames2 = [tb.frame(1, tb.log_n_max)]
    await tb.play(frames2, spacing=64)
    await tb.finish(frames + frames2)


@cocotb.test()
async def test_full_scale(dut):
    """256 sweeps of full-scale samples on N = 256 reach the 26-bit limits without overflow"""
    tb = await bench(dut, 3)
    n = 256
    extremes = tb.np_rng.choice([DEC_MIN, DEC_MAX], size=(1, tb.c, n, 2))
    values = np.repeat(extremes, 256, axis=0)
    # Random samples on a few words, so that the sums are not all extremes
    values[:, :, :8, :] = tb.np_rng.integers(DEC_MIN, DEC_MAX + 1, size=(256, tb.c, 8, 2))
    values[:, :, 8, :] = DEC_MIN
    values[:, :, 9, :] = DEC_MAX
    frame = tb.frame(256, 8, values=values)
    sums = frame.sums()
    assert sums.min() == -(1 << (ACC_W - 1)) and sums.max() == 256 * DEC_MAX
    await tb.play([frame])
    await tb.finish([frame])


@cocotb.test()
async def test_overrun(dut):
    """A frame that finds no free set is counted and skipped, and the next ones report it"""
    tb = await bench(dut, 4)

    # Both sets wait for the chain: the older is offered first
    tb.hold(take=True)
    frames = [tb.frame(1, 8), tb.frame(2, 8), tb.frame(1, 8, kind="overrun"),
              tb.frame(1, 8, kind="overrun", gaps=[(0, 40)])]
    await tb.play(frames)
    if not int(dut.handoff_valid.value) or int(dut.idle.value):
        tb.error("no set waiting for the chain")
    tb.go()
    await tb.settle(frames)
    later = [tb.frame(1, 8), tb.frame(2, 8)]
    await tb.play(later)
    await tb.finish(frames + later)

    # The chain owns one set and the other waits
    tb.hold(release=True)
    frames = [tb.frame(1, 8), tb.frame(1, 8), tb.frame(2, 8, kind="overrun"),
              tb.frame(1, 8, kind="overrun"), tb.frame(1, 8, kind="overrun")]
    await tb.play(frames)
    if int(dut.chain_owns.value) == 0:
        tb.error("the chain owns no set while it holds a frame")
    tb.go()
    await tb.settle(frames)
    later = [tb.frame(1, 8)]
    await tb.play(later)
    await tb.finish(frames + later)
    assert later[0].overruns_before == 3


@cocotb.test()
async def test_gap(dut):
    """Frames with a gap return their set at once, and the next frame offered counts them"""
    tb = await bench(dut, 5)
    span = SKIP_MIN + 256
    frames = [
        tb.frame(1, 8, kind="gap", gaps=[(0, 0)]),
        tb.frame(2, 8, kind="gap", gaps=[(1, 5)]),
        tb.frame(2, 8),
        tb.frame(1, 8, kind="gap", gaps=[(0, SKIP_MIN + 100)]),
        tb.frame(3, 8, kind="gap", gaps=[(2, span - 1)]),
        tb.frame(1, 8, kind="gap", gaps=[(0, 3), (0, span - 2)], split_chance=0.3),
        tb.frame(1, 8),
    ]
    await tb.play(frames)
    await tb.finish(frames)
    assert frames[2].gaps_before == 2 and frames[6].gaps_before == 3

    # With the chain holding one set, a gapped frame frees the other for the next frame
    tb.hold(release=True)
    frames = [tb.frame(1, 8), tb.frame(1, 8, kind="gap", gaps=[(0, span - 1)]), tb.frame(1, 8),
              tb.frame(1, 8, kind="overrun", gaps=[(0, 30)]), tb.frame(1, 8, kind="overrun")]
    await tb.play(frames)
    tb.go()
    await tb.settle(frames)
    later = [tb.frame(1, 8, kind="gap", gaps=[(0, 50)]), tb.frame(1, 8)]
    await tb.play(later)
    await tb.finish(frames + later)
    assert (later[1].gaps_before, later[1].overruns_before) == (1, 2)


@cocotb.test()
async def test_release(dut):
    """Sets return by the FFT, by a drop at the handoff and by a later drop"""
    tb = await bench(dut, 6)
    releases = ["drop_now", "fft", "drop_later", "drop_now", "drop_now", "fft", "drop_later",
                "fft"]
    frames = [tb.frame(tb.rng.randint(1, 3), 8, release=release) for release in releases]
    await tb.play(frames)
    await tb.finish(frames)
    # Dropped frames reached the chain, so the next frame reports nothing before it
    for frame in frames:
        assert frame.gaps_before == 0 and frame.overruns_before == 0


@cocotb.test()
async def test_reset(dut):
    """A reset in mid-frame abandons every frame, and counting starts again from zero"""
    tb = await bench(dut, 7)
    tb.hold(take=True)
    frames = [tb.frame(1, 8), tb.frame(3, 8)]
    length = await tb.start_play(frames)
    # Reset in the second sweep of the second frame, with the first waiting for the chain
    span = SKIP_MIN + 256
    await ClockCycles(dut.clk, (2 + span + span + 100) * 16)
    if not int(dut.handoff_valid.value):
        tb.error("first frame not waiting at the reset")
    assert int(dut.play_busy.value), f"script of {length} samples ended before the reset"
    await tb.reset()
    await FallingEdge(dut.clk)
    for name, want in (("idle", 1), ("handoff_valid", 0), ("chain_owns", 0), ("play_busy", 0)):
        if int(getattr(dut, name).value) != want:
            tb.error(f"{name} is {int(getattr(dut, name).value)} after reset")

    # Stale words in the banks must not leak into the new frames
    frames = [tb.frame(2, 8), tb.frame(1, 8, kind="gap", gaps=[(0, 60)]), tb.frame(2, 8)]
    await tb.play(frames)
    await tb.finish(frames)
    assert [frame.num for frame in frames] == [0, 1, 2]
    assert frames[0].record["frame_num"] == 0 and frames[2].gaps_before == 1

    # Reset while the chain owns a set
    tb.hold(release=True)
    frames = [tb.frame(1, 8)]
    await tb.play(frames)
    await ClockCycles(dut.clk, 20)
    if int(dut.chain_owns.value) == 0:
        tb.error("chain owns no set before the second reset")
    await tb.reset()
    frames = [tb.frame(1, 8)]
    await tb.play(frames)
    await tb.finish(frames)
    assert frames[0].record["frame_num"] == 0
