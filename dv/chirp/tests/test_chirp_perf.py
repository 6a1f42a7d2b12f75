# Chirped ranging engine throughput tests

import cocotb

import chirp_model as cm
from chirp_env import (
    CLOCK_NS, IRQ_ALL, IRQ_FRAME, IRQ_STATUS, OVERRUNS, RING_RD, Scene, setup, small_config,
)
from chirp_scene import tau_of


def target_rate_config(bench):
    assert bench.channels == 8 and bench.n_max >= 4096, "the target rate needs 8 channels and N_MAX of 4,096"
    return small_config(bench.channels, log_n=12, log_r=3, skip=64, sweeps=1, bg_lo=1500, bg_hi=2000,
                        delay=[4 * c for c in range(8)])


def rate_scene(bench, cfg):
    scene = Scene(bench.channels, noise=1.5, seed=11, path=cfg.delay[:bench.channels])
    for c in range(bench.channels):
        scene.add_echo(c, 400.0, tau_of(cfg.rate, 20.0 + 10 * c + 0.4, cfg.n, cfg.decimation))
    return scene


def margins(bench):
    """Per written frame: cycles from its last sample to its final descriptor
    response, and what is left of the next frame's length."""
    out = []
    for index, number, frame, _ in bench.entries:
        base = bench.entry_base(frame.cfg, index)
        final = [b for b in bench.ram.bursts if b.addr == base and (b.first_word >> 32) & 1 and b.b_time]
        end = frame.s0 + frame.cfg.frame_len
        if final:
            done = final[-1].b_time / CLOCK_NS
            latency = done - end
            out.append((number, latency, frame.cfg.frame_len - latency))
    return out


@cocotb.test()
async def test_target_rate(dut):
    bench = await setup(dut, watchdog=3_000_000)
    cfg = target_rate_config(bench)
    bench.set_stalls(aw=0.3, w=0.3, b_delay=256)
    bench.poll_cycles = 4096
    plan = await bench.start([cfg] * 4, rate_scene(bench, cfg))
    await bench.finish_run(plan)
    assert len(bench.entries) == 4, f"{len(bench.entries)} entries for 4 frames"
    for number, latency, margin in margins(bench):
        bench.log.info("frame %d: entry complete %d cycles after its last sample, margin %d cycles (%.1f %%)",
                       number, latency, margin, 100.0 * margin / cfg.frame_len)
    bench.log.info("largest number of outstanding bursts %d", int(dut.o_outstanding_max.value))
    bench.assert_no_errors()


@cocotb.test()
async def test_irq_rate(dut):
    bench = await setup(dut, watchdog=3_000_000)
    cfg = target_rate_config(bench)
    bench.set_stalls(aw=0.3, w=0.3, b_delay=256)
    bench.auto_consume = False
    await bench.write_ok(IRQ_STATUS, IRQ_ALL)
    handler = await bench.irq_handler(IRQ_FRAME)
    plan = await bench.start([cfg] * 3, rate_scene(bench, cfg))
    await bench.finish_run(plan, consume=False)
    await bench.cycles(2000)
    handler.cancel()
    entries = sum(done for _, _, done in bench.irq_log)
    bench.log.info("interrupts %s", [(cycle, f"{status:#x}", done) for cycle, status, done in bench.irq_log])
    assert entries == 3, f"the handler took {entries} entries"
    assert len(bench.irq_log) == 3, f"{len(bench.irq_log)} interrupts for 3 frames"
    assert all(done == 1 for _, _, done in bench.irq_log), f"entries per interrupt {bench.irq_log}"
    rd = await bench.read(RING_RD)
    assert rd == 3, f"RING_RD {rd}"
    bench.assert_no_errors()
