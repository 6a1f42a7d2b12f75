Bichir-LRP interface specification
==================================

Bichir-LRP drives eight emitter bits with a maximal-length code and correlates
eight 12-bit receiver streams against it. After a programmed number of code
periods it writes, for every beam, a background-subtracted profile, a
range-corrected profile and a header with block exponents, background, noise
and an echo list into one entry of a descriptor ring in system memory. You
control it through AXI4-Lite registers and receive one interrupt per frame.

This page is the contract at the ports and registers. Everything a testbench
needs to predict the block bit for bit is stated here.

Ports
-----

The block has one clock and one synchronous, active-low reset. All inputs are
sampled and all outputs change on the rising edge of ``i_clk``.

.. list-table::
   :header-rows: 1
   :widths: 22 8 10 60

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``i_clk``
     - in
     - 1
     - clock, 450 MHz in the reference flow
   * - ``i_rst_n``
     - in
     - 1
     - synchronous reset, active low
   * - ``i_adc_valid``
     - in
     - 1
     - a new sample is present on every beam
   * - ``i_adc_data``
     - in
     - 8 x 12
     - packed, beam ``b`` in bits ``[12b+11:12b]``, unsigned
   * - ``o_emit``
     - out
     - 8
     - emitter bits, registered, all eight equal
   * - ``i_axil_aw*``, ``i_axil_w*``, ``o_axil_b*``
     - 
     - 
     - AXI4-Lite write channels, 12-bit address, 32-bit data
   * - ``i_axil_ar*``, ``o_axil_r*``
     - 
     - 
     - AXI4-Lite read channels
   * - ``o_axi_aw*``, ``o_axi_w*``, ``i_axi_b*``
     - 
     - 
     - AXI4 write master, 32-bit address, 64-bit data, 4-bit ID
   * - ``o_irq``
     - out
     - 1
     - interrupt, level, active high

The AXI4-Lite slave has ``awaddr``, ``awprot``, ``wdata``, ``wstrb``,
``bresp``, ``araddr``, ``arprot``, ``rdata`` and ``rresp`` with the usual
valid and ready signals. The AXI4 master drives ``awid``, ``awaddr``,
``awlen``, ``awsize``, ``awburst``, ``awlock``, ``awcache``, ``awprot``,
``wdata``, ``wstrb`` and ``wlast`` and receives ``bid`` and ``bresp``. It has
no read channels.

Top-level parameters
~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Parameter
     - Default
     - Meaning
   * - ``BLR_ECHO``
     - 1
     - 0 leaves out the echo detector; every echo count is then zero
   * - ``BLR_RCORR``
     - 1
     - 0 leaves out range correction; every ``p2`` mantissa and ``E2`` is then zero
   * - ``M_MAX``
     - 12
     - largest supported code degree, reduced only for layout runs. A build with ``M_MAX`` below 12 rejects m above ``M_MAX`` and captures at most ``2^M_MAX`` samples per beam in a diagnostic frame

Reset
~~~~~

While ``i_rst_n`` is low, ``o_axil_awready``, ``o_axil_wready``,
``o_axil_arready``, ``o_axil_bvalid``, ``o_axil_rvalid``, ``o_axi_awvalid``,
``o_axi_wvalid`` and ``o_axi_bready`` are low, ``o_irq`` is low and ADC
samples are ignored. Every register returns to its reset value. ``o_emit`` is
registered and takes its reset value (low) from the cycle after the first
reset edge, so the clock must run during reset to blank the emitter. One cycle
of reset is enough. A reset in mid-operation abandons the frame in flight and
every write in flight. Because AXI requires both ends of an interface to share
one reset, the memory subordinate must be reset together with the block. Bank
contents are not relied upon after reset. In the first cycle after ``i_rst_n``
rises, the register port accepts a transfer. The block is then idle, so ADC
samples are ignored until a start.

Timebase
--------

While the block runs, all timing counts clock cycles, because the clock is
the ADC sample clock and light in flight does not pause. Cycle ``t`` is the
``t``-th rising edge of ``i_clk``. The emitter and the receive side advance
in every cycle from the start of the first guard until the emitter stops,
whether ``i_adc_valid`` is high or not, and the receive side goes on after
the emitter stops until the receive windows of the last frame have closed
for every beam. ``e(t)`` is the value of ``o_emit``
in cycle ``t``, and ``x_b(t)`` is the sample of beam ``b`` on ``i_adc_data``
in cycle ``t``. A sample is taken only in a cycle in which ``i_adc_valid`` is
high.

Code
~~~~

The code has degree ``m`` (CFG_MODE.M, 7 to 12) and period ``N = 2^m - 1``
chips. Its characteristic polynomial is ``x^m + t_{m-1} x^{m-1} + ... + t_1 x
+ t_0`` with ``t_i`` in bit ``i`` of CFG_POLY. Bits ``m`` and above of CFG_POLY
are ignored, so the integer value of a ``galois`` polynomial can be written as
it is. The code bits follow the recurrence::

    a[k+m] = t_0 a[k] ^ t_1 a[k+1] ^ ... ^ t_{m-1} a[k+m-1]

The LFSR state of chip ``k`` is ``S[k] = sum over i of a[k+i] 2^i`` for ``i``
from 0 to ``m-1``, so ``a[k]`` is bit 0 of ``S[k]`` and::

    S[k+1] = (S[k] >> 1) | (parity(S[k] & POLY) << (m-1))

The start state for CFG_PHASE = ``p`` is the state reached after ``p`` steps
from ``S = 1``. Every period starts at chip 0 with the start state.

A chip lasts CFG_MODE.CHIP_DIV (``D`` = 1, 2, 4 or 8) cycles and a period
lasts ``N x D`` cycles. The emitter sends chip ``k`` of the code as
``e(t) = a[k]`` in each of its ``D`` cycles.

Frames and guard periods
~~~~~~~~~~~~~~~~~~~~~~~~

A frame is CFG_PERIODS whole periods, back to back. When the block starts from
idle, and whenever the active configuration changes M, POLY, PHASE, CHIP_DIV
or CTRL.DIAG, the block first transmits a guard of ``G`` whole periods of the
new code that are not accumulated. ``G`` is the smallest number of new periods
(at least one) whose length is at least the period length ``N x D`` of the
configuration that was active before. After reset that previous length is
zero, so ``G = 1``. A longer guard after a change to a shorter code keeps
returns of the old code, which arrive for up to one old period, out of the
first frame. Frames then follow each other without gaps while CTRL.GO stays
set.

The emitter is low while the block is idle. The first cycle of the guard is
the cycle after the configuration check has passed and the start has been
decided, and it carries chip 0 of the new code.

Receive alignment and lags
~~~~~~~~~~~~~~~~~~~~~~~~~~

The receive side uses the same chip stream, exactly ``DMAX = 64`` cycles
behind the emitter, and every beam's samples and valid bits pass a delay line
of ``DMAX - DELAY[b]`` cycles that shifts in every cycle. Together this gives
one rule. For frame ``f``, let ``DELAY_f[b]`` be DELAY[b] of the frame's
active copy. Cycle ``t`` of beam ``b`` is in the receive window of frame
``f`` when the emitter cycle ``t - DELAY_f[b]`` lies in an accumulated period
of frame ``f``. Its sample ``x_b(t)`` is then added into the bank word of the
chip that the emitter sent in that cycle.

A return that reaches the ADC ``DELAY[b] + L x D`` cycles after its chip was
sent therefore lands at lag ``L``. Lags run from 0 to ``N - 1``, and one lag
is one chip, a range bin of ``c / (2 f_s) x D`` (0.333 m to 2.67 m at 450
MHz). DELAY[b] is the fixed distance offset of each beam (Fully digital
intensity modulated LIDAR, section 5.1).

The receive window of a frame holds exactly ``PERIODS x N x D`` cycles of
every beam, and a complete frame places the sample of each of them in one
bin. Because each frame uses its own DELAY, a DELAY change between two frames
can make their windows of one beam overlap by up to 63 cycles, or leave up to
63 cycles that lie in no window. A cycle in two windows belongs to both
frames. A valid sample equal to 0 or 4095 in a receive window counts as
clipped, once for every frame whose window holds it (in the frame's header and
in CLIP[b]), in an overrun, dropped or incomplete frame too, and in a
diagnostic frame also past the captured samples. A cycle without valid is
never counted as clipped.

Incomplete frames
~~~~~~~~~~~~~~~~~

A frame whose receive window, for any beam, contains a cycle in which
``i_adc_valid`` is low is incomplete. The data on ``i_adc_data`` in such a
cycle is ignored. An incomplete frame that was being accumulated is discarded
before the processing chain: it claims no ring entry, writes nothing, does
not advance RING_WR, and its bank set is free again as soon as the last write
of the frame has retired. It increments GAPS and sets STATUS.GAP and
IRQ_STATUS.GAP, all three in one cycle, after the last cycle of the frame's
windows and at most 100 cycles after the frame's last emitter cycle. A
diagnostic frame follows the same rule.

An incomplete frame keeps its frame number, as an overrun or dropped frame
does, so the next written frame shows the gap in its frame number. The
discard itself starts no guard, because the code has not changed, and the
next frame is accumulated normally. A configuration change at that boundary
starts a guard as usual. An overrun frame is counted as an overrun only,
whatever its samples. A cycle without valid has no effect when it lies in no
frame's receive window for any beam. That includes every cycle while the
block is idle, and every guard cycle past the windows of the frame before the
guard. A cycle without valid that lies in the windows of two frames makes
both incomplete.

Correlation
~~~~~~~~~~~

For one beam, let ``x[k]`` be the sum over the frame of all samples
accumulated into chip ``k`` (``k`` = 0 to ``N - 1``). The block computes the
exact circular correlation with the bipolar replica::

    r(d) = sum over k of x[k] (2 a[k - d] - 1),   indices modulo N

A lone echo of amplitude ``A`` at lag ``L`` gives ``A (N+1)/2`` at lag ``L``
and zero elsewhere, and a constant background ``B`` per chip adds exactly
``B`` at every lag. ``r(d)`` is an integer with ``|r(d)| < 2^39``.

Post-processing
---------------

All values below are per beam and frame. ``F = 40`` is the number of fraction
bits of the mean and noise.

Background and noise
~~~~~~~~~~~~~~~~~~~~

The background window is the lags ``BG_LO`` to ``BG_HI`` of WIN, with
``W = BG_HI - BG_LO + 1`` lags.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Quantity
     - Definition
   * - ``sum``
     - sum of ``r(d)`` over the window
   * - ``mean``
     - ``sum / W``, exact
   * - ``mean_t``
     - ``floor(sum x 2^F / W) / 2^F``, the mean truncated toward minus infinity to F fraction bits
   * - ``v_t(d)``
     - ``r(d) - mean_t``, exact in units of ``2^-F``
   * - ``noise_t``
     - ``floor(2^F x (sum over the window of |v_t(d)|) / W) / 2^F``

The header reports ``mean_t`` and ``noise_t``. ``noise_t`` is the mean
absolute deviation over the window, computed from the truncated mean so that
the hardware and the model agree bit for bit.

Profiles and exponents
~~~~~~~~~~~~~~~~~~~~~~

An echo of amplitude ``A`` correlates to ``A x 2^(m-1)``, so the profiles are
given in amplitude units. For the exact value ``v(d) = r(d) - mean``:

* the background-subtracted profile is ``p1(d) = v(d) / 2^(m-1)``,
* the range-corrected profile is ``p2(d) = p1(d) x d^2``.

Each profile is reported as signed 32-bit mantissas with one exponent per
beam and frame, ``p ~ M x 2^E``. With a shift ``s >= 0``::

    M1(d) = RNE(v(d) / 2^s1),          E1 = s1 - (m - 1)
    M2(d) = RNE(v(d) x d^2 / 2^s2),    E2 = s2 - (m - 1)

``RNE`` rounds the exact rational value to the nearest integer, ties to even.
``s1`` (``s2``) is the smallest shift at which every mantissa of the profile
lies in ``-2^31`` to ``2^31 - 1``. The shift is never negative, so a profile is
never finer than one correlation LSB. ``s1`` is 0 to 10 and ``s2`` is 0 to 34.
Lag 0 of ``p2`` is always zero.

The hardware carries ``mean_t`` and therefore computes ``v_t(d) = v(d) +
delta`` with ``0 <= delta < 2^-F``. It rounds exactly by this rule: a value
whose discarded part (the low ``s`` integer bits and the F fraction bits, in
correlation LSB) lies in ``[2^(s-1), 2^(s-1) + 2^(24-F))`` is an exact tie and
rounds to even; every other value rounds to nearest. This is exact because
``delta x d^2 < 2^(24-F)`` and every exact value that is not a tie is at least
``1/(2W)`` correlation LSB from a tie. The same window applies at every shift
and to both profiles.

Echo list
~~~~~~~~~

A lag ``d`` is a local maximum when ``r(d) > r(d-1)`` and ``r(d) >= r(d+1)``,
where lags 0 and ``N - 1`` are neighbors. It is an echo when also
``v_t(d) > ECHO_K x noise_t``, with ECHO_K in noise units. The list holds
the four echoes with the largest ``r(d)``, largest first, and among equal
values the lower lag first.

For each listed echo, with ``y-``, ``y0`` and ``y+`` the values ``r(d-1)``,
``r(d)`` and ``r(d+1)``, the sub-bin offset in 1/256 bin is::

    OFF = sign(y+ - y-) x floor(128 x |y+ - y-| / (2 y0 - y- - y+))

which is the parabolic vertex truncated toward zero, in ``-128`` to ``128``.
The echo position is ``d + OFF/256`` bins. The echo amplitude is ``M1(d)``,
in the units of the background-subtracted profile.

Registers
---------

Registers are 32 bits wide at byte addresses on the AXI4-Lite port. Reads of
unmapped addresses return zero and writes to them are ignored. Every response
is OKAY. A write takes effect before its response is sent. Write strobes
select bytes of read-write fields. A write to a counter clears it whatever the
data. In the access column, RW is read-write, RO read only, W1C write one to
clear, and S marks a field that goes to the staging copy of the frame
configuration.

.. list-table::
   :header-rows: 1
   :widths: 8 16 10 10 12 44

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
     - ``0xB1C4`` in 31:16, version 1 in 15:12, M_MAX in 7:4, BLR_RCORR in 1, BLR_ECHO in 0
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
     - CTRL.DIAG
     - 2
     - RW, S
     - 0
     - alignment pattern and raw capture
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
     - frames are being timed
   * - 
     - STATUS.GAP
     - 5
     - RO
     - 0
     - an incomplete frame was discarded since GAPS was last written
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
     - BUS_ERRORS
     - 31:0
     - RO, clear
     - 0
     - entries with at least one non-OKAY write response
   * - 0x01C
     - GAPS
     - 31:0
     - RO, clear
     - 0
     - incomplete frames discarded because of a cycle without ADC valid
   * - 0x020 + 4b
     - CLIP[b]
     - 31:0
     - RO, clear
     - 0
     - clipped samples of beam ``b``, wrapping
   * - 0x040
     - IRQ_STATUS
     - 6:0
     - W1C
     - 0
     - FRAME 0, BUS_ERROR 1, DROP 2, OVERRUN 3, REJECT 4, IDLE 5, GAP 6
   * - 0x044
     - IRQ_ENABLE
     - 6:0
     - RW
     - 0
     - ``o_irq`` is high while any enabled status bit is set
   * - 0x080
     - CFG_MODE.M
     - 3:0
     - RW, S
     - 12
     - code degree ``m``
   * - 
     - CFG_MODE.CHIP_DIV
     - 11:8
     - RW, S
     - 1
     - samples per chip ``D``
   * - 0x084
     - CFG_PERIODS
     - 16:0
     - RW, S
     - 64
     - periods per frame
   * - 0x088
     - CFG_POLY
     - 12:0
     - RW, S
     - 0x1053
     - polynomial coefficients, bits ``m`` and above ignored
   * - 0x08C
     - CFG_PHASE
     - 11:0
     - RW, S
     - 0
     - start phase of every period
   * - 0x090
     - WIN.BG_LO
     - 11:0
     - RW, S
     - 3840
     - first lag of the background window
   * - 
     - WIN.BG_HI
     - 27:16
     - RW, S
     - 4094
     - last lag of the background window
   * - 0x094
     - ECHO_K
     - 11:0
     - RW, S
     - 6
     - echo threshold in noise units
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
     - 0x41
     - bytes between entries, bits 11:0 read zero
   * - 0x0A0 + 4b
     - DELAY[b]
     - 5:0
     - RW, S
     - 0
     - distance offset of beam ``b`` in cycles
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

Staged fields read back the staging copy, not the active one.

Configuration, commit and check
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The frame configuration (every field marked S) exists three times: the staging
copy that software writes, the pending copy and the active copy. Writing 1 to
CTRL.COMMIT snapshots the staging copy and starts the check. The snapshot
includes the DIAG bit of the same CTRL write. A snapshot that passes becomes
the pending copy, replacing any pending copy not yet applied. Later staging
writes cannot disturb it. At the next frame boundary the pending copy becomes
active, and every frame carries its own active copy through the chain to its
ring entry. A snapshot that fails sets STATUS.REJECT and IRQ_STATUS.REJECT and
leaves the pending and active copies alone. A check that passes clears
STATUS.REJECT.

Writing COMMIT while a check runs abandons that check and starts a new one on
a new snapshot. RING_RD, IRQ_STATUS, IRQ_ENABLE, CTRL.GO and the counters act
on the write and never start a check.

The check takes ``N + 8`` cycles or fewer after the snapshot. It rejects:

* M outside 7 to 12,
* CHIP_DIV not 1, 2, 4 or 8,
* PERIODS of zero or above 65,536, or ``PERIODS x D`` above 65,536,
* PHASE of ``N`` or more,
* BG_HI of ``N`` or more, or BG_HI below BG_LO,
* RING_STRIDE below the entry size of 0x41000 bytes, or ``RING_BASE + 16 x
  RING_STRIDE`` above ``2^32``,
* a frame shorter than ``8 x t_x(m) + W`` samples, where ``PERIODS x N x D``
  is the frame length and ``t_x`` is tabulated below,
* a POLY whose LFSR, started at state 1, does not first return to state 1
  after exactly ``N`` steps.

.. list-table:: Transform slot
   :header-rows: 1

   * - m
     - 7
     - 8
     - 9
     - 10
     - 11
     - 12
   * - ``t_x(m)`` in cycles
     - 384
     - 544
     - 896
     - 1,728
     - 3,584
     - 7,424

``t_x(m)`` is the share of one beam in the processing of a frame, including
the transform, the three passes of the last beam and the pipeline drains. A
frame without DIAG that passes the check is processed within one frame on a
bus that is always ready. At m = 12 with the default window the shortest
accepted frame is 15 periods at ``D = 1``, the same as under the rule of
``(m + 2) x 2^m / 8`` cycles per transform, because frame lengths are
multiples of 4,095.

Start, stop and frame boundaries
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Setting GO while the block is idle commits the staging copy, waits for its
check and starts only if it passes. If it fails, GO clears and REJECT is set.
The first frame after GO therefore always uses the configuration that was
staged when GO was written. Clearing GO before the check of a start has ended
cancels the start, and a snapshot that passes still becomes the pending copy.

A frame boundary is the end of a frame or of a guard. A pending copy becomes
active at the next boundary. A copy whose check has not finished at a
boundary waits for a later boundary. A new active copy that changes M, POLY,
PHASE, CHIP_DIV or DIAG starts a guard. Other changes (PERIODS, WIN, ECHO_K,
DELAY and the ring) apply to the next frame without a guard.

Clearing GO stops the emitter at the end of the current frame, which is still
processed and written, or discarded if it is incomplete. Clearing GO during a
guard stops the guard at once, so ``o_emit`` is low from the fourth cycle
after the write that clears GO is accepted, and the frame before the guard, if
any, is still completed under the same rule. Otherwise ``o_emit`` is low from
the first cycle after the emitter stops. The receive side runs on until the
last frame's windows have closed for every beam, so a cycle without valid in
that time still makes the frame incomplete. The block then finishes the frames
in the chain, waits for every write response, clears STATUS.BUSY and sets
IRQ_STATUS.IDLE. A discard of the last frame is counted before IDLE is set.
Setting GO again before the block is idle is acted on as a start from idle
once it is idle. STATUS.BUSY does not cover the check that follows GO from
idle, so a GO whose check fails returns to idle without an IDLE interrupt.

Overruns and drops
~~~~~~~~~~~~~~~~~~

Two bank sets alternate between accumulating a frame and being processed. If
a frame starts while no set is free, the frame is timed and transmitted as
usual but not accumulated. It is counted in OVERRUNS and sets
IRQ_STATUS.OVERRUN, and the next frame tries again. A set becomes free when the
output pass of its last beam has read its last word. After a change to a
shorter code, the last frame of the old code can still be in the chain when
the second frame of the new code starts, so that frame can be an overrun.

When an accumulated frame passes to the processing chain it claims the ring
entry at index RING_WR plus the number of frames claimed but not completed.
If that would make 17 entries outstanding (claimed minus RING_RD, modulo 32),
the frame is dropped whole, counted in DROPS, sets IRQ_STATUS.DROP and writes
nothing. A RING_RD write in the cycle of a claim is seen from the next cycle.

Frame numbers count every frame that the emitter times after reset, starting
at zero, including overrun and dropped frames. Guards are not frames.

Ring and records
----------------

The ring has 16 entries. Entry ``i`` starts at ``RING_BASE + i x
RING_STRIDE``. Indices RING_RD and RING_WR count modulo 32 and select entry
``index mod 16``. Software owns RING_RD and must not move it past RING_WR.
All words are 64 bits, little endian.

.. list-table:: Entry layout
   :header-rows: 1

   * - Offset
     - Size
     - Contents
   * - 0x0000
     - 16 bytes
     - descriptor
   * - 0x0080 + 0x80 b
     - 128 bytes
     - header of beam ``b``
   * - 0x1000 + 0x8000 b
     - 8 bytes per lag
     - profile of beam ``b``, lag ``d`` at byte ``8d``

.. list-table:: Descriptor (unlisted bits zero)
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
     - DIAG, the profiles hold raw samples
   * - 0
     - 43:40
     - M
   * - 0
     - 51:48
     - CHIP_DIV
   * - 1
     - 16:0
     - PERIODS
   * - 1
     - 43:32
     - BG_LO
   * - 1
     - 59:48
     - BG_HI

.. list-table:: Beam header (16 words, unlisted bits zero)
   :header-rows: 1

   * - Word
     - Bits
     - Field
   * - 0
     - 7:0
     - E1, signed
   * - 0
     - 15:8
     - E2, signed
   * - 0
     - 18:16
     - number of echoes, 0 to 4
   * - 0
     - 26:24
     - beam
   * - 0
     - 59:32
     - clipped samples of the frame
   * - 1
     - 63:0
     - integer part of ``mean_t``, ``floor(mean_t)``, signed
   * - 2
     - 39:0
     - fraction of ``mean_t``, ``(mean_t - floor(mean_t)) x 2^40``
   * - 3
     - 63:0
     - integer part of ``noise_t``
   * - 4
     - 39:0
     - fraction of ``noise_t``
   * - 8 + j
     - 11:0
     - lag ``d`` of echo ``j`` (0 is the largest)
   * - 8 + j
     - 31:16
     - OFF of echo ``j``, signed, 1/256 bin
   * - 8 + j
     - 63:32
     - amplitude ``M1(d)`` of echo ``j``

Echo words past the number of echoes are zero.

A profile word holds ``M1(d)`` in bits 31:0 and ``M2(d)`` in bits 63:32.
Lags 0 to ``N - 1`` are written, and the word at ``N`` is not.

Write order
~~~~~~~~~~~

When a frame claims an entry, the block first writes the descriptor with VALID
clear and waits for its response. Its other bits are free. It then writes the
profiles and headers as they are produced, in an order that is not specified.
After every one of those writes has its response, it writes the descriptor
with VALID set. The response to that write advances RING_WR, increments FRAMES
and sets IRQ_STATUS.FRAME. If any write of the entry, the final descriptor
included, had a non-OKAY response, the final descriptor has ERROR set (where
it still arrived), BUS_ERRORS increments and IRQ_STATUS.BUS_ERROR is set. The
ring keeps going.

Every write is an INCR burst of 64-bit beats (``awsize`` 3, ``wstrb`` all
ones) of at most 16 beats that never crosses a 4 KiB boundary. All bursts
carry ID 0, ``awcache`` 0b0011, ``awprot`` 0 and ``awlock`` 0. Up to 32 bursts
may be outstanding. Write data follows the order of the addresses.

Diagnostics
-----------

With CTRL.DIAG active, the emitter carries the alignment pattern of the
M-sequence CW lidar thesis (chapter 7, Test 1) instead of the code. It is ten
groups of ten chips, group ``k`` (``k`` = 1 to 10) holding ``10 - k`` zeros
followed by ``k`` ones, repeating every 100 chips and restarting at the start
of every frame and guard. Frame and guard timing are those of the code.

A diagnostic frame stores, for every beam, the first ``min(4096, PERIODS x N
x D)`` samples that the receive rule above assigns to the frame. Sample ``i``
is written as a 16-bit word at byte ``2i`` of the beam's profile area, the
12-bit value in bits 11:0. A last partial word is padded with zeros. The
header of a diagnostic frame carries only the beam and the clip count. The
descriptor has DIAG set.

A diagnostic frame takes about ``8 x min(4096, PERIODS x N x D)`` cycles to
write, so a shorter one is followed by overruns.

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
   * - GO cleared during a guard
     - the guard stops at once and no frame is written
   * - GO cleared and set again before idle
     - the block restarts from idle with a new commit
   * - An IRQ_STATUS clear and a new event on one bit
     - the bit stays set
   * - A staged register written in the cycle of a frame boundary
     - the write changes the staging copy only, and the boundary applies the pending copy as it was
   * - COMMIT written in the cycle of a frame boundary
     - the boundary applies the pending copy that was there before the COMMIT, if any, and the new snapshot is checked afterwards and can become active at a later boundary
   * - BREADY held low
     - BVALID and BRESP hold until taken. Every accepted write takes effect once, in the order accepted, with one response each, in order. How many writes are accepted ahead of a held response is free.
   * - RREADY held low
     - RVALID and RDATA hold until taken, and no further read is accepted meanwhile. A write accepted while a read response waits takes effect, and the held RDATA does not change.
   * - A cycle without ADC valid in the last cycle of a receive window of any beam
     - the frame is incomplete and is discarded
   * - A cycle without ADC valid in the first cycle after the windows of every beam of a frame have ended
     - no effect on that frame (it can still make the next frame incomplete)
   * - A cycle without ADC valid in the windows of two frames (different DELAY values, or a DELAY change)
     - both frames are incomplete and GAPS counts two
   * - A cycle without ADC valid after GO is cleared, inside the last frame's windows
     - the last frame is incomplete and is discarded, before IDLE is set
   * - A GAPS write and a discard in one cycle
     - GAPS becomes one and STATUS.GAP stays set
