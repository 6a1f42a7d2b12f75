# Bichir-LRP throughput and timing tests

import bisect
import random
from dataclasses import replace

import galois
import numpy as np

import cocotb

import blr_model as model
from blr_env import (
    BUS_ERRORS, CFG_MODE, CFG_PERIODS, CFG_PHASE, CFG_POLY, CTRL, DELAY0, DROPS, ECHO_K, FRAMES, IRQ_ENABLE,
    IRQ_FRAME, IRQ_IDLE, IRQ_STATUS, NUM_BEAMS, OVERRUNS, PRIMITIVE, RING_BASE, RING_STRIDE, ST_BUSY,
    ST_RUNNING, STATUS, WIN, Bench, PeriodicScene, Run,
)


class PortLog:
    """Cycle stamps of W handshakes, register write addresses and o_irq
    rises, taken in the bench's own per-cycle monitor."""

    def __init__(self, bench, beats=False, registers=False):
        self.bench = bench
        self.beats = beats
        self.registers = registers
        self.w_cycles = []
        self.axil_aw = []
        self.irq_rises = []
        self.irq = 0
        self.inner = bench._monitor_axi
        bench._monitor_axi = self._monitor

    def _monitor(self):
        bench = self.bench
        dut = bench.dut
        if self.beats and int(dut.m_axi_wvalid.value) and int(dut.m_axi_wready.value):
            self.w_cycles.append(bench.cycle)
        if self.registers and int(dut.s_axil_awvalid.value) and int(dut.s_axil_awready.value):
            self.axil_aw.append((bench.cycle, int(dut.s_axil_awaddr.value)))
        irq = int(dut.o_irq.value)
        if irq and not self.irq:
            self.irq_rises.append(bench.cycle)
        self.irq = irq
        self.inner()

    def beat_cycles(self):
        # Cycle of every beat of every burst, bursts in the order of their addresses
        cycles = iter(self.w_cycles)
        out = []
        for burst in self.bench.bursts:
            stamps = []
            for _ in range(len(burst.data)):
                stamps.append(next(cycles))
            out.append(stamps)
        return out


class FixedDelay:
    """Stands in for the response delay's random source: every response
    waits exactly the longest delay."""

    def randint(self, low, high):
        return high


class NoisyScene(PeriodicScene):
    """Periodic echo scene plus fresh noise on every sample, so that no two
    frames carry the same samples."""

    def __init__(self, waves, delay, noise, rng, length=1 << 18):
        super().__init__(waves, delay)
        self.noise = noise
        self.rng = rng
        self.length = length
        self.values = None

    def guard_found(self, run):
        super().guard_found(run)
        base = np.asarray(self.rows, dtype=np.int64)
        reps = -(-self.length // self.period)
        values = np.tile(base, (reps, 1))[:self.length]
        values = values + self.rng.integers(-self.noise, self.noise + 1, values.shape)
        self.values = np.clip(values, 0, model.ADC_MAX)
        shifts = np.asarray([12 * beam for beam in range(4)], dtype=np.int64)
        self.low = (self.values[:, :4] << shifts).sum(axis=1)
        self.high = (self.values[:, 4:] << shifts).sum(axis=1)

    def sample(self, n, emit):
        if self.values is None:
            return self.idle_row, self.idle_packed
        index = (n - self.n0) % self.length
        return self.values[index], int(self.low[index]) | (int(self.high[index]) << 48)


async def setup(dut, cycles, **logged):
    bench = Bench(dut)
    bench.start_watchdog(cycles)
    await bench.reset()
    await bench.read_id_options()
    log = PortLog(bench, **logged)
    return bench, log


def dense_waves(cfg, rng):
    """One period per beam: a background and a few echoes of the code at
    random lags, with some beams uniform over the full range."""
    length = cfg.period_len
    code = np.repeat(np.asarray(model.code_bits(cfg.m, cfg.poly, cfg.phase), dtype=np.int64), cfg.chip_div)
    waves = []
    for beam in range(NUM_BEAMS):
        if beam % 4 == 3:
            wave = rng.integers(0, 4096, length)
        else:
            wave = np.full(length, int(rng.integers(100, 1500)), dtype=np.int64)
            for _ in range(int(rng.integers(1, 5))):
                wave += int(rng.integers(20, 600)) * np.roll(code, int(rng.integers(0, length)))
        waves.append(np.clip(wave, 0, model.ADC_MAX))
    return waves


def noisy_scene(bench, cfg, noise=60):
    return NoisyScene(dense_waves(cfg, bench.np_rng), cfg.delay, noise, bench.np_rng)


def full_window(m, chip_div=1, **kwargs):
    # Widest window and the shortest frame that the check accepts
    n = (1 << m) - 1
    need = 8 * model.TRANSFORM_SLOT[m] + n
    periods = -(-need // (n * chip_div))
    cfg = model.FrameConfig(m=m, chip_div=chip_div, periods=periods, poly=PRIMITIVE[m], bg_lo=0, bg_hi=n - 1,
                            **kwargs)
    ok, reasons = model.check_config(cfg)
    assert ok, f"m = {m}: {reasons}"
    shorter = replace(cfg, periods=periods - 1)
    assert periods == 1 or not model.check_config(shorter)[0], f"m = {m}: {periods - 1} periods also pass"
    return cfg


def sample_offset(bench):
    # Cycle of sample n is n + offset while i_adc_valid stays high
    return bench.cycle - bench.n + 1


def final_descriptor(bench, frame_num, index, cfg):
    base = model.entry_address(cfg, index)
    for number, burst in enumerate(bench.bursts):
        if burst.addr == base and burst.data:
            word = burst.data[0]
            if (word >> model.DESC_VALID_BIT) & 1 and word & 0xFFFFFFFF == frame_num:
                return number, burst
    raise AssertionError(f"no final descriptor for frame {frame_num}")


async def check_counters(bench, frames):
    seen = {name: await bench.read(addr) for name, addr in
            (("FRAMES", FRAMES), ("DROPS", DROPS), ("OVERRUNS", OVERRUNS), ("BUS_ERRORS", BUS_ERRORS))}
    bench.log.info("counters %s", seen)
    assert seen == {"FRAMES": frames, "DROPS": 0, "OVERRUNS": 0, "BUS_ERRORS": 0}, (
        f"counters {seen}, want {frames} frames and no drop, overrun or bus error")


async def run_frames(bench, log, cfg, scene, frames, limit):
    """Run exactly frames frames back to back with an interrupt handler
    that takes one entry per FRAME interrupt, then go idle. Returns the
    chain time of every frame."""
    await bench.write(IRQ_STATUS, 0x3F)
    await bench.write(IRQ_ENABLE, IRQ_FRAME)
    offset = sample_offset(bench)
    rises_before = len(log.irq_rises)
    bench.scene = scene
    run = await bench.start(cfg)
    start = bench.cycle
    got = []
    stopped = False
    while len(got) < frames:
        await bench.cycles(32)
        assert bench.cycle - start < limit, f"only {len(got)} of {frames} entries after {limit} cycles"
        if not stopped and run.n0 is not None and bench.n >= run.frame_start(frames - 1) + 64:
            # Clear GO in the last frame, so that exactly frames frames are timed
            await bench.write_ctrl(go=0)
            stopped = True
            bench.log.info("GO cleared at sample %d, in frame %d", bench.n, run.first_frame + frames - 1)
        if int(bench.dut.o_irq.value):
            # The last frame's response also ends the run, so IDLE may come with it
            status = await bench.read(IRQ_STATUS)
            assert status & ~IRQ_IDLE == IRQ_FRAME, f"IRQ_STATUS {status:#x} in the handler, want FRAME only"
            await bench.write(IRQ_STATUS, IRQ_FRAME)
            new = await bench.check_new_entries()
            assert len(new) == 1, f"one interrupt brought {len(new)} entries"
            got += new
            await bench.free_entries()
    await bench.wait_irq_bit(IRQ_IDLE, limit)
    status = await bench.read(STATUS)
    assert not status & (ST_BUSY | ST_RUNNING), f"STATUS {status:#x} with IDLE set"
    assert sample_offset(bench) == offset, "a sample was skipped, the cycle stamps no longer hold"
    bench.finish_run(run)
    assert run.nframes == frames, f"{run.nframes} frames timed, want {frames}"
    bench.check_emitter(run, stopped=True)
    rest = await bench.check_new_entries()
    assert not rest, f"{len(rest)} entries arrived after the last interrupt"
    numbers = [item[0] for item in got]
    assert numbers == list(range(run.first_frame, run.first_frame + frames)), f"frames {numbers}"
    await check_counters(bench, run.first_frame + frames)
    rises = log.irq_rises[rises_before:]
    assert len(rises) == frames, f"{len(rises)} interrupts for {frames} frames"

    # Chain time: last emitter sample of the frame to the final descriptor's response
    chains = []
    for frame_num, index, used in bench.frames_checked[-frames:]:
        rel = frame_num - run.first_frame
        end_cycle = run.frame_start(rel + 1) - 1 + offset
        _, burst = final_descriptor(bench, frame_num, index, used)
        irq = next(cycle for cycle in rises if cycle >= burst.b_cycle)
        chain = burst.b_cycle - end_cycle
        margin = used.frame_len - chain
        chains.append((frame_num, chain, margin, irq - end_cycle))
        bench.log.info("frame %d: ends at cycle %d, final response at %d, interrupt at %d: "
                       "chain %d cycles, margin %d of %d (%.1f%%)", frame_num, end_cycle, burst.b_cycle, irq,
                       chain, margin, used.frame_len, 100.0 * margin / used.frame_len)
    for frame_num, chain, margin, _ in chains:
        assert margin > 0, f"frame {frame_num}: chain of {chain} cycles exceeds the frame of {cfg.frame_len}"
    return run, got, chains


@cocotb.test(timeout_time=80, timeout_unit="ms")
async def test_target_rate(dut):
    """Eight beams at m = 12, D = 1, 16 periods and the default window under
    30% AWREADY and WREADY stalls and responses up to 256 cycles late:
    three frames back to back, every record exact, no overrun or drop, one
    interrupt per frame and each frame's chain within its frame."""
    bench, log = await setup(dut, 400_000)
    bench.set_stalls(aw=0.3, w=0.3, b_delay=256)
    cfg = model.FrameConfig(m=12, chip_div=1, periods=16)
    assert model.check_config(cfg)[0]
    bench.log.info("m = 12, %d periods, frame of %d samples, window %d lags", cfg.periods, cfg.frame_len,
                   cfg.win_len)
    _, _, chains = await run_frames(bench, log, cfg, noisy_scene(bench, cfg), 3, 380_000)
    bench.log.info("chain times %s, smallest margin %d cycles", [chain for _, chain, _, _ in chains],
                   min(margin for _, _, margin, _ in chains))
    bench.assert_no_errors()


@cocotb.test(timeout_time=80, timeout_unit="ms")
async def test_full_window(dut):
    """m = 12 with the window over all 4,095 lags and the smallest PERIODS the
    check accepts, on a ready bus: no overrun, records exact."""
    bench, log = await setup(dut, 400_000)
    bench.set_stalls(b_delay=16)
    cfg = full_window(12)
    bench.log.info("m = 12, window 0 to %d, smallest PERIODS %d, frame of %d samples", cfg.bg_hi,
                   cfg.periods, cfg.frame_len)
    assert cfg.periods == 16, f"smallest PERIODS {cfg.periods}, the specification gives 16"
    _, _, chains = await run_frames(bench, log, cfg, noisy_scene(bench, cfg), 3, 380_000)
    bench.log.info("chain times %s", [chain for _, chain, _, _ in chains])
    bench.assert_no_errors()


async def min_frame(dut, m, frames=4):
    bench, log = await setup(dut, 450_000)
    bench.set_stalls(b_delay=8)
    cfg = full_window(m, delay=[random.Random(bench.seed + m).randint(0, 63) for _ in range(NUM_BEAMS)])
    bench.log.info("m = %d, window 0 to %d, smallest PERIODS %d, frame of %d samples, 8 x t_x + W = %d",
                   m, cfg.bg_hi, cfg.periods, cfg.frame_len, 8 * model.TRANSFORM_SLOT[m] + cfg.win_len)
    _, _, chains = await run_frames(bench, log, cfg, noisy_scene(bench, cfg), frames, 420_000)
    bench.log.info("m = %d: chain times %s, smallest margin %d cycles", m, [chain for _, chain, _, _ in chains],
                   min(margin for _, _, margin, _ in chains))
    bench.assert_no_errors()


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_min_frame_m7(dut):
    """Shortest accepted frame at m = 7 with the widest window."""
    await min_frame(dut, 7)


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_min_frame_m8(dut):
    """Shortest accepted frame at m = 8 with the widest window."""
    await min_frame(dut, 8)


@cocotb.test(timeout_time=30, timeout_unit="ms")
async def test_min_frame_m9(dut):
    """Shortest accepted frame at m = 9 with the widest window."""
    await min_frame(dut, 9)


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def test_min_frame_m10(dut):
    """Shortest accepted frame at m = 10 with the widest window."""
    await min_frame(dut, 10)


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def test_min_frame_m11(dut):
    """Shortest accepted frame at m = 11 with the widest window."""
    await min_frame(dut, 11)


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def test_bus_utilization(dut):
    """Ready bus with every response 256 cycles late at m = 10: the write
    channel carries at least 0.9 beats per cycle while a profile streams."""
    bench, log = await setup(dut, 200_000, beats=True)
    bench.set_stalls(b_delay=256)
    bench.ram.b_channel.rng = FixedDelay()
    n = (1 << 10) - 1
    cfg = replace(full_window(10), bg_lo=(n + 1) // 2)
    need = 8 * model.TRANSFORM_SLOT[10] + cfg.win_len
    cfg = replace(cfg, periods=-(-need // n))
    assert model.check_config(cfg)[0]
    run, got, _ = await run_frames(bench, log, cfg, noisy_scene(bench, cfg), 2, 180_000)

    stamps = log.beat_cycles()
    assert len(log.w_cycles) == sum(len(burst.data) for burst in bench.bursts), "W beats and bursts disagree"
    late = [burst.b_cycle - stamps[number][-1] for number, burst in enumerate(bench.bursts)]
    bench.log.info("write response delay after the last beat: %d to %d cycles", min(late), max(late))
    assert min(late) >= 256, f"a response came {min(late)} cycles after its last beat"

    worst = 1.0
    for frame_num, index, used in bench.frames_checked:
        base = model.entry_address(used, index)
        first_data = last_data = None
        for beam in range(NUM_BEAMS):
            low = base + model.PROF_OFF + model.PROF_STRIDE * beam
            high = low + 8 * used.n
            cycles = sorted(stamp for number, burst in enumerate(bench.bursts) if low <= burst.addr < high
                            for stamp in stamps[number])
            assert len(cycles) == used.n, f"frame {frame_num} beam {beam}: {len(cycles)} profile beats"
            span = cycles[-1] - cycles[0] + 1
            # Every beat on the channel in that span counts, whatever its address
            beats = bisect.bisect_right(log.w_cycles, cycles[-1]) - bisect.bisect_left(log.w_cycles, cycles[0])
            ratio = beats / span
            worst = min(worst, ratio)
            bench.log.info("frame %d beam %d: profile from cycle %d to %d, %d beats in %d cycles, %.3f beats "
                           "per cycle", frame_num, beam, cycles[0], cycles[-1], beats, span, ratio)
            first_data = cycles[0] if first_data is None else min(first_data, cycles[0])
            last_data = cycles[-1] if last_data is None else max(last_data, cycles[-1])
        beats = bisect.bisect_right(log.w_cycles, last_data) - bisect.bisect_left(log.w_cycles, first_data)
        bench.log.info("frame %d: %d beats from the first to the last profile beat, %d cycles, %.3f overall",
                       frame_num, beats, last_data - first_data + 1, beats / (last_data - first_data + 1))
    bench.log.info("lowest write-channel utilization in a profile stream %.3f", worst)
    assert worst >= 0.9, f"write-channel utilization {worst:.3f} below 0.9"
    bench.assert_no_errors()


# Configure and go
def register_writes(cfg):
    writes = [
        (CFG_MODE, (cfg.m & 0xF) | ((cfg.chip_div & 0xF) << 8)),
        (CFG_PERIODS, cfg.periods),
        (CFG_POLY, cfg.poly),
        (CFG_PHASE, cfg.phase),
        (WIN, (cfg.bg_lo & 0xFFF) | ((cfg.bg_hi & 0xFFF) << 16)),
        (ECHO_K, cfg.echo_k),
        (RING_BASE, cfg.ring_base),
        (RING_STRIDE, cfg.ring_stride),
    ]
    writes += [(DELAY0 + 4 * beam, cfg.delay[beam]) for beam in range(NUM_BEAMS)]
    return writes


async def stage_and_go(bench, log, cfg, last):
    """Queue every staging write with the register last just before GO, so
    that the two reach the port back to back, and track the run as
    Bench.start does."""
    writes = register_writes(cfg)
    writes.sort(key=lambda item: item[0] == last)
    writes.append((CTRL, 1))
    run = Run(cfg=replace(cfg, delay=list(cfg.delay)), prev_period_len=bench.active_period_len,
              first_frame=sum(item.nframes for item in bench.runs if item.nframes is not None))
    bench.runs.append(run)
    seen_before = len(log.axil_aw)
    events = [bench.axil.init_write(addr, (value & 0xFFFFFFFF).to_bytes(4, "little")) for addr, value in writes]
    for event in events:
        await event.wait()
        assert int(event.data.resp) == 0, "staging write refused"
    bench.go = 1
    bench.diag = 0
    bench.staged = replace(cfg, delay=list(cfg.delay))
    bench.active_period_len = cfg.period_len
    accepted = log.axil_aw[seen_before:]
    assert [addr & 0xFFC for _, addr in accepted] == [addr for addr, _ in writes], "register writes out of order"
    gap = accepted[-1][0] - accepted[-2][0]
    bench.log.info("register %#05x accepted at cycle %d and GO at cycle %d (%d apart)", last, accepted[-2][0],
                   accepted[-1][0], gap)
    return run, gap


async def configured_run(bench, log, cfg, last, frames=2):
    bench.scene = PeriodicScene(dense_waves(cfg, bench.np_rng), cfg.delay)
    run, gap = await stage_and_go(bench, log, cfg, last)
    got = []
    start = bench.cycle
    while len(got) < frames:
        await bench.cycles(64)
        got += await bench.check_new_entries()
        await bench.free_entries()
        assert bench.cycle - start < 300_000, "entries did not arrive"
    await bench.write(IRQ_STATUS, IRQ_IDLE)
    await bench.write_ctrl(go=0)
    await bench.wait_irq_bit(IRQ_IDLE)
    bench.finish_run(run)
    bench.check_emitter(run, stopped=True)
    got += await bench.check_new_entries()
    await bench.free_entries()
    first_num, used, record = got[0][0], got[0][1], got[0][2]
    assert first_num == run.first_frame, f"first entry holds frame {first_num}, want {run.first_frame}"
    desc = model.decode_descriptor(record[0], record[8])
    assert (desc["m"], desc["periods"], desc["chip_div"]) == (cfg.m, cfg.periods, cfg.chip_div), (
        f"first frame descriptor M {desc['m']} PERIODS {desc['periods']} D {desc['chip_div']}, "
        f"want {cfg.m}, {cfg.periods}, {cfg.chip_div}")
    assert used == run.cfg, "the first frame matched another configuration"
    bench.log.info("first frame %d: M %d, PERIODS %d, POLY %#x, PHASE %d as staged just before GO",
                   first_num, desc["m"], desc["periods"], cfg.poly, cfg.phase)
    return got, gap


@cocotb.test(timeout_time=30, timeout_unit="ms")
async def test_configure_and_go(dut):
    """Staging writes and GO back to back, after reset and after stops with
    other configurations: the first frame of each run uses the new copy."""
    bench, log = await setup(dut, 800_000, registers=True)
    rng = random.Random(bench.seed + 21)
    polys = {m: [int(poly) for poly in galois.primitive_polys(2, m)][:6] for m in (7, 8)}
    plans = [
        (7, CFG_MODE),
        (8, CFG_PERIODS),
        (8, CFG_POLY),
        (8, CFG_PHASE),
    ]
    total = 0
    previous = None
    gaps = []
    for number, (m, last) in enumerate(plans):
        n = (1 << m) - 1
        while True:
            # Keep the rings of different runs apart, so that every entry's write log is its own
            base = model.FrameConfig(m=m, poly=rng.choice(polys[m]), phase=rng.randint(1, n - 1),
                                     bg_lo=rng.randint(n // 2, n - 20), bg_hi=n - rng.randint(1, 10),
                                     echo_k=rng.randint(1, 12), delay=[rng.randint(0, 63) for _ in range(8)],
                                     ring_base=(number << 24) + (rng.randint(0, 15) << 16))
            need = 8 * model.TRANSFORM_SLOT[m] + base.win_len
            cfg = replace(base, periods=-(-need // n) + rng.randint(0, 3))
            if previous is None or all(getattr(cfg, name) != getattr(previous, name)
                                       for name in ("periods", "poly", "phase", "bg_lo", "echo_k")):
                break
        assert model.check_config(cfg)[0], model.check_config(cfg)[1]
        got, gap = await configured_run(bench, log, cfg, last)
        gaps.append(gap)
        total += len(got)
        previous = cfg
    await check_counters(bench, total)
    bench.log.info("last staging write to GO: %s cycles", gaps)
    bench.assert_no_errors()


# Near ties
def tie_counts(r, cfg, shift, power):
    """Lags whose exact value v(d) d^power lies on a rounding tie at this
    shift, and lags within 2/W correlation LSB of one."""
    width = cfg.win_len
    total = sum(r[cfg.bg_lo:cfg.bg_hi + 1])
    exact = near = 0
    for lag, value in enumerate(r):
        if power and not lag:
            continue
        # Distance to the tie in 1/(2W) correlation LSB
        twice = (2 * (value * width - total) * lag ** power) % (width << (shift + 1))
        distance = abs(twice - (width << shift))
        if distance == 0:
            exact += 1
        elif distance <= 4:
            near += 1
    return exact, near


def tie_profile(cfg, wave):
    x = model.chip_sums(cfg, [wave], "periodic")[0]
    r = model.correlate(x, model.code_bits(cfg.m, cfg.poly, cfg.phase))
    result = model.post_beam(r, cfg)
    return r, result, tie_counts(r, cfg, result.s1, 0), tie_counts(r, cfg, result.s2, 2)


def p1_near_wave(cfg, rng):
    """Background, an echo and spikes, with the window sum set to (W - 1)/2
    modulo W: every mantissa of p1 at shift 0 is then within 1/(2W) of a tie."""
    n, width = cfg.n, cfg.win_len
    code = np.asarray(model.code_bits(cfg.m, cfg.poly, cfg.phase), dtype=np.int64)
    wave = np.full(n, rng.randint(300, 1500), dtype=np.int64)
    wave += rng.randint(5, 200) * np.roll(code, rng.randint(1, n - 1))
    for chip in rng.sample(range(n), 5):
        wave[chip] += rng.randint(1, 40)
    # With the full window the sum is P x (sum of the wave)
    need = ((width - 1) // 2 * pow(cfg.periods, -1, width) - int(wave.sum())) % width
    add_to_wave(wave, need)
    return wave


def add_to_wave(wave, amount):
    # Spread over the lowest samples, so that every sample stays within 12 bits
    for chip in np.argsort(wave, kind="stable"):
        step = min(amount, model.ADC_MAX - int(wave[chip]))
        wave[chip] += step
        amount -= step
        if not amount:
            return
    raise AssertionError("wave has no room left")


def p2_small_wave(cfg, rng):
    """A few unit spikes: v(d) d^2 fits 32 bits at shift 0, and the spike
    total that puts most lags of p2 within 1/(2W) of a tie is taken."""
    n, width = cfg.n, cfg.win_len
    best = None
    limit = min(7, (1 << 31) // (cfg.periods * (n - 1) ** 2) - 1)
    for spikes in range(1, limit + 1):
        total = cfg.periods * spikes
        count = sum(1 for lag in range(1, n) if abs((2 * -total * lag * lag) % (2 * width) - width) == 1)
        if best is None or count > best[0]:
            best = (count, spikes)
    # Keep the background at zero: the float64 reference loses accuracy on a flat background
    wave = np.zeros(n, dtype=np.int64)
    for chip in rng.sample(range(n), best[1]):
        wave[chip] += 1
    return wave


def p2_exact_wave(cfg, rng, skip=0):
    """A strong echo whose amplitude is an odd multiple of W makes the mean
    an integer, and v(d) d^2 at the lags away from the echo a power of two
    times an odd square: the echo lag is chosen so that the shift of p2
    puts many of them exactly on a tie."""
    n, width = cfg.n, cfg.win_len
    code = np.asarray(model.code_bits(cfg.m, cfg.poly, cfg.phase), dtype=np.int64)
    multiple = (model.ADC_MAX // width) | 1
    if multiple * width > model.ADC_MAX:
        multiple -= 2
    background = rng.randint(0, model.ADC_MAX - multiple * width)
    found = []
    for lag in range(n - 1, n // 2, -1):
        wave = background + multiple * width * np.roll(code, lag)
        r, result, p1, p2 = tie_profile(cfg, wave)
        if p2[0] >= n // 8:
            found.append(wave)
            if len(found) > skip:
                return wave
        if lag < n - 64 and not found:
            break
    raise AssertionError(f"m = {cfg.m}: no echo lag gives exact ties in p2")


def p2_near_wave(cfg, rng, tries=3000):
    """A strong echo, small spikes and a window sum chosen so that some lag
    d of p2 is within 2/W of a tie: the first scene found is taken."""
    n, width = cfg.n, cfg.win_len
    code = np.asarray(model.code_bits(cfg.m, cfg.poly, cfg.phase), dtype=np.int64)
    units = [lag for lag in range(1, n, 2) if np.gcd(lag, width) == 1]
    for _ in range(tries):
        wave = rng.randint(0, 150) + (model.ADC_MAX - 270) * np.roll(code, rng.randint(n * 2 // 3, n - 1))
        for chip in rng.sample(range(n), 3):
            wave[chip] = min(model.ADC_MAX, wave[chip] + rng.randint(1, 60))
        # v(d) d^2 W is even for a full window, so aim at 2 above a tie modulo W
        target = rng.choice(units)
        total = (-2 * pow(target * target, -1, width)) % width
        add_to_wave(wave, (total * pow(cfg.periods, -1, width) - int(wave.sum())) % width)
        _, result, _, p2 = tie_profile(cfg, wave)
        if p2[1] and result.s2 > 0:
            return wave
    raise AssertionError(f"m = {cfg.m}: no near tie in p2 after {tries} scenes")


def near_tie_scene(cfg, rng, kinds):
    makers = {"p1": p1_near_wave, "p2small": p2_small_wave, "p2exact": p2_exact_wave, "p2near": p2_near_wave}
    waves = []
    stats = []
    seen = {}
    for beam, kind in enumerate(kinds):
        if kind == "p2exact":
            wave = p2_exact_wave(cfg, rng, seen.get(kind, 0))
        else:
            wave = makers[kind](cfg, rng)
        seen[kind] = seen.get(kind, 0) + 1
        assert 0 <= wave.min() and wave.max() <= model.ADC_MAX, f"beam {beam}: sample outside 12 bits"
        r, result, p1, p2 = tie_profile(cfg, wave)
        # The tie rule of the specification gives exact RNE on these values
        assert model.post_beam_hw(r, cfg, result.s1, result.s2) == (result.m1, result.m2), (
            f"beam {beam}: the tie rule differs from exact rounding")
        waves.append(wave)
        stats.append((kind, result.s1, result.s2, p1, p2))
    return waves, stats


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def test_near_ties(dut):
    """Periodic scenes built so that many mantissas of p1 and p2 lie on or
    next to a rounding tie, at m = 8 (window of 255 lags) and m = 12 (window
    of 4,095 lags): every record bit-exact to the model."""
    bench, log = await setup(dut, 400_000)
    rng = random.Random(bench.seed + 31)
    plans = (
        (8, ["p1", "p1", "p2small", "p2small", "p2exact", "p2exact", "p2near", "p2near"], 2),
        (12, ["p1", "p1", "p1", "p2small", "p2small", "p2exact", "p2exact", "p2exact"], 1),
    )
    for m, kinds, frames in plans:
        cfg = full_window(m)
        waves, stats = near_tie_scene(cfg, rng, kinds)
        for beam, (kind, s1, s2, p1, p2) in enumerate(stats):
            bench.log.info("m = %d beam %d (%s): s1 %d with %d exact and %d near ties, s2 %d with %d exact and "
                           "%d near ties", m, beam, kind, s1, p1[0], p1[1], s2, p2[0], p2[1])
            if kind == "p1":
                assert s1 == 0 and p1[1] == cfg.n, f"beam {beam}: p1 not near a tie at every lag"
            elif kind == "p2small":
                assert s2 == 0 and p2[1] >= 8, f"beam {beam}: p2 at shift 0 has {p2[1]} near ties"
            elif kind == "p2exact":
                assert p2[0] >= cfg.n // 8 and (m != 8 or s2 == 8), f"beam {beam}: s2 {s2}, {p2[0]} exact ties"
            else:
                assert p2[1] >= 1 and s2 == 8, f"beam {beam}: s2 {s2}, {p2[1]} near ties"
        scene = PeriodicScene(waves, cfg.delay)
        _, got, _ = await run_frames(bench, log, cfg, scene, frames, 300_000)
        bench.log.info("m = %d: %d frames with near ties match the model", m, len(got))
    bench.assert_no_errors()
