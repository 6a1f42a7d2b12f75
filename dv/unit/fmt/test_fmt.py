# Transform unit tests

import itertools
import os
import random
import sys
from collections import deque
from dataclasses import dataclass, field

import cocotb
import galois
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))
import blr_model as bm  # noqa: E402

NUM_BEAMS = 8
XF_W = 40
LAG_W = 12
BEAM_W = 3
BANK_WORDS = 4096
X_MAX = 4095 * 65536
CLOCK_NS = 2
STREAMS = 3
LANES = 8
LANE_W = 3


def primitive_polys(m, count):
    return [int(poly) for poly in itertools.islice(galois.primitive_polys(2, m), count)]


def read_int(handle):
    value = handle.value
    if hasattr(value, "is_resolvable") and not value.is_resolvable:
        raise AssertionError(f"{handle._name} is unknown: {value}")
    return int(value)


def read_field(handle, index, width):
    # Slice of one stream from a field vector, checked for unknown bits
    bits = str(handle.value)
    total = len(bits)
    part = bits[total - (index + 1) * width:total - index * width]
    if any(bit not in "01" for bit in part):
        raise AssertionError(f"{handle._name}[{index}] is unknown: {part}")
    return int(part, 2)


def signed(value, width):
    return value - (1 << width) if value >> (width - 1) else value


@dataclass
class Frame:
    cfg: bm.FrameConfig
    x: list = field(default_factory=list)
    raw: list = field(default_factory=list)
    drop: bool = False
    index: int = 0
    set: int = 0
    fire_cycle: int = -1
    release_cycle: int = -1
    r: list = field(default_factory=list)
    stream2: list = field(default_factory=lambda: [[] for _ in range(NUM_BEAMS)])
    first_cycle: list = field(default_factory=lambda: [None] * NUM_BEAMS)


# Stimulus
def beam_data(rng, cfg, kind):
    n = cfg.n
    code = bm.code_bits(cfg.m, cfg.poly, cfg.phase)
    if kind == "zero":
        return [0] * n
    if kind == "random":
        top = rng.choice([4095, 4095 * 64, X_MAX])
        return [rng.randrange(top + 1) for _ in range(n)]
    if kind == "echo":
        lag = rng.randrange(n)
        amplitude = rng.randrange(1, 4096) * rng.choice([1, 64, 16384])
        return [amplitude * code[(k - lag) % n] for k in range(n)]
    if kind == "echo_bg":
        lag = rng.randrange(n)
        amplitude = rng.randrange(1, 2048) * 64
        background = rng.randrange(2048) * 64
        return [amplitude * code[(k - lag) % n] + background for k in range(n)]
    if kind == "background":
        return [rng.randrange(X_MAX + 1)] * n
    if kind == "full_echo":
        lag = rng.choice([0, n - 1, rng.randrange(n)])
        return [X_MAX * code[(k - lag) % n] for k in range(n)]
    if kind == "full":
        return [X_MAX] * n
    if kind == "single":
        values = [0] * n
        values[rng.randrange(n)] = rng.randrange(1, X_MAX + 1)
        return values
    raise ValueError(kind)


def make_cfg(m, poly, phase, bg_lo=None, bg_hi=None, periods=64, chip_div=1, diag=False):
    n = (1 << m) - 1
    if bg_lo is None:
        bg_lo, bg_hi = n - 255 if m > 8 else n // 2, n - 1
    return bm.FrameConfig(m=m, poly=poly, phase=phase, bg_lo=bg_lo, bg_hi=bg_hi,
                          periods=periods, chip_div=chip_div, diag=diag)


def make_frame(rng, cfg, kinds):
    frame = Frame(cfg=cfg)
    if cfg.diag:
        count = min(bm.DIAG_SAMPLES, cfg.frame_len)
        frame.raw = [[rng.randrange(4096) for _ in range(count)] for _ in range(NUM_BEAMS)]
    else:
        frame.x = [beam_data(rng, cfg, kinds[beam % len(kinds)]) for beam in range(NUM_BEAMS)]
    return frame


# Testbench
class FmtBench:
    def __init__(self, dut, seed, ready_mode="always", ready_prob=0.7):
        self.dut = dut
        self.rng = random.Random(seed)
        self.ready_mode = ready_mode
        self.ready_prob = ready_prob
        self.expected = [deque() for _ in range(STREAMS)]
        self.in_flight = {}
        self.fired = []
        self.releases = []
        self.chain_bits = 0
        self.cycle = 0
        self.limit = 0
        self.errors = []
        self.completed = [set() for _ in range(STREAMS)]
        self.stall_left = [0] * STREAMS
        self.xf_segments = []
        self.fire_seen = None
        self.frame_valid = False
        self.idle_seen = 0
        self.fire_count = 0
        self.in_reset = False
        self.watch_words = False
        self.word_reads = {}
        self.word_writes = {}
        self.last_write = {}
        self.spacing = {}
        self.m_max = 12
        self.capture = bm.DIAG_SAMPLES

    def fail(self, message):
        self.dut._log.error(message)
        self.errors.append(message)
        if len(self.errors) > 20:
            raise AssertionError("too many errors: " + self.errors[0])

    async def start(self, limit):
        self.limit = limit
        cocotb.start_soon(Clock(self.dut.clk, CLOCK_NS, unit="ns").start())
        dut = self.dut
        dut.rst_n.value = 0
        dut.set_chain.value = 0
        dut.acc_set.value = 0
        dut.acc_rd_en.value = 0
        dut.acc_rd_addr.value = 0
        dut.acc_wr_en.value = 0
        dut.acc_wr_addr.value = 0
        dut.acc_wr_data.value = 0
        dut.frame_valid.value = 0
        dut.others_ready.value = 1
        dut.frame_drop.value = 0
        dut.lag_ready.value = 0
        self.drive_frame_fields(None)
        await ReadOnly()
        # A reduced build reads back only the diagnostic samples that one bank holds
        self.m_max = read_int(dut.m_max)
        self.capture = min(bm.DIAG_SAMPLES, 1 << self.m_max)
        dut._log.info(f"banks of 2^{self.m_max} words, diagnostic capture of {self.capture} samples")
        await RisingEdge(dut.clk)
        for _ in range(5):
            await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        cocotb.start_soon(self.monitor())
        await RisingEdge(dut.clk)

    def drive_frame_fields(self, frame):
        dut = self.dut
        if frame is None:
            values = {name: self.rng.getrandbits(width) for name, width in (
                ("frame_set", 1), ("frame_num", 32), ("frame_m", 4), ("frame_chip_div", 4),
                ("frame_periods", 17), ("frame_poly", 12), ("frame_phase", 12),
                ("frame_bg_lo", 12), ("frame_bg_hi", 12), ("frame_diag", 1),
                ("frame_start_state", 12), ("frame_bg_lo_addr", 12), ("frame_win_len", 13))}
        else:
            cfg = frame.cfg
            values = {
                "frame_set": frame.set,
                "frame_num": frame.index,
                "frame_m": cfg.m,
                "frame_chip_div": cfg.chip_div,
                "frame_periods": cfg.periods,
                # Bit m of a galois polynomial is passed on where it fits in the field
                "frame_poly": cfg.poly & 0xFFF,
                "frame_phase": cfg.phase,
                "frame_bg_lo": cfg.bg_lo,
                "frame_bg_hi": cfg.bg_hi,
                "frame_diag": int(cfg.diag),
                "frame_start_state": cfg.start_state,
                "frame_bg_lo_addr": cfg.bg_lo_addr,
                "frame_win_len": cfg.win_len,
            }
        for name, value in values.items():
            getattr(dut, name).value = value

    def set_owner(self, bank_set, chain):
        if chain:
            self.chain_bits |= 1 << bank_set
        else:
            self.chain_bits &= ~(1 << bank_set)
        self.dut.set_chain.value = self.chain_bits

    # Ready of the three streams for one cycle
    def choose_ready(self):
        if self.ready_mode == "always":
            return 0b111
        ready = 0
        for stream in range(STREAMS):
            if self.stall_left[stream] > 0:
                self.stall_left[stream] -= 1
                continue
            if self.rng.random() < 0.01:
                self.stall_left[stream] = self.rng.randrange(10, 200)
                continue
            if self.rng.random() >= self.ready_prob:
                continue
            # Post-processing needs the earlier pass of the same beam before the next one
            if self.ready_mode == "post" and stream > 0 and self.expected[stream]:
                (beam, *_), frame = self.expected[stream][0]
                if not frame.cfg.diag and (frame.index, beam) not in self.completed[stream - 1]:
                    continue
            ready |= 1 << stream
        return ready

    async def monitor(self):
        dut = self.dut
        segment = None
        last_ready = None
        status_handle = dut.status
        while True:
            await RisingEdge(dut.clk)
            self.cycle += 1
            if self.cycle > self.limit:
                self.fail(f"watchdog: {self.limit} cycles passed")
                raise AssertionError(f"watchdog expired after {self.limit} cycles")
            ready = self.choose_ready()
            if ready != last_ready:
                dut.lag_ready.value = ready
                last_ready = ready
            await ReadOnly()
            # Nothing is taken at an edge that samples reset
            if self.in_reset:
                continue
            status = read_int(status_handle)
            valid = status & 0b111

            # Frame handoff
            if status >> 3 & 1:
                self.fire_seen = self.cycle
                self.fire_count += 1

            # Streams
            if valid & ready:
                for stream in range(STREAMS):
                    if not (valid & ready) >> stream & 1:
                        continue
                    item = (read_field(dut.lag_beam, stream, BEAM_W),
                            read_field(dut.lag_lag, stream, LAG_W),
                            signed(read_field(dut.lag_value, stream, XF_W), XF_W),
                            read_field(dut.lag_first, stream, 1),
                            read_field(dut.lag_last, stream, 1))
                    self.take_item(stream, item)

            # Release
            if status >> 4 & 1:
                self.take_release(status >> 5 & 1)

            # Chain ports on a set that the chain does not own
            if status >> 6 & 1:
                chain_set = status >> 7 & 1
                if not self.chain_bits >> chain_set & 1:
                    self.fail(f"cycle {self.cycle}: chain port active on set {chain_set}, "
                              "which the accumulator owns")

            # Transform cycles per beam, from the first to the last bank access of the transform port
            if status >> 8 & 1 and status >> 13 & 1:
                beam = status >> 9 & 0b111
                if segment is None or segment[0] != beam or segment[4] != self.fire_count:
                    segment = [beam, self.cycle, self.cycle, 0, self.fire_count]
                    self.xf_segments.append(segment)
                segment[2] = self.cycle
                segment[3] += 1
            self.idle_seen = status >> 12 & 1
            if self.watch_words and status >> 8 & 1 and status >> 13 & 1:
                self.check_words(status >> 9 & 0b111)

    def check_words(self, beam):
        # A pass reads a word only after the previous pass wrote it, and word 0 is written
        # once more than it is read because the first pass takes it as zero
        dut = self.dut
        rd_en = read_int(dut.xf_rd_en)
        wr_en = read_int(dut.xf_wr_en)
        rd_addr = read_int(dut.xf_rd_addr) if rd_en else 0
        wr_addr = read_int(dut.xf_wr_addr) if wr_en else 0
        addr_w = self.m_max - LANE_W
        mask = (1 << addr_w) - 1
        for lane in range(LANES):
            if rd_en >> lane & 1:
                addr = rd_addr >> (lane * addr_w) & mask
                key = (self.fire_count, beam, lane, addr)
                reads = self.word_reads.get(key, 0)
                writes = self.word_writes.get(key, 0)
                extra = int(lane == 0 and addr == 0)
                if writes != reads + extra:
                    self.fail(f"cycle {self.cycle}: beam {beam} lane {lane} word {addr} read for pass "
                              f"{reads + extra} after {writes} writes")
                if key in self.last_write:
                    gap = self.cycle - self.last_write[key]
                    pass_index = reads + extra
                    self.spacing[pass_index] = min(self.spacing.get(pass_index, gap), gap)
                self.word_reads[key] = reads + 1
        for lane in range(LANES):
            if wr_en >> lane & 1:
                addr = wr_addr >> (lane * addr_w) & mask
                key = (self.fire_count, beam, lane, addr)
                reads = self.word_reads.get(key, 0)
                writes = self.word_writes.get(key, 0)
                extra = int(lane == 0 and addr == 0)
                if reads + extra != writes + 1:
                    self.fail(f"cycle {self.cycle}: beam {beam} lane {lane} word {addr} written for "
                              f"pass {writes} after {reads} reads")
                self.word_writes[key] = writes + 1
                self.last_write[key] = self.cycle

    def take_item(self, stream, item):
        if not self.expected[stream]:
            self.fail(f"cycle {self.cycle}: stream {stream} item {item} with nothing expected")
            return
        want, frame = self.expected[stream].popleft()
        if item != want:
            self.fail(f"cycle {self.cycle}: frame {frame.index} m {frame.cfg.m} stream {stream}: "
                      f"got (beam, lag, value, first, last) {item}, expected {want}")
        beam = want[0]
        if stream == 2:
            frame.stream2[beam].append(item[2])
            if frame.first_cycle[beam] is None:
                frame.first_cycle[beam] = self.cycle
        if want[4]:
            self.completed[stream].add((frame.index, beam))

    def take_release(self, bank_set):
        frame = self.in_flight.pop(bank_set, None)
        if frame is None:
            self.fail(f"cycle {self.cycle}: release of set {bank_set} with no frame on it")
            return
        frame.release_cycle = self.cycle
        self.releases.append((self.cycle, bank_set))
        pending = sum(1 for _, owner in self.expected[2] if owner is frame)
        self.dut._log.info(f"cycle {self.cycle}: set {bank_set} released, "
                           f"{pending} output items of frame {frame.index} still to come")
        if frame.drop and frame.release_cycle != frame.fire_cycle + 1:
            self.fail(f"frame {frame.index}: dropped frame fired in cycle {frame.fire_cycle} "
                      f"released in cycle {frame.release_cycle}, expected the next cycle")
        # The set returns to the accumulator from the next cycle
        cocotb.start_soon(self.return_set(bank_set))

    async def return_set(self, bank_set):
        await RisingEdge(self.dut.clk)
        self.set_owner(bank_set, False)

    # Expected stream items of one frame
    def expect_frame(self, frame):
        cfg = frame.cfg
        if frame.drop:
            return
        if cfg.diag:
            for beam in range(NUM_BEAMS):
                count = min(len(frame.raw[beam]), self.capture)
                for index, value in enumerate(frame.raw[beam][:count]):
                    item = (beam, index, value, int(index == 0), int(index == count - 1))
                    self.expected[2].append((item, frame))
            return
        code = bm.code_bits(cfg.m, cfg.poly, cfg.phase)
        frame.r = [bm.correlate(x, code) for x in frame.x]
        passes = [range(cfg.bg_lo, cfg.bg_hi + 1), range(cfg.n), range(cfg.n)]
        for stream, lags in enumerate(passes):
            for beam in range(NUM_BEAMS):
                first, last = lags[0], lags[-1]
                for lag in lags:
                    item = (beam, lag, frame.r[beam][lag], int(lag == first), int(lag == last))
                    self.expected[stream].append((item, frame))

    # Bank image of one beam set, written through the accumulator port
    def bank_image(self, frame):
        cfg = frame.cfg
        words = {}
        if cfg.diag:
            for beam in range(NUM_BEAMS):
                for index, value in enumerate(frame.raw[beam]):
                    words.setdefault(index, [0] * NUM_BEAMS)[beam] = value
            return words
        size = 1 << cfg.m
        # Word 0 and words past 2^m hold leftovers that the transform must not use
        junk = list(range(size, min(BANK_WORDS, size + 16))) + [0]
        for addr in junk:
            words[addr] = [self.rng.getrandbits(XF_W) for _ in range(NUM_BEAMS)]
        states = bm.code_states(cfg.m, cfg.poly, cfg.phase)
        for k, state in enumerate(states):
            words[state] = [frame.x[beam][k] for beam in range(NUM_BEAMS)]
        return words

    async def write_set(self, bank_set, words):
        dut = self.dut
        if self.chain_bits >> bank_set & 1:
            raise AssertionError(f"test fault: writing set {bank_set} while the chain owns it")
        dut.acc_set.value = bank_set
        dut.acc_wr_en.value = 1
        addrs = list(words)
        self.rng.shuffle(addrs)
        for addr in addrs:
            data = 0
            for beam, value in enumerate(words[addr]):
                data |= (value & ((1 << XF_W) - 1)) << (beam * XF_W)
            dut.acc_wr_addr.value = addr
            dut.acc_wr_data.value = data
            await RisingEdge(dut.clk)
        dut.acc_wr_en.value = 0

    async def wait_set_free(self, bank_set):
        while bank_set in self.in_flight or self.chain_bits >> bank_set & 1:
            await RisingEdge(self.dut.clk)

    async def fire(self, frame, others_ready_prob=1.0):
        dut = self.dut
        self.drive_frame_fields(frame)
        dut.frame_drop.value = int(frame.drop)
        dut.frame_valid.value = 1
        self.fire_seen = None
        while True:
            dut.others_ready.value = int(self.rng.random() < others_ready_prob)
            await RisingEdge(dut.clk)
            if self.fire_seen is not None:
                break
        frame.fire_cycle = self.fire_seen
        self.in_flight[frame.set] = frame
        self.fired.append(frame)
        self.expect_frame(frame)
        # The handoff fields change once the frame has left
        dut.frame_valid.value = 0
        dut.others_ready.value = 1
        dut.frame_drop.value = self.rng.getrandbits(1)
        self.drive_frame_fields(None)

    async def run_frames(self, frames, others_ready_prob=1.0, scribble=True):
        for frame in frames:
            frame.index = index = len(self.fired)
            frame.set = index % 2
            await self.wait_set_free(frame.set)
            await self.write_set(frame.set, self.bank_image(frame))
            await RisingEdge(self.dut.clk)
            self.set_owner(frame.set, True)
            await RisingEdge(self.dut.clk)
            await self.fire(frame, others_ready_prob)
            cfg = frame.cfg
            kind = "dropped" if frame.drop else ("diag" if cfg.diag else "frame")
            self.dut._log.info(f"fired {kind} {index} on set {frame.set}: m {cfg.m} poly {cfg.poly:#x} "
                               f"phase {cfg.phase} window {cfg.bg_lo}..{cfg.bg_hi} cycle {frame.fire_cycle}")
        await self.drain(scribble)

    async def drain(self, scribble):
        # Overwrite every released set while the streams drain, as the accumulator would
        scribbled = set()
        while self.in_flight or any(self.expected):
            await RisingEdge(self.dut.clk)
            if scribble:
                for bank_set in (0, 1):
                    if bank_set not in self.in_flight and bank_set not in scribbled \
                            and not self.chain_bits >> bank_set & 1 and any(self.expected):
                        scribbled.add(bank_set)
                        junk = {addr: [self.rng.getrandbits(XF_W) for _ in range(NUM_BEAMS)]
                                for addr in range(0, BANK_WORDS, 7)}
                        await self.write_set(bank_set, junk)
        for _ in range(200):
            await RisingEdge(self.dut.clk)
        if not self.idle_seen:
            self.fail("transform unit not idle after the last frame")

    def check_parseval(self, frame):
        # sum r(d)^2 + H[0]^2 = 2^m sum X^2, with H[0] = sum X from the stimulus
        for beam in range(NUM_BEAMS):
            values = frame.stream2[beam]
            if len(values) != frame.cfg.n:
                self.fail(f"frame {frame.index} beam {beam}: {len(values)} output lags")
                continue
            x = frame.x[beam]
            left = sum(v * v for v in values) + sum(x) ** 2
            right = (1 << frame.cfg.m) * sum(v * v for v in x)
            if left != right:
                self.fail(f"frame {frame.index} beam {beam}: Parseval {left} != {right}")

    def transform_cycles(self):
        # Transform span of every beam, in firing order
        return [(beam, last - first + 1, active) for beam, first, last, active, _ in self.xf_segments]

    def finish(self, measure=False):
        for frame in self.fired:
            if frame.release_cycle < 0:
                self.fail(f"frame {frame.index} on set {frame.set} never released")
            if not frame.drop and not frame.cfg.diag:
                self.check_parseval(frame)
        if len(self.releases) != len(self.fired):
            self.fail(f"{len(self.releases)} releases for {len(self.fired)} frames")
        for stream in range(STREAMS):
            if self.expected[stream]:
                self.fail(f"stream {stream}: {len(self.expected[stream])} items missing")
        if measure:
            self.check_slots()
        if self.errors:
            raise AssertionError(f"{len(self.errors)} errors, first: {self.errors[0]}")

    def check_slots(self):
        # Frames run alone with every stream ready: transform and frame time against the slot table
        segments = iter(self.transform_cycles())
        for frame in self.fired:
            if frame.drop or frame.cfg.diag:
                continue
            m = frame.cfg.m
            slot = bm.TRANSFORM_SLOT[m]
            budget = m * (1 << m) // 8 + 8 * m
            spans = [next(segments) for _ in range(NUM_BEAMS)]
            if [beam for beam, _, _ in spans] != list(range(NUM_BEAMS)):
                self.fail(f"frame {frame.index}: transform beam order {[b for b, _, _ in spans]}")
            worst = max(span for _, span, _ in spans)
            total = frame.release_cycle - frame.fire_cycle
            limit = 8 * slot + frame.cfg.win_len
            spacing = [b - a for a, b in zip(frame.first_cycle, frame.first_cycle[1:])]
            self.dut._log.info(
                f"m {m}: transform {worst} cycles per beam (active {max(a for _, _, a in spans)}), "
                f"budget {budget}, slot {slot}; output spacing {max(spacing)}; "
                f"fire to release {total}, limit {limit}")
            if worst > slot:
                self.fail(f"m {m}: transform of one beam took {worst} cycles, slot {slot}")
            if worst > budget:
                self.fail(f"m {m}: transform of one beam took {worst} cycles, budget {budget}")
            if max(spacing) > slot:
                self.fail(f"m {m}: output passes {max(spacing)} cycles apart, slot {slot}")
            if total > limit:
                self.fail(f"m {m}: frame took {total} cycles from fire to release, limit {limit}")


def frame_budget(frames, factor=1):
    cycles = 2000
    for frame in frames:
        m = frame.cfg.m
        cycles += (1 << m) + 16 + factor * (8 * bm.TRANSFORM_SLOT[m] + 3 * NUM_BEAMS * frame.cfg.n)
    return cycles


# Tests
@cocotb.test()
@cocotb.parametrize(m=[7, 8, 9, 10, 11, 12])
async def test_degrees(dut, m):
    """Three primitive polynomials per degree, several phases, bit-exact against the model"""
    rng = random.Random(100 + m)
    n = (1 << m) - 1
    phases = [0, rng.randrange(1, n), n - 1]
    kinds = [["echo", "random", "background", "echo_bg", "single", "full_echo", "random", "zero"],
             ["random"] * 8,
             ["full", "full_echo", "echo", "random", "echo_bg", "random", "single", "background"]]
    frames = [make_frame(rng, make_cfg(m, poly, phase), kind)
              for poly, phase, kind in zip(primitive_polys(m, 3), phases, kinds)]
    bench = FmtBench(dut, seed=m)
    await bench.start(frame_budget(frames))
    for frame in frames:
        await bench.run_frames([frame])
    bench.finish(measure=True)
    dut._log.info(f"m {m}: {len(frames)} frames bit-exact")


@cocotb.test()
async def test_pass_spacing(dut):
    """At m = 7 every pass reads a word only after the previous pass wrote it"""
    rng = random.Random(81)
    m = 7
    n = (1 << m) - 1
    frames = [make_frame(rng, make_cfg(m, poly, rng.randrange(n)), ["random", "echo", "full_echo"])
              for poly in primitive_polys(m, 6)]
    bench = FmtBench(dut, seed=81)
    bench.watch_words = True
    await bench.start(frame_budget(frames))
    await bench.run_frames(frames)
    writes = sum(bench.word_writes.values())
    reads = sum(bench.word_reads.values())
    want_words = len(frames) * NUM_BEAMS * m * (1 << m)
    if reads != want_words - len(frames) * NUM_BEAMS or writes != want_words - len(frames) * NUM_BEAMS:
        bench.fail(f"{reads} reads and {writes} writes, expected {want_words - len(frames) * NUM_BEAMS} each")
    closest = min(bench.spacing.values()) if bench.spacing else 0
    dut._log.info(f"m {m}: {reads} word reads checked, fewest cycles from a write to the next pass "
                  f"reading it: {closest}, by pass {sorted(bench.spacing.items())}")
    if len(bench.spacing) != m - 1 or closest < 1:
        bench.fail(f"pass spacing {bench.spacing}, expected passes 1 to {m - 1} at least one cycle apart")
    bench.finish()


@cocotb.test()
async def test_delta_background(dut):
    """Zero-sidelobe echoes at random lags, constant background and full scale"""
    rng = random.Random(7)
    frames = []
    for m in (7, 8, 9, 10):
        poly = rng.choice(primitive_polys(m, 6))
        cfg = make_cfg(m, poly, rng.randrange((1 << m) - 1))
        frames.append(make_frame(rng, cfg, ["echo", "full_echo", "background", "echo", "full",
                                            "echo", "single", "echo"]))
    bench = FmtBench(dut, seed=7)
    await bench.start(frame_budget(frames))
    await bench.run_frames(frames)
    for frame in frames:
        for beam in range(NUM_BEAMS):
            x = frame.x[beam]
            values = frame.stream2[beam]
            if len(set(x)) == 1:
                assert values == [x[0]] * frame.cfg.n, f"beam {beam}: background not flat"
    bench.finish()


@cocotb.test()
async def test_windows(dut):
    """Window stream from bg_lo_addr for windows at the ends and one-lag windows"""
    rng = random.Random(11)
    frames = []
    for m in (7, 8):
        n = (1 << m) - 1
        polys = primitive_polys(m, 4)
        for bg_lo, bg_hi in ((0, n - 1), (0, 0), (n - 1, n - 1), (37, 37), (1, 2), (n - 2, n - 1)):
            cfg = make_cfg(m, rng.choice(polys), rng.randrange(n), bg_lo, bg_hi)
            frames.append(make_frame(rng, cfg, ["random", "echo"]))
    cfg = make_cfg(12, 0x1053, 5, 4094, 4094)
    frames.append(make_frame(rng, cfg, ["random"]))
    bench = FmtBench(dut, seed=11)
    await bench.start(frame_budget(frames))
    await bench.run_frames(frames)
    bench.finish()


@cocotb.test()
@cocotb.parametrize(mode=["random", "post"])
async def test_backpressure(dut, mode):
    """Random ready on the three streams, and ready in the order post-processing gives it"""
    rng = random.Random(21 if mode == "random" else 22)
    frames = []
    for m in (7, 8, 9, 7, 10):
        n = (1 << m) - 1
        cfg = make_cfg(m, rng.choice(primitive_polys(m, 5)), rng.randrange(n))
        frames.append(make_frame(rng, cfg, ["random", "echo_bg", "echo", "random"]))
    bench = FmtBench(dut, seed=rng.randrange(1000), ready_mode=mode, ready_prob=0.5)
    await bench.start(frame_budget(frames, factor=6))
    await bench.run_frames(frames, others_ready_prob=0.3)
    bench.finish()


@cocotb.test()
async def test_back_to_back(dut):
    """Frames on alternating sets, each set refilled as soon as it is released"""
    rng = random.Random(31)
    frames = []
    for m in (7, 7, 8, 8, 9, 7, 9, 8):
        n = (1 << m) - 1
        cfg = make_cfg(m, rng.choice(primitive_polys(m, 5)), rng.randrange(n))
        frames.append(make_frame(rng, cfg, ["random", "echo_bg"]))
    bench = FmtBench(dut, seed=31, ready_mode="random", ready_prob=0.8)
    await bench.start(frame_budget(frames, factor=3))
    await bench.run_frames(frames)
    bench.finish()


@cocotb.test()
async def test_drop(dut):
    """A dropped frame is released in the next cycle and streams nothing"""
    rng = random.Random(41)
    frames = []
    for m, drop in ((7, True), (7, False), (8, True), (8, True), (9, False), (7, True)):
        n = (1 << m) - 1
        cfg = make_cfg(m, rng.choice(primitive_polys(m, 4)), rng.randrange(n))
        frame = make_frame(rng, cfg, ["random"])
        frame.drop = drop
        frames.append(frame)
    bench = FmtBench(dut, seed=41)
    await bench.start(frame_budget(frames))
    await bench.run_frames(frames)
    bench.finish()


@cocotb.test()
async def test_diag(dut):
    """A diagnostic frame streams its stored samples in address order on the output pass"""
    rng = random.Random(51)
    frames = [
        make_frame(rng, make_cfg(7, 0x83, 0, periods=25, diag=True), []),
        make_frame(rng, make_cfg(8, primitive_polys(8, 1)[0], 3, periods=20, diag=True), []),
        make_frame(rng, make_cfg(7, 0x89, 9), ["random"]),
        # Frames of 1,016 and 1,143 samples, either side of a bank of 2^10 words
        make_frame(rng, make_cfg(7, 0x83, 0, periods=8, diag=True), []),
        make_frame(rng, make_cfg(7, 0x83, 0, periods=9, diag=True), []),
    ]
    bench = FmtBench(dut, seed=51)
    await bench.start(frame_budget(frames) + 3 * NUM_BEAMS * 4096)
    await bench.run_frames(frames)
    bench.finish()


@cocotb.test()
async def test_reset_recovery(dut):
    """A reset during a frame abandons it, and the next frame is bit-exact"""
    rng = random.Random(61)
    first = make_frame(rng, make_cfg(8, primitive_polys(8, 2)[1], 17), ["random", "echo"])
    second = make_frame(rng, make_cfg(9, primitive_polys(9, 2)[1], 300), ["echo_bg", "random"])
    bench = FmtBench(dut, seed=61, ready_mode="random", ready_prob=0.6)
    await bench.start(frame_budget([first, second], factor=4))
    first.index, first.set = 0, 0
    await bench.write_set(0, bench.bank_image(first))
    await RisingEdge(dut.clk)
    bench.set_owner(0, True)
    await RisingEdge(dut.clk)
    await bench.fire(first)

    # Reset in the middle of the read-out passes
    while len(bench.expected[2]) > NUM_BEAMS * first.cfg.n // 2:
        await RisingEdge(dut.clk)
    dut.rst_n.value = 0
    bench.in_reset = True
    bench.set_owner(0, False)
    bench.in_flight.clear()
    for queue in bench.expected:
        queue.clear()
    bench.fired.clear()
    bench.releases.clear()
    for _ in range(3):
        await RisingEdge(dut.clk)
    dut.rst_n.value = 1
    bench.in_reset = False
    await RisingEdge(dut.clk)
    await RisingEdge(dut.clk)
    assert bench.idle_seen, "transform unit not idle after reset"
    dut._log.info(f"reset at cycle {bench.cycle}, second frame follows")
    await bench.run_frames([second])
    bench.finish()


@cocotb.test()
async def test_random_mix(dut):
    """Random degrees, windows, drops and diagnostic frames under random ready"""
    rng = random.Random(71)
    frames = []
    kinds = ["random", "echo", "echo_bg", "background", "single", "full_echo", "zero", "full"]
    for index in range(16):
        m = rng.choice([7, 7, 8, 8, 9])
        n = (1 << m) - 1
        bg_lo = rng.choice([0, n - 1, rng.randrange(n)])
        bg_hi = rng.choice([bg_lo, n - 1, rng.randrange(bg_lo, n)])
        diag = index in (3, 4, 10) or rng.random() < 0.1
        periods = rng.randrange(20, 70)
        chip_div = rng.choice([1, 2, 4, 8])
        cfg = make_cfg(m, rng.choice(primitive_polys(m, 8)), rng.randrange(n), bg_lo, bg_hi,
                       periods=periods, chip_div=chip_div, diag=diag)
        frame = make_frame(rng, cfg, rng.sample(kinds, 4))
        frame.drop = rng.random() < 0.2
        frames.append(frame)
    mode = rng.choice(["random", "post"])
    dut._log.info(f"ready mode {mode}")
    bench = FmtBench(dut, seed=71, ready_mode=mode, ready_prob=0.7)
    await bench.start(frame_budget(frames, factor=4) + 16 * 3 * NUM_BEAMS * 4096)
    await bench.run_frames(frames, others_ready_prob=0.5)
    bench.finish()
