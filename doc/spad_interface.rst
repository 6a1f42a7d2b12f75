SPAD histogram processor interface specification
=================================================

The SPAD histogram processor serves a pulsed direct time-of-flight receiver
whose SPAD pixels are read by time-to-digital converters (TDCs) with the
first-photon method. In every laser shot each channel reports at most one
timestamp, the first photon after its gate opened. The block schedules the
shots with stepped gate delays, histograms the timestamps of every channel
over a frame of shots, corrects the histograms exactly for the gate schedule
and for first-photon pile-up, lists up to four echoes per channel and writes
histograms, rates and echo lists into a descriptor ring in system memory.

The method follows the SPAD time-of-flight thesis, chapter 5: the first-photon
method (5.1.1), histograms over many shots (5.1.4), the delayed measurement
window with weighted delay steps (5.2.1 to 5.2.4) and multi-object detection
(5.3). The 12-bit TDC code comes from its sensor figures (7.1.1).

This page specifies what is seen at the ports and in memory. It is the
reference for the model and the tests.

Ports
-----

There is one clock and one synchronous active-low reset. Every input is
sampled, and every output changes, on the rising edge. A signal is "high in
cycle ``t``" when it is high at the edge that ends cycle ``t``.

.. list-table::
   :header-rows: 1
   :widths: 28 10 62

   * - Port
     - Width
     - Meaning
   * - ``i_clk``, ``i_rst_n``
     - 1
     - clock, synchronous reset (low active)
   * - ``o_shot``
     - 1
     - shot strobe, high for one cycle per shot
   * - ``o_shot_tag``
     - 4
     - shot tag, the number of shots since reset modulo 16 (the first shot has tag 0)
   * - ``o_gate_delay``
     - 12
     - gate delay of the shot in TDC codes
   * - ``o_range_end``
     - 13
     - range end of the shot in TDC codes (1 to 4,096)
   * - ``i_res_valid``
     - 1
     - a shot result is present (no ready)
   * - ``i_res_tag``
     - 4
     - tag of the shot that the result answers
   * - ``i_res_hit``
     - NUM_CHANNELS
     - bit ``c`` is set when channel ``c`` saw a photon
   * - ``i_res_code``
     - 12 x NUM_CHANNELS
     - TDC code of channel ``c`` in bits ``12c + 11`` to ``12c``, counted from the laser shot
   * - ``i_axil_*``, ``o_axil_*``
     - 
     - AXI4-Lite subordinate, 12-bit address, 32-bit data
   * - ``o_axi_aw*``, ``o_axi_w*``, ``i_axi_b*``
     - 
     - AXI4 write manager, 32-bit address, 64-bit data, 4-bit ID, write channels only
   * - ``o_irq``
     - 1
     - interrupt, level, high while an enabled cause is pending

``o_shot_tag``, ``o_gate_delay`` and ``o_range_end`` take their new values in
the strobe cycle and hold them until the next strobe. They are zero after
reset. The AXI port names and widths are those of Bichir-LRP.

The front end fires the laser at the strobe, opens every channel's gate at the
gate delay, closes it at the range end, and returns one result per shot with
the shot's tag. A code is the number of TDC periods from the laser shot.

Top-level parameter
~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Parameter
     - Default
     - Meaning
   * - ``NUM_CHANNELS``
     - 16
     - channels, 1 to 16. Smaller values exist for layout at reduced size.

Reset
~~~~~

While ``i_rst_n`` is low, every ready output is low, the AXI manager drives no
valid, results are ignored and not counted, and every register returns to its
reset value. ``o_shot`` is registered and takes its reset value (low) from the
cycle after the first reset edge, so the clock must run during reset to blank
the laser trigger. One cycle of reset is enough. A reset in mid-frame abandons
every frame in flight, with no further memory writes. The memory subordinate
must be reset with the block, as AXI requires of an interface.

RAM contents are never relied on after reset. For the first 2,048 cycles or so
after reset the block writes zeros into every bank and STATUS.CLEARING is set.
Registers can be read and written meanwhile, and a GO written meanwhile takes
effect when the clearing is done.

Shots, steps and frames
-----------------------

A frame walks the step table in order. Entry ``i`` (``i`` below STEPS) holds a
gate delay ``delay_i`` and a shot count ``g_i``. The frame issues ``g_i``
consecutive shots with gate delay ``delay_i``, then moves to the next entry.
An entry with ``g_i = 0`` is skipped. The frame has ``S = g_0 + ... +
g_(STEPS-1)`` shots. Every shot of the frame has gate delay ``delay_i`` and
range end RANGE_END.

Consecutive strobes of a frame are exactly SHOT_PERIOD cycles apart. The
first strobe of the next frame comes SHOT_PERIOD cycles (of the earlier frame)
after the last strobe of the earlier frame, as long as GO is still set and a
bank set is free. Frames therefore follow each other with no gap.

A frame starts in the cycle before its first strobe. That cycle is the frame
boundary, in which a pending configuration becomes active (see
Configuration). The frame keeps its active configuration all the way to its
ring entry.

Waiting for a set
~~~~~~~~~~~~~~~~~

The block holds two bank sets. A frame accumulates into one set, and the set
then passes to the processing chain and returns clean when the chain is done
with it. If the next frame could start but no set is free, the first strobe
is held until one is (the laser pauses). Every held cycle increments
WAIT_CYCLES and the frame's WAIT field, so WAIT is the number of cycles by
which the first strobe came later than SHOT_PERIOD after the previous
frame's last strobe. The first held cycle of a wait sets
STATUS.WAITED and IRQ_STATUS.WAIT. No frame is lost to a wait.

Result windows
~~~~~~~~~~~~~~

A shot strobed in cycle ``t`` owns the result window of cycles ``t + 1`` to
``t + SHOT_PERIOD``. The windows of a frame tile time, since the next strobe
of the frame comes in cycle ``t + SHOT_PERIOD``, the last cycle of the window.
The window of a frame's last shot also ends SHOT_PERIOD cycles after its
strobe, whether the next frame follows at once or not. The front end must
answer within SHOT_PERIOD cycles of the strobe. A result is handled by the
first matching row:

.. list-table::
   :header-rows: 1
   :widths: 55 45

   * - Result in cycle ``c``
     - Outcome
   * - no window contains ``c`` (idle, waiting for a set, after the last window, or in the cycle of a frame's first strobe)
     - dropped and counted as STRAY
   * - ``i_res_tag`` is not the tag of the window's shot
     - dropped and counted as LATE
   * - the window already accepted a result
     - dropped and counted as EXTRA
   * - otherwise
     - accepted as the shot's result

A shot whose window closes with no accepted result is counted as MISSED. It
is not in the exposure. The register counters see an event of the result port
a few cycles after the result or the window end.

An accepted result adds one to the exposure histogram ``X`` at the shot's
gate bin ``delay >> BIN_SHIFT``. For every channel ``c`` with its hit bit set,
the code is checked against the shot's gate. A code below the gate delay, or
not below RANGE_END, is dropped and counted as OUT_OF_GATE (one per channel
and shot). Any other code adds one to the channel's histogram ``h_c`` at bin
``code >> BIN_SHIFT``. The code of a channel without a hit is ignored.

Because only accepted results enter the exposure, no error at the result port
corrupts a histogram, and the frame is kept. The tag is four bits, so a front end
that answers exactly 16 shots (or a multiple of 16) late has its results
accepted for the wrong shots. Only a front end within SHOT_PERIOD cycles of
the strobe is supported, and one up to 15 shots late is caught.

A frame's counts, which its descriptor reports, are those of its own shots.
Its STRAY count holds the stray results up to and including the cycle of its
own first strobe, counted from the cycle after the last window of the
previous frame when it follows that frame (at once or after a wait), from the
end of reset for the first frame after reset, and from its own frame boundary
for a frame started from idle by GO. Other strays, such as those after the
last frame before a stop, are counted only in the STRAY register.

Bins, exposure and rates
------------------------

A code ``k`` falls into bin ``k >> BIN_SHIFT``. A frame has ``NB = RANGE_END
>> BIN_SHIFT`` bins, 1 to 4,096. For every channel, over the bins ``b`` of
the frame:

* ``E[b] = X[0] + ... + X[b]``, the accepted shots whose gate was open at bin ``b``,
* ``C[b] = h[0] + ... + h[b-1]`` (``C[0] = 0``), the photons before bin ``b``,
* ``A[b] = E[b] - C[b]``, the shots still armed at bin ``b``,
* ``r[b] = round(h[b] x 2^15 / A[b])`` when ``A[b] > 0``, rounded half to even, an unsigned Q1.15 fraction from 0 to 32,768,
* ``r[b] = 0xFFFF`` when ``A[b] = 0``. Such a bin is not observed.

Every count, ``E``, ``C`` and ``A`` fits 16 bits unsigned, since ``S`` is at
most 65,535, and ``A[b] >= h[b]``.

Rate accuracy
~~~~~~~~~~~~~

When the photons of a channel arrive as a Poisson process, a shot that is
still armed at bin ``b`` finds a photon there with a probability ``p[b]``
that depends neither on its gate delay nor on the earlier bins. ``h[b]`` is
then a binomial count of ``A[b]`` trials, and ``r[b] / 2^15`` estimates
``p[b]`` whatever the step table and the pile-up. On the bins that hold
background alone, the block meets its background-rate target in this form:

* Pooled over the observed bins of one step (from the step's gate bin to the
  bin before the next higher gate bin, or to the last bin), the rate ``sum of
  h[b] / sum of A[b]`` is within 4 standard deviations of the mean ``p`` of
  those bins, where one standard deviation is ``sqrt(p x (1 - p) / sum of
  A[b])``.
* In every observed bin, the probability that a binomial count of ``A[b]``
  trials at ``p[b]`` lies at ``h[b]`` or beyond, on the side of the mean where
  ``h[b]`` lies, is above ``10^-7``.

The limit on a single bin is a tail probability rather than a number of
standard deviations, because a frame holds thousands of bins, many of them
armed by only a few shots.

Background rate
~~~~~~~~~~~~~~~

Over the observed bins ``b`` of the background window BG_LO to BG_HI the
block sums ``SH = sum of h[b]`` and ``SA = sum of A[b]``. The background rate
is the unsigned Q1.32 fraction::

    mu = floor(SH x 2^32 / SA)     when SA > 0
    mu = 0, and BG_EMPTY is set,   when SA = 0

The header also reports ``OBSERVED``, the number of observed bins of the
frame, and ``TOTAL``, the sum of ``h[b]`` over all bins.

Detection
---------

Detection uses ``W`` consecutive bins (WIDTH, 1 to 16). The positions are ``p
= 0`` to ``NB - W``. Position ``p`` covers bins ``p`` to ``p + W - 1`` and is
valid when every one of them is observed. For a valid position the block
forms, with every sum over its ``W`` bins:

* ``s[p]``, the sum of ``r[b]``,
* ``H[p]``, the sum of ``h[b]``,
* ``V[p]``, the sum of ``A[b]``,
* ``B16[p] = floor(mu x V[p] / 2^28)``, the expected background in 1/16 count,
* ``D16[p] = 16 x H[p] - B16[p]``, the excess in 1/16 count, signed.

A valid position ``p`` is significant when ``D16[p] > 0`` and ``16 x D16[p]^2 >
ECHO_K^2 x max(B16[p], 16)``. This is the test ``D^2 > (ECHO_K/16)^2 x
max(B, 1)`` on the counts ``D = D16/16`` and ``B = B16/16``, exactly. A
position that is not valid is never significant.

A run is a maximal sequence of consecutive valid positions ``p1`` to ``p2``
with equal ``s``. Its length is ``L = p2 - p1 + 1`` and its center is ``pc =
p1 + floor((L - 1) / 2)``. Its neighbors are positions ``p1 - 1`` and ``p2 +
1``, and a neighbor is present when it lies in ``0`` to ``NB - W`` and is
valid. A run is a peak when all of these hold:

* at least one neighbor is present, and every present neighbor has ``s`` below ``s[p1]``,
* ``L <= 32``,
* position ``pc`` is significant.

A peak with both neighbors present is an interior peak. A peak with one
neighbor present is an edge peak, and it has EDGE set. Edge peaks occur at
the ends of the range and beside bins that are not observed, for example
behind a return that every armed shot detected, after which no shot is armed.

With ``y0 = s[p1]``, ``ym = s[p1 - 1]`` and ``yp = s[p2 + 1]``, a peak has::

    OFF = sign(yp - ym) x floor(16 x (L + 1) x |yp - ym| / (2 y0 - ym - yp))   (interior)
    OFF = 0                                                                    (edge)
    POS = 32 x (p1 + p2) + 32 x (W - 1) + OFF
    AMP = s[p1] - floor(W x mu / 2^17)
    EXCESS = D16[pc]

``POS`` is the echo position in 1/64 bin, the parabolic vertex through the run's
center and its two neighbors, centered on the ``W`` bins. ``OFF`` is
truncated toward zero, and ``POS`` is never negative. ``AMP`` is signed, in
units of ``2^-15`` (the rate LSB).

Background breaks the plateau of a single return into several local maxima.
To list a return once, consecutive significant positions form a stretch, and
of the peaks whose centers lie in one stretch only the one with the largest
``AMP`` is kept, the first one on a tie. The list then holds the four kept
peaks with the largest ``AMP``, largest first, and among equal ``AMP`` the
lower ``POS`` first. Two single-bin targets ``W + 1`` or more bins apart
with a position between them that is not significant give two entries.

Under background the kept peak can lie anywhere on the plateau of a return,
so its ``POS`` can differ from the return's bin by up to ``(W - 1) / 2``
bins. An edge peak is placed at the center of its run, with the same bound.

Choosing the width
~~~~~~~~~~~~~~~~~~

Set WIDTH to the width of the expected return in bins, which is its width in
codes (the laser pulse and the timing spread of the receiver) divided by
``2^BIN_SHIFT``. The moving sum of a flat return ``w`` bins wide is flat over
``|W - w| + 1`` positions, so only ``W = w`` gives it a single maximum, at the
position whose ``W`` bins cover the return. Background then has no plateau
to move the peak across, the bound above does not apply, and ``POS`` lies
within one bin of the return's center as long as the return's bins keep some
tens of armed shots. A larger ``W`` only adds background to every sum, and a
smaller one lowers the excess of the return.

Registers
---------

Registers are 32 bits wide at byte addresses on the AXI4-Lite port. Reads of
unmapped addresses return zero and writes to them are ignored. Every response
is OKAY. A write takes effect before its response is sent. Write strobes
select bytes of read-write fields. A write to a counter clears it whatever
the data and strobes. In the access column, RW is read-write, RO read
only, W1C write one to clear, and S marks a field of the staged frame
configuration. Staged fields read back the staging copy.

.. list-table::
   :header-rows: 1
   :widths: 10 18 8 10 10 44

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
     - ``0xB1C5`` in 31:16, version 1 in 15:12, NUM_CHANNELS in 4:0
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
     - CTRL.RAW
     - 2
     - RW, S
     - 0
     - write the raw histograms as well as the rates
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
     - shots are being scheduled (GO accepted and not yet stopped)
   * - 
     - STATUS.CLEARING
     - 5
     - RO
     - 1
     - the banks are being cleared after reset
   * - 
     - STATUS.WAITED
     - 6
     - RO
     - 0
     - a frame waited for a bank set since WAIT_CYCLES was last written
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
     - WAIT_CYCLES
     - 31:0
     - RO, clear
     - 0
     - cycles in which a first strobe was held for a free set
   * - 0x018
     - BUS_ERRORS
     - 31:0
     - RO, clear
     - 0
     - entries with at least one non-OKAY write response
   * - 0x01C
     - MISSED
     - 31:0
     - RO, clear
     - 0
     - shots whose window closed without an accepted result
   * - 0x020
     - LATE
     - 31:0
     - RO, clear
     - 0
     - results with the wrong tag for their window
   * - 0x024
     - EXTRA
     - 31:0
     - RO, clear
     - 0
     - second and later results with the right tag in one window
   * - 0x028
     - STRAY
     - 31:0
     - RO, clear
     - 0
     - results while no window was open
   * - 0x02C
     - OUT_OF_GATE
     - 31:0
     - RO, clear
     - 0
     - channel codes of accepted results outside the gate
   * - 0x040
     - IRQ_STATUS
     - 6:0
     - W1C
     - 0
     - FRAME 0, BUS_ERROR 1, DROP 2, WAIT 3, REJECT 4, IDLE 5, PORT 6
   * - 0x044
     - IRQ_ENABLE
     - 6:0
     - RW
     - 0
     - ``o_irq`` is high while any enabled status bit is set
   * - 0x080
     - SHOT_PERIOD
     - 15:0
     - RW, S
     - 600
     - cycles between strobes
   * - 0x084
     - RANGE.RANGE_END
     - 12:0
     - RW, S
     - 4096
     - end of every gate in codes
   * - 
     - RANGE.BIN_SHIFT
     - 18:16
     - RW, S
     - 0
     - codes per bin as a power of two
   * - 0x088
     - STEPS
     - 6:0
     - RW, S
     - 1
     - entries of the step table in use
   * - 0x08C
     - WIN.BG_LO
     - 11:0
     - RW, S
     - 3840
     - first bin of the background window
   * - 
     - WIN.BG_HI
     - 27:16
     - RW, S
     - 4095
     - last bin of the background window
   * - 0x090
     - DETECT.ECHO_K
     - 7:0
     - RW, S
     - 96
     - significance threshold in sixteenths of a standard deviation (96 is 6.0)
   * - 
     - DETECT.WIDTH
     - 20:16
     - RW, S
     - 4
     - bins per detection position ``W``
   * - 0x094
     - RING_BASE
     - 31:12
     - RW, S
     - 0
     - byte address of entry 0, bits 11:0 read zero
   * - 0x098
     - RING_STRIDE
     - 31:12
     - RW, S
     - 0x41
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
   * - 0x100 + 4i
     - STEP[i].DELAY
     - 11:0
     - RW, S
     - 0
     - gate delay of entry ``i`` (0 to 63) in codes
   * - 
     - STEP[i].SHOTS
     - 31:16
     - RW, S
     - 600 for ``i = 0``, else 0
     - shots of entry ``i``

The counters wrap at ``2^32``.

Configuration, commit and check
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The frame configuration (every field marked S, the step table included)
exists three times: the staging copy that software writes, the pending copy
and the active copy. Writing 1 to CTRL.COMMIT snapshots the staging copy and
starts the check. The snapshot includes the RAW bit of the same CTRL write. A snapshot that passes becomes the pending copy, replacing
any pending copy not yet applied, and later staging writes cannot disturb it.
At the next frame boundary the pending copy becomes active. A snapshot that
fails sets STATUS.REJECT and IRQ_STATUS.REJECT and leaves the pending and
active copies alone. A check that passes clears STATUS.REJECT. Writing COMMIT
while a check runs abandons that check and starts a new one on a new
snapshot. RING_RD, IRQ_STATUS, IRQ_ENABLE, CTRL.GO and the counters act on the
write and never start a check.

The check ends within 80 cycles of the snapshot. With ``S`` the sum of SHOTS
over the entries below STEPS, and the entries with shots being those below
STEPS whose SHOTS is not zero, it rejects:

* STEPS outside 1 to 64,
* ``S = 0`` or ``S > 65,535``,
* SHOT_PERIOD below 64,
* BIN_SHIFT above 3,
* RANGE_END outside 1 to 4,096, or not a multiple of ``2^BIN_SHIFT``,
* an entry with shots whose DELAY is not below RANGE_END, or not a multiple of ``2^BIN_SHIFT``,
* WIDTH outside 1 to 16, or not below ``NB``,
* ECHO_K below 16 (a threshold below one standard deviation lists single photons),
* BG_HI of ``NB`` or more, or BG_HI below BG_LO,
* BG_HI below ``min(DELAY) >> BIN_SHIFT`` over the entries with shots (a window that no shot observes),
* RING_STRIDE below the entry size ``0x1000 + 0x4000 x NUM_CHANNELS``, or ``RING_BASE + 16 x RING_STRIDE`` above ``2^32``.

Start, stop and frame boundaries
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Setting GO while the block is idle commits the staging copy, waits for its
check and starts only if it passes. If it fails, GO clears and REJECT is set.
The first frame after GO therefore uses the configuration that was staged
when GO was written. Its first strobe comes within 16 cycles of the end of
the check, or of the end of the clearing after reset, whichever is later.
Clearing GO before the check of a start has ended cancels the start, and a
snapshot that passes still becomes the pending copy.

Clearing GO lets the current frame issue all its shots. Its last window
closes, the frame is processed and written, and no new frame starts. If GO is
cleared while the next frame waits for a set, that frame does not start. The
block then finishes the frames in the chain, waits for every write response,
clears STATUS.BUSY and sets IRQ_STATUS.IDLE. Setting GO again before the block
is idle is acted on as a start from idle once it is idle, and the staging
copy is snapshotted then. A GO whose check
fails returns to idle without an IDLE interrupt.

Frame numbers count every frame started after reset, from zero, whether it is
written or dropped.

Ring and records
----------------

When a frame's set passes to the processing chain (after its last window has
closed and its last count has been stored), the frame claims the ring entry
at index RING_WR plus the number of frames claimed but not completed. If that
would make 17 entries outstanding (claimed minus RING_RD, modulo 32), the
frame is dropped whole: DROPS increments, IRQ_STATUS.DROP is set, nothing is
written, and its banks are cleared. A RING_RD write in the cycle of a claim is
seen from the next cycle.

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
   * - 0x0100 + 0x40 c
     - 8 words
     - header of channel ``c``
   * - 0x1000 + 0x4000 c
     - ``ceil(NB/4)`` words
     - raw histogram ``h`` of channel ``c``, only when RAW is set
   * - 0x3000 + 0x4000 c
     - ``ceil(NB/4)`` words
     - rates ``r`` of channel ``c``

In the histogram and rate areas bin ``b`` is the 16-bit halfword at byte
``2b``. Bins from ``NB`` up to the end of the last word are zero.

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
     - RAW
   * - 0
     - 37:36
     - BIN_SHIFT
   * - 0
     - 44:40
     - WIDTH
   * - 0
     - 54:48
     - STEPS
   * - 1
     - 15:0
     - SHOT_PERIOD
   * - 1
     - 28:16
     - RANGE_END
   * - 1
     - 44:32
     - NB
   * - 1
     - 63:48
     - ``S``, shots scheduled
   * - 2
     - 15:0
     - ACCEPTED, shots in the exposure
   * - 2
     - 31:16
     - MISSED
   * - 2
     - 43:32
     - BG_LO
   * - 2
     - 59:48
     - BG_HI
   * - 3
     - 31:0
     - LATE
   * - 3
     - 63:32
     - EXTRA
   * - 4
     - 31:0
     - STRAY
   * - 4
     - 63:32
     - OUT_OF_GATE
   * - 5
     - 7:0
     - ECHO_K
   * - 5
     - 63:32
     - WAIT, cycles the frame's first strobe was held for a free set

The 32-bit counts of a descriptor stop at ``2^32 - 1``. ``ACCEPTED +
MISSED = S``.

.. list-table:: Channel header
   :header-rows: 1

   * - Word
     - Bits
     - Field
   * - 0
     - 32:0
     - ``mu``, Q1.32
   * - 0
     - 40
     - BG_EMPTY
   * - 0
     - 51:48
     - channel
   * - 0
     - 58:56
     - number of echoes, 0 to 4
   * - 1
     - 12:0
     - OBSERVED
   * - 1
     - 47:32
     - TOTAL
   * - 2
     - 27:0
     - ``SH``
   * - 2
     - 59:32
     - ``SA``
   * - 4 + j
     - 17:0
     - POS of echo ``j`` (0 is the largest)
   * - 4 + j
     - 41:18
     - EXCESS of echo ``j``
   * - 4 + j
     - 62:42
     - AMP of echo ``j``, signed
   * - 4 + j
     - 63
     - EDGE of echo ``j``

Words of echoes that are not listed are zero.

Write order
~~~~~~~~~~~

When a frame claims an entry, the block first writes the descriptor with VALID
clear and waits for its response. Its other bits are free. It then writes the
headers, the raw histograms and the rates as they are produced, in an order
that is not specified. After every one of those writes has its response, it
writes the descriptor with VALID set. The response to that write advances
RING_WR, increments FRAMES and sets IRQ_STATUS.FRAME. If any write of the
entry, the final descriptor included, had a non-OKAY response, BUS_ERRORS
increments once for the entry and IRQ_STATUS.BUS_ERROR is set. The final
descriptor has ERROR set when any earlier write of the entry failed. A failure
of the final descriptor itself cannot appear in its own data. The ring keeps
going. Entries complete in the order of their claims.

Every write is an INCR burst of 64-bit beats (``awsize`` 3, ``wstrb`` all
ones) of at most 16 beats that never crosses a 4 KiB boundary. All bursts
carry ID 0, ``awcache`` 0b0011, ``awprot`` 0 and ``awlock`` 0. Up to 32 bursts
may be outstanding. Write data follows the order of the addresses.

Throughput
----------

The chain processes one frame at a time, channel by channel, in about
``(NUM_CHANNELS + 1) x (NB + 64)`` cycles on a bus that keeps up, and a frame
dropped on a full ring in about 2,100 cycles. A
frame shorter than that makes the next frame wait for a set, which is counted,
never lost data.

Interrupts
----------

An event sets its IRQ_STATUS bit. Writing 1 to a bit clears it. When an event
and a clear of the same bit fall in one cycle, the bit stays set. ``o_irq`` is
high while ``IRQ_STATUS & IRQ_ENABLE`` is non-zero. PORT is set by every
MISSED, LATE, EXTRA and STRAY event. WAIT is set by the first held cycle of a
wait.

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
   * - A step table write while a check runs
     - the write is accepted and its response waits until the check ends (at most 80 cycles), because the check reads the staging table in place. A COMMIT behind it starts a new check after the running one ends.
   * - A staged register written in the cycle of a frame boundary
     - the write changes the staging copy only, and the boundary applies the pending copy as it was
   * - COMMIT written in the cycle of a frame boundary
     - the boundary applies the pending copy that was there before the COMMIT, if any
   * - GO cleared and set again before idle
     - the block restarts from idle with a new commit
   * - An IRQ_STATUS clear and a new event on one bit
     - the bit stays set
   * - A result in the cycle of a strobe that ends the previous window
     - the result belongs to the previous shot
   * - A result in the cycle of a frame's first strobe
     - STRAY, unless it is also the last cycle of the previous frame's last window, where it belongs to that shot
   * - BREADY held low
     - BVALID and BRESP hold until taken. Every accepted write takes effect once, in the order accepted, with one response each, in order
   * - RREADY held low
     - RVALID and RDATA hold until taken, and no further read is accepted meanwhile
