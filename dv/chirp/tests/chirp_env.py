# Chirped ranging engine environment

import collections
import copy
import logging
import math
import os
import random
import sys
import warnings
from dataclasses import dataclass, field

import numpy as np

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, Event, FallingEdge, ReadOnly, RisingEdge, Timer
from cocotb.utils import get_sim_time
from cocotbext.axi import AxiLiteBus, AxiLiteMaster, AxiResp, AxiWriteBus
from cocotbext.axi.axi_ram import AxiRamWrite

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "model"))
sys.path.insert(0, HERE)
import chirp_model as cm  # noqa: E402
from chirp_scene import Scene, Transmit, blackman_harris, sweep_len  # noqa: E402,F401

warnings.filterwarnings("ignore", category=DeprecationWarning, module=r"cocotbext\..*")

CLOCK_NS = 2
MASK32 = (1 << 32) - 1

# Registers
ID = 0x000
CTRL = 0x004
STATUS = 0x008
FRAMES = 0x00C
DROPS = 0x010
OVERRUNS = 0x014
GAPS = 0x018
BUS_ERRORS = 0x01C
CLIPS = 0x020
IRQ_STATUS = 0x040
IRQ_ENABLE = 0x044
SWEEP = 0x080
SKIP = 0x084
F0 = 0x088
RATE = 0x08C
WIN = 0x090
ECHO_K = 0x094
RING_BASE = 0x098
RING_STRIDE = 0x09C
RING_RD = 0x0C0
RING_WR = 0x0C4
DELAY = 0x100
FIR = 0x140
WIN_TABLE = 0x4000
COUNTERS = (FRAMES, DROPS, OVERRUNS, GAPS, BUS_ERRORS, CLIPS)

CTRL_GO = 1 << 0
CTRL_COMMIT = 1 << 1
CTRL_WIN_EN = 1 << 2

ST_BUSY = 1 << 0
ST_CHECK = 1 << 1
ST_PENDING = 1 << 2
ST_REJECT = 1 << 3
ST_RUNNING = 1 << 4

IRQ_FRAME = 1 << 0
IRQ_BUS_ERROR = 1 << 1
IRQ_DROP = 1 << 2
IRQ_OVERRUN = 1 << 3
IRQ_GAP = 1 << 4
IRQ_REJECT = 1 << 5
IRQ_IDLE = 1 << 6
IRQ_ALL = 0x7F

# The check ends within 64 cycles of the snapshot, the first strobe within 40 of that
CHECK_CYCLES = 64
START_CYCLES = 40
JUNK = 0xA5

# Player and capture depths of the testbench top
PLAY_DEPTH = int(os.environ.get("CHIRP_PLAY_DEPTH", "262144"))
PLAY_CHUNK = 32768
REC_DEPTH = 131072
PLAY_FILE = "chirp_play.hex"
REC_FILE = "chirp_dac.hex"


def config_writes(cfg):
    """Register writes of every staged field of a configuration (CTRL.WIN_EN apart)."""
    writes = [
        (SWEEP, (cfg.log_n & 0xF) | ((cfg.log_r & 0x7) << 8) | ((cfg.sweeps & 0x1FF) << 16)),
        (SKIP, cfg.skip & 0xFFF),
        (F0, cfg.f0 & MASK32),
        (RATE, cfg.rate & MASK32),
        (WIN, (cfg.bg_lo & 0xFFF) | ((cfg.bg_hi & 0xFFF) << 16)),
        (ECHO_K, cfg.echo_k & 0xFF),
        (RING_BASE, (cfg.ring_base << 12) & MASK32),
        (RING_STRIDE, (cfg.ring_stride << 12) & MASK32),
    ]
    for c in range(8):
        writes.append((DELAY + 4 * c, cfg.delay[c] & 0x3F))
    for i in range(16):
        writes.append((FIR + 4 * i, cfg.fir[i] & 0x3FFFF))
    return writes


def small_config(channels, log_n=8, log_r=3, **kwargs):
    """A configuration that passes the check, with a ring at 16 MiB."""
    cfg = cm.ChirpConfig()
    cfg.log_n = log_n
    cfg.log_r = log_r
    cfg.skip = kwargs.pop("skip", 32)
    cfg.f0 = kwargs.pop("f0", 1 << 28)
    n = 1 << log_n
    length = (cfg.skip + n) << (log_r + 1)
    # A chirp over most of the allowed band unless a rate is given
    cfg.rate = kwargs.pop("rate", max(1, ((6 << 28) // (length - 1)) & ~0xFF))
    cfg.bg_lo = kwargs.pop("bg_lo", n // 2 - n // 8)
    cfg.bg_hi = kwargs.pop("bg_hi", n // 2 - 2)
    cfg.ring_base = kwargs.pop("ring_base", 0x1000)
    entry = cm.entry_bytes(channels, log_n)
    cfg.ring_stride = kwargs.pop("ring_stride", (entry + 0xFFF) >> 12)
    for key, value in kwargs.items():
        assert hasattr(cfg, key), f"no configuration field {key}"
        setattr(cfg, key, copy.deepcopy(value))
    return cfg


def describe(cfg):
    return (f"N {cfg.n}, R {cfg.r}, S {cfg.sweeps}, SKIP {cfg.skip}, F0 {cfg.f0:#x}, RATE {cfg.rate}, "
            f"WIN_EN {cfg.win_en}, BG {cfg.bg_lo}-{cfg.bg_hi}, K {cfg.echo_k}, DELAY {cfg.delay[:4]}")


def random_pauses(rng, probability):
    while True:
        yield rng.random() < probability


class DelayedResponses:
    """Holds every write response of the memory model for a random number of
    cycles, in order, without holding up later bursts."""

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

    def _transaction_obj(self):
        return self.channel._transaction_obj()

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


@dataclass
class Burst:
    seq: int
    addr: int
    beats: int
    aw_time: float
    first_word: int = 0
    resp: int = 0
    b_time: float = None


class ChirpMemory(AxiRamWrite):
    """System memory on the block's AXI4 write port. Logs every burst with the
    time of its address handshake and of its response, answers SLVERR in the
    fail ranges, and is reset with the block."""

    def __init__(self, bus, clock, reset, rng):
        self.bursts = []
        self.b_sent = 0
        super().__init__(bus, clock, reset, reset_active_level=False, size=2**32)
        self.b_channel = DelayedResponses(self.b_channel, rng)
        self.aw_channel.queue_occupancy_limit = 8
        self.w_channel.queue_occupancy_limit = 64
        self.fail_ranges = []
        self.aw_times = collections.deque()
        sample = self.aw_channel.bus.sample

        def stamped_sample(obj):
            sample(obj)
            self.aw_times.append(get_sim_time("ns"))

        self.aw_channel.bus.sample = stamped_sample
        drive = self.b_channel.channel.bus.drive

        def stamped_drive(obj):
            drive(obj)
            if self.b_sent < len(self.bursts):
                self.bursts[self.b_sent].b_time = get_sim_time("ns")
            self.b_sent += 1

        self.b_channel.channel.bus.drive = stamped_drive

    def _handle_reset(self, state):
        super()._handle_reset(state)
        if state:
            if hasattr(self.b_channel, "queue"):
                self.b_channel.clear()
            self.bursts = []
            self.b_sent = 0
            if hasattr(self, "aw_times"):
                self.aw_times.clear()

    async def _process_write(self):
        while True:
            aw = await self.aw_channel.recv()
            addr = int(aw.awaddr)
            length = int(aw.awlen) + 1
            stamp = self.aw_times.popleft() if self.aw_times else get_sim_time("ns")
            burst = Burst(len(self.bursts), addr, length, stamp)
            self.bursts.append(burst)
            failed = any(lo <= addr + 8 * i < hi for lo, hi in self.fail_ranges for i in range(length))
            for beat in range(length):
                w = await self.w_channel.recv()
                data = int(w.wdata)
                if beat == 0:
                    burst.first_word = data
                if int(w.wlast) != (beat == length - 1):
                    raise AssertionError(f"burst at {addr:#x}: WLAST {int(w.wlast)} on beat {beat} of {length}")
                if not failed:
                    self.write(addr + 8 * beat, data.to_bytes(8, "little"))
            burst.resp = 2 if failed else 0
            b = self.b_channel._transaction_obj()
            b.bid = int(aw.awid)
            b.bresp = AxiResp.SLVERR if failed else AxiResp.OKAY
            await self.b_channel.send(b)


@dataclass
class PlannedFrame:
    index: int
    cfg: cm.ChirpConfig
    start: int
    number: int = None
    s0: int = None
    result: object = None
    fate: str = None
    entry_seen: bool = False

    @property
    def end(self):
        return self.start + self.cfg.frame_len


class RunPlan:
    """Frames of one start from idle, their sweeps by player index, the scene
    and its samples."""

    def __init__(self, cfgs, scene, stop=True):
        self.frames = []
        self.transmit = Transmit()
        start = 0
        for index, cfg in enumerate(cfgs):
            frame = PlannedFrame(index, cfg, start)
            self.frames.append(frame)
            for sweep in range(cfg.sweeps):
                self.transmit.add(start + sweep * cfg.sweep_len, cfg.sweep_len, cfg.f0, cfg.rate)
            start += cfg.frame_len
        self.stop = stop
        self.scene = scene
        self.sweep_starts = [s[0] for s in self.transmit.sweeps]
        self.first_sweep = {frame.start: frame for frame in self.frames}
        # Samples up to the end of the frames and a tail for the drain
        self.count = start + 8192
        codes, valid = scene.samples(self.transmit, 0, self.count)
        self.codes = codes
        self.valid = valid
        self.play_start = None
        self.next_sweep = 0
        self.truncated = None
        self.trace = None

    def adc_trace(self):
        if self.trace is None:
            self.trace = cm.AdcTrace(self.play_start, self.valid.tolist(),
                                     [self.codes[:, c].tolist() for c in range(self.codes.shape[1])])
        return self.trace


def play_lines(codes, valid):
    """Hex lines of the player memory: valid, then the channels from the last down."""
    channels = codes.shape[1]
    digits = np.char.mod("%03x", codes[:, ::-1].astype(np.int64))
    lines = np.char.add(np.char.mod("%x", valid.astype(np.int64)), digits[:, 0])
    for c in range(1, channels):
        lines = np.char.add(lines, digits[:, c])
    return lines


class ChirpBench:
    def __init__(self, dut, seed=None):
        self.dut = dut
        self.log = logging.getLogger("cocotb.chirp")
        self.log.setLevel(logging.INFO)
        self.seed = seed if seed is not None else int(os.environ.get("CHIRP_SEED", "1"))
        self.rng = random.Random(self.seed)
        self.log.info("seed %d", self.seed)
        self.channels = int(dut.o_channels.value)
        self.n_max = int(dut.o_n_max.value)
        self.log.info("%d channels, N_MAX %d", self.channels, self.n_max)

        dut.i_rst_n.value = 0
        dut.i_play_arm.value = 0
        dut.i_play_load.value = 0
        dut.i_play_lo.value = 0
        dut.i_play_hi.value = 0
        dut.i_idle_valid.value = 1
        dut.i_idle_data.value = self._pack_codes([cm.ADC_MID] * self.channels)
        dut.i_rec_dump.value = 0
        dut.i_aw_stall.value = 0
        dut.i_w_stall.value = 0
        Clock(dut.i_clk, CLOCK_NS, unit="ns").start()

        for name in ("s_axil", "m_axi"):
            logging.getLogger(f"cocotb.{dut._name}.{name}").setLevel(logging.WARNING)
        self.axil = AxiLiteMaster(AxiLiteBus.from_prefix(dut, "s_axil"), dut.i_clk, dut.i_rst_n,
                                  reset_active_level=False)
        self.ram = ChirpMemory(AxiWriteBus.from_prefix(dut, "m_axi"), dut.i_clk, dut.i_rst_n, self.rng)

        self.errors = []
        self.win_table = [cm.WIN_ONE] * self.n_max
        self.auto_consume = True
        self.expect_drops = False
        self.expect_overruns = False
        self.poll_cycles = 512
        self._monitors = []
        self._clear_history()

    # Bookkeeping that a reset clears
    def _clear_history(self):
        self.staged = cm.ChirpConfig()
        self.pending = None
        self.active = cm.ChirpConfig()
        self.frames_started = 0
        self.frames = {}
        self.runs = []
        self.ring_rd = 0
        self.entries = []
        self.entry_slots = {}
        self.irq_count = 0
        self.strobes = []
        self.tx_edges = []
        self.last_chain_frame = -1
        self.frame_event = Event()
        self.strobe_event = Event()
        self.checked_bursts = 0
        self.fail_entry_frames = set()

    def error(self, text):
        if len(self.errors) < 50:
            self.log.error(text)
        self.errors.append(text)

    def assert_no_errors(self):
        assert not self.errors, f"{len(self.errors)} errors, first: {self.errors[0]}"

    def _pack_codes(self, codes):
        value = 0
        for c, code in enumerate(codes):
            value |= (int(code) & 0xFFF) << (12 * c)
        return value

    # Time
    def cycle(self):
        return int(self.dut.o_cycle.value)

    def now_cycles(self):
        return get_sim_time("ns") / CLOCK_NS

    async def cycles(self, count):
        await ClockCycles(self.dut.i_clk, count)

    def start_watchdog(self, cycles):
        async def watchdog():
            await ClockCycles(self.dut.i_clk, cycles)
            raise AssertionError(f"watchdog: test still running after {cycles} cycles")

        return cocotb.start_soon(watchdog())

    # Reset and stalls
    async def reset(self, cycles=8, access=None):
        """Reset the block and the memory model together. access = (write
        address, data, read address) is driven by hand in the first cycle
        after the reset, and its handshakes and responses are returned."""
        dut = self.dut
        await FallingEdge(dut.i_clk)
        dut.i_rst_n.value = 0
        dut.i_play_arm.value = 0
        self._clear_history()
        await ClockCycles(dut.i_clk, cycles)
        await FallingEdge(dut.i_clk)
        seen = None
        if access is not None:
            waddr, wdata, raddr = access
            dut.s_axil_awaddr.value = waddr
            dut.s_axil_wdata.value = wdata
            dut.s_axil_wstrb.value = 0xF
            dut.s_axil_awprot.value = 0
            dut.s_axil_arprot.value = 0
            dut.s_axil_araddr.value = raddr
            dut.s_axil_awvalid.value = 1
            dut.s_axil_wvalid.value = 1
            dut.s_axil_arvalid.value = 1
            dut.s_axil_bready.value = 1
            dut.s_axil_rready.value = 1
        dut.i_rst_n.value = 1
        first = self.cycle()
        if access is not None:
            seen = await self._hand_access(first)
        self.log.info("reset released in cycle %d", first)
        return seen

    async def _hand_access(self, first):
        # Sample mid-cycle after the writes settle; a channel is dropped in the cycle after its handshake
        dut = self.dut
        st = {}
        done = []
        for _ in range(40):
            await ReadOnly()
            cycle = int(dut.o_cycle.value)
            for channel in ("aw", "w", "ar"):
                if channel not in st and int(getattr(dut, f"s_axil_{channel}valid").value) and \
                        int(getattr(dut, f"s_axil_{channel}ready").value):
                    st[channel] = cycle - first
                    done.append(channel)
            if "b" not in st and int(dut.s_axil_bvalid.value):
                st["b"] = (cycle - first, int(dut.s_axil_bresp.value))
            if "r" not in st and int(dut.s_axil_rvalid.value):
                st["r"] = (cycle - first, int(dut.s_axil_rdata.value), int(dut.s_axil_rresp.value))
            await FallingEdge(dut.i_clk)
            for channel in done:
                getattr(dut, f"s_axil_{channel}valid").value = 0
            if all(k in st for k in ("aw", "w", "ar", "b", "r")):
                break
        for channel in ("aw", "w", "ar"):
            getattr(dut, f"s_axil_{channel}valid").value = 0
        await RisingEdge(dut.i_clk)
        self.axil.write_if.b_channel.clear()
        self.axil.read_if.r_channel.clear()
        return st

    def set_stalls(self, aw=0.0, w=0.0, b_delay=0):
        self.dut.i_aw_stall.value = min(255, int(round(aw * 256)))
        self.dut.i_w_stall.value = min(255, int(round(w * 256)))
        self.ram.b_channel.max_delay = b_delay

    # Registers
    async def write(self, addr, value, strb=0xF):
        if strb == 0xF:
            resp = await self.axil.write(addr, int(value & MASK32).to_bytes(4, "little"))
        else:
            resp = await self._write_strobed(addr, value, strb)
        return resp if isinstance(resp, int) else int(resp.resp)

    async def write_raw(self, addr, value, strb):
        """One write driven by hand with any strobes, zero included; returns BRESP."""
        dut = self.dut
        await self.axil.wait()
        await FallingEdge(dut.i_clk)
        dut.s_axil_awaddr.value = addr
        dut.s_axil_awprot.value = 0
        dut.s_axil_wdata.value = value & MASK32
        dut.s_axil_wstrb.value = strb
        dut.s_axil_awvalid.value = 1
        dut.s_axil_wvalid.value = 1
        pending = {"aw", "w"}
        resp = None
        for _ in range(64):
            await ReadOnly()
            done = [ch for ch in pending if int(getattr(dut, f"s_axil_{ch}ready").value)]
            if int(dut.s_axil_bvalid.value) and int(dut.s_axil_bready.value):
                resp = int(dut.s_axil_bresp.value)
            await FallingEdge(dut.i_clk)
            for ch in done:
                getattr(dut, f"s_axil_{ch}valid").value = 0
                pending.discard(ch)
            if resp is not None:
                break
        await RisingEdge(dut.i_clk)
        self.axil.write_if.b_channel.clear()
        assert resp is not None, f"no response to the write of {addr:#x}"
        return resp

    async def _write_strobed(self, addr, value, strb):
        # cocotbext writes bytes: select the strobed bytes as separate accesses
        data = int(value & MASK32).to_bytes(4, "little")
        last = None
        lanes = [i for i in range(4) if strb >> i & 1]
        if not lanes:
            return await self.write_raw(addr, value, 0)
        lo, hi = lanes[0], lanes[-1]
        assert lanes == list(range(lo, hi + 1)), "strobes must be contiguous"
        last = await self.axil.write(addr + lo, data[lo:hi + 1])
        return last

    async def write_ok(self, addr, value):
        resp = await self.write(addr, value)
        assert resp == 0, f"write of {value:#x} to {addr:#x} answered {resp}"

    async def read(self, addr):
        resp = await self.axil.read(addr, 4)
        assert int(resp.resp) == 0, f"read of {addr:#x} answered {int(resp.resp)}"
        return int.from_bytes(resp.data, "little")

    async def read_resp(self, addr):
        resp = await self.axil.read(addr, 4)
        return int.from_bytes(resp.data, "little"), int(resp.resp)

    async def stage(self, cfg, only_changed=False):
        for addr, value in config_writes(cfg):
            if only_changed and dict(config_writes(self.staged)).get(addr) == value:
                continue
            await self.write_ok(addr, value)
        self.staged = copy.deepcopy(cfg)

    async def write_window(self, table):
        self.log.info("writing the window table (%d entries)", len(table))
        for i, value in enumerate(table):
            await self.write_ok(WIN_TABLE + 4 * i, value)
        self.win_table = [min(int(v), cm.WIN_ONE) for v in table]

    async def commit(self, cfg, win_en=None):
        """Stage a configuration and commit it, and return the STATUS after the check."""
        await self.stage(cfg, only_changed=True)
        ctrl = (await self.read(CTRL)) & CTRL_GO
        ctrl |= CTRL_WIN_EN if (cfg.win_en if win_en is None else win_en) else 0
        await self.write_ok(CTRL, ctrl | CTRL_COMMIT)
        await self.cycles(CHECK_CYCLES + 8)
        return await self.read(STATUS)

    # Runs
    def current_plan(self):
        return self.runs[-1] if self.runs else None

    def _load_player(self, plan, first, count):
        lines = play_lines(plan.codes[first:first + count], plan.valid[first:first + count])
        slot = first % PLAY_DEPTH
        assert slot + count <= PLAY_DEPTH
        with open(PLAY_FILE, "w") as out:
            out.write("\n".join(lines.tolist()))
            out.write("\n")
        return slot, slot + count - 1

    async def _load(self, plan, first, count):
        lo, hi = self._load_player(plan, first, count)
        dut = self.dut
        await FallingEdge(dut.i_clk)
        dut.i_play_lo.value = lo
        dut.i_play_hi.value = hi
        dut.i_play_load.value = 1
        await FallingEdge(dut.i_clk)
        dut.i_play_load.value = 0

    async def _refill(self, plan, loaded):
        # Keep the player's ring ahead of the play index
        while loaded < plan.count:
            await ClockCycles(self.dut.i_clk, PLAY_CHUNK // 2)
            if plan not in self.runs:
                return
            if plan.play_start is None:
                continue
            index = self.cycle() - plan.play_start
            while loaded < plan.count and loaded + PLAY_CHUNK + 64 <= index + PLAY_DEPTH:
                count = min(PLAY_CHUNK, plan.count - loaded)
                await self._load(plan, loaded, count)
                loaded += count
            if index > loaded:
                self.error(f"player ran past its samples at index {index}")
                return

    async def start(self, cfgs, scene, stop=True, win_en=None, late_ok=False):
        """Start frames from idle: stage the first configuration, load the
        samples, set GO, and return once the first strobe is seen. Later
        configurations are committed during the frame before theirs, and GO
        is cleared during the last frame when stop is set."""
        if isinstance(cfgs, cm.ChirpConfig):
            cfgs = [cfgs]
        cfgs = [copy.deepcopy(cfg) for cfg in cfgs]
        for cfg in cfgs:
            failed = cm.check(cfg, self.channels, self.n_max)
            assert not failed, f"test configuration fails the check: {failed} ({describe(cfg)})"
        plan = RunPlan(cfgs, scene, stop)
        if not self.runs:
            for cfg in cfgs:
                self.fill_junk(cfg)
        first = min(plan.count, PLAY_DEPTH)
        loaded = 0
        while loaded < first:
            count = min(PLAY_CHUNK, first - loaded)
            await self._load(plan, loaded, count)
            loaded += count
        self.dut.i_idle_data.value = self._pack_codes(scene.idle_codes())
        self.dut.i_idle_valid.value = 1
        self.runs.append(plan)
        if not self._monitors:
            self._monitors = [cocotb.start_soon(self._strobe_monitor()), cocotb.start_soon(self._tx_monitor()),
                              cocotb.start_soon(self._irq_monitor())]
        cocotb.start_soon(self._refill(plan, loaded))
        await self.stage(cfgs[0], only_changed=True)
        await FallingEdge(self.dut.i_clk)
        self.dut.i_play_arm.value = 1
        await FallingEdge(self.dut.i_clk)
        self.dut.i_play_arm.value = 0
        win = cfgs[0].win_en if win_en is None else win_en
        self.strobe_event.clear()
        await self.write_ok(CTRL, CTRL_GO | (CTRL_WIN_EN if win else 0))
        go_cycle = self.cycle()
        self.log.info("GO in cycle %d: %d frames, %s", go_cycle, len(cfgs), describe(cfgs[0]))
        while plan.play_start is None:
            await self.strobe_event.wait()
            self.strobe_event.clear()
            if plan.play_start is None and not late_ok and \
                    self.cycle() > go_cycle + 4 * (CHECK_CYCLES + START_CYCLES):
                break
        assert plan.play_start is not None, "no strobe after GO"
        late = plan.play_start - go_cycle
        if late > CHECK_CYCLES + START_CYCLES + 8 and not late_ok:
            self.error(f"first strobe {late} cycles after the GO response")
        self.log.info("first strobe in cycle %d, %d cycles after GO", plan.play_start, late)
        self.control = cocotb.start_soon(self._run_control(plan))
        if self.auto_consume:
            cocotb.start_soon(self.consumer(plan))
        return plan

    async def _run_control(self, plan):
        # Commit each new configuration early in the frame before it, and clear GO in the last frame
        for frame in plan.frames:
            await self.wait_frame(plan, frame.index)
            if plan is not self.current_plan() or plan.truncated is not None:
                return
            following = frame.index + 1
            if following < len(plan.frames):
                cfg = plan.frames[following].cfg
                if cfg is not frame.cfg and cfg != frame.cfg:
                    status = await self.commit(cfg)
                    if not status & ST_PENDING:
                        self.error(f"STATUS {status:#x} after committing the configuration of run frame {following}")
                    self.log.info("committed for run frame %d: %s", following, describe(cfg))
            elif plan.stop:
                await self.stop(plan)

    async def stop(self, plan=None):
        plan = plan or self.runs[-1]
        ctrl = await self.read(CTRL)
        await self.write_ok(CTRL, ctrl & ~CTRL_GO & ~CTRL_COMMIT)
        at = self.cycle() - plan.play_start
        last = max((f for f in plan.frames if f.start <= at), key=lambda f: f.start)
        if last.end - at < 64:
            self.error(f"GO cleared {last.end - at} cycles before the end of run frame {last.index}")
        plan.truncated = last.index
        self.log.info("GO cleared at index %d, in run frame %d", at, last.index)
        return last.index

    async def wait_frame(self, plan, index, extra=0):
        """Wait for the first strobe of run frame index, plus extra cycles."""
        frame = plan.frames[index]
        while frame.s0 is None:
            await ClockCycles(self.dut.i_clk, 64)
        if extra:
            await self.cycles(extra)
        return frame

    # Monitors of the transmit outputs
    async def _strobe_monitor(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.o_sweep)
            await ReadOnly()
            cycle = int(dut.o_cycle.value)
            if not int(dut.i_rst_n.value):
                continue
            self.strobes.append(cycle)
            await FallingEdge(dut.o_sweep)
            await ReadOnly()
            width = int(dut.o_cycle.value) - cycle
            if width != 1:
                self.error(f"o_sweep high for {width} cycles from cycle {cycle}")
            self._on_strobe(cycle)

    def _on_strobe(self, cycle):
        plan = self.runs[-1] if self.runs else None
        if plan is None:
            self.error(f"strobe in cycle {cycle} with no run")
            return
        if plan.play_start is None:
            if not int(self.dut.o_play_started.value):
                self.error(f"strobe in cycle {cycle} before the player started")
                return
            plan.play_start = int(self.dut.o_play_start.value)
            if plan.play_start != cycle:
                self.error(f"player started in cycle {plan.play_start}, strobe seen in cycle {cycle}")
        index = cycle - plan.play_start
        if plan.next_sweep >= len(plan.sweep_starts):
            self.error(f"strobe at run index {index} after the last planned sweep")
            return
        want = plan.sweep_starts[plan.next_sweep]
        if index != want:
            self.error(f"strobe at run index {index}, sweep {plan.next_sweep} planned at {want}")
        if plan.truncated is not None and want >= plan.frames[plan.truncated].end:
            self.error(f"strobe at run index {index} after GO was cleared in run frame {plan.truncated}")
        plan.next_sweep += 1
        frame = plan.first_sweep.get(want)
        if frame is not None:
            frame.s0 = plan.play_start + frame.start
            frame.number = self.frames_started
            self.frames[frame.number] = frame
            self.frames_started += 1
            self.log.info("frame %d starts in cycle %d (run frame %d)", frame.number, frame.s0, frame.index)
            self.frame_event.set()
        self.strobe_event.set()

    async def _tx_monitor(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.o_tx_en)
            await ReadOnly()
            rise = int(dut.o_cycle.value)
            await FallingEdge(dut.o_tx_en)
            await ReadOnly()
            self.tx_edges.append((rise, int(dut.o_cycle.value)))

    async def _irq_monitor(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.o_irq)
            self.irq_count += 1

    def check_transmit(self, plan, text=""):
        """Dump the transmit capture and compare it with the plan: the DAC
        codes of the model's CORDIC in every sweep, one strobe per sweep,
        o_tx_en high exactly during the sweeps and mid-scale outside."""
        return self._dump_and_check(plan, text)

    async def transmit_check(self, plan=None, text=""):
        plan = plan or self.runs[-1]
        dut = self.dut
        await FallingEdge(dut.i_clk)
        dut.i_rec_dump.value = 1
        await RisingEdge(dut.i_clk)
        await ReadOnly()
        # The dump runs before the capture of the cycle that its edge ends
        end = int(dut.o_cycle.value) - 2
        await FallingEdge(dut.i_clk)
        dut.i_rec_dump.value = 0
        await ClockCycles(dut.i_clk, 2)
        with open(REC_FILE) as dump:
            words = [int(line, 16) if "x" not in line.lower() else -1
                     for line in dump if line.strip() and not line.startswith("//")]
        assert len(words) == REC_DEPTH, f"{len(words)} words in the transmit capture"
        first = max(end - REC_DEPTH + 1, plan.play_start - 64 if plan.play_start else 0)
        cycles = np.arange(first, end + 1)
        rec = np.array(words, dtype=np.int64)[cycles % REC_DEPTH]
        if (rec < 0).any():
            self.error(f"{text}transmit outputs unknown in {int((rec < 0).sum())} cycles")
        dac = rec & 0x3FFF
        tx = (rec >> 14) & 1
        sweep = (rec >> 15) & 1
        want_dac = np.full(len(cycles), cm.DAC_MID, dtype=np.int64)
        want_tx = np.zeros(len(cycles), dtype=np.int64)
        want_sweep = np.zeros(len(cycles), dtype=np.int64)
        last = len(plan.frames) - 1 if plan.truncated is None else plan.truncated
        checked = 0
        for start, length, f0, rate in plan.transmit.sweeps:
            if start >= plan.frames[last].end:
                break
            a = plan.play_start + start
            lo = max(a, first)
            hi = min(a + length, end + 1)
            if lo >= hi:
                continue
            codes = np.array(cm.sweep_dac(f0, rate, length), dtype=np.int64)
            want_dac[lo - first:hi - first] = codes[lo - a:hi - a]
            want_tx[lo - first:hi - first] = 1
            if a >= first:
                want_sweep[a - first] = 1
            checked += 1
        if plan.truncated is None and plan.frames[last].end + plan.play_start <= end:
            # Frames still being sent beyond the plan are not checked
            limit = plan.frames[last].end + plan.play_start - first
            dac, tx, sweep = dac[:limit], tx[:limit], sweep[:limit]
            want_dac, want_tx, want_sweep = want_dac[:limit], want_tx[:limit], want_sweep[:limit]
            cycles = cycles[:limit]
        for name, seen, want in (("o_dac", dac, want_dac), ("o_tx_en", tx, want_tx), ("o_sweep", sweep, want_sweep)):
            bad = np.nonzero(seen != want)[0]
            if len(bad):
                i = bad[0]
                self.error(f"{text}{name} in cycle {cycles[i]} (run index {cycles[i] - plan.play_start}) is "
                           f"{seen[i]:#x}, want {want[i]:#x} ({len(bad)} cycles differ)")
        self.log.info("%stransmit checked over cycles %d to %d, %d sweeps", text, first, end, checked)
        return checked

    # Ring
    def entry_base(self, cfg, index):
        return cfg.ring_base_bytes + (index % cm.RING_ENTRIES) * cfg.ring_stride_bytes

    def fill_junk(self, cfg, index=None):
        entry = cm.entry_bytes(self.channels, cfg.log_n)
        for i in range(cm.RING_ENTRIES) if index is None else [index]:
            self.ram.write(self.entry_base(cfg, i), bytes([JUNK]) * entry)

    def frame_expected(self, frame):
        if frame.result is None:
            plan = self._plan_of(frame)
            frame.result = cm.frame_result(plan.adc_trace(), frame.s0, frame.cfg, self.channels,
                                           self.win_table, self.n_max)
        return frame.result

    def _plan_of(self, frame):
        for plan in self.runs:
            if frame in plan.frames:
                return plan
        raise AssertionError(f"frame {frame.number} belongs to no run")

    async def consumer(self, plan=None, stop_when_idle=True):
        """Read every completed entry, check it and hand it back."""
        while True:
            await self.cycles(self.poll_cycles)
            if not int(self.dut.i_rst_n.value):
                return
            if plan is not None and plan is not self.current_plan():
                return
            await self.consume()

    async def consume(self, advance=True):
        """Check the entries from RING_RD to RING_WR and, with advance, move RING_RD past them."""
        wr = await self.read(RING_WR)
        done = 0
        while self.ring_rd != wr:
            self.check_entry(self.ring_rd)
            self.ring_rd = (self.ring_rd + 1) % 32
            done += 1
            if advance:
                await self.write_ok(RING_RD, self.ring_rd)
        return done

    def _entry_frame(self, index):
        # The entry holds the oldest frame not yet seen whose descriptor is at its slot
        candidates = sorted((f for f in self.frames.values() if not f.entry_seen and f.number > self.last_chain_frame),
                            key=lambda f: f.number)
        for frame in candidates:
            base = self.entry_base(frame.cfg, index)
            word = cm.words_of_bytes(self.ram.read(base, 8), 0, 1)[0]
            if word & MASK32 == frame.number and (word >> 32) & 1:
                return frame, base
        return None, None

    def check_entry(self, index):
        frame, base = self._entry_frame(index)
        if frame is None:
            self.error(f"entry {index}: no completed descriptor of a started frame")
            return
        frame.entry_seen = True
        cfg = frame.cfg
        entry = cm.entry_bytes(self.channels, cfg.log_n)
        data = self.ram.read(base, entry)
        seen = cm.parse_entry(data)
        desc = seen["descriptor"]
        result = self.frame_expected(frame)
        if result.gap:
            self.error(f"frame {frame.number} was written though the model has a gap in it")
        # Frames between this and the previous frame that reached the chain
        missing = [self.frames[n] for n in range(self.last_chain_frame + 1, frame.number) if n in self.frames]
        gaps = [f for f in missing if self.frame_expected(f).gap]
        gaps_before, overruns_before = desc["gaps_before"], desc["overruns_before"]
        if not self.expect_drops and gaps_before + overruns_before != min(len(missing), 65535) and \
                gaps_before < 65535 and overruns_before < 65535:
            self.error(f"frame {frame.number}: GAPS_BEFORE {gaps_before} and OVERRUNS_BEFORE {overruns_before} "
                       f"after {len(missing)} frames that did not reach the chain")
        if not self.expect_overruns and (overruns_before or gaps_before != min(len(gaps), 65535)):
            self.error(f"frame {frame.number}: GAPS_BEFORE {gaps_before}, OVERRUNS_BEFORE {overruns_before}, "
                       f"want {len(gaps)} and 0")
        if gaps_before > len(gaps):
            self.error(f"frame {frame.number}: GAPS_BEFORE {gaps_before} above the {len(gaps)} frames with gaps")
        for f in missing:
            f.fate = "gap" if f in gaps else "lost"
        frame.fate = "written"
        self.last_chain_frame = frame.number
        error = frame.number in self.fail_entry_frames or self._entry_failed(base, entry, final=False)
        want = cm.entry_words(frame.number, cfg, self.channels, gaps_before, overruns_before, result, error)
        skip = self._failed_words(base, entry)
        bad = []
        for offset, word in sorted(want.items()):
            if base + offset in skip:
                continue
            got = cm.words_of_bytes(data, offset, 1)[0]
            if got != word:
                bad.append((offset, got, word))
        # Words outside the listed areas are never written
        listed = set(want)
        for offset in range(0, entry, 8):
            if offset not in listed and base + offset not in skip:
                got = cm.words_of_bytes(data, offset, 1)[0]
                if got != int.from_bytes(bytes([JUNK]) * 8, "little"):
                    bad.append((offset, got, None))
        for offset, got, word in bad[:6]:
            self.error(f"frame {frame.number} (entry {index}) word at {offset:#x}: {got:#018x}, want "
                       f"{'unwritten' if word is None else f'{word:#018x}'}")
        if bad:
            self.error(f"frame {frame.number}: {len(bad)} words differ ({describe(cfg)})")
        self._check_write_order(frame, base, entry)
        self.entries.append((index, frame.number, frame, desc))
        self.fill_junk(cfg, index)
        self.log.info("entry %d: frame %d checked, %d words bit-exact%s", index, frame.number, len(want) - len(bad),
                      ", ERROR set" if desc["error"] else "")

    def _failed_words(self, base, entry):
        # The memory model stores nothing of a refused burst, so every word of it is left out
        out = set()
        for lo, hi in self.ram.fail_ranges:
            for addr in range(max(lo, base) & ~7, min(hi, base + entry), 8):
                out.add(addr)
        for burst in self.ram.bursts:
            if burst.resp and base <= burst.addr < base + entry:
                out.update(burst.addr + 8 * beat for beat in range(burst.beats))
        return out

    def _entry_failed(self, base, entry, final):
        for burst in self.ram.bursts:
            if base <= burst.addr < base + entry and burst.resp:
                if final or burst.addr >= base + 64 or not (burst.first_word >> 32) & 1:
                    return True
        return False

    def _check_write_order(self, frame, base, entry):
        bursts = [b for b in self.ram.bursts if base <= b.addr < base + entry and b.seq >= self.checked_bursts
                  and not getattr(b, "checked", False)]
        if not bursts:
            self.error(f"frame {frame.number}: no bursts seen for its entry")
            return
        for b in bursts:
            b.checked = True
        n = frame.cfg.n
        areas = [(0, 64)] + [(0x40 + 0x40 * c, 0x80 + 0x40 * c) for c in range(self.channels)] + \
            [(0x1000 + 2 * n * c, 0x1000 + 2 * n * (c + 1)) for c in range(self.channels)]
        for b in bursts:
            lo, hi = b.addr - base, b.addr - base + 8 * b.beats
            if not any(a <= lo and hi <= z for a, z in areas):
                self.error(f"frame {frame.number}: burst at offset {lo:#x} of {b.beats} beats outside the listed areas")
        desc = [b for b in bursts if b.addr - base < 64]
        other = [b for b in bursts if b.addr - base >= 64]
        first = [b for b in desc if not (b.first_word >> 32) & 1 or b.addr != base]
        final = [b for b in desc if b.addr == base and (b.first_word >> 32) & 1]
        if not final:
            self.error(f"frame {frame.number}: no final descriptor write")
            return
        if bursts[0].addr != base or (bursts[0].first_word >> 32) & 1:
            self.error(f"frame {frame.number}: the first write of the entry is at offset {bursts[0].addr - base:#x}, "
                       "not the descriptor with VALID clear")
        opening = [b for b in first if b.seq < final[-1].seq]
        for b in other:
            for d in opening:
                if d.b_time is None or b.aw_time <= d.b_time:
                    self.error(f"frame {frame.number}: burst at offset {b.addr - base:#x} issued before the response "
                               "to the first descriptor write")
                    return
        for b in other + opening:
            if b.b_time is None or final[-1].aw_time <= b.b_time:
                self.error(f"frame {frame.number}: final descriptor issued before the response to the burst at "
                           f"offset {b.addr - base:#x}")
                return

    # Idle, counters and the end of a run
    async def wait_idle(self, limit=400000):
        start = self.cycle()
        while True:
            status = await self.read(STATUS)
            if not status & ST_BUSY:
                return status
            if self.cycle() - start > limit:
                raise AssertionError(f"still busy {limit} cycles later, STATUS {status:#x}")
            await self.cycles(256)

    async def finish_run(self, plan=None, counters=True, transmit=True, consume=True):
        """After a stop: wait for idle, check every entry, the counters and the port rules."""
        plan = plan or self.runs[-1]
        # Wait out the frames still to come before the idle limit starts
        last = plan.truncated if plan.truncated is not None else len(plan.frames) - 1
        remaining = 0
        if plan.play_start is not None:
            remaining = max(0, plan.play_start + plan.frames[last].end - self.cycle())
        status = await self.wait_idle(limit=400000 + remaining)
        if consume:
            await self.consume()
        else:
            await self.cycles(1000)
        sent = [f for f in plan.frames if f.s0 is not None]
        last = plan.truncated if plan.truncated is not None else len(plan.frames) - 1
        if len(sent) != last + 1:
            self.error(f"{len(sent)} frames sent, {last + 1} planned before the stop")
        if transmit and plan.play_start is not None:
            await self.transmit_check(plan)
        if counters:
            await self.check_counters()
        self.check_ports()
        self.log.info("run finished, STATUS %#x", status)
        return status

    async def check_counters(self):
        frames = [f for f in self.frames.values()]
        written = [f for f in frames if f.fate == "written"]
        gaps = sum(1 for f in frames if self.frame_expected(f).gap)
        clips = sum(sum(self.frame_expected(f).clips) for f in frames) & MASK32
        got = {name: await self.read(addr) for name, addr in
               (("FRAMES", FRAMES), ("GAPS", GAPS), ("CLIPS", CLIPS), ("DROPS", DROPS), ("OVERRUNS", OVERRUNS),
                ("BUS_ERRORS", BUS_ERRORS))}
        self.log.info("counters %s", got)
        if got["FRAMES"] != len(written):
            self.error(f"FRAMES {got['FRAMES']}, {len(written)} entries checked")
        if got["CLIPS"] != clips:
            self.error(f"CLIPS {got['CLIPS']}, the model counts {clips}")
        if not self.expect_overruns:
            if got["GAPS"] != gaps:
                self.error(f"GAPS {got['GAPS']}, the model has {gaps} frames with gaps")
            if got["OVERRUNS"]:
                self.error(f"OVERRUNS {got['OVERRUNS']}")
        if not self.expect_drops and got["DROPS"]:
            self.error(f"DROPS {got['DROPS']}")
        if got["FRAMES"] + got["DROPS"] + got["OVERRUNS"] + got["GAPS"] != len(frames):
            self.error(f"FRAMES, DROPS, OVERRUNS and GAPS add to "
                       f"{got['FRAMES'] + got['DROPS'] + got['OVERRUNS'] + got['GAPS']}, {len(frames)} frames started")
        return got

    def check_ports(self):
        dut = self.dut
        faults = int(dut.o_axi_faults.value)
        if faults:
            self.error(f"{faults} memory port rule faults, first code {int(dut.o_axi_fault_code.value)}")
        outstanding = int(dut.o_outstanding_max.value)
        if outstanding > cm.RING_ENTRIES * 2:
            self.error(f"{outstanding} bursts outstanding")
        resets = int(dut.o_reset_faults.value)
        if resets:
            self.error(f"outputs off their reset values in {resets} cycles of reset")

    # Interrupts
    async def irq_handler(self, mask=IRQ_FRAME, on_entry=None):
        """Interrupt service: read and clear IRQ_STATUS, check the new entries
        and write RING_RD. Returns the task; its log is self.irq_log."""
        self.irq_log = []
        await self.write_ok(IRQ_ENABLE, mask)

        async def handler():
            dut = self.dut
            while True:
                if not int(dut.o_irq.value):
                    await RisingEdge(dut.o_irq)
                cycle = self.cycle()
                status = await self.read(IRQ_STATUS)
                await self.write_ok(IRQ_STATUS, status)
                done = await self.consume()
                self.irq_log.append((cycle, status, done))
                if on_entry is not None:
                    on_entry(cycle, status, done)
                await self.cycles(4)

        return cocotb.start_soon(handler())


async def setup(dut, watchdog=2_000_000, seed=None):
    bench = ChirpBench(dut, seed)
    bench.start_watchdog(watchdog)
    await bench.reset()
    ident = await bench.read(ID)
    want = (0xB1CE << 16) | (1 << 12) | (int(math.log2(bench.n_max)) << 8) | bench.channels
    assert ident == want, f"ID {ident:#x}, want {want:#x}"
    return bench


def numpy_powers(record, cfg, win_table, n_max):
    """Float64 power of the windowed record (the FFT input xw transformed in
    float64), bins 0 to N/2 - 1, in squared record units."""
    n = cfg.n
    h = cm.headroom(record)
    xw = cm.window_input(record, h, win_table if cfg.win_en else None, n_max)
    x = np.array([complex(re, im) for re, im in xw])
    spectrum = np.fft.fft(x)
    return (np.abs(spectrum) ** 2)[:n // 2] * 2.0 ** -(2 * h + 2 * cm.GUARD_W)


def float_of_bits(bits):
    return cm.float32_value(bits)


def parabola(p, k):
    pl, pc, pr = p[k - 1], p[k], p[k + 1]
    den = 2.0 * (2.0 * pc - pl - pr)
    return k + ((pr - pl) / den if den else 0.0)


def check_accuracy(bench, frame, power=True, echoes=1, tol_rel=1e-4, tol_peak=1e-10, pos_tol=1.0 / 64):
    """Profile against the NumPy power of the same windowed record (the
    accuracy target), and the first listed echoes' positions against the
    float64 parabola. Returns the worst power error over its allowance."""
    result = bench.frame_expected(frame)
    worst = 0.0
    for c, ch in enumerate(result.channels):
        p64 = numpy_powers(ch.record, frame.cfg, bench.win_table, bench.n_max)
        prof = np.array([float_of_bits(b) for b in ch.profile])
        limit = tol_rel * p64 + tol_peak * p64.max()
        ratio = np.abs(prof - p64) / np.maximum(limit, 1e-300)
        k = int(np.argmax(ratio))
        worst = max(worst, float(ratio[k]))
        if power and ratio[k] > 1.0:
            bench.error(f"accuracy: frame {frame.number} channel {c} bin {k}: power {prof[k]:.6e}, float64 "
                        f"{p64[k]:.6e}, {ratio[k]:.2f} times the allowance")
        for echo in ch.header["echoes"][:min(echoes, ch.header["count"])]:
            k = echo["bin"]
            want = parabola(p64, k)
            if abs(echo["pos"] / 64.0 - want) > pos_tol:
                bench.error(f"accuracy: frame {frame.number} channel {c}: echo at {echo['pos'] / 64:.4f}, float64 "
                            f"parabola {want:.4f}")
    return worst
