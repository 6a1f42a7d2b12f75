# DMA unit tests

import math
import random
from collections import deque
from dataclasses import dataclass, field

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge
from cocotbext.axi import AxiWriteBus
from cocotbext.axi.axi_channels import AxiAWSink, AxiBSource, AxiBTransaction, AxiWSink

CLOCK_NS = 10
NUM_BEAMS = 8
RING_ENTRIES = 16
RING_IDX_MOD = 32
HDR_OFF = 0x80
HDR_STRIDE = 0x80
HDR_WORDS = 16
PROF_OFF = 0x1000
PROF_STRIDE = 0x8000
ENTRY_BYTES = 0x41000
CLIP_W = 28
RESP_OKAY = 0
RESP_SLVERR = 2


@dataclass
class Header:
    e1: int
    e2: int
    mean_int: int
    mean_frac: int
    noise_int: int
    noise_frac: int
    echo_count: int
    echoes: list  # (lag, offset, amplitude) for all four slots


@dataclass
class Frame:
    num: int
    m: int
    chip_div: int
    periods: int
    bg_lo: int
    bg_hi: int
    diag: bool
    ring_base: int  # bits 31:12
    ring_stride: int  # bits 31:12
    clip: list
    prof: list = field(default_factory=list)  # per beam: list of (m1, m2), or samples
    hdr: list = field(default_factory=list)


def twos(value, bits):
    return value & ((1 << bits) - 1)


def random_header(rng):
    echoes = [(rng.getrandbits(12), rng.randint(-128, 128), rng.getrandbits(32) - (1 << 31))
              for _ in range(4)]
    return Header(
        e1=rng.randint(-128, 127),
        e2=rng.randint(-128, 127),
        mean_int=rng.getrandbits(64) - (1 << 63),
        mean_frac=rng.getrandbits(40),
        noise_int=rng.getrandbits(64),
        noise_frac=rng.getrandbits(40),
        echo_count=rng.randint(0, 4),
        echoes=echoes,
    )


def random_frame(rng, num, m, diag=False, samples=4096, ring_base=0x00100, ring_stride=0x41):
    n = (1 << m) - 1
    frame = Frame(num=num, m=m, chip_div=rng.choice([1, 2, 4, 8]), periods=rng.randint(1, 65536),
                  bg_lo=rng.randint(0, n // 2), bg_hi=rng.randint(n // 2, n - 1), diag=diag,
                  ring_base=ring_base, ring_stride=ring_stride,
                  clip=[rng.getrandbits(CLIP_W) for _ in range(NUM_BEAMS)])
    for _ in range(NUM_BEAMS):
        if diag:
            # Upper bits of m1 and all of m2 carry junk that must not reach memory
            frame.prof.append([(rng.getrandbits(12) | rng.getrandbits(20) << 12, rng.getrandbits(32))
                               for _ in range(samples)])
        else:
            frame.prof.append([(rng.getrandbits(32), rng.getrandbits(32)) for _ in range(n)])
        frame.hdr.append(random_header(rng))
    return frame


def entry_address(frame, index):
    return (frame.ring_base << 12) + (index % RING_ENTRIES) * (frame.ring_stride << 12)


def descriptor_words(frame, valid, error):
    word0 = (frame.num | int(valid) << 32 | int(error) << 33 | int(frame.diag) << 34
             | frame.m << 40 | frame.chip_div << 48)
    word1 = frame.periods | frame.bg_lo << 32 | frame.bg_hi << 48
    return [word0, word1]


def header_words(frame, beam):
    hdr = frame.hdr[beam]
    words = [0] * HDR_WORDS
    if frame.diag:
        words[0] = beam << 24 | frame.clip[beam] << 32
        return words
    words[0] = (twos(hdr.e1, 8) | twos(hdr.e2, 8) << 8 | hdr.echo_count << 16 | beam << 24
                | frame.clip[beam] << 32)
    words[1] = twos(hdr.mean_int, 64)
    words[2] = hdr.mean_frac
    words[3] = hdr.noise_int
    words[4] = hdr.noise_frac
    for j in range(hdr.echo_count):
        lag, offset, amplitude = hdr.echoes[j]
        words[8 + j] = lag | twos(offset, 16) << 16 | twos(amplitude, 32) << 32
    return words


def expected_records(frame, index):
    """Words of the entry other than the descriptor, by byte address."""
    base = entry_address(frame, index)
    words = {}
    for beam in range(NUM_BEAMS):
        for i, value in enumerate(header_words(frame, beam)):
            words[base + HDR_OFF + beam * HDR_STRIDE + 8 * i] = value
        area = base + PROF_OFF + beam * PROF_STRIDE
        if frame.diag:
            samples = [m1 & 0xFFF for m1, _ in frame.prof[beam]]
            for k in range(math.ceil(len(samples) / 4)):
                value = 0
                for lane, sample in enumerate(samples[4 * k:4 * k + 4]):
                    value |= sample << (16 * lane)
                words[area + 8 * k] = value
        else:
            for lag, (m1, m2) in enumerate(frame.prof[beam]):
                words[area + 8 * lag] = m1 | m2 << 32
    return words


class Subordinate:
    """Write memory with random ready, delayed in-order responses and injected errors."""

    def __init__(self, dut, rng, ready_prob=1.0, max_delay=0):
        self.dut = dut
        self.rng = rng
        self.ready_prob = ready_prob
        self.max_delay = max_delay
        self.fixed_delay = False
        self.errors = {}  # byte address: how many writes to it pass before one fails
        self.cycle = 0
        bus = AxiWriteBus.from_prefix(dut, "axi")
        self.aw = AxiAWSink(bus.aw, dut.clk, dut.rst_n, reset_active_level=False)
        self.w = AxiWSink(bus.w, dut.clk, dut.rst_n, reset_active_level=False)
        self.b = AxiBSource(bus.b, dut.clk, dut.rst_n, reset_active_level=False)
        self.aw.queue_occupancy_limit = 64
        self.w.queue_occupancy_limit = 64
        self.aw.set_pause_generator(self._pauses())
        self.w.set_pause_generator(self._pauses())
        self.due = deque()
        self.pending = None  # [byte address, response, beats still to come]
        cocotb.start_soon(self._count())
        cocotb.start_soon(self._accept())
        cocotb.start_soon(self._respond())

    def restart(self):
        """Forget every burst in flight, as a subordinate reset with the unit does."""
        self.pending = None
        self.due.clear()
        self.errors.clear()
        self.aw.clear()
        self.w.clear()
        self.b.clear()

    def _pauses(self):
        while True:
            yield self.rng.random() >= self.ready_prob

    async def _count(self):
        while True:
            await RisingEdge(self.dut.clk)
            self.cycle += 1

    async def _accept(self):
        # Poll the channel queues every cycle, so that a reset can drop a burst halfway
        while True:
            await RisingEdge(self.dut.clk)
            while True:
                if self.pending is None:
                    if self.aw.empty():
                        break
                    aw = self.aw.recv_nowait()
                    addr = int(aw.awaddr)
                    resp = RESP_OKAY
                    if addr in self.errors:
                        if self.errors[addr] == 0:
                            del self.errors[addr]
                            resp = RESP_SLVERR
                        else:
                            self.errors[addr] -= 1
                    self.pending = [addr, resp, int(aw.awlen) + 1]
                while self.pending[2] and not self.w.empty():
                    self.w.recv_nowait()
                    self.pending[2] -= 1
                if self.pending[2]:
                    break
                delay = self.max_delay if self.fixed_delay else self.rng.randint(0, self.max_delay)
                self.due.append((self.cycle + delay, self.pending[1]))
                self.pending = None

    async def _respond(self):
        while True:
            await RisingEdge(self.dut.clk)
            while self.due and self.due[0][0] <= self.cycle:
                _, resp = self.due.popleft()
                await self.b.send(AxiBTransaction(bid=0, bresp=resp))


@dataclass
class Burst:
    aw_cycle: int
    addr: int
    length: int
    attrs: tuple
    data: list = field(default_factory=list)
    strobes: list = field(default_factory=list)
    lasts: list = field(default_factory=list)
    beat_cycles: list = field(default_factory=list)
    b_cycle: int = -1
    resp: int = -1


class Monitor:
    """Record every handshake of the write master and the unit's events."""

    def __init__(self, dut):
        self.dut = dut
        self.cycle = 0
        self.bursts = []
        self.beats = []
        self.responses = []
        self.ev_frame = []
        self.ev_bus_error = []
        self.ev_drop = []
        self.idle_ready = []
        self.reset_faults = 0
        cocotb.start_soon(self._run())

    def clear(self):
        self.bursts.clear()
        self.beats.clear()
        self.responses.clear()
        self.ev_frame.clear()
        self.ev_bus_error.clear()
        self.ev_drop.clear()
        self.idle_ready.clear()

    async def _run(self):
        dut = self.dut
        while True:
            await ReadOnly()
            if not int(dut.rst_n.value):
                if int(dut.axi_awvalid.value) or int(dut.axi_wvalid.value) or int(dut.axi_bready.value):
                    self.reset_faults += 1
            else:
                if int(dut.axi_awvalid.value) and int(dut.axi_awready.value):
                    attrs = (int(dut.axi_awid.value), int(dut.axi_awsize.value),
                             int(dut.axi_awburst.value), int(dut.axi_awlock.value),
                             int(dut.axi_awcache.value), int(dut.axi_awprot.value))
                    self.bursts.append(Burst(self.cycle, int(dut.axi_awaddr.value),
                                             int(dut.axi_awlen.value) + 1, attrs))
                if int(dut.axi_wvalid.value) and int(dut.axi_wready.value):
                    self.beats.append((int(dut.axi_wdata.value), int(dut.axi_wstrb.value),
                                       int(dut.axi_wlast.value), self.cycle))
                elif int(dut.axi_wready.value):
                    self.idle_ready.append(self.cycle)
                if int(dut.axi_bvalid.value) and int(dut.axi_bready.value):
                    self.responses.append((self.cycle, int(dut.axi_bresp.value)))
                if int(dut.ev_frame.value):
                    self.ev_frame.append((self.cycle, int(dut.ev_bus_error.value)))
                if int(dut.ev_bus_error.value):
                    self.ev_bus_error.append(self.cycle)
                if int(dut.ev_drop.value):
                    self.ev_drop.append(self.cycle)
            await RisingEdge(dut.clk)
            self.cycle += 1

    def assemble(self):
        """Give every burst its beats and response, in address order."""
        position = 0
        for burst in self.bursts:
            burst.data, burst.strobes, burst.lasts, burst.beat_cycles = [], [], [], []
            for data, strobe, last, cycle in self.beats[position:position + burst.length]:
                burst.data.append(data)
                burst.strobes.append(strobe)
                burst.lasts.append(last)
                burst.beat_cycles.append(cycle)
            position += burst.length
        for burst, (cycle, resp) in zip(self.bursts, self.responses):
            burst.b_cycle = cycle
            burst.resp = resp
        return position


class Bench:
    def __init__(self, dut, seed, ready_prob=1.0, max_delay=0, chain_prob=1.0, stream_prob=1.0):
        self.dut = dut
        self.rng = random.Random(seed)
        self.chain_prob = chain_prob
        self.stream_prob = stream_prob
        self.sub = Subordinate(dut, random.Random(seed + 1), ready_prob, max_delay)
        self.mon = Monitor(dut)
        self.abort = False
        self.beam_done = None
        self.claimed = []  # (frame, ring index)
        self.dropped = []
        self.claims = 0

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start())
        dut.rst_n.value = 0
        for name in ("frame_valid", "chain_ready", "prof_valid", "hdr_valid", "ring_rd",
                     "frame_num", "frame_m", "frame_chip_div", "frame_periods", "frame_bg_lo",
                     "frame_bg_hi", "frame_diag", "frame_ring_base", "frame_ring_stride",
                     "frame_clip", "prof_beam", "prof_lag", "prof_m1", "prof_m2", "prof_last",
                     "hdr_beam", "hdr_e1", "hdr_e2", "hdr_mean_int", "hdr_mean_frac",
                     "hdr_noise_int", "hdr_noise_frac", "hdr_echo_count", "hdr_echo_lag",
                     "hdr_echo_offset", "hdr_echo_amplitude"):
            getattr(dut, name).value = 0
        await ClockCycles(dut.clk, 8)
        dut.rst_n.value = 1
        await RisingEdge(dut.clk)
        cocotb.start_soon(self._chain_ready())

    async def _chain_ready(self):
        while True:
            self.dut.chain_ready.value = int(self.rng.random() < self.chain_prob)
            await RisingEdge(self.dut.clk)

    async def hand_over(self, frame):
        """Present the frame until it fires, then report whether it was dropped."""
        dut = self.dut
        dut.frame_num.value = frame.num
        dut.frame_m.value = frame.m
        dut.frame_chip_div.value = frame.chip_div
        dut.frame_periods.value = frame.periods
        dut.frame_bg_lo.value = frame.bg_lo
        dut.frame_bg_hi.value = frame.bg_hi
        dut.frame_diag.value = int(frame.diag)
        dut.frame_ring_base.value = frame.ring_base
        dut.frame_ring_stride.value = frame.ring_stride
        dut.frame_clip.value = sum(c << (CLIP_W * b) for b, c in enumerate(frame.clip))
        dut.frame_valid.value = 1
        while True:
            await ReadOnly()
            fired = int(dut.frame_fire.value)
            dropped = int(dut.frame_drop.value)
            await RisingEdge(dut.clk)
            if fired:
                break
        dut.frame_valid.value = 0
        if dropped:
            self.dropped.append(frame)
        else:
            self.claimed.append((frame, self.claims))
            self.claims += 1
        return not dropped

    async def _stream_profiles(self, frame, beam_done):
        dut = self.dut
        for beam in range(NUM_BEAMS):
            items = frame.prof[beam]
            for lag, (m1, m2) in enumerate(items):
                while self.rng.random() >= self.stream_prob:
                    dut.prof_valid.value = 0
                    await RisingEdge(dut.clk)
                dut.prof_valid.value = 1
                dut.prof_beam.value = beam
                dut.prof_lag.value = lag
                dut.prof_m1.value = m1
                dut.prof_m2.value = m2
                dut.prof_last.value = int(lag == len(items) - 1)
                while True:
                    await ReadOnly()
                    accepted = int(dut.prof_ready.value)
                    await RisingEdge(dut.clk)
                    if self.abort:
                        # Drop valid, so that an item taken in this edge is not offered again
                        dut.prof_valid.value = 0
                        return
                    if accepted:
                        break
            beam_done.put_nowait(beam)
        dut.prof_valid.value = 0

    async def _stream_headers(self, frame, beam_done):
        dut = self.dut
        for _ in range(NUM_BEAMS):
            beam = await beam_done.get()
            if beam is None:
                return
            hdr = frame.hdr[beam]
            await ClockCycles(dut.clk, self.rng.randint(0, 20))
            dut.hdr_valid.value = 1
            dut.hdr_beam.value = beam
            dut.hdr_e1.value = twos(hdr.e1, 8)
            dut.hdr_e2.value = twos(hdr.e2, 8)
            dut.hdr_mean_int.value = twos(hdr.mean_int, 64)
            dut.hdr_mean_frac.value = hdr.mean_frac
            dut.hdr_noise_int.value = hdr.noise_int
            dut.hdr_noise_frac.value = hdr.noise_frac
            dut.hdr_echo_count.value = hdr.echo_count
            dut.hdr_echo_lag.value = sum(e[0] << (12 * j) for j, e in enumerate(hdr.echoes))
            dut.hdr_echo_offset.value = sum(twos(e[1], 16) << (16 * j) for j, e in enumerate(hdr.echoes))
            dut.hdr_echo_amplitude.value = sum(twos(e[2], 32) << (32 * j) for j, e in enumerate(hdr.echoes))
            while True:
                await ReadOnly()
                accepted = int(dut.hdr_ready.value)
                await RisingEdge(dut.clk)
                if self.abort:
                    dut.hdr_valid.value = 0
                    return
                if accepted:
                    break
            dut.hdr_valid.value = 0

    async def run_frame(self, frame):
        """Hand over a frame and, if claimed, stream its records."""
        if not await self.hand_over(frame):
            self.dut._log.info("frame %d dropped", frame.num)
            return False
        self.beam_done = cocotb.queue.Queue()
        headers = cocotb.start_soon(self._stream_headers(frame, self.beam_done))
        await self._stream_profiles(frame, self.beam_done)
        await headers
        if self.abort:
            return True
        self.dut._log.info("frame %d streamed", frame.num)
        return True

    async def reset(self):
        """Reset the unit and the subordinate together in the middle of whatever runs."""
        dut = self.dut
        self.abort = True
        self.beam_done.put_nowait(None)
        await ClockCycles(dut.clk, 2)
        dut.rst_n.value = 0
        dut.frame_valid.value = 0
        dut.prof_valid.value = 0
        dut.hdr_valid.value = 0
        dut.ring_rd.value = 0
        await ClockCycles(dut.clk, 4)
        self.sub.restart()
        self.mon.clear()
        self.claimed.clear()
        self.dropped.clear()
        self.claims = 0
        self.abort = False
        await ClockCycles(dut.clk, 4)
        dut.rst_n.value = 1
        await RisingEdge(dut.clk)

    async def drain(self, limit=20000):
        """Wait for the unit to report idle with every response in."""
        dut = self.dut
        for _ in range(limit):
            await ReadOnly()
            idle = int(dut.idle.value)
            await RisingEdge(dut.clk)
            if idle:
                await ClockCycles(dut.clk, 2)
                return
        raise AssertionError("unit did not return to idle")

    def check(self, error_frames=(), final_errors=()):
        """Check every burst against the record layout and the write-order rules."""
        mon = self.mon
        assert mon.reset_faults == 0, "valid or bready high during reset"
        beats = mon.assemble()
        assert beats == len(mon.beats), f"{len(mon.beats) - beats} write beats without an address"
        assert len(mon.responses) == len(mon.bursts), "responses and bursts differ in number"
        for burst in mon.bursts:
            assert burst.attrs == (0, 3, 1, 0, 0b0011, 0), f"burst attributes {burst.attrs}"
            assert 1 <= burst.length <= 16, f"burst of {burst.length} beats"
            assert (burst.addr & 0xFFF) + 8 * burst.length <= 0x1000, f"burst at {burst.addr:#x} crosses 4 KiB"
            assert burst.addr % 8 == 0
            assert all(s == 0xFF for s in burst.strobes), "partial write strobes"
            assert burst.lasts == [0] * (burst.length - 1) + [1], f"WLAST pattern {burst.lasts}"

        # Split the burst stream into entries by their descriptors
        position = 0
        for number, (frame, index) in enumerate(self.claimed):
            base = entry_address(frame, index)
            clear = mon.bursts[position]
            assert clear.addr == base and clear.length == 2, (
                f"frame {frame.num}: first write {clear.addr:#x} is not its descriptor at {base:#x}")
            assert clear.data == descriptor_words(frame, False, False), (
                f"frame {frame.num}: invalidating descriptor {[hex(d) for d in clear.data]}")
            end = position + 1
            while not (mon.bursts[end].addr == base and mon.bursts[end].length == 2):
                end += 1
            final = mon.bursts[end]
            records = mon.bursts[position + 1:end]
            error = any(b.resp != RESP_OKAY for b in mon.bursts[position:end])
            assert error == (number in error_frames), f"frame {frame.num}: test error plan"
            assert final.data == descriptor_words(frame, True, error), (
                f"frame {frame.num}: final descriptor {[hex(d) for d in final.data]}")

            # Records only after the invalidating response, final only after every response
            for burst in records:
                assert burst.aw_cycle > clear.b_cycle, (
                    f"frame {frame.num}: write at {burst.addr:#x} before the descriptor response")
            for burst in mon.bursts[:end]:
                assert final.aw_cycle > burst.b_cycle, (
                    f"frame {frame.num}: final descriptor before the response to {burst.addr:#x}")

            # Every record word exactly once, with the expected value
            written = {}
            for burst in records:
                for i, value in enumerate(burst.data):
                    address = burst.addr + 8 * i
                    assert base <= address < base + ENTRY_BYTES, f"frame {frame.num}: write outside entry"
                    assert address not in written, f"frame {frame.num}: word {address:#x} written twice"
                    written[address] = value
            expected = expected_records(frame, index)
            missing = sorted(set(expected) - set(written))
            extra = sorted(set(written) - set(expected))
            assert not missing, f"frame {frame.num}: {len(missing)} words missing, first {missing[0]:#x}"
            assert not extra, f"frame {frame.num}: {len(extra)} stray words, first {extra[0]:#x}"
            wrong = [a for a in expected if written[a] != expected[a]]
            assert not wrong, (f"frame {frame.num}: {len(wrong)} wrong words, first {wrong[0]:#x} "
                               f"{written[wrong[0]]:#x} != {expected[wrong[0]]:#x}")

            # The final descriptor's response completes the entry
            done = mon.ev_frame[number]
            assert done[0] == final.b_cycle + 1, f"frame {frame.num}: completion event timing"
            bus_error = error or final.resp != RESP_OKAY
            assert done[1] == int(bus_error), f"frame {frame.num}: bus error event {done[1]}"
            assert (number in final_errors) == (final.resp != RESP_OKAY)
            position = end + 1
            self.dut._log.info("frame %d checked: entry %d, %d record words, error %d",
                               frame.num, index % RING_ENTRIES, len(written), int(bus_error))

        assert position == len(mon.bursts), f"{len(mon.bursts) - position} bursts after the last entry"
        assert len(mon.ev_frame) == len(self.claimed), "completion events"
        assert len(mon.ev_drop) == len(self.dropped), "drop events"
        assert len(mon.ev_bus_error) == sum(e for _, e in mon.ev_frame)
        assert int(self.dut.ring_wr.value) == len(self.claimed) % RING_IDX_MOD, "RING_WR"


@cocotb.test()
async def test_frames_m7(dut):
    """Three m = 7 frames on a stalling bus with delayed responses."""
    bench = Bench(dut, seed=7, ready_prob=0.7, max_delay=256, chain_prob=0.5, stream_prob=0.8)
    await bench.start()
    for num in range(3):
        stride = [0x41, 0x50, 0x41][num]
        frame = random_frame(bench.rng, num, 7, ring_base=0x00200 + num, ring_stride=stride)
        assert await bench.run_frame(frame)
    await bench.drain()
    bench.check()


@cocotb.test()
async def test_diag(dut):
    """Diagnostic frames of 4,096 samples and of counts that leave a partial last word."""
    bench = Bench(dut, seed=11, ready_prob=0.7, max_delay=64, stream_prob=0.9)
    await bench.start()
    for num, samples in enumerate([4096, 3175, 3174, 3073]):
        frame = random_frame(bench.rng, num, 7, diag=True, samples=samples)
        assert await bench.run_frame(frame)
    await bench.drain()
    bench.check()


@cocotb.test()
async def test_ring_full(dut):
    """Sixteen entries fill the ring, the next frame drops and one more fits after a read."""
    bench = Bench(dut, seed=23, ready_prob=1.0, max_delay=4)
    await bench.start()
    for num in range(16):
        frame = random_frame(bench.rng, num, 7, ring_base=0x00400, ring_stride=0x41)
        assert await bench.run_frame(frame)
    await bench.drain()
    assert int(dut.frame_drop.value) == 1, "ring-full flag not set with 16 entries outstanding"
    dropped = random_frame(bench.rng, 16, 7, ring_base=0x00400, ring_stride=0x41)
    writes = len(bench.mon.bursts)
    assert not await bench.run_frame(dropped)
    await ClockCycles(dut.clk, 50)
    assert len(bench.mon.bursts) == writes, "a dropped frame wrote to memory"
    assert len(bench.mon.ev_drop) == 1, "drop event"

    # Free one entry, the next claim wraps onto entry 0
    dut.ring_rd.value = 1
    await ClockCycles(dut.clk, 2)
    assert int(dut.frame_drop.value) == 0, "ring-full flag stuck after a read"
    frame = random_frame(bench.rng, 17, 7, ring_base=0x00400, ring_stride=0x41)
    assert await bench.run_frame(frame)
    await bench.drain()
    assert int(dut.frame_drop.value) == 1, "ring-full flag after refilling"
    bench.check()


@cocotb.test()
async def test_bus_errors(dut):
    """Error responses on a header, on an invalidating descriptor and on a final descriptor."""
    bench = Bench(dut, seed=31, ready_prob=0.8, max_delay=100)
    await bench.start()
    plans = ["header", "none", "clear", "final", "none"]
    for num, plan in enumerate(plans):
        frame = random_frame(bench.rng, num, 7, ring_base=0x00800, ring_stride=0x41)
        base = entry_address(frame, num)
        if plan == "header":
            bench.sub.errors[base + HDR_OFF + 3 * HDR_STRIDE] = 0
        elif plan == "clear":
            bench.sub.errors[base] = 0
        elif plan == "final":
            bench.sub.errors[base] = 1
        assert await bench.run_frame(frame)
        await bench.drain()
    bench.check(error_frames={0, 2}, final_errors={3})


@cocotb.test()
async def test_throughput_m12(dut):
    """An m = 12 frame on a ready bus with 256-cycle responses keeps the write channel busy."""
    bench = Bench(dut, seed=41, ready_prob=1.0, max_delay=256)
    bench.sub.fixed_delay = True
    await bench.start()
    frame = random_frame(bench.rng, 0, 12, ring_base=0x01000, ring_stride=0x41)
    assert await bench.run_frame(frame)
    await bench.drain(limit=5000)
    bench.check()
    mon = bench.mon
    first = mon.bursts[1].aw_cycle
    last = mon.bursts[-1].aw_cycle
    beats = sum(b.length for b in mon.bursts[1:-1])
    utilization = beats / (last - first)
    dut._log.info("write channel: %d record beats in %d cycles, %.3f", beats, last - first, utilization)
    assert utilization > 0.95, f"write channel utilization {utilization:.3f}"


@cocotb.test()
async def test_sustain_m12_stalls(dut):
    """An m = 12 frame with 30% not-ready cycles and responses up to 256 cycles late."""
    bench = Bench(dut, seed=53, ready_prob=0.7, max_delay=256)
    await bench.start()
    frame = random_frame(bench.rng, 0, 12, ring_base=0x02000, ring_stride=0x41)
    assert await bench.run_frame(frame)
    await bench.drain(limit=5000)
    bench.check()

    # Count ready cycles that found no data while the records were being written
    mon = bench.mon
    first = mon.bursts[1].aw_cycle + 8
    last = mon.bursts[-2].beat_cycles[-1]
    idle = sum(1 for cycle in mon.idle_ready if first <= cycle <= last)
    beats = sum(1 for burst in mon.bursts[1:-1] for cycle in burst.beat_cycles if first <= cycle <= last)
    share = idle / (idle + beats)
    dut._log.info("write channel: %d beats and %d idle ready cycles, %.4f idle", beats, idle, share)
    assert share < 0.01, f"write channel idle in {share:.4f} of its ready cycles"


@cocotb.test()
async def test_reset_mid_frame(dut):
    """A reset in the middle of a frame, with the subordinate reset too, leaves a clean ring."""
    bench = Bench(dut, seed=61, ready_prob=0.7, max_delay=200)
    await bench.start()
    frame = random_frame(bench.rng, 0, 7, ring_base=0x00300, ring_stride=0x41)
    task = cocotb.start_soon(bench.run_frame(frame))
    await ClockCycles(dut.clk, 900)
    assert len(bench.mon.bursts) > 10, "reset came before the frame was under way"
    await bench.reset()
    await task
    dut._log.info("reset in the middle of frame 0, %d cycles after its start", 900)
    for num in range(1, 3):
        frame = random_frame(bench.rng, num, 7, ring_base=0x00300, ring_stride=0x41)
        assert await bench.run_frame(frame)
    await bench.drain()
    bench.check()


@cocotb.test()
async def test_outstanding_limit(dut):
    """Responses 700 cycles late hold exactly 32 bursts in flight and no more."""
    bench = Bench(dut, seed=71, ready_prob=1.0, max_delay=700)
    bench.sub.fixed_delay = True
    await bench.start()
    frame = random_frame(bench.rng, 0, 8, ring_base=0x00500, ring_stride=0x41)
    assert await bench.run_frame(frame)
    await bench.drain()
    bench.check()

    # Replay the handshakes to find the largest number of bursts owed at once
    events = sorted([(b.aw_cycle, 1) for b in bench.mon.bursts] + [(b.b_cycle, -1) for b in bench.mon.bursts],
                    key=lambda e: (e[0], e[1]))
    owed = peak = 0
    for _, step in events:
        owed += step
        peak = max(peak, owed)
    dut._log.info("at most %d bursts outstanding", peak)
    assert peak == 32, f"peak of {peak} outstanding bursts"
