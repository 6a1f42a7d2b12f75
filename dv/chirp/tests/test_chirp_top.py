# Chirped ranging engine top-level tests

import copy

import numpy as np

import cocotb

import chirp_model as cm
from chirp_env import (
    CTRL, CTRL_GO, IRQ_ENABLE, IRQ_FRAME, IRQ_IDLE, IRQ_STATUS, RING_WR, ST_BUSY, STATUS, Scene, blackman_harris,
    check_accuracy, describe, numpy_powers, setup, small_config,
)
from chirp_scene import ADC_MAX, bin_of, tau_of


def tau_limit(cfg):
    return (2 * cfg.skip - 34) * cfg.r + 4


def target_scene(bench, cfg, targets, dc=2048, noise=0.0, seed=1, path=None):
    """Scene with echoes (channel, amplitude, bin), each at the delay that puts it at that bin."""
    scene = Scene(bench.channels, dc=dc, noise=noise, seed=seed,
                  path=path if path is not None else cfg.delay[:bench.channels])
    for channel, amplitude, k in targets:
        if channel >= bench.channels:
            continue
        tau = tau_of(cfg.rate, k, cfg.n, cfg.decimation)
        assert tau <= tau_limit(cfg), f"bin {k} needs a delay of {tau:.1f} cycles, above {tau_limit(cfg)}"
        scene.add_echo(channel, amplitude, tau)
    return scene


def listed(bench, frame, channel):
    header = bench.frame_expected(frame).channels[channel].header
    return [(e["pos"] / 64.0, e["p"]) for e in header["echoes"][:header["count"]]]


def written(bench):
    return [frame for _, _, frame, _ in bench.entries]


async def run_and_check(bench, cfgs, scene, frames_expected=None):
    plan = await bench.start(cfgs, scene)
    await bench.finish_run(plan)
    want = len(cfgs) if frames_expected is None else frames_expected
    assert len(bench.entries) >= want, f"{len(bench.entries)} entries checked, want {want}"
    return plan


@cocotb.test()
async def test_basic(dut):
    bench = await setup(dut)
    cfg = small_config(bench.channels, log_n=8, skip=64, delay=[3, 11, 0, 27, 5, 9, 13, 63])
    bins = {c: 20 + 9 * c + 0.3 for c in range(bench.channels)}
    scene = target_scene(bench, cfg, [(c, 300.0, k) for c, k in bins.items()],
                         dc=[2048 + 100 * c for c in range(bench.channels)], noise=1.0)
    await bench.write_ok(IRQ_ENABLE, IRQ_FRAME | IRQ_IDLE)
    plan = await run_and_check(bench, [cfg] * 3, scene)
    bit_exact = list(bench.errors)
    assert not bit_exact, f"{len(bit_exact)} errors before the accuracy check, first: {bit_exact[0]}"
    bench.log.info("every entry bit-exact, checking the accuracy target")
    for frame in written(bench):
        worst = check_accuracy(bench, frame)
        for c, k in bins.items():
            echoes = listed(bench, frame, c)
            if not echoes or abs(echoes[0][0] - k) > 1.0:
                bench.error(f"frame {frame.number} channel {c}: echoes {echoes}, target at bin {k:.2f}")
        bench.log.info("frame %d: worst power error %.3f of the allowance, first echoes %s", frame.number, worst,
                       [round(listed(bench, frame, c)[0][0], 3) for c in bins if listed(bench, frame, c)])
    assert bench.irq_count >= 1, "o_irq never rose with FRAME enabled"
    status = await bench.read(IRQ_STATUS)
    assert status & IRQ_FRAME and status & IRQ_IDLE, f"IRQ_STATUS {status:#x} after the run"
    bench.assert_no_errors()


@cocotb.test()
async def test_single_target_bh(dut):
    bench = await setup(dut)
    log_n = min(10, bench.n_max.bit_length() - 1)
    n = 1 << log_n
    cfg = small_config(bench.channels, log_n=log_n, log_r=3, skip=2 * (n // 8) + 64, win_en=1,
                       delay=[7 * c for c in range(8)], bg_lo=n // 2 - n // 8, bg_hi=n // 2 - 2)
    await bench.write_window(blackman_harris(bench.n_max))
    targets = [(c, 600.0, n // 8 + 5 * c + 0.125 * c) for c in range(bench.channels)]
    scene = target_scene(bench, cfg, targets)
    plan = await run_and_check(bench, [cfg] * 2, scene)
    for frame in written(bench):
        check_accuracy(bench, frame, power=False)
        for c, _, k in targets:
            if c >= bench.channels:
                continue
            tau = tau_of(cfg.rate, k, cfg.n, cfg.decimation)
            want = bin_of(cfg.rate, tau, cfg.n, cfg.decimation)
            echoes = listed(bench, frame, c)
            if not echoes or abs(echoes[0][0] - want) > 1.0 / 8:
                bench.error(f"frame {frame.number} channel {c}: echoes {echoes}, target at bin {want:.4f}")
            else:
                bench.log.info("channel %d: listed at %.4f, target %.4f", c, echoes[0][0], want)
    bench.assert_no_errors()


@cocotb.test()
async def test_dynamic_range(dut):
    bench = await setup(dut)
    assert bench.n_max >= 1024, "needs N_MAX of 1,024 or more"
    n = 1024
    cfg = small_config(bench.channels, log_n=10, log_r=3, skip=200, win_en=1, bg_lo=400, bg_hi=500, echo_k=24)
    await bench.write_window(blackman_harris(bench.n_max))
    strong, weak = 40.0, 60.0
    targets = []
    for c in range(bench.channels):
        targets += [(c, 2000.0, strong + c), (c, 1.0, weak + 2 * c + 0.5)]
    scene = target_scene(bench, cfg, targets)
    await run_and_check(bench, [cfg] * 2, scene)
    for frame in written(bench):
        worst = check_accuracy(bench, frame)
        bench.log.info("frame %d: worst power error %.2f of the allowance", frame.number, worst)
        for c in range(bench.channels):
            echoes = listed(bench, frame, c)
            near = [pos for pos, _ in echoes if abs(pos - (weak + 2 * c + 0.5)) <= 1.0]
            if not near:
                bench.error(f"frame {frame.number} channel {c}: 1-LSB echo at {weak + 2 * c + 0.5} not listed, "
                            f"echoes {echoes}")
    bench.assert_no_errors()


@cocotb.test()
async def test_every_size(dut):
    bench = await setup(dut, watchdog=4_000_000)
    await bench.write_window(blackman_harris(bench.n_max))
    cfgs = []
    log_n_max = bench.n_max.bit_length() - 1
    stride = (cm.entry_bytes(bench.channels, log_n_max) + 0xFFF) >> 12
    sizes = [(log_n, 3) for log_n in range(8, log_n_max + 1)] + [(8, 4), (8, 5), (9, 4)]
    for i, (log_n, log_r) in enumerate(sizes):
        n = 1 << log_n
        cfgs.append(small_config(bench.channels, log_n=log_n, log_r=log_r, skip=64, win_en=i % 2,
                                 bg_lo=n // 4, bg_hi=n // 2 - 2, ring_stride=stride))
    scene = Scene(bench.channels, noise=2.0, seed=3)
    for c in range(bench.channels):
        scene.add_echo(c, 200.0 + 50 * c, 40.0 + 10 * c)
    plan = await bench.start(cfgs, scene)
    await bench.finish_run(plan)
    assert len(bench.entries) == len(cfgs), f"{len(bench.entries)} entries for {len(cfgs)} frames"
    for frame in written(bench):
        worst = check_accuracy(bench, frame)
        bench.log.info("frame %d (N %d): worst power error %.3f of the allowance", frame.number, frame.cfg.n,
                       worst)
    bench.assert_no_errors()


async def sweeps_case(dut, sweeps):
    bench = await setup(dut, watchdog=8_000_000)
    cfg = small_config(bench.channels, log_n=8, log_r=3, skip=24, sweeps=sweeps)
    # Full-scale input: an echo that reaches both ends of the ADC on every channel
    scene = target_scene(bench, cfg, [(c, 2047.0, 30.0 + 4 * c) for c in range(bench.channels)])
    plan = await run_and_check(bench, [cfg, cfg], scene)
    for frame in written(bench):
        result = bench.frame_expected(frame)
        for c, ch in enumerate(result.channels):
            peak = max(max(abs(a), abs(b)) for a, b in ch.record)
            bench.log.info("frame %d channel %d: largest component %d, headroom %d", frame.number, c, peak,
                           ch.headroom)
        check_accuracy(bench, frame, power=False)
    bench.assert_no_errors()


@cocotb.test()
async def test_sweeps_one(dut):
    await sweeps_case(dut, 1)


@cocotb.test()
async def test_sweeps_many(dut):
    await sweeps_case(dut, 32)


@cocotb.test()
async def test_sweeps_max(dut):
    await sweeps_case(dut, 256)


@cocotb.test()
async def test_edge_bins(dut):
    bench = await setup(dut)
    cfg = small_config(bench.channels, log_n=8, skip=64, bg_lo=60, bg_hi=90)
    n = cfg.n
    targets = [(0, 400.0, 1.0), (0, 400.0, n / 2 - 2)]
    for c in range(1, bench.channels):
        targets += [(c, 400.0, 20.0 + 3 * c), (c, 400.0, 28.0 + 3 * c)]
    scene = target_scene(bench, cfg, targets, noise=0.5)
    await run_and_check(bench, [cfg] * 2, scene)
    for frame in written(bench):
        check_accuracy(bench, frame, power=False, echoes=2)
        pos = sorted(p for p, _ in listed(bench, frame, 0))
        if not any(abs(p - 1.0) <= 0.5 for p in pos) or not any(abs(p - (n / 2 - 2)) <= 0.5 for p in pos):
            bench.error(f"frame {frame.number} channel 0: echoes {pos}, targets at 1 and {n // 2 - 2}")
        for c in range(1, bench.channels):
            pos = sorted(p for p, _ in listed(bench, frame, c))
            if len([p for p in pos if abs(p - (20 + 3 * c)) <= 0.5 or abs(p - (28 + 3 * c)) <= 0.5]) < 2:
                bench.error(f"frame {frame.number} channel {c}: echoes {pos}, targets 8 bins apart at {20 + 3 * c}")
    bench.assert_no_errors()


@cocotb.test()
async def test_zero_range(dut):
    bench = await setup(dut)
    delays = [0, 40, 17, 63, 1, 33, 50, 8]
    cfg = small_config(bench.channels, log_n=10 if bench.n_max >= 1024 else 8, skip=64, delay=delays,
                       rate=65536 if bench.n_max >= 1024 else 4096)
    # Zero range: the light arrives exactly DELAY[c] cycles after the DAC code
    scene = Scene(bench.channels, path=delays[:bench.channels])
    for c in range(bench.channels):
        scene.add_echo(c, 800.0, 0.0)
    await run_and_check(bench, [cfg] * 2, scene)
    for frame in written(bench):
        result = bench.frame_expected(frame)
        for c, ch in enumerate(result.channels):
            n = cfg.n
            x = np.array([complex(a, b) for a, b in ch.record])
            p = np.abs(np.fft.fft(x)) ** 2
            pl, pc, pr = p[n - 1], p[0], p[1]
            peak = (pr - pl) / (2.0 * (2 * pc - pl - pr))
            top = int(np.argmax(ch.powers))
            if top != 0 or abs(peak) > 1.0 / 8:
                bench.error(f"frame {frame.number} channel {c} (DELAY {delays[c]}): peak at bin {top}, "
                            f"parabola {peak:.4f}")
            bench.log.info("channel %d DELAY %d: peak at bin %d, offset %.4f", c, delays[c], top, peak)
    bench.assert_no_errors()


@cocotb.test()
async def test_clipped_sweep(dut):
    bench = await setup(dut)
    cfg = small_config(bench.channels, log_n=8, skip=64, sweeps=3)
    scene = target_scene(bench, cfg, [(c, 500.0, 30.0 + c) for c in range(bench.channels)], noise=1.0)
    # The second sweep of the second frame is driven far beyond both ends of the ADC
    first = cfg.frame_len + cfg.sweep_len

    class Clip(Scene):
        def samples(self, transmit, start, count):
            codes, valid = super().samples(transmit, start, count)
            lo, hi = max(first, start), min(first + cfg.sweep_len, start + count)
            if lo < hi:
                codes[lo - start:hi - start] = np.where(np.arange(lo, hi)[:, None] % 7 < 3, ADC_MAX, 0)
            return codes, valid

    clip = Clip(bench.channels, noise=1.0, path=cfg.delay[:bench.channels])
    clip.echoes = scene.echoes
    await run_and_check(bench, [cfg] * 3, clip)
    clips = [sum(bench.frame_expected(f).clips) for f in written(bench)]
    bench.log.info("clip counts per frame %s", clips)
    assert clips[1] >= cfg.sweep_len * bench.channels - 64 * bench.channels, f"clip counts {clips}"
    bench.assert_no_errors()


@cocotb.test()
async def test_gaps(dut):
    bench = await setup(dut)
    cfg = small_config(bench.channels, log_n=8, skip=64, delay=[5] * 8)
    length = cfg.frame_len
    scene = target_scene(bench, cfg, [(c, 300.0, 25.0 + c) for c in range(bench.channels)], noise=1.0)
    d = cfg.skip * cfg.decimation
    # Frame 0: a gap in SKIP; frame 2: in the record; frame 4: in its last cycle. Frames 1, 3 and 5 are exact.
    scene.add_gap(0 * length + 5 + d // 2, 0 * length + 5 + d // 2)
    scene.add_gap(2 * length + 5 + d + 1000, 2 * length + 5 + d + 1003)
    scene.add_gap(5 * length + 5 - 1, 5 * length + 5 - 1)
    await bench.write_ok(IRQ_ENABLE, 1 << 4)
    plan = await bench.start([cfg] * 6, scene)
    await bench.finish_run(plan)
    numbers = [f.index for f in written(bench)]
    assert numbers == [1, 3, 5], f"frames written {numbers}, want run frames 1, 3 and 5"
    assert bench.irq_count >= 1, "no interrupt for GAP"
    gaps = await bench.read(0x018)
    assert gaps == 3, f"GAPS {gaps}"
    bench.assert_no_errors()


@cocotb.test()
async def test_config_changes(dut):
    bench = await setup(dut, watchdog=4_000_000)
    log_n_big = min(10, bench.n_max.bit_length() - 1)
    stride = (cm.entry_bytes(bench.channels, log_n_big) + 0xFFF) >> 12
    base = small_config(bench.channels, log_n=8, log_r=3, skip=64, delay=[2 * c for c in range(8)],
                        ring_stride=stride)
    big = small_config(bench.channels, log_n=log_n_big, log_r=3, skip=64, delay=base.delay, ring_stride=stride)
    r32 = small_config(bench.channels, log_n=8, log_r=5, skip=64, delay=base.delay, ring_stride=stride)
    r8 = copy.deepcopy(base)
    fir = copy.deepcopy(base)
    fir.fir = [0] * 15 + [(1 << 16) - 1]
    moved = copy.deepcopy(base)
    moved.delay = [60 - 3 * c for c in range(8)]
    chirp = small_config(bench.channels, log_n=8, log_r=3, skip=64, delay=base.delay, f0=3 << 27,
                         rate=base.rate // 2, ring_stride=stride)
    # N up, N down, R down from 32 to 8, new coefficients, new DELAY, new chirp
    cfgs = [base, big, base, r32, r8, fir, moved, chirp]
    scene = Scene(bench.channels, noise=1.0, seed=5, path=base.delay[:bench.channels])
    for c in range(bench.channels):
        scene.add_echo(c, 300.0, 30.0 + 2 * c)
    plan = await bench.start(cfgs, scene)
    await bench.finish_run(plan)
    got = [f.index for f in written(bench)]
    assert got == list(range(len(cfgs))), f"run frames written {got}"
    for frame in written(bench):
        bench.log.info("frame %d bit-exact: %s", frame.number, describe(frame.cfg))
    bench.assert_no_errors()


@cocotb.test()
async def test_go_clear(dut):
    bench = await setup(dut)
    cfg = small_config(bench.channels, log_n=8, skip=64, sweeps=2)
    scene = target_scene(bench, cfg, [(c, 300.0, 22.0 + c) for c in range(bench.channels)], noise=1.0)
    await bench.write_ok(IRQ_ENABLE, IRQ_IDLE)
    plan = await bench.start([cfg] * 4, scene, stop=False)
    await bench.wait_frame(plan, 1, extra=cfg.sweep_len + 100)
    last = await bench.stop(plan)
    assert last == 1, f"GO cleared in run frame {last}"
    status = await bench.finish_run(plan)
    assert not status & ST_BUSY
    got = [f.index for f in written(bench)]
    assert got == [0, 1], f"run frames written {got}"
    irq = await bench.read(IRQ_STATUS)
    assert irq & IRQ_IDLE, f"IRQ_STATUS {irq:#x}, IDLE not set"
    assert int(dut.o_irq.value), "o_irq low with IDLE enabled and set"
    assert not int(dut.o_tx_en.value)
    # A second start after idle runs normally
    plan = await bench.start([cfg] * 2, scene)
    await bench.finish_run(plan)
    assert len(bench.entries) == 4, f"{len(bench.entries)} entries"
    bench.assert_no_errors()
