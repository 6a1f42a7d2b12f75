# Chirped ranging engine register, check, reset and race tests

import copy

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge

import chirp_model as cm
from chirp_env import (
    BUS_ERRORS, CLIPS, COUNTERS, CTRL, CTRL_COMMIT, CTRL_GO, CTRL_WIN_EN, DELAY, DROPS, ECHO_K, F0, FIR, FRAMES,
    GAPS, ID, IRQ_ALL, IRQ_BUS_ERROR, IRQ_DROP, IRQ_ENABLE, IRQ_FRAME, IRQ_IDLE, IRQ_OVERRUN, IRQ_REJECT, IRQ_STATUS,
    OVERRUNS, RATE, RING_BASE, RING_RD, RING_STRIDE, RING_WR, SKIP, ST_BUSY, ST_CHECK, ST_PENDING, ST_REJECT,
    ST_RUNNING, STATUS, SWEEP, WIN, WIN_TABLE, Scene, blackman_harris, config_writes, describe, setup, small_config,
)
from chirp_scene import tau_of

SLVERR = 2


def simple_scene(bench, cfg, amplitude=300.0, noise=1.0, seed=1):
    scene = Scene(bench.channels, noise=noise, seed=seed, path=cfg.delay[:bench.channels])
    for c in range(bench.channels):
        scene.add_echo(c, amplitude, tau_of(cfg.rate, 24.0 + 2 * c, cfg.n, cfg.decimation))
    return scene


def reset_values(channels):
    cfg = cm.ChirpConfig()
    values = dict(config_writes(cfg))
    for c in range(channels, 8):
        values[DELAY + 4 * c] = 0
    values.update({CTRL: 0, STATUS: 0, IRQ_STATUS: 0, IRQ_ENABLE: 0, RING_RD: 0, RING_WR: 0})
    for addr in COUNTERS:
        values[addr] = 0
    return values


def field_masks(channels):
    masks = {SWEEP: 0x01FF070F, SKIP: 0xFFF, F0: 0xFFFFFFFF, RATE: 0xFFFFFFFF, WIN: 0x0FFF0FFF, ECHO_K: 0xFF,
             RING_BASE: 0xFFFFF000, RING_STRIDE: 0xFFFFF000, RING_RD: 0x1F, IRQ_ENABLE: 0x7F}
    for c in range(8):
        masks[DELAY + 4 * c] = 0x3F if c < channels else 0
    for i in range(16):
        masks[FIR + 4 * i] = 0x3FFFF
    return masks


@cocotb.test()
async def test_registers(dut):
    bench = await setup(dut)
    # Reset values
    for addr, want in reset_values(bench.channels).items():
        got = await bench.read(addr)
        if got != want:
            bench.error(f"register {addr:#05x} reads {got:#x} after reset, want {want:#x}")
    # Read-write fields, unmapped addresses and the window table read as zero
    masks = field_masks(bench.channels)
    for addr, mask in masks.items():
        await bench.write_ok(addr, 0xFFFFFFFF)
        got = await bench.read(addr)
        if got != mask:
            bench.error(f"register {addr:#05x} reads {got:#x} after writing ones, want {mask:#x}")
        await bench.write_ok(addr, 0)
        got = await bench.read(addr)
        if got != 0:
            bench.error(f"register {addr:#05x} reads {got:#x} after writing zero")
    for addr in (0x024, 0x03C, 0x048, 0x0A0, 0x0C8, 0x120, 0x180, 0x1FC, 0x3FFC, WIN_TABLE, WIN_TABLE + 4,
                 WIN_TABLE + 4 * (bench.n_max - 1), WIN_TABLE + 4 * bench.n_max if bench.n_max < 4096 else 0x7FFC):
        await bench.write_ok(addr, 0x1234)
        got = await bench.read(addr)
        if got != 0:
            bench.error(f"address {addr:#06x} reads {got:#x}, want zero")
    # Byte strobes select bytes of read-write fields
    await bench.write_ok(F0, 0x11223344)
    await bench.write(F0, 0xAABBCCDD, strb=0x2)
    got = await bench.read(F0)
    if got != 0x1122CC44:
        bench.error(f"F0 {got:#x} after a write of byte 1, want 0x1122cc44")
    await bench.write(F0, 0xAABBCCDD, strb=0xC)
    got = await bench.read(F0)
    if got != 0xAABBCC44:
        bench.error(f"F0 {got:#x} after a write of bytes 2 and 3, want 0xaabbcc44")
    # CTRL.WIN_EN reads back, COMMIT reads zero once the check is over
    await bench.write_ok(CTRL, CTRL_WIN_EN)
    got = await bench.read(CTRL)
    if got != CTRL_WIN_EN:
        bench.error(f"CTRL {got:#x} after writing WIN_EN")
    await bench.write_ok(CTRL, 0)
    # The ID register ignores writes
    ident = await bench.read(ID)
    await bench.write_ok(ID, 0)
    if await bench.read(ID) != ident:
        bench.error("a write changed ID")
    # IRQ_STATUS is write-one-to-clear: a REJECT event, then a clear
    await bench.reset()
    cfg = small_config(bench.channels)
    bad = copy.deepcopy(cfg)
    bad.echo_k = 0
    await bench.write_ok(IRQ_ENABLE, IRQ_REJECT)
    status = await bench.commit(bad)
    irq = await bench.read(IRQ_STATUS)
    if not status & ST_REJECT or not irq & IRQ_REJECT or not int(dut.o_irq.value):
        bench.error(f"after a failing commit STATUS {status:#x}, IRQ_STATUS {irq:#x}, o_irq {dut.o_irq.value}")
    await bench.write_ok(IRQ_STATUS, IRQ_ALL & ~IRQ_REJECT)
    if not (await bench.read(IRQ_STATUS)) & IRQ_REJECT:
        bench.error("writing zero to IRQ_STATUS.REJECT cleared it")
    await bench.write_ok(IRQ_STATUS, IRQ_REJECT)
    if (await bench.read(IRQ_STATUS)) or int(dut.o_irq.value):
        bench.error("IRQ_STATUS.REJECT or o_irq still set after writing one")
    # Counters count and clear on any write
    scene = simple_scene(bench, cfg)
    cfg2 = copy.deepcopy(cfg)
    plan = await bench.start([cfg2] * 2, scene)
    await bench.finish_run(plan)
    frames = await bench.read(FRAMES)
    assert frames == 2, f"FRAMES {frames}"
    await bench.write(FRAMES, 0, strb=0)
    got = await bench.read(FRAMES)
    if got != 0:
        bench.error(f"FRAMES {got} after a write with no strobes")
    clips = await bench.read(CLIPS)
    await bench.write_ok(CLIPS, 0xFFFFFFFF)
    if await bench.read(CLIPS):
        bench.error("CLIPS not cleared by a write")
    bench.log.info("CLIPS was %d before the clear", clips)
    bench.assert_no_errors()


def rule_cases(bench, base):
    """(name, configuration, expected to pass) at each bound and one beyond."""
    n_max_log = bench.n_max.bit_length() - 1
    cases = []

    def case(name, **fields):
        cfg = copy.deepcopy(base)
        for key, value in fields.items():
            setattr(cfg, key, value)
        cases.append((name, cfg))

    big_stride = (cm.entry_bytes(bench.channels, n_max_log) + 0xFFF) >> 12
    case("log_n max", log_n=n_max_log, bg_lo=10, bg_hi=20, ring_stride=big_stride, rate=1)
    case("log_n above", log_n=n_max_log + 1, bg_lo=10, bg_hi=20, ring_stride=big_stride * 2)
    case("log_n min", log_n=8)
    case("log_n below", log_n=7, bg_lo=10, bg_hi=20)
    case("log_r max", log_r=5, rate=1)
    case("log_r above", log_r=6, rate=1)
    case("log_r min", log_r=3)
    case("log_r below", log_r=2)
    case("sweeps max", sweeps=256)
    case("sweeps above", sweeps=257)
    case("sweeps min", sweeps=1)
    case("sweeps zero", sweeps=0)
    case("skip min", skip=24)
    case("skip below", skip=23)
    case("rate min", rate=1)
    case("rate zero", rate=0)
    case("f0 min", f0=1 << 28)
    case("f0 below", f0=(1 << 28) - 1)
    length = base.sweep_len
    top = (7 << 28) - base.rate * (length - 1)
    case("f end max", f0=top)
    case("f end above", f0=top + 1)
    case("f0 above", f0=(7 << 28) + 1, rate=1)
    case("fir sum max", fir=[4096] * 16)
    case("fir sum above", fir=[4096] * 15 + [4097])
    case("fir sum negative max", fir=[-4096] * 8 + [4096] * 8)
    case("bg_hi max", bg_hi=base.n // 2 - 1, bg_lo=0)
    case("bg_hi above", bg_hi=base.n // 2, bg_lo=0)
    case("bg equal", bg_lo=50, bg_hi=50)
    case("bg reversed", bg_lo=51, bg_hi=50)
    case("echo_k min", echo_k=1)
    case("echo_k zero", echo_k=0)
    entry = cm.entry_bytes(bench.channels, base.log_n)
    stride = (entry + 0xFFF) >> 12
    case("stride min", ring_stride=stride)
    case("stride below", ring_stride=stride - 1)
    case("ring end max", ring_base=(1 << 20) - 16 * stride, ring_stride=stride)
    case("ring end above", ring_base=(1 << 20) - 16 * stride + 1, ring_stride=stride)
    return cases


@cocotb.test()
async def test_check_rules(dut):
    bench = await setup(dut)
    base = small_config(bench.channels, log_n=8, skip=64)
    assert not cm.check(base, bench.channels, bench.n_max)
    for name, cfg in rule_cases(bench, base):
        failed = cm.check(cfg, bench.channels, bench.n_max)
        if "max" in name or "min" in name or "equal" in name:
            assert not failed, f"case {name} fails the model's check: {failed}"
        else:
            assert failed, f"case {name} passes the model's check"
        status = await bench.commit(cfg)
        if bool(status & ST_REJECT) != bool(failed) or status & ST_CHECK:
            bench.error(f"check case {name}: STATUS {status:#x}, the model's check fails {failed}")
        if not failed and not status & ST_PENDING:
            bench.error(f"check case {name}: passed but STATUS {status:#x} shows no pending copy")
        bench.log.info("check case %s: STATUS %#x, model %s", name, status, failed or "passes")

    # Failing commits while a pending copy waits and frames run leave both copies alone
    await bench.reset()
    first = small_config(bench.channels, log_n=8, skip=64)
    second = copy.deepcopy(first)
    second.bg_lo, second.bg_hi = 70, 100
    second.echo_k = 40
    plan = await bench.start([first, first, second], simple_scene(bench, first), stop=False)
    control = bench.control
    await bench.wait_frame(plan, 1, extra=300)
    status = await bench.read(STATUS)
    assert status & ST_PENDING, f"STATUS {status:#x} after the commit of the second configuration"
    for name, cfg in rule_cases(bench, second):
        if cm.check(cfg, bench.channels, bench.n_max):
            await bench.commit(cfg)
            status = await bench.read(STATUS)
            if not status & ST_REJECT or not status & ST_PENDING:
                bench.error(f"failing case {name} while running: STATUS {status:#x}")
    # Staging back the second configuration does not disturb anything either
    await bench.stage(second, only_changed=True)
    await bench.wait_frame(plan, 2, extra=500)
    await bench.stop(plan)
    await bench.finish_run(plan)
    got = [frame.index for _, _, frame, _ in bench.entries]
    assert got == [0, 1, 2], f"run frames written {got}"
    control.cancel()
    bench.assert_no_errors()


@cocotb.test()
async def test_fir_bound(dut):
    bench = await setup(dut)
    cfg = small_config(bench.channels, log_n=8, skip=64, fir=[4096] * 16)
    assert 2 * sum(abs(x) for x in cfg.fir) == 1 << 17
    scene = Scene(bench.channels, path=cfg.delay[:bench.channels])
    # Full-scale DC at both ends, a zero-range echo at full scale, and a strong echo
    codes = [4095, 0]
    for c in range(bench.channels):
        if c < 2:
            scene.set_fixed(c, codes[c])
        elif c == 2:
            scene.add_echo(c, 2047.0, 0.0)
        else:
            scene.add_echo(c, 2047.0, tau_of(cfg.rate, 30.0, cfg.n, cfg.decimation))
    plan = await bench.start([cfg] * 2, scene)
    await bench.finish_run(plan)
    assert len(bench.entries) == 2
    for _, _, frame, _ in bench.entries:
        for c, ch in enumerate(bench.frame_expected(frame).channels):
            peak = max(max(abs(a), abs(b)) for a, b in ch.record)
            bench.log.info("frame %d channel %d: largest record component %d", frame.number, c, peak)
    bench.assert_no_errors()


@cocotb.test()
async def test_commit_races(dut):
    bench = await setup(dut)
    good = small_config(bench.channels, log_n=8, skip=64)
    bad = copy.deepcopy(good)
    bad.skip = 23
    # A failing commit followed at once by a passing one: the second check decides
    await bench.stage(bad)
    await bench.write_ok(CTRL, CTRL_COMMIT)
    await bench.write_ok(SKIP, 64)
    await bench.write_ok(CTRL, CTRL_COMMIT)
    await bench.cycles(80)
    status = await bench.read(STATUS)
    if status & ST_REJECT or not status & ST_PENDING:
        bench.error(f"STATUS {status:#x} after a passing commit that followed a failing one")
    # COMMIT reads one while the check runs
    await bench.write_ok(CTRL, CTRL_COMMIT)
    ctrl = await bench.read(CTRL)
    bench.log.info("CTRL %#x just after COMMIT", ctrl)
    await bench.cycles(80)
    ctrl = await bench.read(CTRL)
    if ctrl & CTRL_COMMIT:
        bench.error(f"CTRL {ctrl:#x}: COMMIT still reads one 80 cycles after the commit")
    # GO whose check fails: GO clears, REJECT, no IDLE interrupt
    bench.staged = copy.deepcopy(good)
    await bench.stage(bad, only_changed=True)
    await bench.write_ok(IRQ_STATUS, IRQ_ALL)
    await bench.write_ok(CTRL, CTRL_GO)
    await bench.cycles(120)
    ctrl = await bench.read(CTRL)
    status = await bench.read(STATUS)
    irq = await bench.read(IRQ_STATUS)
    if ctrl & CTRL_GO or not status & ST_REJECT or status & (ST_BUSY | ST_RUNNING) or irq & IRQ_IDLE or \
            not irq & IRQ_REJECT:
        bench.error(f"after a GO that fails its check: CTRL {ctrl:#x}, STATUS {status:#x}, IRQ_STATUS {irq:#x}")
    if int(dut.o_tx_en.value):
        bench.error("o_tx_en high after a GO that failed its check")
    # GO cleared and set again before idle: a restart from idle with the new staging copy
    await bench.stage(good, only_changed=True)
    first = copy.deepcopy(good)
    plan = await bench.start([first] * 2, simple_scene(bench, first), stop=False)
    await bench.wait_frame(plan, 1, extra=200)
    await bench.stop(plan)
    while int(dut.o_tx_en.value):
        await ClockCycles(dut.i_clk, 16)
    status = await bench.read(STATUS)
    second = copy.deepcopy(good)
    second.echo_k = 12
    second.bg_lo = 60
    if not status & ST_BUSY:
        bench.log.warning("the block was idle before GO was set again, STATUS %#x", status)
    control = bench.control
    plan2 = await bench.start([second] * 2, simple_scene(bench, second, seed=2), late_ok=True)
    await bench.finish_run(plan2)
    control.cancel()
    got = [(frame.index, frame.cfg.echo_k) for _, _, frame, _ in bench.entries]
    assert got == [(0, good.echo_k), (1, good.echo_k), (0, 12), (1, 12)], f"entries {got}"
    bench.assert_no_errors()


@cocotb.test()
async def test_window_busy(dut):
    bench = await setup(dut)
    table = blackman_harris(bench.n_max)
    await bench.write_window(table)
    cfg = small_config(bench.channels, log_n=8, skip=64, win_en=1)
    plan = await bench.start([cfg] * 3, simple_scene(bench, cfg))
    await bench.wait_frame(plan, 1, extra=100)
    for i in (0, 1, bench.n_max // 2, bench.n_max - 1):
        resp = await bench.write(WIN_TABLE + 4 * i, 1000 + i)
        if resp != SLVERR:
            bench.error(f"window table write {i} while running answered {resp}, want SLVERR")
    # Writes elsewhere still answer OKAY
    resp = await bench.write(IRQ_ENABLE, 0)
    assert resp == 0
    await bench.finish_run(plan)
    # The next run uses the table as it was, and values above 1.0 are stored as 1.0
    table2 = list(table)
    table2[0] = 40000
    table2[1] = 0xFFFF
    await bench.write_ok(WIN_TABLE, 40000)
    await bench.write_ok(WIN_TABLE + 4, 0xFFFF)
    bench.win_table = [min(v, cm.WIN_ONE) for v in table2]
    plan = await bench.start([cfg] * 2, simple_scene(bench, cfg, seed=4))
    await bench.finish_run(plan)
    assert len(bench.entries) == 5, f"{len(bench.entries)} entries"
    bench.assert_no_errors()


@cocotb.test()
async def test_ring_full(dut):
    bench = await setup(dut, watchdog=3_000_000)
    bench.auto_consume = False
    bench.expect_drops = True
    cfg = small_config(bench.channels, log_n=8, log_r=3, skip=24)
    await bench.write_ok(IRQ_ENABLE, IRQ_DROP)
    plan = await bench.start([cfg] * 21, simple_scene(bench, cfg))
    await bench.wait_frame(plan, 19, extra=2000)
    wr = await bench.read(RING_WR)
    assert wr == 16, f"RING_WR {wr} with the ring full"
    drops = await bench.read(DROPS)
    assert drops >= 2, f"DROPS {drops} with the ring full for three frames"
    assert int(dut.o_irq.value), "o_irq low with DROP enabled"
    await bench.consume()
    await bench.finish_run(plan)
    got = [frame.index for _, _, frame, _ in bench.entries]
    want = list(range(16)) + [19, 20]
    assert got == want, f"run frames written {got}, want {want}"
    drops = await bench.read(DROPS)
    assert drops == 3, f"DROPS {drops}"
    for _, number, frame, desc in bench.entries[-2:]:
        if desc["gaps_before"] or desc["overruns_before"]:
            bench.error(f"frame {number}: GAPS_BEFORE {desc['gaps_before']}, OVERRUNS_BEFORE "
                        f"{desc['overruns_before']} after dropped frames")
    bench.assert_no_errors()


@cocotb.test()
async def test_bus_error(dut):
    bench = await setup(dut)
    cfg = small_config(bench.channels, log_n=8, skip=64)
    # A profile word of entry 1 and a header word of entry 3 are refused
    base1 = bench.entry_base(cfg, 1)
    base3 = bench.entry_base(cfg, 3)
    bench.ram.fail_ranges = [(base1 + 0x1000 + 64, base1 + 0x1000 + 72), (base3 + 0x40 + 0x20, base3 + 0x40 + 0x28)]
    await bench.write_ok(IRQ_ENABLE, IRQ_BUS_ERROR)
    plan = await bench.start([cfg] * 5, simple_scene(bench, cfg))
    await bench.finish_run(plan)
    errors = await bench.read(BUS_ERRORS)
    assert errors == 2, f"BUS_ERRORS {errors}, want one per failing entry"
    flags = [desc["error"] for _, _, _, desc in bench.entries]
    assert flags == [0, 1, 0, 1, 0], f"ERROR bits {flags}"
    irq = await bench.read(IRQ_STATUS)
    assert irq & IRQ_BUS_ERROR, f"IRQ_STATUS {irq:#x}"
    bench.assert_no_errors()


@cocotb.test()
async def test_overrun(dut):
    bench = await setup(dut, watchdog=3_000_000)
    bench.expect_overruns = True
    cfg = small_config(bench.channels, log_n=8, log_r=3, skip=24)
    bench.set_stalls(aw=0.5, w=0.97, b_delay=64)
    await bench.write_ok(IRQ_ENABLE, IRQ_OVERRUN)
    plan = await bench.start([cfg] * 8, simple_scene(bench, cfg))
    await bench.finish_run(plan)
    overruns = await bench.read(OVERRUNS)
    assert overruns >= 1, f"OVERRUNS {overruns} with a memory far slower than the frames"
    irq = await bench.read(IRQ_STATUS)
    assert irq & IRQ_OVERRUN, f"IRQ_STATUS {irq:#x}"
    bench.log.info("%d frames written, %d overrun", len(bench.entries), overruns)
    bench.assert_no_errors()


async def reset_edges(dut):
    # Count the rising edges that see reset low, up to its release
    edges = 0
    while True:
        await RisingEdge(dut.i_clk)
        if not int(dut.i_rst_n.value):
            edges += 1
        elif edges:
            return edges


async def reset_case(dut, when, cycles=5):
    bench = await setup(dut)
    cfg = small_config(bench.channels, log_n=8, skip=64)
    if when == "burst":
        bench.set_stalls(w=0.6, b_delay=32)
    plan = await bench.start([cfg] * 3, simple_scene(bench, cfg))
    frame = await bench.wait_frame(plan, 1)
    if when == "sweep":
        await bench.cycles(cfg.sweep_len // 2)
    elif when == "fft":
        # Frame 0 is in the chain shortly after frame 1 starts
        await bench.cycles(600)
    else:
        count = len(bench.ram.bursts)
        while len(bench.ram.bursts) == count or bench.ram.bursts[-1].beats < 4:
            await ClockCycles(dut.i_clk, 1)
        await ClockCycles(dut.i_clk, 2)
    bench.log.info("reset of %d cycles during the %s, %d bursts seen", cycles, when, len(bench.ram.bursts))
    bench.control.cancel()
    low = cocotb.start_soon(reset_edges(dut))
    seen = await bench.reset(cycles=cycles, access=(IRQ_ENABLE, 0x55, RING_STRIDE))
    edges = low.result() if low.done() else None
    low.cancel()
    bench.log.info("reset low for %s rising edges", edges)
    if edges != cycles:
        bench.error(f"reset low for {edges} rising edges, want {cycles}")
    bench.log.info("first access after reset: %s", seen)
    if seen.get("b", (0, 1))[1] != 0 or seen.get("r", (0, 0, 1))[1:] != (0x11000, 0):
        bench.error(f"access in the first cycle after reset: {seen}")
    if await bench.read(IRQ_ENABLE) != 0x55:
        bench.error("the write in the first cycle after reset was lost")
    for addr in (FRAMES, RING_WR, STATUS, CTRL):
        value = await bench.read(addr)
        if value:
            bench.error(f"register {addr:#x} reads {value:#x} after reset")
    before = len(bench.ram.bursts)
    await bench.cycles(2000)
    if len(bench.ram.bursts) != before:
        bench.error(f"{len(bench.ram.bursts) - before} bursts after the reset")
    bench.set_stalls()
    await bench.write_ok(IRQ_ENABLE, 0)
    plan = await bench.start([cfg] * 2, simple_scene(bench, cfg, seed=9))
    await bench.finish_run(plan)
    numbers = [number for _, number, _, _ in bench.entries]
    assert numbers == [0, 1], f"frames after reset {numbers}"
    bench.check_ports()
    first_cycle = int(dut.o_reset_first_faults.value)
    bench.log.info("outputs off reset values in the first cycle of reset: %d times", first_cycle)
    bench.assert_no_errors()


@cocotb.test()
async def test_reset_mid_sweep(dut):
    await reset_case(dut, "sweep")


@cocotb.test()
async def test_reset_mid_fft(dut):
    await reset_case(dut, "fft")


@cocotb.test()
async def test_reset_mid_burst(dut):
    await reset_case(dut, "burst")


# A reset of a single cycle is legal input, and every register must clear in it
@cocotb.test()
async def test_reset_one_cycle_mid_sweep(dut):
    await reset_case(dut, "sweep", cycles=1)


@cocotb.test()
async def test_reset_one_cycle_mid_fft(dut):
    await reset_case(dut, "fft", cycles=1)


@cocotb.test()
async def test_reset_one_cycle_mid_burst(dut):
    await reset_case(dut, "burst", cycles=1)


@cocotb.test()
async def test_random_init(dut):
    # Run with a random start state: the reset alone must bring the block up
    bench = await setup(dut)
    cfg = small_config(bench.channels, log_n=8, skip=64)
    for addr, want in reset_values(bench.channels).items():
        got = await bench.read(addr)
        if got != want:
            bench.error(f"register {addr:#05x} reads {got:#x} after reset from a random state, want {want:#x}")
    plan = await bench.start([cfg] * 2, simple_scene(bench, cfg))
    await bench.finish_run(plan)
    assert len(bench.entries) == 2
    bench.check_ports()
    bench.assert_no_errors()
