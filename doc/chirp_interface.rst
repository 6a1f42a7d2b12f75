Chirped ranging engine interface specification
==============================================

The chirped ranging engine serves a continuous-wave lidar whose laser
intensity is modulated by a linear chirp. The block drives the laser's
modulation DAC with the chirp, mixes every receiver channel with the complex
chirp so that a target at delay ``tau`` becomes a tone whose frequency is
proportional to ``tau``, decimates the products through a CIC and a
compensating FIR filter, adds the records of many sweeps coherently, and turns
every channel's record into a power spectrum with a windowed fixed-point FFT.
Bin ``k`` of the spectrum is a range. The block lists up to four echoes per
channel with sub-bin positions and writes spectra and echo lists into a
descriptor ring in system memory.

The method follows the chirp-lidar paper (Fully digital intensity modulated
LIDAR, sections 2 and 4): the complex reference ``exp(i phi(t))`` from an NCO,
the laser modulated with its sine, the dechirped tone at the beat frequency,
the decimating low-pass filter, the FFT magnitude as the range profile and the
multi-echo reading. The chirp is kept between ``Fs/16`` and ``7 Fs/16`` so
that the double-rate term of the mixer stays out of the passband (section 6).

This page specifies what is seen at the ports and in memory. It is the
reference for the model and the tests. Every arithmetic step is given exactly,
so that a model that follows it is bit-exact to the block.

Ports
-----

There is one clock and one synchronous active-low reset. Every input is
sampled, and every output changes, on the rising edge. A signal is "high in
cycle ``t``" when it is high at the edge that ends cycle ``t``. The top level
is ``blr_chirp_top``.

.. list-table::
   :header-rows: 1
   :widths: 12 22 10 56

   * - Parameter
     - Range
     - Default
     - Meaning
   * - NUM_CHANNELS
     - 1 to 8
     - 8
     - receiver channels ``C``
   * - N_MAX
     - 256 to 4,096, a power of two
     - 4,096
     - largest FFT size, bank depth and window table size

.. list-table::
   :header-rows: 1
   :widths: 24 8 12 56

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``i_clk``
     - in
     - 1
     - clock, the ADC and DAC sample rate (450 MHz in the reference flow)
   * - ``i_rst_n``
     - in
     - 1
     - synchronous reset, active low
   * - ``i_adc_valid``
     - in
     - 1
     - the ADC samples of every channel are valid in this cycle
   * - ``i_adc_data``
     - in
     - ``C x 12``
     - unsigned ADC sample of channel ``c`` in bits ``12c + 11`` to ``12c``
   * - ``o_dac``
     - out
     - 14
     - offset-binary DAC code, registered
   * - ``o_tx_en``
     - out
     - 1
     - transmit enable, high while sweeps are sent, registered
   * - ``o_sweep``
     - out
     - 1
     - high in the cycle in which ``o_dac`` carries the first sample of a sweep, registered
   * - ``i_axil_*``, ``o_axil_*``
     - 
     - 
     - AXI4-Lite subordinate, 15-bit address, 32-bit data (``awprot`` and ``arprot`` are ignored)
   * - ``o_axi_aw*``, ``o_axi_w*``, ``i_axi_b*``
     - 
     - 
     - AXI4 write manager, 32-bit address, 64-bit data, 4-bit ID, no read channels
   * - ``o_irq``
     - out
     - 1
     - interrupt, high while an enabled IRQ_STATUS bit is set

The AXI port names and widths are those of Bichir-LRP, except the register
address, which is 15 bits wide to reach the window table.

Reset
~~~~~

While ``i_rst_n`` is low, ``o_dac`` is mid-scale (0x2000), ``o_tx_en`` and
``o_sweep`` are low, every ready output is low, the AXI manager drives no
valid, ADC samples are ignored and every register returns to its reset value.
The ready outputs and the AXI manager's valid are low from the first cycle of
reset. ``o_dac``, ``o_tx_en`` and ``o_sweep`` are registered, so they take
their reset values from the cycle after the first reset edge. One cycle of
reset is enough. A reset in mid-frame abandons every frame in flight, with no
further memory writes. The memory subordinate must be reset with the block, as
AXI requires of an interface. RAM contents are never relied on after reset,
the window table included: the window applies only while WIN_EN is set, and
software must write the table before it sets WIN_EN.

Sweeps and frames
-----------------

The FFT size is ``N = 2^LOG_N`` and the total decimation ``D = 2R``, where ``R
= 2^LOG_R`` is the CIC decimation (8, 16 or 32). A sweep lasts ``SWEEP_LEN =
(SKIP + N) x D`` cycles and a frame is SWEEPS sweeps. While GO is set frames
follow each other with no gap, so the laser sweeps continuously.

Sample ``t`` of a sweep (``t = 0`` to ``SWEEP_LEN - 1``) is the ``t``-th cycle
after the ``o_sweep`` strobe of that sweep. Every sweep restarts the phase and
frequency accumulators (units of ``2^-32`` cycle)::

    freq(t)  = F0 + RATE x t                        modulo 2^32
    phase(t) = F0 x t + RATE x t x (t - 1) / 2      modulo 2^32

The phase accumulator adds ``freq(t)`` to ``phase(t)`` in every cycle, which
gives exactly this phase. RATE is unsigned, so the chirp rises.

A frame starts with its first ``o_sweep`` strobe. Its frame boundary is the
cycle 24 cycles before that strobe, in which a pending configuration becomes
active (see Configuration) and the NCO takes it for the frame. The frame keeps
that configuration all the way to its ring entry.

CORDIC and DAC code
~~~~~~~~~~~~~~~~~~~

Sine and cosine of ``phase(t)`` come from a 16-step rotation CORDIC whose
constants are in ``rtl/blr_chirp_tables_pkg.sv`` (generated by
``rtl/gen/blr_chirp_tables.py``). Every shift is arithmetic (toward minus
infinity).

1. ``a = phase >> 14`` (18 bits, unit ``2^-18`` turn).
2. ``q = ((a + 2^15) >> 16) mod 4``, the nearest quarter turn, and ``z0 = a -
   q x 2^16`` taken modulo ``2^18`` as a signed value in ``-2^15`` to ``2^15 -
   1``.
3. ``x = CORDIC_X0 = round(16 x 32,767 / K) = 318,366``, where ``K`` is the
   gain of the 16 steps (the product of ``sqrt(1 + 2^-2i)``), ``y = 0`` and ``z
   = 16 x z0`` (unit ``2^-22`` turn).
4. For ``i = 0`` to ``15``: if ``z >= 0`` then ``x, y, z = x - (y >> i), y +
   (x >> i), z - ATAN[i]``, else ``x, y, z = x + (y >> i), y - (x >> i), z +
   ATAN[i]``, all from the values before the step. ``ATAN[i] =
   round(2^22 x atan(2^-i) / 2pi)``: 524288, 309505, 163534, 83012, 41667,
   20854, 10430, 5215, 2608, 1304, 652, 326, 163, 81, 41, 20.
5. Rotate by ``q`` quarter turns: ``(c, s) = (x, y)``, ``(-y, x)``, ``(-x,
   -y)`` or ``(y, -x)`` for ``q = 0, 1, 2, 3``.
6. ``cos = clamp((c + 8) >> 4)`` and ``sin = clamp((s + 8) >> 4)``, where
   ``clamp`` limits to ``-32,767`` to ``32,767``.

The DAC code of sample ``t`` is ``(sin >> 2) + 8,192``, from 0 to 16,383.
Outside sweeps (idle, and during the drain after a stop) ``o_dac`` is
0x2000. ``o_tx_en`` is high from the first sample of a frame started from idle
to the last sample of the last frame before a stop, and low otherwise.

Receive alignment
~~~~~~~~~~~~~~~~~

Each channel has a distance offset DELAY[c] of 0 to 63 cycles that removes the
hardware delay of the optics and the analog paths. The sample taken from
``i_adc_data`` in cycle ``u`` is mixed with the reference of the DAC sample
that ``o_dac`` carried in cycle ``u - DELAY[c]``. Sample ``t`` of channel
``c``'s product stream of a sweep is therefore the ADC sample of cycle ``s0 +
t + DELAY[c]``, where ``s0`` is the cycle of the sweep's ``o_sweep`` strobe. A
target whose light reaches the ADC pins ``DELAY[c] + tau`` cycles after the
DAC code left the ``o_dac`` pins gives a beat of ``RATE x tau / 2^32`` cycles
per sample, which falls in bin ``k = RATE x tau x N x D / 2^32``. A range bin
is ``2^32 / (RATE x N x D)`` cycles of delay.

Internally the reference and the record timing run DMAX = 64 cycles behind
the DAC code, and channel ``c`` passes a delay line of ``64 - DELAY[c]``
cycles. The delay line runs on every cycle, including idle cycles.

Mixer
~~~~~

For product sample ``t`` of channel ``c``, with the ADC sample ``x`` and the
reference ``cos``, ``sin`` of DAC sample ``t``:

* ``a = x - 2,048`` (12 bits signed) when the sample's ``i_adc_valid`` was
  high, and ``a = 0`` when it was low (a missing sample counts as zero),
* ``I = (a x cos + 1,024) >> 11`` and ``Q = (a x sin + 1,024) >> 11``, 16 bits
  signed, from ``-32,767`` to ``32,767``.

CIC
~~~

The CIC is an order-5 decimator by ``R`` with differential delay one, built
from five integrators at the full rate and five combs at ``Fs/R`` in 41-bit
registers with two's-complement wraparound. With ``g_R[k]`` the coefficients
of ``(1 + z^-1 + ... + z^-(R-1))^5`` (``k = 0`` to ``5(R - 1)``), CIC output
``u`` of a sweep, for each of I and Q, is::

    v[u] = sum over k of g_R[k] x p[u R + R - 1 - k]
    c[u] = (v[u] + 2^(s-1)) >> s,        s = 5 LOG_R

where ``p`` is the product stream. ``c`` is 16 bits signed. Product samples
before ``t = 0`` are those of the previous sweep (or frame, or zero after the
block was idle); they never reach a record when SKIP is at least SKIP_MIN
(below).

FIR
~~~

The FIR is symmetric with 32 taps ``h[k] = h[31 - k] = FIR[min(k, 31 - k)]``,
18-bit signed coefficients in units of ``2^-16``. It decimates by two. Output
``y`` of a sweep, for each of I and Q, is::

    y[v] = (sum over k = 0 to 31 of h[k] x c[2v + 1 - k] + 2^14) >> 15

``y`` is 18 bits signed, in units of half a CIC output LSB, so a filter of DC
gain one doubles the value. The check bounds ``2 x sum |FIR[i]|`` by ``2^17``
(2.0), so ``y`` cannot overflow.

The reset coefficients are a compensator of the CIC droop with its passband to
``0.2 Fs/R`` and its stopband from ``0.3 Fs/R``, and a DC gain of exactly 7/8.
A compensator of unity DC gain has a tap magnitude sum of about 2.25 and
fails the check.

.. list-table:: Reset FIR coefficients
   :header-rows: 1

   * - ``i``
     - 0
     - 1
     - 2
     - 3
     - 4
     - 5
     - 6
     - 7
   * - FIR[i]
     - -67
     - 3
     - 273
     - 106
     - -606
     - -355
     - 1132
     - 853
   * - ``i``
     - 8
     - 9
     - 10
     - 11
     - 12
     - 13
     - 14
     - 15
   * - FIR[i]
     - -1915
     - -1794
     - 3075
     - 3655
     - -4895
     - -8242
     - 7892
     - 29557

Records and settling
~~~~~~~~~~~~~~~~~~~~

A sweep has ``SKIP + N`` decimated samples ``y[0]`` to ``y[SKIP + N - 1]``.
The first SKIP are discarded. Record sample ``j`` of the sweep (``j = 0`` to
``N - 1``) is the complex value ``z[j] = yI[SKIP + j] + i yQ[SKIP + j]``.

SKIP_MIN is 24. With SKIP of at least 24, record sample 0 depends only on
product samples ``t >= 116`` of its own sweep (at ``R = 8``, more at larger
``R``), so every record sample is the formula above applied to the products of
its own sweep. Changes of DELAY (at most 63 cycles), R and the FIR
coefficients at a frame boundary, and the restart after idle, touch only
products below ``t = 64`` and decimated samples within SKIP. A target is seen
correctly while its delay ``tau`` is at most ``(2 SKIP - 34) R + 4`` cycles,
because its echo of the previous sweep then reaches only products that no
record sample uses.

Accumulation and headroom
~~~~~~~~~~~~~~~~~~~~~~~~~

For every channel the frame's record is ``A[j] = z_1[j] + ... + z_S[j]`` over
its SWEEPS sweeps, 26 bits signed per component, which cannot overflow. The
bank holds the first sweep's samples as written and adds the later ones.

The record's headroom ``h`` is the number of redundant sign bits of its
largest component::

    m = OR over j and both components of (x XOR (x < 0 ? -1 : 0))    (25 bits)
    h = 25 - bitlength(m)                                           (0 to 25)

so ``x << h`` fits 26 bits for every component.

Window
~~~~~~

WIN[i] (``i = 0`` to ``N_MAX - 1``) are unsigned Q1.15 coefficients, 0 to
32,768 (1.0). For record sample ``m`` the window coefficient is ``w_m =
WIN[m x N_MAX / N]`` when WIN_EN is set and 32,768 when it is clear. For each
component ``x`` of ``A[m]``::

    xw[m] = ((x << h) x w_m + 2^8) >> 9            (32 bits signed)

``xw`` is in units of ``2^-6`` of the shifted record, so the FFT carries six
guard fraction bits. Four guard bits miss the power accuracy target (below) by
up to 1.7 times on a full-scale impulse under the last coefficients of a
Blackman-Harris window, and six meet it with a margin of more than three.

FFT
~~~

The FFT is radix-2 decimation in time on the bit-reversed input, with ``L =
LOG_N`` stages. Let ``b[n] = xw[bitrev_L(n)]`` for ``n = 0`` to ``N - 1``. Stage
``s = 1`` to ``L`` has groups of ``M = 2^s`` with half ``H = 2^(s - 1)``. For
every group start ``g`` (a multiple of ``M``) and ``j = 0`` to ``H - 1``, with
``u = b[g + j]``, ``v = b[g + j + H]`` and the twiddle index ``k = j x 4,096 /
M``::

    wr = TC(k),  ws = TS(k)
    tr = (wr x vr + ws x vi + 2^23) >> 24
    ti = (wr x vi - ws x vr + 2^23) >> 24
    b[g + j]     = (ur + tr, ui + ti)
    b[g + j + H] = (ur - tr, ui - ti)

``TC(k) = round(2^24 cos(2 pi k / 4,096))`` and ``TS(k) = round(2^24 sin(2 pi k
/ 4,096))`` for ``k = 0`` to ``2,047`` (no value lies on a tie), 26 bits signed,
so ``wr - i ws`` is ``exp(-2 pi i j / M)``. Twiddles with 16 fraction bits miss
the power accuracy target (under Power, profile and noise) by a factor of up to about 20 on white records
and on a 1-LSB echo beside a 2,000-LSB echo, and 24 fraction bits meet it with a
margin of more than ten. The table ``TWIDDLE_COS`` holds ``TC(0)`` to ``TC(1,024)``,
and ``TS(k) = TC(1,024 - k)`` for ``k <= 1,024``, ``TC(k) = -TC(2,048 - k)``
and ``TS(k) = TC(k - 1,024)`` above. The output is ``X[k] = b[k]`` in natural
order. Every component after stage ``s`` fits ``33 + s`` bits signed, so the
output has ``33 + L`` bits (45 at ``N = 4,096``) and cannot overflow. The
twiddles of ``j = 0`` and ``j = M/4`` are exact, so those products may be
skipped.

Power, profile and noise
~~~~~~~~~~~~~~~~~~~~~~~~

For bins ``k = 0`` to ``N/2 - 1`` the power is the exact integer ``P[k] =
Xr^2 + Xi^2``. Its profile value is the IEEE-754 binary32 number nearest to
``P[k] x 2^-(2h + 12)``, ties to even (``+0.0`` for zero), which is the power of
the unshifted record in squared record units. The bins from ``N/2`` up are
negative beat frequencies and are not written.

The profile meets this accuracy target: every bin is within ``10^-4`` of the
float64 power of the same windowed record (``xw`` above, transformed in
float64) plus ``10^-10`` of the largest power among all ``N`` bins of the
channel's transform. With the guard bits and the headroom shift, the rounding
of the fixed-point FFT stays below that on records of any level, from one
sweep of a weak target to 256 sweeps at full scale. A record that lies
entirely under window coefficients of a few LSB can miss it: a lone impulse
of ``2^24`` under a coefficient of 1 reaches 1.74 times the allowance at
``N = 4,096``, and under a coefficient of 2 about 0.6 times.

Over the noise window BG_LO to BG_HI (``L = BG_HI - BG_LO + 1`` bins) the
block sums ``S = P[BG_LO] + ... + P[BG_HI]`` exactly. The channel's noise
mean is the binary32 number nearest to ``S / (L x 2^(2h + 12))``, ties to even.

Echoes
~~~~~~

A candidate is a bin ``k`` from 1 to ``N/2 - 2`` with ``P[k] > P[k - 1]`` and
``P[k] >= P[k + 1]``. Over the channel's bins the block keeps the four
candidates with the largest ``P``, the lower ``k`` first among equal ``P``.
When the channel's last bin has passed, a kept candidate is listed when::

    4 x P[k] x L > ECHO_K x S

ECHO_K is in quarters of the noise mean. The listed echoes are ordered by
``P``, largest first, the lower ``k`` first among equal ``P``.

For a listed echo at ``k`` with ``pl = P[k - 1]``, ``pc = P[k]`` and ``pr =
P[k + 1]``, the parabolic offset is computed after a common shift:

1. ``n = max(0, bitlength(pc) - 48)``, and ``a = pl >> n``, ``c = pc >> n``,
   ``b = pr >> n``.
2. ``num = b - a`` and ``den = 2 (2c - a - b)``. ``den`` is never negative.
3. ``OFF = 0`` when ``den = 0``, else ``OFF = sign(num) x floor((128 |num| +
   den) / (2 den))``, the offset ``(pr - pl) / (2 (2 pc - pl - pr))`` in
   1/64 bin rounded half away from zero, from ``-32`` to ``32``.
4. ``POS = 64 k + OFF``, the position in 1/64 bin.

The echo's power is its profile value.

Registers
---------

Registers are 32 bits wide at byte addresses on the AXI4-Lite port. Reads of
unmapped addresses return zero and writes to them are ignored. Every response
is OKAY except a window table write while the block is busy. A write takes
effect before its response is sent. Write strobes select bytes of read-write
fields. A write to a counter clears it whatever the data and strobes. In the
access column, RW is read-write, RO read only, W1C write one to clear, and S
marks a field of the staged frame configuration. Staged fields read back the
staging copy.

.. list-table::
   :header-rows: 1
   :widths: 10 18 8 10 12 42

   * - Offset
     - Register
     - Bits
     - Access
     - Reset
     - Meaning
   * - 0x000
     - ID
     - 31:0
     - RO
     - see text
     - ``0xB1CE`` in 31:16, version 1 in 15:12, ``log2(N_MAX)`` in 11:8, NUM_CHANNELS in 3:0
   * - 0x004
     - CTRL.GO
     - 0
     - RW
     - 0
     - run frames while set
   * - 
     - CTRL.COMMIT
     - 1
     - W, RO
     - 0
     - writing 1 snapshots the staging copy and starts its check; reads 1 while a check runs
   * - 
     - CTRL.WIN_EN
     - 2
     - RW, S
     - 0
     - apply the window table
   * - 0x008
     - STATUS.BUSY
     - 0
     - RO
     - 0
     - running, stopping or draining
   * - 
     - STATUS.CHECK
     - 1
     - RO
     - 0
     - a configuration check runs
   * - 
     - STATUS.PENDING
     - 2
     - RO
     - 0
     - a checked configuration waits for the next frame boundary
   * - 
     - STATUS.REJECT
     - 3
     - RO
     - 0
     - the last completed check failed
   * - 
     - STATUS.RUNNING
     - 4
     - RO
     - 0
     - sweeps are being sent (GO accepted and not yet stopped)
   * - 0x00C
     - FRAMES
     - 31:0
     - RO, clear
     - 0
     - entries completed (final descriptor response received)
   * - 0x010
     - DROPS
     - 31:0
     - RO, clear
     - 0
     - frames dropped because the ring was full
   * - 0x014
     - OVERRUNS
     - 31:0
     - RO, clear
     - 0
     - frames not accumulated because no bank set was free
   * - 0x018
     - GAPS
     - 31:0
     - RO, clear
     - 0
     - frames discarded because ADC valid was low in one of their cycles
   * - 0x01C
     - BUS_ERRORS
     - 31:0
     - RO, clear
     - 0
     - entries with at least one non-OKAY write response
   * - 0x020
     - CLIPS
     - 31:0
     - RO, clear
     - 0
     - clipped samples mixed into any frame, over all channels
   * - 0x040
     - IRQ_STATUS
     - 6:0
     - W1C
     - 0
     - FRAME 0, BUS_ERROR 1, DROP 2, OVERRUN 3, GAP 4, REJECT 5, IDLE 6
   * - 0x044
     - IRQ_ENABLE
     - 6:0
     - RW
     - 0
     - ``o_irq`` is high while any enabled status bit is set
   * - 0x080
     - SWEEP.LOG_N
     - 3:0
     - RW, S
     - 8
     - FFT size ``N = 2^LOG_N``
   * - 
     - SWEEP.LOG_R
     - 10:8
     - RW, S
     - 3
     - CIC decimation ``R = 2^LOG_R``
   * - 
     - SWEEP.SWEEPS
     - 24:16
     - RW, S
     - 1
     - sweeps per frame
   * - 0x084
     - SKIP
     - 11:0
     - RW, S
     - 64
     - decimated samples discarded at the start of every sweep
   * - 0x088
     - F0
     - 31:0
     - RW, S
     - 0x1000_0000
     - start frequency in ``2^-32`` cycle
   * - 0x08C
     - RATE
     - 31:0
     - RW, S
     - 0x100
     - frequency step per cycle in ``2^-32`` cycle
   * - 0x090
     - WIN.BG_LO
     - 11:0
     - RW, S
     - 96
     - first bin of the noise window
   * - 
     - WIN.BG_HI
     - 27:16
     - RW, S
     - 127
     - last bin of the noise window
   * - 0x094
     - ECHO_K
     - 7:0
     - RW, S
     - 24
     - threshold in quarters of the noise mean (24 is 6.0)
   * - 0x098
     - RING_BASE
     - 31:12
     - RW, S
     - 0
     - byte address of entry 0, bits 11:0 read zero
   * - 0x09C
     - RING_STRIDE
     - 31:12
     - RW, S
     - 0x11
     - bytes between entries, bits 11:0 read zero
   * - 0x0C0
     - RING_RD
     - 4:0
     - RW
     - 0
     - software read index
   * - 0x0C4
     - RING_WR
     - 4:0
     - RO
     - 0
     - block write index
   * - 0x100 + 4c
     - DELAY[c]
     - 5:0
     - RW, S
     - 0
     - distance offset of channel ``c`` in cycles, ``c`` below 8 (channels from NUM_CHANNELS up read zero and ignore writes)
   * - 0x140 + 4i
     - FIR[i]
     - 17:0
     - RW, S
     - table above
     - FIR coefficient ``i`` (0 to 15), signed, in ``2^-16``
   * - 0x4000 + 4i
     - WIN[i]
     - 15:0
     - W
     - none
     - window coefficient ``i`` (below N_MAX), unsigned Q1.15. A value above 32,768 is stored as 32,768. Reads return zero

The counters wrap at ``2^32``. A window table write while STATUS.BUSY is set,
or while GO is set, is answered SLVERR and changes nothing.

Configuration, commit and check
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The frame configuration (every field marked S) exists three times: the
staging copy that software writes, the pending copy and the active copy.
Writing 1 to CTRL.COMMIT snapshots the staging copy and starts the check. The
snapshot includes the WIN_EN bit of the same CTRL write. A snapshot that passes
becomes the pending copy, replacing any pending copy not yet applied, and later
staging writes cannot disturb it. At the next frame boundary the pending copy
becomes active. A snapshot that fails sets STATUS.REJECT and IRQ_STATUS.REJECT
and leaves the pending and active copies alone. A check that passes clears
STATUS.REJECT. Writing COMMIT while a check runs abandons that check and starts
a new one on a new snapshot. RING_RD, IRQ_STATUS, IRQ_ENABLE, CTRL.GO, the
window table and the counters act on the write and never start a check.

The check ends within 64 cycles of the snapshot. With ``SWEEP_LEN = (SKIP + N)
x 2R``, it rejects:

* LOG_N outside 8 to ``log2(N_MAX)``,
* LOG_R outside 3 to 5,
* SWEEPS outside 1 to 256,
* SKIP below SKIP_MIN (24),
* RATE = 0, F0 outside ``2^28`` to ``7 x 2^28``, or ``F0 + RATE x (SWEEP_LEN -
  1)`` (an exact integer, without wraparound) above ``7 x 2^28``,
* ``2 x (|FIR[0]| + ... + |FIR[15]|)`` above ``2^17``,
* BG_HI of ``N/2`` or more, or BG_HI below BG_LO,
* ECHO_K = 0,
* RING_STRIDE below the entry size ``0x1000 + NUM_CHANNELS x 2N`` bytes, or
  ``RING_BASE + 16 x RING_STRIDE`` above ``2^32``.

The reset configuration passes the check at every NUM_CHANNELS and N_MAX.

Start, stop and frame boundaries
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Setting GO while the block is idle commits the staging copy, waits for its
check and starts only if it passes. If it fails, GO clears and REJECT is set.
The first frame after GO therefore uses the configuration that was staged
when GO was written. Its first ``o_sweep`` strobe comes within 40 cycles of
the end of the check. Clearing GO before the check of a start has ended
cancels the start, and a snapshot that passes still becomes the pending copy.

Clearing GO lets the current frame send all its sweeps, and no new frame
starts. The next frame is decided at its boundary, so a GO clear accepted 26
cycles or fewer before its first strobe lets that frame run too. ``o_tx_en``
falls after the frame's last sample. The block then finishes the frame (the
filters run on zero input until its last record sample has been accumulated),
processes and writes it, waits for every write response, clears STATUS.BUSY
and sets IRQ_STATUS.IDLE. Setting GO again before the block is idle is acted
on as a start from idle once it is idle, and the staging copy is snapshotted
then. A GO whose check fails returns to idle without an IDLE interrupt.

Frame numbers count every frame started after reset, from zero, whether it is
written, dropped, overrun or discarded for a gap.

Bank sets, overruns and gaps
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The block holds two bank sets. A frame accumulates into one set, and the set
passes to the processing chain when the frame's last record sample has been
added. It returns to the accumulator when the FFT has read the set's last
word. A frame whose first decimated sample reaches the accumulator while no
set is free is not accumulated: OVERRUNS increments and IRQ_STATUS.OVERRUN is
set. The laser keeps sweeping and the next frame tries again.

A frame is incomplete when ``i_adc_valid`` was low in a cycle whose sample
belongs to one of the frame's product samples on any channel, that is in a
cycle ``s0 + t + DELAY[c]`` for any channel ``c`` and any sample ``t`` of any of
its sweeps (``s0`` the sweep's strobe). An incomplete frame is discarded
before the chain: GAPS increments, IRQ_STATUS.GAP is set and its set returns
to the accumulator. The filters take the missing sample as zero, and the next
frame runs normally. A gap in a frame that overruns counts as an overrun only.

A sample is clipped when its code is 0 or 4,095. The clip count of channel
``c`` in a frame counts its clipped samples in the cycles ``s0 + t +
DELAY[c]`` of the frame's sweeps, with ``i_adc_valid`` high. CLIPS counts the
same samples of every frame, whatever becomes of the frame.

Ring and records
----------------

When a frame's set passes to the chain, the frame claims the ring entry at
index RING_WR plus the number of frames claimed but not completed. If that
would make 17 entries outstanding (claimed minus RING_RD, modulo 32), the
frame is dropped whole: DROPS increments, IRQ_STATUS.DROP is set, nothing is
written, and its set returns to the accumulator. A RING_RD write in the cycle
of a claim is seen from the next cycle.

The ring has 16 entries. Entry ``i`` starts at ``RING_BASE + i x
RING_STRIDE``. Indices RING_RD and RING_WR count modulo 32 and select entry
``index mod 16``. Software owns RING_RD and must not move it past RING_WR.
Every word is 64 bits, little endian. Only the areas listed are written, and
every bit of a written word that is not listed is zero.

.. list-table:: Entry layout
   :header-rows: 1

   * - Offset
     - Size
     - Contents
   * - 0x0000
     - 8 words
     - descriptor
   * - 0x0040 + 0x40 c
     - 8 words
     - header of channel ``c``
   * - 0x1000 + 2N c
     - ``N/4`` words
     - profile of channel ``c``: bin ``k`` is the binary32 value at byte ``4k``

.. list-table:: Descriptor
   :header-rows: 1

   * - Word
     - Bits
     - Field
   * - 0
     - 31:0
     - frame number
   * - 0
     - 32
     - VALID, the entry is complete
   * - 0
     - 33
     - ERROR, a write of this entry had a non-OKAY response
   * - 0
     - 34
     - WIN_EN
   * - 0
     - 39:36
     - LOG_N
   * - 0
     - 42:40
     - LOG_R
   * - 0
     - 44:43
     - zero
   * - 0
     - 50:48
     - NUM_CHANNELS - 1
   * - 0
     - 63:55
     - SWEEPS
   * - 1
     - 31:0
     - F0
   * - 1
     - 63:32
     - RATE
   * - 2
     - 11:0
     - SKIP
   * - 2
     - 27:16
     - BG_LO
   * - 2
     - 43:32
     - BG_HI
   * - 2
     - 55:48
     - ECHO_K
   * - 3
     - 15:0
     - GAPS_BEFORE, frames discarded for gaps between the previous frame that reached the chain and this frame (stops at 65,535)
   * - 3
     - 31:16
     - OVERRUNS_BEFORE, frames overrun between the previous frame that reached the chain and this frame (stops at 65,535)
   * - 4 + c/2
     - 32 (c mod 2) + 31 to 32 (c mod 2)
     - clip count of channel ``c``

"Reached the chain" means the set passed to the chain, so a frame dropped on
a full ring resets both counts too. The clip count words of channels from
NUM_CHANNELS up are zero.

.. list-table:: Channel header
   :header-rows: 1

   * - Word
     - Bits
     - Field
   * - 0
     - 31:0
     - noise mean, binary32
   * - 0
     - 34:32
     - channel
   * - 0
     - 42:40
     - number of echoes listed, 0 to 4
   * - 0
     - 52:48
     - headroom ``h``
   * - 4 + j
     - 31:0
     - power of echo ``j`` (0 is the largest), binary32
   * - 4 + j
     - 49:32
     - POS of echo ``j`` in 1/64 bin

Words 1 to 3 and the words of echoes that are not listed are zero.

Write order
~~~~~~~~~~~

When a frame claims an entry, the block first writes the descriptor with VALID
clear and waits for its response. Its other bits are free. It then writes the
headers and the profiles as they are produced, in an order that is not
specified. After every one of those writes has its response, it writes the
descriptor with VALID set. The response to that write advances RING_WR,
increments FRAMES and sets IRQ_STATUS.FRAME. If any write of the entry, the
final descriptor included, had a non-OKAY response, BUS_ERRORS increments once
for the entry and IRQ_STATUS.BUS_ERROR is set. The final descriptor has ERROR
set when any earlier write of the entry failed. A failure of the final
descriptor itself cannot appear in its own data. The ring keeps going. Entries
complete in the order of their claims.

Every write is an INCR burst of 64-bit beats (``awsize`` 3, ``wstrb`` all
ones) of at most 16 beats that never crosses a 4 KiB boundary. All bursts
carry ID 0, ``awcache`` 0b0011, ``awprot`` 0 and ``awlock`` 0. Up to 32 bursts
may be outstanding. Write data follows the order of the addresses.

Throughput
----------

The chain processes one frame at a time, channel by channel with no gap, in
about ``(C + 1) x N`` cycles plus its pipeline latency on a bus that keeps
up. The bank reads, the window, the FFT and the echo unit form one pipeline
that holds while the memory port cannot take data, so a slow bus loses
nothing. A frame shorter than the chain's time finds no free set and is
counted as an overrun. When N falls from one frame to the next, the FFT waits
``N_old - N_new`` cycles before it reads the new frame, so two frames never
meet in its stages.

At ``C = 8``, ``N = 4,096``, ``D = 16`` and ``SKIP = 64`` a frame of one sweep
lasts 66,560 cycles and the chain needs about 36,900.

Interrupts
----------

An event sets its IRQ_STATUS bit. Writing 1 to a bit clears it. When an event
and a clear of the same bit fall in one cycle, the bit stays set. ``o_irq`` is
high while ``IRQ_STATUS & IRQ_ENABLE`` is non-zero.

Where requests meet
-------------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Requests
     - Outcome
   * - A register read and write to one address in the same cycle
     - the read returns the value before the write
   * - A counter write and an increment in one cycle
     - the counter becomes the increment (the event is kept)
   * - RING_RD written as a frame claims an entry
     - the claim uses the old value
   * - COMMIT while a check runs
     - the running check is abandoned and a new one starts
   * - COMMIT while a pending copy waits
     - a passing snapshot replaces the pending copy
   * - A staged register written in the cycle of a frame boundary
     - the write changes the staging copy only, and the boundary applies the pending copy as it was
   * - COMMIT written in the cycle of a frame boundary
     - the boundary applies the pending copy that was there before the COMMIT, if any
   * - A window table write in the cycle in which GO is written from idle
     - the order is that of the AXI4-Lite port, which takes one write at a time: a table write accepted before the GO write is stored, one after it is refused
   * - GO cleared and set again before idle
     - the block restarts from idle with a new commit
   * - An IRQ_STATUS clear and a new event on one bit
     - the bit stays set
   * - BREADY held low
     - BVALID and BRESP hold until taken. Every accepted write takes effect once, in the order accepted, with one response each, in order
   * - RREADY held low
     - RVALID and RDATA hold until taken, and no further read is accepted meanwhile
