# Bichir-LRP top-level environment

import collections
import logging
import os
import random
import sys
import warnings
from dataclasses import dataclass, field, replace

import numpy as np

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, Event, FallingEdge, RisingEdge, Timer
from cocotb.utils import get_sim_time
from cocotbext.axi import AxiLiteBus, AxiLiteMaster, AxiRamWrite, AxiWriteBus

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "model"))
import blr_model as model  # noqa: E402
import blr_refs  # noqa: E402

warnings.filterwarnings("ignore", category=DeprecationWarning, module=r"cocotbext\..*")

CLOCK_NS = 10
NUM_BEAMS = 8

# Register offsets
ID = 0x000
CTRL = 0x004
STATUS = 0x008
FRAMES = 0x00C
DROPS = 0x010
OVERRUNS = 0x014
BUS_ERRORS = 0x018
GAPS = 0x01C
CLIP0 = 0x020
IRQ_STATUS = 0x040
IRQ_ENABLE = 0x044
CFG_MODE = 0x080
CFG_PERIODS = 0x084
CFG_POLY = 0x088
CFG_PHASE = 0x08C
WIN = 0x090
ECHO_K = 0x094
RING_BASE = 0x098
RING_STRIDE = 0x09C
DELAY0 = 0x0A0
RING_RD = 0x0C0
RING_WR = 0x0C4

CTRL_GO = 1 << 0
CTRL_COMMIT = 1 << 1
CTRL_DIAG = 1 << 2

ST_BUSY = 1 << 0
ST_CHECK = 1 << 1
ST_PENDING = 1 << 2
ST_REJECT = 1 << 3
ST_RUNNING = 1 << 4
ST_GAP = 1 << 5

IRQ_FRAME = 1 << 0
IRQ_BUS_ERROR = 1 << 1
IRQ_DROP = 1 << 2
IRQ_OVERRUN = 1 << 3
IRQ_REJECT = 1 << 4
IRQ_IDLE = 1 << 5
IRQ_GAP = 1 << 6
IRQ_ALL = 0x7F

# Polynomials of galois.primitive_poly(2, m), checked against galois by the tests
PRIMITIVE = {7: 0x83, 8: 0x11D, 9: 0x211, 10: 0x409, 11: 0x805, 12: 0x1053}


def min_periods(m, chip_div, win_len):
    # Shortest frame that the check accepts
    need = 8 * model.TRANSFORM_SLOT[m] + win_len
    period = ((1 << m) - 1) * chip_div
    return -(-need // period)


def small_config(m, chip_div=1, extra_periods=0, **kwargs):
    # A short frame at degree m with a window in the upper half of the lags
    n = (1 << m) - 1
    bg_lo = kwargs.pop("bg_lo", (n + 1) // 2)
    bg_hi = kwargs.pop("bg_hi", n - 1)
    periods = kwargs.pop("periods", None)
    if periods is None:
        periods = min_periods(m, chip_div, bg_hi - bg_lo + 1) + extra_periods
    return model.FrameConfig(
        m=m,
        chip_div=chip_div,
        periods=periods,
        poly=kwargs.pop("poly", PRIMITIVE[m]),
        bg_lo=bg_lo,
        bg_hi=bg_hi,
        **kwargs,
    )


def random_pauses(rng, probability):
    while True:
        yield rng.random() < probability


def junk_values(rng):
    # Data of a cycle without valid: random, often at either end of the range
    values = []
    for _ in range(NUM_BEAMS):
        pick = rng.random()
        values.append(0 if pick < 0.2 else model.ADC_MAX if pick < 0.4 else rng.getrandbits(12))
    return values


class DelayedResponses:
    """Stands in for the B channel source of the RAM model and holds every
    response for a random number of cycles, in order, without holding up
    the acceptance of later bursts."""

    def __init__(self, channel, rng):
        self.channel = channel
        self.rng = rng
        self.max_delay = 0
        self.queue = collections.deque()
        self.event = Event()
        self.task = cocotb.start_soon(self._run())

    def __getattr__(self, name):
        return getattr(self.channel, name)

    def clear(self):
        self.queue.clear()
        self.channel.clear()
        self.task.cancel()
        self.task = cocotb.start_soon(self._run())

    async def send(self, item):
        delay = self.rng.randint(0, self.max_delay) if self.max_delay else 0
        self.queue.append((item, get_sim_time("ns") + delay * CLOCK_NS))
        self.event.set()

    async def _run(self):
        while True:
            while not self.queue:
                self.event.clear()
                await self.event.wait()
            item, due = self.queue.popleft()
            now = get_sim_time("ns")
            if due > now:
                await Timer(due - now, "ns")
            await self.channel.send(item)


class RingMemory(AxiRamWrite):
    def __init__(self, bus, clock, reset, rng):
        super().__init__(bus, clock, reset, reset_active_level=False, size=2**32)
        self.b_channel = DelayedResponses(self.b_channel, rng)
        self.aw_channel.queue_occupancy_limit = 8
        self.w_channel.queue_occupancy_limit = 64
        # Byte ranges [start, end) whose writes are answered with SLVERR
        self.fail_ranges = []

    async def _write(self, address, data):
        for start, end in self.fail_ranges:
            if start <= address < end:
                raise ValueError(f"write to {address:#x} refused")
        self.write(address, data)


@dataclass
class Burst:
    addr: int
    beats: int
    aw_cycle: int
    data: list = field(default_factory=list)
    b_cycle: int = -1
    resp: int = -1


@dataclass
class Run:
    """One start from idle: the guard start is located on the emitter."""

    cfg: model.FrameConfig
    prev_period_len: int
    first_frame: int
    n0: int = None
    nframes: int = None
    end: int = None
    # (cycle of the commit response, configuration) for changes without a guard
    commits: list = field(default_factory=list)
    used: int = 0
    # Frame (relative to the run) -> the one configuration it must carry
    fixed: dict = field(default_factory=dict)

    @property
    def guard(self):
        return model.guard_periods(self.prev_period_len, self.cfg.period_len)

    def frame_start(self, rel):
        return self.n0 + self.guard * self.cfg.period_len + rel * self.cfg.frame_len

    def candidates(self, rel, margin):
        # Configurations that may apply to frame rel (the check finishes within N + 8 cycles)
        start = self.frame_start(rel)
        if rel in self.fixed:
            return [(self.used, self.fixed[rel])]
        if not self.commits:
            return [(0, self.cfg)]
        sure = 0
        last = 0
        for index, (sample, _) in enumerate(self.commits):
            if sample + self.cfg.n + 8 + margin <= start:
                sure = index
            if sample < start:
                last = index
        first = max(sure, self.used)
        return [(index, self.commits[index][1]) for index in range(first, last + 1)]


class Bench:
    def __init__(self, dut, seed=None, register_pauses=None):
        self.dut = dut
        self.log = logging.getLogger("cocotb.bench")
        self.log.setLevel(logging.INFO)
        self.seed = seed if seed is not None else int(os.environ.get("BLR_SEED", "1"))
        # Largest code degree of the build under test, set by the run rules of reduced builds
        self.m_max = int(os.environ.get("BLR_M_MAX", "12"))
        self.rng = random.Random(self.seed)
        self.np_rng = np.random.default_rng(self.seed)
        self.log.info("seed %d", self.seed)

        dut.i_rst_n.value = 0
        dut.i_adc_valid.value = 0
        dut.i_adc_data.value = 0
        Clock(dut.i_clk, CLOCK_NS, unit="ns").start()

        for name in ("s_axil", "m_axi"):
            logging.getLogger(f"cocotb.{dut._name}.{name}").setLevel(logging.WARNING)
        self.axil = AxiLiteMaster(AxiLiteBus.from_prefix(dut, "s_axil"), dut.i_clk, dut.i_rst_n,
                                  reset_active_level=False)
        self.ram = RingMemory(AxiWriteBus.from_prefix(dut, "m_axi"), dut.i_clk, dut.i_rst_n, self.rng)

        self.cycle = 0
        self.reset_left = 0
        self.in_reset = False
        self.gap_prob = 0.0
        self.errors = []
        self.scene = LoopbackScene()
        self.rcorr = True
        self.echo = True
        self.manual_axil = None
        self.manual_request = None
        self.manual_valid = {}
        self.axil_seen = []
        self._edge_task = None
        self._axil_checks = False
        self._clear_history()
        # Random BREADY and RREADY pauses on the register port, from BLR_REGISTER_PAUSES unless given
        if register_pauses is None:
            register_pauses = float(os.environ.get("BLR_REGISTER_PAUSES", "0"))
        self.set_register_pauses(register_pauses)
        cocotb.start_soon(self._cycle_loop())

    # Set up
    def _clear_history(self):
        # Everything below is indexed by the cycle since the reset was released
        self.n = 0
        self.emit = bytearray()
        self.irq = bytearray()
        self.adc = np.zeros((NUM_BEAMS, 1 << 16), dtype=np.int16)
        self.valid = np.zeros(1 << 16, dtype=np.uint8)
        self.gap_ranges = collections.deque()
        self._axil_last = None
        self.axil_counts = collections.Counter()
        self.bursts = []
        self.w_beats = collections.deque()
        self.w_burst = 0
        self.b_burst = 0
        self.runs = []
        self.ring_seen = 0
        self.ring_rd = 0
        self.frames_checked = []
        self.entry_cursor = {}
        self.go = 0
        self.diag = 0
        self.staged = model.FrameConfig()
        # After reset the previous period length is zero
        self.active_period_len = 0

    def start_watchdog(self, cycles):
        async def watchdog():
            await ClockCycles(self.dut.i_clk, cycles)
            raise AssertionError(f"watchdog: test still running after {cycles} cycles")

        return cocotb.start_soon(watchdog())

    def set_stalls(self, aw=0.0, w=0.0, b_delay=0):
        ram = self.ram
        for channel, probability in ((ram.aw_channel, aw), (ram.w_channel, w)):
            if probability:
                channel.set_pause_generator(random_pauses(self.rng, probability))
            else:
                # A stopped generator leaves its last value behind
                channel.clear_pause_generator()
                channel.pause = False
        ram.b_channel.max_delay = b_delay

    def set_register_pauses(self, probability):
        """Pause BREADY and RREADY of the register port at random, and check
        its responses every cycle while pauses are on."""
        self.register_pauses = probability
        for channel in (self.axil.write_if.b_channel, self.axil.read_if.r_channel):
            if probability:
                channel.set_pause_generator(random_pauses(self.rng, probability))
            else:
                channel.clear_pause_generator()
                channel.pause = False
        if probability:
            self.axil_checks = True
            self.log.info("register responses paused with probability %.2f", probability)

    def add_gap(self, first, length=1):
        """Hold i_adc_valid low in cycles first to first + length - 1."""
        assert first > self.n, f"gap at cycle {first} planned in cycle {self.n}, too late"
        ranges = sorted(list(self.gap_ranges) + [(first, first + length)])
        self.gap_ranges = collections.deque(ranges)

    async def reset(self, cycles=8):
        self.reset_left = cycles
        self.in_reset = True
        while self.in_reset:
            await FallingEdge(self.dut.i_clk)
        await RisingEdge(self.dut.i_clk)

    async def cycles(self, count):
        await ClockCycles(self.dut.i_clk, count)

    # Per-cycle driver and monitors, all on the falling edge
    async def _cycle_loop(self):
        dut = self.dut
        clk = dut.i_clk
        while True:
            await FallingEdge(clk)
            self.cycle += 1
            if self.reset_left:
                if int(dut.i_rst_n.value):
                    self._clear_history()
                else:
                    self._check_reset_outputs()
                dut.i_rst_n.value = 0
                dut.i_adc_valid.value = 0
                self.reset_left -= 1
                continue
            if not int(dut.i_rst_n.value):
                # Release: the next edge is the first with the reset high
                dut.i_rst_n.value = 1
                self.in_reset = False
                self._check_reset_outputs()
                if self.manual_request is not None:
                    self.manual_axil = "arm"
            else:
                self._monitor_axi()
                if self.manual_axil is not None:
                    self._drive_manual_axil()

            try:
                emit = int(dut.o_emit.value)
            except ValueError:
                self.error(f"o_emit unknown at cycle {self.cycle}")
                emit = 0
            if emit not in (0, 0xFF):
                self.error(f"o_emit bits differ ({emit:#04x}) at cycle {self.cycle}")

            # Every cycle counts: the emitter and the light do not pause in a gap
            n = self.n
            self.emit.append(1 if emit else 0)
            self.irq.append(int(dut.o_irq.value))
            if n == len(self.valid):
                self.adc = np.concatenate([self.adc, np.zeros_like(self.adc)], axis=1)
                self.valid = np.concatenate([self.valid, np.zeros_like(self.valid)])
            if emit and self.runs and self.runs[-1].n0 is None:
                self._locate_guard(self.runs[-1], n)
            ranges = self.gap_ranges
            while ranges and ranges[0][1] <= n:
                ranges.popleft()
            valid = not (ranges and ranges[0][0] <= n)
            if valid and self.gap_prob:
                valid = self.rng.random() >= self.gap_prob
            if valid:
                values, packed = self.scene.sample(n, self.emit)
            else:
                values = junk_values(self.rng)
                packed = sum(value << (12 * beam) for beam, value in enumerate(values))
            self.adc[:, n] = values
            self.valid[n] = int(valid)
            dut.i_adc_data.value = packed
            dut.i_adc_valid.value = int(valid)
            self.n = n + 1

    @property
    def axil_checks(self):
        return self._axil_checks

    @axil_checks.setter
    def axil_checks(self, value):
        # The checker wakes on every rising edge, so it starts only when asked for
        self._axil_checks = bool(value)
        if value and self._edge_task is None:
            self._edge_task = cocotb.start_soon(self._edge_loop())

    async def _edge_loop(self):
        # The register port is checked at the rising edge, which sees what that edge samples
        dut = self.dut
        while True:
            await RisingEdge(dut.i_clk)
            if self.axil_checks and not self.in_reset and int(dut.i_rst_n.value):
                self._monitor_axil()

    def _check_reset_outputs(self):
        dut = self.dut
        names = ("s_axil_awready", "s_axil_wready", "s_axil_arready", "s_axil_bvalid", "s_axil_rvalid",
                 "m_axi_awvalid", "m_axi_wvalid", "m_axi_bready", "o_emit", "o_irq")
        # Outputs are registered, so they leave their reset values only after the first edge
        for name in names:
            try:
                value = int(getattr(dut, name).value)
            except ValueError:
                value = None
            if value != 0:
                self.error(f"{name} is {value} during reset")

    def error(self, text):
        if len(self.errors) < 50:
            self.log.error(text)
        self.errors.append(text)

    def assert_no_errors(self):
        assert not self.errors, f"{len(self.errors)} monitor errors, first: {self.errors[0]}"

    def _monitor_axi(self):
        dut = self.dut
        if int(dut.m_axi_awvalid.value) and int(dut.m_axi_awready.value):
            addr = int(dut.m_axi_awaddr.value)
            length = int(dut.m_axi_awlen.value)
            checks = (
                ("awid", int(dut.m_axi_awid.value), 0),
                ("awsize", int(dut.m_axi_awsize.value), 3),
                ("awburst", int(dut.m_axi_awburst.value), 1),
                ("awcache", int(dut.m_axi_awcache.value), 3),
                ("awprot", int(dut.m_axi_awprot.value), 0),
                ("awlock", int(dut.m_axi_awlock.value), 0),
            )
            for name, seen, want in checks:
                if seen != want:
                    self.error(f"{name} {seen} (want {want}) on burst at {addr:#x}")
            if length > 15:
                self.error(f"burst of {length + 1} beats at {addr:#x}")
            if addr & 7:
                self.error(f"unaligned burst at {addr:#x}")
            if (addr & 0xFFF) + 8 * (length + 1) > 0x1000:
                self.error(f"burst at {addr:#x} of {length + 1} beats crosses 4 KiB")
            self.bursts.append(Burst(addr, length + 1, self.cycle))
            outstanding = len(self.bursts) - self.b_burst
            if outstanding > 32:
                self.error(f"{outstanding} bursts outstanding")
        if int(dut.m_axi_wvalid.value) and int(dut.m_axi_wready.value):
            if int(dut.m_axi_wstrb.value) != 0xFF:
                self.error(f"wstrb {int(dut.m_axi_wstrb.value):#x}")
            self.w_beats.append((int(dut.m_axi_wdata.value), int(dut.m_axi_wlast.value)))
        while self.w_beats and self.w_burst < len(self.bursts):
            burst = self.bursts[self.w_burst]
            data, last = self.w_beats.popleft()
            burst.data.append(data)
            if bool(last) != (len(burst.data) == burst.beats):
                self.error(f"wlast {last} on beat {len(burst.data)} of {burst.beats} at {burst.addr:#x}")
            if len(burst.data) == burst.beats:
                self.w_burst += 1
        if int(dut.m_axi_bvalid.value) and int(dut.m_axi_bready.value):
            if self.b_burst >= self.w_burst:
                self.error("write response before the burst's last data beat")
            else:
                burst = self.bursts[self.b_burst]
                burst.b_cycle = self.cycle
                burst.resp = int(dut.m_axi_bresp.value)
                self.b_burst += 1

    def _monitor_axil(self):
        # Register port: held responses stay stable, one response per accepted transfer
        dut = self.dut
        seen = {}
        for name in ("awvalid", "awready", "wvalid", "wready", "bvalid", "bready", "arvalid", "arready",
                     "rvalid", "rready"):
            seen[name] = int(getattr(dut, f"s_axil_{name}").value)
        if seen["bvalid"]:
            seen["bresp"] = int(dut.s_axil_bresp.value)
        if seen["rvalid"]:
            seen["rdata"] = int(dut.s_axil_rdata.value)
            seen["rresp"] = int(dut.s_axil_rresp.value)
        last = self._axil_last
        if last is not None:
            if last["bvalid"] and not last["bready"]:
                if not seen["bvalid"] or seen["bresp"] != last["bresp"]:
                    self.error(f"write response not held at edge {self.n - 1}")
            if last["rvalid"] and not last["rready"]:
                if not seen["rvalid"] or (seen["rdata"], seen["rresp"]) != (last["rdata"], last["rresp"]):
                    self.error(f"read response not held at edge {self.n - 1}: "
                               f"{last.get('rdata', 0):#x} then {seen.get('rdata', 0):#x}")
        counts = self.axil_counts
        for channel in ("aw", "w", "b", "ar", "r"):
            if seen[f"{channel}valid"] and seen[f"{channel}ready"]:
                counts[channel] += 1
        if seen["arvalid"] and seen["arready"] and seen["rvalid"] and not (seen["rready"]):
            self.error(f"read accepted at edge {self.n - 1} while a read response waits")
        if counts["b"] > min(counts["aw"], counts["w"]):
            self.error(f"write response at edge {self.n - 1} without an accepted write")
        if counts["r"] > counts["ar"]:
            self.error(f"read response at edge {self.n - 1} without an accepted read")
        self._axil_last = seen

    # Register access driven by hand in the first cycles after a reset
    def _drive_manual_axil(self):
        dut = self.dut
        seen = {"cycle": self.cycle}
        for name in ("awready", "wready", "arready", "bvalid", "rvalid"):
            seen[name] = int(getattr(dut, f"s_axil_{name}").value)
        if seen["bvalid"]:
            seen["bresp"] = int(dut.s_axil_bresp.value)
        if seen["rvalid"]:
            seen["rdata"] = int(dut.s_axil_rdata.value)
            seen["rresp"] = int(dut.s_axil_rresp.value)
        if self.manual_axil == "arm":
            addr, data, raddr = self.manual_request
            dut.s_axil_awaddr.value = addr
            dut.s_axil_awprot.value = 0
            dut.s_axil_wdata.value = data
            dut.s_axil_wstrb.value = 0xF
            dut.s_axil_araddr.value = raddr
            dut.s_axil_arprot.value = 0
            dut.s_axil_bready.value = 1
            dut.s_axil_rready.value = 1
            self.manual_valid = {"aw": 1, "w": 1, "ar": 1}
            for channel in self.manual_valid:
                getattr(dut, f"s_axil_{channel}valid").value = 1
            self.manual_axil = "hold"
        else:
            # A valid drops after the edge that saw its ready
            last = self.axil_seen[-1]
            for channel, valid in self.manual_valid.items():
                if valid and last[f"{channel}ready"]:
                    self.manual_valid[channel] = 0
                    seen[f"{channel}_done"] = last["cycle"]
                    getattr(dut, f"s_axil_{channel}valid").value = 0
            if len(self.axil_seen) > 16:
                for channel in self.manual_valid:
                    getattr(dut, f"s_axil_{channel}valid").value = 0
                self.manual_axil = None
                self.manual_request = None
                self.axil.write_if.b_channel.clear()
                self.axil.read_if.r_channel.clear()
        self.axil_seen.append(seen)

    # Emitter
    def _locate_guard(self, run, n):
        bits = model.emitter_chip_bits(run.cfg, run.cfg.n)
        first = bits.index(1)
        run.n0 = n - first * run.cfg.chip_div
        self.log.info("guard starts at cycle %d (first one at %d)", run.n0, n)
        self.scene.guard_found(run)

    def expected_emitter(self, run, frames):
        return model.emitter_samples(run.cfg, run.prev_period_len, frames)

    def check_emitter(self, run, upto=None, stopped=False, cut=None):
        """Compare the emitter from the guard start with the code and the
        frame timing, and check it low before and after the run."""
        assert run.n0 is not None, "the emitter never went high after the start"
        cfg = run.cfg
        upto = self.n if upto is None else min(upto, self.n)
        frames_seen = max(0, -(-(upto - run.frame_start(0)) // cfg.frame_len))
        if stopped:
            frames_seen = run.nframes
        expected = self.expected_emitter(run, frames_seen)
        end = run.n0 + len(expected)
        if cut is not None:
            # Stopped at once: the emitter follows the code up to its last one, before the cut
            ones = np.flatnonzero(np.frombuffer(bytes(self.emit[run.n0:upto]), dtype=np.uint8))
            end = run.n0 + int(ones[-1]) + 1 if len(ones) else run.n0
            assert end <= cut, f"emitter still high at cycle {end - 1}, after the stop at {cut}"
        span = min(end, upto) - run.n0
        seen = np.frombuffer(bytes(self.emit[run.n0:run.n0 + span]), dtype=np.uint8)
        want = np.asarray(expected[:span], dtype=np.uint8)
        bad = np.flatnonzero(seen != want)
        assert len(bad) == 0, (f"emitter differs from the code at cycle {run.n0 + int(bad[0])} "
                               f"(guard start {run.n0}), seen {int(seen[bad[0]])}")
        if stopped:
            assert end <= upto, f"idle before the emitter finished its last frame (cycle {upto}, end {end})"
            run.end = end
            after = np.frombuffer(bytes(self.emit[end:upto]), dtype=np.uint8)
            assert not after.any(), f"emitter high at cycle {end + int(np.flatnonzero(after)[0])} after the stop"
        index = self.runs.index(run)
        before_start = self.runs[index - 1].end if index > 0 and self.runs[index - 1].end is not None else 0
        idle = np.frombuffer(bytes(self.emit[before_start:run.n0]), dtype=np.uint8)
        assert not idle.any(), "emitter high while idle"

        # Code period against galois, independent of the model and the design
        period = cfg.period_len
        first_frame = run.frame_start(0)
        if not cfg.diag and first_frame + period <= upto and (not stopped or run.nframes):
            chips = list(self.emit[first_frame:first_frame + period:cfg.chip_div])
            blr_refs.check_code_period(chips, cfg.m, cfg.poly, cfg.phase)
        return span

    def frame_outcomes(self, run, frames=None):
        """Model outcome of the frames that run timed: complete or not, clip counts."""
        count = run.nframes if frames is None else frames
        items = [(run.first_frame + rel, run.frame_start(rel), run.fixed.get(rel, run.cfg)) for rel in range(count)]
        return model.frame_outcomes(items, self.adc[:, :self.n], self.valid[:self.n])

    def finish_run(self, run):
        # Frames timed, from the last emitter one of the run
        cfg = run.cfg
        tail = np.frombuffer(bytes(self.emit[run.n0:self.n]), dtype=np.uint8)
        ones = np.flatnonzero(tail)
        last = run.n0 + int(ones[-1]) if len(ones) else run.n0
        run.nframes = max(0, -(-(last + 1 - run.frame_start(0)) // cfg.frame_len))
        self.log.info("run from cycle %d timed %d frames", run.n0, run.nframes)
        return run.nframes

    # Registers
    async def read(self, addr):
        resp = await self.axil.read(addr, 4)
        assert int(resp.resp) == 0, f"read of {addr:#05x} answered {int(resp.resp)}"
        return int.from_bytes(resp.data, "little")

    async def write(self, addr, value):
        resp = await self.axil.write(addr, (value & 0xFFFFFFFF).to_bytes(4, "little"))
        assert int(resp.resp) == 0, f"write of {addr:#05x} answered {int(resp.resp)}"

    async def write_bytes(self, addr, data):
        resp = await self.axil.write(addr, bytes(data))
        assert int(resp.resp) == 0, f"write of {addr:#05x} answered {int(resp.resp)}"

    async def write_config(self, cfg):
        await self.write(CFG_MODE, (cfg.m & 0xF) | ((cfg.chip_div & 0xF) << 8))
        await self.write(CFG_PERIODS, cfg.periods)
        await self.write(CFG_POLY, cfg.poly)
        await self.write(CFG_PHASE, cfg.phase)
        await self.write(WIN, (cfg.bg_lo & 0xFFF) | ((cfg.bg_hi & 0xFFF) << 16))
        await self.write(ECHO_K, cfg.echo_k)
        await self.write(RING_BASE, cfg.ring_base)
        await self.write(RING_STRIDE, cfg.ring_stride)
        for beam in range(NUM_BEAMS):
            await self.write(DELAY0 + 4 * beam, cfg.delay[beam])
        self.diag = int(bool(cfg.diag))
        await self.write(CTRL, self.go | (self.diag << 2))
        self.staged = replace(cfg, delay=list(cfg.delay))

    async def write_ctrl(self, go=None, commit=False):
        if go is not None:
            self.go = int(go)
        await self.write(CTRL, self.go | (CTRL_COMMIT if commit else 0) | (self.diag << 2))

    async def wait_check(self, limit=20000):
        for _ in range(limit):
            status = await self.read(STATUS)
            ctrl = await self.read(CTRL)
            if not status & ST_CHECK and not ctrl & CTRL_COMMIT:
                return status
        raise AssertionError("configuration check never finished")

    async def read_id_options(self):
        ident = await self.read(ID)
        self.echo = bool(ident & 1)
        self.rcorr = bool(ident & 2)
        return ident

    async def start(self, cfg, prev_period_len=None):
        """Stage cfg and set GO from idle."""
        await self.write_config(cfg)
        if prev_period_len is None:
            prev_period_len = self.active_period_len
        first = sum(run.nframes for run in self.runs if run.nframes is not None)
        run = Run(cfg=replace(cfg, delay=list(cfg.delay)), prev_period_len=prev_period_len, first_frame=first)
        self.runs.append(run)
        await self.write_ctrl(go=1)
        self.active_period_len = cfg.period_len
        return run

    async def stop(self, wait_idle=True, limit=400000):
        # Clear a stale IDLE first, so the wait sees this stop
        await self.write(IRQ_STATUS, IRQ_IDLE)
        await self.write_ctrl(go=0)
        if wait_idle:
            await self.wait_irq_bit(IRQ_IDLE, limit)
            status = await self.read(STATUS)
            assert not status & (ST_BUSY | ST_RUNNING), f"STATUS {status:#x} with IDLE set"
            assert not int(self.dut.o_emit.value), "emitter high with IDLE set"

    async def wait_irq_bit(self, bit, limit=400000):
        start = self.cycle
        while not (await self.read(IRQ_STATUS)) & bit:
            await self.cycles(16)
            assert self.cycle - start < limit, f"IRQ_STATUS bit {bit:#x} never set"

    async def wait_irq_pin(self, limit=400000):
        start = self.cycle
        while not int(self.dut.o_irq.value):
            await RisingEdge(self.dut.i_clk)
            assert self.cycle - start < limit, "o_irq never rose"

    # Records
    def _refused_words(self, base):
        # Words of this entry's data bursts that the memory answered with an error
        cursor = self.entry_cursor.get(base, 0)
        refused = set()
        for burst in self.bursts[cursor:]:
            if base < burst.addr < base + model.ENTRY_BYTES and burst.resp not in (0, -1):
                refused.update(burst.addr - base + 8 * beat for beat in range(burst.beats))
        return refused

    def expected_record(self, cfg, frame_start, frame_num, error=False):
        assert frame_start + max(cfg.delay) + cfg.frame_len <= self.n, (
            f"entry of frame {frame_num} arrived before its samples were driven")
        assert model.frame_complete(cfg, frame_start, self.valid), (
            f"frame {frame_num} was written, but its windows hold cycles without valid: "
            f"{[gaps[:3] for gaps in model.gap_cycles(cfg, frame_start, self.valid)]}")
        samples = model.frame_samples_from_stream(cfg, self.adc, frame_start)
        clips = model.clip_counts(cfg, samples, "frame")
        if cfg.diag:
            beams = model.diag_capture(cfg, samples, "frame")
            return model.frame_record(cfg, beams, clips, frame_num, error), None, None, clips
        x = model.chip_sums(cfg, samples, "frame")
        beams = model.model_frame(cfg, x, self.rcorr, self.echo)
        return model.frame_record(cfg, beams, clips, frame_num, error), x, beams, clips

    def read_entry(self, cfg, index):
        base = model.entry_address(cfg, index)
        return base, bytes(self.ram.read(base, model.ENTRY_BYTES))

    def run_for_frame(self, frame_num):
        for run in reversed(self.runs):
            if run.n0 is not None and frame_num >= run.first_frame:
                return run
        raise AssertionError(f"frame {frame_num} belongs to no run")

    async def check_new_entries(self, margin=24):
        wr = await self.read(RING_WR)
        checked = []
        while self.ring_seen != wr:
            checked.append(self.check_entry(self.ring_seen, margin))
            self.ring_seen = (self.ring_seen + 1) % 32
        return checked

    def check_entry(self, index, margin=24):
        """Compare every word of ring entry index with the model."""
        run = self.runs[-1]
        base, raw = self.read_entry(run.cfg, index)

        def word(offset):
            return int.from_bytes(raw[offset:offset + 8], "little")

        desc = model.decode_descriptor(word(0), word(8))
        assert desc["valid"] == 1, f"entry {index} counted in RING_WR without VALID"
        frame_num = desc["frame_num"]
        run = self.run_for_frame(frame_num)
        rel = frame_num - run.first_frame
        if self.frames_checked:
            assert frame_num > self.frames_checked[-1][0], (
                f"frame {frame_num} in entry {index} after frame {self.frames_checked[-1][0]}")
        start = run.frame_start(rel)
        refused = self._refused_words(base)
        error = bool(refused)
        mismatch = None
        for used, cfg in run.candidates(rel, margin):
            record, x, beams, clips = self.expected_record(cfg, start, frame_num, error)
            diffs = [(offset, word(offset), want) for offset, want in record.items()
                     if word(offset) != want and offset not in refused]
            if not diffs:
                run.used = used
                break
            if mismatch is None:
                mismatch = (cfg, diffs)
        else:
            cfg, diffs = mismatch
            self.dump_failure(f"entry{index}_frame{frame_num}", cfg, start, frame_num, raw)
            lines = [f"  +{offset:#07x}: seen {seen:#018x} want {want:#018x}" for offset, seen, want in diffs[:12]]
            raise AssertionError(f"entry {index} (frame {frame_num}) differs from the model in "
                                 f"{len(diffs)} words:\n" + "\n".join(lines))
        assert bool(desc["error"]) == bool(refused), f"entry {index}: ERROR {desc['error']} with {len(refused)} refused words"
        self._check_write_order(base, record, index, bool(refused))
        if x is not None:
            blr_refs.check_float_reference(record, x, cfg, self.rcorr)
        self.frames_checked.append((frame_num, index, cfg))
        self.log.info("entry %d frame %d matches the model (%d words)", index, frame_num, len(record))
        return frame_num, cfg, record, beams, clips

    def dump_failure(self, name, cfg, frame_start, frame_num, raw):
        # Keep what a failing entry was checked against, for offline analysis
        path = os.path.abspath(f"fail_{name}.npz")
        np.savez_compressed(path, adc=self.adc[:, :self.n], valid=self.valid[:self.n], emit=np.frombuffer(bytes(self.emit), dtype=np.uint8),
                            entry=np.frombuffer(raw, dtype=np.uint8), frame_start=frame_start, frame_num=frame_num,
                            cfg=repr(cfg), runs=repr(self.runs))
        self.log.error("failing entry saved in %s", path)

    def _check_write_order(self, base, record, index, errors=False):
        # Bursts of this entry since the last check: invalidate, data, final descriptor
        end = base + model.ENTRY_BYTES
        cursor = self.entry_cursor.get(base, 0)
        mine = [burst for burst in self.bursts[cursor:] if base <= burst.addr < end]
        assert mine, f"no bursts seen for entry {index}"
        first, last = mine[0], mine[-1]
        assert first.addr == base and first.data and not (first.data[0] >> 32) & 1, (
            f"entry {index} does not start with an invalidating descriptor")
        assert last.addr == base and (last.data[0] >> 32) & 1, f"entry {index} does not end with the final descriptor"
        written = {}
        for burst in mine[1:-1]:
            assert burst.addr != base, f"entry {index} has a descriptor write between its data"
            assert burst.aw_cycle > first.b_cycle >= 0, (
                f"data burst at {burst.addr:#x} issued before the invalidating descriptor's response")
            assert 0 <= burst.b_cycle < last.aw_cycle, (
                f"final descriptor of entry {index} issued before the response of {burst.addr:#x}")
            for beat, data in enumerate(burst.data):
                offset = burst.addr - base + 8 * beat
                assert offset not in written, f"word +{offset:#x} of entry {index} written twice"
                written[offset] = data
        for burst in mine:
            assert burst.resp == 0 or errors, f"burst at {burst.addr:#x} answered {burst.resp}"
        want = set(record) - {0, 8}
        stray = sorted(set(written) - want)
        missing = sorted(want - set(written))
        assert not stray, f"entry {index} has words outside the record, first +{stray[0]:#x}"
        assert not missing, f"entry {index} misses words, first +{missing[0]:#x}"
        self.entry_cursor[base] = cursor + self.bursts[cursor:].index(last) + 1

    async def free_entries(self):
        # Software consumed everything up to RING_WR
        self.ring_rd = self.ring_seen
        await self.write(RING_RD, self.ring_rd)


class LoopbackScene:
    """Returns the observed emitter the way light does: per beam a
    background plus echoes A x e(n - delay) and optional noise."""

    def __init__(self, background=None, echoes=None, noise=0, rng=None):
        self.background = background or [0] * NUM_BEAMS
        self.echoes = echoes or [[] for _ in range(NUM_BEAMS)]
        self.noise = noise
        self.rng = rng or random.Random(0)

    def guard_found(self, run):
        pass

    def noise_sample(self):
        return self.rng.randint(-self.noise, self.noise) if self.noise else 0

    def sample(self, n, emit):
        values = []
        packed = 0
        for beam in range(NUM_BEAMS):
            value = self.background[beam]
            for delay, amplitude in self.echoes[beam]:
                if n >= delay and emit[n - delay]:
                    value += amplitude
            value += self.noise_sample()
            value = min(max(value, 0), model.ADC_MAX)
            values.append(value)
            packed |= value << (12 * beam)
        return values, packed


class PeriodicScene:
    """Dense random scene: per beam one period of N x D samples aligned to
    the emitter's chip 0 plus DELAY[b], repeated from the guard start."""

    def __init__(self, waves, delay, idle=0):
        self.waves = [np.asarray(wave, dtype=np.int64) for wave in waves]
        self.delay = list(delay)
        self.period = len(self.waves[0])
        self.idle = idle
        self.n0 = None
        rows = np.zeros((self.period, NUM_BEAMS), dtype=np.int64)
        for beam in range(NUM_BEAMS):
            rows[:, beam] = np.roll(self.waves[beam], self.delay[beam])
        self.rows = [list(map(int, row)) for row in rows]
        self.packed = [sum(value << (12 * beam) for beam, value in enumerate(row)) for row in self.rows]
        self.idle_row = [idle] * NUM_BEAMS
        self.idle_packed = sum(idle << (12 * beam) for beam in range(NUM_BEAMS))

    def guard_found(self, run):
        self.n0 = run.n0

    def sample(self, n, emit):
        if self.n0 is None:
            return self.idle_row, self.idle_packed
        phase = (n - self.n0) % self.period
        return self.rows[phase], self.packed[phase]
