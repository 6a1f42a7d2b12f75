# Bichir-LRP clock timebase and register-port race tests

import collections
import random
from dataclasses import replace

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge

import blr_model as model
import test_corner as corner
import test_top as top
from blr_env import (
    CFG_PERIODS, CFG_PHASE, CTRL, CTRL_COMMIT, CTRL_GO, DELAY0, DROPS, ECHO_K, GAPS, IRQ_ALL, IRQ_DROP,
    IRQ_ENABLE, IRQ_GAP, IRQ_REJECT, IRQ_STATUS, NUM_BEAMS, RING_RD, RING_WR, ST_BUSY, ST_CHECK, ST_GAP,
    ST_PENDING, ST_REJECT, STATUS, WIN, LoopbackScene, PeriodicScene, random_pauses, small_config,
)

copy_cfg = corner.copy_cfg


# Register port driven by hand
class PortDriver:
    """Places register transfers at chosen edges and controls BREADY and
    RREADY. Edge e is the rising edge that samples what the bench drove in
    cycle e. A write is presented with AW and W together, and the next one
    once both were taken, so several writes can wait for their responses."""

    NAMES = ("awvalid", "awready", "wvalid", "wready", "bvalid", "bready", "arvalid", "arready", "rvalid",
             "rready")

    def __init__(self, bench):
        self.bench = bench
        self.dut = bench.dut
        # BREADY and RREADY: None leaves them to the bench's master, else a level or a function of the edge
        self.bready = None
        self.rready = None
        self.owned = {"w": False, "r": False}
        self.write_queue = collections.deque()
        self.read_queue = collections.deque()
        self.write = None
        self.read = None
        self.wait_b = collections.deque()
        self.wait_r = collections.deque()
        self.records = []
        self.errors = []
        self.task = cocotb.start_soon(self._run())

    def write_at(self, addr, data, edge=None):
        record = {"kind": "w", "addr": addr, "data": data, "edge": edge, "aw": None, "w": None,
                  "accepted": None, "b_edge": None, "bresp": None}
        self.write_queue.append(record)
        self.records.append(record)
        return record

    def read_at(self, addr, edge=None):
        record = {"kind": "r", "addr": addr, "edge": edge, "accepted": None, "r_edge": None, "rdata": None,
                  "rresp": None}
        self.read_queue.append(record)
        self.records.append(record)
        return record

    def busy(self):
        return any(record["kind"] == "w" and record["b_edge"] is None or
                   record["kind"] == "r" and record["r_edge"] is None for record in self.records)

    async def finish(self, limit=5000):
        # Wait for every response, then hand the port back to the bench's master
        planned = [record["edge"] for record in self.records if record["edge"] is not None]
        while planned and self.bench.n <= max(planned):
            await RisingEdge(self.dut.i_clk)
        for _ in range(limit):
            if not self.busy():
                break
            await RisingEdge(self.dut.i_clk)
        else:
            raise AssertionError(f"register transfers still open after {limit} cycles")
        await FallingEdge(self.dut.i_clk)
        self.bench.axil.write_if.b_channel.clear()
        self.bench.axil.read_if.r_channel.clear()
        assert not self.errors, self.errors[0]
        self.records = []

    def _level(self, control, edge):
        return int(control(edge)) if callable(control) else int(control)

    async def _run(self):
        dut = self.dut
        rising = RisingEdge(dut.i_clk)
        falling = FallingEdge(dut.i_clk)
        held = {}
        while True:
            await rising
            edge = self.bench.n - 1
            seen = {name: int(getattr(dut, f"s_axil_{name}").value) for name in self.NAMES}
            bresp = int(dut.s_axil_bresp.value) if seen["bvalid"] else None
            rdata = (int(dut.s_axil_rdata.value), int(dut.s_axil_rresp.value)) if seen["rvalid"] else None

            # Held responses must not change
            if "b" in held and (not seen["bvalid"] or bresp != held["b"]):
                self.errors.append(f"write response changed while BREADY was low (edge {edge})")
            if "r" in held and (not seen["rvalid"] or rdata != held["r"]):
                self.errors.append(f"read response changed while RREADY was low (edge {edge})")
            held = {}
            if seen["bvalid"] and not seen["bready"]:
                held["b"] = bresp
            if seen["rvalid"] and not seen["rready"]:
                held["r"] = rdata
                if seen["arvalid"] and seen["arready"]:
                    self.errors.append(f"read accepted at edge {edge} while a read response waits")

            # Handshakes of this edge
            if self.write is not None:
                for channel in ("aw", "w"):
                    if self.write[channel] is None and seen[f"{channel}valid"] and seen[f"{channel}ready"]:
                        self.write[channel] = edge
                if self.write["aw"] is not None and self.write["w"] is not None:
                    self.write["accepted"] = max(self.write["aw"], self.write["w"])
                    self.wait_b.append(self.write)
                    self.write = None
            if self.read is not None and seen["arvalid"] and seen["arready"]:
                self.read["accepted"] = edge
                self.wait_r.append(self.read)
                self.read = None
            # Responses to the bench's master, which shares the port between these transfers, are not ours
            if seen["bvalid"] and seen["bready"] and self.wait_b:
                record = self.wait_b.popleft()
                record["b_edge"], record["bresp"] = edge, bresp
            if seen["rvalid"] and seen["rready"] and self.wait_r:
                record = self.wait_r.popleft()
                record["r_edge"] = edge
                record["rdata"], record["rresp"] = rdata

            await falling
            following = edge + 1

            # Present the next transfers that are due
            if self.write is None and self.write_queue:
                due = self.write_queue[0]["edge"]
                if due is not None and due < following:
                    self.errors.append(f"write planned for edge {due} presented late")
                if due is None or due <= following:
                    self.write = self.write_queue.popleft()
            if self.read is None and self.read_queue:
                due = self.read_queue[0]["edge"]
                if due is not None and due < following:
                    self.errors.append(f"read planned for edge {due} presented late")
                if due is None or due <= following:
                    self.read = self.read_queue.popleft()
            # Drive only the channels this driver owns, so the bench's master can share the port
            write, read = self.write, self.read
            if write is not None:
                dut.s_axil_awaddr.value = write["addr"]
                dut.s_axil_awprot.value = 0
                dut.s_axil_wdata.value = write["data"] & 0xFFFFFFFF
                dut.s_axil_wstrb.value = 0xF
                dut.s_axil_awvalid.value = int(write["aw"] is None)
                dut.s_axil_wvalid.value = int(write["w"] is None)
                self.owned["w"] = True
            elif self.owned["w"]:
                dut.s_axil_awvalid.value = 0
                dut.s_axil_wvalid.value = 0
                self.owned["w"] = False
            if read is not None:
                dut.s_axil_araddr.value = read["addr"]
                dut.s_axil_arprot.value = 0
                dut.s_axil_arvalid.value = 1
                self.owned["r"] = True
            elif self.owned["r"]:
                dut.s_axil_arvalid.value = 0
                self.owned["r"] = False
            if self.bready is not None:
                dut.s_axil_bready.value = self._level(self.bready, following)
            if self.rready is not None:
                dut.s_axil_rready.value = self._level(self.rready, following)

    def close(self):
        self.task.cancel()
        dut = self.dut
        for name in ("awvalid", "wvalid", "arvalid"):
            getattr(dut, f"s_axil_{name}").value = 0
        dut.s_axil_bready.value = 1
        dut.s_axil_rready.value = 1


def first_rise(bench, begin):
    return top.first_rise(bench, begin)


async def wait_cycle(bench, cycle):
    while bench.n < cycle:
        await bench.cycles(min(64, max(1, cycle - bench.n)))


async def write_latency(bench, port):
    """Cycles from the edge that accepts a register write to the first cycle
    with o_irq high, measured by enabling a pending interrupt."""
    bad = replace(small_config(7), phase=127)
    await bench.write_config(bad)
    await bench.write_ctrl(commit=True)
    await bench.wait_check()
    assert await bench.read(IRQ_STATUS) & IRQ_REJECT, "no REJECT to measure with"
    await bench.write(IRQ_ENABLE, 0)
    await bench.cycles(4)
    edge = bench.n + 10
    record = port.write_at(IRQ_ENABLE, IRQ_REJECT, edge)
    await port.finish()
    await bench.cycles(16)
    rise = first_rise(bench, edge - 4)
    assert record["accepted"] == edge, f"write planned at edge {edge} accepted at {record['accepted']}"
    assert rise is not None, "o_irq did not follow IRQ_ENABLE"
    latency = rise - record["accepted"]
    assert 0 < latency < 16, f"o_irq {latency} cycles after the write"
    await bench.write(IRQ_ENABLE, 0)
    await bench.write(IRQ_STATUS, IRQ_ALL)
    bench.log.info("o_irq follows a register write %d cycles after its acceptance", latency)
    return latency


def spread_delays(rng, low=5, high=63):
    # Eight DELAY values with the given smallest and largest, in random beams
    delays = [low, high] + [rng.randint(low + 1, high - 1) for _ in range(NUM_BEAMS - 2)]
    rng.shuffle(delays)
    return delays


class ForcedScene(LoopbackScene):
    """Loopback scene with chosen samples forced: cycle -> (beam, value)."""

    def __init__(self, base):
        super().__init__(background=list(base.background), echoes=[list(item) for item in base.echoes],
                         noise=base.noise, rng=base.rng)
        self.forced = {}

    def sample(self, n, emit):
        values, packed = super().sample(n, emit)
        if n in self.forced:
            beam, value = self.forced[n]
            values = list(values)
            values[beam] = value
            packed = sum(item << (12 * index) for index, item in enumerate(values))
        return values, packed


async def wait_guard(bench, run):
    while run.n0 is None:
        await bench.cycles(4)


async def check_entries(bench, got):
    new = await bench.check_new_entries()
    if new:
        await bench.free_entries()
    got += new
    return got


# Clock timebase
@cocotb.test(timeout_time=40, timeout_unit="ms")
async def test_dr11_target(dut):
    """DR11: m = 12, D = 1, the smallest frame (15 periods), a target 3,000
    cycles away and one cycle without valid in mid-frame. That frame is
    discarded and counted, and the frames after it are exact with the return
    at lag 3,000."""
    bench = await top.setup(dut, 1_200_000)
    await bench.write(IRQ_ENABLE, IRQ_GAP)
    rng = random.Random(bench.seed + 201)
    cfg = model.FrameConfig(periods=15)
    assert model.check_config(cfg)[0] and top.min_periods(12, 1, cfg.win_len) == 15
    target = 3000
    scene = LoopbackScene()
    amplitudes = []
    for beam in range(NUM_BEAMS):
        scene.background[beam] = rng.randint(20, 1500)
        amplitudes.append(rng.randint(50, 2000))
        scene.echoes[beam] = [(target, amplitudes[beam])]
    bench.scene = scene
    clips = await top.read_clips(bench)
    run = await bench.start(cfg)
    begin = bench.n
    await wait_guard(bench, run)
    gap = run.frame_start(0) + cfg.frame_len // 2 + rng.randint(-5000, 5000)
    bench.add_gap(gap)
    bench.log.info("one cycle without valid at cycle %d, frame 0 runs from %d", gap, run.frame_start(0))
    got = await top.run_until(bench, run, 3, margin=2000)
    more, _ = await top.stop_watching(bench, run)
    got += more
    outcomes = await top.check_discards(bench, [run], got, clips, irq_from=begin)
    assert [outcome.complete for outcome in outcomes] == [False, True, True], "frame 0 alone is incomplete"
    scale = cfg.periods * cfg.chip_div
    for number, used, record, _, _ in got:
        for beam in range(NUM_BEAMS):
            top.check_delta(bench, record, used, beam, scene.background[beam] * scale,
                            [(target, amplitudes[beam] * scale)])
        bench.log.info("frame %d: every beam has its return at lag %d", number, target)
    await top.check_counters(bench, len(got), gaps=1)
    bench.assert_no_errors()


@cocotb.test(timeout_time=30, timeout_unit="ms")
async def test_window_edges(dut):
    """Gaps at the first and the last cycle of a receive window with DELAY
    different per beam, in the windows of two frames, in the guard before
    the first window, and just after the windows of a frame."""
    bench = await top.setup(dut, 600_000)
    await bench.write(IRQ_ENABLE, IRQ_GAP)
    rng = random.Random(bench.seed + 202)
    delays = spread_delays(rng, 5, 63)
    cfg = small_config(7, delay=delays)
    length = cfg.frame_len
    bench.scene, _ = top.echo_scene(cfg, rng, lags_per_beam=2)

    # First run: frame 0 complete, frames 1 and 2 share a gap, frame 3 loses its last window cycle
    clips = await top.read_clips(bench)
    run = await bench.start(cfg)
    begin = bench.n
    await wait_guard(bench, run)
    bench.add_gap(run.frame_start(0) + 4)
    bench.add_gap(run.frame_start(2) + 10)
    got = await top.run_until(bench, run, 4)
    bench.add_gap(run.frame_start(4) + 62)
    more, status = await top.stop_watching(bench, run)
    got += more
    outcomes = await top.check_discards(bench, [run], got, clips, irq_from=begin)
    assert [outcome.complete for outcome in outcomes] == [True, False, False, False]
    assert status & ST_GAP, f"STATUS {status:#x} at idle: the last frame was not counted first"
    await top.check_counters(bench, len(got), gaps=3)

    # Writing GAPS clears it and STATUS.GAP
    await bench.write(GAPS, 0)
    assert await bench.read(GAPS) == 0 and not await bench.read(STATUS) & ST_GAP, "GAPS write"
    await bench.write(IRQ_STATUS, IRQ_ALL)
    assert not int(dut.o_irq.value), "o_irq high after clearing GAP"

    # Second run: the first window cycle, and the cycles just after the windows of frames 1 and 3
    clips = await top.read_clips(bench)
    run = await bench.start(cfg)
    begin = bench.n
    await wait_guard(bench, run)
    bench.add_gap(run.frame_start(0) + 5)
    bench.add_gap(run.frame_start(1) + length + 63)
    more = await top.run_until(bench, run, 4)
    bench.add_gap(run.frame_start(4) + 63)
    rest, _ = await top.stop_watching(bench, run)
    more += rest
    outcomes = await top.check_discards(bench, [run], more, clips, irq_from=begin)
    assert [outcome.complete for outcome in outcomes] == [False, True, False, True]
    bench.assert_no_errors()


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def test_guard_gaps(dut):
    """Gaps in guards: past the windows of the frame before the guard they
    have no effect, inside them that frame is discarded. A frame with a gap
    and a configuration change at its end is followed by the guard."""
    bench = await top.setup(dut, 800_000)
    await bench.write(IRQ_ENABLE, IRQ_GAP)
    rng = random.Random(bench.seed + 203)
    delays = spread_delays(rng, 0, 63)
    first = small_config(7, delay=delays)
    phase = replace(first, phase=rng.randint(1, 126))
    longer = small_config(8, delay=list(delays))
    back = replace(first, phase=rng.randint(1, 126))
    bench.scene, _ = top.echo_scene(first, rng, lags_per_beam=2)
    clips = await top.read_clips(bench)
    runs = [await bench.start(first)]
    begin = bench.n

    # PHASE change: one guard period, gaps past the windows of the frame before it
    rel, _ = await corner.commit_in_frame(bench, runs[-1], phase)
    runs.append(corner.chain_run(bench, runs[-1], rel, phase))
    boundary = runs[-1].n0
    bench.add_gap(boundary + 63)
    bench.add_gap(boundary + 90, 20)
    bench.log.info("guard from %d: gaps at +63 and +90 to +109", boundary)

    # M change: a gap in the guard inside the windows of the frame before it
    rel, _ = await corner.commit_in_frame(bench, runs[-1], longer)
    runs.append(corner.chain_run(bench, runs[-1], rel, longer))
    boundary = runs[-1].n0
    bench.add_gap(boundary + 30)
    bench.log.info("guard from %d: gap at +30", boundary)

    # A gap in mid-frame and a change at the end of the same frame: the guard follows
    await wait_cycle(bench, runs[-1].frame_start(0))
    bench.add_gap(runs[-1].frame_start(0) + longer.frame_len // 3)
    rel, _ = await corner.commit_in_frame(bench, runs[-1], back)
    runs.append(corner.chain_run(bench, runs[-1], rel, back))
    assert runs[-1].guard == 3
    await wait_cycle(bench, runs[-1].frame_start(1) + 200)
    got = await bench.check_new_entries()
    got += await corner.finish_chain(bench, runs)
    outcomes = await top.check_discards(bench, runs, got, clips, irq_from=begin)
    lost = [outcome.number for outcome in outcomes if not outcome.complete]
    want = [runs[2].first_frame - 1, runs[3].first_frame - 1]
    assert lost == want, f"incomplete frames {lost}, want {want}"
    await top.check_counters(bench, len(got), gaps=2)
    bench.assert_no_errors()


@cocotb.test(timeout_time=30, timeout_unit="ms")
async def test_delay_overlap(dut):
    """DELAY changes between frames without a guard. From 40 to 10 the
    windows overlap, so a gap there discards both frames and a clipped sample
    there counts in both. From 10 to 40 a gap in the hole has no effect and a
    clipped sample there counts in neither."""
    bench = await top.setup(dut, 600_000)
    rng = random.Random(bench.seed + 204)
    far = small_config(7, delay=[40] * NUM_BEAMS)
    near = replace(far, delay=[10] * NUM_BEAMS)
    base, _ = top.echo_scene(far, rng, lags_per_beam=2)
    scene = ForcedScene(base)
    bench.scene = scene
    clips = await top.read_clips(bench)
    run = await bench.start(far)

    # From 40 to 10
    rel, _ = await corner.commit_in_frame(bench, run, near)
    boundary = run.frame_start(rel + 1)
    for index in range(rel + 1):
        run.fixed[index] = copy_cfg(far)
    run.fixed[rel + 1] = copy_cfg(near)
    bench.add_gap(boundary + 20)
    scene.forced[boundary + 30] = (2, model.ADC_MAX)
    scene.forced[boundary + 35] = (6, 0)
    overlap = rel

    # Back from 10 to 40, after a complete frame
    rel, _ = await corner.commit_in_frame(bench, run, far, after=overlap + 2)
    boundary = run.frame_start(rel + 1)
    for index in range(overlap + 2, rel + 1):
        run.fixed[index] = copy_cfg(near)
    for index in range(rel + 1, rel + 4):
        run.fixed[index] = copy_cfg(far)
    bench.add_gap(boundary + 20, 15)
    scene.forced[boundary + 12] = (2, model.ADC_MAX)
    scene.forced[boundary + 38] = (5, 0)
    got = await top.run_until(bench, run, rel + 3)
    await bench.stop()
    bench.finish_run(run)
    bench.check_emitter(run, stopped=True)
    got += await bench.check_new_entries()
    await bench.free_entries()
    outcomes = await top.check_discards(bench, [run], got, clips)
    lost = [outcome.number for outcome in outcomes if not outcome.complete]
    assert lost == [overlap, overlap + 1], f"incomplete frames {lost}, want {[overlap, overlap + 1]}"
    for beam in (2, 6):
        counted = [outcome.clips[beam] for outcome in outcomes[overlap:overlap + 2]]
        assert min(counted) >= 1, f"beam {beam}: the sample in the overlap is not in both frames {counted}"
    await top.check_counters(bench, len(got), gaps=2)
    bench.assert_no_errors()


@cocotb.test(timeout_time=30, timeout_unit="ms")
async def test_valid_low_frames(dut):
    """Valid low for several whole frames, then back: the emitter keeps its
    timing, the frames with the low stretch are discarded, the frames after
    it are exact, and none of the junk reaches a clip count. The register
    port has random BREADY and RREADY pauses."""
    bench = await top.setup(dut, 600_000, register_pauses=0.3)
    await bench.write(IRQ_ENABLE, IRQ_GAP)
    rng = random.Random(bench.seed + 205)
    cfg = small_config(7, delay=spread_delays(rng, 0, 63))
    bench.scene, _ = top.echo_scene(cfg, rng, lags_per_beam=2, noise=10)
    clips = await top.read_clips(bench)
    run = await bench.start(cfg)
    begin = bench.n
    await wait_guard(bench, run)
    low_from = run.frame_start(1) + 100
    low_to = run.frame_start(4) + 50
    bench.add_gap(low_from, low_to - low_from)
    got = await top.run_until(bench, run, 7)
    more, _ = await top.stop_watching(bench, run)
    got += more
    outcomes = await top.check_discards(bench, [run], got, clips, irq_from=begin)
    assert [outcome.complete for outcome in outcomes] == [True, False, False, False, False, True, True]
    await top.check_counters(bench, len(got), gaps=4)
    bench.log.info("%d register writes and %d reads under response pauses", bench.axil_counts["b"],
                   bench.axil_counts["r"])
    bench.assert_no_errors()


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def test_stop_gaps(dut):
    """Gaps after GO is cleared: inside the last frame's windows the frame is
    discarded before IDLE, just after them nothing happens. GO cleared in a
    guard with a gap inside the windows of the frame before it: that frame is
    discarded and nothing is written."""
    bench = await top.setup(dut, 600_000)
    await bench.write(IRQ_ENABLE, IRQ_GAP)
    rng = random.Random(bench.seed + 206)
    cfg = small_config(7, delay=spread_delays(rng, 0, 63))
    bench.scene, _ = top.echo_scene(cfg, rng, lags_per_beam=2)

    # Inside the last frame's windows
    clips = await top.read_clips(bench)
    run = await bench.start(cfg)
    begin = bench.n
    got = await top.run_until(bench, run, 2)
    end = run.frame_start(2)
    bench.add_gap(end + 30)
    more, status = await top.stop_watching(bench, run)
    got += more
    assert status & ST_GAP, f"STATUS {status:#x} at idle: the discard came after IDLE"
    rise = first_rise(bench, begin)
    assert rise is not None and rise <= end + 100 + 2, f"discard reported at {rise}, emitter stopped at {end}"
    outcomes = await top.check_discards(bench, [run], got, clips, irq_from=begin)
    assert [outcome.complete for outcome in outcomes] == [True, False]
    assert not any(bench.emit[end:bench.n]), "emitter high after the stop"
    await bench.write(GAPS, 0)
    await bench.write(IRQ_STATUS, IRQ_ALL)

    # Just after them
    clips = await top.read_clips(bench)
    run = await bench.start(cfg)
    begin = bench.n
    got = await top.run_until(bench, run, 2)
    end = run.frame_start(2)
    bench.add_gap(end + 63, 40)
    more, status = await top.stop_watching(bench, run)
    got += more
    assert not status & ST_GAP, f"STATUS {status:#x}: a gap after the windows counted"
    outcomes = await top.check_discards(bench, [run], got, clips, irq_from=begin)
    assert all(outcome.complete for outcome in outcomes)
    await bench.write(IRQ_STATUS, IRQ_ALL)

    # GO cleared in the guard after a change, with a gap in the windows of the frame before it
    clips = await top.read_clips(bench)
    wr = await bench.read(RING_WR)
    runs = [await bench.start(cfg)]
    begin = bench.n
    other = replace(cfg, phase=rng.randint(1, 126))
    rel, _ = await corner.commit_in_frame(bench, runs[-1], other)
    runs.append(corner.chain_run(bench, runs[-1], rel, other))
    boundary = runs[-1].n0
    bench.add_gap(boundary + 40)
    got = []
    while bench.n < boundary - 800:
        await bench.cycles(64)
        await check_entries(bench, got)
    await wait_cycle(bench, boundary + 2)
    await bench.write_ctrl(go=0)
    cut = bench.n + 4
    assert cut < boundary + runs[-1].cfg.period_len, "GO cleared after the guard"
    while True:
        status = await bench.read(STATUS)
        if not status & ST_BUSY:
            break
    assert status & ST_GAP, f"STATUS {status:#x} at idle: the frame before the guard was not counted"
    runs[-1].nframes = 0
    bench.check_emitter(runs[0], upto=boundary)
    bench.check_emitter(runs[-1], stopped=True, cut=cut)
    got += await bench.check_new_entries()
    await bench.free_entries()
    outcomes = await top.check_discards(bench, runs, got, clips, irq_from=begin)
    assert not outcomes[-1].complete, "the frame before the guard is complete"
    assert await bench.read(RING_WR) == (wr + len(got)) % 32
    bench.assert_no_errors()


# Long: random gaps at the target condition, register responses paused at random
@cocotb.test(timeout_time=80, timeout_unit="ms")
async def test_random_gaps(dut):
    """m = 12, D = 1, 16 periods with random bursts of gaps, some at frame
    boundaries: every discarded frame is counted against the model, and
    every written frame is exact."""
    bench = await top.setup(dut, 2_000_000)
    await bench.write(IRQ_ENABLE, IRQ_GAP)
    rng = random.Random(bench.seed + 207)
    cfg = model.FrameConfig(periods=16, delay=[rng.randint(0, 63) for _ in range(NUM_BEAMS)],
                            echo_k=rng.randint(3, 10))
    assert model.check_config(cfg)[0]
    bench.scene, _ = top.echo_scene(cfg, rng, lags_per_beam=2, noise=30)
    frames = 3
    clips = await top.read_clips(bench)
    run = await bench.start(cfg)
    begin = bench.n
    await wait_guard(bench, run)
    hit = rng.randrange(frames)
    for _ in range(rng.randint(1, 4)):
        bench.add_gap(run.frame_start(hit) + rng.randint(70, cfg.frame_len - 1), rng.randint(1, 50))
    # One more at a boundary of that frame, the end of the last one being the emitter stop
    edge = rng.choice([index for index in (hit, hit + 1) if index > 0])
    spot = run.frame_start(edge) + rng.choice((-1, 0, 1, 62, 63, 64))
    bench.add_gap(spot)
    bench.log.info("gaps in frame %d and at cycle %d (boundary %d %+d)", hit, spot, edge, spot - run.frame_start(edge))
    got = await top.run_until(bench, run, frames, margin=1000)
    more, _ = await top.stop_watching(bench, run)
    got += more
    outcomes = await top.check_discards(bench, [run], got, clips, irq_from=begin)
    lost = sum(not outcome.complete for outcome in outcomes)
    assert not outcomes[hit].complete and 1 <= lost < frames, f"{lost} frames discarded, gaps in frame {hit}"
    await top.check_counters(bench, len(got), gaps=lost)
    bench.log.info("%d of %d frames discarded, %d written exact", lost, frames, len(got))
    bench.assert_no_errors()


@cocotb.test(timeout_time=30, timeout_unit="ms")
async def test_gaps_write_race(dut):
    """A GAPS write swept across the cycle of a discard: a write in that
    cycle or before leaves GAPS at one with STATUS.GAP set, a later one
    clears both."""
    bench = await top.setup(dut, 600_000, register_pauses=0)
    port = PortDriver(bench)
    latency = await write_latency(bench, port)
    await bench.write(IRQ_ENABLE, IRQ_GAP)
    rng = random.Random(bench.seed + 208)
    cfg = small_config(7, delay=[rng.randint(0, 63) for _ in range(NUM_BEAMS)])
    bench.scene, _ = top.echo_scene(cfg, rng)
    run = await bench.start(cfg)
    await wait_guard(bench, run)

    # A gap in frame 0 dates the discard after the frame's end
    bench.add_gap(run.frame_start(0) + cfg.frame_len // 2)
    await wait_cycle(bench, run.frame_start(1) + 150)
    rise = first_rise(bench, run.frame_start(0))
    assert rise is not None, "no GAP interrupt"
    after_end = rise - run.frame_start(1)
    bench.log.info("a discard shows on o_irq %d cycles after the frame's last emitter cycle", after_end - 1)
    assert await bench.read(GAPS) == 1
    await bench.write(GAPS, 0)
    await bench.write(IRQ_STATUS, IRQ_ALL)

    trials = []
    frame = 2
    for offset in (0, 1, -1, 2, -2, 3, -3):
        bench.add_gap(run.frame_start(frame) + cfg.frame_len // 2)
        expected_rise = run.frame_start(frame + 1) + after_end
        record = port.write_at(GAPS, 0x5A5A5A5A, expected_rise - latency + offset)
        await port.finish()
        await wait_cycle(bench, expected_rise + 20)
        rise = first_rise(bench, run.frame_start(frame + 1) - 20)
        assert rise == expected_rise, f"frame {frame}: discard at {rise}, want {expected_rise}"
        # The write acts in the cycle of the discard when it is accepted latency cycles before o_irq rises
        acts = record["accepted"] + latency - rise
        gaps = await bench.read(GAPS)
        status = await bench.read(STATUS)
        trials.append((acts, gaps, bool(status & ST_GAP)))
        want = (1, True) if acts <= 0 else (0, False)
        assert (gaps, bool(status & ST_GAP)) == want, (
            f"GAPS write acting {acts} cycles after the discard: GAPS {gaps}, STATUS {status:#x}, want {want}")
        await bench.write(GAPS, 0)
        await bench.write(IRQ_STATUS, IRQ_ALL)
        frame += 2
        assert bench.n < run.frame_start(frame) + cfg.frame_len // 3, "trial ran into the next frame"
    bench.log.info("GAPS trials (write acts after the discard, GAPS, STATUS.GAP): %s", trials)
    assert any(acts == 0 for acts, _, _ in trials), "no write in the cycle of the discard"
    got = await bench.check_new_entries()
    await bench.free_entries()
    got += await top.stop_and_check(bench, run)
    lost = [outcome.number for outcome in bench.frame_outcomes(run) if not outcome.complete]
    assert [item[0] for item in got] == [number for number in range(run.nframes) if number not in lost]
    port.close()
    bench.assert_no_errors()


# Register port races
@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_read_write_same_cycle(dut):
    """A read and a write of one register issued in the same cycle: the read
    returns the value before the write, and the write takes effect."""
    bench = await top.setup(dut, 200_000, register_pauses=0)
    port = PortDriver(bench)
    rng = random.Random(bench.seed + 209)
    cases = [(ECHO_K, 0xFFF), (IRQ_ENABLE, 0x7F), (RING_RD, 0x1F), (DELAY0 + 12, 0x3F), (CFG_PERIODS, 0x1FFFF),
             (WIN, 0x0FFF0FFF), (CFG_PHASE, 0xFFF)]
    same = 0
    for _ in range(2):
        for addr, mask in cases:
            old = rng.getrandbits(32) & mask
            new = (old ^ rng.getrandbits(32) | 1) & mask if mask else 0
            await bench.write(addr, old)
            edge = bench.n + rng.randint(3, 9)
            write = port.write_at(addr, new, edge)
            read = port.read_at(addr, edge)
            await port.finish()
            want = old if read["accepted"] <= write["accepted"] else new
            same += read["accepted"] == write["accepted"]
            assert (read["rdata"], read["rresp"]) == (want, 0), (
                f"register {addr:#05x}: read at edge {read['accepted']}, write at {write['accepted']}, "
                f"data {read['rdata']}, want {want:#x}")
            assert write["bresp"] == 0
            assert await bench.read(addr) == new, f"register {addr:#05x}: write lost"

    # A write-one-to-clear bit and a counter
    bad = replace(small_config(7), phase=127)
    await bench.write_config(bad)
    await bench.write_ctrl(commit=True)
    await bench.wait_check()
    assert await bench.read(IRQ_STATUS) & IRQ_REJECT
    edge = bench.n + 5
    write = port.write_at(IRQ_STATUS, IRQ_REJECT, edge)
    read = port.read_at(IRQ_STATUS, edge)
    await port.finish()
    if read["accepted"] <= write["accepted"]:
        assert read["rdata"] & IRQ_REJECT, "read with the clear returned the bit cleared"
    assert not await bench.read(IRQ_STATUS) & IRQ_REJECT, "the clear was lost"
    same += read["accepted"] == write["accepted"]
    bench.log.info("%d of %d read and write pairs accepted in one cycle", same, 2 * len(cases) + 1)
    assert same, "no read and write of one register accepted in the same cycle"
    port.close()
    bench.assert_no_errors()


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_response_backpressure(dut):
    """BREADY held low: responses held stable, every write takes effect once,
    in order, with one response each. RREADY held low: the response holds,
    no further read is accepted, and a write accepted meanwhile takes effect
    without changing the held data. Then random pauses on both."""
    bench = await top.setup(dut, 200_000, register_pauses=0)
    bench.axil_checks = True
    port = PortDriver(bench)
    rng = random.Random(bench.seed + 210)
    masks = {ECHO_K: 0xFFF, DELAY0: 0x3F, DELAY0 + 28: 0x3F, WIN: 0x0FFF0FFF, CFG_PHASE: 0xFFF,
             IRQ_ENABLE: 0x7F, RING_RD: 0x1F}
    values = {addr: await bench.read(addr) for addr in masks}

    # BREADY held low
    port.bready = 0
    plan = [(ECHO_K, 0x111), (DELAY0, 7), (ECHO_K, 0x222), (WIN, 0x03000100), (CFG_PHASE, 55), (ECHO_K, 0x333),
            (DELAY0 + 28, 63), (DELAY0, 9), (RING_RD, 3), (ECHO_K, 0x444)]
    writes = [port.write_at(addr, value) for addr, value in plan]
    await bench.cycles(300)
    accepted = [record for record in writes if record["accepted"] is not None]
    assert accepted, "no write accepted while BREADY is low"
    assert not any(record["b_edge"] is not None for record in writes), "a response taken with BREADY low"
    assert int(dut.s_axil_bvalid.value), "BVALID dropped while BREADY is low"
    bench.log.info("%d writes accepted ahead of a held response", len(accepted))
    port.bready = random_pauses_at(rng, 0.5)
    await port.finish()
    edges = [record["b_edge"] for record in writes]
    assert all(record["bresp"] == 0 for record in writes), "a response was not OKAY"
    assert edges == sorted(edges) and len(set(edges)) == len(edges), "responses out of order"
    assert [record["accepted"] for record in writes] == sorted(record["accepted"] for record in writes)
    for addr, value in plan:
        values[addr] = value & masks[addr]
    for addr, want in values.items():
        assert await bench.read(addr) == want, f"register {addr:#05x} after the held writes"

    # RREADY held low
    port.bready = 1
    port.rready = 0
    first = port.read_at(ECHO_K)
    second = port.read_at(DELAY0)
    write = port.write_at(ECHO_K, 0x555)
    await bench.cycles(200)
    assert first["accepted"] is not None and first["r_edge"] is None, "first read"
    assert second["accepted"] is None, "a second read was accepted while a response waits"
    assert write["b_edge"] is not None and write["bresp"] == 0, "write not answered while a read waits"
    port.rready = 1
    await port.finish()
    assert (first["rdata"], first["rresp"]) == (values[ECHO_K], 0), f"held read returned {first['rdata']:#x}"
    assert (second["rdata"], second["rresp"]) == (values[DELAY0], 0), f"second read returned {second['rdata']:#x}"
    values[ECHO_K] = 0x555
    assert await bench.read(ECHO_K) == 0x555, "write accepted under a held read lost"

    # Random pauses on both, writes then reads
    port.bready = random_pauses_at(rng, 0.5)
    port.rready = random_pauses_at(rng, 0.5)
    writes = []
    for _ in range(40):
        addr = rng.choice(list(masks))
        value = rng.getrandbits(32)
        writes.append(port.write_at(addr, value))
        values[addr] = value & masks[addr]
    await port.finish()
    assert all(record["bresp"] == 0 for record in writes)
    reads = [(addr, port.read_at(addr)) for addr in list(masks) * 3]
    await port.finish()
    for addr, record in reads:
        assert (record["rdata"], record["rresp"]) == (values[addr], 0), (
            f"register {addr:#05x} reads {record['rdata']:#x}, want {values[addr]:#x}")
    bench.log.info("%d writes and %d reads under random response pauses", len(writes), len(reads))
    port.close()
    bench.assert_no_errors()


def random_pauses_at(rng, probability):
    # BREADY or RREADY per edge: low with the given probability
    return lambda edge: rng.random() >= probability


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def test_boundary_writes(dut):
    """Writes swept across the cycle of a frame boundary. A staged register
    write changes the staging copy only, and the boundary applies the pending
    copy as it was. A COMMIT leaves the boundary to the copy that was pending
    before it (or the active one), and its snapshot applies a frame later."""
    bench = await top.setup(dut, 1_000_000, register_pauses=0)
    port = PortDriver(bench)
    rng = random.Random(bench.seed + 211)
    base = small_config(7, delay=[rng.randint(0, 63) for _ in range(NUM_BEAMS)])
    bench.scene, _ = top.echo_scene(base, rng, lags_per_beam=2)
    run = await bench.start(base)
    await wait_guard(bench, run)
    offsets = [0, -1, 1, -2, 2, -3, 3, -4, 4]
    got = []

    def assign(upto, cfg):
        for index in range(upto + 1):
            run.fixed.setdefault(index, copy_cfg(cfg))

    def other_delays(cfg):
        return replace(cfg, delay=[(delay + rng.randint(1, 62)) % 64 for delay in cfg.delay])

    # Staged writes at the boundary after a commit
    active = base
    frame = 0
    for offset in offsets:
        pending = other_delays(active)
        rel, _ = await corner.commit_in_frame(bench, run, pending, need=1500, after=frame)
        boundary = run.frame_start(rel + 1)
        assign(rel, active)
        run.fixed[rel + 1] = copy_cfg(pending)
        beam = rng.randrange(NUM_BEAMS)
        value = (pending.delay[beam] + rng.randint(1, 62)) % 64
        record = port.write_at(DELAY0 + 4 * beam, value, boundary + offset)
        await port.finish()
        assert record["accepted"] == boundary + offset, f"write placed at {record['accepted']}"
        assert await bench.read(DELAY0 + 4 * beam) == value, "staged write not in the staging copy"
        active = pending
        frame = rel + 1
        await check_entries(bench, got)
    bench.log.info("staged writes at boundary offsets %s", offsets)

    # COMMIT at the boundary, first with nothing pending, then with the previous snapshot pending
    await wait_cycle(bench, run.frame_start(frame) + 300)
    current = frame
    pending = None
    for offset in offsets:
        staged = other_delays(pending or active)
        await bench.write_config(staged)
        boundary = run.frame_start(current + 1)
        assert bench.n < boundary - 200, "staging ran into the boundary"
        record = port.write_at(CTRL, CTRL_GO | CTRL_COMMIT, boundary + offset)
        await port.finish()
        assert record["accepted"] == boundary + offset, f"COMMIT placed at {record['accepted']}"
        if pending is not None:
            active = pending
        assign(current, active)
        run.fixed[current + 1] = copy_cfg(active)
        pending = staged
        current += 1
        await wait_cycle(bench, run.frame_start(current) + 300)
        await check_entries(bench, got)
    active = pending
    for index in range(current + 1, current + 4):
        run.fixed[index] = copy_cfg(active)
    await bench.stop()
    bench.finish_run(run)
    assert run.nframes <= current + 4, f"{run.nframes} frames timed"
    bench.check_emitter(run, stopped=True)
    got += await bench.check_new_entries()
    await bench.free_entries()
    numbers = [item[0] for item in got]
    assert numbers == list(range(run.nframes)), f"frames {numbers}"
    for number, used, *_ in got:
        assert used == run.fixed[number], f"frame {number} carried {used}, want {run.fixed[number]}"
    bench.log.info("%d frames, each with the copy that was pending at its boundary", len(got))
    port.close()
    bench.assert_no_errors()


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def test_ring_rd_claim(dut):
    """RING_RD writes swept across the cycle in which a frame claims an entry
    with the ring full: the claim uses the old value, so a write in that
    cycle or later drops the frame, and an earlier one lets it through."""
    bench = await top.setup(dut, 1_500_000, register_pauses=0)
    port = PortDriver(bench)
    latency = await write_latency(bench, port)
    await bench.write(IRQ_ENABLE, IRQ_DROP)
    cfg = small_config(7)
    bench.scene = PeriodicScene(top.random_waves(cfg, bench.np_rng), cfg.delay)
    run = await bench.start(cfg)

    # Sixteen entries with RING_RD held, then frame 16 is dropped
    got = []
    while len(got) < 16:
        await bench.cycles(64)
        got += await bench.check_new_entries()
    assert [item[0] for item in got] == list(range(16))
    await wait_cycle(bench, run.frame_start(17) + 300)
    rise = first_rise(bench, run.frame_start(16))
    assert rise is not None and await bench.read(DROPS) == 1, "frame 16 was not dropped"
    after_end = rise - run.frame_start(17)
    bench.log.info("a drop shows on o_irq %d cycles after the frame's end", after_end)
    await bench.write(IRQ_STATUS, IRQ_ALL)
    dropped = [16]

    # Trials: the ring is full, and RING_RD moves by one near the claim of frame k
    rd = 0
    frame = 17
    trials = []
    for offset in (0, -1, 1, -2, 2, -3):
        expected_rise = run.frame_start(frame + 1) + after_end
        assert bench.n + 100 < expected_rise - latency, "trial planned too late"
        record = port.write_at(RING_RD, (rd + 1) % 32, expected_rise - latency + offset)
        await port.finish()
        rd = (rd + 1) % 32
        await wait_cycle(bench, expected_rise + 30)
        rise = first_rise(bench, run.frame_start(frame + 1) - 20)
        acts = record["accepted"] + latency - expected_rise
        if rise is not None:
            assert rise == expected_rise, f"frame {frame}: drop at {rise}, want {expected_rise}"
            dropped.append(frame)
            await bench.write(IRQ_STATUS, IRQ_ALL)
        trials.append((acts, rise is not None))
        got += await bench.check_new_entries()
        frame += 2 if rise is not None else 1
    await bench.free_entries()
    bench.log.info("RING_RD trials (write acts after the drop cycle, dropped): %s", trials)
    for acts, drop in trials:
        if acts >= 0:
            assert drop, f"a RING_RD write acting {acts} cycles after the claim was seen by it"
        if acts <= -3:
            assert not drop, f"a RING_RD write acting {-acts} cycles before the claim was not seen"
    order = sorted(trials)
    assert all(a[1] <= b[1] for a, b in zip(order, order[1:])), f"outcomes not ordered in time: {order}"
    assert any(not drop for _, drop in trials), "no write was early enough to free the entry"
    got += await top.stop_and_check(bench, run)
    numbers = [item[0] for item in got]
    want = [number for number in range(run.nframes) if number not in dropped]
    assert numbers == want, f"frames {numbers}, want {want}"
    assert await bench.read(DROPS) == len(dropped), "DROPS count"
    assert await bench.read(RING_WR) == len(numbers) % 32
    port.close()
    bench.assert_no_errors()


def verdict(status):
    # REJECT and PENDING of a STATUS value
    return bool(status & ST_REJECT), bool(status & ST_PENDING)


def status_of(reject, pending):
    return (ST_REJECT if reject else 0) | (ST_PENDING if pending else 0)


async def read_spacing(port):
    # Smallest spacing of back-to-back reads that the port takes
    records = [port.read_at(STATUS) for _ in range(6)]
    await port.finish()
    edges = [record["accepted"] for record in records]
    return max(b - a for a, b in zip(edges, edges[1:]))


async def check_repetition(bench, port, periods, addr, offsets, state):
    """Commit PERIODS periods[0], wait 200 cycles, then commit periods[1]
    with a read of addr at each offset from the COMMIT's acceptance. Return
    the response time of the COMMIT and, by edge from its response, each
    read with the verdicts before and after the second check."""
    await bench.write(CFG_PERIODS, periods[0])
    await bench.write_ctrl(commit=True)
    await bench.cycles(200)
    first = await bench.read(STATUS)
    state["reject"] = periods[0] == 0
    state["pending"] = state["pending"] or not state["reject"]
    before = (state["reject"], state["pending"])
    assert first == status_of(*before), f"STATUS {first:#x} 200 cycles after the COMMIT of PERIODS {periods[0]}"

    # Second commit with the reads placed around it
    await bench.write(CFG_PERIODS, periods[1])
    edge = bench.n + 8
    write = port.write_at(CTRL, CTRL_COMMIT, edge)
    reads = [port.read_at(addr, edge + offset) for offset in offsets]
    await port.finish()
    assert write["accepted"] == edge, f"COMMIT planned at edge {edge} accepted at {write['accepted']}"
    assert all(record["accepted"] == record["edge"] for record in reads), "a read was not taken at its edge"
    assert all(record["rresp"] == 0 for record in reads)
    await wait_cycle(bench, edge + max(offsets) + 200)

    # Verdict of the second check by the rules of the specification
    state["reject"] = periods[1] == 0
    state["pending"] = state["pending"] or not state["reject"]
    final = (state["reject"], state["pending"])
    status = await bench.read(STATUS)
    assert status == status_of(*final), f"STATUS {status:#x} after the COMMIT of PERIODS {periods[1]}"
    seen = {record["accepted"] - write["b_edge"]: (record["rdata"], before, final) for record in reads}
    return write["b_edge"] - write["accepted"], seen


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_check_status_timing(dut):
    """A failing check after a passing one and the reverse, with a STATUS
    read and a CTRL read at every edge from the COMMIT to past the check's
    end: every read with CHECK or COMMIT clear shows REJECT and PENDING of
    the finished check, and the two bits clear in the same cycle."""
    bench = await top.setup(dut, 400_000, register_pauses=0)
    port = PortDriver(bench)
    # The bench's master takes at most two responses that it did not ask for, so hold the ready signals high
    port.bready = 1
    port.rready = 1
    good = model.FrameConfig(m=7, chip_div=1, poly=0x89, periods=30, bg_lo=100, bg_hi=120)
    assert model.check_config(good)[0], model.check_config(good)[1]
    assert not model.check_config(replace(good, periods=0))[0]
    assert await bench.read(STATUS) == 0, "STATUS not zero after reset"
    await bench.write_config(good)

    # Reads from the COMMIT's acceptance to past the longest check, in as many repetitions as a read takes cycles
    stride = await read_spacing(port)
    assert 1 <= stride <= 8, f"reads taken {stride} cycles apart"
    longest = good.n + 8
    span = longest + 32
    bench.log.info("reads %d cycles apart, so %d repetitions cover every edge of %d", stride, stride, span)
    state = {"reject": False, "pending": False}

    for name, periods in (("failing after passing", (30, 0)), ("passing after failing", (0, 30))):
        found = {STATUS: {}, CTRL: {}}
        responses = set()
        for addr in (STATUS, CTRL):
            for phase in range(stride):
                response, seen = await check_repetition(bench, port, periods, addr, range(phase, span, stride),
                                                        state)
                responses.add(response)
                found[addr].update(seen)
        assert len(responses) == 1, f"{name}: COMMIT responses {sorted(responses)} cycles after acceptance"
        lowest = -responses.pop()
        for addr in (STATUS, CTRL):
            assert set(found[addr]) == set(range(lowest, lowest + span)), (
                f"{name}: register {addr:#05x} not read at every edge")

        # STATUS: CHECK clears once, and from then on shows the verdict of the finished check
        ended = None
        checking = []
        shown = set()
        for offset in sorted(found[STATUS]):
            status, before, final = found[STATUS][offset]
            assert not status & ~(ST_CHECK | ST_REJECT | ST_PENDING), f"{name}: STATUS {status:#x}"
            assert verdict(status) in (before, final), (
                f"{name}: STATUS {status:#x} at edge {offset:+d} of the COMMIT response shows neither "
                f"the previous verdict {before} nor the finished one {final}")
            if status & ST_CHECK:
                checking.append(offset)
            if offset < 0:
                continue
            if status & ST_CHECK:
                assert ended is None, f"{name}: CHECK set again at edge {offset:+d} after clearing at {ended:+d}"
                shown.add("finished" if verdict(status) == final and final != before else "previous")
                continue
            ended = offset if ended is None else ended
            assert verdict(status) == final, (
                f"{name}: STATUS {status:#x} at edge {offset:+d} of the COMMIT response has CHECK clear "
                f"with REJECT {int(verdict(status)[0])} PENDING {int(verdict(status)[1])}, "
                f"want {int(final[0])} {int(final[1])} of the finished check")
        assert checking, f"{name}: no read saw CHECK set"
        assert ended is not None, f"{name}: no read saw CHECK clear after the COMMIT response"
        assert ended <= longest + 1, f"{name}: CHECK cleared {ended} cycles after the COMMIT response"

        # CTRL.COMMIT follows CHECK edge for edge
        for offset in sorted(found[CTRL]):
            ctrl, _, final = found[CTRL][offset]
            status = found[STATUS][offset][0]
            assert not ctrl & ~CTRL_COMMIT, f"{name}: CTRL {ctrl:#x}"
            assert bool(ctrl & CTRL_COMMIT) == bool(status & ST_CHECK), (
                f"{name}: at edge {offset:+d} of the COMMIT response CTRL reads {ctrl:#x} and STATUS {status:#x}")
            if offset >= 0 and not ctrl & CTRL_COMMIT:
                assert verdict(status) == final, (
                    f"{name}: COMMIT clear at edge {offset:+d} before the verdict of the finished check")
        commits = [ctrl & CTRL_COMMIT for ctrl, _, _ in found[CTRL].values()]
        assert any(commits), f"{name}: no read saw COMMIT set"
        assert not all(commits), f"{name}: no read saw COMMIT clear"
        bench.log.info("%s: CHECK and COMMIT set from edge %+d to %+d of the COMMIT response (%s verdict "
                       "meanwhile), clear from %+d with the finished verdict", name, min(checking), max(checking),
                       " and ".join(sorted(shown)), ended)
    port.close()
    bench.assert_no_errors()
