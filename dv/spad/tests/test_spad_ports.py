# SPAD histogram processor result port and register tests

import random

import cocotb
from cocotb.triggers import RisingEdge

import spad_model as sm
from spad_env import CHECK_CYCLES, Commit, Scene, finish, frames_until, next_frame_start, setup, small_config
from spad_scene import per_code_rate


def background_scene(channels):
    scene = Scene(channels, seed=3, background=per_code_rate(0.01))
    scene.add_return(0, 40, 2, 1.0)
    return scene


async def counts_of(bench, frames):
    return [(frame.number, sm.port_frame(frame.cfg, frame.strobes, bench.frame_results(frame), frame.stray_from,
                                         bench.channels)) for frame in frames]


def summary(counts):
    return {name: getattr(counts, name) for name in ("accepted", "missed", "late", "extra", "stray", "out_of_gate")}


@cocotb.test()
async def test_port_rows(dut):
    bench = await setup(dut, 400000, background_scene, latency=(1, 63))
    cfg = small_config(bench.channels, steps=[(8, 12), (16, 12)])
    S = cfg.total_shots
    fe = bench.frontend
    channels = bench.channels
    fe.plan(0, latency=1, extra=0)
    fe.plan(1, latency=cfg.shot_period)
    fe.plan(2, latency=10)
    fe.plan(3, latency=0, extra=20)
    fe.plan(4, miss=True)
    fe.plan(5, latency=5, tag=9)
    fe.plan(6, latency=3, more=[(7, 5)])
    edge = [7, 8, 63, 64] + [20] * 12
    fe.plan(7, latency=4, codes=((1 << channels) - 1, edge[:channels]))
    fe.plan(8, latency=4, codes=(0, [4095] * channels))
    fe.plan(9, latency=5, extra=20)
    twelve = [15, 16, 63, 64] + [20] * 12
    fe.plan(12, latency=4, codes=((1 << channels) - 1, twelve[:channels]))
    fe.plan(S - 1, latency=cfg.shot_period)
    fe.plan(S, latency=2)
    fe.plan(2 * S - 1, latency=3, more=[(cfg.shot_period + 10, 1), (cfg.shot_period + 30, 2)])
    fe.plan(2 * S, latency=2, extra=0)

    # Strays while idle, before GO
    for k in range(3):
        bench.inject(bench.n + 20 + 7 * k, k, 1, [30] * channels)
    await bench.cycles(60)
    await bench.start(cfg)
    await bench.run_frames(3)
    await bench.stop()
    last = bench.frames[-1].window_end
    for k in range(2):
        bench.inject(bench.n + 10 + 5 * k, k, 0)
    await bench.cycles(40)
    assert bench.n > last
    await finish(bench)
    counts = await counts_of(bench, bench.frames[:2])
    for number, frame_counts in counts:
        bench.log.info("frame %d: %s", number, summary(frame_counts))
    first = counts[0][1]
    assert (first.stray, first.late, first.extra, first.out_of_gate, first.missed) == (4, 3, 1, 4, 2), summary(first)
    assert (await bench.read(sm.IRQ_STATUS)) & sm.IRQ_PORT


@cocotb.test()
async def test_window_edges(dut):
    # Every answer in the first or the last cycle of its window, across back-to-back frames
    bench = await setup(dut, 400000, background_scene)
    cfg = small_config(bench.channels, steps=[(0, 48)])
    bench.frontend.latency = lambda shot, strobe: cfg.shot_period if shot % 2 else 1
    await bench.start(cfg)
    done = await bench.run_frames(3)
    for frame, _, _, counts in done:
        assert counts.accepted == cfg.total_shots and not (counts.late or counts.missed or counts.extra), summary(counts)
    await finish(bench)


@cocotb.test()
async def test_late_frontend(dut):
    # SR2: a front end that answers one window late throughout: every result LATE, every shot MISSED
    bench = await setup(dut, 400000, background_scene)
    cfg = small_config(bench.channels, steps=[(0, 16), (16, 16)])
    bench.frontend.latency = lambda shot, strobe: cfg.shot_period + 1 + shot % 40
    await bench.start(cfg)
    done = await bench.run_frames(2)
    for frame, _, products, counts in done:
        assert counts.accepted == 0 and counts.missed == cfg.total_shots, summary(counts)
        assert counts.late >= cfg.total_shots - 1, summary(counts)
        for chan in products:
            assert chan.observed == 0 and chan.bg_empty and not chan.echoes
    await finish(bench)


@cocotb.test()
async def test_late_at_boundary(dut):
    # SR2: late answers around a step change and around a frame boundary
    bench = await setup(dut, 400000, background_scene, latency=(1, 30))
    cfg = small_config(bench.channels, steps=[(0, 24), (24, 24)])
    S = cfg.total_shots
    for shot in list(range(22, 27)) + list(range(S - 3, S + 3)):
        bench.frontend.plan(shot, latency=cfg.shot_period + 4)
    await bench.start(cfg)
    done = await bench.run_frames(3)
    first, second = done[0][3], done[1][3]
    bench.log.info("frame 0 %s, frame 1 %s", summary(first), summary(second))
    assert (first.missed, first.late) == (8, 7), summary(first)
    assert (second.missed, second.late) == (3, 4), summary(second)
    await finish(bench)


@cocotb.test()
async def test_code_edges(dut):
    # Codes at delay - 1, delay, RANGE_END - 1 and RANGE_END for every step and every BIN_SHIFT
    bench = await setup(dut, 600000, background_scene, latency=(1, 60))
    channels = bench.channels
    rng = random.Random(5)

    def edges(shot, strobe):
        cycle, tag, delay, range_end = strobe
        pick = [max(delay - 1, 0), delay, range_end - 1, range_end]
        codes = [pick[(c + shot) % 4] for c in range(channels)]
        if shot % 5 == 0:
            codes = [rng.randrange(4096) for _ in range(channels)]
        return [sm.Result(cycle + 1 + shot % 50, tag, rng.getrandbits(channels) | 1, codes)]

    bench.frontend.answer_hook = edges
    steps = [(0, 8), (8, 8), (56, 8)]
    configs = [small_config(bench.channels, range_end=64, bin_shift=shift, steps=steps, width=2,
                            bg_lo=40 >> shift, bg_hi=(64 >> shift) - 1) for shift in range(4)]
    configs.append(small_config(bench.channels, range_end=4096, steps=[(0, 8), (4088, 8)], width=2,
                                bg_lo=4000, bg_hi=4095))
    await bench.start(configs[0])
    for index, cfg in enumerate(configs):
        if index:
            await next_frame_start(bench)
            await bench.commit(cfg)
        frame, _, _, counts = await frames_until(bench, lambda frame, used, cfg=cfg: used == cfg)
        bench.log.info("BIN_SHIFT %d, RANGE_END %d: %s", cfg.bin_shift, cfg.range_end, summary(counts))
        assert counts.out_of_gate > 0
    await finish(bench)
    irq = await bench.read(sm.IRQ_STATUS)
    assert not irq & sm.IRQ_PORT, f"IRQ_STATUS {irq:#x}: PORT set by out-of-gate codes alone"


@cocotb.test()
async def test_strays_idle(dut):
    bench = await setup(dut, 300000, background_scene, clear=False)
    channels = bench.channels
    # Results during the clearing after reset, while idle, and after a stop
    for k in range(4):
        bench.inject(bench.n + 5 + 11 * k, k, 1, [3] * channels)
    await bench.wait_clearing()
    await bench.write(sm.IRQ_ENABLE, sm.IRQ_PORT)
    for k in range(3):
        bench.inject(bench.n + 5 + 9 * k, k, 0)
    await bench.cycles(60)
    assert bench.irq_rises, "o_irq never rose with PORT enabled"
    seen = await bench.read(sm.STRAY)
    assert seen == 7, f"STRAY {seen} after seven results while idle"
    await bench.start(small_config(bench.channels, steps=[(0, 16)]))
    await bench.run_frames(2)
    await bench.stop()
    for k in range(5):
        bench.inject(bench.n + 5 + 3 * k, k, 0)
    await bench.cycles(40)
    await finish(bench)
    await bench.write(sm.STRAY, 0x1234)
    assert await bench.read(sm.STRAY) == 0


async def hold_monitor(bench):
    # BVALID, BRESP, RVALID and RDATA hold while their ready is low, and no read is taken meanwhile
    dut = bench.dut
    last = None
    while True:
        await RisingEdge(dut.i_clk)
        seen = {name: int(getattr(dut, f"s_axil_{name}").value)
                for name in ("bvalid", "bready", "rvalid", "rready", "arvalid", "arready")}
        seen["bresp"] = int(dut.s_axil_bresp.value) if seen["bvalid"] else None
        seen["rdata"] = int(dut.s_axil_rdata.value) if seen["rvalid"] else None
        if last is not None:
            if last["bvalid"] and not last["bready"] and (not seen["bvalid"] or seen["bresp"] != last["bresp"]):
                bench.error(f"write response not held at cycle {bench.n - 1}")
            if last["rvalid"] and not last["rready"] and (not seen["rvalid"] or seen["rdata"] != last["rdata"]):
                bench.error(f"read data not held at cycle {bench.n - 1}")
        if seen["rvalid"] and not seen["rready"] and seen["arvalid"] and seen["arready"]:
            bench.error(f"read taken at cycle {bench.n - 1} while a read response waits")
        last = seen


@cocotb.test()
async def test_strays_restart(dut):
    # A frame started from idle by GO counts the strays of its boundary cycle and its first strobe cycle only
    bench = await setup(dut, 300000, background_scene)
    cfg = small_config(bench.channels, steps=[(0, 16)])
    await bench.start(cfg)
    await bench.run_frames(1)
    await bench.stop()
    await bench.check_new_entries()
    start = bench.n + 2
    for cycle in range(start, start + 160):
        bench.inject(cycle, 15, 1, [9] * bench.channels)
    await bench.start(cfg.copy(width=2))
    frame = await next_frame_start(bench)
    first = frame.strobes[0][0]
    assert start + 2 < first < start + 150, f"first strobe at {first}, results from {start}"
    done = await bench.run_frames(1)
    counts = done[0][3]
    assert done[0][0].number == frame.number and counts.stray == 2, f"frame {frame.number}: {summary(counts)}"
    await finish(bench)


@cocotb.test()
async def test_registers(dut):
    bench = await setup(dut, 200000, background_scene, clear=False)
    pauses = random.Random(7)
    for channel in (bench.axil.write_if.b_channel, bench.axil.read_if.r_channel):
        channel.set_pause_generator(iter(lambda: pauses.random() < 0.3, None))
    cocotb.start_soon(hold_monitor(bench))
    channels = bench.channels
    regs = sm.reset_registers(channels)
    status = await bench.read(sm.STATUS)
    assert status == sm.ST_CLEARING, f"STATUS {status:#x} right after reset"
    for offset, want in sorted(regs.items()):
        if offset == sm.STATUS:
            continue
        seen = await bench.read(offset)
        assert seen == want, f"register {offset:#05x} reads {seen:#x} after reset, want {want:#x}"
    for offset in (0x030, 0x03C, 0x048, 0x07C, 0x09C, 0x0BC, 0x0C8, 0x0FC, 0x200, 0x400, 0xFFC):
        await bench.write(offset, 0xFFFFFFFF)
        assert await bench.read(offset) == 0, f"unmapped {offset:#05x} does not read zero"
    await bench.wait_clearing()

    # Read-write fields and their masks
    masks = {sm.SHOT_PERIOD: 0xFFFF, sm.RANGE: 0x71FFF, sm.STEPS: 0x7F, sm.WIN: 0x0FFF0FFF, sm.DETECT: 0x1F00FF,
             sm.RING_BASE: 0xFFFFF000, sm.RING_STRIDE: 0xFFFFF000, sm.RING_RD: 0x1F, sm.IRQ_ENABLE: 0x7F,
             sm.STEP_BASE: 0xFFFF0FFF, sm.STEP_BASE + 4 * 63: 0xFFFF0FFF}
    for offset, mask in masks.items():
        for value in (0xFFFFFFFF, 0x5A5A5A5A, 0):
            await bench.write(offset, value)
            seen = await bench.read(offset)
            assert seen == value & mask, f"{offset:#05x} written {value:#x} reads {seen:#x}, want {value & mask:#x}"
        await bench.write(offset, regs[offset])
    await bench.write(sm.IRQ_ENABLE, 0)
    # Read-only registers
    for offset in (sm.ID, sm.STATUS, sm.RING_WR):
        before = await bench.read(offset)
        await bench.write(offset, 0xFFFFFFFF)
        assert await bench.read(offset) == before, f"read-only {offset:#05x} changed by a write"
    # CTRL.RAW is staged, COMMIT reads back as the check state
    await bench.write(sm.CTRL, sm.CTRL_RAW)
    assert await bench.read(sm.CTRL) == sm.CTRL_RAW
    await bench.write(sm.CTRL, 0)
    # Byte strobes
    resp = await bench.axil.write(sm.WIN + 2, bytes([0x12]))
    assert int(resp.resp) == 0
    assert await bench.read(sm.WIN) == (3840 | (0xF12 << 16)), "byte write of WIN"
    resp = await bench.axil.write(sm.STEP_BASE + 4 * 5 + 3, bytes([0x81]))
    assert await bench.read(sm.STEP_BASE + 4 * 5) == 0x81000000, "byte write of STEP[5]"
    await bench.write(sm.WIN, regs[sm.WIN])
    await bench.write(sm.STEP_BASE + 4 * 5, 0)

    # Interrupt status: set, write zero, write one, o_irq follows the enable
    await bench.write(sm.SHOT_PERIOD, 10)
    await bench.write(sm.CTRL, sm.CTRL_COMMIT)
    await bench.wait_check()
    assert (await bench.read(sm.IRQ_STATUS)) == sm.IRQ_REJECT
    assert not int(dut.o_irq.value)
    await bench.write(sm.IRQ_ENABLE, sm.IRQ_FRAME)
    await bench.cycles(2)
    assert not int(dut.o_irq.value)
    await bench.write(sm.IRQ_ENABLE, sm.IRQ_REJECT)
    await bench.cycles(2)
    assert int(dut.o_irq.value), "o_irq low with REJECT pending and enabled"
    await bench.write(sm.IRQ_STATUS, 0)
    assert (await bench.read(sm.IRQ_STATUS)) == sm.IRQ_REJECT, "writing zero cleared IRQ_STATUS"
    await bench.write(sm.IRQ_STATUS, sm.IRQ_REJECT)
    assert (await bench.read(sm.IRQ_STATUS)) == 0
    await bench.cycles(2)
    assert not int(dut.o_irq.value)
    await bench.write(sm.SHOT_PERIOD, 600)
    bench.staged_regs = dict(sm.config_registers(sm.SpadConfig()))

    # Counters clear on any write
    for k in range(5):
        bench.inject(bench.n + 4 + 3 * k, k, 0)
    await bench.cycles(30)
    assert await bench.read(sm.STRAY) == 5
    await bench.write(sm.STRAY, 0)
    assert await bench.read(sm.STRAY) == 0
    for k in range(3):
        bench.inject(bench.n + 4 + 3 * k, k, 0)
    await bench.cycles(30)
    assert await bench.read(sm.STRAY) == 3
    resp = await bench.axil.write(sm.STRAY + 1, bytes([0]))
    assert int(resp.resp) == 0
    assert await bench.read(sm.STRAY) == 0, "a one-byte write of zero did not clear STRAY"
    await bench.write(sm.IRQ_STATUS, sm.IRQ_ALL)
    bench.assert_no_errors()


async def check_outcome(bench, cfg):
    # Commit cfg while idle and return the STATUS after its check, and the check time
    lo = bench.n
    passes = await bench.commit(cfg)
    status = await bench.wait_check()
    return passes, status, bench.n - lo


@cocotb.test()
async def test_check_rules(dut):
    bench = await setup(dut, 300000, background_scene)
    channels = bench.channels
    good = small_config(channels, range_end=256, bin_shift=2, bg_lo=10, bg_hi=60, width=4, steps=[(0, 10), (32, 5)])
    cases = [("good", good)]
    for name, change in [("steps 0", dict(steps=0)), ("steps 65", dict(steps=65)), ("period 63", dict(shot_period=63)),
                         ("period 64", dict(shot_period=64)), ("shift 4", dict(bin_shift=4)),
                         ("range 0", dict(range_end=0)), ("range 4097", dict(range_end=4097)),
                         ("range 258", dict(range_end=258)), ("width 0", dict(width=0)),
                         ("width 17", dict(width=17)), ("width NB", dict(width=16, range_end=64, bg_hi=15)),
                         ("width NB-1", dict(width=15, range_end=64, bg_hi=15)),
                         ("width over NB", dict(width=16, range_end=60, bg_hi=14)),
                         ("echo_k 15", dict(echo_k=15)), ("echo_k 16", dict(echo_k=16)),
                         ("echo_k 0", dict(echo_k=0)),
                         ("bg_hi NB", dict(bg_hi=64)), ("bg_hi NB-1", dict(bg_hi=63)), ("bg_lo above", dict(bg_lo=61)),
                         ("stride small", dict(ring_stride=sm.entry_bytes(channels) - 0x1000)),
                         ("ring top", dict(ring_base=(1 << 32) - 16 * sm.entry_bytes(channels))),
                         ("ring over", dict(ring_base=(1 << 32) - 16 * sm.entry_bytes(channels) + 0x1000)),
                         ("range 4096 shift 3", dict(range_end=4096, bin_shift=3, bg_hi=511))]:
        cases.append((name, good.copy(**change)))
    cfg = good.copy()
    cfg.delays[1] = 130
    cases.append(("delay not a multiple", cfg))
    cfg = good.copy()
    cfg.delays[1] = 256
    cases.append(("delay at range end", cfg))
    cfg = good.copy()
    cfg.delays[1] = 256
    cfg.shots[1] = 0
    cases.append(("delay of an empty entry", cfg))
    cfg = good.copy()
    cfg.delays[2] = 4095
    cfg.shots[2] = 7
    cases.append(("entry beyond STEPS", cfg))
    cfg = good.copy(steps=64)
    cfg.shots = [1023] * 64
    cases.append(("S 65472", cfg))
    cfg = good.copy(steps=64)
    cfg.shots = [1024] * 64
    cases.append(("S 65536", cfg))
    cfg = good.copy(steps=1)
    cfg.shots[0] = 0
    cases.append(("S 0", cfg))
    cfg = good.copy(bg_lo=0, bg_hi=31)
    cfg.delays[:2] = [128, 160]
    cases.append(("window below the lowest gate", cfg))
    cfg = good.copy(bg_lo=0, bg_hi=32)
    cfg.delays[:2] = [128, 160]
    cases.append(("window at the lowest gate", cfg))

    slowest = 0
    for name, cfg in cases:
        await bench.write(sm.IRQ_STATUS, sm.IRQ_ALL)
        before = await bench.read(sm.STATUS)
        passes, status, _ = await check_outcome(bench, cfg)
        slowest = max(slowest, bench.check_done - bench.commits[-1].lo)
        rejected = bool(status & sm.ST_REJECT)
        irq = await bench.read(sm.IRQ_STATUS)
        bench.log.info("%-30s model %s, STATUS %#x, IRQ_STATUS %#x, %d cycles", name,
                       "passes" if passes else "rejects", status, irq, bench.check_done - bench.commits[-1].lo)
        assert rejected == (not passes), f"{name}: the check {'rejected' if rejected else 'passed'} it"
        assert bool(irq & sm.IRQ_REJECT) == (not passes), f"{name}: IRQ_STATUS {irq:#x}"
        if passes:
            assert status & sm.ST_PENDING, f"{name}: no pending copy after a passing check"
        else:
            assert (status & sm.ST_PENDING) == (before & sm.ST_PENDING), f"{name}: a rejected check changed PENDING"
    # The polling read adds up to one read's latency to the measured time
    assert slowest <= CHECK_CYCLES + 16, f"a check took {slowest} cycles from the write"

    # GO with a failing configuration: GO clears, REJECT, no IDLE
    await bench.write(sm.IRQ_STATUS, sm.IRQ_ALL)
    bad = small_config(channels, shot_period=40)
    await bench.start(bad)
    await bench.wait_check()
    await bench.cycles(200)
    ctrl = await bench.read(sm.CTRL)
    status = await bench.read(sm.STATUS)
    irq = await bench.read(sm.IRQ_STATUS)
    assert not ctrl & sm.CTRL_GO and status & sm.ST_REJECT, f"CTRL {ctrl:#x}, STATUS {status:#x} after a failing GO"
    assert not irq & sm.IRQ_IDLE and irq & sm.IRQ_REJECT, f"IRQ_STATUS {irq:#x} after a failing GO"
    assert not bench.strobes, "a strobe after a failing GO"
    await bench.start(small_config(channels, steps=[(0, 16)]))
    await bench.run_frames(1)
    await finish(bench)


async def calibrate(bench):
    # Cycles from valid to the write taking effect, for hand-timed writes
    start = bench.n + 4
    seen = await bench.access_at(start, sm.IRQ_ENABLE, 0, None)
    latency = max(seen["aw_done"], seen["w_done"]) - start
    bench.log.info("register writes take effect %d cycles after valid", latency)
    return latency


async def write_at(bench, cycle, offset, value, latency, cfg=None):
    seen = await bench.access_at(cycle - latency, offset, value, None)
    took = max(seen["aw_done"], seen["w_done"])
    assert seen["b"] == 0
    if cfg is not None:
        bench.commits.append(Commit(took, took, cfg.copy(), not sm.check_config(cfg, bench.channels)))
    return took


@cocotb.test()
async def test_commit_races(dut):
    bench = await setup(dut, 900000, background_scene)
    base = small_config(bench.channels, steps=[(0, 48)], width=4)
    frame_cycles = base.frame_cycles
    latency = await calibrate(bench)
    await bench.start(base)

    # A COMMIT while a check runs: the later snapshot wins
    current = await next_frame_start(bench)
    a = base.copy(width=2)
    b = base.copy(width=8)
    await bench.commit(a)
    await bench.commit(b)
    frame, used, _, _ = await frames_until(bench, lambda frame, used: frame.number == current.number + 1)
    assert used == b, f"frame {frame.number} ran W {used.width}, want the later snapshot (W 8)"

    # A COMMIT while a pending copy waits: the new one replaces it
    await next_frame_start(bench)
    c = base.copy(width=3)
    d = base.copy(width=5)
    await bench.commit(c)
    assert (await bench.wait_check()) & sm.ST_PENDING
    await bench.commit(d)
    target = bench.frames[-1].number + 1
    frame, used, _, _ = await frames_until(bench, lambda frame, used: frame.number == target)
    assert used == d, f"frame {target} ran W {used.width}, want the replacing copy (W 5)"

    # A staged write and a COMMIT in the cycle of a frame boundary
    for case in ("staged", "commit", "commit_idle"):
        for attempt in range(3):
            current = await next_frame_start(bench)
            pending = base.copy(width=6 + attempt)
            if case != "commit_idle":
                await bench.commit(pending)
                assert (await bench.wait_check()) & sm.ST_PENDING
            else:
                assert len(current.candidates) == 1, "the active configuration is not known"
                pending = current.cfg
            later = base.copy(width=12 + attempt)
            boundary = current.strobes[0][0] + frame_cycles - 1
            if case == "staged":
                await bench.write_config(later.copy(width=pending.width))
                value = later.echo_k | (later.width << 16)
                took = await write_at(bench, boundary, sm.DETECT, value, latency)
                bench.staged_regs[sm.DETECT] = value
                bench.staged = later.copy()
            else:
                await bench.write_config(later)
                took = await write_at(bench, boundary, sm.CTRL, bench.ctrl_value(commit=True), latency, later)
            bench.log.info("%s written in cycle %d, boundary in cycle %d", case, took, boundary)
            number = current.number + 1
            frame, used, _, _ = await frames_until(bench, lambda frame, used: frame.number == number)
            if took != boundary:
                continue
            assert used == pending, f"{case}: the boundary applied W {used.width}, want the pending W {pending.width}"
            if case != "staged":
                frame, used, _, _ = await frames_until(bench, lambda frame, used: frame.number == number + 1)
                assert used == later, f"{case}: the next boundary applied W {used.width}, want W {later.width}"
            else:
                assert (await bench.read(sm.DETECT)) >> 16 == later.width
            break
        else:
            raise AssertionError(f"{case}: no write landed in a boundary cycle")

    # A step table write while a check runs waits for the check, and the check sees the table as committed
    current = await next_frame_start(bench)
    committed = base.copy(width=4)
    committed.shots[0] = 40
    await bench.commit(committed)
    changed = committed.copy()
    changed.shots[0] = 32
    issued = bench.n
    await bench.write(sm.STEP_BASE, changed.delays[0] | (changed.shots[0] << 16))
    bench.staged_regs[sm.STEP_BASE] = changed.delays[0] | (changed.shots[0] << 16)
    bench.staged = changed.copy()
    bench.log.info("step write during the check answered after %d cycles", bench.n - issued)
    assert bench.n - issued <= 80 + 16, f"step write held {bench.n - issued} cycles"
    frame, used, _, _ = await frames_until(bench, lambda frame, used: frame.number == current.number + 1)
    assert used == committed, f"frame {frame.number} ran {used.total_shots} shots, want the committed 40"
    await finish(bench)


@cocotb.test()
async def test_same_cycle(dut):
    # A counter write, an IRQ_STATUS clear and a read in the cycle of an event
    bench = await setup(dut, 400000, background_scene)
    latency = await calibrate(bench)

    # Read and write of one address in one cycle: the read returns the old value
    await bench.write(sm.IRQ_ENABLE, 0x11)
    seen = await bench.access_at(bench.n + 4, sm.IRQ_ENABLE, 0x22, sm.IRQ_ENABLE)
    bench.log.info("same-cycle access %s", seen)
    if seen["ar_done"] == max(seen["aw_done"], seen["w_done"]):
        assert seen["r"][0] == 0x11, f"read in the cycle of the write returned {seen['r'][0]:#x}"
    assert await bench.read(sm.IRQ_ENABLE) == 0x22
    await bench.write(sm.IRQ_ENABLE, 0)

    # Every shot misses. A counter write or an IRQ_STATUS clear swept across the cycles after a window end
    # finds the event once: the value reads one up to the cycle the event lands in, zero after it.
    bench.frontend.answer_hook = lambda shot, strobe: []
    cfg = small_config(bench.channels, steps=[(0, 48)], shot_period=200)
    await bench.start(cfg)
    await next_frame_start(bench)
    for offset, name in ((sm.MISSED, "counter"), (sm.IRQ_STATUS, "irq")):
        readings = {}
        for delta in range(-2, 10):
            strobe = bench.strobes[-1][0]
            window_end = strobe + cfg.shot_period
            value = 0xFFFFFFFF if name == "counter" else sm.IRQ_PORT
            took = await write_at(bench, window_end + delta, offset, value, latency)
            await bench.cycles(16)
            seen = await bench.read(offset)
            readings[took - window_end] = int(bool(seen & sm.IRQ_PORT)) if name == "irq" else seen
            await bench.wait_until(window_end + cfg.shot_period - 40)
        bench.log.info("%s read after a write at each offset from the window end: %s", name, readings)
        values = [readings[key] for key in sorted(readings)]
        assert set(values) <= {0, 1}, f"{name}: readings {readings}"
        assert values == sorted(values, reverse=True) and values[0] == 1 and values[-1] == 0, (
            f"{name}: the event was lost or counted twice: {readings}")
        landing = max(key for key in readings if readings[key])
        assert 0 <= landing <= 8, f"{name}: the miss lands {landing} cycles after its window end"
    await bench.stop()
    await bench.write(sm.MISSED, 0)
    bench.assert_no_errors()


@cocotb.test()
async def test_go_toggle(dut):
    # GO cleared and set again before idle: the block restarts from idle with the new staging copy
    bench = await setup(dut, 400000, background_scene)
    cfg = small_config(bench.channels, steps=[(0, 24)])
    await bench.start(cfg)
    await next_frame_start(bench)
    frame = await next_frame_start(bench)
    while len(frame.strobes) < 6:
        await bench.cycles(16)
    bench.go = 0
    await bench.write(sm.CTRL, bench.ctrl_value())
    second = cfg.copy(width=2, steps=2, delays=[0, 16] + [0] * 62, shots=[12, 12] + [0] * 62)
    await bench.start(second, deferred=True)
    # The staging copy is taken when the block is idle, so a later staged change still counts
    third = second.copy(width=6, echo_k=40)
    await bench.write_config(third)
    assert len(bench.frames) == frame.number + 1 and not frame.complete, "the old frame ended before the restaging"
    bench.runs[-1].cfg = third.copy()
    following = await next_frame_start(bench)
    assert following.first_of_run and following.cfg == third, "the restart did not use the staging copy at idle"
    assert following.strobes[0][0] >= frame.window_end, "the new run started before the old frame ended"
    await bench.run_frames(3)
    await finish(bench)


# Shots at the end of a frame that answer in the last cycles of their windows
END_SHOTS = 4


@cocotb.test()
async def test_frame_end_results(dut):
    bench = await setup(dut, 300000, background_scene)
    channels = bench.channels
    first = small_config(channels, steps=[(0, 24), (16, 24)])
    second = small_config(channels, shot_period=97, range_end=256, bin_shift=2, steps=[(0, 16), (128, 16)])
    frames_each = 4
    marked = {}

    def end_answers(shot, strobe):
        # Answer the last shots with every channel hit, the very last 0, 1 or 2 cycles before its window ends
        frame = bench.frames[-1]
        cfg = frame.cfg
        left = cfg.total_shots - len(frame.strobes)
        if left >= END_SHOTS:
            return None
        cycle, tag, delay, range_end = strobe
        early = frame.number % 3 if frame.number % frames_each != frames_each - 1 else 0
        latency = cfg.shot_period - (early if left == 0 else 0)
        codes = [range_end - ((1 + channel) << cfg.bin_shift) for channel in range(channels)]
        result = sm.Result(cycle + latency, tag, (1 << channels) - 1, codes)
        marked.setdefault(frame.number, []).append((result, cycle + latency))
        return [result]

    bench.frontend.answer_hook = end_answers
    await bench.start(first)
    while len(bench.frames) < frames_each:
        await bench.check_new_entries()
        await bench.cycles(256)
    await bench.commit(second)
    while len(bench.frames) < 2 * frames_each:
        await bench.check_new_entries()
        await bench.cycles(256)
    await finish(bench)

    for frame in bench.frames:
        assert frame.checked, f"frame {frame.number} has no entry"
        cfg = frame.cfg
        want_cfg = first if frame.number < frames_each else second
        assert cfg == want_cfg, f"frame {frame.number} ran another configuration"
        ends = marked[frame.number]
        assert len(ends) == END_SHOTS
        for result, planned in ends:
            assert result.cycle == planned, f"frame {frame.number}: result moved from cycle {planned} to {result.cycle}"
        last = ends[-1][0].cycle
        following = bench.frames[frame.number + 1].strobes[0][0] if frame.number + 1 < len(bench.frames) else None
        bench.log.info("frame %d: last result in cycle %d, %d before the end of the last window (cycle %d), %s",
                       frame.number, last, frame.window_end - last, frame.window_end,
                       "no frame follows" if following is None else f"next first strobe in cycle {following}")

        # The last shots' photons count in this frame's entry and in no other frame
        own = bench.frame_results(frame)
        mine = [result for result, _ in ends]
        assert all(any(result is seen for seen in own) for result in mine), (
            f"frame {frame.number}: end results outside its span")
        if following is not None:
            later = bench.frame_results(bench.frames[frame.number + 1])
            assert not any(result is seen for result in mine for seen in later), (
                f"frame {frame.number}: end results in the span of frame {frame.number + 1}")
        counts = sm.port_frame(cfg, frame.strobes, own, frame.stray_from, channels)
        others = [seen for seen in own if all(seen is not result for result in mine)]
        rest = sm.port_frame(cfg, frame.strobes, others, frame.stray_from, channels)
        assert counts.accepted == cfg.total_shots and not (counts.missed or counts.late or counts.extra), (
            summary(counts))
        assert rest.missed == END_SHOTS
        for channel in range(channels):
            gained = [a - b for a, b in zip(counts.hist[channel], rest.hist[channel])]
            want = [0] * cfg.nb
            want[cfg.nb - 1 - channel] = END_SHOTS
            assert gained == want, f"frame {frame.number} channel {channel}: the end shots add {gained}"
    landed = {marked[frame.number][-1][0].cycle - frame.window_end for frame in bench.frames}
    assert landed == {0, -1, -2}, f"last results landed {sorted(landed)} cycles from the end of the last window"
