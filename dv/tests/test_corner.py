# Bichir-LRP corner-case tests

import itertools
import random
from dataclasses import replace
from fractions import Fraction

import galois
import numpy as np

import cocotb
from cocotb.triggers import FallingEdge

import blr_env
import blr_model as model
import test_top as top
from blr_env import (
    CLIP0, CTRL, ECHO_K, FRAMES, ID, IRQ_ENABLE, IRQ_FRAME, IRQ_OVERRUN, IRQ_REJECT, IRQ_STATUS, NUM_BEAMS,
    OVERRUNS, RING_WR, ST_PENDING, ST_REJECT, STATUS, LoopbackScene, PeriodicScene, small_config,
)


# Helpers
def copy_cfg(cfg):
    return replace(cfg, delay=list(cfg.delay))


def header_of(record, beam):
    base = model.HDR_OFF + model.HDR_STRIDE * beam
    return model.decode_header([record[base + 8 * index] for index in range(model.HDR_WORDS)])


def listed_lags(record, beam):
    return [lag for lag, _, _ in header_of(record, beam)["echoes"]]


def check_positions(record, beams, cfg):
    """Each listed echo lies within 1/64 bin of the float64 parabolic vertex
    through the model's r."""
    n = cfg.n
    checked = 0
    for beam, result in enumerate(beams):
        r = np.asarray(result.r, dtype=np.float64)
        for lag, offset, _ in header_of(record, beam)["echoes"]:
            y_minus, y_zero, y_plus = r[(lag - 1) % n], r[lag], r[(lag + 1) % n]
            vertex = 0.5 * (y_plus - y_minus) / (2.0 * y_zero - y_minus - y_plus)
            error = abs(offset / 256.0 - vertex)
            assert error <= 1.0 / 64.0, (
                f"beam {beam} lag {lag}: OFF {offset}/256 is {error:.5f} bin from the vertex {vertex:.5f}")
            checked += 1
    return checked


def chain_run(bench, old, rel, new):
    """The change committed in frame rel of old applies after that frame
    with a guard: end old there and start a run of new at the boundary."""
    boundary = old.frame_start(rel + 1)
    old.nframes = rel + 1
    old.end = boundary
    run = blr_env.Run(cfg=copy_cfg(new), prev_period_len=old.cfg.period_len,
                      first_frame=old.first_frame + rel + 1, n0=boundary)
    bench.runs.append(run)
    bench.active_period_len = new.period_len
    return run


async def commit_in_frame(bench, run, new, need=1200, after=0):
    """Stage new and commit it in a frame of run (frame after or later)
    early enough that it applies at the end of that frame."""
    while True:
        if run.n0 is not None and bench.n >= run.frame_start(after):
            rel = (bench.n - run.frame_start(0)) // run.cfg.frame_len
            if run.frame_start(rel + 1) - bench.n > need:
                break
        await bench.cycles(16)
    boundary = run.frame_start(rel + 1)
    await bench.write_config(new)
    await bench.write_ctrl(commit=True)
    sample = bench.n
    longest = max(new.n if 7 <= new.m <= 12 else 4095, run.cfg.n)
    assert sample + longest + 8 + 24 < boundary, (
        f"commit at sample {sample} too close to the boundary at {boundary}")
    bench.log.info("committed in frame %d at sample %d, boundary at %d", run.first_frame + rel, sample, boundary)
    return rel, sample


async def finish_chain(bench, runs):
    # Stop the last run, take the remaining entries and check the whole emitter stream
    last = runs[-1]
    await bench.stop()
    bench.finish_run(last)
    rest = await bench.check_new_entries()
    await bench.free_entries()
    for run in runs[:-1]:
        bench.check_emitter(run, upto=run.end)
    bench.check_emitter(last, stopped=True)
    return rest


class ClipScene(LoopbackScene):
    """Loopback scene with whole stretches forced to one ADC value on every
    beam, placed relative to the frame starts once the guard is found."""

    def __init__(self, stretches, **kwargs):
        super().__init__(**kwargs)
        # (frame, first period, periods, extra samples, value)
        self.stretches = stretches
        self.windows = []

    def guard_found(self, run):
        period = run.cfg.period_len
        self.windows = []
        for frame, first, periods, extra, value in self.stretches:
            start = run.frame_start(frame) + first * period
            self.windows.append((start, start + periods * period + extra, value))

    def sample(self, n, emit):
        values, packed = super().sample(n, emit)
        for start, end, value in self.windows:
            if start <= n < end:
                values = [value] * NUM_BEAMS
                packed = sum(value << (12 * beam) for beam in range(NUM_BEAMS))
        return values, packed


def stream_clip_counts(bench, run, frames):
    # Valid clipped samples that the receive rule assigns to each frame, per beam
    return model.clip_totals(bench.frame_outcomes(run, frames))


# Tests
@cocotb.test(timeout_time=30, timeout_unit="ms")
async def test_echo_cases(dut):
    """Echo lists at the top level: small beside large, lags 0 and N - 1,
    adjacent and separated echoes, more than four maxima, equal heights,
    sub-bin position against the parabolic vertex."""
    bench = await top.setup(dut, 400_000)
    delays = [0, 5, 63, 17, 30, 1, 44, 9]
    cfg = small_config(7, chip_div=2, bg_lo=70, bg_hi=120, echo_k=6, delay=delays)
    div = cfg.chip_div
    # Per beam: background, echoes as (lag, amplitude, extra samples), expected lags in order
    cases = [
        (100, [(10, 1, 0), (30, 2000, 0)], [30, 10]),
        (300, [(0, 700, 0), (40, 300, 0)], [0, 40]),
        (200, [(126, 900, 0), (5, 400, 0)], [126, 5]),
        (150, [(20, 600, 0), (21, 400, 0)], [20]),
        (150, [(20, 600, 0), (22, 400, 0)], [20, 22]),
        (50, [(5, 100, 0), (10, 500, 0), (15, 300, 0), (20, 600, 0), (25, 200, 0), (30, 400, 0)],
         [20, 10, 30, 15]),
        (80, [(50, 300, 0), (8, 300, 0), (35, 300, 0), (14, 300, 0), (27, 300, 0)], [8, 14, 27, 35]),
        (120, [(40, 800, 1), (60, 200, 0)], [40, 60]),
    ]
    scene = LoopbackScene()
    for beam, (background, echoes, _) in enumerate(cases):
        scene.background[beam] = background
        for lag, amplitude, extra in echoes:
            assert lag < cfg.bg_lo or lag > cfg.bg_hi, "echo inside the window"
            scene.echoes[beam].append((delays[beam] + lag * div + extra, amplitude))
    bench.scene = scene
    run = await bench.start(cfg)
    got = await top.collect(bench, 2)
    got += await top.stop_and_check(bench, run)
    assert len(got) >= 2, "fewer than two frames written"
    positions = 0
    for number, used, record, beams, _ in got:
        for beam, (_, _, want) in enumerate(cases):
            seen = listed_lags(record, beam)
            assert seen == want, f"frame {number} beam {beam}: echoes at {seen}, want {want}"
            assert [echo[0] for echo in beams[beam].echoes] == want, f"beam {beam}: model lists otherwise"
        # Sub-bin offsets from the scene: one between two equal bins, one a quarter bin off, none for lone echoes
        assert header_of(record, 7)["echoes"][0][1] == 128, "half-bin echo of beam 7 not at +128/256"
        assert header_of(record, 3)["echoes"][0][1] == 64, "echo pair of beam 3 not at +64/256"
        for beam in (0, 1, 2, 5, 6):
            offsets = [echo[1] for echo in header_of(record, beam)["echoes"]]
            assert not any(offsets), f"beam {beam}: lone echoes with offsets {offsets}"
        positions += check_positions(record, beams, used)
    bench.log.info("%d frames, echo lists as planned, %d positions within 1/64 bin", len(got), positions)
    bench.assert_no_errors()


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_threshold_tie(dut):
    """m = 7, 64 periods, window 100 to 102, ECHO_K 6, 1 LSB at lag 100 and
    3 LSB at lag 20: the truncated mean lists lag 20."""
    bench = await top.setup(dut, 300_000)
    rng = random.Random(bench.seed + 102)
    delays = [rng.randint(0, 63) for _ in range(NUM_BEAMS)]
    cfg = model.FrameConfig(m=7, poly=blr_env.PRIMITIVE[7], periods=64, bg_lo=100, bg_hi=102, echo_k=6,
                            delay=delays)
    assert model.check_config(cfg)[0]
    backgrounds = [0, 1, 7, 100, 555, 1000, 2047, 4000]
    scene = LoopbackScene(background=list(backgrounds))
    for beam in range(NUM_BEAMS):
        scene.echoes[beam] = [(delays[beam] + 100, 1), (delays[beam] + 20, 3)]
    bench.scene = scene

    # Expected from the rules of the specification
    scale = 1 << (cfg.m - 1)
    r20, r100 = 3 * scale * cfg.periods, scale * cfg.periods
    window = [r100, 0, 0]
    width = len(window)
    exact_mean = Fraction(sum(window), width)
    exact_noise = sum(abs(value - exact_mean) for value in window) / width
    assert r20 - exact_mean == cfg.echo_k * exact_noise, "scene is not a tie under the exact mean"
    mean_t = Fraction((sum(window) << model.F) // width, 1 << model.F)
    noise_t = Fraction(int(sum(abs(value - mean_t) for value in window) * (1 << model.F)) // width,
                       1 << model.F)
    assert r20 - mean_t > cfg.echo_k * noise_t, "truncated rule does not list lag 20"
    assert not r100 - mean_t > cfg.echo_k * noise_t
    v20 = r20 - exact_mean
    amplitude = model.rne_div(v20.numerator, v20.denominator)
    want = [(20, 0, amplitude)]
    bench.log.info("expected echo list %s (v(20) = %s)", want, v20)

    run = await bench.start(cfg)
    got = await top.collect(bench, 1)
    got += await top.stop_and_check(bench, run)
    for number, _, record, beams, _ in got:
        for beam in range(NUM_BEAMS):
            head = header_of(record, beam)
            assert head["e1"] == -(cfg.m - 1), f"beam {beam}: E1 {head['e1']}"
            assert head["echoes"] == want, f"frame {number} beam {beam}: echoes {head['echoes']}, want {want}"
            assert beams[beam].echoes == want
    bench.log.info("%d frames list lag 20 only on every beam", len(got))
    bench.assert_no_errors()


class GaussianScene(LoopbackScene):
    """Loopback scene with Gaussian noise of sigma LSB, rounded to whole
    LSB, on every beam."""

    def __init__(self, sigma, **kwargs):
        super().__init__(**kwargs)
        self.sigma = sigma

    def noise_sample(self):
        return round(self.rng.gauss(0.0, self.sigma))


@cocotb.test(timeout_time=30, timeout_unit="ms")
async def test_echo_k_noise_units(dut):
    """ECHO_K = 6 written as whole noise units, one target per beam at its
    own lag in Gaussian noise of 3 LSB: every echo list holds the target
    alone, although noise maxima pass 6/16 of a noise unit."""
    bench = await top.setup(dut, 300_000)
    rng = random.Random(bench.seed + 112)
    cfg = small_config(7, delay=[rng.randint(0, 63) for _ in range(NUM_BEAMS)])
    cfg = replace(cfg, echo_k=6)
    lags = rng.sample(range(2, cfg.bg_lo - 2), NUM_BEAMS)
    amplitudes = [rng.randint(10, 300) for _ in range(NUM_BEAMS)]
    scene = GaussianScene(3.0, rng=random.Random(bench.seed + 12))
    for beam in range(NUM_BEAMS):
        scene.background[beam] = rng.randint(200, 1500)
        scene.echoes[beam] = [(cfg.delay[beam] + lags[beam] * cfg.chip_div, amplitudes[beam])]
    bench.scene = scene
    bench.log.info("targets at lags %s, amplitudes %s", lags, amplitudes)

    # Stage with the firmware's threshold and read it back
    run = await bench.start(cfg)
    seen = await bench.read(ECHO_K)
    assert seen == 6, f"ECHO_K reads {seen}, written 6"
    got = await top.collect(bench, 2)
    got += await top.stop_and_check(bench, run)
    assert len(got) >= 2, "fewer than two frames written"

    # Check each list against the scene, the amplitude within the noise of the target's
    scale = cfg.periods * cfg.chip_div
    unit = 1 << (cfg.m - 1)
    passing_old = 0
    for number, used, record, beams, _ in got:
        assert used.echo_k == 6
        for beam in range(NUM_BEAMS):
            head = header_of(record, beam)
            listed = [lag for lag, _, _ in head["echoes"]]
            assert listed == [lags[beam]], (
                f"frame {number} beam {beam}: echoes at {listed}, want the target at {lags[beam]}")
            assert head["echoes"] == beams[beam].echoes, f"frame {number} beam {beam}: model lists otherwise"
            noise_t = Fraction((head["noise_int"] << model.F) + head["noise_frac"], 1 << model.F)
            assert noise_t > 0, f"frame {number} beam {beam}: no noise in the window"
            amplitude = Fraction(head["echoes"][0][2]) * Fraction(2) ** head["e1"]
            error = abs(amplitude - amplitudes[beam] * scale)
            assert error < 8 * noise_t / unit, (
                f"frame {number} beam {beam}: echo amplitude {float(amplitude):.1f}, "
                f"target {amplitudes[beam] * scale}")

            # Noise maxima that a threshold of 6/16 noise unit would list
            result = beams[beam]
            r = result.r
            n = len(r)
            for lag in range(n):
                if lag == lags[beam] or not (r[lag] > r[lag - 1] and r[lag] >= r[(lag + 1) % n]):
                    continue
                excess = (r[lag] << model.F) - result.mean_scaled
                passing_old += 16 * excess > 6 * result.noise_scaled
    assert passing_old > 0, "no noise maximum passes 6/16 noise unit, the scene does not test the unit"
    bench.log.info("%d frames list the target alone on every beam, %d noise maxima pass 6/16 noise unit",
                   len(got), passing_old)
    bench.assert_no_errors()


@cocotb.test(timeout_time=30, timeout_unit="ms")
async def test_noise_threshold(dut):
    """Noisy returns: the threshold keeps noise peaks out and lists only the
    real echoes."""
    bench = await top.setup(dut, 400_000)
    rng = random.Random(bench.seed + 103)
    cfg = small_config(8, echo_k=6, delay=[rng.randint(0, 63) for _ in range(NUM_BEAMS)])
    scene = LoopbackScene(noise=40, rng=random.Random(bench.seed + 3))
    planned = []
    for beam in range(NUM_BEAMS):
        scene.background[beam] = rng.randint(200, 1500)
        lags = []
        while len(lags) < 3:
            lag = rng.randint(1, cfg.bg_lo - 3)
            if all(abs(lag - other) > 3 for other in lags):
                lags.append(lag)
        for lag in lags:
            scene.echoes[beam].append((cfg.delay[beam] + lag, rng.randint(25, 400)))
        planned.append(sorted(lags))
    bench.scene = scene
    run = await bench.start(cfg)
    got = await top.collect(bench, 2)
    got += await top.stop_and_check(bench, run)
    extra = 0
    for number, used, record, beams, _ in got:
        for beam in range(NUM_BEAMS):
            seen = sorted(listed_lags(record, beam))
            assert seen == planned[beam], f"frame {number} beam {beam}: echoes at {seen}, want {planned[beam]}"
            # A threshold of one noise unit admits noise peaks, so this one does the rejecting
            result = beams[beam]
            low = model.echo_list(result.r, replace(used, echo_k=1), result.mean_scaled, result.noise_scaled,
                                  result.m1)
            extra += len(low) - len(planned[beam])
    assert extra > 0, "no noise peak passes even a threshold of 1.0, the scene does not test the threshold"
    bench.log.info("%d frames list only real echoes (%d noise peaks above 1.0 noise)", len(got), extra)
    bench.assert_no_errors()


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def test_mid_frame_change(dut):
    """Changes committed in mid-frame: POLY and PHASE, M, DELAY and window,
    M and CHIP_DIV, PHASE. A guard change applies at the next boundary with
    a guard by the rule; DELAY and the window apply at the next frame."""
    bench = await top.setup(dut, 600_000)
    rng = random.Random(bench.seed + 104)
    polys = [int(p) for p in galois.primitive_polys(2, 7)]
    first = small_config(7, delay=[rng.randint(0, 63) for _ in range(NUM_BEAMS)])
    bench.scene, _ = top.echo_scene(first, rng, lags_per_beam=2)

    poly_change = replace(first, poly=polys[3], phase=33)
    m_change = small_config(8, delay=list(first.delay))
    window_change = replace(m_change, delay=[rng.randint(0, 63) for _ in range(NUM_BEAMS)], bg_lo=100, bg_hi=200)
    div_change = small_config(7, chip_div=2, delay=list(window_change.delay))
    phase_change = replace(div_change, phase=50)
    for cfg in (first, poly_change, m_change, window_change, div_change, phase_change):
        assert model.check_config(cfg)[0], model.check_config(cfg)[1]

    runs = [await bench.start(first)]
    expected = {}

    # POLY and PHASE: one guard period
    rel, _ = await commit_in_frame(bench, runs[-1], poly_change)
    expected[runs[-1].first_frame + rel] = first
    runs.append(chain_run(bench, runs[-1], rel, poly_change))
    assert runs[-1].guard == 1

    # M from 7 to 8: one guard period of 255
    rel, _ = await commit_in_frame(bench, runs[-1], m_change)
    expected[runs[-1].first_frame + rel] = poly_change
    runs.append(chain_run(bench, runs[-1], rel, m_change))
    assert runs[-1].guard == 1

    # DELAY and window: no guard, the next frame
    rel, sample = await commit_in_frame(bench, runs[-1], window_change)
    runs[-1].commits = [(0, copy_cfg(m_change)), (sample, copy_cfg(window_change))]
    expected[runs[-1].first_frame + rel] = m_change
    expected[runs[-1].first_frame + rel + 1] = window_change

    # M and CHIP_DIV: the old period of 255 needs two new periods of 254
    rel, _ = await commit_in_frame(bench, runs[-1], div_change, after=rel + 1)
    expected[runs[-1].first_frame + rel] = window_change
    runs.append(chain_run(bench, runs[-1], rel, div_change))
    assert runs[-1].guard == -(-m_change.period_len // div_change.period_len) == 2

    # PHASE alone: one guard period
    rel, _ = await commit_in_frame(bench, runs[-1], phase_change)
    expected[runs[-1].first_frame + rel] = div_change
    runs.append(chain_run(bench, runs[-1], rel, phase_change))
    assert runs[-1].guard == 1

    got = await top.collect(bench, len(expected) - 1)
    while bench.n < runs[-1].frame_start(1):
        await bench.cycles(64)
    got += await finish_chain(bench, runs)
    numbers = [item[0] for item in got]
    assert numbers == list(range(len(numbers))), f"frames {numbers}"
    for number, used, *_ in got:
        if number in expected:
            assert used == expected[number], f"frame {number} carried {used}, want {expected[number]}"
        else:
            assert used == phase_change, f"frame {number} carried {used}"
    for run in runs[1:]:
        bench.log.info("guard of %d periods before frame %d", run.guard, run.first_frame)
    await top.check_counters(bench, len(got))
    bench.assert_no_errors()


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def test_change_to_shorter_code(dut):
    """From m = 10, D = 8 with a far echo to m = 7, D = 1: the guard covers
    the old period, and the first new frame holds no old-code light."""
    bench = await top.setup(dut, 400_000)
    rng = random.Random(bench.seed + 105)
    delays = [rng.randint(0, 63) for _ in range(NUM_BEAMS)]
    old = small_config(10, chip_div=8, delay=delays)
    new = small_config(7, delay=delays)
    assert model.check_config(old)[0] and model.check_config(new)[0]
    period_new = new.period_len

    # Far echoes land at a chosen lag of the new code, near ones too
    scene = LoopbackScene()
    plan = []
    scale = new.periods * new.chip_div
    for beam in range(NUM_BEAMS):
        background = rng.randint(50, 800)
        scene.background[beam] = background
        far_lag = rng.randint(1, 30)
        near_lag = rng.randint(35, new.bg_lo - 2)
        far = (old.period_len - 3 * period_new) // period_new * period_new + delays[beam] + far_lag
        assert old.period_len * 0.9 < far < old.period_len, "far echo not most of the old period"
        far_amp, near_amp = rng.randint(300, 1500), rng.randint(50, 500)
        scene.echoes[beam] = [(far, far_amp), (delays[beam] + near_lag, near_amp)]
        plan.append((background * scale, [(far_lag, far_amp * scale), (near_lag, near_amp * scale)]))
    bench.scene = scene

    runs = [await bench.start(old)]
    rel, _ = await commit_in_frame(bench, runs[-1], new, need=3000)
    runs.append(chain_run(bench, runs[-1], rel, new))
    guard = -(-old.period_len // new.period_len)
    assert runs[-1].guard == guard, f"guard rule gives {runs[-1].guard}, want {guard}"
    bench.log.info("old period %d, new period %d, guard of %d periods", old.period_len, new.period_len, guard)

    got = await top.collect(bench, rel + 2)
    got += await finish_chain(bench, runs)
    first_new = runs[-1].first_frame
    numbers = [item[0] for item in got]
    total = sum(run.nframes for run in runs)
    overruns = await bench.read(OVERRUNS)
    assert len(numbers) + overruns == total, f"{numbers} written and {overruns} overruns of {total}"
    # The old frame may still hold its bank set when the second new frame starts, not at the third:
    # 8 t_x(10) + W cycles have passed by then
    slot = 8 * model.TRANSFORM_SLOT[old.m] + old.win_len
    third = runs[-1].frame_start(2) - runs[0].frame_start(rel + 1)
    assert third >= slot, "scene too short to bound the overruns"
    allowed = {first_new + 1}
    missing = set(range(total)) - set(numbers)
    assert first_new in numbers and missing <= allowed, f"frames {numbers}, overruns {sorted(missing)}"
    bench.log.info("frames %s written, overruns %s", numbers, sorted(missing))
    for number, used, record, *_ in got:
        if number < first_new:
            assert used == old, f"frame {number} carried {used}"
            continue
        assert used == new, f"frame {number} carried {used}"
        # The new frames hold only new-code light: the delta response of the plan
        for beam, (background, echoes) in enumerate(plan):
            top.check_delta(bench, record, used, beam, background, echoes)
    # Old-code light reached the receiver during the guard on every beam
    guard_start = runs[-1].n0
    for beam in range(NUM_BEAMS):
        far = scene.echoes[beam][0][0]
        old_light = [n for n in range(guard_start, guard_start + far) if bench.emit[n - far]]
        assert old_light, f"beam {beam}: no old-code return during the guard"
        assert old_light[-1] < guard_start + guard * new.period_len
    bench.log.info("first new frame %d is the exact delta response", first_new)
    bench.assert_no_errors()


@cocotb.test(timeout_time=30, timeout_unit="ms")
async def test_clipped_period(dut):
    """A whole period at 4095 in one frame and at 0 in the next: exact clip
    counts in the header and CLIP[b], exact profiles."""
    bench = await top.setup(dut, 400_000)
    rng = random.Random(bench.seed + 106)
    cfg = small_config(8, delay=[rng.randint(0, 63) for _ in range(NUM_BEAMS)])
    scene, _ = top.echo_scene(cfg, rng, lags_per_beam=2)
    extra = 64
    bench.scene = ClipScene([(0, 2, 1, extra, model.ADC_MAX), (1, 5, 1, extra, 0)],
                            background=scene.background, echoes=scene.echoes)
    run = await bench.start(cfg)
    got = await top.collect(bench, 3)
    got += await top.stop_and_check(bench, run)
    stretch = cfg.period_len + extra
    want_frame = {0: stretch, 1: stretch}
    for number, _, record, _, clips in got:
        for beam in range(NUM_BEAMS):
            seen = header_of(record, beam)["clip"]
            want = want_frame.get(number, 0)
            assert seen == clips[beam] == want, f"frame {number} beam {beam}: clip count {seen}, want {want}"
    assert await bench.read(OVERRUNS) == 0, "overrun with a clipped period"
    totals = stream_clip_counts(bench, run, run.nframes)
    for beam in range(NUM_BEAMS):
        seen = await bench.read(CLIP0 + 4 * beam)
        assert seen == totals[beam] == 2 * stretch, f"CLIP[{beam}] {seen}, want {totals[beam]}"
    await top.check_counters(bench, len(got))
    bench.log.info("%d frames, clipped stretches of %d samples counted exactly", len(got), stretch)
    bench.assert_no_errors()


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def test_overrun(dut):
    """WREADY held low for several frames: frames that find no free bank
    set are counted as overruns, numbers count them, and later frames are
    exact."""
    bench = await top.setup(dut, 600_000)
    await bench.write(IRQ_ENABLE, IRQ_OVERRUN)
    cfg = small_config(7)
    bench.scene = PeriodicScene(top.random_waves(cfg, bench.np_rng), cfg.delay)
    bench.ram.w_channel.set_pause_generator(itertools.repeat(True))
    run = await bench.start(cfg)
    while run.n0 is None or bench.n < run.frame_start(5) + 100:
        await bench.cycles(64)
    overruns = await bench.read(OVERRUNS)
    status = await bench.read(IRQ_STATUS)
    assert overruns >= 2, f"{overruns} overruns with the write data held for five frames"
    assert status & IRQ_OVERRUN and int(dut.o_irq.value), f"IRQ_STATUS {status:#x}, o_irq {dut.o_irq.value}"
    assert await bench.read(RING_WR) == 0, "an entry completed with write data held"
    bench.log.info("%d overruns while the write data is held", overruns)
    bench.set_stalls()
    got = await top.collect(bench, 4)
    got += await top.stop_and_check(bench, run)
    numbers = [item[0] for item in got]
    overruns = await bench.read(OVERRUNS)
    assert numbers[:2] == [0, 1], f"frames {numbers}"
    assert len(numbers) + overruns == run.nframes, f"{numbers} written and {overruns} overruns of {run.nframes}"
    assert all(b > a for a, b in zip(numbers, numbers[1:])), f"frames {numbers}"
    assert numbers[-3:] == list(range(run.nframes - 3, run.nframes)), f"frames after the stall {numbers}"
    missing = sorted(set(range(run.nframes)) - set(numbers))
    assert missing == list(range(missing[0], missing[-1] + 1)), f"overruns {missing} after the stall ended"
    bench.log.info("frames %s written, overruns %s", numbers, missing)
    # Overrun frames count their clipped samples too
    totals = stream_clip_counts(bench, run, run.nframes)
    for beam in range(NUM_BEAMS):
        seen = await bench.read(CLIP0 + 4 * beam)
        assert seen == totals[beam], f"CLIP[{beam}] {seen}, want {totals[beam]} over {run.nframes} frames"
    await top.check_counters(bench, len(got), overruns=overruns)
    await bench.write(IRQ_STATUS, IRQ_OVERRUN)
    await bench.cycles(2)
    assert not int(dut.o_irq.value), "o_irq stays high after clearing OVERRUN"
    bench.assert_no_errors()


@cocotb.test(timeout_time=30, timeout_unit="ms")
async def test_reject_while_running(dut):
    """A configuration rejected while running sets REJECT and interrupts and
    leaves the active and the pending copy alone."""
    bench = await top.setup(dut, 400_000)
    rng = random.Random(bench.seed + 108)
    await bench.write(IRQ_ENABLE, IRQ_REJECT)
    cfg = small_config(7, delay=[rng.randint(0, 40) for _ in range(NUM_BEAMS)])
    bench.scene, _ = top.echo_scene(cfg, rng, lags_per_beam=2)
    run = await bench.start(cfg)

    # A bad PHASE while running: rejected, frames go on unchanged
    bad = replace(cfg, phase=cfg.n, delay=[0] * NUM_BEAMS)
    await commit_in_frame(bench, run, bad)
    status = await bench.wait_check()
    assert status & ST_REJECT and not status & ST_PENDING, f"STATUS {status:#x} after a rejected commit"
    assert await bench.read(IRQ_STATUS) & IRQ_REJECT and int(dut.o_irq.value), "no REJECT interrupt"
    await bench.write(IRQ_STATUS, IRQ_REJECT)
    got = await top.collect(bench, 2)

    # A good change becomes pending, a later rejected one leaves it pending
    good = replace(cfg, delay=[rng.randint(0, 63) for _ in range(NUM_BEAMS)], echo_k=3)
    bad_m = replace(small_config(8), poly=0x11B)
    assert not model.check_config(bad_m)[0]
    rel, sample = await commit_in_frame(bench, run, good, need=1500)
    status = await bench.wait_check()
    assert not status & ST_REJECT and status & ST_PENDING, f"STATUS {status:#x} after a passing commit"
    await bench.write_config(bad_m)
    await bench.write_ctrl(commit=True)
    status = await bench.wait_check()
    boundary = run.frame_start(rel + 1)
    assert bench.n < boundary, "second commit finished after the boundary"
    assert status & ST_REJECT and status & ST_PENDING, f"STATUS {status:#x} after a rejected second commit"
    assert await bench.read(IRQ_STATUS) & IRQ_REJECT, "no REJECT interrupt for the second commit"
    run.commits = [(0, copy_cfg(cfg)), (sample, copy_cfg(good))]
    got += await top.collect(bench, 3)
    got += await top.stop_and_check(bench, run)
    switch = run.first_frame + rel + 1
    for number, used, *_ in got:
        assert used == (cfg if number < switch else good), f"frame {number} carried {used}"
    assert any(number >= switch for number, *_ in got), "no frame after the pending copy applied"
    status = await bench.read(STATUS)
    assert status & ST_REJECT and not status & ST_PENDING, f"STATUS {status:#x} at the end"
    await top.check_counters(bench, len(got))
    bench.log.info("rejections kept frames 0 to %d and the pending copy from frame %d", switch - 1, switch)
    bench.assert_no_errors()


def recover_delay(raw, cfg, level):
    """Delay of the strongest return from the raw capture: the one shift at
    which the thresholded samples follow the alignment pattern."""
    bits = np.repeat(np.asarray(model.diag_bits(len(raw) // cfg.chip_div + 1), dtype=np.uint8), cfg.chip_div)
    high = (np.asarray(raw) > level).astype(np.uint8)
    found = []
    for shift in range(model.DMAX):
        span = np.arange(model.DMAX, len(raw))
        if np.array_equal(high[span], bits[span - shift]):
            found.append(shift)
    assert len(found) == 1, f"alignment pattern fits at shifts {found}"
    return found[0]


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def test_diag_to_normal(dut):
    """A diagnostic run finds each beam's delay from the alignment pattern,
    then DIAG = 0 with DELAY[b] set to it: a guard, and the hard targets at
    lag 0 in the first normal frame. DIAG = 1 again starts a guard."""
    bench = await top.setup(dut, 700_000)
    rng = random.Random(bench.seed + 109)
    flight = rng.sample(range(3, 64), NUM_BEAMS)
    backgrounds = [rng.randint(20, 300) for _ in range(NUM_BEAMS)]
    amplitude = 3000
    scene = LoopbackScene(background=list(backgrounds))
    for beam in range(NUM_BEAMS):
        scene.echoes[beam] = [(flight[beam], amplitude)]
    bench.scene = scene
    diag = small_config(7, periods=100, diag=True)
    assert model.check_config(diag)[0]
    runs = [await bench.start(diag)]
    got = await top.collect(bench, 1)
    number, used, record, *_ = got[0]
    assert number == 0 and used.diag
    count = min(model.DIAG_SAMPLES, diag.frame_len)
    delays = []
    for beam in range(NUM_BEAMS):
        base = model.PROF_OFF + model.PROF_STRIDE * beam
        raw = []
        for index in range(-(-count // 4)):
            raw += model.decode_diag_word(record[base + 8 * index])
        delays.append(recover_delay(raw[:count], diag, backgrounds[beam] + amplitude // 2))
    assert delays == flight, f"recovered delays {delays}, scene {flight}"
    entry = [burst for burst in bench.bursts if burst.addr < model.ENTRY_BYTES]
    beats = sum(burst.beats for burst in entry)
    bench.log.info("diagnostic entry 0: %d bursts, %d beats, first address at cycle %d, last response at %d",
                   len(entry), beats, entry[0].aw_cycle, entry[-1].b_cycle)
    bench.log.info("delays recovered from the alignment pattern: %s", delays)

    normal = small_config(7, periods=64, delay=delays)
    rel, _ = await commit_in_frame(bench, runs[-1], normal, need=2000)
    runs.append(chain_run(bench, runs[-1], rel, normal))
    assert runs[-1].guard == 1
    first_normal = runs[-1].first_frame
    back = replace(normal, diag=True)
    rel, _ = await commit_in_frame(bench, runs[-1], back, need=2000)
    runs.append(chain_run(bench, runs[-1], rel, back))
    assert runs[-1].guard == 1
    while bench.n < runs[-1].frame_start(1):
        await bench.cycles(64)
    got += await top.collect(bench, 1)
    got += await finish_chain(bench, runs)
    numbers = [item[0] for item in got]
    assert first_normal in numbers, f"first normal frame {first_normal} not written (frames {numbers})"
    scale = normal.periods * normal.chip_div
    for number, used, record, *_ in got:
        run = bench.run_for_frame(number)
        assert used.diag == run.cfg.diag and bool((record[0] >> 34) & 1) == used.diag
        if not used.diag:
            for beam in range(NUM_BEAMS):
                top.check_delta(bench, record, used, beam, backgrounds[beam] * scale, [(0, amplitude * scale)])
    overruns = await bench.read(OVERRUNS)
    total = sum(run.nframes for run in runs)
    assert len(numbers) + overruns == total, f"{numbers} written, {overruns} overruns of {total}"
    bench.log.info("frames %s, %d overruns (diagnostic frames)", numbers, overruns)
    bench.assert_no_errors()


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def test_reset_during_transform(dut):
    """Reset while the chain transforms an m = 9 frame, a register access
    and an ADC sample in the first cycle after reset, a clean restart."""
    bench = await top.setup(dut, 500_000)
    cfg = small_config(9)
    bench.scene = PeriodicScene(top.random_waves(cfg, bench.np_rng), cfg.delay)
    run = await bench.start(cfg)
    while run.n0 is None or bench.n < run.frame_start(1) + 300:
        await bench.cycles(8)
    assert await bench.read(RING_WR) == 0, "frame 0 completed before the reset"
    ident = await bench.read(ID)
    bench.log.info("reset at sample %d, %d samples after the frame boundary", bench.n,
                   bench.n - run.frame_start(1))
    await top.reset_with_access(bench, ident, 6, IRQ_FRAME, (STATUS, FRAMES, RING_WR, IRQ_STATUS, OVERRUNS, CTRL),
                                "in a transform")
    await bench.cycles(cfg.frame_len)
    assert not bench.bursts, f"{len(bench.bursts)} bursts after the reset"
    assert not any(bench.emit), "emitter high after reset"
    await bench.write(IRQ_ENABLE, 0)

    bench.scene = PeriodicScene(top.random_waves(cfg, bench.np_rng), cfg.delay)
    run = await bench.start(cfg)
    assert run.prev_period_len == 0
    got = await top.collect(bench, 2)
    got += await top.stop_and_check(bench, run)
    assert [item[0] for item in got] == list(range(run.nframes)), "frame numbers restart at zero"
    await top.check_counters(bench, len(got))
    bench.log.info("%d exact frames after the reset", len(got))
    bench.assert_no_errors()


async def next_final_response(bench, cfg):
    """Wait for the final descriptor beat of the next entry and return its
    burst, or None when its response came before the wait could begin."""
    begin = bench.cycle
    wr = await bench.read(RING_WR)
    base = model.entry_address(cfg, wr)
    while True:
        for burst in bench.bursts[-40:]:
            if burst.addr == base and burst.data and (burst.data[0] >> 32) & 1:
                if burst.b_cycle < 0:
                    return burst
                if burst.b_cycle >= begin:
                    return None
        await FallingEdge(bench.dut.i_clk)


async def manual_write(bench, addr, data, until):
    """Drive one register write by hand at cycle until; return the cycle of
    its acceptance and o_irq for every cycle seen."""
    dut = bench.dut
    irq = []
    while bench.cycle < until:
        await FallingEdge(dut.i_clk)
        irq.append((bench.cycle, int(dut.o_irq.value)))
    bench.axil_seen = []
    bench.manual_request = (addr, data, ID)
    bench.manual_axil = "arm"
    while bench.manual_request is not None:
        await FallingEdge(dut.i_clk)
        irq.append((bench.cycle, int(dut.o_irq.value)))
    accepted = max(next(seen[f"{ch}_done"] for seen in bench.axil_seen if f"{ch}_done" in seen)
                   for ch in ("aw", "w"))
    return accepted, irq


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def test_same_cycle_events(dut):
    """Register writes swept across the cycle of a FRAME event: an
    IRQ_STATUS.FRAME clear never loses the event, and a FRAMES write in the
    cycle of the increment leaves the increment."""
    bench = await top.setup(dut, 600_000)
    cfg = small_config(7)
    bench.scene = PeriodicScene(top.random_waves(cfg, bench.np_rng), cfg.delay)
    await bench.write(IRQ_ENABLE, IRQ_FRAME)
    run = await bench.start(cfg)

    # IRQ_STATUS clears: o_irq rises the cycle after the event, so its high time gives the clear's latency
    latencies = set()
    trials = []
    for offset in range(0, 14):
        await bench.write(IRQ_STATUS, IRQ_FRAME)
        await bench.check_new_entries()
        await bench.free_entries()
        final = await next_final_response(bench, cfg)
        if final is None:
            continue
        accepted, irq = await manual_write(bench, IRQ_STATUS, IRQ_FRAME, bench.cycle + offset)
        await bench.cycles(4)
        kept = bool(await bench.read(IRQ_STATUS) & IRQ_FRAME)
        high = [cycle for cycle, value in irq if value]
        assert final.b_cycle >= 0, "final descriptor response not seen"
        assert kept or high, (f"FRAME lost: clear accepted {accepted - final.b_cycle} cycles after the "
                              f"response, bit clear and o_irq never high")
        if high:
            rise = high[0]
            trials.append((accepted - rise, kept, len(high)))
            if not kept:
                # o_irq is high from the event to the clear, so its last high cycle dates the clear
                assert high == list(range(rise, rise + len(high))), "o_irq pulsed more than once"
                latencies.add(high[-1] - accepted)
        else:
            trials.append((accepted - final.b_cycle, kept, 0))
    bench.log.info("IRQ clear trials (accept minus o_irq rise, kept, cycles high): %s", trials)
    assert any(kept for _, kept, _ in trials), "no clear before the event, the sweep missed it"
    assert any(not kept for _, kept, _ in trials), "no clear after the event, the sweep missed it"
    assert len(latencies) == 1, f"clear latency not fixed: {latencies}"
    latency = latencies.pop()
    bench.log.info("a register write acts %d cycles after its acceptance", latency)

    # FRAMES writes: the same latency puts one write in the cycle of the increment
    same_cycle = 0
    frames_trials = []
    for offset in range(0, 8):
        await bench.write(IRQ_STATUS, IRQ_FRAME)
        await bench.check_new_entries()
        await bench.free_entries()
        before = await bench.read(FRAMES)
        final = await next_final_response(bench, cfg)
        if final is None:
            continue
        accepted, irq = await manual_write(bench, FRAMES, 0x5A5A5A5A, bench.cycle + offset)
        await bench.cycles(4)
        seen = await bench.read(FRAMES)
        high = [cycle for cycle, value in irq if value]
        if not high:
            continue
        # The write acts this many cycles after the increment (the latencies of o_irq cancel)
        after = accepted + latency + 1 - high[0]
        want = 1 if after <= 0 else 0
        same_cycle += after == 0
        frames_trials.append((after, seen))
        assert seen == want, (f"FRAMES {seen} (was {before}) with the write acting {after} cycles "
                              f"after the increment, want {want}")
    bench.log.info("FRAMES trials (write acts after the increment, FRAMES): %s", frames_trials)
    assert same_cycle, "no FRAMES write fell in the cycle of the increment"
    await bench.free_entries()
    await top.stop_and_check(bench, run)
    bench.assert_no_errors()


async def reset_one_cycle(bench, ident, where):
    """Hold the reset low for exactly one cycle with a register write and a
    read in the first cycle after it, then check the port and the registers."""
    bench.log.info("one-cycle reset %s at cycle %d", where, bench.cycle)
    await top.reset_with_access(bench, ident, 1, IRQ_FRAME,
                                (CTRL, STATUS, FRAMES, blr_env.DROPS, OVERRUNS, RING_WR, blr_env.RING_RD,
                                 IRQ_STATUS, blr_env.CFG_MODE, blr_env.CFG_PERIODS, blr_env.CFG_PHASE,
                                 blr_env.DELAY0), where)
    await bench.write(IRQ_ENABLE, 0)
    await bench.cycles(400)
    assert not bench.bursts, f"{len(bench.bursts)} bursts after the reset {where}"
    assert not any(bench.emit), f"emitter high after the reset {where}"


def reset_test_config(m, rng, **kwargs):
    # A configuration away from the reset values, with its own phase and delays
    n = (1 << m) - 1
    delay = [rng.randrange(0, 64) for _ in range(NUM_BEAMS)]
    return small_config(m, phase=rng.randrange(1, n), delay=delay, **kwargs)


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def test_reset_one_cycle(dut):
    """A reset of exactly one cycle in mid-frame while accumulating, during a
    transform and during a memory burst, each with a register access in the
    first cycle after it and exact frames after the restart."""
    bench = await top.setup(dut, 400_000)
    rng = random.Random(bench.seed + 29)
    ident = await bench.read(ID)

    # Reset in the first frame while the chip sums accumulate
    cfg = reset_test_config(7, rng)
    bench.scene = PeriodicScene(top.random_waves(cfg, bench.np_rng), cfg.delay)
    run = await bench.start(cfg)
    while run.n0 is None or bench.n < run.frame_start(0) + cfg.frame_len // 2:
        await bench.cycles(8)
    assert await bench.read(RING_WR) == 0, "an entry arrived before the reset in the first frame"
    await reset_one_cycle(bench, ident, "while accumulating")

    # Restart, check a frame, then reset while the next frame is transformed
    cfg = reset_test_config(8, rng)
    bench.scene = PeriodicScene(top.random_waves(cfg, bench.np_rng), cfg.delay)
    run = await bench.start(cfg)
    assert run.prev_period_len == 0
    got = await top.collect(bench, 1)
    assert [item[0] for item in got] == [0], "frame numbers restart at zero after the first reset"
    boundary = run.frame_start((bench.n - run.frame_start(0)) // cfg.frame_len + 1)
    while bench.n < boundary + 300:
        await bench.cycles(8)
    transformed = (boundary - run.frame_start(0)) // cfg.frame_len
    assert await bench.read(RING_WR) == transformed - 1, "the frame before the reset was already written"
    await reset_one_cycle(bench, ident, f"while frame {transformed - 1} is transformed")

    # Restart with a slow memory, check a frame, then reset in a burst
    cfg = reset_test_config(7, rng, chip_div=2)
    bench.set_stalls(aw=0.3, w=0.6, b_delay=20)
    bench.scene = PeriodicScene(top.random_waves(cfg, bench.np_rng), cfg.delay)
    run = await bench.start(cfg)
    got = await top.collect(bench, 1)
    assert [item[0] for item in got] == [0], "frame numbers restart at zero after the second reset"
    while not (bench.w_burst < len(bench.bursts) and bench.bursts[bench.w_burst].data):
        await bench.cycles(1)
    bench.log.info("reset with %d of %d beats of the burst at %#x written, %d bursts without a response",
                   len(bench.bursts[bench.w_burst].data), bench.bursts[bench.w_burst].beats,
                   bench.bursts[bench.w_burst].addr, len(bench.bursts) - bench.b_burst)
    await reset_one_cycle(bench, ident, "in a memory burst")

    # Restart and check every frame up to the stop
    bench.set_stalls()
    cfg = reset_test_config(7, rng)
    bench.scene = PeriodicScene(top.random_waves(cfg, bench.np_rng), cfg.delay)
    run = await bench.start(cfg)
    got = await top.collect(bench, 1)
    got += await top.stop_and_check(bench, run)
    assert [item[0] for item in got] == list(range(run.nframes)), "frame numbers restart at zero"
    await top.check_counters(bench, len(got))
    bench.log.info("%d exact frames after the last one-cycle reset", len(got))
    bench.assert_no_errors()
