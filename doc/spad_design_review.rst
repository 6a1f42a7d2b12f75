SPAD histogram processor design review
======================================

The plan of the block was reviewed before design work by a reviewer who had
no part in it, working concrete cases through it (SR1 to SR7). The
specification that refines the plan was reviewed the same way before the
detector was finished (SR8 to SR14). Each row gives the failing case, its
severity, the fix now in the specification or the reason for none, and the
test or run that covers it. The names are runs of ``make test``.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - SR1
     - A global threshold on corrected rates listed noise from thinly armed bins. With 8 steps at delays 0, 512 and so on, shot counts 1, 3, ... 15 and background 0.002 per bin, one photon at bin 100 in a bin armed by one shot read as rate 1.0 and became the largest echo, ahead of a real target at bin 2,000.
     - high
     - Detection tests the counts: ``D^2 > (ECHO_K/16)^2 x max(B, 1)`` over ``W`` bins with ``B = mu x V``. Peaks are placed on the rates.
     - ``spad-sparse_single_photon`` (the counts 1 to 15 with the photon placed at bin 100, which is never listed), ``spad-sparse_steps`` (the counts multiplied by 8, at which the target at 2,000 is the first echo, because with the counts 1 to 15 no bin near 2,000 has enough armed shots for a target to pass ECHO_K 6)
   * - SR2
     - A front end slower than SHOT_PERIOD had its results slide into later shots, credited to a later delay, with every error counter at zero.
     - high
     - Every strobe carries a 4-bit tag that the result returns. A result with the wrong tag for its window is LATE and the shot is MISSED.
     - ``spad-late_frontend``, ``spad-late_at_boundary``
   * - SR3
     - An empty background window divided by zero.
     - medium
     - ``mu = 0`` and BG_EMPTY when the window has no observed bin. The check rejects a window wholly below the lowest gate delay.
     - ``spad-bg_empty``, ``spad-check_rules``
   * - SR4
     - A long-range frame followed by a short one that its own bound accepted overran six times in a row.
     - medium
     - A boundary with no free set waits, the laser pauses, and the wait is counted and flagged. No frame is lost.
     - ``spad-long_to_short``
   * - SR5
     - A flat-topped moving sum put the echo at the plateau's left edge, ``W/2`` bins early.
     - medium
     - A peak is a run of equal sums, reported at its center with the parabola through the run's neighbors.
     - ``spad-widths`` (one-bin and four-bin targets at ``W`` = 1, 4 and 16)
   * - SR6
     - A peak beside a bin not observed took a zero neighbor into its parabola.
     - low
     - A neighbor that is not observed is never used in the parabola (see SR8 for the edge peak that replaced the rejection).
     - ``spad-peak_edges``
   * - SR7
     - The step table budget left out the pending copy.
     - low
     - Three copies of 64 entries (staging and pending in the register unit, active in the scheduler).
     - ``make synth-spad``
   * - SR8
     - A return that every armed shot detected left no armed shot behind it, so the following bins were not observed and the rule that both neighbors be observed never listed the strongest returns. Targets at the first ``W`` bins of the lowest gate and near ``NB - W`` were lost the same way.
     - high
     - A run with one present neighbor that is lower is an edge peak, with OFF = 0 and EDGE set. The check rejects ``W`` not below ``NB``.
     - ``spad-peak_edges``, ``spad-saturated_return``
   * - SR9
     - Background broke the plateau of one return into several local maxima, each significant, so one return filled two or three places in the list of four (60 photons at bin 1,000 and one each at 997 and 1,003 gave two echoes and none at 1,000).
     - high
     - Consecutive significant positions form a stretch, and only the peak with the largest AMP of each stretch is listed.
     - ``spad-broken_plateau``, ``spad-thesis_uniform``, ``spad-thesis_background``, ``spad-thesis_detection``
   * - SR10
     - Under background the kept peak can lie anywhere on the plateau of a return, up to ``(W - 1)/2`` bins from the return.
     - medium
     - Not fixed. The plan fixes the parabolic position on the sums. The specification now states the bound and advises a ``W`` equal to the return's width in bins, at which the sums have one peak and the bound does not apply.
     - ``spad-matched_width`` (``W`` equal to the return's width, first echo within one bin of the return), and the other Poisson scenes check the first echo within ``(W - 1)/2 + 1`` bins of the return
   * - SR11
     - A run of equal sums longer than 32 positions (a flat return 48 bins wide at ``W`` = 16) is not a peak.
     - low
     - Not fixed. The limit keeps the center delay line short and is stated in the specification.
     - the detector's run-length rule in every record check
   * - SR12
     - The 4-bit tag repeats every 16 shots, so a front end exactly 16 shots late is accepted.
     - low
     - Not fixed. The front-end contract in the specification states the limit.
     - none
   * - SR13
     - An ECHO_K below 16 lets a single photon pass the test, which reopens SR1.
     - low
     - The check rejects ECHO_K below 16.
     - ``spad-check_rules``
   * - SR14
     - Ten rules could be read two ways: when a write takes effect, the snapshot of a GO written before idle, the zero bits of an entry, the order of completion, the WAIT count, the first tag, a counter write without strobes, the stray count after a restart, and the ERROR bit of the final descriptor.
     - medium
     - Each is now stated in the specification.
     - ``spad-registers``, ``spad-go_toggle``, ``spad-strays_idle``, ``spad-bus_error``
