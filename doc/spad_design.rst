SPAD histogram processor design
===============================

The block has one clock and one synchronous reset. A frame flows from the
shot scheduler through the result port and the histogram unit into one of two
bank sets, and from there through the rate unit and the detector to the DMA.
The package ``blr_spad_pkg`` holds every width, the records that pass between
the units and the ring layout. The register unit takes its run state and byte
strobe merge from ``blr_csr_pkg``, which Bichir-LRP shares.

::

   result --> blr_spad_ingest --> blr_spad_hist <--> blr_spad_banks: 2 sets x (channels + exposure)
   shot   <-- blr_spad_sched ---------^                        |
                                                      blr_spad_rate --> blr_spad_detect
   AXI4-Lite --> blr_spad_csr                                  \           /
                                                               blr_spad_dma --> AXI4

.. list-table::
   :header-rows: 1

   * - Unit
     - Job
   * - ``blr_spad_csr``
     - registers, step table, staging, pending copy, check, counters, interrupt
   * - ``blr_axil_port``
     - AXI4-Lite handshake shared with Bichir-LRP, write selects registered as the write address is taken, two read select stages, a write hold that the unit raises for a step table write during a check (inside ``blr_spad_csr``)
   * - ``blr_run_ctrl``
     - CTRL.GO and run state shared with Bichir-LRP, stepped on GO as written in the same cycle (inside ``blr_spad_csr``)
   * - ``blr_spad_sched``
     - active copy, shot timer, step table walk, frame boundaries, waiting for a set, shot outputs, window ends
   * - ``blr_spad_ingest``
     - windows, tag check, STRAY, LATE, EXTRA and MISSED, gate check, bins, per-frame counts, the FIFO that spaces the events
   * - ``blr_spad_hist``
     - read-modify-write of every bank of the accumulating set, set ownership, handoff, clearing after reset
   * - ``blr_spad_banks``
     - the RAMs of both sets and their port selects
   * - ``blr_spad_rate``
     - ring claim, statistics and output passes, prefix sums, divider, raw and rate beats, bank clearing
   * - ``blr_spad_detect``
     - background rate, moving sums, significance, peaks, the list of four, parabolic offsets, channel headers
   * - ``blr_spad_dma``
     - descriptor fields, stream totals and record offsets of the SPAD entry, around the shared ring and packers
   * - ``blr_dma_ring``
     - claims and drops, entry pages, contexts, header slots, address issue, responses, frame-atomic completion and RING_WR, shared with the chirped ranging engine (inside ``blr_spad_dma``)
   * - ``blr_dma_stream``
     - record stream packing into bursts within a 128-byte line, shared with the chirped ranging engine (inside ``blr_spad_dma_pack``)
   * - ``blr_dma_beats``
     - write-data command queue, beat sequencing of each burst and registered W channel shared with Bichir-LRP (inside ``blr_spad_dma``)

Unit interfaces
---------------

Every pulse below is high for one cycle. Every record is a type of the
package.

Register unit and scheduler
~~~~~~~~~~~~~~~~~~~~~~~~~~~

``o_run`` is high from the cycle after a GO from idle has passed its check
until GO is cleared. ``o_pend_valid`` is high while a pending copy
(``o_pend_cfg`` and ``o_pend_steps``) waits. The scheduler takes it at a frame
boundary with the pulse ``i_pend_take``, and the register unit drops
``o_pend_valid`` in the next cycle unless a new snapshot passed in the same
cycle. ``cfg.total_shots`` holds ``S``, computed by the check, and the ring
fields hold full byte addresses.

``i_idle`` is high when every unit is idle. The register unit uses it for
STATUS.BUSY, for the IDLE interrupt, and to delay a GO that is written before
the block is idle. ``i_clearing`` is STATUS.CLEARING.

Scheduler, ingest and sets
~~~~~~~~~~~~~~~~~~~~~~~~~~

At a frame boundary the scheduler pulses ``o_frame_start`` with the frame
record ``o_frame`` (frame number, set, active configuration and waited
cycles, counts zero) and ``o_set_claim`` with the set it takes, which must be
free in ``i_set_free``. The first strobe follows in the next cycle.
``o_shot`` is the registered strobe at the port. ``o_shot_fire`` is high in
the same cycle, with ``o_shot_info`` describing the shot (tag, delay, range
end, bin shift, first and last shot of the frame). ``o_win_end`` is high in
the last cycle of every window, which is the cycle of the next strobe of the
frame, or ``SHOT_PERIOD`` cycles after the last strobe. The scheduler is idle
when no frame runs and no window is open.

``o_wait_cycle`` is high in every cycle in which a first strobe is held for a
set, and ``o_ev_wait`` in the first such cycle of a wait.

A held frame starts as soon as a set is free. The scheduler decides each
boundary one cycle ahead, so the boundary comes in the cycle after
``i_set_free`` shows a free set while GO is set. The histogram unit frees a set
in the cycle after ``i_release``. A waiting frame's boundary therefore comes
exactly two cycles after the release pulse and its first strobe three cycles
after it, as long as GO stays set.

Ingest and histogram unit
~~~~~~~~~~~~~~~~~~~~~~~~~

``o_event_valid`` delivers one accepted result, ``o_event``, with the set of
its frame, the gate bin for the exposure, and the bin and an in-gate hit bit
for each channel. Events are at least ``RMW_SPACING`` (4) cycles apart. After
the last event of a frame, and after its last window has closed, the ingest
pulses ``o_done_valid`` with the frame record and its counts filled in. A done
pulse never falls in the cycle of an event. The ingest is idle when no window
is open and its FIFO is empty.

``o_ev_missed``, ``o_ev_late``, ``o_ev_extra`` and ``o_ev_stray`` are pulses
for the register counters, and ``o_ev_oog`` is the number of out-of-gate
channel codes of the cycle (0 to 16).

Histogram unit and banks
~~~~~~~~~~~~~~~~~~~~~~~~

A set is free, owned by the accumulator (collecting or waiting for the chain)
or owned by the chain. ``o_set_owner[s]`` is high while the chain owns set
``s``. ``o_set_free[s]`` is high while set ``s`` is clean and unclaimed, and
low for both sets while the banks are cleared after reset.

For each event the histogram unit reads the word of every bank of the event's
set (bank ``c`` for channel ``c``, bank ``NUM_CHANNELS`` for the exposure)
that the event touches, adds one to the addressed half, and writes the word
back exactly ``BANK_RD_LAT`` cycles after the read. Because events are four
cycles apart, every write retires before the next read of the bank. A done
pulse moves the set to the waiting state. Once the last write of the frame has
been issued and ``BANK_RD_LAT`` cycles have passed, ``o_handoff_valid`` offers
the frame to the chain. The set belongs to the chain from the cycle after
``o_handoff_valid`` and ``i_handoff_ready``. ``i_release`` returns a set, now
clean, and frees it in the next cycle.

``blr_spad_banks`` holds ``2 x (NUM_CHANNELS + 1)`` banks of 2,048 words of
32 bits (two bins, the even bin in bits 15:0) behind the single-port RAM
wrapper ``blr_ram_1p``. Every port has a read latency of ``BANK_RD_LAT`` (3)
cycles from the request to the read data. The accumulator port addresses one
set, or both with ``i_acc_all`` (clearing after reset), with one enable,
write enable, address and write data per bank. The chain port addresses the
set ``i_chain_set`` and has:

* a statistics read port on one channel bank (``st``),
* an output port on another channel bank (``out``), which reads or writes zero,
* an exposure port (``exp``), which reads or writes zero,
* a clear port (``clr``) that writes zero to one word of every bank of the set.

A bank is driven by the side that owns its set, selected by registers kept per
bank, so that no select fans out to more than one bank.

Rate unit
~~~~~~~~~

The rate unit accepts one frame at a time at the handoff. It first offers the
frame to the DMA: ``o_claim`` is a pulse while ``i_claim_ready`` is high, and
``i_claim_drop`` in the same cycle says that the ring is full. A dropped
frame gets a clear-only pass, 2,048 cycles of ``clr``. Otherwise, for each
channel ``c``, the statistics pass reads bins 0 to ``NB - 1`` of channel
``c`` and the exposure, forms ``E``, ``C`` and ``A``, sums the window and the
totals, sends the raw beats when RAW is set, and hands ``spad_stats_t`` to
the detector (``o_stats_valid`` and ``i_stats_ready``). The output pass of
``c`` starts only when ``i_pass_ready`` is high after that handshake. It reads
the bins again, forms ``A`` and ``r``, sends one ``spad_bin_t`` per bin to the
detector (``o_bin_valid``, no ready, ``first`` on bin 0 and ``last`` on bin
``NB - 1``), sends the rate beats, and writes zero behind its reads. The
statistics pass of ``c + 1`` runs beside the output pass of ``c``, and the two
share the exposure port in alternate cycles. The last output pass writes zero
behind its exposure reads in the cycles that no statistics pass uses, so the
exposure bank is clean when that pass ends. The set is released once no bank
request has been made for ``BANK_RD_LAT`` cycles.

``o_chain_cfg`` is the configuration of the frame in the chain, held while the
frame is processed. A beat (``spad_beat_t``) carries four bins of one channel,
bin ``4 x index`` in bits 15:0, its kind (raw or rate) and ``last`` on the
last beat of the channel's area. Bins from ``NB`` on are zero.

Detector
~~~~~~~~

The detector accepts the statistics of a channel when it has received the
last bin of the previous channel. It starts dividing out ``mu`` as soon as the
statistics are offered, because an offer holds until it is taken, and then raises
``o_pass_ready``, which stays high until the first bin of the pass arrives.
It takes one bin in every cycle in which ``i_bin_valid`` is high, with no
stall. After the last bin it finishes the list and offers the channel's
header on ``o_hdr_valid`` and ``i_hdr_ready``.

DMA
~~~

The DMA claims entries as the specification states. It accepts raw and rate
beats and headers in any order and writes each to its place in the claimed
entry. A frame is complete when it has written every header, every rate beat
and, when RAW is set, every raw beat. It may hold frames in flight while the
next one streams in.

Budgets
-------

.. list-table::
   :header-rows: 1

   * - Item
     - Figure
   * - Counts, ``E``, ``C`` and ``A``
     - 16 bits unsigned, since ``S`` is at most 65,535
   * - Rate
     - Q1.15, 0 to 32,768, from a restoring divider of 17 one-bit stages and a rounding stage
   * - Window sums ``SH`` and ``SA``
     - 28 bits, at most 4,096 x 65,535
   * - Moving sums ``s``, ``H`` and ``V``
     - 20 bits each, at most 16 x 65,535
   * - Significance
     - ``16 x D16^2`` below 2^52 against ``ECHO_K^2 x max(B16, 16)`` below 2^41, in pipelined partial products
   * - Background rate ``mu``
     - Q1.32 from a radix-2 divider that starts when the statistics are offered
   * - Parabolic offsets
     - four radix-4 dividers in parallel, after the last bin of the channel
   * - Bank RAM
     - ``2 x (NUM_CHANNELS + 1)`` banks of 2,048 x 32, one 2,048 x 39 macro each in ASAP7 (34 at 16 channels)
   * - Step table
     - 64 x 28 bits in three copies: staging and pending in the register unit, active in the scheduler
   * - Accumulation
     - one read-modify-write per bank per accepted result, at least four cycles apart, written back three cycles after the read
   * - Chain, 16 channels x 4,096 bins, RAW set
     - about 4,158 cycles per channel and 70,600 cycles per frame, against 86,400 cycles at the throughput target
   * - Gap between the output passes of two channels
     - about 23 cycles in the detector and 40 in the rate unit, within the 64 of the estimate
   * - Write channel
     - two 32-beat FIFOs, one for each histogram stream, and bursts issued only when their data is buffered

The chain figures were measured by the rate unit's testbench and by
``spad-throughput``.
