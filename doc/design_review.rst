Design review
=============

The plan was reviewed before design work by reviewers who had no part in it,
working concrete cases through it. A second reading of the plan added DR10 to
DR14. The change to a clock timebase (DR11) was reviewed the same way before
its RTL was written, which added TB1 to TB7. Each row gives the failing case, its severity, the fix now in the
specification and the test or run that covers it. A row marked open has no
covering test or run yet. The names are runs of ``make test``.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR1
     - Every register write went through the checked staging copy. An interrupt handler that writes the read index once per frame restarted the N-step check each time, so the read index never applied, the ring filled and one frame in 17 was dropped.
     - high
     - Only the frame configuration is staged. COMMIT snapshots it into a pending copy that later writes cannot disturb. RING_RD, the interrupt registers, GO and the counters act on the write.
     - ``full-irq_handler`` (commit of DELAY and ECHO_K, acknowledge and RING_RD write every frame: one interrupt per frame, no drop), ``perf-target_rate``
   * - DR2
     - GO set 12 cycles after the configuration was written started the first frame with the old active copy, because the check had not finished.
     - high
     - GO from idle commits the staging copy, waits for its check and starts only if it passes.
     - ``perf-configure_and_go`` (after reset and after stops), ``full-go_toggle``
   * - DR3
     - A rounding tie window stated in output LSB rounded ``r - mean = 8192 + 1/255`` at shift 14 to even although the exact value lies above the tie.
     - high
     - The tie window is on the discarded part in correlation LSB, ``[2^(s-1), 2^(s-1) + 2^(24-F))``, at every shift.
     - ``unit-post`` ``test_ties`` (p2 ties at shifts 0, 8 and 14, p1 at 0 and 8), ``perf-near_ties`` (windows of 255 and 4,095 lags), every record bit-exact to the exact-rational model
   * - DR4
     - The accumulator released its set with the last chips still in the read-modify-write pipeline, and the transform read a word before its last write.
     - high
     - The set passes to the chain only after the last write has retired. An assertion checks that no unit writes a bank it does not own.
     - the record check of every top-level frame, the accumulator assertions on ownership and on PERIODS x N stored chips, ``corner-clipped_period``
   * - DR5
     - Leaving or entering diagnostics started no guard, so the first normal frame integrated returns of the alignment pattern.
     - medium
     - A change of CTRL.DIAG in either direction starts a guard.
     - ``corner-diag_to_normal`` (both directions, first normal frame exact)
   * - DR6
     - A reset of the block alone in mid-burst left the memory side owing beats, and later beats landed at wrong addresses.
     - high
     - The memory subordinate shares the block's reset. Clearing GO drains every response before the block reports idle.
     - ``full-reset_midway`` (reset with bursts outstanding, memory reset with the block), ``corner-reset_during_transform``, ``full-go_stop``, ``full-go_toggle``
   * - DR7
     - The statistics passes, not the bus, limited the chain. A window of 3,071 lags at m = 12 made the chain longer than the frame, and small-m frames accepted by the check overran.
     - high
     - A third read-out stream overlaps the next beam's window pass with the current full pass, divisions overlap, and the check's minimum frame is ``8 x t_x(m) + W`` from a tabulated slot that covers the tail of the last beam.
     - ``perf-min_frame_m7`` to ``perf-min_frame_m11`` (smallest accepted frame with the widest window), ``perf-full_window``, ``perf-target_rate``
   * - DR8
     - The bank lanes had no matching macro in the PDK, whose only 1R1W macros are register files of 32 x 46, 64 x 64 and 128 x 64.
     - medium
     - A 512 x 40 lane maps to eight 64 x 64 register files behind the RAM wrapper, with an extra read-mux stage. The 128 x 64 register file is not used, because the router cannot reach many of its pins. ``M_MAX`` sizes the lanes, so the reduced build with ``M_MAX`` = 10 has two 64 x 64 register files per lane.
     - ``make synth`` (1,024 register-file macros), ``make synth-m10`` (256), ``make pnr`` (reduced-size layout), ``fmtmacro-back_to_back`` and the ``m10-`` runs on the macro models
   * - DR9
     - Sixteen outstanding bursts could not cover 256-cycle write responses at full rate.
     - medium
     - Up to 32 bursts may be outstanding.
     - ``perf-bus_utilization`` (256-cycle responses, one beat per cycle), ``unit-dma`` ``test_throughput_m12`` and ``test_outstanding_limit``
   * - DR10
     - After a change from m = 12, D = 8 to m = 7, D = 1, a one-period guard of 127 samples let old-code returns from a cloud 15,000 samples away into the first two frames.
     - high
     - The guard lasts whole new periods covering at least the previous period length.
     - ``corner-change_to_shorter_code``, ``full-guard_on_change``, ``corner-mid_frame_change``
   * - DR11
     - A gap in ADC valid pauses the code but not the light in flight, so returns after the gap land one lag early.
     - medium
     - Timing counts clock cycles while the block runs. Valid bits travel with the samples through the delay lines, and a frame whose receive window holds a cycle without valid is discarded before the chain, counted in GAPS and flagged in STATUS.GAP and IRQ_STATUS.GAP. The scene of the testbench delays returns by clock cycles and drives junk data in every cycle without valid.
     - ``time-dr11_target`` (m = 12, D = 1, target 3,000 cycles away, one gap in mid-frame, later frames exact), ``time-random_gaps`` (target condition), ``time-valid_low_frames``, ``full-adc_gaps``, ``unit-ingest``
   * - DR12
     - A reused ring entry kept the previous frame's valid descriptor while new data was written, and a failed final descriptor write left it in place over new data.
     - high
     - A claimed entry first gets its descriptor with VALID clear, acknowledged before any frame data. Errors on any write of the entry, the final descriptor included, are counted in BUS_ERRORS and interrupt.
     - the write-order check of every top-level entry (invalidating descriptor first), ``full-ring_full`` (entries reused after 16 frames), ``full-bus_error``, ``unit-dma`` ``test_bus_errors``
   * - DR13
     - PHASE of N or more passed the check with no start state, so the LFSR ran from zero.
     - high
     - The check rejects PHASE of N or more.
     - ``full-registers`` (every reject rule), ``corner-reject_while_running``
   * - DR14
     - The echo threshold used the truncated mean in hardware but the exact mean in the model, so a peak exactly at the threshold was listed by one and not the other.
     - medium
     - The noise and the threshold are specified on the truncated mean ``mean_t`` and ``noise_t``, and the model computes them the same way.
     - ``corner-threshold_tie``, the model self-test ``test_model.py``
   * - TB1
     - GO cleared with the last frame's receive windows still open. Whether the receive side stopped with the emitter, and whether a gap in the remaining 63 cycles discarded the frame, was not stated.
     - high
     - The receive side runs until the last frame's windows have closed for every beam, and the rule applies in full. A stop in a guard still completes the frame before it. A discard is counted before IDLE.
     - ``time-stop_gaps``, ``time-window_edges``
   * - TB2
     - The plan put the reference DMAX valid samples behind the emitter. Built that way with an emitter that steps every cycle, one gap left the reference one cycle further behind, and every later frame binned its returns one lag early with no flag.
     - high
     - The reference is exactly 64 cycles behind the emitter, each delay line is DMAX - DELAY[b] cycles and shifts in every cycle, and DELAY is in cycles.
     - ``time-dr11_target`` (the frames after the discarded one are exact)
   * - TB3
     - A gap in a guard was said to have no effect, but with DELAY[b] up to 63 it can lie in the previous frame's window of a late beam.
     - medium
     - A gap has no effect only when it lies in no frame's window for any beam. Guard cycles inside the previous frame's windows still count.
     - ``time-guard_gaps``
   * - TB4
     - A gap in the first cycle after one beam's window can lie in another beam's window of the same frame and in the next frame's window, so two frames can be incomplete.
     - medium
     - The rule is per beam and frame. A cycle in the windows of two frames makes both incomplete, and GAPS counts two.
     - ``time-window_edges``
   * - TB5
     - After a DELAY change at a frame boundary, which DELAY a window used was not stated, so windows could overlap or leave a hole.
     - medium
     - Each frame's windows use the frame's own DELAY. Overlapping cycles belong to both frames and count as clipped in both. Cycles in the hole lie in no window.
     - ``time-delay_overlap``
   * - TB6
     - The cycle in which GAPS, STATUS.GAP and IRQ_STATUS.GAP change was not stated, nor the outcome of a GAPS write that meets a discard.
     - low
     - All three change in one cycle, after the frame's last window cycle and at most 100 cycles after its last emitter cycle. A GAPS write that meets a discard leaves GAPS at one and STATUS.GAP set.
     - ``time-gaps_write_race``, and the discard timing check of every gap test
   * - TB7
     - The rule said that the frame after a discard has no guard, but a configuration change at that boundary needs one.
     - low
     - The discard itself starts no guard. A configuration change at that boundary starts one as usual.
     - ``time-guard_gaps``
