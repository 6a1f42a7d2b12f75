# Ingest unit tests: receive windows, valid bits, gaps and clip counts

import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge

NUM_BEAMS = 8
ADC_W = 12
ADC_MAX = (1 << ADC_W) - 1
CHIP_W = 15
CLIP_W = 28
DELAY_W = 6
DMAX = 64
# The step of emitter cycle e is on the ingest unit's reference input in cycle e + DMAX + 1
REF_AHEAD = DMAX + 1
SEED = int(os.environ.get("BLR_SEED", "1"))


def field(value, index, width):
    return (value >> (index * width)) & ((1 << width) - 1)


def pack(values, width):
    word = 0
    for index, value in enumerate(values):
        word |= (value & ((1 << width) - 1)) << (index * width)
    return word


class Frame:
    """One frame on the emitter: first emitter cycle, code and DELAY."""

    def __init__(self, start, m, chip_div, periods, delay):
        self.start = start
        self.m = m
        self.n = (1 << m) - 1
        self.chip_div = chip_div
        self.periods = periods
        self.delay = list(delay)
        self.length = periods * self.n * chip_div

    @property
    def end(self):
        return self.start + self.length - 1

    def window(self, beam):
        """Pin cycles of the receive window of one beam, first and last."""
        return self.start + self.delay[beam], self.end + self.delay[beam]


class Scene:
    """Pins and reference steps, cycle by cycle."""

    def __init__(self, cycles, rng):
        self.cycles = cycles
        self.valid = [1] * cycles
        self.data = [[rng.randrange(ADC_MAX + 1) for _ in range(NUM_BEAMS)] for _ in range(cycles)]
        # Clipped values on both rails, often enough to count
        for t in range(cycles):
            for beam in range(NUM_BEAMS):
                pick = rng.random()
                if pick < 0.02:
                    self.data[t][beam] = 0
                elif pick < 0.04:
                    self.data[t][beam] = ADC_MAX
        self.frames = []

    def gap(self, t, length=1):
        for cycle in range(t, min(t + length, self.cycles)):
            self.valid[cycle] = 0

    def expected(self, frame):
        """Chip items and clip counts of one frame by the receive rule."""
        items = []
        clips = [0] * NUM_BEAMS
        incomplete = False
        sums = [0] * NUM_BEAMS
        for step in range(frame.length):
            emitter = frame.start + step
            for beam in range(NUM_BEAMS):
                t = emitter + frame.delay[beam]
                if self.valid[t]:
                    value = self.data[t][beam]
                    clips[beam] += value in (0, ADC_MAX)
                else:
                    value = 0
                    incomplete = True
                sums[beam] = value if step % frame.chip_div == 0 else sums[beam] + value
            if step % frame.chip_div == frame.chip_div - 1:
                chip = step // frame.chip_div
                last = step == frame.length - 1
                items.append({
                    "store": 1,
                    "frame_first": int(chip == 0),
                    "frame_last": int(last),
                    "gap": int(last and incomplete),
                    "period_first": int(chip < frame.n),
                    "addr": state_of(frame, chip),
                    "value": list(sums),
                })
        return items, clips, incomplete


def state_of(frame, chip):
    # Any nonzero label serves, the unit passes it through as the word address
    return (chip % frame.n) + 1


def reference(scene, cycle):
    """Step and configuration on the reference input in one cycle."""
    emitter = cycle - REF_AHEAD
    current = None
    for frame in scene.frames:
        if frame.start <= emitter:
            current = frame
    if current is None:
        return None, scene.frames[0]
    step = emitter - current.start
    if step >= current.length:
        return None, current
    chip_div = current.chip_div
    return {
        "accum": 1,
        "frame_first": int(step == 0),
        "frame_last": int(step == current.length - 1),
        "chip_last": int(step % chip_div == chip_div - 1),
        "period_first": int(step < current.n * chip_div),
        "state": state_of(current, step // chip_div),
    }, current


async def run_scene(dut, scene):
    """Drive the scene and collect every chip item and clip count."""
    cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
    dut.rst_n.value = 0
    dut.adc_valid.value = 0
    dut.adc_data.value = 0
    for name in ("ref_accum", "ref_frame_first", "ref_frame_last", "ref_chip_last", "ref_period_first",
                 "ref_state", "cfg_diag"):
        getattr(dut, name).value = 0
    dut.cfg_m.value = 7
    dut.cfg_chip_div.value = 1
    dut.cfg_periods.value = 1
    dut.cfg_delay.value = 0
    await ClockCycles(dut.clk, 5)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1

    items = []
    clip_events = [0] * NUM_BEAMS
    for cycle in range(scene.cycles + REF_AHEAD + 8):
        # Drive this cycle's pins and reference step
        if cycle < scene.cycles:
            dut.adc_valid.value = scene.valid[cycle]
            dut.adc_data.value = pack(scene.data[cycle], ADC_W)
        else:
            dut.adc_valid.value = 1
        step, frame = reference(scene, cycle)
        dut.cfg_m.value = frame.m
        dut.cfg_chip_div.value = frame.chip_div
        dut.cfg_periods.value = frame.periods
        dut.cfg_delay.value = pack(frame.delay, DELAY_W)
        dut.ref_accum.value = step["accum"] if step else 0
        dut.ref_frame_first.value = step["frame_first"] if step else 0
        dut.ref_frame_last.value = step["frame_last"] if step else 0
        dut.ref_chip_last.value = step["chip_last"] if step else 0
        dut.ref_period_first.value = step["period_first"] if step else 0
        dut.ref_state.value = step["state"] if step else 0

        # Take the registered outputs after the edge
        await FallingEdge(dut.clk)
        events = int(dut.clip_event.value)
        for beam in range(NUM_BEAMS):
            clip_events[beam] += (events >> beam) & 1
        if int(dut.chip_valid.value):
            value = int(dut.chip_value.value)
            item = {
                "store": int(dut.chip_store.value),
                "frame_first": int(dut.chip_frame_first.value),
                "frame_last": int(dut.chip_frame_last.value),
                "gap": int(dut.chip_gap.value),
                "period_first": int(dut.chip_period_first.value),
                "addr": int(dut.chip_addr.value),
                "value": [field(value, beam, CHIP_W) for beam in range(NUM_BEAMS)],
            }
            if item["frame_last"]:
                count = int(dut.clip_count.value)
                item["clips"] = [field(count, beam, CLIP_W) for beam in range(NUM_BEAMS)]
            items.append(item)
    return items, clip_events


def check(dut, scene, items, clip_events):
    """Compare the items frame by frame with the receive rule."""
    position = 0
    total_clips = [0] * NUM_BEAMS
    outcomes = []
    for number, frame in enumerate(scene.frames):
        want, clips, incomplete = scene.expected(frame)
        got = items[position:position + len(want)]
        position += len(want)
        assert len(got) == len(want), f"frame {number}: {len(got)} items, want {len(want)}"
        for index, (seen, expect) in enumerate(zip(got, want)):
            seen_clips = seen.pop("clips", None)
            assert seen == expect, f"frame {number} item {index}: got {seen}, want {expect}"
            if expect["frame_last"]:
                assert seen_clips == clips, f"frame {number}: clip counts {seen_clips}, want {clips}"
        for beam in range(NUM_BEAMS):
            total_clips[beam] += clips[beam]
        outcomes.append(incomplete)
        dut._log.info("frame %d: D = %d, DELAY %s, %d items, %s", number, frame.chip_div, frame.delay,
                      len(want), "incomplete" if incomplete else "complete")
    assert position == len(items), f"{len(items) - position} items after the last frame"
    assert clip_events == total_clips, f"clip events {clip_events}, want {total_clips}"
    return outcomes


@cocotb.test()
async def test_windows_and_gaps(dut):
    """Directed frames: back-to-back DELAY changes, gaps just inside and just
    outside the windows, gaps while idle, every chip length."""
    rng = random.Random(SEED)
    scene = Scene(4200, rng)
    frames = scene.frames

    # Two frames back to back, the second with other delays, then idle
    frames.append(Frame(100, 7, 1, 2, [0, 63, 1, 62, 5, 30, 31, 32]))
    frames.append(Frame(frames[-1].end + 1, 7, 2, 1, [63, 0, 62, 1, 40, 20, 33, 31]))
    # First cycle after every window of frame 0: frame 0 keeps, frame 1 loses
    scene.gap(frames[0].end + 64)

    # Idle gaps, then a frame that loses its last window cycle of one beam
    frames.append(Frame(frames[-1].end + 300, 7, 4, 1, [7, 63, 0, 12, 44, 2, 9, 50]))
    scene.gap(frames[1].end + 63 + 5, 100)
    scene.gap(frames[2].window(3)[1])

    # A frame whose windows are bracketed by gaps that miss them
    frames.append(Frame(frames[-1].end + 200, 7, 8, 1, [10, 20, 30, 40, 50, 60, 63, 0]))
    first = min(frames[3].window(beam)[0] for beam in range(NUM_BEAMS))
    last = max(frames[3].window(beam)[1] for beam in range(NUM_BEAMS))
    scene.gap(frames[2].end + 64, first - frames[2].end - 64)
    scene.gap(last + 1, 20)
    assert last + 21 < scene.cycles, "scene too short"

    items, clip_events = await run_scene(dut, scene)
    outcomes = check(dut, scene, items, clip_events)
    assert outcomes == [False, True, True, False], f"incomplete frames {outcomes}"


@cocotb.test()
async def test_random_frames(dut):
    """Random back-to-back frames with random delays and chip lengths and
    sparse random gaps."""
    rng = random.Random(SEED + 1)
    scene = Scene(9000, rng)
    start = 90
    while True:
        frame = Frame(start, 7, rng.choice((1, 2, 4)), rng.randint(1, 2),
                      [rng.randint(0, 63) for _ in range(NUM_BEAMS)])
        if frame.end + DMAX + 2 >= scene.cycles:
            break
        scene.frames.append(frame)
        start = frame.end + 1 + (rng.randint(1, 150) if rng.random() < 0.3 else 0)
    for _ in range(8):
        scene.gap(rng.randrange(scene.cycles), rng.randint(1, 3))
    items, clip_events = await run_scene(dut, scene)
    outcomes = check(dut, scene, items, clip_events)
    dut._log.info("%d frames, %d incomplete", len(outcomes), sum(outcomes))
    assert len(outcomes) >= 8, "too few frames"
