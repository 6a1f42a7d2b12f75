# Echo unit tests

import os
import random
from dataclasses import dataclass, field

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge

import chirp_model as model

CLOCK_NS = 10
FFT_OUT_W = model.fft_out_width(model.LOG_N_MAX_MAX)
COMP_MAX = (1 << (FFT_OUT_W - 1)) - 1
COMP_MIN = -(1 << (FFT_OUT_W - 1))
COMP_MASK = (1 << FFT_OUT_W) - 1
FLOAT_W = 32
POS_W = 18
MAX_ECHOES = 4
HEADROOM_MAX = 25
NUM_CHANNELS = 8
SEED = int(os.environ.get("ECHO_SEED", "20240611"))


@dataclass
class Channel:
    channel: int
    log_n: int
    h: int
    bg_lo: int
    bg_hi: int
    echo_k: int
    spectrum: list
    frame_last: int = 0
    name: str = ""

    @property
    def n(self):
        return 1 << self.log_n


@dataclass
class RunResult:
    beats: list = field(default_factory=list)
    headers: list = field(default_factory=list)
    taken: list = field(default_factory=list)
    cycles: int = 0
    busy_idle: int = 0


# ---------------------------------------------------------------------------
# Spectra


def clamp(value):
    return max(COMP_MIN, min(COMP_MAX, value))


def noise_spectrum(rng, n, bits):
    top = 1 << bits
    return [(rng.randint(-top, top), rng.randint(-top, top)) for _ in range(n)]


def plant(spectrum, k, amplitude, rng, shape=(0.55, 1.0, 0.45)):
    """Put a peak of the given amplitude at bin k with its two neighbors."""
    for offset, weight in zip((-1, 0, 1), shape):
        b = k + offset
        if 0 <= b < len(spectrum):
            phase = rng.uniform(0, 2 * np.pi)
            mag = amplitude * weight
            spectrum[b] = (clamp(int(mag * np.cos(phase))), clamp(int(mag * np.sin(phase))))


def set_power(spectrum, k, re, im=0):
    spectrum[k] = (clamp(re), clamp(im))


def fill_window(spectrum, lo, count, total):
    """Give bins lo to lo + count - 1 powers that sum to total exactly, or return False."""
    squares = []
    rest = total
    for _ in range(2 * count):
        root = min(COMP_MAX, int(np.floor(np.sqrt(float(rest)))))
        while root * root > rest:
            root -= 1
        while (root + 1) * (root + 1) <= rest and root < COMP_MAX:
            root += 1
        squares.append(root)
        rest -= root * root
    if rest:
        return False
    for b in range(count):
        spectrum[lo + b] = (squares[2 * b], squares[2 * b + 1])
    return True


def noise_tie_channel(rng, channel, length, mantissa, extra, name):
    """A window whose mean is the midpoint above mantissa x 2^20 in binary32, plus extra / L."""
    log_n = 8
    n = 1 << log_n
    while True:
        midpoint = (2 * mantissa + 1) << 20
        spectrum = noise_spectrum(rng, n, 3)
        lo = rng.randint(2, n // 2 - length - 2)
        if fill_window(spectrum, lo, length, length * midpoint + extra):
            return Channel(channel, log_n, rng.randint(0, HEADROOM_MAX), lo, lo + length - 1, 16,
                           spectrum, name=name)
        mantissa += 2


def random_channel(rng, channel, log_n, h=None, name="random"):
    n = 1 << log_n
    half = n // 2
    bits = rng.randint(0, 30)
    spectrum = noise_spectrum(rng, n, bits)
    for _ in range(rng.randint(0, 7)):
        k = rng.randint(1, half - 2)
        amplitude = float(1 << min(41, bits + rng.randint(1, 12)))
        plant(spectrum, k, amplitude * rng.uniform(0.5, 1.0), rng)
    # Large values in the negative half must not matter
    plant(spectrum, rng.randint(half + 1, n - 2), float(1 << 41), rng)
    bg_lo = rng.randint(0, half - 1)
    bg_hi = rng.randint(bg_lo, min(half - 1, bg_lo + rng.choice((0, 3, 40, half))))
    return Channel(channel=channel, log_n=log_n, h=rng.randint(0, HEADROOM_MAX) if h is None else h,
                   bg_lo=bg_lo, bg_hi=bg_hi, echo_k=rng.randint(1, 255), spectrum=spectrum,
                   name=name)


# ---------------------------------------------------------------------------
# Expected values from the model


def expected(ch):
    powers = model.powers(ch.spectrum)
    shift = model.profile_shift(ch.h)
    bits = [model.float32_bits(p, shift) for p in powers]
    header = model.echo_list(powers, ch.bg_lo, ch.bg_hi, ch.echo_k, ch.h)
    return powers, bits, model.profile_words(bits), header, model.header_words(ch.channel, header)


def numpy_float_bits(power, h):
    value = np.ldexp(np.float64(power), -model.profile_shift(h))
    return int(np.array([value], dtype=np.float64).astype(np.float32).view(np.uint32)[0])


def float64_vertex(powers, k):
    pl, pc, pr = powers[k - 1], powers[k], powers[k + 1]
    den = 2 * pc - pl - pr
    if den == 0:
        return float(k)
    return k + 0.5 * float(pr - pl) / float(den)


def parabola_exact_enough(powers, k):
    """The spec's common shift keeps 48 bits, so compare with float64 only where that loses little."""
    pl, pc, pr = powers[k - 1], powers[k], powers[k + 1]
    n = max(0, pc.bit_length() - model.PARABOLA_W)
    den = 2 * (pc >> n) - (pl >> n) - (pr >> n)
    return n == 0 or den >= (1 << 16)


# ---------------------------------------------------------------------------
# Driver and monitor


async def reset(dut):
    dut.rst_n.value = 0
    dut.enable.value = 0
    dut.bin_valid.value = 0
    for name in ("bin_re", "bin_im", "bin_channel", "bin_index", "bin_first", "bin_last",
                 "bin_frame_last", "bin_log_n", "bin_headroom", "bin_bg_lo", "bin_bg_hi",
                 "bin_echo_k"):
        getattr(dut, name).value = 0
    cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start())
    await ClockCycles(dut.clk, 5)
    dut.rst_n.value = 1
    await ClockCycles(dut.clk, 2)


def drive_bin(dut, ch, k):
    re, im = ch.spectrum[k]
    dut.bin_re.value = re & COMP_MASK
    dut.bin_im.value = im & COMP_MASK
    dut.bin_channel.value = ch.channel
    dut.bin_index.value = k
    dut.bin_first.value = int(k == 0)
    dut.bin_last.value = int(k == ch.n - 1)
    dut.bin_frame_last.value = int(ch.frame_last and k == ch.n - 1)
    dut.bin_log_n.value = ch.log_n
    dut.bin_headroom.value = ch.h
    dut.bin_bg_lo.value = ch.bg_lo
    dut.bin_bg_hi.value = ch.bg_hi
    dut.bin_echo_k.value = ch.echo_k


def read_header(dut):
    powers = int(dut.hdr_powers.value)
    positions = int(dut.hdr_positions.value)
    return {
        "channel": int(dut.hdr_channel.value),
        "frame_last": int(dut.hdr_frame_last.value),
        "noise": int(dut.hdr_noise.value),
        "headroom": int(dut.hdr_headroom.value),
        "count": int(dut.hdr_count.value),
        "echoes": [((powers >> (FLOAT_W * j)) & 0xFFFFFFFF,
                    (positions >> (POS_W * j)) & ((1 << POS_W) - 1)) for j in range(MAX_ECHOES)],
    }


def header_words_of(hdr):
    """The eight ring words of a header as the unit gives it, unlisted echoes included."""
    w0 = hdr["noise"] | (hdr["channel"] << 32) | (hdr["count"] << 40) | (hdr["headroom"] << 48)
    words = [w0, 0, 0, 0]
    for power, pos in hdr["echoes"]:
        words.append(power | (pos << 32))
    return words


async def run_stream(dut, channels, rng, enable_p=1.0, gap_p=0.0, hold_len=(1, 8)):
    """Play the bins of the channels back to back and collect beats and headers."""
    stream = [(ch, k) for ch in channels for k in range(ch.n)]
    result = RunResult()
    index = 0
    offered = False
    hold = 0
    cycle = 0
    limit = 4 * len(stream) + 2000
    if enable_p < 1.0:
        limit = int(limit / enable_p) + 4000
    while True:
        await FallingEdge(dut.clk)
        cycle += 1
        assert cycle < limit, f"stream stalled after {cycle} cycles, {len(result.headers)} headers"
        # The enable of this cycle, held low for random stretches
        if hold > 0:
            hold -= 1
            enable = 0
        elif enable_p < 1.0 and rng.random() > enable_p:
            hold = rng.randint(*hold_len) - 1
            enable = 0
        else:
            enable = 1
        dut.enable.value = enable

        if enable and int(dut.beat_valid.value):
            result.beats.append((cycle, int(dut.beat_channel.value),
                                 int(dut.beat_index.value),
                                 int(dut.beat_last.value),
                                 int(dut.beat_data.value)))
        if enable and int(dut.hdr_valid.value):
            result.headers.append((cycle, read_header(dut)))
        if index < len(stream) and int(dut.idle.value) and index > 0:
            result.busy_idle += 1

        # The bin of this cycle
        if index < len(stream) and (offered or rng.random() >= gap_p):
            ch, k = stream[index]
            drive_bin(dut, ch, k)
            dut.bin_valid.value = 1
            offered = True
            if enable:
                result.taken.append(cycle)
                index += 1
                offered = False
        else:
            dut.bin_valid.value = 0
            offered = False

        if index == len(stream) and len(result.headers) == len(channels):
            break
    dut.bin_valid.value = 0
    dut.enable.value = 1
    for _ in range(4):
        await FallingEdge(dut.clk)
    result.cycles = cycle
    assert int(dut.idle.value) == 1, "unit not idle after the last header"
    assert not int(dut.beat_valid.value) and not int(dut.hdr_valid.value)
    return result


# ---------------------------------------------------------------------------
# Checks


def check_run(dut, channels, result, label):
    assert result.busy_idle == 0, f"{label}: idle {result.busy_idle} times within the stream"
    beats = list(result.beats)
    assert len(result.headers) == len(channels), \
        f"{label}: {len(result.headers)} headers for {len(channels)} channels"
    assert len(beats) == sum(ch.n // 4 for ch in channels), f"{label}: {len(beats)} beats"
    position = 0
    stats = {"profile": 0, "listed": 0, "vertex": 0}
    for number, ch in enumerate(channels):
        powers, bits, words, header, hwords = expected(ch)
        quarter = ch.n // 4
        for j in range(quarter):
            _, channel, index, last, data = beats[position + j]
            where = f"{label} channel {number} ({ch.name}) beat {j}"
            assert channel == ch.channel, f"{where}: channel {channel}"
            assert index == j, f"{where}: index {index}"
            assert last == int(j == quarter - 1), f"{where}: last {last}"
            assert data == words[j], f"{where}: data {data:#018x}, expected {words[j]:#018x}"
            for half in range(2):
                k = 2 * j + half
                got = (data >> (32 * half)) & 0xFFFFFFFF
                near = numpy_float_bits(powers[k], ch.h)
                assert abs(got - near) <= 1, f"{where} bin {k}: {got:#x} against NumPy {near:#x}"
                stats["profile"] += 1
        position += quarter

        _, hdr = result.headers[number]
        where = f"{label} channel {number} ({ch.name}) header"
        assert hdr["channel"] == ch.channel, f"{where}: channel {hdr['channel']}"
        assert hdr["frame_last"] == ch.frame_last, f"{where}: frame_last {hdr['frame_last']}"
        got_words = header_words_of(hdr)
        for w in range(len(hwords)):
            assert got_words[w] == hwords[w], \
                (f"{where}: word {w} {got_words[w]:#018x}, expected {hwords[w]:#018x} "
                 f"(count {header['count']}, kept {header['kept']}, echoes {header['echoes']})")
        if header["noise_sum"]:
            mean = np.float64(header["noise_sum"]) / header["noise_len"]
            near = np.ldexp(mean, -model.profile_shift(ch.h)).astype(np.float32)
            got = np.array([hdr["noise"]], dtype=np.uint32).view(np.float32)[0]
            assert abs(float(got) - float(near)) <= abs(float(near)) * 2.0 ** -22, \
                f"{where}: noise {got} against NumPy {near}"
        for j in range(hdr["count"]):
            k = header["echoes"][j]["bin"]
            stats["listed"] += 1
            if parabola_exact_enough(powers, k):
                vertex = float64_vertex(powers, k)
                pos = hdr["echoes"][j][1] / 64.0
                assert abs(pos - vertex) <= 1.0 / 64 + 1e-9, \
                    f"{where}: echo {j} at {pos} against the float64 vertex {vertex}"
                stats["vertex"] += 1
    dut._log.info("%s: %d channels, %d beats, %d headers in %d cycles; %d profile values, "
                  "%d echoes listed, %d vertices against float64", label, len(channels),
                  len(beats), len(result.headers), result.cycles, stats["profile"],
                  stats["listed"], stats["vertex"])


def channel_ids(count, rng):
    return [rng.randrange(NUM_CHANNELS) for _ in range(count)]


# ---------------------------------------------------------------------------
# Tests


@cocotb.test()
async def test_latency_back_to_back(dut):
    """Random channels at N = 256 with no gap and the enable high: fixed latencies."""
    rng = random.Random(SEED)
    await reset(dut)
    assert int(dut.idle.value) == 1, "not idle after reset"
    channels = [random_channel(rng, c % NUM_CHANNELS, 8, name="random") for c in range(12)]
    channels[-1].frame_last = 1
    result = await run_stream(dut, channels, rng)
    check_run(dut, channels, result, "back to back")

    # Bin 2i + 1 to its beat, and last bin to the header, in cycles
    stream_start = 0
    beat_lat = set()
    hdr_lat = set()
    position = 0
    for number, ch in enumerate(channels):
        for j in range(ch.n // 4):
            beat_lat.add(result.beats[position + j][0] - result.taken[stream_start + 2 * j + 1])
        position += ch.n // 4
        hdr_lat.add(result.headers[number][0] - result.taken[stream_start + ch.n - 1])
        stream_start += ch.n
    dut._log.info("latency: bin to beat %s cycles, last bin to header %s cycles",
                  sorted(beat_lat), sorted(hdr_lat))
    assert len(beat_lat) == 1 and len(hdr_lat) == 1, "latency not fixed at full rate"


@cocotb.test()
async def test_every_headroom(dut):
    """Every headroom 0 to 25, back to back at N = 256."""
    rng = random.Random(SEED + 1)
    await reset(dut)
    channels = []
    for h in range(HEADROOM_MAX + 1):
        ch = random_channel(rng, h % NUM_CHANNELS, 8, h=h, name=f"h{h}")
        channels.append(ch)
    result = await run_stream(dut, channels, rng)
    check_run(dut, channels, result, "headroom")


def special_channels(rng):
    """Planted shapes at N = 256."""
    log_n = 8
    n = 1 << log_n
    half = n // 2
    out = []

    def quiet(bits=4):
        return noise_spectrum(rng, n, bits)

    # Peaks at both ends of the candidate range, window at the low edge
    s = quiet()
    plant(s, 1, 1e9, rng)
    plant(s, half - 2, 2e9, rng)
    out.append(Channel(0, log_n, 3, 0, 0, 4, s, name="ends, window at 0"))

    # Window at the high edge, bins 0 and N/2 - 1 large (never candidates)
    s = quiet()
    set_power(s, 0, 1 << 30)
    set_power(s, half - 1, 1 << 30)
    plant(s, 60, 1e8, rng)
    out.append(Channel(1, log_n, 7, half - 1, half - 1, 1, s, name="window at N/2 - 1"))

    # Full window, adjacent candidates two bins apart
    s = [(0, 0)] * n
    for k in range(10, 40, 2):
        set_power(s, k, 1000 + 3 * k)
    out.append(Channel(2, log_n, 0, 0, half - 1, 1, s, name="adjacent peaks"))

    # Ties: six equal peaks, the four lowest bins are kept in bin order
    s = quiet(2)
    for k in (90, 20, 50, 70, 30, 110):
        set_power(s, k, 77777, 12345)
    out.append(Channel(3, log_n, 11, 0, half - 1, 1, s, name="equal peaks"))

    # Flat tops: a plateau of two and one of three
    s = quiet(2)
    for k in (40, 41):
        set_power(s, k, 5000)
    for k in (80, 81, 82):
        set_power(s, k, 4000)
    set_power(s, 39, 3000)
    set_power(s, 42, 2000)
    set_power(s, 79, 100)
    set_power(s, 83, 3999)
    out.append(Channel(4, log_n, 2, 100, 120, 2, s, name="flat tops"))

    # Zero spectrum, and zero noise with a lone peak
    out.append(Channel(5, log_n, 25, 0, half - 1, 255, [(0, 0)] * n, name="zero"))
    s = [(0, 0)] * n
    set_power(s, 64, 3, 4)
    out.append(Channel(6, log_n, 0, 0, 10, 255, s, name="zero noise"))

    # Huge values near 2^42, including P = 2^85
    s = noise_spectrum(rng, n, 41)
    set_power(s, 30, COMP_MIN, COMP_MIN)
    set_power(s, 29, COMP_MAX, 0)
    set_power(s, 31, COMP_MIN, 5)
    set_power(s, 70, COMP_MAX, COMP_MAX - 1)
    set_power(s, 71, COMP_MAX, COMP_MAX - 1)
    set_power(s, 90, COMP_MAX - 7, COMP_MIN + 3)
    out.append(Channel(7, log_n, 0, 0, half - 1, 1, s, name="huge"))
    s = noise_spectrum(rng, n, 42)
    out.append(Channel(0, log_n, 25, 5, 100, 8, s, name="huge noise"))

    # ECHO_K at the threshold: noise of power 25 in 8 bins, peak of power 50, so
    # 4 P L = K S at K = 8
    for echo_k, name in ((8, "threshold"), (7, "below threshold"), (9, "above threshold")):
        s = [(0, 0)] * n
        for k in range(100, 108):
            set_power(s, k, 3, 4)
        set_power(s, 50, 5, 5)
        out.append(Channel(1, log_n, 4, 100, 107, echo_k, s, name=name))

    # Echoes with tiny and large shifts in the parabola
    s = quiet(3)
    set_power(s, 10, 1 << 41, 0)
    set_power(s, 9, (1 << 41) - (1 << 20), 0)
    set_power(s, 11, (1 << 41) - (1 << 21), 0)
    set_power(s, 100, 1 << 30, 1 << 30)
    set_power(s, 99, 1, 1)
    set_power(s, 101, (1 << 30) - 1, 1 << 30)
    out.append(Channel(2, log_n, 9, 0, 3, 3, s, name="sharp and flat vertices"))

    # Noise means on a binary32 tie, exact and just above it, where only the bits below the
    # kept ones tell them apart
    out.append(noise_tie_channel(rng, 3, 3, 0x800000, 0, "noise tie even"))
    out.append(noise_tie_channel(rng, 4, 3, 0x800001, 0, "noise tie odd"))
    out.append(noise_tie_channel(rng, 5, 3, 0x800000, 1, "noise above tie"))
    out.append(noise_tie_channel(rng, 6, 7, 0xABCDE0, 3, "noise above tie, L = 7"))
    out.append(noise_tie_channel(rng, 7, 5, 0xFFFFFE, 0, "noise tie carry"))
    return out


@cocotb.test()
async def test_special_spectra(dut):
    """Planted ties, flat tops, edges, zeros, huge values and the ECHO_K threshold."""
    rng = random.Random(SEED + 2)
    await reset(dut)
    channels = special_channels(rng)
    result = await run_stream(dut, channels, rng)
    check_run(dut, channels, result, "special")
    counts = {ch.name: hdr["count"] for ch, (_, hdr) in zip(channels, result.headers)}
    dut._log.info("listed counts: %s", counts)
    assert counts["threshold"] == 0 and counts["above threshold"] == 0
    assert counts["below threshold"] == 1
    assert counts["equal peaks"] == 4


@cocotb.test()
async def test_enable_holds(dut):
    """Random enable holds and bin gaps over every size."""
    rng = random.Random(SEED + 3)
    await reset(dut)
    channels = []
    for log_n in (8, 9, 10, 11, 12, 8, 8):
        channels.append(random_channel(rng, rng.randrange(NUM_CHANNELS), log_n,
                                       name=f"N={1 << log_n}"))
    channels.extend(special_channels(rng)[:4])

    # Largest window, L = 2,048, with peaks at bins 1 and 2,046
    spectrum = noise_spectrum(rng, 4096, 20)
    plant(spectrum, 1, 1e12, rng)
    plant(spectrum, 2046, 2e12, rng)
    channels.append(Channel(2, 12, 13, 0, 2047, 200, spectrum, name="N=4096, full window"))
    channels[-1].frame_last = 1
    result = await run_stream(dut, channels, rng, enable_p=0.7, gap_p=0.1)
    check_run(dut, channels, result, "enable holds")


@cocotb.test()
async def test_random_frames(dut):
    """More random channels at N = 256 and 512 with short holds."""
    rng = random.Random(SEED + 4)
    await reset(dut)
    channels = []
    for number in range(24):
        log_n = rng.choice((8, 8, 8, 9))
        ch = random_channel(rng, number % NUM_CHANNELS, log_n, name=f"frame {number // 8}")
        ch.frame_last = int(number % 8 == 7)
        channels.append(ch)
    result = await run_stream(dut, channels, rng, enable_p=0.9, gap_p=0.02, hold_len=(1, 3))
    check_run(dut, channels, result, "random frames")
