Bichir-LRP design
=================

The block is a chain of eight units on one clock. The sequencer times the
code in clock cycles, the ingest unit delays and integrates the receiver
samples, and the accumulator adds one chip per beam per cycle into a bank set.
When a frame is complete its set passes to the transform unit, which runs the
fast M-sequence transform one beam at a time and reads the result out in lag
order on three streams. Post-processing turns the streams into profiles and
headers, and the DMA engine writes them into the ring. The register unit
stages and checks the configuration and collects status.

::

   ADC x8 --> blr_ingest --> blr_accum <--> blr_banks (2 sets x 8 beams x 8 lanes) <--> blr_fmt
                  ^              |                                                        |
   o_emit <-- blr_seq            +------ frame handoff --> blr_dma <-- blr_post <-- 3 streams
                  ^                                           |
   AXI4-Lite --> blr_csr (staging, check, status, IRQ)        +--> AXI4 write master

Shared types, widths, LFSR step functions, lane mapping and the record layout
are in ``rtl/blr_pkg.sv``. The run state and the byte strobe merge of the
register unit are in ``rtl/blr_csr_pkg.sv``, which the SPAD histogram
processor shares. Every unit is one module per file. Ports use
``i_``/``o_`` prefixes and the package's structs. All units share ``i_clk``
and ``i_rst_n`` (synchronous, active low).

Units
-----

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Unit
     - Job
   * - ``blr_seq``
     - code LFSR and alignment pattern, emitter bits, frame and guard timing on the emitter side and on the reference side, frame numbers
   * - ``blr_ingest``
     - ADC input register, per-beam delay line of samples and valid bits, clip counting, gap detection, integrate-and-dump, raw capture
   * - ``blr_accum``
     - read-modify-write of one chip per beam per cycle, set ownership, overruns, discard of incomplete frames, frame handoff
   * - ``blr_banks``
     - two sets of eight beam banks of eight 512 x 40 lanes, port switching by owner
   * - ``blr_ram_1r1w``
     - RAM wrapper, behavioral model or register-file macros
   * - ``blr_fmt``
     - in-place Walsh-Hadamard passes, three lag-order read-out streams, bank release
   * - ``blr_post``
     - window mean, noise, exponents, both profiles with exact rounding, headers
   * - ``blr_echo``
     - local maxima, four largest, parabolic offsets (inside ``blr_post``)
   * - ``blr_dma``
     - ring claim and drop, record packing, AXI4 bursts, descriptor last
   * - ``blr_dma_beats``
     - write-data command queue, beat sequencing of each burst, registered W channel, shared with the SPAD DMA (inside ``blr_dma``)
   * - ``blr_csr``
     - AXI4-Lite registers, staging, commit, check engine, counters, interrupt
   * - ``blr_axil_port``
     - AXI4-Lite handshake, write and read capture, write selects registered as the write address is taken, response hold, one read select stage (inside ``blr_csr``)
   * - ``blr_run_ctrl``
     - CTRL.GO, run state, start from idle, stop and IDLE event (inside ``blr_csr``)
   * - ``blr_top``
     - the ports of the block and the wiring

Sample path timing
------------------

The emitter and the reference side step in every cycle while the block runs,
whatever ``i_adc_valid`` does. Emitter cycle ``e`` is the cycle in which
``o_emit`` carries a chip. The first guard cycle is the cycle after the one in
which ``blr_seq`` takes the pending copy from idle (``o_pend_take``).

The reference side forms the step of emitter cycle ``e`` in cycle ``e + DMAX -
1`` and presents it on ``o_ref`` ``REF_LAT`` = 2 cycles later. The ingest unit
registers it once more, so the step is integrated in cycle ``e + DMAX + 2``.
The sample and valid bit of beam ``b`` from cycle ``t`` pass the input
register and the line write register, spend ``DMAX - 1 - DELAY[b]`` cycles in
the delay line and leave through its read register in cycle ``t + DMAX + 2 -
DELAY[b]``. The step of emitter cycle ``e`` therefore meets the sample of
cycle ``e + DELAY[b]`` on every beam, which is the receive rule of the
specification. The delay line is read with the DELAY of the step's own frame,
so a new DELAY applies from the first step of its frame, and a cycle covered
by two frames is read twice.

.. list-table:: Cycle of each event, from the frame's last emitter cycle ``E``
   :header-rows: 1

   * - Event
     - Cycle
   * - last sample of beam ``b`` in the frame's window, at the pins
     - ``E + DELAY[b]``
   * - last step formed on the reference side
     - ``E + 63``
   * - last step integrated in ``blr_ingest``
     - ``E + 66``
   * - last chip item (``frame_last``) on ``o_chip``
     - ``E + 67``
   * - last write of the frame retired, ``o_gap`` of an incomplete frame
     - ``E + 72``
   * - GAPS, STATUS.GAP and IRQ_STATUS.GAP read back changed
     - ``E + 73``

The reference step carries:

.. list-table::
   :header-rows: 1

   * - Field
     - Meaning
   * - ``accum``
     - the step belongs to an accumulated period of a frame
   * - ``frame_first``, ``frame_last``
     - first and last step of a frame
   * - ``chip_last``
     - last step of its chip, the dump point
   * - ``period_first``
     - the chip belongs to the first period of the frame (write, not add)
   * - ``state``
     - LFSR state of the chip, the bank word address

``o_ref_cfg`` holds the ``blr_frame_cfg_t`` of the frame that the reference
side is in. It changes only at ``frame_first`` of a new frame and is stable
for the whole frame.

The ingest unit emits one ``blr_chip_t`` per chip of an accumulated frame
(``store`` set), with ``addr`` the chip's state and ``value`` the sum of its
``D`` delayed samples per beam. In a diagnostic frame it emits one item per
step for the first 4,096 steps with ``addr`` the step index and the raw 12-bit
value. It always emits a last item with ``frame_last`` set, with ``store``
clear where that item is not to be written. ``o_chip_cfg`` is the frame's
configuration, latched at the frame's first step, and ``o_clip_count`` the
frame's per-beam clip counts, valid with the ``frame_last`` item.

Incomplete frames
-----------------

The valid bit of every cycle travels through the delay line beside its
sample, so each step sees, for every beam, whether the sample of its window
cycle was taken. The ingest unit ORs the missing valid bits of all beams over
the steps of a frame and sets ``gap`` on the frame's ``frame_last`` item. The
data of a cycle without valid is zeroed at the input register. It still
enters the chip sums, which do no harm because the frame is discarded, and it
is never counted as clipped.

The accumulator stores an incomplete frame like any other, so its set stays
owned until the last write has retired. The ``gap`` flag follows the last
item down the read-modify-write pipeline. When it reaches the write stage, the
set goes straight back to free instead of waiting for the handoff, and
``o_gap`` pulses for one cycle. The frame is never offered on
``o_frame_valid``, so it claims no ring entry and the frame number that the
sequencer gave it stays unused. ``blr_csr`` increments GAPS, sets STATUS.GAP
and sets IRQ_STATUS.GAP from the same pulse. An overrun frame is not stored,
never reaches the write stage and raises no ``o_gap``.

After GO is cleared the emitter stops at the end of its frame, and the
reference side runs on until the frame's last step, so the ``o_gap`` of a
last frame falls before the accumulator reports idle and before IDLE is set.

Banks and lanes
---------------

A beam bank holds ``2^M_MAX`` words of 40 bits in eight lanes of ``2^M_MAX /
8`` words, 512 at the default ``M_MAX`` of 12. Word ``A`` is in lane
``{^A[11:2], A[1], A[0]}`` at lane address ``A[M_MAX-1:3]`` (``lane_of`` and
``lane_addr`` in the package). A transform pass over bit ``p`` reads groups of
eight words that differ in bits ``{0, 1, p}`` for ``p >= 2`` and in bits ``{0,
1, 2}`` for ``p < 2``, and every such group falls into eight different lanes.

The accumulator writes word ``S`` of every beam for the chip whose state is
``S``, so the permutation into ``2^m`` words costs nothing. Word 0 is never
written by the accumulator and is read as zero by the first transform pass.

``blr_banks`` switches the RAM ports of a bank by its owner bit
(``i_bank_chain``), never by arbitration. The accumulator keeps one copy of
each set's owner bit per beam bank, 16 registers that load from the next set
state and so change in the same cycle as the set state, so that no register
steers the write data, addresses and enables of more than one bank's eight
lanes. Synthesis keeps the copies apart by their ``keep`` attribute. Within the
chain-owned set, a bank is driven by the transform port if ``i_xf_beam`` names
it and the transform is active, otherwise by the stream port that names it.
Write address and data are steered by the bank's owner bit alone, and read
addresses by that bit, the transform's lane read enable and the beam that a
reader names, without the set compares: every enabled access still sees the
address and data of its owner. Read data appear ``BANK_RD_LAT`` = 2 cycles
after the read enable (RAM read, then an output register after the port
switch). Assertions check that every owner copy agrees with its set's state,
that the accumulator never touches a bank whose copy gives it to the chain and
the chain only banks whose copies give them to it, that every lane is written
only by the owner its copy names, that the transform's enables come only while
it is active, that two chain ports never select the same bank and that nothing
reads and writes one word in the same cycle.

``M_MAX`` sizes the lanes, the lane RAM addresses of ``M_MAX - 3`` bits and
the transform port, whose group counter and lane addresses have the same
width. The configuration check rejects an ``m`` above ``M_MAX``, so every
word of a frame lies in the bank. These widths stay at 12 bits in every
build:

* the word addresses of the accumulator port, which are the accumulator's
  LFSR states,
* the word addresses of the stream ports, which the read-out generators step
  with the package's ``readout_step``, shared with the check engine of the
  register unit,
* the state, lag, window and phase fields of the package types, which the
  sequencer, ingest, post-processing, DMA and register units use.

``blr_banks`` drops the upper address bits of these ports. Assertions check
that they are zero on every accumulator read and stream read, and the
transform unit checks ``m <= M_MAX`` at every start. Accumulator writes past
the bank are not stored. Only the raw capture of a diagnostic frame makes
them, and the output pass reads back at most ``2^M_MAX`` samples, so a
diagnostic frame of a reduced build holds ``min(2^M_MAX, PERIODS x N x D)``
samples instead of up to 4,096.

With ``BLR_ASAP7_MACROS`` defined, the RAM wrapper maps every array of more
than 4,096 bits to the 1R1W register-file macros of the platform, and keeps
smaller arrays as flops. It chooses between the 32 x 46 and 64 x 64 register
files by the least total footprint, each macro counted with its placement
halo of 2 um on every side. The 128 x 64 register file is smaller, but its
abstract places many signal pins next to its own power stripes, and a trial
layout with it left over 10,000 router violations at those pins. A bank lane
uses 64 x 64 macros at every ``M_MAX`` that needs them:

.. list-table::
   :header-rows: 1

   * - ``M_MAX``
     - Lane
     - Macros per lane
     - Macros in all
   * - 12
     - 512 x 40
     - 8
     - 1,024
   * - 11
     - 256 x 40
     - 4
     - 512
   * - 10
     - 128 x 40
     - 2
     - 256
   * - 7 to 9
     - 16 to 64 x 40
     - flops
     - 0

Layout runs the reduced build ``m10`` (``M_MAX`` = 10). Its tests run on the
simulation models of the macros in ``rtl/asap7``, so they cover the macro
mapping as well.

Ownership and frame handoff
---------------------------

A set belongs to the accumulator while a frame is collected. When the last
write of the frame's last chip has retired, the accumulator raises
``o_frame_valid`` with a ``blr_frame_t`` (configuration, frame number, set and
clip counts) and holds it. The frame leaves the accumulator in the cycle in
which ``o_frame_valid`` is high and the transform unit, post-processing and DMA
are all ready (``frame_fire``). In that cycle the DMA decides the claim from
its registered ring-full flag ``o_frame_drop``. The transform unit, post and
DMA latch the frame on ``frame_fire``.

An incomplete frame never reaches this handoff (see Incomplete frames). For
a dropped frame the transform unit releases the set in the next cycle.
Otherwise each beam bank goes through transform, window pass, full pass and
output pass, and the set is released (``o_release``, ``o_release_set``) when
the output pass of beam 7 has read its last word. The set then returns to the
accumulator. A frame that starts while neither set is free to the accumulator
is an overrun: its chips are not stored and ``o_overrun`` pulses once.

Transform
---------

``blr_fmt`` runs ``m`` radix-2 passes over one beam bank, eight words (four
butterflies) per cycle, with a 40-bit signed datapath. A butterfly on words
``(A, A | 2^p)`` writes ``(a + b, a - b)``. The first pass reads word 0 as
zero and the last pass does not write word 0, whose value ``sum of x`` may
exceed 40 bits. After the last pass word ``u`` holds ``H[u] = sum over S of
X[S] (-1)^parity(u & S)``.

A butterfly takes five cycles from the read enable to the write enable: two
for the bank read, then the operand register, the low half and the write
register. The 40-bit add is split into two 20-bit adds with the carry of the
low half registered between them, because one 40-bit carry chain misses 450
MHz at the slow corner.

The correlation at lag ``d`` is ``r(d) = -H[c_d]`` with ``c_0 = 1`` and
``c_{d+1} = readout_step(c_d)``. Each read-out stream steps this generator one
lag per cycle. Stream 0 is the window pass (lags ``BG_LO`` to ``BG_HI``,
starting from ``bg_lo_addr``), stream 1 the full pass and stream 2 the output
pass (lags 0 to ``N - 1``). A stream item is a ``blr_lag_t`` with the value
already negated. Beams go through every stream in order 0 to 7. While beam
``b`` is in its output pass, beam ``b+1`` may be in its full pass, ``b+2`` in
its window pass and ``b+3`` in the transform. In a diagnostic frame the
transform and streams 0 and 1 are skipped and stream 2 reads the stored
samples in address order.

Post-processing
---------------

``blr_post`` takes the three streams. The window pass sums ``r``, and an
iterative divider forms ``mean_t`` with 40 fraction bits. The full pass needs
``mean_t`` and forms the sum of ``|v_t|``, the largest and smallest ``v_t``
and ``v_t x d^2``. A second division gives ``noise_t``, and the shifts
``s1`` and ``s2`` follow from the extremes. The output pass rounds every lag
into ``blr_prof_t`` words by the tie rule of the specification and feeds the
echo detector, and the beam's ``blr_hdr_t`` follows its last profile word.
Each pass holds its stream's ready low until the result it needs is ready.

DMA
---

``blr_dma`` claims an entry per frame, writes the invalidating descriptor,
packs profile words and headers into bursts of up to 16 beats aligned to 128
bytes, and writes the final descriptor once every earlier response has
returned. It keeps up to 32 bursts outstanding and issues write data in
address order.

Implementation notes
--------------------

The sequencer does not keep a 64-deep history of the emitter. Its reference
side replays each frame with its own counters, started ``DMAX - 1`` cycles
after the emitter side from a one-deep handoff. This works because every frame
and guard is at least 127 cycles long, and an assertion checks it. Guards are
not replayed.

Each ingest delay line is a 64 x 14 RAM behind ``blr_ram_1r1w`` (896 bits,
which the wrapper builds from flops), holding the 12-bit sample with its valid
bit and its clip flag. The valid bit is kept in the line rather than in a
separate shift path so that a sample and its valid bit cannot drift apart, and
so that a DELAY change moves both with one address. The clip flag is formed
from the sample and its valid bit before the line, because the compare behind
the line, in series with the bypass select and the 28-bit clip count, misses
450 MHz at the slow corner. The line is written in every cycle. Every line has
its own write address register and its own register one ahead of it, and its
read address is the latter plus ``DELAY[b]``, from the reference-side
configuration of the step. The copies keep any one register from driving the
addresses of all eight lines, and assertions check that they agree. At
``DELAY[b] = 63`` the word would be read in the cycle it is written, which a
RAM cannot return, so the read is skipped and the word is taken from a
registered copy of the write data. No word is read and written in one cycle,
and an assertion checks it. The line is not reset. At least ``DMAX`` cycles
pass between reset and the first step of a frame (check, then guard), so every
word has been written by then, and an assertion checks that as well.

With ``BLR_ASAP7_MACROS`` defined, the RAM wrapper builds a 512 x 40 lane from
eight 64 x 64 register-file macros. Only the addressed macro row is read, and
a registered row select picks its output, so the read latency is one cycle in
both builds. The unused 24 bits of each macro word are written as zero.

The transform visits the groups of a pass in address order, so a pass reads
each word at least ``2^(m-4)`` cycles after the previous pass read it (8 at m
= 7). The write follows the read by five cycles, so every word is written
before the next pass reads it and passes follow each other without stalls.
A beam takes ``m x 2^m / 8 + 5`` cycles, the extra cycles being the drain at
the beam boundary, because one beam select serves the read and write ports.

Post-processing holds two frame slots. Its dividers are radix-4 restoring
dividers with a three-part fix-up for the floor of negative quotients. The
``v_t x d^2`` product is formed in eight stages. After the square of the lag,
one stage multiplies 16-bit chunks of ``v_t`` by 8-bit digits of ``d^2`` in
two 8 x 8 halves, and the next joins the halves into 16 x 8 partial products,
because a whole 16 x 8 product misses 450 MHz at the slow corner. Every chunk
has its own copy of ``d^2`` to keep the fan-out low. The last two stages form
each upper part of the sum both with and without an incoming carry and select
between them by the carry from below. The output pass runs on credits toward a
16-entry queue, so it sustains one lag per cycle. A beam's header leaves only
after its last profile word.

The echo detector keeps the four largest local maxima in a sorted list and
applies the threshold to the list after the pass, which gives the same result
because the threshold is monotone in ``r``. Lags 0 and 1 are fed through the
three-lag window again after the last lag to close the circle. Four dividers,
one per list entry, form the offsets in parallel, and the list is ready about
28 cycles after the last lag.

The register unit decodes a write address in the cycle in which the address
is taken, and the AXI4-Lite port keeps one select per writable register in
place of the address. A write then combines one registered select with the data, and no address
compare lies in the write cycle. A counter adds its event first and a clearing
write selects the event alone after the add, so the select stays off the
carry chain.

The DMA engine packs profile words through a 32-deep FIFO into bursts that
close on 128-byte lines. The first data burst of a frame and the final
descriptor issue only when no response is owed. Write data may be presented
with its address, before the address handshake, as AXI allows.

Formal proofs
-------------

``make formal`` runs SymbiYosys on the harnesses in ``dv/formal``, one run per
``.sby`` file, side by side under ``make -j``. Each harness instantiates one
unit at the size of the shipped design, starts it in reset, constrains its
inputs as the neighbouring units and an AXI-legal bus drive them, and states
its properties as immediate assertions or one-expression ``assert property``.
The RTL is read with ``SYNTHESIS`` defined, so the assertion blocks of the RTL
are left out and the harness states the same properties in its own form.
Reset may be asserted again in any later cycle. Only a passing proof passes:
a failed, undecided or timed-out run fails the target. On 8 cores shared with
other jobs, the longest Bichir-LRP run is the packer FIFO proof, at about four
minutes.

A proof by k-induction (smtbmc with Yices, or with Bitwuzla for the packer
FIFO) is unbounded. Its induction length is the depth given, and the harness
adds helper assertions (queue contents, counters, pointers) that make the
properties inductive. A PDR proof (ABC) is unbounded with no induction length.
A bounded proof covers every input sequence up to its depth in cycles from
reset and nothing beyond it.

.. list-table::
   :header-rows: 1

   * - Unit and size
     - Property
     - Kind
     - Run time
   * - ``blr_fifo``, 4 x 4 bits
     - No push when full and no pop when empty are assumed of the user. The
       count stays within the depth, the flags and pointers agree with the
       count, and a word picked at random leaves in its turn, unchanged.
     - PDR
     - 1 s
   * - ``blr_dma``, full size (32-word profile FIFO, 8-entry burst and
       command queues, 32 outstanding)
     - Every burst carries AWLEN + 1 beats with WLAST on the last, its write
       data never runs ahead of its address, and AWLEN matches the tracked
       burst. No burst is longer than 16 beats or crosses 4 KiB. At most 32
       bursts are outstanding and the issue count agrees with the bus. A
       final descriptor is presented only when no response is owed. RING_WR
       equals the number of final descriptors whose response has returned,
       at most two frames are claimed and not completed, a final descriptor
       is queued only for the entry after the last completed one, and no
       claim takes an entry that firmware has not read. Every frame handed
       over is either claimed or dropped. The burst and command queues never
       overflow or underflow, and the packer holds no open burst outside the
       profile phase. The packer is closed at a claim, its mode changes only
       in the cycle after a claim, every closed burst is queued with its
       length, and the command queue and the packer pops follow the burst
       queue.
     - k-induction, length 3
     - 8 s
   * - ``blr_dma``, full size
     - The packer FIFO never underflows or overflows, checked on the whole
       DMA from reset.
     - bounded, depth 20
     - 55 s
   * - ``blr_dma_pack`` with the burst queue and the write-data beat
       sequencer, full size
     - The packer FIFO never underflows or overflows. The DMA proof checks
       the conditions that this proof assumes of the rest of the DMA.
     - k-induction, length 2
     - 216 s
   * - ``blr_dma_pack``, full size
     - A closed burst stays inside its 128-byte line. The DMA proof assumes
       this and checks the packer's conditions (no word taken in the cycle of
       a claim or the cycle after).
     - PDR
     - 3 s
   * - ``blr_dma_wdata``, full size
     - Every command gives LEN + 1 beats with WLAST on the last, in command
       order.
     - k-induction, length 3
     - 1 s
   * - ``blr_accum``, full size, abstract chain
     - The accumulator never reads or writes a set that is switched to the
       chain, every set the chain holds is switched to it, and no
       read-modify-write of a set is in flight once the set leaves the
       accumulator, is freed or is offered. Every bank's owner copy agrees
       with its set's state, so the same holds for each bank. Complete
       frames leave in the order they completed, none is lost or offered
       twice, and a set the chain holds is not offered again. An incomplete
       frame frees its set and is never offered.
     - PDR
     - 4 s
   * - ``blr_fmt``, full size, M = 7 to 12
     - The transform and stream ports touch the banks only between handoff
       and release, and only the set that was handed over. A release names
       that set and comes once, the unit is ready exactly when it holds no
       frame, and a dropped frame is released in the next cycle.
     - k-induction, length 3
     - 1 s

The abstract chain of the accumulator proof takes any offered frame and
releases any set it holds in any later cycle, so the proof covers every
timing of the transform unit. The transform unit proof closes the other side:
its helper assertions count the beams through the transform and each stream,
so that the last output item of beam 7 implies every pass has stopped reading. The burst and command queues of the DMA carry
the count, flag and pointer checks of the FIFO proof in the unbounded run, and
the packer FIFO carries them in the bounded run and in its own proof.

The ring order rests on the fence of the first record burst of a frame: it
issues only when no response is owed, and a frame writes its headers, and so
reaches its final descriptor, only after that burst. The harness states this
as helper assertions over the burst queue, the header buffer and the command
queue. The assumption on RING_RD is the one the specification places on
software: it moves forward only, and never past RING_WR.

The packer FIFO is proved on the packer, the burst queue and the beat
sequencer of the write-data channel at their shipped sizes. Header and
descriptor bursts may enter the burst queue beside the profile bursts at any
time, and bursts issue and beats leave whenever the queues allow. The harness
numbers the packed words in push order and gives every queued or issued burst
the number of its first word. Its helper assertions state that the open,
closed, queued and issued bursts tile the words in the FIFO from its head
with no gap or overlap, so every beat of a profile burst finds its word, and
the packer takes a word only with a free slot. The DMA proof checks what this
harness assumes: the packer is closed at a claim, its mode changes only in
the cycle after a claim, every closed burst enters the burst queue with its
length, no other burst is a profile burst, and the command queue and the
packer pops follow the burst queue. In simulation the same conditions are
assertions of ``blr_dma`` (``profile_burst_queued``,
``profile_bursts_from_packer``, ``pack_mode_held``) and ``blr_dma_pack``
(``start_when_idle``), except the last, which holds by the wiring of the
command push and the pop. Stated as one sum of burst lengths over
both queues, the same invariant was not decided within the time limit, on the
whole DMA or on this harness, because the solver must then equate two adder
trees over shifted queue entries. Bitwuzla decides the tiled form with the
queues mapped to registers, and Yices did not within the limit.

The following are not proved and are checked in simulation only:

- Progress of a normal frame. The transform unit releases a set after eight
  transforms and three passes per beam, about ``8 x transform slot`` cycles
  with the post-processing unit ready, which is beyond the reach of a bounded
  proof at the shipped size, and the unit has no parameter that shrinks
  ``M``. In simulation, ``a_transform_progress`` requires the eighth
  transform to finish within ``8 x transform slot + 64`` cycles of the
  handoff, and ``a_frame_progress`` requires the same of the release while
  no lag stream has been held back. The release alone is not bounded,
  because the output stream waits on post-processing and so on a slow bus.
  The 64 cycles cover the handoff, the start of the transform and the drain
  of the last pass.
- GO cleared reaching idle. It needs the register unit, the sequencer and the
  whole chain, and no unit alone states it.

Each proved property also stands as a concurrent assertion in the RTL that the
simulator runs in every test: ``blr_fifo`` (``no_overflow``,
``no_underflow``, ``count_in_range``, ``flags_match_count``,
``pointers_match_count``, ``order_kept``, ``tracked_word_held``),
``blr_dma`` (``wlast_on_last_beat``, ``w_has_address``, ``burst_in_page``,
``outstanding_limit``, ``issue_count``, ``final_after_responses``,
``ring_wr_counts_frames``, ``frames_in_flight``, ``final_of_next_entry``,
``claim_or_drop``, ``burst_queue_room``), ``blr_dma_pack``
(``lags_in_order``, ``no_push_when_full``, ``no_pop_when_empty``,
``start_when_idle``), ``blr_accum`` (``a_access_owned``,
``a_release_owned``, ``a_handoff_state``, ``a_done_from_accum``,
``a_gap_not_handed_off``, ``a_gap_set_freed``, ``a_stage_write_not_chain``,
``a_write_not_chain``, ``a_bank_copy``, ``a_access_bank_owned``) and
``blr_fmt`` (``a_fire_when_ready``, ``a_release_held``,
``a_transform_idle_at_end``, ``a_drop_released``). The
order and count checks of the accumulator and the bank access check of the
transform unit are not yet in the RTL of those units, so only the proofs
check them. The check that no claim takes an unread entry is left to the
proof, because it holds only while software keeps the RING_RD rule, and the
register test writes RING_RD freely.

Unit ports
----------

Every unit also has ``i_clk`` and ``i_rst_n``. Widths are the package's.

``blr_seq``: ``i_run``, ``i_pend_valid``, ``i_pend``
(``blr_frame_cfg_t``, frame number ignored), ``o_pend_take`` (one-cycle pulse
when the pending copy becomes active); ``o_running`` (guard or frame on the
emitter or reference side); ``o_emit[7:0]``; ``o_ref`` (``blr_ref_t``, one
step per cycle), ``o_ref_cfg`` (``blr_frame_cfg_t``).

``blr_ingest``: ``i_adc_valid``, ``i_adc_data`` (``[7:0][11:0]``);
``i_ref``, ``i_ref_cfg``; ``o_chip_valid``, ``o_chip`` (``blr_chip_t``, with
``gap`` on the last item of an incomplete frame), ``o_chip_cfg``,
``o_clip_count`` (``[7:0][27:0]``); ``o_clip_event[7:0]`` (one pulse per
clipped valid sample in a frame's window).

``blr_accum``: ``i_chip_valid``, ``i_chip``, ``i_chip_cfg``,
``i_clip_count``; bank port ``o_acc_set``, ``o_acc_rd_en``,
``o_acc_rd_addr[11:0]``, ``i_acc_rd_data[7:0][39:0]``, ``o_acc_wr_en``,
``o_acc_wr_addr[11:0]``, ``o_acc_wr_data[7:0][39:0]``; ``o_set_chain[1:0]``,
``o_bank_chain[1:0][7:0]`` (one registered copy of the set's owner bit per
beam bank);
``o_frame_valid``, ``o_frame`` (``blr_frame_t``), ``i_frame_ready``;
``i_release``, ``i_release_set``; ``o_overrun``; ``o_gap`` (one-cycle pulse
when an incomplete frame is discarded); ``o_idle``.

``blr_banks``: ``i_bank_chain[1:0][7:0]``; the accumulator port above (inputs
and ``o_acc_rd_data``); ``i_chain_set``; transform port ``i_xf_active``,
``i_xf_beam[2:0]``, ``i_xf_rd_en[7:0]``, ``i_xf_rd_addr[7:0][8:0]``,
``o_xf_rd_data[7:0][39:0]`` (lane order), ``i_xf_wr_en[7:0]``,
``i_xf_wr_addr[7:0][8:0]``, ``i_xf_wr_data[7:0][39:0]``; stream ports
``i_st_rd_en[2:0]``, ``i_st_beam[2:0][2:0]``, ``i_st_rd_addr[2:0][11:0]``
(word addresses), ``o_st_rd_data[2:0][39:0]``.

``blr_fmt``: ``i_frame_fire``, ``i_frame``, ``i_frame_drop``, ``o_ready``;
``o_release``, ``o_release_set``; ``o_chain_set`` and the transform and stream
ports of ``blr_banks`` (as outputs, read data as inputs); ``o_lag_valid[2:0]``,
``o_lag[2:0]`` (``blr_lag_t``), ``i_lag_ready[2:0]``; ``o_idle``.

``blr_post`` (``BLR_ECHO``, ``BLR_RCORR``): ``i_frame_fire``, ``i_frame``,
``i_frame_drop``, ``o_ready``; ``i_lag_valid[2:0]``, ``i_lag[2:0]``,
``o_lag_ready[2:0]``; ``o_prof_valid``, ``o_prof`` (``blr_prof_t``),
``i_prof_ready``; ``o_hdr_valid``, ``o_hdr`` (``blr_hdr_t``),
``i_hdr_ready``; ``o_idle``.

``blr_dma``: ``i_frame_fire``, ``i_frame``, ``o_ready``, ``o_frame_drop``;
``i_prof_valid``, ``i_prof``, ``o_prof_ready``; ``i_hdr_valid``, ``i_hdr``,
``o_hdr_ready``; ``i_ring_rd[4:0]``, ``o_ring_wr[4:0]``; ``o_ev_frame``,
``o_ev_bus_error``, ``o_ev_drop`` (one-cycle pulses); ``o_idle`` (no frame in
progress and no response owed); the AXI4 master ports of the top.

``blr_csr`` (``BLR_ECHO``, ``BLR_RCORR``, ``M_MAX``): the AXI4-Lite ports of
the top; ``o_run``, ``o_pend_valid``, ``o_pend``, ``i_pend_take``,
``i_seq_running``; ``i_chain_idle`` (accumulator, transform, post and DMA all
idle); ``i_ev_frame``, ``i_ev_bus_error``, ``i_ev_drop``, ``i_ev_overrun``,
``i_ev_gap``, ``i_clip_event[7:0]``; ``o_ring_rd[4:0]``, ``i_ring_wr[4:0]``; ``o_irq``.

Budgets
-------

.. list-table::
   :header-rows: 1

   * - Item
     - Figure
   * - Chip value
     - 15 bits unsigned (4095 x 8)
   * - Accumulator
     - 28 bits unsigned, at most 4095 x 65,536
   * - Transform
     - 40 bits signed, every lag below ``2^39``
   * - Transform of one beam
     - ``m x 2^m / 8 + 5`` cycles
   * - ``v_t`` before rounding
     - 41 integer bits and 40 fraction bits, shift 0 to 10
   * - ``v_t x d^2`` before rounding
     - 65 integer bits and 40 fraction bits, shift 0 to 34
   * - Bank RAM
     - 2 x 8 x 8 lanes of 512 x 40 bits, 2.62 Mbit
   * - Delay lines
     - 8 x 64 x 14 bits, sample, valid bit and clip flag
