# SPAD histogram processor top-level tests

import math
import os
import random

import numpy as np

import cocotb
from cocotb.triggers import RisingEdge

import spad_model as sm
from spad_env import (
    START_CYCLES, Scene, finish, frames_until, near, next_frame_start, setup, small_config,
)
from spad_scene import per_code_rate, thesis_weights


def target_scene(background, targets, seed=1):
    """Scene factory: background per code, targets {channel: [(code, width, strength)]}."""
    def build(channels):
        scene = Scene(channels, seed=seed, background=background)
        for channel, returns in targets.items():
            if channel < channels:
                for code, width, strength in returns:
                    scene.add_return(channel, code, width, strength)
        return scene
    return build


async def commit_after_boundary(bench, cfg):
    # Commit just after a frame starts, so the next boundary applies it with no doubt
    await next_frame_start(bench)
    await bench.commit(cfg)
    status = await bench.read(sm.STATUS)
    bench.log.info("committed %s after the start of frame %d, STATUS %#x", describe(cfg), bench.frames[-1].number,
                   status)


def describe(cfg):
    return (f"S {cfg.total_shots}, period {cfg.shot_period}, range end {cfg.range_end}, shift {cfg.bin_shift}, "
            f"NB {cfg.nb}, W {cfg.width}, steps {cfg.used_steps[:4]}{'...' if cfg.steps > 4 else ''}")


def basic_targets(channels):
    """Target bin of every channel, spread over bins 12 to 42 ahead of the background window at bin 50."""
    spacing = min(8, 32 // channels)
    return {channel: 12 + spacing * channel for channel in range(channels)}


@cocotb.test()
async def test_basic(dut):
    def scene(channels):
        targets = {channel: [(at, 2, 1.0)] for channel, at in basic_targets(channels).items()}
        return target_scene(per_code_rate(0.005), targets)(channels)

    bench = await setup(dut, 200000, scene)
    targets = basic_targets(bench.channels)
    await bench.write(sm.IRQ_ENABLE, sm.IRQ_FRAME)
    cfg = small_config(bench.channels, bg_lo=50)
    assert max(targets.values()) + 1 < cfg.bg_lo, f"targets {targets} reach the background window"
    await bench.start(cfg)
    await next_frame_start(bench)
    status = await bench.read(sm.STATUS)
    assert status & sm.ST_BUSY and status & sm.ST_RUNNING, f"STATUS {status:#x} while running"
    done = await bench.run_frames(3)

    # Check the counts and every channel's first echo against its target
    tolerance = (cfg.width - 1) / 2.0 + 1
    for frame, used, products, counts in done:
        assert counts.accepted == cfg.total_shots and counts.missed == 0, (
            f"frame {frame.number}: {counts.accepted} accepted, {counts.missed} missed of {cfg.total_shots}")
        assert len(products) == bench.channels, f"frame {frame.number}: {len(products)} channels in the record"
        for chan in products:
            center = targets[chan.channel] + 0.5
            assert chan.echoes and abs(chan.echoes[0][0] / 64 - center) <= tolerance, (
                f"frame {frame.number} channel {chan.channel}: echoes {chan.echoes}, target centered on {center}")
        bench.log.info("frame %d first echoes %s", frame.number,
                       [round(chan.echoes[0][0] / 64, 2) for chan in products])
    assert bench.irq_rises, "o_irq never rose with FRAME enabled"
    assert (await bench.read(sm.IRQ_STATUS)) & sm.IRQ_FRAME
    await finish(bench)


@cocotb.test()
async def test_every_shift(dut):
    bench = await setup(dut, 400000, target_scene(per_code_rate(0.004), {0: [(60, 4, 1.2)], 1: [(90, 8, 1.0)]}))
    steps = [(0, 16), (32, 16), (64, 16)]
    configs = [small_config(bench.channels, range_end=128, bin_shift=shift, steps=steps, width=2,
                            bg_lo=100 >> shift, bg_hi=(128 >> shift) - 1) for shift in range(4)]
    await bench.start(configs[0])
    for cfg in configs[1:]:
        await commit_after_boundary(bench, cfg)
        frame, _, products, _ = await frames_until(bench, lambda frame, used, cfg=cfg: used == cfg)
        bench.log.info("frame %d ran at BIN_SHIFT %d with echoes %s", frame.number, cfg.bin_shift,
                       [chan.echoes for chan in products[:2]])
    shifts = sorted({frame.cfg.bin_shift for frame in bench.frames if frame.checked})
    assert shifts == [0, 1, 2, 3], f"checked frames ran at shifts {shifts}"
    await finish(bench)


@cocotb.test()
async def test_widths(dut):
    # SR5: one-bin and four-bin targets at W = 1, 4 and 16
    targets = {0: [(50, 1, 1.5)], 1: [(80, 4, 1.5)], 2: [(40, 1, 0.5), (90, 4, 3.0)]}
    bench = await setup(dut, 600000, target_scene(per_code_rate(0.002), targets))
    configs = [small_config(bench.channels, range_end=128, steps=[(0, 64)], width=width, bg_lo=104, bg_hi=127,
                            echo_k=64) for width in (1, 4, 16)]
    await bench.start(configs[0])
    for index, cfg in enumerate(configs):
        if index:
            await commit_after_boundary(bench, cfg)
        frame, _, products, _ = await frames_until(bench, lambda frame, used, cfg=cfg: used == cfg)
        for channel, returns in targets.items():
            if channel >= bench.channels:
                continue
            echoes = products[channel].echoes
            for code, width, _ in returns:
                center = code + (width - 1) / 2.0
                found = near(echoes, center, cfg.width / 2.0 + 1)
                assert found, f"W {cfg.width} channel {channel}: no echo near {center}, echoes {echoes}"
        bench.log.info("W %d: echoes %s", cfg.width, [chan.echoes for chan in products])
    await finish(bench)


@cocotb.test()
async def test_peak_edges(dut):
    # SR6: targets at the first bin of the lowest gate, at the last position and behind a return that
    # empties the armed shots are edge peaks. Channel 3 holds interior peaks one bin inside the edges.
    targets = {0: [(16, 1, 2.0)], 1: [(127, 1, 2.0)], 2: [(40, 1, 30.0)], 3: [(17, 1, 2.0), (126, 1, 2.0)]}
    bench = await setup(dut, 300000, target_scene(per_code_rate(0.001), targets))
    cfg = small_config(bench.channels, range_end=128, steps=[(16, 48), (64, 16)], width=1, bg_lo=100, bg_hi=127,
                       echo_k=64)
    await bench.start(cfg)
    done = await bench.run_frames(2)
    for frame, _, products, _ in done:
        chans = products
        edges = {0: 16, 1: 127, 2: 40}
        for channel, at in edges.items():
            if channel >= bench.channels:
                continue
            found = [echo for echo in chans[channel].echoes if echo[0] == 64 * at]
            assert found and found[0][3] == 1, f"channel {channel}: no edge echo at {at}: {chans[channel].echoes}"
        if bench.channels > 2:
            assert not chans[2].armed[41] and chans[2].armed[40], "the saturating target does not empty bin 41"
        if bench.channels > 3:
            inner = [echo for echo in chans[3].echoes if not echo[3]]
            assert near(inner, 17, 1) and near(inner, 126, 1), (
                f"targets one bin inside the edges not listed as interior peaks: {chans[3].echoes}")
    await finish(bench)


@cocotb.test()
async def test_two_targets(dut):
    # Two one-bin targets W + 1 bins apart give two peaks: channel 0 for W 1, 1 for W 4, 2 for W 16
    widths = (1, 4, 16)
    targets = {c: [(30, 1, 1.0), (30 + width + 1, 1, 1.0)] for c, width in enumerate(widths)}
    bench = await setup(dut, 600000, target_scene(per_code_rate(0.001), targets))
    configs = [small_config(bench.channels, range_end=128, steps=[(0, 64)], width=width, bg_lo=100, bg_hi=127,
                            echo_k=64) for width in widths]
    await bench.start(configs[0])
    for index, cfg in enumerate(configs):
        if index:
            await commit_after_boundary(bench, cfg)
        frame, _, products, _ = await frames_until(bench, lambda frame, used, cfg=cfg: used == cfg)
        if index < bench.channels:
            echoes = products[index].echoes
            assert near(echoes, 30, 1) and near(echoes, 31 + cfg.width, 1), (
                f"W {cfg.width}: echoes {echoes}, targets at 30 and {31 + cfg.width}")
        bench.log.info("W %d: channel %d echoes %s", cfg.width, index, products[min(index, bench.channels - 1)].echoes)
    await finish(bench)


def edge_echoes(echoes, at, width):
    return [echo for echo in near(echoes, at, (width - 1) / 2.0 + 1) if echo[3]]


async def run_configs(bench, configs, count, check, limit=2000000):
    """Start with the first configuration and commit each further one after a
    frame boundary. check(frame, cfg, products) sees every checked frame until
    count frames of each configuration have been checked."""
    await bench.start(configs[0])
    for index, cfg in enumerate(configs):
        if index:
            await commit_after_boundary(bench, cfg)
        start = bench.n
        seen = 0
        while seen < count:
            for frame, used, products, _ in await bench.check_new_entries():
                check(frame, used, products)
                seen += used == cfg
            await bench.cycles(256)
            bench.assert_no_errors()
            assert bench.n - start < limit, f"only {seen} of {count} frames with {describe(cfg)} arrived"


@cocotb.test()
async def test_saturated_return(dut):
    # Every armed shot detects the return at bin 200, so no bin behind it is observed and the return is an
    # edge peak. Channel 3 has no background. Channels 1 and 2 hold targets at the first bin of the lowest
    # gate and at the last bin.
    saturated = 200
    first = 16
    last = 255
    targets = {0: [(saturated, 1, 30.0)], 1: [(first, 1, 1.0)], 2: [(last, 1, 2.0)]}

    def scene(channels):
        built = target_scene(per_code_rate(0.002), targets)(channels)
        if channels > 3:
            built.set_background(3, 0, 4095, 0.0)
            built.add_return(3, saturated, 1, 30.0)
        return built

    bench = await setup(dut, 900000, scene)
    configs = [small_config(bench.channels, range_end=256, steps=[(first, 32), (64, 8)], width=width, bg_lo=100,
                            bg_hi=190, echo_k=64) for width in (4, 1, 16)]
    edges = {0: saturated, 1: first, 2: last, 3: saturated}

    def check(frame, cfg, products):
        w = cfg.width
        for channel, at in edges.items():
            if channel >= bench.channels:
                continue
            echoes = products[channel].echoes
            assert edge_echoes(echoes, at, w), (
                f"frame {frame.number} W {w} channel {channel}: no edge echo within {(w - 1) / 2 + 1} bins of {at}, "
                f"echoes {echoes}")
        # Check that the return took every armed shot
        for channel in (0, 3):
            if channel < bench.channels:
                armed = products[channel].armed
                assert armed[saturated] and not any(armed[saturated + 1:]), (
                    f"frame {frame.number} channel {channel}: armed shots {armed[saturated - 2:saturated + 3]} "
                    f"around the return")
        # Without background the run is the single position ending at the return
        if bench.channels > 3:
            want = 64 * saturated - 32 * (w - 1)
            positions = [echo[0] for echo in products[3].echoes]
            assert positions == [want], f"frame {frame.number} W {w} channel 3: positions {positions}, want [{want}]"
        bench.log.info("frame %d W %d: echoes %s", frame.number, w,
                       [[(round(pos / 64, 2), edge) for pos, _, _, edge in chan.echoes] for chan in products])

    await run_configs(bench, configs, 2, check)
    await finish(bench)


# Photons placed in every frame of test_broken_plateau, as (code, shots). Channel 0 has a 60-photon return at
# 1000 whose plateau single photons break at W 4 (997, 1003) and W 16 (985, 1015). Channels 1 and 2 hold
# target pairs W + 1 bins apart for W 4 and W 16, each with a single photon beside it.
PLANTED = {0: [(985, 1), (997, 1), (1000, 60), (1003, 1), (1015, 1)],
           1: [(987, 1), (990, 40), (995, 40), (998, 1)],
           2: [(975, 1), (990, 40), (1007, 40), (1022, 1)]}
PLANTED_BACKGROUND = [(961 + 2 * k, 1) for k in range(10)]


def stretch_peaks(chan, at, width):
    """Peaks of the model whose centers lie in the stretch of significant
    positions that covers bin at."""
    sig = chan.significant
    covering = [p for p in range(max(0, at - width + 1), min(at, len(sig) - 1) + 1) if sig[p]]
    if not covering:
        return []
    low = high = covering[0]
    while low > 0 and sig[low - 1]:
        low -= 1
    while high + 1 < len(sig) and sig[high + 1]:
        high += 1
    return [peak for peak, (p1, p2) in zip(chan.peaks, chan.peak_runs) if low <= p1 + (p2 - p1) // 2 <= high]


@cocotb.test()
async def test_broken_plateau(dut):
    # Background breaks the plateau of a single-bin return into several local maxima, and the return must be
    # listed once. Channels 0 to 2 hold placed photons, the others Poisson scenes on a fixed seed (the run
    # rule builds eight channels).
    shots = 144
    returns = {0: 1000, 3: 1000, 4: 1000, 7: 1000}
    pairs = {4: [(1, 990, 995), (5, 1000, 1005)], 16: [(2, 990, 1007), (6, 990, 1007)]}
    planted = {channel: [code for code, count in photons + PLANTED_BACKGROUND for _ in range(count)]
               for channel, photons in PLANTED.items()}

    def scene(channels):
        built = Scene(channels, seed=4, background=per_code_rate(0.01))
        for channel, probability in ((0, 0.0), (1, 0.0), (2, 0.0), (4, 0.02), (7, 0.005)):
            if channel < channels:
                built.set_background(channel, 0, 4095, per_code_rate(probability))
        for channel, code, strength in ((3, 1000, 1.5), (4, 1000, 2.0), (7, 1000, 1.0), (5, 1000, 1.0),
                                        (5, 1005, 1.0), (6, 990, 1.0), (6, 1007, 1.0)):
            if channel < channels:
                built.add_return(channel, code, 1, strength)
        return built

    def answer(shot, strobe):
        cycle, tag, delay, range_end = strobe
        hit, codes = bench.frontend.scene.fire(delay, range_end)
        index = shot % shots
        for channel, plan in planted.items():
            if channel >= bench.channels:
                continue
            hit &= ~(1 << channel)
            codes[channel] = 0
            if index < len(plan):
                hit |= 1 << channel
                codes[channel] = plan[index]
        return [sm.Result(cycle + bench.frontend.rng.randint(1, 64), tag, hit, codes)]

    bench = await setup(dut, 1500000, scene)
    bench.frontend.answer_hook = answer
    configs = [small_config(bench.channels, range_end=1024, steps=[(960, shots)], width=width, bg_lo=960,
                            bg_hi=980, echo_k=64) for width in (4, 16)]
    broken = {4: 0, 16: 0}
    quiet = {4: 0, 16: 0}

    def check(frame, cfg, products):
        w = cfg.width
        tolerance = (w - 1) / 2.0 + 1
        for channel, at in returns.items():
            if channel >= bench.channels:
                continue
            chan = products[channel]
            listed = near(chan.echoes, at, w)
            peaks = stretch_peaks(chan, at, w)
            bench.log.info("frame %d W %d channel %d: %d peaks in the stretch at %d, listed %s", frame.number, w,
                           channel, len(peaks), at, [round(echo[0] / 64, 2) for echo in listed])
            assert len(listed) == 1, (f"frame {frame.number} W {w} channel {channel}: the return at {at} is listed "
                                      f"{len(listed)} times, echoes {chan.echoes}")
            assert abs(listed[0][0] / 64 - at) <= tolerance, (
                f"frame {frame.number} W {w} channel {channel}: echo at {listed[0][0] / 64} for the return at {at}")
            if channel in planted:
                assert len(peaks) >= 2, f"frame {frame.number} W {w}: the placed photons leave {len(peaks)} peaks"
            elif len(peaks) >= 2:
                broken[w] += 1
        for channel, low, high in pairs[w]:
            if channel >= bench.channels:
                continue
            chan = products[channel]
            between = chan.valid[low + 1] and not chan.significant[low + 1]
            if channel in planted:
                assert between, f"frame {frame.number} W {w} channel {channel}: position {low + 1} is significant"
                assert len(chan.echoes) == 2, f"frame {frame.number} W {w} channel {channel}: echoes {chan.echoes}"
            if not between:
                bench.log.info("frame %d W %d channel %d: position %d is significant, the pair is one stretch",
                               frame.number, w, channel, low + 1)
                continue
            quiet[w] += channel not in planted
            first = near(chan.echoes, low, tolerance)
            second = near(chan.echoes, high, tolerance)
            assert len(first) == 1 and len(second) == 1 and first != second, (
                f"frame {frame.number} W {w} channel {channel}: targets at {low} and {high}, echoes {chan.echoes}")

    await run_configs(bench, configs, 3, check)
    bench.log.info("Poisson frames with a broken plateau %s, Poisson pairs split by a quiet position %s",
                   broken, quiet)
    if bench.channels > 7:
        for w in broken:
            assert broken[w] and quiet[w], f"W {w}: the Poisson scene broke no plateau or split no pair"
    await finish(bench)


@cocotb.test()
async def test_bins_before_gate(dut):
    bench = await setup(dut, 200000, target_scene(per_code_rate(0.01), {0: [(40, 2, 1.0)]}))
    cfg = small_config(bench.channels, steps=[(24, 48)], width=2, bg_lo=44, bg_hi=63)
    await bench.start(cfg)
    done = await bench.run_frames(2)
    for frame, used, products, counts in done:
        for chan in products:
            assert all(rate == 0xFFFF for rate in chan.rate[:24])
            assert sum(chan.hist[:24]) == 0
            assert chan.observed <= 40
    await finish(bench)


@cocotb.test()
async def test_bg_empty(dut):
    # SR3: a background window with no observed bin, then one wholly below the lowest gate
    bench = await setup(dut, 300000, target_scene(per_code_rate(0.005), {0: [(10, 1, 40.0)]}))
    cfg = small_config(bench.channels, width=1, bg_lo=20, bg_hi=30)
    await bench.start(cfg)
    done = await bench.run_frames(1)
    _, _, products, _ = done[0]
    assert products[0].bg_empty == 1 and products[0].mu == 0 and products[0].sum_armed == 0
    if bench.channels > 1:
        assert products[1].bg_empty == 0
    await bench.stop()
    await bench.check_new_entries()

    below = small_config(bench.channels, steps=[(32, 48)], width=1, bg_lo=8, bg_hi=31)
    await bench.write(sm.IRQ_STATUS, sm.IRQ_ALL)
    assert not await bench.commit(below)
    status = await bench.wait_check()
    assert status & sm.ST_REJECT, f"window below the lowest gate accepted, STATUS {status:#x}"
    assert (await bench.read(sm.IRQ_STATUS)) & sm.IRQ_REJECT
    edge = below.copy(bg_hi=32)
    assert await bench.commit(edge)
    status = await bench.wait_check()
    assert not status & sm.ST_REJECT and status & sm.ST_PENDING, f"window at the lowest gate rejected, {status:#x}"
    await bench.start(edge)
    await bench.run_frames(1)
    await finish(bench)


async def thesis_case(dut, kind, scale):
    steps = 8
    weights = thesis_weights(kind, steps)
    shots = [scale * weight for weight in weights]
    probability = 0.02
    bench = await setup(dut, 600000, target_scene(per_code_rate(probability),
                                                  {c: [(200, 2, 1.0)] for c in range(16)}))
    cfg = small_config(bench.channels, range_end=256, steps=[(32 * i, shots[i]) for i in range(steps)], width=4,
                       bg_lo=0, bg_hi=190)
    bench.log.info("%s weighting: g = %s, S = %d", kind, shots, cfg.total_shots)
    await bench.start(cfg)
    done = await bench.run_frames(2)
    scene = bench.frontend.scene
    for frame, _, products, counts in done:
        exposure = np.cumsum(counts.exposure)
        for i in range(steps):
            assert exposure[32 * i] == sum(shots[:i + 1]), "exposure staircase"
        for chan in products:
            truth = scene.bin_probability(chan.channel, 0)
            worst = 0.0
            # Pooled over each step, the corrected rate is within 4 sigma of the true probability
            for i in range(steps):
                bins = [b for b in range(32 * i, 32 * (i + 1)) if not 194 <= b <= 210 and chan.armed[b]]
                h = sum(chan.hist[b] for b in bins)
                armed = sum(chan.armed[b] for b in bins)
                p = float(np.mean(truth[bins]))
                sigma = np.sqrt(p * (1 - p) / armed)
                excess = abs(h / armed - p) / sigma
                worst = max(worst, excess)
                assert excess <= 4, f"{kind} channel {chan.channel} step {i}: rate {h / armed:.4f}, truth {p:.4f}, {excess:.1f} sigma"
            # Every background bin's count is a plausible draw: binomial tail on its side of the mean above 1e-7
            for b in range(cfg.nb):
                if 194 <= b <= 210 or chan.armed[b] == 0:
                    continue
                assert abs(chan.rate[b] / 32768 - chan.hist[b] / chan.armed[b]) <= 0.5 / 32768
                tail = binomial_tail(chan.hist[b], chan.armed[b], float(truth[b]))
                assert tail > 1e-7, (f"{kind} channel {chan.channel} bin {b}: {chan.hist[b]} of {chan.armed[b]} armed, "
                                     f"truth {truth[b]:.4f}, tail {tail:.2e}")
            # Raw counts follow the pile-up and the steps of the expected armed shots
            expect = expected_raw(cfg, truth, counts.exposure)
            hist = np.asarray(chan.hist, dtype=np.float64)
            for group in range(0, 192, 16):
                seen, want = hist[group:group + 16].sum(), expect[group:group + 16].sum()
                assert abs(seen - want) <= 5 * np.sqrt(want) + 2, (
                    f"{kind} channel {chan.channel} bins {group}-{group + 15}: {seen} counts, expected {want:.1f}")
            assert chan.echoes and abs(chan.echoes[0][0] / 64 - 201.5) <= 2, (
                f"{kind} channel {chan.channel}: first echo {chan.echoes[:1]}, return at 200")
            bench.log.info("%s frame %d channel %d: worst step rate %.2f sigma, first echo %.2f", kind, frame.number,
                           chan.channel, worst, chan.echoes[0][0] / 64)
    await finish(bench)


def binomial_tail(h, armed, p):
    # Probability of a count at least as far from the mean as h, on the side of h
    terms = [math.exp(math.lgamma(armed + 1) - math.lgamma(k + 1) - math.lgamma(armed - k + 1)
                      + k * math.log(p) + (armed - k) * math.log1p(-p)) for k in range(armed + 1)]
    if h >= armed * p:
        return min(1.0, sum(terms[h:]))
    return min(1.0, sum(terms[:h + 1]))


def expected_raw(cfg, truth, exposure):
    # Armed shots of the float model: every step arms its shots, every bin takes its share
    nb = cfg.nb
    out = np.zeros(nb)
    armed = 0.0
    for b in range(nb):
        armed += exposure[b]
        out[b] = armed * truth[b]
        armed -= out[b]
    return out


@cocotb.test()
async def test_thesis_uniform(dut):
    await thesis_case(dut, "uniform", 32)


@cocotb.test()
async def test_thesis_background(dut):
    await thesis_case(dut, "background", 16)


@cocotb.test()
async def test_thesis_detection(dut):
    await thesis_case(dut, "detection", 4)


@cocotb.test()
async def test_sparse_steps(dut):
    # SR1: eight steps at delays 0, 512, ... with g_i = 1, 3, ..., 15 and a target at bin 2000
    scale = 8
    targets = {c: [(2000, 2, 2.0)] for c in range(0, 16, 2)}
    bench = await setup(dut, 900000, target_scene(per_code_rate(0.002), targets))
    cfg = small_config(bench.channels, range_end=4096, steps=[(512 * i, scale * (2 * i + 1)) for i in range(8)],
                       width=4, bg_lo=3584, bg_hi=4095, raw=1)
    await bench.start(cfg)
    done = await bench.run_frames(2)
    for frame, _, products, _ in done:
        for chan in products:
            if chan.channel in targets:
                assert chan.echoes and abs(chan.echoes[0][0] / 64 - 2001.5) <= 2, (
                    f"channel {chan.channel}: first echo {chan.echoes[:1]}, target at 2000")
            for pos, _, _, _ in chan.echoes:
                center = pos // 64
                assert chan.armed[center] >= 8, (
                    f"channel {chan.channel}: echo at bin {center} with only {chan.armed[center]} armed shots")
            bench.log.info("frame %d channel %d echoes %s", frame.number, chan.channel,
                           [round(pos / 64, 2) for pos, _, _, _ in chan.echoes])
    await finish(bench)


@cocotb.test()
async def test_sparse_single_photon(dut):
    # SR1 at its own shot counts 1, 3, ... 15. The single shot of the first step is answered with a photon at
    # bin 100 on every channel, so that bin holds one photon of one armed shot and reads as rate 1.0.
    photon = 100
    first_step_end = 512
    targets = {c: [(2000, 2, 2.0)] for c in range(0, 16, 2)}
    bench = await setup(dut, 900000, target_scene(per_code_rate(0.002), targets))

    def answer(shot, strobe):
        cycle, tag, delay, range_end = strobe
        if delay:
            return None
        every = (1 << bench.channels) - 1
        return [sm.Result(cycle + bench.frontend.rng.randint(1, 64), tag, every, [photon] * bench.channels)]

    bench.frontend.answer_hook = answer
    cfg = small_config(bench.channels, range_end=4096, steps=[(512 * i, 2 * i + 1) for i in range(8)], width=4,
                       bg_lo=3584, bg_hi=4095, raw=1)
    bench.log.info("shot counts %s, photon at bin %d", [shots for _, shots in cfg.used_steps], photon)
    await bench.start(cfg)
    done = await bench.run_frames(3)
    for frame, used, products, _ in done:
        for chan in products:
            where = f"frame {frame.number} channel {chan.channel}"
            # Check that the case occurred: one photon, one armed shot, rate 1.0
            assert (chan.hist[photon], chan.armed[photon], chan.rate[photon]) == (1, 1, sm.RATE_ONE), (
                f"{where}: bin {photon} holds {chan.hist[photon]} of {chan.armed[photon]} armed, rate {chan.rate[photon]}")
            # Check that only the count test keeps it out, since its position is otherwise an edge peak
            at = photon - used.width + 1
            assert chan.valid[at - 1] and chan.valid[at] and not chan.valid[at + 1], (
                f"{where}: valid positions {chan.valid[at - 1:at + 2]} from {at - 1}")
            assert chan.s[at] == sm.RATE_ONE > chan.s[at - 1], f"{where}: sums {chan.s[at - 1:at + 1]} from {at - 1}"
            assert not chan.significant[at], f"{where}: position {at} is significant"
            early = [round(echo[0] / 64, 2) for echo in chan.echoes if echo[0] < 64 * first_step_end]
            assert not early, f"{where}: echoes {early} in the bins of the single-shot step"
            bench.log.info("%s: rate %d at bin %d, echoes %s", where, chan.rate[photon], photon,
                           [round(pos / 64, 2) for pos, _, _, _ in chan.echoes])
    await finish(bench)


@cocotb.test()
async def test_matched_width(dut):
    # SR10 guidance: with W equal to the return's width in bins the moving sum has one peak, at the return.
    # Every return is 8 codes wide, run at BIN_SHIFT 0 with W 8 and at BIN_SHIFT 2 with W 2.
    codes = 8
    strength = 1.5
    returns = [24, 152, 280, 24]
    backgrounds = [0.002, 0.004, 0.006, 0.01]

    def scene(channels):
        built = Scene(channels, seed=10, background=0.0)
        for channel in range(channels):
            built.set_background(channel, 0, 4095, per_code_rate(backgrounds[channel % 4]))
            built.add_return(channel, returns[channel % 4], codes, strength)
        return built

    bench = await setup(dut, 900000, scene)
    steps = [(0, 96), (128, 96), (256, 96), (384, 64)]
    configs = [small_config(bench.channels, range_end=512, bin_shift=shift, steps=steps, width=codes >> shift,
                            bg_lo=384 >> shift, bg_hi=(512 >> shift) - 1) for shift in (0, 2)]

    def check(frame, cfg, products):
        w = cfg.width
        for chan in products:
            center = (returns[chan.channel % 4] >> cfg.bin_shift) + (w - 1) / 2.0
            first = chan.echoes[0][0] / 64 if chan.echoes else None
            assert first is not None and abs(first - center) <= 1, (
                f"frame {frame.number} W {w} channel {chan.channel}: first echo at {first}, return at {center}, "
                f"echoes {chan.echoes}")
        bench.log.info("frame %d BIN_SHIFT %d W %d: first echoes %s", frame.number, cfg.bin_shift, w,
                       [round(chan.echoes[0][0] / 64, 2) for chan in products])

    await run_configs(bench, configs, 2, check)
    await finish(bench)


@cocotb.test()
async def test_config_changes(dut):
    bench = await setup(dut, 900000, target_scene(per_code_rate(0.004), {c: [(30 + c, 2, 1.0)] for c in range(16)}))
    first = small_config(bench.channels)
    changes = [
        first.copy(delays=[0, 16, 32] + [0] * 61, shots=[16, 16, 16] + [0] * 61, steps=3),
        first.copy(shot_period=80),
        first.copy(bin_shift=1, bg_lo=16, bg_hi=31),
        first.copy(range_end=128, bg_lo=64, bg_hi=127),
        first.copy(width=8),
        first.copy(steps=2, delays=[8, 40] + [0] * 62, shots=[30, 10] + [0] * 62, ring_base=0x20000000),
    ]
    await bench.start(first)
    for cfg in changes:
        await commit_after_boundary(bench, cfg)
        frame, _, _, _ = await frames_until(bench, lambda frame, used, cfg=cfg: used == cfg)
        bench.log.info("frame %d ran %s", frame.number, describe(cfg))
        status = await bench.read(sm.STATUS)
        assert not status & sm.ST_PENDING, f"STATUS {status:#x}: a pending copy after it was applied"
    await finish(bench)


@cocotb.test()
async def test_long_to_short(dut):
    # SR4: a long-range frame followed by short frames, which wait for a set
    bench = await setup(dut, 900000, target_scene(per_code_rate(0.001), {c: [(30, 2, 1.0)] for c in range(16)}))
    await bench.write(sm.IRQ_ENABLE, sm.IRQ_WAIT)
    long_cfg = small_config(bench.channels, range_end=4096, steps=[(0, 16)], bg_lo=3840, bg_hi=4095)
    short_cfg = small_config(bench.channels, steps=[(0, 16)])
    # A result in the strobe cycle of the waiting frame, and strays during the wait
    shots = short_cfg.total_shots
    bench.frontend.plan(2 * shots, latency=3, extra=0)
    await bench.start(long_cfg)
    await next_frame_start(bench)
    await bench.commit(short_cfg)
    second = await next_frame_start(bench)
    while not second.complete:
        await bench.cycles(16)
    for offset in (100, 101, 500):
        bench.inject(second.window_end + offset, 5, 1, [10] * bench.channels)
    done = await bench.run_frames(5)
    waited = [counts for frame, _, _, counts in done if frame.number == 2]
    assert waited and waited[0].stray == 4, f"frame 2 strays: {waited[0].stray if waited else None}"
    waits = [frame.wait for frame in bench.frames if frame.checked]
    bench.log.info("waits of the checked frames: %s", waits)
    assert any(waits), "no frame waited for a set after the long frame"
    status = await bench.read(sm.STATUS)
    assert status & sm.ST_WAITED, f"STATUS.WAITED clear after a wait, STATUS {status:#x}"
    assert (await bench.read(sm.IRQ_STATUS)) & sm.IRQ_WAIT
    await finish(bench)
    lost = [frame.number for frame in bench.frames if not frame.checked]
    assert not lost, f"frames {lost} were lost"
    await bench.write(sm.WAIT_CYCLES, 0)
    status = await bench.read(sm.STATUS)
    assert not status & sm.ST_WAITED, f"STATUS.WAITED still set after WAIT_CYCLES was written, STATUS {status:#x}"


@cocotb.test()
async def test_go_clear(dut):
    bench = await setup(dut, 300000, target_scene(per_code_rate(0.004), {0: [(30, 2, 1.0)]}))
    cfg = small_config(bench.channels)
    await bench.start(cfg)
    await next_frame_start(bench)
    frame = await next_frame_start(bench)
    while len(frame.strobes) < 20:
        await bench.cycles(16)
    await bench.stop()
    count = len(bench.frames)
    assert count == frame.number + 1, f"{count} frames started after GO was cleared in frame {frame.number}"
    await bench.cycles(cfg.frame_cycles)
    assert len(bench.frames) == count and bench.frames[-1].complete, "a frame started after the stop"
    await finish(bench)


@cocotb.test()
async def test_ring_full(dut):
    bench = await setup(dut, 900000, target_scene(per_code_rate(0.004), {0: [(30, 2, 1.0)]}))
    bench.auto_free = False
    await bench.write(sm.IRQ_ENABLE, sm.IRQ_DROP)
    cfg = small_config(bench.channels, steps=[(0, 16)], raw=0)
    await bench.start(cfg)
    await bench.run_frames(16)
    while len(bench.frames) < 19:
        await bench.cycles(256)
    while not bench.frames[17].complete or bench.n < bench.frames[17].window_end + 4000:
        await bench.cycles(256)
    assert await bench.read(sm.RING_WR) == 16
    drops = await bench.read(sm.DROPS)
    assert drops >= 2, f"DROPS {drops} with a full ring"
    assert (await bench.read(sm.IRQ_STATUS)) & sm.IRQ_DROP
    assert bench.irq_rises, "o_irq never rose with DROP enabled"
    await bench.write(sm.RING_RD, 16)
    bench.auto_free = True
    done = await bench.run_frames(2)
    assert done[0][0].number >= 18, f"frame {done[0][0].number} written after the ring was full"
    await finish(bench)


@cocotb.test()
async def test_ring_wrap(dut):
    # Forty frames on a slow bus: the indices wrap past 32 and several entries are in flight at once
    bench = await setup(dut, 900000, target_scene(per_code_rate(0.004), {c: [(30, 2, 1.0)] for c in range(16)}))
    bench.set_stalls(aw=0.5, w=0.5, b_delay=300)
    cfg = small_config(bench.channels, steps=[(0, 16)], raw=1)
    await bench.start(cfg)
    await bench.run_frames(40)
    assert bench.ring_seen == 40 % sm.RING_INDEX_MOD, f"RING_WR {bench.ring_seen} after 40 frames"
    bench.set_stalls()
    await finish(bench)
    assert not any(frame.dropped for frame in bench.frames), "a frame was dropped with the ring handed back"


@cocotb.test()
async def test_ring_full_slow(dut):
    # A full ring while entries are still in flight on a slow bus
    bench = await setup(dut, 900000, target_scene(per_code_rate(0.004), {0: [(30, 2, 1.0)]}))
    bench.auto_free = False
    bench.set_stalls(aw=0.5, w=0.6, b_delay=400)
    cfg = small_config(bench.channels, steps=[(0, 16)], raw=1)
    await bench.start(cfg)
    while len(bench.frames) < 22:
        await bench.cycles(256)
        await bench.check_new_entries()
    while not bench.frames[20].complete or bench.n < bench.frames[20].window_end + 20000:
        await bench.cycles(256)
    await bench.check_new_entries()
    written = [frame.number for frame in bench.frames if frame.checked]
    assert written == list(range(16)), f"frames written with RING_RD at 0: {written}"
    assert await bench.read(sm.RING_WR) == 16
    await bench.write(sm.RING_RD, 16)
    bench.auto_free = True
    done = await bench.run_frames(2)
    assert done[0][0].number >= 20
    bench.set_stalls()
    await finish(bench)


@cocotb.test()
async def test_bus_error(dut):
    bench = await setup(dut, 300000, target_scene(per_code_rate(0.004), {1: [(30, 2, 1.0)]}))
    cfg = small_config(bench.channels)
    refused = sm.entry_address(cfg, 1) + sm.CHAN_OFF + sm.CHAN_STRIDE * min(1, bench.channels - 1) + sm.RATE_OFF
    bench.ram.fail_ranges.append((refused, refused + 64))
    await bench.write(sm.IRQ_ENABLE, sm.IRQ_BUS_ERROR)
    await bench.start(cfg)
    done = await bench.run_frames(3)
    assert await bench.read(sm.BUS_ERRORS) == 1
    assert (await bench.read(sm.IRQ_STATUS)) & sm.IRQ_BUS_ERROR
    bench.ram.fail_ranges.clear()
    bench.log.info("entries %s", [(frame.number, frame.checked) for frame, _, _, _ in done])
    await finish(bench)


async def count_reset_edges(dut, counts):
    # Count the rising edges that sample i_rst_n low
    while True:
        await RisingEdge(dut.i_clk)
        if not int(dut.i_rst_n.value):
            counts.append(1)


async def reset_case(dut, when, cycles=8):
    bench = await setup(dut, 600000, target_scene(per_code_rate(0.004), {0: [(30, 2, 1.0)]}))
    cfg = small_config(bench.channels)
    await bench.write(sm.IRQ_ENABLE, sm.IRQ_ALL)
    await bench.start(cfg)
    if when == "frame":
        frame = await next_frame_start(bench)
        while len(frame.strobes) < 20:
            await bench.cycles(8)
    elif when == "chain":
        frame = await next_frame_start(bench)
        # Reset while the rate unit and the detector still work on the frame
        while not frame.complete or bench.n < frame.window_end + 200:
            await bench.cycles(8)
    else:
        bench.set_stalls(aw=0.3, w=0.8)
        while not (len(bench.bursts) > bench.w_burst and bench.bursts[bench.w_burst].data):
            await bench.cycles(1)
    bench.log.info("reset of %d cycles in mid-%s at cycle %d", cycles, when, bench.n)
    edges = []
    counter = cocotb.start_soon(count_reset_edges(dut, edges))
    await bench.reset(cycles=cycles, access=(sm.IRQ_ENABLE, 0x55, sm.IRQ_ENABLE))
    counter.cancel()
    assert len(edges) == cycles, f"i_rst_n low at {len(edges)} clock edges, want {cycles}"
    bench.set_stalls()
    access = bench.manual_seen[-1]
    bench.log.info("access after reset: %s", access)
    assert access["first"] == 0, f"access driven in cycle {access['first']} after reset"
    assert access.get("aw_done") is not None and access.get("ar_done") is not None, f"access not taken: {access}"
    assert access["b"] == 0 and access["r"][1] == 0, f"responses {access['b']} {access['r']}"
    old_first = access["ar_done"] <= max(access["aw_done"], access["w_done"])
    want = 0 if old_first else 0x55
    assert access["r"][0] == want, f"IRQ_ENABLE read {access['r'][0]:#x}, want {want:#x} ({access})"
    status = await bench.read(sm.STATUS)
    assert status & sm.ST_CLEARING and not status & (sm.ST_BUSY | sm.ST_RUNNING), f"STATUS {status:#x} after reset"
    for name, offset in sm.COUNTERS.items():
        assert await bench.read(offset) == 0, f"{name} not cleared by reset"
    assert await bench.read(sm.RING_WR) == 0
    assert not bench.bursts, f"memory write at {bench.bursts[0].addr:#x} after reset"
    await bench.wait_clearing()
    await bench.write(sm.IRQ_ENABLE, 0)
    assert not bench.bursts and not bench.strobes, "activity after reset before GO"
    await bench.start(cfg.copy(width=2))
    await bench.run_frames(2)
    await finish(bench)


@cocotb.test()
async def test_reset_mid_frame(dut):
    await reset_case(dut, "frame")


@cocotb.test()
async def test_reset_mid_chain(dut):
    await reset_case(dut, "chain")


@cocotb.test()
async def test_reset_mid_burst(dut):
    await reset_case(dut, "burst")


@cocotb.test()
async def test_reset_pulse_mid_frame(dut):
    # The shortest reset, one clock edge with i_rst_n low
    await reset_case(dut, "frame", cycles=1)


@cocotb.test()
async def test_reset_pulse_mid_chain(dut):
    await reset_case(dut, "chain", cycles=1)


@cocotb.test()
async def test_reset_pulse_mid_burst(dut):
    await reset_case(dut, "burst", cycles=1)


@cocotb.test()
async def test_one_channel(dut):
    # The run rule builds the block with a single channel
    bench = await setup(dut, 200000, target_scene(per_code_rate(0.005), {0: [(25, 2, 1.0)]}))
    assert await bench.read(sm.ID) == sm.id_value(bench.channels)
    await bench.start(small_config(bench.channels, bg_lo=40))
    await bench.run_frames(2)
    await finish(bench)


@cocotb.test()
async def test_go_while_clearing(dut):
    # A GO written while the banks are cleared takes effect once the clearing is done
    bench = await setup(dut, 200000, target_scene(per_code_rate(0.005), {0: [(25, 2, 1.0)]}), clear=False)
    status = await bench.read(sm.STATUS)
    assert status & sm.ST_CLEARING, f"STATUS {status:#x} right after reset"
    await bench.start(small_config(bench.channels, bg_lo=40))
    seen_clearing = bench.n
    while True:
        issued = bench.n
        if not (await bench.read(sm.STATUS)) & sm.ST_CLEARING:
            break
        seen_clearing = issued
    done = bench.n
    bench.log.info("STATUS.CLEARING set at cycle %d, clear by %d", seen_clearing, done)
    await bench.cycles(40)
    assert bench.strobes, "no strobe after the clearing"
    first = bench.strobes[0][0]
    assert seen_clearing < first <= done + START_CYCLES, f"first strobe at cycle {first}, clearing ended by {done}"
    await bench.run_frames(2)
    await finish(bench)


@cocotb.test()
async def test_random_init(dut):
    # The run rule starts every register of the block at random
    bench = await setup(dut, 200000, target_scene(per_code_rate(0.004), {0: [(30, 2, 1.0)]}))
    regs = sm.reset_registers(bench.channels)
    for offset in (sm.ID, sm.CTRL, sm.FRAMES, sm.IRQ_STATUS, sm.RING_WR, sm.SHOT_PERIOD, sm.STEP_BASE):
        seen = await bench.read(offset)
        assert seen == regs[offset], f"register {offset:#05x} reads {seen:#x} after reset, want {regs[offset]:#x}"
    await bench.start(small_config(bench.channels))
    await bench.run_frames(2)
    await finish(bench)


@cocotb.test()
async def test_long_runs(dut):
    # Runs of equal sums 32 and 33 positions long, and equal amplitudes at every fourth bin.
    # One early step never sees a photon, so every later step leaves the same armed count behind.
    start = 20
    stepped = [(start + k, 8) for k in range(33)]
    cfg_steps = [(start - 4, 8)] + stepped
    lengths = [32, 33, 16, 1]

    def answer(shot, strobe):
        cycle, tag, delay, range_end = strobe
        hit = 0
        codes = []
        for channel in range(bench.channels):
            offset = delay - start
            code = delay
            if channel < 3:
                fires = 0 <= offset < lengths[channel]
            else:
                fires = offset >= 0
                code = start + ((offset + 3) // 4) * 4
            if fires and code < range_end:
                hit |= 1 << channel
            codes.append(code if fires else 0)
        return [sm.Result(cycle + 2, tag, hit, codes)]

    bench = await setup(dut, 600000, target_scene(0.0, {}))
    bench.frontend.answer_hook = answer
    configs = [small_config(bench.channels, range_end=128, steps=cfg_steps, width=width, bg_lo=100, bg_hi=127,
                            echo_k=16) for width in (1, 2, 16)]
    await bench.start(configs[0])
    for index, cfg in enumerate(configs):
        if index:
            await commit_after_boundary(bench, cfg)
        frame, _, products, _ = await frames_until(bench, lambda frame, used, cfg=cfg: used == cfg)
        for chan in products:
            bench.log.info("W %d channel %d: runs from bin %d: %s, echoes %s", cfg.width, chan.channel, start,
                           [run for run in chan.runs if run[0] >= start - 5][:6], chan.echoes)
        if cfg.width == 1:
            assert len(products[0].echoes) == 1 and not products[1].echoes, "runs of 32 and 33 at W 1"
            if bench.channels > 3:
                assert len(products[3].echoes) == 4 and len({amp for _, _, amp, _ in products[3].echoes}) == 1
                assert [pos // 64 for pos, _, _, _ in products[3].echoes] == [start + 4, start + 8, start + 12, start + 16]
        if cfg.width == 2:
            assert len(products[1].echoes) == 1, "a run of 32 at W 2"
    await finish(bench)


@cocotb.test()
async def test_stop_while_waiting(dut):
    # GO cleared while the next frame waits for a set: that frame does not start
    bench = await setup(dut, 600000, target_scene(per_code_rate(0.001), {0: [(30, 2, 1.0)]}))
    long_cfg = small_config(bench.channels, range_end=4096, steps=[(0, 16)], bg_lo=3840, bg_hi=4095)
    short_cfg = small_config(bench.channels, steps=[(0, 16)])
    await bench.start(long_cfg)
    await next_frame_start(bench)
    await bench.commit(short_cfg)
    frame = await next_frame_start(bench)
    while not frame.complete:
        await bench.cycles(8)
    end = frame.window_end
    await bench.wait_until(end + 300)
    assert len(bench.frames) == frame.number + 1, "no wait after the long frame"
    issued = bench.n
    await bench.stop()
    assert len(bench.frames) == frame.number + 1, "the waiting frame started after GO was cleared"
    held = await bench.read(sm.WAIT_CYCLES)
    status = await bench.read(sm.STATUS)
    bench.log.info("GO cleared from cycle %d during a wait from %d: WAIT_CYCLES %d, STATUS %#x", issued, end, held,
                   status)
    assert status & sm.ST_WAITED
    assert issued - end - 2 <= held <= issued - end + 16, f"WAIT_CYCLES {held} for a wait from {end} to {issued}"
    await bench.check_new_entries()
    assert all(frame.checked for frame in bench.frames)
    await finish(bench, skip=("wait_cycles",))


def random_config(rng, channels):
    while True:
        shift = rng.choice([0, 0, 1, 2, 3])
        unit = 1 << shift
        nb = rng.choice([1, 2, 5, 16, 33, 64, 100, 128, 256, 512, 1024, 4096 >> shift])
        nb = min(nb, 4096 >> shift)
        range_end = nb * unit
        period = rng.choice([64, 65, 100, 200])
        count = rng.choice([1, 2, 3, 5, 8, 64])
        steps = []
        for _ in range(count):
            shots = 0 if rng.random() < 0.3 else rng.randint(1, 12)
            steps.append((rng.randrange(nb) * unit, shots))
        total = sum(shots for _, shots in steps)
        if total == 0 or not 2000 <= total * period <= 7000:
            continue
        if nb < 2:
            continue
        width = rng.randint(1, min(16, nb - 1))
        lowest = min(delay for delay, shots in steps if shots) >> shift
        bg_hi = rng.randint(lowest, nb - 1)
        bg_lo = rng.randint(0, bg_hi)
        cfg = small_config(channels, range_end=range_end, bin_shift=shift, steps=steps, shot_period=period,
                           width=width, bg_lo=bg_lo, bg_hi=bg_hi, echo_k=rng.choice([16, 17, 64, 96, 255]),
                           raw=int(rng.random() < 0.5))
        if not sm.check_config(cfg, channels):
            return cfg


async def random_mix(dut, seed):
    # SPAD_MIX_SEED replaces the seed, for sweeps by hand
    seed = int(os.environ.get("SPAD_MIX_SEED", seed))
    rng = random.Random(seed)

    def scene(channels):
        built = Scene(channels, seed=seed, background=0.0)
        for channel in range(channels):
            built.set_background(channel, 0, 4095, rng.choice([0.0, 0.001, 0.01, 0.05]))
            for _ in range(rng.randint(0, 3)):
                built.add_return(channel, rng.randrange(4096), rng.randint(1, 8), rng.uniform(0.1, 3.0))
        return built

    bench = await setup(dut, 3000000, scene, seed=seed)
    bench.set_stalls(aw=rng.choice([0.0, 0.3]), w=rng.choice([0.0, 0.5]), b_delay=rng.choice([0, 40]))
    channels = bench.channels

    def answer(shot, strobe):
        cycle, tag, delay, range_end = strobe
        period = bench.frames[-1].cfg.shot_period if bench.frames else 64
        hit, codes = bench.frontend.scene.fire(delay, range_end)
        pick = rng.random()
        if pick < 0.04:
            return []
        if pick < 0.08:
            return [sm.Result(cycle + period + rng.randint(1, period), tag, hit, codes)]
        if pick < 0.12:
            return [sm.Result(cycle + rng.randint(1, period), tag, hit, codes),
                    sm.Result(cycle + rng.randint(1, period), tag, hit, codes)]
        if pick < 0.15:
            return [sm.Result(cycle + rng.randint(0, period), rng.randrange(16), hit, codes)]
        if pick < 0.2:
            return [sm.Result(cycle + rng.randint(1, period), tag, rng.getrandbits(channels),
                              [rng.randrange(4096) for _ in range(channels)])]
        return [sm.Result(cycle + rng.randint(1, period), tag, hit, codes)]

    bench.frontend.answer_hook = answer
    cfg = random_config(rng, channels)
    bench.log.info("seed %d starts with %s", seed, describe(cfg))
    await bench.start(cfg)
    for _ in range(8):
        cfg = random_config(rng, channels)
        await commit_after_boundary(bench, cfg)
        frame, _, products, counts = await frames_until(bench, lambda frame, used, cfg=cfg: used == cfg)
        bench.log.info("frame %d ran %s: echoes %s", frame.number, describe(cfg),
                       [len(chan.echoes) for chan in products])
    await finish(bench)


@cocotb.test()
async def test_random_mix_a(dut):
    await random_mix(dut, 11)


@cocotb.test()
async def test_random_mix_b(dut):
    await random_mix(dut, 12)


@cocotb.test()
async def test_random_mix_c(dut):
    await random_mix(dut, 13)


@cocotb.test()
async def test_max_shots(dut):
    # S = 65,535: every count, armed sum and excess at the top of its width
    rng = random.Random(3)

    def answer(shot, strobe):
        cycle, tag, delay, range_end = strobe
        codes = [15, min(int(rng.expovariate(0.3)), 15)] + [rng.randrange(16) for _ in range(bench.channels - 2)]
        return [sm.Result(cycle + 1 + shot % 60, tag, (1 << bench.channels) - 1, codes[:bench.channels])]

    bench = await setup(dut, 4400000, target_scene(0.0, {}))
    bench.frontend.answer_hook = answer
    cfg = small_config(bench.channels, range_end=16, steps=[(0, 65535)], width=15, bg_lo=0, bg_hi=15, echo_k=255)
    await bench.start(cfg)
    # One frame only: GO is cleared while it runs
    await next_frame_start(bench)
    await bench.stop(wait_idle=False)
    done = await bench.run_frames(1, limit=4400000, step=65536)
    frame, _, products, counts = done[0]
    assert counts.accepted == 65535 and products[0].total == 65535 and products[0].rate[15] == 32768
    bench.log.info("channel headers %s", [(chan.mu, chan.sum_h, chan.sum_armed, chan.echoes) for chan in products])
    await finish(bench)
