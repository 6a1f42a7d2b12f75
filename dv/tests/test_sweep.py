# Bichir-LRP sweeps over codes, lags and exponents

import random
import time
from dataclasses import replace

import galois
import numpy as np

import cocotb

import blr_model as model
import blr_refs
import test_corner as corner
import test_perf as perf
import test_top as top
from blr_env import (
    DELAY0, ECHO_K, IRQ_ENABLE, IRQ_FRAME, IRQ_IDLE, IRQ_STATUS, NUM_BEAMS, PRIMITIVE, RING_WR, ST_BUSY,
    ST_RUNNING, STATUS, WIN, LoopbackScene, PeriodicScene, small_config,
)


# Helpers
class Speed:
    """Simulated cycles per second of wall-clock time, logged as the test goes."""

    def __init__(self, bench):
        self.bench = bench
        self.cycle = bench.cycle
        self.wall = time.monotonic()

    def report(self, label):
        cycles = self.bench.cycle - self.cycle
        seconds = max(time.monotonic() - self.wall, 1e-6)
        self.bench.log.info("%s: %d cycles in %.0f s, %.0f cycles per second", label, cycles, seconds,
                            cycles / seconds)
        return cycles / seconds


def copy_cfg(cfg):
    return replace(cfg, delay=list(cfg.delay))


def code_polys(m, count, rng):
    """Primitive polynomials of degree m from galois: one with the fewest
    taps, one with the most, the largest and the default, then random
    others up to count."""
    polys = [int(poly) for poly in galois.primitive_polys(2, m)]
    taps = {poly: bin(poly).count("1") - 1 for poly in polys}
    fewest = min(taps.values())
    most = max(taps.values())
    chosen = [min(poly for poly in polys if taps[poly] == fewest),
              rng.choice([poly for poly in polys if taps[poly] == most])]
    for extra in (int(galois.primitive_poly(2, m)), int(galois.primitive_poly(2, m, method="max"))):
        if extra not in chosen:
            chosen.append(extra)
    others = [poly for poly in polys if poly not in chosen]
    rng.shuffle(others)
    chosen += others[:max(0, count - len(chosen))]
    for poly in chosen:
        assert galois.Poly.Int(poly).is_primitive(), f"{poly:#x} is not primitive"
    return chosen, fewest, most


def outside_window(cfg):
    return [lag for lag in range(cfg.n) if not cfg.bg_lo <= lag <= cfg.bg_hi]


def lag_scene(cfg, rng, dips=()):
    """Loopback scene of two returns per beam at lags outside the window,
    lag 0 on beam 0 and lag N - 1 on beam 1. Beams in dips carry one
    return below the background. Returns the scene and, per beam, the
    background and the returns in correlation units of the frame."""
    free = outside_window(cfg)
    ends = {0: 0, 1: cfg.n - 1}
    scene = LoopbackScene()
    plan = []
    scale = cfg.chip_div * cfg.periods
    for beam in range(NUM_BEAMS):
        lags = [ends[beam]] if beam in ends else []
        while len(lags) < 2:
            lag = rng.choice(free)
            if lag not in lags:
                lags.append(lag)
        background = rng.randint(600, 1500)
        scene.background[beam] = background
        returns = []
        for index, lag in enumerate(lags):
            amplitude = -rng.randint(5, 500) if beam in dips and index == 0 else rng.randint(5, 1200)
            scene.echoes[beam].append((cfg.delay[beam] + lag * cfg.chip_div, amplitude))
            returns.append((lag, amplitude * scale))
        plan.append((background * scale, returns))
    return scene, plan


class EntryWords:
    """64-bit words of a ring entry as written, by byte offset."""

    def __init__(self, raw):
        self.raw = raw

    def __getitem__(self, offset):
        return int.from_bytes(self.raw[offset:offset + 8], "little")


def profile_of(record, cfg, beam):
    base = model.PROF_OFF + model.PROF_STRIDE * beam
    words = [model.decode_profile_word(record[base + 8 * lag]) for lag in range(cfg.n)]
    return [word[0] for word in words], [word[1] for word in words]


def code_wave(cfg, lag):
    # Emitter chips as received at this lag, one period of N x D samples
    code = np.asarray(model.code_bits(cfg.m, cfg.poly, cfg.phase), dtype=np.int64)
    return np.roll(np.repeat(code, cfg.chip_div), lag * cfg.chip_div)


def spec_shift(values):
    # Smallest shift at which every RNE mantissa of the exact integers fits 32 bits
    shift = 0
    while any(not model.MANT_MIN <= model.rne_div(value, 1 << shift) <= model.MANT_MAX for value in values):
        shift += 1
    return shift


async def commit_delay_window(bench, cfg):
    # Write only the fields that change without a guard, then commit
    await bench.write(WIN, (cfg.bg_lo & 0xFFF) | ((cfg.bg_hi & 0xFFF) << 16))
    for beam in range(NUM_BEAMS):
        await bench.write(DELAY0 + 4 * beam, cfg.delay[beam])
    await bench.write(ECHO_K, cfg.echo_k)
    await bench.write_ctrl(commit=True)
    bench.staged = copy_cfg(cfg)


async def wait_sample(bench, sample, step=64):
    while bench.n < sample:
        await bench.cycles(min(step, max(1, sample - bench.n)))


async def wait_frame(bench, run, rel, offset=0, step=64):
    # Wait for a sample of frame rel of run, once the guard start is known
    while run.n0 is None:
        await bench.cycles(16)
    await wait_sample(bench, run.frame_start(rel) + offset, step)


# Codes at every degree
async def code_sweep(bench, m, count, frames_each, rng, chip_div=1):
    """Chain count configurations of degree m with other polynomials and
    phases in one run, each committed in mid-frame so that it applies at
    the next boundary after a guard, and check the exact delta response
    of every frame."""
    n = (1 << m) - 1
    polys, fewest, most = code_polys(m, count, rng)
    phases = [0, n - 1] + [rng.randint(1, n - 2) for _ in range(len(polys))]
    base = small_config(m, chip_div=chip_div, bg_lo=(n + 1) // 4, bg_hi=(n + 1) // 2 - 1,
                        delay=[rng.randint(0, 63) for _ in range(NUM_BEAMS)], echo_k=rng.randint(1, 12))
    configs = [replace(copy_cfg(base), poly=poly, phase=phases[index]) for index, poly in enumerate(polys)]
    for cfg in configs:
        ok, reasons = model.check_config(cfg)
        assert ok, f"m = {m}, POLY {cfg.poly:#x}: {reasons}"
    shorter = replace(base, periods=base.periods - 1)
    assert not model.check_config(shorter)[0], f"m = {m}: {base.periods} periods is not the smallest frame"
    bench.log.info("m = %d: POLY %s (%d to %d taps), PHASE %s, %d periods of %d, window %d to %d",
                   m, [f"{poly:#x}" for poly in polys], fewest, most, phases[:len(polys)], base.periods,
                   base.period_len, base.bg_lo, base.bg_hi)

    bench.scene, plan = lag_scene(base, rng, dips=(6,))
    runs = [await bench.start(configs[0])]
    for cfg in configs[1:]:
        rel, _ = await corner.commit_in_frame(bench, runs[-1], cfg, need=n + 1000, after=frames_each - 1)
        runs.append(corner.chain_run(bench, runs[-1], rel, cfg))
        assert runs[-1].guard == 1, "same period length, one guard period"
        if bench.ring_seen != await bench.read(RING_WR):
            await bench.check_new_entries()
            await bench.free_entries()
    await wait_sample(bench, runs[-1].frame_start(frames_each - 1) + 64)
    await corner.finish_chain(bench, runs)

    # Every frame of the sweep, in order, with the configuration planned for it
    checked = [item for item in bench.frames_checked if item[0] >= runs[0].first_frame]
    numbers = [number for number, _, _ in checked]
    total = sum(run.nframes for run in runs)
    assert numbers == list(range(runs[0].first_frame, runs[0].first_frame + total)), f"frames {numbers}"
    for run in runs:
        assert run.nframes == frames_each, f"POLY {run.cfg.poly:#x}: {run.nframes} frames, want {frames_each}"
    return runs, plan


async def check_code_frames(bench, runs, plan):
    # Read every record again and check it against the delta response of the specification
    for run in runs:
        for rel in range(run.nframes):
            number = run.first_frame + rel
            index = next(index for frame, index, _ in bench.frames_checked if frame == number)
            _, raw = bench.read_entry(run.cfg, index)
            record = EntryWords(raw)
            for beam, (background, returns) in enumerate(plan):
                top.check_delta(bench, record, run.cfg, beam, background, returns)
                m1, _ = profile_of(record, run.cfg, beam)
                for lag, amplitude in returns:
                    assert (m1[lag] < 0) == (amplitude < 0), f"frame {number} beam {beam}: sign at lag {lag}"
        bench.log.info("m = %d POLY %#x PHASE %d: %d frames with the exact delta response on every beam",
                       run.cfg.m, run.cfg.poly, run.cfg.phase, run.nframes)


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def test_codes_small(dut):
    """m = 7 to 10, four or more primitive polynomials each (the fewest and
    the most taps among them) at several phases, chained by commits in one
    run per degree: every frame gives the exact delta response, lags 0 and
    N - 1 and a return below the background included."""
    bench = await top.setup(dut, 600_000)
    speed = Speed(bench)
    rng = random.Random(bench.seed + 201)
    for m, chip_div, frames_each in ((7, 1, 2), (8, 2, 2), (9, 1, 1), (10, 1, 1)):
        runs, plan = await code_sweep(bench, m, 4, frames_each, rng, chip_div)
        await check_code_frames(bench, runs, plan)
    await top.check_counters(bench, len(bench.frames_checked))
    speed.report("m = 7 to 10")
    bench.assert_no_errors()


@cocotb.test(timeout_time=30, timeout_unit="ms")
async def test_codes_m11(dut):
    """m = 11 at the smallest accepted frame, three primitive polynomials
    (the fewest and the most taps, the largest) at phases 0, N - 1 and a
    random one, one frame each: the exact delta response."""
    bench = await top.setup(dut, 250_000)
    speed = Speed(bench)
    rng = random.Random(bench.seed + 211)
    runs, plan = await code_sweep(bench, 11, 3, 1, rng)
    await check_code_frames(bench, runs, plan)
    await top.check_counters(bench, len(bench.frames_checked))
    speed.report("m = 11")
    bench.assert_no_errors()


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def test_codes_m12(dut):
    """m = 12 at the smallest accepted frame (15 periods), three primitive
    polynomials (the fewest and the most taps, the largest) at phases 0,
    N - 1 and a random one, one frame each: the exact delta response."""
    bench = await top.setup(dut, 400_000)
    speed = Speed(bench)
    rng = random.Random(bench.seed + 212)
    runs, plan = await code_sweep(bench, 12, 3, 1, rng)
    assert runs[0].cfg.periods == 15, f"smallest frame of {runs[0].cfg.periods} periods"
    await check_code_frames(bench, runs, plan)
    await top.check_counters(bench, len(bench.frames_checked))
    speed.report("m = 12")
    bench.assert_no_errors()


# Every lag at m = 7
def every_lag_plan(rng, frames=16):
    """Lags of every beam per frame for m = 7: beam b returns from a fixed
    distance and moves over lags 16b to 16b + 15 by its DELAY, so that the
    eight beams cover all 127 lags in 16 frames."""
    n = 127
    flights = []
    schedule = []
    for beam in range(NUM_BEAMS):
        lags = list(range(16 * beam, min(16 * beam + 16, n)))
        while len(lags) < frames:
            lags.append(rng.choice(lags))
        rng.shuffle(lags)
        # DELAY = flight - lag must stay within 0 to 63 for every lag of the beam
        flights.append(rng.randint(max(lags), min(lags) + 63))
        schedule.append(lags)
    return flights, schedule


def free_window(used, n, rng, widest=16):
    # A window of lags that holds none of the used lags, as wide as it can be up to widest
    for width in range(widest, 0, -1):
        starts = [lo for lo in range(n - width + 1) if not any(lo <= lag < lo + width for lag in used)]
        if starts:
            lo = rng.choice(starts)
            return lo, lo + width - 1
    raise AssertionError(f"no free window among lags {sorted(used)}")


@cocotb.test(timeout_time=30, timeout_unit="ms")
async def test_every_lag_m7(dut):
    """m = 7, eight beams at fixed distances, DELAY and the window committed
    anew for each of 16 frames in one run: the returns land on every one of
    the 127 lags, each with the exact delta response."""
    bench = await top.setup(dut, 200_000)
    speed = Speed(bench)
    rng = random.Random(bench.seed + 221)
    frames = 16
    flights, schedule = every_lag_plan(rng, frames)
    base = small_config(7, bg_lo=0, bg_hi=102, phase=rng.randint(1, 125))
    assert base.periods == 25, "window of up to 103 lags at 25 periods"
    configs = []
    for frame in range(frames):
        lags = [schedule[beam][frame] for beam in range(NUM_BEAMS)]
        lo, hi = free_window(lags, base.n, rng)
        cfg = replace(base, bg_lo=lo, bg_hi=hi, delay=[flights[beam] - lags[beam] for beam in range(NUM_BEAMS)],
                      echo_k=rng.randint(1, 12))
        assert model.check_config(cfg)[0], model.check_config(cfg)[1]
        assert all(0 <= delay <= 63 for delay in cfg.delay)
        configs.append(cfg)
    backgrounds = [rng.randint(100, 2000) for _ in range(NUM_BEAMS)]
    amplitudes = [rng.randint(5, 2000) for _ in range(NUM_BEAMS)]
    bench.scene = LoopbackScene(background=list(backgrounds),
                                echoes=[[(flights[beam], amplitudes[beam])] for beam in range(NUM_BEAMS)])
    bench.log.info("distances %s samples, amplitudes %s", flights, amplitudes)

    run = await bench.start(configs[0])
    run.commits = [(0, copy_cfg(configs[0]))]
    for frame in range(1, frames):
        # Commit early in the frame before, so that the copy applies at its start
        await wait_frame(bench, run, frame - 1, 8, step=16)
        await commit_delay_window(bench, configs[frame])
        run.commits.append((bench.n, copy_cfg(configs[frame])))
        assert bench.n + base.n + 8 + 64 < run.frame_start(frame), f"commit for frame {frame} too late"
        if bench.ring_seen != await bench.read(RING_WR):
            await bench.check_new_entries()
            await bench.free_entries()
    await wait_frame(bench, run, frames - 1, 8, step=16)
    await top.stop_and_check(bench, run)
    assert run.nframes == frames, f"{run.nframes} frames timed, want {frames}"

    covered = {}
    scale = base.periods
    for number, index, used in bench.frames_checked:
        assert used == configs[number], f"frame {number} carried another copy"
        _, raw = bench.read_entry(used, index)
        record = EntryWords(raw)
        for beam in range(NUM_BEAMS):
            lag = flights[beam] - used.delay[beam]
            assert lag == schedule[beam][number]
            top.check_delta(bench, record, used, beam, backgrounds[beam] * scale, [(lag, amplitudes[beam] * scale)])
            covered.setdefault(lag, []).append((number, beam))
    missing = sorted(set(range(base.n)) - set(covered))
    assert not missing, f"lags never reached: {missing}"
    bench.log.info("%d frames: every lag from 0 to %d landed exactly (%d returns)", len(bench.frames_checked),
                   base.n - 1, sum(len(hits) for hits in covered.values()))
    await top.check_counters(bench, frames)
    speed.report("every lag")
    bench.assert_no_errors()


# Negative profiles and exponents
def dip_waves(cfg, rng):
    """Dense periodic scenes below a high background: code-shaped dips of
    random depth, noise fixed per period, one beam with a strong return
    inside the window, so that its mean lies above nearly every lag."""
    waves = []
    dips = []
    free = outside_window(cfg)
    window = list(range(cfg.bg_lo, cfg.bg_hi + 1))
    length = cfg.period_len
    for beam in range(NUM_BEAMS):
        background = rng.randint(3000, 4000)
        wave = np.full(length, background, dtype=np.int64)
        planned = []
        if beam == 7:
            lag = rng.choice(window)
            wave = rng.randint(500, 1000) + rng.randint(1500, 3000) * code_wave(cfg, lag)
        else:
            for _ in range(rng.randint(1, 3)):
                lag = rng.choice(free)
                depth = rng.randint(200, 900)
                wave = wave - depth * code_wave(cfg, lag)
                planned.append(lag)
            if beam % 2:
                wave = wave + rng.randint(50, 400) * code_wave(cfg, rng.choice(free))
        spread = 20 if beam == 7 else 100
        noise = np.asarray([rng.randint(-spread, spread) for _ in range(length)], dtype=np.int64)
        waves.append(np.clip(wave + noise, 0, model.ADC_MAX))
        dips.append(planned)
    return waves, dips


@cocotb.test(timeout_time=30, timeout_unit="ms")
async def test_negative_profiles(dut):
    """Returns below the background: exact negative delta responses at
    m = 8, D = 2, then dense dips with noise at m = 9, every record
    bit-exact to the model and within 0.5 output LSB of float64, p1
    negative at every dip and no dip in an echo list."""
    bench = await top.setup(dut, 250_000)
    speed = Speed(bench)
    rng = random.Random(bench.seed + 231)

    # Lone dips and returns: p1 = -A at each dip
    cfg = small_config(8, chip_div=2, delay=[rng.randint(0, 63) for _ in range(NUM_BEAMS)])
    scene = LoopbackScene()
    plan = []
    scale = cfg.periods * cfg.chip_div
    free = outside_window(cfg)
    for beam in range(NUM_BEAMS):
        background = rng.randint(2000, 4000)
        lags = rng.sample(free, 3)
        depths = [rng.randint(1, background // 2 - 1) for _ in range(2)]
        returns = [(lags[0], -depths[0]), (lags[1], -depths[1])]
        if beam % 2:
            returns.append((lags[2], rng.randint(1, model.ADC_MAX - background)))
        scene.background[beam] = background
        scene.echoes[beam] = [(cfg.delay[beam] + lag * cfg.chip_div, amplitude) for lag, amplitude in returns]
        plan.append((background * scale, [(lag, amplitude * scale) for lag, amplitude in returns]))
    bench.scene = scene
    run = await bench.start(cfg)
    got = await top.collect(bench, 2)
    got += await top.stop_and_check(bench, run)
    negative = 0
    for number, used, record, _, _ in got:
        for beam, (background, returns) in enumerate(plan):
            top.check_delta(bench, record, used, beam, background, returns)
            m1, m2 = profile_of(record, used, beam)
            listed = corner.listed_lags(record, beam)
            for lag, amplitude in returns:
                if amplitude < 0:
                    assert m1[lag] < 0 and (lag == 0 or m2[lag] < 0), f"frame {number} beam {beam}: lag {lag}"
                    assert lag not in listed, f"frame {number} beam {beam}: dip at {lag} listed as an echo"
                    negative += 1
    bench.log.info("m = 8, D = 2: %d frames, %d dips with p1 = -A exactly", len(got), negative)

    # Dense dips with noise
    cfg = small_config(9, echo_k=rng.randint(1, 10), phase=rng.randint(0, 510),
                       delay=[rng.randint(0, 63) for _ in range(NUM_BEAMS)])
    waves, dips = dip_waves(cfg, rng)
    bench.scene = PeriodicScene(waves, cfg.delay, idle=rng.randint(0, 4095))
    run = await bench.start(cfg)
    got = await top.collect(bench, 2)
    got += await top.stop_and_check(bench, run)
    for number, used, record, beams, _ in got:
        for beam in range(NUM_BEAMS):
            m1, m2 = profile_of(record, used, beam)
            for lag in dips[beam]:
                assert m1[lag] < 0, f"frame {number} beam {beam}: p1({lag}) = {m1[lag]} at a dip"
                assert lag not in corner.listed_lags(record, beam), f"beam {beam}: dip at {lag} listed"
            if beam == 7:
                below = sum(1 for value in m1 if value < 0)
                assert below > used.n * 3 // 4, f"frame {number} beam 7: only {below} lags below the mean"
        lows = [min(profile_of(record, used, beam)[0]) for beam in range(NUM_BEAMS)]
        bench.log.info("m = 9 frame %d: smallest p1 mantissa per beam %s, E1 %s", number, lows,
                       [corner.header_of(record, beam)["e1"] for beam in range(NUM_BEAMS)])
    speed.report("negative profiles")
    bench.assert_no_errors()


def extreme_waves(cfg, rng):
    """Per beam: a full-scale return at lag N - 1, a full-scale dip at
    N - 1, one sample of 1 per period, all zero, all 4095, a full-scale
    return at lag 0, a full-scale dip at lag 1 and uniform noise over the
    whole range."""
    last = cfg.n - 1
    code = code_wave
    length = cfg.period_len
    one = np.zeros(length, dtype=np.int64)
    one[rng.randrange(length)] = 1
    waves = [
        model.ADC_MAX * code(cfg, last),
        model.ADC_MAX * (1 - code(cfg, last)),
        one,
        np.zeros(length, dtype=np.int64),
        np.full(length, model.ADC_MAX, dtype=np.int64),
        model.ADC_MAX * code(cfg, 0),
        model.ADC_MAX * (1 - code(cfg, 1)),
        np.asarray([rng.randint(0, model.ADC_MAX) for _ in range(length)], dtype=np.int64),
    ]
    # Background and returns of the beams whose delta response is known, in correlation units
    scale = cfg.periods * cfg.chip_div
    full = model.ADC_MAX * scale
    deltas = {0: (0, [(last, full)]), 1: (full, [(last, -full)]), 3: (0, []), 4: (full, []),
              5: (0, [(0, full)]), 6: (full, [(1, -full)])}
    return waves, deltas


async def stop_after_one(bench, run):
    """Clear GO in the first frame and wait without register traffic until
    the frame is nearly over, then for IDLE."""
    await wait_frame(bench, run, 0, 64)
    await bench.write_ctrl(go=0)
    await wait_sample(bench, run.frame_start(1) - 256, step=4096)
    await bench.stop()
    bench.finish_run(run)
    bench.check_emitter(run, stopped=True)


async def extreme_frame(bench, cfg, rng):
    """One frame of extreme_waves: the delta beams exact by the
    specification, all beams bit-exact to the model and float64, and the
    exponents at their ends. Returns the exponents seen."""
    waves, deltas = extreme_waves(cfg, rng)
    bench.scene = PeriodicScene(waves, cfg.delay)
    run = await bench.start(cfg)
    await stop_after_one(bench, run)
    got = await bench.check_new_entries()
    await bench.free_entries()
    assert len(got) == 1 and run.nframes == 1, f"{len(got)} entries of {run.nframes} frames"
    number, used, record, _, clips = got[0]
    low = -(cfg.m - 1)
    exponents = []
    for beam in range(NUM_BEAMS):
        header = corner.header_of(record, beam)
        exponents.append((header["e1"], header["e2"]))
        if beam in deltas:
            top.check_delta(bench, record, used, beam, *deltas[beam])
    for beam in (0, 1, 3, 4, 5, 6):
        assert clips[beam] == cfg.frame_len, f"beam {beam}: {clips[beam]} clipped samples"

    # Ends of the range: the smallest exponents from one sample of 1, the largest from full scale at N - 1
    assert exponents[2] == (low, low), f"one sample of 1: exponents {exponents[2]}, want {low}"
    full = model.ADC_MAX * cfg.periods * cfg.chip_div << (cfg.m - 1)
    last = cfg.n - 1
    want = (spec_shift([full]) + low, spec_shift([full * last * last]) + low)
    want_dip = (spec_shift([-full]) + low, spec_shift([-full * last * last]) + low)
    assert exponents[0] == want, f"full-scale return at lag {last}: exponents {exponents[0]}, want {want}"
    assert exponents[1] == want_dip, f"full-scale dip at lag {last}: exponents {exponents[1]}, want {want_dip}"
    assert min(e1 for e1, _ in exponents) == low and min(e2 for _, e2 in exponents) == low
    assert max(e2 for _, e2 in exponents) == want[1], f"largest E2 {max(e2 for _, e2 in exponents)}"
    m1, _ = profile_of(record, used, 1)
    assert min(m1) == m1[last] < 0, "full-scale dip is not the lowest p1"
    bench.log.info("m = %d, %d periods: E1 from %d to %d, E2 from %d to %d (per beam %s)", cfg.m, cfg.periods,
                   min(e1 for e1, _ in exponents), max(e1 for e1, _ in exponents),
                   min(e2 for _, e2 in exponents), max(e2 for _, e2 in exponents), exponents)
    return exponents


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def test_exponent_range(dut):
    """Smallest and largest exponents of both profiles in one frame at
    m = 7 and at m = 12 (15 periods): one sample of 1 per period gives
    E1 = E2 = -(m - 1), full-scale returns and dips at lag N - 1 give the
    largest E2, exactly as the specification computes them; every record
    bit-exact to the model and within 0.5 output LSB of float64."""
    bench = await top.setup(dut, 300_000)
    speed = Speed(bench)
    rng = random.Random(bench.seed + 241)
    for m in (7, 12):
        n = (1 << m) - 1
        cfg = small_config(m, bg_lo=(n + 1) // 4, bg_hi=(n + 1) // 2 - 1, phase=rng.randint(0, n - 1),
                           delay=[rng.randint(0, 63) for _ in range(NUM_BEAMS)])
        assert model.check_config(cfg)[0], model.check_config(cfg)[1]
        await extreme_frame(bench, cfg, rng)
    speed.report("exponent range")
    bench.assert_no_errors()


# Long: runs only when selected by name (COCOTB_TEST_FILTER)
@cocotb.test(timeout_time=40, timeout_unit="ms", skip=True)
async def test_p1_shift(dut):
    """m = 7, 8,195 periods (1,040,765 cycles): a full-scale return and a
    full-scale dip need a p1 shift of one, the smallest frame in which E1
    rises above -(m - 1) at any m."""
    bench = await top.setup(dut, 1_200_000)
    speed = Speed(bench)
    rng = random.Random(bench.seed + 251)
    cfg = small_config(7, periods=8195, bg_lo=32, bg_hi=63, phase=rng.randint(0, 126),
                       delay=[rng.randint(0, 63) for _ in range(NUM_BEAMS)])
    assert model.check_config(cfg)[0], model.check_config(cfg)[1]
    full = model.ADC_MAX * cfg.periods << (cfg.m - 1)
    assert spec_shift([full]) == 1 and spec_shift([model.ADC_MAX * (cfg.periods - 1) << (cfg.m - 1)]) == 0
    exponents = await extreme_frame(bench, cfg, rng)
    assert exponents[0][0] == exponents[1][0] == 1 - (cfg.m - 1), f"E1 {exponents[:2]}"
    speed.report("p1 shift")
    bench.assert_no_errors()


# Full scale at the bounds of the accumulator and the transform
def full_scale_waves(cfg, rng):
    length = cfg.period_len
    return [
        np.full(length, model.ADC_MAX, dtype=np.int64),
        model.ADC_MAX * code_wave(cfg, cfg.n - 1),
        model.ADC_MAX * (1 - code_wave(cfg, cfg.n - 1)),
        model.ADC_MAX * code_wave(cfg, 0),
        np.asarray([rng.choice((0, model.ADC_MAX)) for _ in range(length)], dtype=np.int64),
        model.ADC_MAX - np.asarray([rng.randint(0, 3) for _ in range(length)], dtype=np.int64),
        np.zeros(length, dtype=np.int64),
        np.asarray([rng.randint(0, model.ADC_MAX) for _ in range(length)], dtype=np.int64),
    ]


async def check_periodic_entries(bench, cfg, waves):
    """Check new entries against the model of the periodic scene, without
    keeping every sample of a long frame as Python values."""
    x = model.chip_sums(cfg, waves, "periodic")
    clips = model.clip_counts(cfg, waves, "periodic")
    beams = model.model_frame(cfg, x, bench.rcorr, bench.echo)
    wr = await bench.read(RING_WR)
    got = []
    while bench.ring_seen != wr:
        index = bench.ring_seen
        _, raw = bench.read_entry(cfg, index)
        number = int.from_bytes(raw[0:4], "little")
        record = model.frame_record(cfg, beams, clips, number)
        diffs = [offset for offset, want in record.items()
                 if int.from_bytes(raw[offset:offset + 8], "little") != want]
        assert not diffs, f"entry {index} (frame {number}) differs from the model in {len(diffs)} words, " \
                          f"first +{diffs[0]:#x}"
        blr_refs.check_float_reference(record, x, cfg, bench.rcorr)
        bench.log.info("entry %d frame %d matches the model (%d words)", index, number, len(record))
        got.append((number, record))
        bench.ring_seen = (index + 1) % 32
    await bench.free_entries()
    return got, x, beams


async def full_scale_frame(dut, periods, cycles):
    """One m = 7 frame of full-scale scenes: every sample 4095 on one beam
    puts each chip sum at 4095 x PERIODS, and full-scale returns and dips
    at lags 0 and N - 1 drive the transform to its largest values, with
    the design's assertions on. The record must be bit-exact to the model."""
    bench = await top.setup(dut, cycles)
    speed = Speed(bench)
    rng = random.Random(bench.seed + 261)
    cfg = small_config(7, periods=periods, bg_lo=32, bg_hi=63, phase=rng.randint(0, 126),
                       delay=[rng.randint(0, 63) for _ in range(NUM_BEAMS)])
    assert model.check_config(cfg)[0], model.check_config(cfg)[1]
    waves = full_scale_waves(cfg, rng)
    bench.scene = PeriodicScene(waves, cfg.delay)
    run = await bench.start(cfg)
    await wait_frame(bench, run, 0, 64)
    await bench.write_ctrl(go=0)
    for sample in range(run.frame_start(0) + 1_000_000, run.frame_start(1), 1_000_000):
        await wait_sample(bench, sample, step=4096)
        speed.report(f"sample {bench.n} of {run.frame_start(1)}")
    await wait_sample(bench, run.frame_start(1) - 256, step=4096)
    await bench.stop()
    bench.finish_run(run)
    bench.check_emitter(run, stopped=True)
    assert run.nframes == 1, f"{run.nframes} frames timed"
    got, x, beams = await check_periodic_entries(bench, cfg, waves)
    assert len(got) == 1, f"{len(got)} entries"
    largest = max(max(sums) for sums in x)
    peak = max(max(abs(value) for value in result.r) for result in beams)
    bench.log.info("largest chip sum %d (bound 2^28), largest |r| %d (bound 2^39), E1 %s, E2 %s", largest, peak,
                   [result.e1 for result in beams], [result.e2 for result in beams])
    assert largest == model.ADC_MAX * periods < 1 << 28
    assert peak < 1 << 39
    speed.report("full scale")
    bench.assert_no_errors()


# Long: runs only when selected by name (COCOTB_TEST_FILTER)
@cocotb.test(timeout_time=100, timeout_unit="ms", skip=True)
async def test_full_scale(dut):
    """m = 7, PERIODS = 65,536 at D = 1 (8,323,072 cycles), the accumulator
    and the transform at their bounds."""
    await full_scale_frame(dut, model.PERIODS_MAX, 8_500_000)


# Interrupt handler at the target rate
async def irq_handler_at_rate(dut, frames, cycles):
    """m = 12, D = 1, 16 periods with the bus stalls of the throughput
    target. On each FRAME interrupt the handler acknowledges IRQ_STATUS,
    writes RING_RD, rewrites DELAY and ECHO_K and commits."""
    bench, log = await perf.setup(dut, cycles)
    speed = Speed(bench)
    rng = random.Random(bench.seed + 271)
    bench.set_stalls(aw=0.3, w=0.3, b_delay=256)
    cfg = model.FrameConfig(m=12, chip_div=1, periods=16, poly=PRIMITIVE[12],
                            delay=[rng.randint(0, 63) for _ in range(NUM_BEAMS)])
    assert model.check_config(cfg)[0]
    await bench.write(IRQ_STATUS, 0x7F)
    await bench.write(IRQ_ENABLE, IRQ_FRAME)
    bench.scene = perf.noisy_scene(bench, cfg)
    run = await bench.start(cfg)
    run.commits = [(0, copy_cfg(cfg))]
    start = bench.cycle
    got = []
    stopped = False
    while len(got) < frames:
        await bench.cycles(32)
        assert bench.cycle - start < cycles, f"only {len(got)} of {frames} entries"
        if not stopped and run.n0 is not None and bench.n >= run.frame_start(frames - 1) + 64:
            await bench.write_ctrl(go=0)
            stopped = True
        if not int(dut.o_irq.value):
            continue
        status = await bench.read(IRQ_STATUS)
        assert status & ~IRQ_IDLE == IRQ_FRAME, f"IRQ_STATUS {status:#x} in the handler, want FRAME"
        await bench.write(IRQ_STATUS, IRQ_FRAME)
        new = await bench.check_new_entries(margin=24)
        assert len(new) == 1, f"interrupt {len(got)} found {len(new)} new entries"
        got += new
        await bench.free_entries()
        change = replace(run.commits[-1][1], delay=[rng.randint(0, 63) for _ in range(NUM_BEAMS)],
                         echo_k=rng.randint(1, 18))
        for beam in range(NUM_BEAMS):
            await bench.write(DELAY0 + 4 * beam, change.delay[beam])
        await bench.write(ECHO_K, change.echo_k)
        await bench.write_ctrl(commit=True)
        run.commits.append((bench.n, change))
        bench.log.info("handled frame %d at sample %d, %d cycles per second so far", new[0][0], bench.n,
                       (bench.cycle - speed.cycle) / max(time.monotonic() - speed.wall, 1e-6))

    await bench.wait_irq_bit(IRQ_IDLE, 400_000)
    status = await bench.read(STATUS)
    assert not status & (ST_BUSY | ST_RUNNING), f"STATUS {status:#x} with IDLE set"
    bench.finish_run(run)
    assert run.nframes == frames, f"{run.nframes} frames timed, want {frames}"
    bench.check_emitter(run, stopped=True)
    assert not await bench.check_new_entries(), "entries after the last interrupt"
    numbers = [item[0] for item in got]
    assert numbers == list(range(frames)), f"frames {numbers}"
    await perf.check_counters(bench, frames)
    assert len(log.irq_rises) == frames, f"{len(log.irq_rises)} interrupts for {frames} frames"
    used = [used for _, _, used in bench.frames_checked]
    changed = sum(1 for a, b in zip(used, used[1:]) if a != b)
    indices = [index for _, index, _ in bench.frames_checked]
    bench.log.info("%d frames, %d interrupts, configuration changed %d times, ring indices %s", frames,
                   len(log.irq_rises), changed, indices)
    assert changed >= frames - 3, "committed changes did not reach the frames"
    speed.report(f"interrupt handler, {frames} frames")
    bench.assert_no_errors()


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def test_irq_target_rate(dut):
    """Interrupt handler at the target rate for four frames: no drop, no
    overrun, exactly one interrupt per frame, every record exact."""
    await irq_handler_at_rate(dut, 4, 400_000)


# Long: runs only when selected by name (COCOTB_TEST_FILTER)
@cocotb.test(timeout_time=150, timeout_unit="ms", skip=True)
async def test_irq_ring_wrap(dut):
    """The same handler for 18 frames, more than the ring holds, so that the
    ring indices wrap past entry 15."""
    await irq_handler_at_rate(dut, 18, 1_400_000)
