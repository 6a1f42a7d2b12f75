# Bichir-LRP tests for cover points that the other tests leave out

import random

import cocotb

import blr_model as model
import test_top as top
from blr_env import (
    BUS_ERRORS, CTRL, CTRL_COMMIT, FRAMES, IRQ_BUS_ERROR, IRQ_STATUS, NUM_BEAMS, OVERRUNS, RING_WR, STATUS,
    PeriodicScene, small_config,
)

# Registers that every reset returns to zero
ZERO_AFTER_RESET = (CTRL, STATUS, FRAMES, OVERRUNS, BUS_ERRORS, IRQ_STATUS, RING_WR)


def refuse_once(bench, address):
    """Answer the first write to one address with SLVERR, later ones normally."""
    write = bench.ram._write
    refused = []

    async def refusing_write(where, data):
        if where == address and not refused:
            refused.append(where)
            raise ValueError(f"write to {where:#x} refused")
        await write(where, data)

    bench.ram._write = refusing_write
    return refused


def check_refused_entry(bench, run, index):
    """Entry whose invalidating descriptor was refused: every word as the
    model gives it with ERROR set in the final descriptor."""
    base, raw = bench.read_entry(run.cfg, index)
    words = {offset: int.from_bytes(raw[offset:offset + 8], "little") for offset in range(0, len(raw), 8)}
    desc = model.decode_descriptor(words[0], words[8])
    assert desc["valid"] == 1, f"entry {index}: final descriptor not VALID"
    assert desc["error"] == 1, f"entry {index}: ERROR clear after a refused descriptor write"
    frame_num = desc["frame_num"]
    rel = frame_num - run.first_frame
    record, *_ = bench.expected_record(run.cfg, run.frame_start(rel), frame_num, error=True)
    diffs = [offset for offset, want in record.items() if words.get(offset) != want]
    assert not diffs, f"entry {index} differs from the model in {len(diffs)} words, first +{diffs[0]:#x}"
    bench.frames_checked.append((frame_num, index, run.cfg))
    bench.log.info("entry %d frame %d matches the model with ERROR set", index, frame_num)
    return frame_num


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_bus_error_descriptor(dut):
    """A refused invalidating descriptor: the entry completes with VALID and
    ERROR set and its data intact, BUS_ERRORS counts it once, IRQ_STATUS.BUS_ERROR
    is set and the ring keeps going."""
    bench = await top.setup(dut, 800_000)
    cfg = small_config(7, ring_base=0x0080_0000)
    bad_index = 1
    refused = refuse_once(bench, model.entry_address(cfg, bad_index))
    bench.scene = PeriodicScene(top.random_waves(cfg, bench.np_rng), cfg.delay)
    run = await bench.start(cfg)

    # Check the entries as they arrive, the refused one by hand
    numbers = []
    errors = []
    while len(numbers) < 3:
        await bench.cycles(64)
        wr = await bench.read(RING_WR)
        while bench.ring_seen != wr:
            if bench.ring_seen == bad_index:
                errors.append(check_refused_entry(bench, run, bad_index))
                numbers.append(errors[-1])
            else:
                numbers.append(bench.check_entry(bench.ring_seen)[0])
            bench.ring_seen = (bench.ring_seen + 1) % 32
        await bench.free_entries()
        assert bench.cycle < 700_000, f"only {len(numbers)} entries arrived"
    numbers += [item[0] for item in await top.stop_and_check(bench, run)]

    assert refused, "the descriptor write was never refused"
    assert errors == [1], f"ERROR set in frames {errors}, want frame 1"
    assert numbers == list(range(len(numbers))), f"frames {numbers}"
    assert await bench.read(IRQ_STATUS) & IRQ_BUS_ERROR, "IRQ_STATUS.BUS_ERROR not set"
    assert await bench.read(BUS_ERRORS) == 1, "BUS_ERRORS count"
    assert await bench.read(FRAMES) == len(numbers), "FRAMES count with a refused descriptor"
    bench.log.info("%d entries, the refused descriptor counted once", len(numbers))
    bench.assert_no_errors()


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def test_reset_busy(dut):
    """Resets spread over the processing of a frame, and one in a running
    configuration check: every register returns to zero, nothing is written
    afterwards, and a clean restart gives exact frames."""
    bench = await top.setup(dut, 1_500_000)
    rng = random.Random(bench.seed + 301)
    cfg = small_config(7, delay=[rng.randint(0, 63) for _ in range(NUM_BEAMS)])
    steps = 8

    async def after_reset(label):
        for addr in ZERO_AFTER_RESET:
            seen = await bench.read(addr)
            assert seen == 0, f"{label}: register {addr:#05x} is {seen:#x} after reset"
        await bench.cycles(cfg.frame_len // 2)
        assert not bench.bursts, f"{label}: {len(bench.bursts)} bursts after reset"
        assert not any(bench.emit), f"{label}: emitter high after reset"

    # Reset at points spread over the processing of frame 0
    for step in range(steps):
        bench.scene = PeriodicScene(top.random_waves(cfg, bench.np_rng), cfg.delay)
        run = await bench.start(cfg)
        while run.n0 is None or bench.n < run.frame_start(1):
            await bench.cycles(8)
        await bench.cycles(step * cfg.frame_len // steps + rng.randint(0, 31))
        bench.log.info("reset %d at %d samples after frame 0", step, bench.n - run.frame_start(1))
        await bench.reset(4)
        await after_reset(f"reset {step}")

    # Reset while a commit is being checked
    await bench.write_config(cfg)
    await bench.write(CTRL, CTRL_COMMIT)
    await bench.reset(4)
    await after_reset("reset in a check")

    # Clean restart
    bench.scene = PeriodicScene(top.random_waves(cfg, bench.np_rng), cfg.delay)
    run = await bench.start(cfg)
    got = await top.collect(bench, 2)
    got += await top.stop_and_check(bench, run)
    assert [item[0] for item in got] == list(range(run.nframes)), "frame numbers restart at zero"
    await top.check_counters(bench, len(got))
    bench.log.info("%d exact frames after %d resets", len(got), steps + 1)
    bench.assert_no_errors()
