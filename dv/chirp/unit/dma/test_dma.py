# Chirp DMA tests

import random
from collections import deque
from dataclasses import dataclass, field

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, Timer

from chirp_model import ChirpConfig, descriptor_words, header_words, profile_words

CLOCK_NS = 10
MAX_CHANNELS = 8
MAX_ECHOES = 4
RING_ENTRIES = 16
RING_MOD = 32
PAGE = 4096
WORD = 8
MAX_BURST = 16
MAX_OUTSTANDING = 32
DESC_OFF = 0x0
HDR_OFF = 0x40
HDR_STRIDE = 0x40
PROFILE_OFF = 0x1000
RECORD_WORDS = 8
RESP_OKAY = 0
RESP_SLVERR = 2

# Packed records of the package, most significant field first
CFG_FIELDS = [("log_n", 4), ("log_r", 3), ("sweeps", 9), ("skip", 12), ("f0", 32), ("rate", 32),
              ("delay", 48), ("fir", 288), ("win_en", 1), ("bg_lo", 12), ("bg_hi", 12),
              ("echo_k", 8), ("ring_base", 20), ("ring_stride", 20)]
CFG_W = sum(width for _, width in CFG_FIELDS)
FRAME_FIELDS = [("set", 1), ("frame_num", 32), ("cfg", CFG_W), ("headroom", 5 * MAX_CHANNELS),
                ("clips", 32 * MAX_CHANNELS), ("gaps_before", 16), ("overruns_before", 16)]
BEAT_FIELDS = [("data", 64), ("channel", 3), ("index", 11), ("last", 1)]
ECHO_W = 32 + 18
HDR_FIELDS = [("channel", 3), ("frame_last", 1), ("noise", 32), ("headroom", 5), ("count", 3),
              ("echoes", ECHO_W * MAX_ECHOES)]


def width_of(fields):
    return sum(width for _, width in fields)


def pack(fields, values):
    word = 0
    for name, width in fields:
        value = values.get(name, 0)
        assert 0 <= value < (1 << width), f"{name}={value} does not fit {width} bits"
        word = (word << width) | value
    return word


def join(values, width):
    word = 0
    for index, value in enumerate(values):
        word |= value << (width * index)
    return word


def resolved(handle):
    """Value of a signal, with unknown bits (registers not yet loaded) read as zero."""
    try:
        return int(handle.value)
    except ValueError:
        return int(str(handle.value).replace("x", "0").replace("X", "0").replace("z", "0")
                   .replace("Z", "0"), 2)


@dataclass
class Frame:
    num: int
    cfg: ChirpConfig
    num_channels: int
    gaps_before: int
    overruns_before: int
    clips: list
    headers: list
    profiles: list
    index: int = -1
    dropped: bool = False
    claim_cycle: int = 0
    done_cycle: int = -1
    bus_error: bool = False
    error_bit: bool = False
    fail_kind: str = ""

    @property
    def n(self):
        return 1 << self.cfg.log_n

    def entry_addr(self):
        return (self.cfg.ring_base + (self.index % RING_ENTRIES) * self.cfg.ring_stride) * PAGE

    def entry_bytes(self):
        return PROFILE_OFF + self.num_channels * 2 * self.n

    def frame_word(self):
        cfg = {name: getattr(self.cfg, name) for name, _ in CFG_FIELDS
               if name not in ("delay", "fir")}
        return pack(FRAME_FIELDS, {
            "set": 0,
            "frame_num": self.num,
            "cfg": pack(CFG_FIELDS, cfg),
            "clips": join(self.clips, 32),
            "gaps_before": self.gaps_before,
            "overruns_before": self.overruns_before,
        })

    def expected(self, valid, error):
        """Expected words of the entry by byte offset."""
        words = {}
        desc = descriptor_words(self.num, self.cfg, self.num_channels, self.gaps_before,
                                self.overruns_before, self.clips, valid, error)
        for i, value in enumerate(desc):
            words[DESC_OFF + WORD * i] = value
        for c in range(self.num_channels):
            for i, value in enumerate(header_words(c, self.headers[c])):
                words[HDR_OFF + HDR_STRIDE * c + WORD * i] = value
            for i, value in enumerate(profile_words(self.profiles[c])):
                words[PROFILE_OFF + 2 * self.n * c + WORD * i] = value
        return words


@dataclass
class Burst:
    addr: int
    length: int
    aw_cycle: int
    data: list = field(default_factory=list)
    w_cycle: int = -1
    b_cycle: int = -1
    resp: int = RESP_OKAY


class DmaBench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.num_channels = int(dut.num_channels.value)
        self.n_max = int(dut.n_max.value)
        self.log_n_max = self.n_max.bit_length() - 1
        assert int(dut.frame_bits.value) == width_of(FRAME_FIELDS), "frame layout differs"
        assert int(dut.beat_bits.value) == width_of(BEAT_FIELDS), "beat layout differs"
        assert int(dut.hdr_bits.value) == width_of(HDR_FIELDS), "header layout differs"
        self.errors = []
        self.cycle = 0
        self.frame_count = 0
        # Bus behaviour
        self.aw_stall = 0.0
        self.w_stall = 0.0
        self.resp_delay = (0, 0)
        self.beat_rate = 1.0
        self.error_rule = None
        # Ring
        self.ring_rd = 0
        self.ring_base = 0x100
        self.ring_stride = 0x11
        self.reset_memory()
        self.memory = {}
        self.rst_n = 0
        self.frames = []
        self.live = deque()
        self.claim_request = None
        self.claim_result = None
        self.events = {"frame": 0, "bus_error": 0, "drop": 0}
        self.w_beats = 0
        self.beat_cycles = []
        self.prev = None
        self.claims = 0
        self.max_owed = 0
        self.completed_base = 0
        self.pending_headers = {}

    def error(self, text):
        if len(self.errors) < 20:
            self.dut._log.error(text)
        self.errors.append(text)

    def check_errors(self):
        assert not self.errors, f"{len(self.errors)} errors, first: {self.errors[0]}"

    # -------------------------------------------------------------------------
    # Memory subordinate and chain, reset with the block

    def reset_memory(self):
        self.aw_queue = deque()
        self.w_bursts = deque()
        self.w_open = []
        self.b_queue = deque()
        self.b_present = None
        self.last_b_time = 0
        self.bursts = []
        self.owed = 0
        self.beats = deque()
        self.beat_present = None
        self.headers = []
        self.hdr_present = None

    # -------------------------------------------------------------------------
    # Cycle loop

    def quiet(self):
        """Hold the block in reset with every input low, before the first clock edge."""
        dut = self.dut
        for name in ("rst_n", "claim", "beat_valid", "hdr_valid", "axi_bvalid", "axi_bresp",
                     "axi_bid", "axi_awready", "axi_wready", "ring_rd", "claim_frame", "beat",
                     "hdr"):
            getattr(dut, name).value = 0

    async def start(self):
        cocotb.start_soon(self.run())
        await self.reset()

    async def reset(self, cycles=4):
        self.rst_n = 0
        await self.cycles(cycles)
        self.rst_n = 1
        await self.cycles(2)

    async def cycles(self, count):
        for _ in range(count):
            await FallingEdge(self.dut.clk)

    async def run(self):
        dut = self.dut
        fired = None
        while True:
            await FallingEdge(dut.clk)
            self.cycle += 1
            if fired is not None:
                self.apply(fired)
            self.drive()
            await Timer(1, unit="ns")
            claim = self.rst_n and self.claim_request is not None and int(dut.claim_ready.value)
            dut.claim.value = int(bool(claim))
            if claim:
                dut.claim_frame.value = self.claim_request.frame_word()
            await ReadOnly()
            fired = self.sample(bool(claim))

    def drive(self):
        dut = self.dut
        dut.rst_n.value = self.rst_n
        if not self.rst_n:
            self.reset_memory()
        dut.ring_rd.value = self.ring_rd
        dut.axi_awready.value = int(self.rng.random() >= self.aw_stall)
        dut.axi_wready.value = int(self.rng.random() >= self.w_stall)

        # Present the oldest response once its time has come
        if self.b_present is None and self.b_queue and self.b_queue[0][0] <= self.cycle:
            self.b_present = self.b_queue.popleft()[1]
        dut.axi_bvalid.value = int(self.rst_n and self.b_present is not None)
        dut.axi_bresp.value = self.b_present.resp if self.b_present is not None else 0

        # Hold a beat or header until it passes, as a stalled chain does
        if self.beat_present is None and self.beats and self.rng.random() < self.beat_rate:
            self.beat_present = self.beats.popleft()
        if self.beat_present is not None:
            dut.beat.value = pack(BEAT_FIELDS, self.beat_present)
        dut.beat_valid.value = int(self.beat_present is not None)
        if self.hdr_present is None and self.headers and self.headers[0][0] <= self.cycle:
            self.hdr_present = self.headers.pop(0)[1]
        if self.hdr_present is not None:
            dut.hdr.value = pack(HDR_FIELDS, self.hdr_present)
        dut.hdr_valid.value = int(self.hdr_present is not None)

    def sample(self, claim):
        dut = self.dut
        value = {name: resolved(getattr(dut, name)) for name in (
            "rst_n", "claim_ready", "claim_drop", "enable", "ring_wr", "ev_frame",
            "ev_bus_error", "ev_drop", "idle", "axi_awid", "axi_awaddr", "axi_awlen",
            "axi_awsize", "axi_awburst", "axi_awlock", "axi_awcache", "axi_awprot",
            "axi_awvalid", "axi_awready", "axi_wdata", "axi_wstrb", "axi_wlast", "axi_wvalid",
            "axi_wready", "axi_bvalid", "axi_bready", "beat_valid", "hdr_valid")}
        value["claim"] = claim
        if not value["rst_n"]:
            for name in ("axi_awvalid", "axi_wvalid", "axi_bready", "claim_ready", "enable"):
                if value[name]:
                    self.error(f"cycle {self.cycle}: {name} high in reset")
        else:
            self.check_held(value)
            for name in self.events:
                self.events[name] += value["ev_" + name]
        self.prev = value
        return value

    def check_held(self, value):
        prev = self.prev
        if prev is None or not prev["rst_n"]:
            return
        if prev["axi_awvalid"] and not prev["axi_awready"]:
            if not value["axi_awvalid"] or (value["axi_awaddr"], value["axi_awlen"]) != (
                    prev["axi_awaddr"], prev["axi_awlen"]):
                self.error(f"cycle {self.cycle}: AW dropped or changed before AWREADY")
        if prev["axi_wvalid"] and not prev["axi_wready"]:
            if not value["axi_wvalid"] or (value["axi_wdata"], value["axi_wlast"]) != (
                    prev["axi_wdata"], prev["axi_wlast"]):
                self.error(f"cycle {self.cycle}: W dropped or changed before WREADY")

    def apply(self, value):
        """Take the handshakes of the rising edge that has just passed."""
        if not value["rst_n"]:
            return
        cycle = self.cycle
        if value["claim"]:
            frame = self.claim_request
            self.claim_request = None
            frame.claim_cycle = cycle
            frame.dropped = bool(value["claim_drop"])
            self.claim_result = frame
            if not frame.dropped:
                self.live.append(frame)
                self.feed(frame)
        if value["axi_awvalid"] and value["axi_awready"]:
            self.take_address(value, cycle)
        if value["axi_wvalid"] and value["axi_wready"]:
            self.take_data(value, cycle)
        if value["axi_bvalid"] and value["axi_bready"]:
            burst = self.b_present
            self.b_present = None
            burst.b_cycle = cycle
            self.owed -= 1
            self.complete(burst)
        if value["beat_valid"] and value["enable"]:
            self.beat_cycles.append(cycle)
            beat = self.beat_present
            self.beat_present = None
            if beat["last"]:
                self.release_header(beat["channel"])
        if value["hdr_valid"] and value["enable"]:
            self.hdr_present = None

    def take_address(self, value, cycle):
        length = value["axi_awlen"] + 1
        addr = value["axi_awaddr"]
        attributes = (value["axi_awid"], value["axi_awsize"], value["axi_awburst"],
                      value["axi_awlock"], value["axi_awcache"], value["axi_awprot"])
        if attributes != (0, 3, 1, 0, 3, 0):
            self.error(f"cycle {cycle}: burst attributes {attributes}")
        if length > MAX_BURST or addr % WORD or (addr % PAGE) + length * WORD > PAGE:
            self.error(f"cycle {cycle}: burst at {addr:#x} of {length} beats breaks the rules")
        burst = Burst(addr, length, cycle)
        self.bursts.append(burst)
        self.aw_queue.append(burst)
        self.owed += 1
        self.max_owed = max(self.max_owed, self.owed)
        if self.owed > MAX_OUTSTANDING:
            self.error(f"cycle {cycle}: {self.owed} bursts outstanding")
        self.pair()

    def take_data(self, value, cycle):
        self.w_beats += 1
        if value["axi_wstrb"] != 0xFF:
            self.error(f"cycle {cycle}: WSTRB {value['axi_wstrb']:#x}")
        self.w_open.append(value["axi_wdata"])
        if value["axi_wlast"]:
            self.w_bursts.append((self.w_open, cycle))
            self.w_open = []
            self.pair()

    def pair(self):
        while self.aw_queue and self.w_bursts:
            burst = self.aw_queue.popleft()
            burst.data, burst.w_cycle = self.w_bursts.popleft()
            if len(burst.data) != burst.length:
                self.error(f"burst at {burst.addr:#x}: {len(burst.data)} beats, AWLEN says "
                           f"{burst.length}")
            for i, word in enumerate(burst.data):
                self.memory[burst.addr + WORD * i] = word
            if self.error_rule is not None and self.error_rule(self, burst):
                burst.resp = RESP_SLVERR
            low, high = self.resp_delay
            due = max(self.cycle + self.rng.randint(low, high), self.last_b_time + 1)
            self.last_b_time = due
            self.b_queue.append((due, burst))

    def complete(self, burst):
        """Follow responses to their frames, and check a frame when its final returns."""
        for frame in self.live:
            base = frame.entry_addr()
            if burst.addr == base + DESC_OFF and burst.aw_cycle >= frame.claim_cycle:
                if burst.data and (burst.data[0] >> 32) & 1:
                    self.live.remove(frame)
                    frame.done_cycle = burst.b_cycle
                    self.check_frame(frame)
                return

    # -------------------------------------------------------------------------
    # Frames

    def make_frame(self, log_n=None, **options):
        log_n = log_n if log_n is not None else self.rng.randint(8, min(self.log_n_max, 9))
        rng = self.rng
        cfg = ChirpConfig(
            log_n=log_n, log_r=rng.randint(3, 5), sweeps=rng.randint(1, 256),
            skip=rng.randint(24, 4095), f0=rng.getrandbits(32), rate=rng.getrandbits(32),
            win_en=rng.randint(0, 1), bg_lo=rng.getrandbits(12), bg_hi=rng.getrandbits(12),
            echo_k=rng.getrandbits(8), ring_base=options.get("ring_base", self.ring_base),
            ring_stride=options.get("ring_stride", self.ring_stride))
        headers = []
        profiles = []
        n = 1 << log_n
        for c in range(self.num_channels):
            count = rng.randint(0, MAX_ECHOES)
            # Echoes past the count carry values, which the block must not write
            echoes = [(rng.getrandbits(32), rng.getrandbits(18)) for _ in range(MAX_ECHOES)]
            headers.append({"noise": rng.getrandbits(32), "count": count,
                            "headroom": rng.getrandbits(5), "echoes": echoes})
            profiles.append([rng.getrandbits(32) for _ in range(n // 2)])
        frame = Frame(self.frame_count, cfg, self.num_channels, rng.getrandbits(16),
                      rng.getrandbits(16), [rng.getrandbits(32) for _ in range(MAX_CHANNELS)],
                      headers, profiles)
        self.frame_count += 1
        return frame

    def feed(self, frame):
        """Queue the chain's beats and headers of a claimed frame."""
        frame.index = self.claims
        self.claims = (self.claims + 1) % RING_MOD
        self.frames.append(frame)
        for c in range(frame.num_channels):
            words = profile_words(frame.profiles[c])
            for i, word in enumerate(words):
                self.beats.append({"data": word, "channel": c, "index": i,
                                   "last": int(i == len(words) - 1)})
        self.pending_headers = {c: frame for c in range(frame.num_channels)}

    def release_header(self, channel):
        frame = self.pending_headers.pop(channel)
        header = frame.headers[channel]
        echoes = 0
        for j, (power, pos) in enumerate(header["echoes"]):
            echoes |= ((power << 18) | pos) << (ECHO_W * j)
        fields = {"channel": channel, "frame_last": int(channel == frame.num_channels - 1),
                  "noise": header["noise"], "headroom": header["headroom"],
                  "count": header["count"], "echoes": echoes}
        self.headers.append((self.cycle + self.rng.randint(0, 40), fields))
        self.headers.sort(key=lambda item: item[0])

    async def claim(self, frame, timeout=100_000):
        self.claim_result = None
        self.claim_request = frame
        for _ in range(timeout):
            await FallingEdge(self.dut.clk)
            if self.claim_result is frame:
                return not frame.dropped
        raise AssertionError(f"frame {frame.num} not claimed in {timeout} cycles")

    async def wait_idle(self, timeout=200_000):
        for _ in range(timeout):
            await FallingEdge(self.dut.clk)
            if (not self.live and self.claim_request is None and self.prev is not None
                    and self.prev["idle"] and not self.beats and self.beat_present is None):
                return
        raise AssertionError(f"not idle after {timeout} cycles")

    # -------------------------------------------------------------------------
    # Checks of a completed entry

    def check_frame(self, frame):
        base = frame.entry_addr()
        size = frame.entry_bytes()
        mine = [b for b in self.bursts
                if base <= b.addr < base + size and b.aw_cycle >= frame.claim_cycle
                and b.aw_cycle <= frame.done_cycle]
        descs = [b for b in mine if b.addr == base + DESC_OFF]
        records = [b for b in mine if b.addr != base + DESC_OFF]
        if len(descs) != 2:
            self.error(f"frame {frame.num}: {len(descs)} descriptor writes")
            return
        clear, final = descs
        record_errors = any(b.resp != RESP_OKAY for b in records) or clear.resp != RESP_OKAY
        frame.error_bit = record_errors
        frame.bus_error = record_errors or final.resp != RESP_OKAY
        want_clear = frame.expected(False, False)
        want_final = frame.expected(True, record_errors)
        for i, word in enumerate(clear.data):
            if word != want_clear[DESC_OFF + WORD * i]:
                self.error(f"frame {frame.num}: first descriptor word {i} {word:#x}, "
                           f"expected {want_clear[DESC_OFF + WORD * i]:#x}")
        if clear.length != RECORD_WORDS or final.length != RECORD_WORDS:
            self.error(f"frame {frame.num}: descriptor burst of the wrong length")

        # Order: first descriptor, its response, records, their responses, final
        if clear.aw_cycle > min(b.aw_cycle for b in mine):
            self.error(f"frame {frame.num}: a record went out before the first descriptor")
        for b in records:
            if b.aw_cycle <= clear.b_cycle:
                self.error(f"frame {frame.num}: record at {b.addr:#x} issued before the first "
                           "descriptor's response")
            if b.b_cycle < 0 or b.b_cycle >= final.aw_cycle:
                self.error(f"frame {frame.num}: final descriptor before the response of "
                           f"{b.addr:#x}")

        # Words: every record word once, at the expected place, and nothing else
        written = {}
        for b in records:
            for i, word in enumerate(b.data):
                offset = b.addr - base + WORD * i
                written[offset] = written.get(offset, 0) + 1
                want = want_final.get(offset)
                if want is None:
                    self.error(f"frame {frame.num}: write outside the record areas at "
                               f"{offset:#x}")
                elif word != want:
                    self.error(f"frame {frame.num}: word at {offset:#x} is {word:#x}, "
                               f"expected {want:#x}")
        for offset in want_final:
            if offset >= HDR_OFF and written.get(offset) != 1:
                self.error(f"frame {frame.num}: word at {offset:#x} written "
                           f"{written.get(offset, 0)} times")
        for i, word in enumerate(final.data):
            if word != want_final[DESC_OFF + WORD * i]:
                self.error(f"frame {frame.num}: final descriptor word {i} {word:#x}, "
                           f"expected {want_final[DESC_OFF + WORD * i]:#x}")
        self.dut._log.info(
            f"frame {frame.num} entry {frame.index % RING_ENTRIES}: N {frame.n}, "
            f"{len(records)} record bursts, done at cycle {frame.done_cycle}, "
            f"error bit {int(record_errors)}")

    def check_ring(self, frames):
        done = [f for f in frames if not f.dropped]
        if self.prev["ring_wr"] != (self.completed_base + len(done)) % RING_MOD:
            self.error(f"RING_WR {self.prev['ring_wr']}, expected "
                       f"{(self.completed_base + len(done)) % RING_MOD}")
        for f in done:
            if f.done_cycle < 0:
                self.error(f"frame {f.num} did not complete")
        order = [f.done_cycle for f in done]
        if order != sorted(order):
            self.error("entries completed out of claim order")
        if self.events["frame"] != len(done):
            self.error(f"{self.events['frame']} frame events for {len(done)} entries")
        errors = sum(f.bus_error for f in done)
        if self.events["bus_error"] != errors:
            self.error(f"{self.events['bus_error']} bus error events, expected {errors}")
        drops = sum(f.dropped for f in frames)
        if self.events["drop"] != drops:
            self.error(f"{self.events['drop']} drop events, expected {drops}")


async def bench(dut, seed):
    dut._log.info(f"seed {seed}")
    tb = DmaBench(dut, seed)
    tb.quiet()
    cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start())
    await tb.start()
    return tb


async def run_frames(tb, frames):
    for frame in frames:
        await tb.claim(frame)
    await tb.wait_idle()
    tb.check_ring(frames)
    tb.check_errors()


@cocotb.test()
async def test_backpressure(dut):
    """Frames through a bus that stalls 30 % of cycles and answers up to 256 cycles late."""
    tb = await bench(dut, 11)
    tb.aw_stall = 0.3
    tb.w_stall = 0.3
    tb.resp_delay = (0, 256)
    tb.beat_rate = 0.6
    frames = [tb.make_frame() for _ in range(5)]
    frames.append(tb.make_frame(log_n=tb.log_n_max if tb.num_channels < 8 else 10))
    await run_frames(tb, frames)
    late = max(b.b_cycle - b.w_cycle for b in tb.bursts)
    dut._log.info(f"{len(frames)} frames written bit for bit, up to {tb.max_owed} bursts "
                  f"outstanding, responses up to {late} cycles after the last beat")
    assert tb.max_owed >= 4 and late > 200, "the bus did not hold responses back"


@cocotb.test()
async def test_throughput(dut):
    """A ready bus takes a beat every cycle while the chain offers one every cycle."""
    tb = await bench(dut, 12)
    tb.resp_delay = (4, 4)
    frame = tb.make_frame(log_n=min(tb.log_n_max, 10))
    await tb.claim(frame)
    await tb.wait_idle()
    tb.check_ring([frame])
    profile = [b for b in tb.bursts if b.addr - frame.entry_addr() >= PROFILE_OFF]
    first = min(b.aw_cycle for b in profile)
    last = max(b.w_cycle for b in profile)
    window = [b for b in tb.bursts if first <= b.w_cycle <= last]
    beats = sum(b.length for b in window)
    profile_beats = sum(b.length for b in profile)
    offered = tb.beat_cycles[-1] - tb.beat_cycles[0] + 1
    dut._log.info(f"{beats} beats ({profile_beats} of profiles) in {last - first + 1} cycles "
                  f"on the bus, {beats / (last - first + 1):.3f} beats a cycle; the chain's "
                  f"beats were taken in {offered} cycles, "
                  f"{len(tb.beat_cycles) / offered:.3f} a cycle")
    assert beats / (last - first + 1) > 0.95, "the DMA does not keep up with a ready bus"
    tb.check_errors()


@cocotb.test()
async def test_outstanding_limit(dut):
    """Responses held back 1,000 cycles stop the DMA at 32 bursts outstanding."""
    tb = await bench(dut, 16)
    tb.resp_delay = (1000, 1000)
    frames = [tb.make_frame(log_n=min(tb.log_n_max, 10)) for _ in range(2)]
    await run_frames(tb, frames)
    n = frames[0].n
    records = tb.num_channels * (n // 4 // MAX_BURST + 1)
    # The next frame's first descriptor goes out behind the records of the one before
    expected = min(MAX_OUTSTANDING, records + 1)
    dut._log.info(f"{tb.max_owed} bursts outstanding at most, {records} record bursts a frame")
    assert tb.max_owed == expected, f"{tb.max_owed} bursts outstanding, expected {expected}"


@cocotb.test()
async def test_ring_full(dut):
    """The 17th outstanding entry is dropped in its claim cycle and writes nothing."""
    tb = await bench(dut, 13)
    tb.resp_delay = (0, 8)
    frames = [tb.make_frame(log_n=8) for _ in range(RING_ENTRIES)]
    for frame in frames:
        await tb.claim(frame)
    await tb.wait_idle()
    writes = len(tb.bursts)
    extra = tb.make_frame(log_n=8)
    assert tb.prev["claim_ready"] and tb.prev["claim_drop"], "full ring not flagged"
    taken = await tb.claim(extra)
    assert not taken, "claim on a full ring was not dropped"
    frames.append(extra)
    await tb.cycles(50)
    assert len(tb.bursts) == writes, "dropped frame wrote to memory"
    assert tb.events["drop"] == 1, "no drop event"

    # Free one entry, and the next frame takes entry 0 again
    tb.ring_rd = 1
    await tb.cycles(1)
    again = tb.make_frame(log_n=8)
    assert await tb.claim(again), "claim refused after RING_RD moved"
    frames.append(again)
    await tb.wait_idle()
    assert again.index == RING_ENTRIES, f"took index {again.index}"
    tb.check_ring(frames)
    tb.check_errors()
    dut._log.info("ring full: 16 entries written, one dropped, entry 0 reused")


@cocotb.test()
async def test_bus_errors(dut):
    """SLVERR on a record, on the first descriptor and on the final descriptor."""
    tb = await bench(dut, 14)
    tb.aw_stall = 0.3
    tb.w_stall = 0.3
    tb.resp_delay = (0, 64)
    kinds = ["header", "profile", "clear", "final", ""]

    def rule(bench, burst):
        for frame in bench.live:
            offset = burst.addr - frame.entry_addr()
            if not 0 <= offset < frame.entry_bytes() or frame.fail_kind == "done":
                continue
            kind = frame.fail_kind
            desc = offset == DESC_OFF
            valid = desc and burst.data and (burst.data[0] >> 32) & 1
            hit = ((kind == "header" and HDR_OFF <= offset < PROFILE_OFF)
                   or (kind == "profile" and offset >= PROFILE_OFF)
                   or (kind == "clear" and desc and not valid)
                   or (kind == "final" and valid))
            if hit:
                frame.fail_kind = "done"
                return True
        return False

    tb.error_rule = rule
    frames = []
    for kind in kinds:
        frame = tb.make_frame(log_n=8)
        frame.fail_kind = kind
        frames.append(frame)
        await tb.claim(frame)
    await tb.wait_idle()
    tb.check_ring(frames)
    expected = [True, True, True, False, False]
    got = [f.error_bit for f in frames]
    assert got == expected, f"ERROR bits {got}, expected {expected}"
    assert tb.events["bus_error"] == 4, f"{tb.events['bus_error']} bus error events"
    tb.check_errors()
    dut._log.info("SLVERR on header, profile and first descriptor set ERROR; on the final, "
                  "BUS_ERRORS only")


@cocotb.test()
async def test_reset_mid_burst(dut):
    """A reset in mid-burst abandons the frame, and the next frames start from entry 0."""
    tb = await bench(dut, 15)
    tb.aw_stall = 0.3
    tb.w_stall = 0.3
    tb.resp_delay = (0, 128)
    frame = tb.make_frame(log_n=8)
    await tb.claim(frame)
    base = frame.entry_addr()

    def in_profile_burst():
        started = any(b.addr - base >= PROFILE_OFF for b in tb.bursts)
        return started and len(tb.w_open) >= 3

    for _ in range(20_000):
        await tb.cycles(1)
        if in_profile_burst():
            break
    assert in_profile_burst(), "no profile burst in progress"
    dut._log.info(f"reset at cycle {tb.cycle} with {len(tb.w_open)} beats of a burst sent")
    tb.live.clear()
    tb.frames.clear()
    await tb.reset()
    tb.claims = 0
    tb.events = {"frame": 0, "bus_error": 0, "drop": 0}
    tb.ring_rd = 0
    assert tb.prev["idle"] and tb.prev["ring_wr"] == 0, "block not idle after reset"
    writes = len(tb.bursts)
    await tb.cycles(20)
    assert len(tb.bursts) == writes, "write after reset without a claim"
    frames = [tb.make_frame(log_n=8) for _ in range(2)]
    await run_frames(tb, frames)
    assert frames[0].index == 0, "ring did not restart at entry 0"
    dut._log.info("two frames written after the reset")
