# Bichir-LRP top-level tests

import random
from dataclasses import replace

import galois
import numpy as np

import cocotb

import blr_env
import blr_model as model
from blr_env import (
    CFG_MODE, CFG_PERIODS, CFG_PHASE, CFG_POLY, CLIP0, CTRL, CTRL_DIAG, DELAY0, DROPS, ECHO_K, FRAMES, GAPS,
    ID, IRQ_ALL, IRQ_DROP, IRQ_ENABLE, IRQ_FRAME, IRQ_GAP, IRQ_IDLE, IRQ_REJECT, IRQ_STATUS, NUM_BEAMS,
    OVERRUNS, PRIMITIVE, RING_BASE, RING_RD, RING_STRIDE, RING_WR, ST_BUSY, ST_CHECK, ST_GAP, ST_REJECT,
    STATUS, WIN, BUS_ERRORS, Bench, LoopbackScene, PeriodicScene, min_periods, small_config,
)

MANT_MAX = (1 << 31) - 1


async def setup(dut, cycles, **options):
    bench = Bench(dut, **options)
    bench.start_watchdog(cycles)
    await bench.reset()
    await bench.read_id_options()
    return bench


def rne_shift(value, shift):
    # Integer value / 2^shift rounded to nearest, ties to even
    quot, rem = divmod(value, 1 << shift)
    half = (1 << shift) >> 1
    if shift and (rem > half or (rem == half and quot & 1)):
        quot += 1
    return quot


def delta_expectation(cfg, background, echoes):
    """Profiles of a background plus lone echoes from the specification:
    p1 = A at each echo lag and zero elsewhere, mean = background."""
    n = cfg.n
    v = [0] * n
    for lag, amplitude in echoes:
        v[lag] += amplitude << (cfg.m - 1)

    def shift_for(values):
        shift = 0
        while max(abs(rne_shift(value, shift)) for value in values) > MANT_MAX:
            shift += 1
        return shift

    s1 = shift_for(v)
    v2 = [value * lag * lag for lag, value in enumerate(v)]
    s2 = shift_for(v2)
    r = [background + value for value in v]
    found = []
    for lag in range(n):
        if r[lag] > r[lag - 1] and r[lag] >= r[(lag + 1) % n] and v[lag] > 0:
            found.append(lag)
    found.sort(key=lambda lag: (-r[lag], lag))
    listed = []
    for lag in found[:4]:
        y_minus, y_zero, y_plus = r[lag - 1], r[lag], r[(lag + 1) % n]
        diff = y_plus - y_minus
        offset = (128 * abs(diff)) // (2 * y_zero - y_minus - y_plus)
        listed.append((lag, offset if diff > 0 else -offset, rne_shift(v[lag], s1)))
    return {
        "m1": [rne_shift(value, s1) for value in v],
        "m2": [rne_shift(value, s2) for value in v2],
        "e1": s1 - (cfg.m - 1),
        "e2": s2 - (cfg.m - 1),
        "echoes": listed,
    }


def check_delta(bench, record, cfg, beam, background, echoes):
    want = delta_expectation(cfg, background, echoes)
    header_base = model.HDR_OFF + model.HDR_STRIDE * beam
    header = model.decode_header([record[header_base + 8 * i] for i in range(model.HDR_WORDS)])
    words = [model.decode_profile_word(record[model.PROF_OFF + model.PROF_STRIDE * beam + 8 * d])
             for d in range(cfg.n)]
    m1 = [w[0] for w in words]
    m2 = [w[1] for w in words]
    label = f"beam {beam}"
    assert header["beam"] == beam, f"{label}: header names beam {header['beam']}"
    assert (header["mean_int"], header["mean_frac"]) == (background, 0), (
        f"{label}: mean {header['mean_int']} + {header['mean_frac']}/2^40, want {background}")
    assert (header["noise_int"], header["noise_frac"]) == (0, 0), f"{label}: noise not zero"
    assert header["e1"] == want["e1"], f"{label}: E1 {header['e1']}, want {want['e1']}"
    assert m1 == want["m1"], f"{label}: p1 differs from the delta response"
    for lag, amplitude in echoes:
        assert m1[lag] * 2.0 ** header["e1"] == amplitude, f"{label}: p1({lag}) is not {amplitude}"
    if bench.rcorr:
        assert header["e2"] == want["e2"], f"{label}: E2 {header['e2']}, want {want['e2']}"
        assert m2 == want["m2"], f"{label}: p2 differs from the delta response"
    else:
        assert header["e2"] == 0 and not any(m2), f"{label}: p2 present without range correction"
    if bench.echo:
        assert header["echoes"] == want["echoes"], f"{label}: echoes {header['echoes']}, want {want['echoes']}"
    else:
        assert header["echo_count"] == 0, f"{label}: echoes listed without the detector"


async def collect(bench, count, limit=2_000_000, free=True):
    """Check entries as RING_WR advances until count more have arrived."""
    got = []
    start = bench.cycle
    while len(got) < count:
        await bench.cycles(64)
        new = await bench.check_new_entries()
        if new and free:
            await bench.free_entries()
        got += new
        assert bench.cycle - start < limit, f"only {len(got)} of {count} entries arrived"
    return got


async def stop_and_check(bench, run):
    await bench.stop()
    bench.finish_run(run)
    bench.check_emitter(run, stopped=True)
    rest = await bench.check_new_entries()
    await bench.free_entries()
    return rest


async def check_counters(bench, frames, drops=0, overruns=0, gaps=0):
    assert await bench.read(FRAMES) == frames, "FRAMES count"
    assert await bench.read(DROPS) == drops, "DROPS count"
    assert await bench.read(OVERRUNS) == overruns, "OVERRUNS count"
    assert await bench.read(BUS_ERRORS) == 0, "BUS_ERRORS count"
    assert await bench.read(GAPS) == gaps, "GAPS count"


async def read_clips(bench):
    return [await bench.read(CLIP0 + 4 * beam) for beam in range(NUM_BEAMS)]


async def run_until(bench, run, frames, margin=400):
    """Check entries as they arrive until the emitter is in frame frames - 1, then clear GO there."""
    got = []
    while run.n0 is None or bench.n < run.frame_start(frames - 1) + margin:
        await bench.cycles(64)
        new = await bench.check_new_entries()
        if new:
            await bench.free_entries()
        got += new
    assert bench.n < run.frame_start(frames) - margin, f"stop missed frame {frames - 1}"
    return got


async def stop_watching(bench, run):
    """Clear GO and read STATUS until the block is idle. Returns the entries
    that arrived and the first STATUS read with BUSY clear."""
    await bench.write(IRQ_STATUS, IRQ_IDLE)
    await bench.write_ctrl(go=0)
    reads = 0
    while True:
        status = await bench.read(STATUS)
        reads += 1
        if not status & ST_BUSY:
            break
        assert reads < 200_000, "block never went idle"
    assert await bench.read(IRQ_STATUS) & IRQ_IDLE, "IDLE not set when STATUS.BUSY cleared"
    bench.finish_run(run)
    bench.check_emitter(run, stopped=True)
    got = await bench.check_new_entries()
    await bench.free_entries()
    return got, status


def first_rise(bench, begin):
    # First cycle from begin on in which o_irq is high
    seen = np.frombuffer(bytes(bench.irq[begin:]), dtype=np.uint8)
    high = np.flatnonzero(seen)
    return begin + int(high[0]) if len(high) else None


async def check_discards(bench, runs, got, clips_before=None, gaps_before=0, irq_from=None):
    """Every frame timed against the model: complete frames written and
    exact, incomplete ones counted in GAPS with STATUS.GAP and IRQ_STATUS.GAP,
    clip counts of valid samples in CLIP[b], RING_WR and FRAMES."""
    outcomes = []
    for run in runs:
        outcomes += bench.frame_outcomes(run)
    want = [outcome.number for outcome in outcomes if outcome.complete]
    lost = [outcome.number for outcome in outcomes if not outcome.complete]
    numbers = [item[0] for item in got]
    assert numbers == want, f"frames {numbers} written, want {want} (incomplete {lost})"
    gaps = await bench.read(GAPS)
    assert gaps == gaps_before + len(lost), f"GAPS {gaps}, want {gaps_before + len(lost)} (incomplete {lost})"
    status = await bench.read(STATUS)
    irq = await bench.read(IRQ_STATUS)
    assert bool(status & ST_GAP) == bool(gaps), f"STATUS {status:#x} with GAPS {gaps}"
    if lost:
        assert irq & IRQ_GAP, f"IRQ_STATUS {irq:#x} lacks GAP after {len(lost)} discards"
    if irq_from is not None:
        # The first discard is reported after its last window cycle, within the deadline
        rise = first_rise(bench, irq_from)
        if lost:
            first = min((outcome for outcome in outcomes if not outcome.complete), key=lambda item: item.closes)
            assert rise is not None, "o_irq never rose for GAP"
            assert first.closes + 1 <= rise <= first.deadline + 2, (
                f"discard of frame {first.number} seen at cycle {rise}, window closes at {first.closes}, "
                f"deadline {first.deadline}")
            bench.log.info("frame %d discarded: o_irq at cycle %d, %d cycles after its windows closed",
                           first.number, rise, rise - first.closes)
        else:
            assert rise is None, f"o_irq rose at cycle {rise} with no incomplete frame"
    wr = await bench.read(RING_WR)
    assert wr == bench.ring_seen, f"RING_WR {wr}, {bench.ring_seen} entries checked"
    if clips_before is not None:
        totals = model.clip_totals(outcomes)
        seen = await read_clips(bench)
        for beam in range(NUM_BEAMS):
            grown = (seen[beam] - clips_before[beam]) & 0xFFFFFFFF
            assert grown == totals[beam], f"CLIP[{beam}] grew by {grown}, want {totals[beam]}"
    bench.log.info("frames %s written, %s discarded, GAPS %d", numbers, lost, gaps)
    return outcomes


def echo_scene(cfg, rng, lags_per_beam=1, background=None, noise=0):
    """Background and echoes at lags below the window, in x units too."""
    scene = LoopbackScene(noise=noise, rng=rng)
    plan = []
    scale = cfg.chip_div * cfg.periods
    for beam in range(NUM_BEAMS):
        bg = background[beam] if background else rng.randint(50, 1500)
        scene.background[beam] = bg
        lags = []
        while len(lags) < lags_per_beam:
            lag = rng.randint(1, cfg.bg_lo - 2)
            if all(abs(lag - other) > 3 for other in lags):
                lags.append(lag)
        echoes = []
        for lag in lags:
            amplitude = rng.randint(5, 600)
            scene.echoes[beam].append((cfg.delay[beam] + lag * cfg.chip_div, amplitude))
            echoes.append((lag, amplitude * scale))
        plan.append((bg * scale, echoes))
    return scene, plan


async def delta_frames(bench, cfg, frames, rng):
    scene, plan = echo_scene(cfg, rng, lags_per_beam=1 + rng.randint(0, 1))
    bench.scene = scene
    run = await bench.start(cfg)
    got = await collect(bench, frames)
    got += await stop_and_check(bench, run)
    assert [item[0] for item in got] == list(range(run.first_frame, run.first_frame + run.nframes))
    for frame_num, used, record, _, _ in got:
        for beam, (background, echoes) in enumerate(plan):
            check_delta(bench, record, used, beam, background, echoes)
    bench.log.info("m = %d: %d frames with the exact delta response", cfg.m, len(got))
    return got


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_single_echo(dut):
    """Lone echoes at m = 7, 8 and 9 give the exact delta response."""
    bench = await setup(dut, 1_500_000)
    rng = random.Random(bench.seed)
    for m in (7, 8, 9):
        if m != 7:
            await bench.reset()
        cfg = small_config(m, phase=rng.randint(0, (1 << m) - 2))
        got = await delta_frames(bench, cfg, 2, rng)
        await check_counters(bench, len(got))
    bench.assert_no_errors()


# Long: runs only when selected by name (COCOTB_TEST_FILTER)
@cocotb.test(timeout_time=60, timeout_unit="ms", skip=True)
async def test_long_m12_frame(dut):
    """One full m = 12 frame (15 periods, D = 1, default window)."""
    bench = await setup(dut, 4_000_000)
    rng = random.Random(bench.seed)
    cfg = model.FrameConfig(periods=15)
    assert model.check_config(cfg)[0]
    got = await delta_frames(bench, cfg, 1, rng)
    await check_counters(bench, len(got))
    bench.assert_no_errors()


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_background(dut):
    """Constant background: p1 = 0 everywhere, mean = B exactly, clip counts;
    counters clear on write and IRQ_STATUS clears by writing one."""
    bench = await setup(dut, 600_000)
    cfg = small_config(8, chip_div=2)
    levels = [0, 1, 517, 1000, 2048, 3000, 4094, 4095]
    bench.scene = LoopbackScene(background=list(levels))
    run = await bench.start(cfg)
    got = await collect(bench, 2)
    got += await stop_and_check(bench, run)
    scale = cfg.chip_div * cfg.periods
    for _, used, record, _, clips in got:
        for beam, level in enumerate(levels):
            check_delta(bench, record, used, beam, level * scale, [])
            want_clip = cfg.frame_len if level in (0, 4095) else 0
            assert clips[beam] == want_clip, f"beam {beam}: clip count {clips[beam]}"
    frames = len(got)
    await check_counters(bench, frames)
    for beam, level in enumerate(levels):
        want = frames * cfg.frame_len if level in (0, 4095) else 0
        assert await bench.read(CLIP0 + 4 * beam) == want, f"CLIP[{beam}]"

    # Counters clear whatever the data
    for addr in (FRAMES, CLIP0, CLIP0 + 28):
        await bench.write(addr, 0x5A5A5A5A)
        assert await bench.read(addr) == 0, f"counter at {addr:#x} not cleared"

    # IRQ_STATUS is write-one-to-clear
    status = await bench.read(IRQ_STATUS)
    assert status & IRQ_FRAME and status & IRQ_IDLE, f"IRQ_STATUS {status:#x} lacks FRAME or IDLE"
    await bench.write(IRQ_STATUS, 0)
    assert await bench.read(IRQ_STATUS) == status, "writing zeros changed IRQ_STATUS"
    await bench.write(IRQ_STATUS, IRQ_FRAME)
    assert await bench.read(IRQ_STATUS) == status & ~IRQ_FRAME
    await bench.write(IRQ_STATUS, IRQ_ALL)
    assert await bench.read(IRQ_STATUS) == 0
    bench.assert_no_errors()


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_beam_delays(dut):
    """Eight beams with their own DELAY and echoes land at their lags."""
    bench = await setup(dut, 600_000)
    rng = random.Random(bench.seed + 4)
    delays = [0, 63] + rng.sample(range(1, 63), 6)
    rng.shuffle(delays)
    cfg = small_config(9, delay=delays)
    scene, plan = echo_scene(cfg, rng, lags_per_beam=2)
    bench.scene = scene
    run = await bench.start(cfg)
    got = await collect(bench, 2)
    got += await stop_and_check(bench, run)
    for _, used, record, _, _ in got:
        for beam, (background, echoes) in enumerate(plan):
            check_delta(bench, record, used, beam, background, echoes)
    bench.log.info("delays %s land every echo at its lag", delays)
    bench.assert_no_errors()


def random_waves(cfg, rng):
    """Dense random scene, one period per beam: some beams uniform over
    the full range (with clipped samples), others echoes and noise."""
    length = cfg.period_len
    code = np.repeat(np.asarray(model.code_bits(cfg.m, cfg.poly, cfg.phase), dtype=np.int64), cfg.chip_div)
    waves = []
    for beam in range(NUM_BEAMS):
        if beam % 3 == 0:
            wave = rng.integers(0, 4096, length)
            wave[rng.integers(0, length, 4)] = 4095
            wave[rng.integers(0, length, 4)] = 0
        else:
            wave = np.full(length, int(rng.integers(0, 2000)), dtype=np.int64)
            for _ in range(int(rng.integers(1, 6))):
                lag = int(rng.integers(0, length))
                wave += int(rng.integers(1, 800)) * np.roll(code, lag)
            wave += rng.integers(-200, 201, length)
        waves.append(np.clip(wave, 0, 4095))
    return waves


async def random_frames(bench, cfg, frames):
    waves = random_waves(cfg, bench.np_rng)
    bench.scene = PeriodicScene(waves, cfg.delay, idle=int(bench.np_rng.integers(0, 4096)))
    run = await bench.start(cfg)
    got = await collect(bench, frames)
    got += await stop_and_check(bench, run)
    # The receive rule on the periodic scene agrees with the stream binning
    x = model.chip_sums(cfg, waves, "periodic")
    for _, used, record, beams, clips in got:
        want = model.frame_record(used, model.model_frame(used, x, bench.rcorr, bench.echo),
                                  model.clip_counts(used, waves, "periodic"), record[0] & 0xFFFFFFFF)
        assert want == record, "periodic scene and stream binning disagree"
    return got


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def test_random_profiles(dut):
    """Dense random scenes at m = 7, 8 and D = 1, 2, 4, 8 bit-exact to the model and
    within 0.5 output LSB of the float64 reference."""
    bench = await setup(dut, 2_500_000)
    rng = random.Random(bench.seed + 5)
    total = 0
    # Period lengths rise from run to run, so every restart has a guard of one period
    for m, chip_div in ((7, 1), (7, 2), (8, 1), (7, 4), (7, 8)):
        cfg = small_config(m, chip_div=chip_div, phase=rng.randint(0, (1 << m) - 2),
                           echo_k=rng.randint(1, 12),
                           delay=[rng.randint(0, 63) for _ in range(NUM_BEAMS)],
                           bg_lo=rng.randint(40, 70), bg_hi=(1 << m) - 2)
        got = await random_frames(bench, cfg, 2)
        total += len(got)
        bench.log.info("m = %d, D = %d: %d random frames match", m, chip_div, len(got))
    await check_counters(bench, total)
    bench.assert_no_errors()


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def test_bus_stalls(dut):
    """Random AWREADY/WREADY stalls and late responses over back-to-back frames."""
    bench = await setup(dut, 1_500_000)
    bench.set_stalls(aw=0.4, w=0.3, b_delay=40)
    cfg = small_config(7, extra_periods=4, ring_base=0x1234_5000, ring_stride=0x42000)
    waves = random_waves(cfg, bench.np_rng)
    bench.scene = PeriodicScene(waves, cfg.delay)
    run = await bench.start(cfg)
    got = await collect(bench, 6)
    got += await stop_and_check(bench, run)
    numbers = [item[0] for item in got]
    overruns = await bench.read(OVERRUNS)
    assert len(numbers) + overruns == run.nframes, f"frames {numbers}, {overruns} overruns of {run.nframes}"
    await check_counters(bench, len(got), overruns=overruns)
    bench.log.info("%d frames written under stalls, %d overruns", len(got), overruns)
    bench.assert_no_errors()


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def test_adc_gaps(dut):
    """Random gaps in i_adc_valid with noisy echoes: a frame whose windows
    hold a gap is discarded and counted, every other frame is exact, and the
    junk data of a gap reaches no record and no clip count."""
    bench = await setup(dut, 1_500_000)
    await bench.write(IRQ_ENABLE, IRQ_GAP)
    rng = random.Random(bench.seed + 7)
    cfg = small_config(8, chip_div=2, delay=[rng.randint(0, 63) for _ in range(NUM_BEAMS)])
    bench.scene, plan = echo_scene(cfg, rng, lags_per_beam=3, noise=40)
    frames = 8
    clips = await read_clips(bench)
    run = await bench.start(cfg)
    begin = bench.n
    while run.n0 is None:
        await bench.cycles(4)
    # Bursts of gaps in about half of the frames, anywhere in the frame
    hit = rng.sample(range(frames), frames // 2)
    for rel in hit:
        for _ in range(rng.randint(1, 3)):
            bench.add_gap(run.frame_start(rel) + rng.randint(0, cfg.frame_len - 1), rng.randint(1, 20))
    # Gaps in the guard before the first window have no effect
    first = bench.n + 2
    bench.add_gap(first, rng.randint(1, run.frame_start(0) + min(cfg.delay) - first))
    got = await run_until(bench, run, frames)
    more, _ = await stop_watching(bench, run)
    got += more
    outcomes = await check_discards(bench, [run], got, clips, irq_from=begin)
    assert any(not outcome.complete for outcome in outcomes) and any(outcome.complete for outcome in outcomes)
    await check_counters(bench, len(got), gaps=sum(not outcome.complete for outcome in outcomes))
    bench.assert_no_errors()


RESET_VALUES = {
    CTRL: 0, STATUS: 0, FRAMES: 0, DROPS: 0, OVERRUNS: 0, BUS_ERRORS: 0, IRQ_STATUS: 0, IRQ_ENABLE: 0,
    GAPS: 0, CFG_MODE: 12 | (1 << 8), CFG_PERIODS: 64, CFG_POLY: 0x1053, CFG_PHASE: 0,
    WIN: 3840 | (4094 << 16),
    ECHO_K: 6, RING_BASE: 0, RING_STRIDE: 0x41000, RING_RD: 0, RING_WR: 0,
    **{CLIP0 + 4 * b: 0 for b in range(NUM_BEAMS)}, **{DELAY0 + 4 * b: 0 for b in range(NUM_BEAMS)},
}

# Staged fields: register, writable mask
STAGED = {
    CFG_MODE: 0x0F0F, CFG_PERIODS: 0x1FFFF, CFG_POLY: 0x1FFF, CFG_PHASE: 0xFFF, WIN: 0x0FFF0FFF,
    ECHO_K: 0xFFF, RING_BASE: 0xFFFFF000, RING_STRIDE: 0xFFFFF000, RING_RD: 0x1F,
    **{DELAY0 + 4 * b: 0x3F for b in range(NUM_BEAMS)},
}


def reject_cases(m_max):
    good = small_config(7)
    n = good.n
    above_build = [("M above the build's M_MAX", small_config(m_max + 1))] if m_max < 12 else []
    return above_build + [
        ("M below 7", replace(good, m=6)),
        ("M above 12", replace(good, m=13)),
        ("M of 15", replace(good, m=15)),
        ("CHIP_DIV 0", replace(good, chip_div=0)),
        ("CHIP_DIV 3", replace(good, chip_div=3)),
        ("CHIP_DIV 5", replace(good, chip_div=5)),
        ("PERIODS 0", replace(good, periods=0)),
        ("PERIODS 65537", replace(good, periods=65537)),
        ("PERIODS x D above 65536", replace(good, periods=40000, chip_div=2)),
        ("PHASE = N", replace(good, phase=n)),
        ("PHASE 4095", replace(good, phase=4095)),
        ("BG_HI = N", replace(good, bg_hi=n)),
        ("BG_HI below BG_LO", replace(good, bg_lo=100, bg_hi=99)),
        ("RING_STRIDE below an entry", replace(good, ring_stride=0x40000)),
        ("ring past 2^32", replace(good, ring_base=0xFFC00000)),
        ("frame too short", replace(good, periods=min_periods(7, 1, good.win_len) - 1)),
        ("POLY x^7 + 1", replace(good, poly=0x81)),
        ("POLY 0", replace(good, poly=0)),
        ("POLY not primitive at m = 8", replace(small_config(8), poly=0x11B)),
    ]


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_registers(dut):
    """Reset values and ID, staging read-back, strobes, commit accept and
    reject, IRQ write-one-to-clear and o_irq."""
    bench = await setup(dut, 1_000_000)
    rng = random.Random(bench.seed + 8)

    ident = await bench.read(ID)
    options = int(dut.o_options.value)
    want_id = (0xB1C4 << 16) | (1 << 12) | (bench.m_max << 4) | options
    assert ident == want_id, f"ID {ident:#010x}, want {want_id:#010x}"
    bench.log.info("ID %#010x (range correction %d, echo detector %d)", ident, bench.rcorr, bench.echo)
    for addr, want in RESET_VALUES.items():
        seen = await bench.read(addr)
        assert seen == want, f"register {addr:#05x} resets to {seen:#x}, want {want:#x}"
    for addr in (0x048, 0x07C, 0x0C8, 0x100, 0x800, 0xFFC):
        await bench.write(addr, 0xFFFFFFFF)
        assert await bench.read(addr) == 0, f"unmapped {addr:#05x} reads non-zero"
    await bench.write(ID, 0)
    assert await bench.read(ID) == ident, "ID is writable"
    await bench.write(RING_WR, 7)
    assert await bench.read(RING_WR) == 0, "RING_WR is writable"

    # Staging read-back
    for _ in range(3):
        for addr, mask in STAGED.items():
            value = rng.getrandbits(32)
            await bench.write(addr, value)
            assert await bench.read(addr) == value & mask, f"register {addr:#05x} reads back wrongly"
    await bench.write(CTRL, 0xFFFFFFF4)
    assert await bench.read(CTRL) == CTRL_DIAG, "CTRL holds bits other than DIAG"
    await bench.write(CTRL, 0)

    # Byte strobes
    await bench.write(WIN, 0x0AAA0555)
    await bench.write_bytes(WIN + 2, [0x34])
    assert await bench.read(WIN) == 0x0A340555, "a byte write disturbed other bytes"
    await bench.write_bytes(WIN + 1, [0xFF])
    assert await bench.read(WIN) == 0x0A340F55, "byte 1 write"

    # A read and a write of one register accepted in one cycle: the read sees the old value
    for old_value, new_value in ((0x0AB, 0x123), (0x123, 0x456)):
        await bench.write(ECHO_K, old_value)
        bench.axil_seen = []
        bench.manual_request = (ECHO_K, new_value, ECHO_K)
        bench.manual_axil = "arm"
        while bench.manual_request is not None:
            await bench.cycles(1)
        done = {ch: next(seen[f"{ch}_done"] for seen in bench.axil_seen if f"{ch}_done" in seen)
                for ch in ("aw", "w", "ar")}
        data = [seen["rdata"] for seen in bench.axil_seen if seen["rvalid"]]
        assert len(data) == 1, "one read response"
        write_done = max(done["aw"], done["w"])
        want = new_value if done["ar"] > write_done else old_value
        assert data[0] == want, f"read accepted at {done['ar']}, write at {write_done}: {data[0]:#x}, want {want:#x}"
        assert await bench.read(ECHO_K) == new_value, "write lost"
        bench.log.info("read at cycle %d, write at %d returned %#x", done["ar"], write_done, data[0])

    # Commit accept and reject
    await bench.write(IRQ_ENABLE, IRQ_REJECT)
    good = small_config(7)
    await bench.write_config(good)
    await bench.write_ctrl(commit=True)
    status = await bench.wait_check()
    assert not status & ST_REJECT and not await bench.read(IRQ_STATUS), "a good configuration was rejected"
    for name, cfg in reject_cases(bench.m_max):
        assert not model.check_config(cfg, bench.m_max)[0], name
        await bench.write_config(cfg)
        start = bench.cycle
        await bench.write_ctrl(commit=True)
        status = await bench.wait_check()
        took = bench.cycle - start
        degree = cfg.m if 7 <= cfg.m <= bench.m_max else bench.m_max
        assert took <= (1 << degree) - 1 + 8 + 60, f"{name}: check took {took} cycles"
        assert status & ST_REJECT, f"{name}: STATUS.REJECT not set"
        assert await bench.read(IRQ_STATUS) & IRQ_REJECT, f"{name}: IRQ_STATUS.REJECT not set"
        assert int(dut.o_irq.value) == 1, f"{name}: o_irq low with REJECT enabled"
        await bench.write(IRQ_STATUS, IRQ_REJECT)
        assert not await bench.read(IRQ_STATUS) & IRQ_REJECT, f"{name}: REJECT did not clear"
        await bench.cycles(2)
        assert int(dut.o_irq.value) == 0, f"{name}: o_irq stays high"
        bench.log.info("rejected: %s (%d cycles to the answer)", name, took)
        await bench.write_config(good)
        await bench.write_ctrl(commit=True)
        status = await bench.wait_check()
        assert not status & ST_REJECT, f"{name}: a passing check did not clear STATUS.REJECT"
        assert not await bench.read(IRQ_STATUS), f"{name}: good configuration raised an interrupt"

    # A COMMIT during a running check abandons it
    # Fail only at the end of the longest check that the build allows (taps x^M_MAX + 1)
    slow_bad = replace(small_config(bench.m_max), poly=(1 << bench.m_max) | 1)
    assert not model.check_config(slow_bad, bench.m_max)[0]
    await bench.write_config(slow_bad)
    await bench.write_ctrl(commit=True)
    await bench.write(CFG_POLY, small_config(bench.m_max).poly)
    running = await bench.read(STATUS) & ST_CHECK
    await bench.write_ctrl(commit=True)
    status = await bench.wait_check()
    assert not status & ST_REJECT, "the second commit did not pass"
    if running:
        assert not await bench.read(IRQ_STATUS) & IRQ_REJECT, "an abandoned check still rejected"
    else:
        bench.log.warning("first check finished before the second commit, abandonment not observed")
    await bench.write(IRQ_STATUS, IRQ_ALL)
    bench.assert_no_errors()


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def test_go_stop(dut):
    """GO with a bad configuration does not start; clearing GO mid-frame
    finishes that frame and goes idle; a restart is clean; clearing GO in
    the guard stops at once."""
    bench = await setup(dut, 2_000_000)
    rng = random.Random(bench.seed + 9)

    # A bad configuration never starts
    bad = small_config(7, periods=3)
    await bench.write_config(bad)
    await bench.write_ctrl(go=1)
    await bench.wait_check()
    await bench.cycles(200)
    ctrl = await bench.read(CTRL)
    status = await bench.read(STATUS)
    assert not ctrl & 1, "GO stayed set after a failed check"
    assert status & ST_REJECT and not status & ST_BUSY, f"STATUS {status:#x} after a failed start"
    assert await bench.read(IRQ_STATUS) & IRQ_REJECT, "no REJECT interrupt"
    assert not any(bench.emit), "emitter went high on a rejected start"
    bench.go = 0
    await bench.write(IRQ_STATUS, IRQ_ALL)

    # Stop in the middle of frame 1
    cfg = small_config(7, phase=rng.randint(0, 126))
    bench.scene, _ = echo_scene(cfg, rng)
    run = await bench.start(cfg)
    while run.n0 is None or bench.n < run.frame_start(1) + cfg.frame_len // 2:
        await bench.cycles(32)
    status = await bench.read(STATUS)
    assert status & ST_BUSY and status & 0x10, f"STATUS {status:#x} while running"
    got = await stop_and_check(bench, run)
    got += await bench.check_new_entries()
    assert run.nframes == 2, f"{run.nframes} frames timed, want 2"
    assert [item[0] for item in got] == [0, 1], f"frames {[item[0] for item in got]}"
    status = await bench.read(STATUS)
    assert not status & (ST_BUSY | 0x10), f"STATUS {status:#x} when idle"
    await check_counters(bench, 2)
    idle_from = bench.n
    await bench.cycles(500)
    assert not any(bench.emit[idle_from:]), "emitter high while idle"
    await bench.write(IRQ_STATUS, IRQ_ALL)

    # Restart with the same configuration
    run = await bench.start(cfg)
    got = await collect(bench, 2)
    got += await stop_and_check(bench, run)
    assert [item[0] for item in got] == list(range(2, 2 + run.nframes)), "frame numbers after the restart"
    await bench.write(IRQ_STATUS, IRQ_ALL)
    frames = await bench.read(FRAMES)

    # Clearing GO during the guard stops at once and writes nothing
    wr = await bench.read(RING_WR)
    run = await bench.start(cfg)
    while run.n0 is None:
        await bench.cycles(4)
    await bench.write_ctrl(go=0)
    cut = bench.n + 4
    await bench.wait_irq_bit(IRQ_IDLE)
    assert bench.n < run.frame_start(0), "stop in the guard waited for the guard to finish"
    run.nframes = 0
    bench.check_emitter(run, stopped=True, cut=cut)
    await bench.cycles(500)
    assert await bench.read(RING_WR) == wr and await bench.read(FRAMES) == frames, "a guard wrote an entry"
    bench.assert_no_errors()


@cocotb.test(timeout_time=80, timeout_unit="ms")
async def test_ring_full(dut):
    """With RING_RD held, frame 17 and later are dropped and counted, and
    writing resumes once RING_RD moves."""
    bench = await setup(dut, 3_000_000)
    await bench.write(IRQ_ENABLE, IRQ_DROP)
    cfg = small_config(7)
    bench.scene = PeriodicScene(random_waves(cfg, bench.np_rng), cfg.delay)
    run = await bench.start(cfg)
    got = await collect(bench, 16, free=False)
    assert [item[0] for item in got] == list(range(16)), "first sixteen frames"
    await bench.wait_irq_pin()
    drops = await bench.read(DROPS)
    assert drops >= 1 and await bench.read(IRQ_STATUS) & IRQ_DROP, "no drop with the ring full"
    while await bench.read(DROPS) < 3:
        await bench.cycles(256)
    assert await bench.read(RING_WR) == 16, "an entry was written with the ring full"
    await bench.free_entries()
    more = await collect(bench, 2)
    more += await stop_and_check(bench, run)
    drops = await bench.read(DROPS)
    numbers = [item[0] for item in more]
    assert numbers[0] >= 18, f"first frame after the ring freed is {numbers[0]}"
    assert numbers[0] == 16 + drops, f"frame {numbers[0]} follows {drops} drops"
    assert len(got) + len(more) + drops == run.nframes, "frames written and dropped do not add up"
    await check_counters(bench, len(got) + len(more), drops=drops)
    await bench.write(DROPS, 0)
    assert await bench.read(DROPS) == 0, "DROPS not cleared by a write"
    bench.assert_no_errors()


@cocotb.test(timeout_time=80, timeout_unit="ms")
async def test_irq_handler(dut):
    """An interrupt handler acknowledges, frees the entry and commits new
    DELAY and ECHO_K values every frame: one interrupt per frame, no drop."""
    bench = await setup(dut, 3_000_000)
    rng = random.Random(bench.seed + 11)
    await bench.write(IRQ_ENABLE, IRQ_FRAME)
    cfg = small_config(7, delay=[rng.randint(0, 40) for _ in range(NUM_BEAMS)])
    bench.scene, _ = echo_scene(cfg, rng, lags_per_beam=2, noise=3)
    run = await bench.start(cfg)
    run.commits = [(0, cfg)]
    frames = 8
    handled = 0
    while handled < frames:
        await bench.wait_irq_pin()
        status = await bench.read(IRQ_STATUS)
        assert status == IRQ_FRAME, f"IRQ_STATUS {status:#x} in the handler"
        await bench.write(IRQ_STATUS, IRQ_FRAME)
        got = await bench.check_new_entries(margin=24)
        assert len(got) == 1, f"interrupt {handled} found {len(got)} new entries"
        new = replace(run.commits[-1][1], delay=[rng.randint(0, 63) for _ in range(NUM_BEAMS)],
                      echo_k=rng.randint(1, 18))
        for beam in range(NUM_BEAMS):
            await bench.write(DELAY0 + 4 * beam, new.delay[beam])
        await bench.write(ECHO_K, new.echo_k)
        await bench.write_ctrl(commit=True)
        run.commits.append((bench.n, new))
        await bench.free_entries()
        handled += 1
        await bench.cycles(4)
    rest = await stop_and_check(bench, run)
    await check_counters(bench, frames + len(rest))
    used = [cfg for _, _, cfg in bench.frames_checked]
    changed = sum(1 for a, b in zip(used, used[1:]) if a != b)
    bench.log.info("%d frames, configuration changed %d times", len(used), changed)
    assert changed >= frames - 2, "committed changes did not reach the frames"
    bench.assert_no_errors()


async def reset_with_access(bench, ident, cycles, enable, registers, where):
    """Hold the reset for cycles cycles with an IRQ_ENABLE write and an ID
    read presented in the first cycle after it: both are taken at once and
    answered OKAY, the write holds, and registers read their reset values."""
    bench.manual_request = (IRQ_ENABLE, enable, ID)
    bench.axil_seen = []
    await bench.reset(cycles)
    while bench.manual_request is not None:
        await bench.cycles(1)
    first = bench.axil_seen[0]
    assert first["awready"] and first["wready"] and first["arready"], (
        f"register port not ready in the first cycle after the reset {where}: {first}")
    responses = [seen for seen in bench.axil_seen if seen["bvalid"]]
    reads = [seen for seen in bench.axil_seen if seen["rvalid"]]
    assert len(responses) == 1 and responses[0]["bresp"] == 0, f"write response after the reset {where}"
    assert len(reads) == 1 and reads[0]["rdata"] == ident and reads[0]["rresp"] == 0, (
        f"read after the reset {where}")
    assert await bench.read(IRQ_ENABLE) == enable, f"write in the first cycle after the reset {where} lost"
    for addr in registers:
        seen = await bench.read(addr)
        assert seen == RESET_VALUES[addr], f"register {addr:#05x} is {seen:#x} after the reset {where}"


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def test_reset_midway(dut):
    """Reset in mid-frame with writes in flight, a register access and an
    ADC sample in the first cycle after reset, then a clean restart."""
    bench = await setup(dut, 2_000_000)
    bench.set_stalls(aw=0.5, w=0.5, b_delay=30)
    cfg = small_config(7)
    bench.scene = PeriodicScene(random_waves(cfg, bench.np_rng), cfg.delay)
    run = await bench.start(cfg)
    await collect(bench, 1)
    while bench.b_burst == len(bench.bursts):
        await bench.cycles(1)
    bench.log.info("reset with %d bursts outstanding", len(bench.bursts) - bench.b_burst)

    ident = await bench.read(ID)
    await reset_with_access(bench, ident, 5, 0x21, (CTRL, STATUS, FRAMES, RING_WR, RING_RD, IRQ_STATUS, CFG_MODE),
                            "in operation")
    await bench.write(IRQ_ENABLE, 0)
    await bench.cycles(300)
    assert bench.n > 300 and not any(bench.emit), "emitter high after reset"

    bench.set_stalls()
    bench.scene = PeriodicScene(random_waves(cfg, bench.np_rng), cfg.delay)
    run = await bench.start(cfg)
    got = await collect(bench, 2)
    got += await stop_and_check(bench, run)
    assert [item[0] for item in got] == list(range(run.nframes)), "frame numbers restart at zero"
    await check_counters(bench, len(got))
    bench.assert_no_errors()


@cocotb.test(timeout_time=1, timeout_unit="ms")
async def test_references(dut):
    """The polynomials used are galois' primitive polynomials."""
    bench = await setup(dut, 50_000)
    for m, poly in PRIMITIVE.items():
        assert int(galois.primitive_poly(2, m)) == poly, f"m = {m}"
        assert model.check_config(small_config(m))[0], f"m = {m}: {model.check_config(small_config(m))[1]}"
    bench.assert_no_errors()


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def test_guard_on_change(dut):
    """A committed change of CHIP_DIV from 2 to 1 while running starts a
    guard of two new periods at the next boundary; frames then continue."""
    bench = await setup(dut, 2_000_000)
    rng = random.Random(bench.seed + 13)
    old = small_config(7, chip_div=2)
    new = replace(old, chip_div=1, periods=min_periods(7, 1, old.win_len))
    bench.scene, _ = echo_scene(old, rng)
    run = await bench.start(old)
    while run.n0 is None or bench.n < run.frame_start(1) + 200:
        await bench.cycles(16)
    assert bench.n < run.frame_start(2) - 600, "commit window missed"
    await bench.write_config(new)
    await bench.write_ctrl(commit=True)
    assert bench.n + new.n + 8 + 24 < run.frame_start(2), "commit too close to the boundary"
    got = await collect(bench, 1)
    boundary = run.frame_start(2)
    run.nframes = 2
    run.end = boundary
    after = replace(new, delay=list(new.delay))
    second = blr_env.Run(cfg=after, prev_period_len=old.period_len, first_frame=2, n0=boundary)
    bench.runs.append(second)
    assert second.guard == 2, "guard rule of the model"
    got += await collect(bench, 3)
    await bench.stop()
    bench.finish_run(second)
    got += await bench.check_new_entries()
    bench.check_emitter(run, upto=boundary)
    bench.check_emitter(second, stopped=True)
    numbers = [item[0] for item in got]
    assert numbers == list(range(2 + second.nframes)), f"frames {numbers}"
    for number, used, *_ in got:
        assert used.chip_div == (2 if number < 2 else 1), f"frame {number} has CHIP_DIV {used.chip_div}"
    bench.assert_no_errors()


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_diag_capture(dut):
    """A diagnostic frame sends the alignment pattern and stores raw samples;
    frames that find no free bank set are counted as overruns."""
    bench = await setup(dut, 600_000)
    rng = random.Random(bench.seed + 14)
    cfg = small_config(7, chip_div=2, diag=True, delay=[rng.randint(0, 63) for _ in range(NUM_BEAMS)])
    bench.scene, _ = echo_scene(cfg, rng, lags_per_beam=2, noise=5)
    run = await bench.start(cfg)
    got = await collect(bench, 2)
    got += await stop_and_check(bench, run)
    for number, used, record, *_ in got:
        assert (record[0] >> 34) & 1, f"frame {number}: DIAG clear in the descriptor"
    # Raw capture writes two beats per frame sample at m = 7, so later frames may overrun
    overruns = await bench.read(OVERRUNS)
    assert len(got) + overruns == run.nframes, f"{len(got)} written and {overruns} overruns of {run.nframes}"
    await check_counters(bench, len(got), overruns=overruns)
    bench.log.info("%d diagnostic frames written, %d overruns", len(got), overruns)
    await bench.write(OVERRUNS, 0)
    assert await bench.read(OVERRUNS) == 0, "OVERRUNS not cleared by a write"
    bench.assert_no_errors()


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_restart_guard(dut):
    """A start from idle after a run with a longer period sends a guard as
    long as that period (the reading that the last active configuration is
    the one active before)."""
    bench = await setup(dut, 600_000)
    rng = random.Random(bench.seed + 15)
    first = small_config(7, chip_div=2)
    bench.scene, _ = echo_scene(first, rng)
    run = await bench.start(first)
    got = await collect(bench, 1)
    got += await stop_and_check(bench, run)
    second = small_config(7, chip_div=1)
    run = await bench.start(second)
    assert run.guard == 2
    got += await collect(bench, 1)
    got += await stop_and_check(bench, run)
    bench.log.info("restart guard of %d periods matches the emitter", run.guard)
    bench.assert_no_errors()


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_bus_error(dut):
    """A refused write sets ERROR in that entry's final descriptor, counts
    in BUS_ERRORS and raises IRQ_STATUS.BUS_ERROR; the ring keeps going."""
    bench = await setup(dut, 800_000)
    cfg = small_config(7, ring_base=0x0040_0000)
    bad = model.entry_address(cfg, 1) + model.PROF_OFF + 3 * model.PROF_STRIDE
    bench.ram.fail_ranges = [(bad, bad + 0x80)]
    bench.scene = PeriodicScene(random_waves(cfg, bench.np_rng), cfg.delay)
    run = await bench.start(cfg)
    got = await collect(bench, 3)
    bench.ram.fail_ranges = []
    got += await stop_and_check(bench, run)
    errors = [number for number, _, record, *_ in got if (record[0] >> 33) & 1]
    assert errors == [1], f"ERROR set in frames {errors}, want frame 1 only"
    assert await bench.read(IRQ_STATUS) & 0x2, "IRQ_STATUS.BUS_ERROR not set"
    assert await bench.read(BUS_ERRORS) == 1, "BUS_ERRORS count"
    assert await bench.read(FRAMES) == len(got), "FRAMES count with a bus error"
    await bench.write(BUS_ERRORS, 0)
    assert await bench.read(BUS_ERRORS) == 0, "BUS_ERRORS not cleared by a write"
    bench.assert_no_errors()


@cocotb.test(timeout_time=30, timeout_unit="ms")
async def test_go_toggle(dut):
    """GO cleared and set again before idle: the frame in progress finishes,
    the block goes idle and restarts with a new commit of the staging copy."""
    bench = await setup(dut, 1_000_000)
    rng = random.Random(bench.seed + 17)
    cfg = small_config(7, phase=rng.randint(0, 126))
    bench.scene, _ = echo_scene(cfg, rng)
    run = await bench.start(cfg)
    while run.n0 is None or bench.n < run.frame_start(1) + cfg.frame_len // 3:
        await bench.cycles(32)
    await bench.write(IRQ_STATUS, IRQ_ALL)
    await bench.write_ctrl(go=0)
    second = replace(cfg, phase=rng.randint(0, 126), echo_k=rng.randint(1, 12))
    await bench.write_config(second)
    await bench.write_ctrl(go=1)
    assert bench.n < run.frame_start(2), "the toggle missed frame 1"
    while not await bench.read(IRQ_STATUS) & IRQ_IDLE:
        await bench.cycles(4)
    bench.finish_run(run)
    assert run.nframes == 2, f"{run.nframes} frames timed before the restart, want 2"
    restart = blr_env.Run(cfg=second, prev_period_len=cfg.period_len, first_frame=2)
    bench.runs.append(restart)
    bench.check_emitter(run, stopped=True)
    got = await collect(bench, 4)
    got += await stop_and_check(bench, restart)
    numbers = [item[0] for item in got]
    assert numbers == list(range(2 + restart.nframes)), f"frames {numbers}"
    for number, used, *_ in got:
        assert used.phase == (cfg.phase if number < 2 else second.phase), f"frame {number} phase {used.phase}"
    bench.assert_no_errors()
