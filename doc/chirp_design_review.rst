Chirped ranging engine design review
====================================

The plan of the block was reviewed before design work by a reviewer who had
no part in it, working concrete cases through it (CR1 to CR5). Three more faults
of the plan came to light while the specification was written and the
reference model was tested against NumPy (CR6 to CR8). Each row gives the
failing case, its severity, the fix now in the specification or the reason for
none, and the test or run that covers it. The names are runs of ``make test``
unless another target is named.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - CR1
     - The FFT rounding at the input LSB swamped the weaker bins of a record that uses few of its bits. At N = 1,024, D = 16, one sweep and one noise-free 100-LSB target, the twiddle roundings left an error of about 28 LSB^2 in every bin, so a far bin holding ADC quantization noise was off by about 140 against an allowance near 9.
     - high
     - The accumulator measures each record's headroom while it writes the last sweep. The FFT shifts the record left by it and carries six guard fraction bits (CR8), and the echo unit takes twice the shift out of every float's exponent exactly.
     - ``chirp-dynamic_range``, the accuracy check of every profile in ``chirp-basic``, ``chirp-dynamic_range`` and ``chirp-every_size``, ``chirp-unit-fft`` (headroom 0 and large), and the model self-test on the 100-LSB record at 1 and 256 sweeps (``make test-model``)
   * - CR2
     - A smaller N right after a larger one made two frames meet in the FFT. Frame ``f`` at N = 4,096 and frame ``f + 1`` at N = 256 read back to back, and the short frame's bins reached the echo unit while the long frame's last channel was still in stage 12.
     - high
     - When N falls between consecutive frames, the reader waits ``N_old - N_new`` cycles, and an assertion checks that two frames never share a stage. Frames that end while the chain still works on the longer frame are counted as overruns.
     - ``chirp-unit-fft`` (a decrease of N between two waiting frames, both bit-exact), ``chirp-config_changes`` (N down and up at a boundary)
   * - CR3
     - The per-channel delay line added the hardware offset instead of removing it. With DELAY = 40 for a 40-cycle offset, a zero-range target was listed 20 bins too far.
     - medium
     - The reference and the record timing run DMAX = 64 cycles behind the DAC code, and channel ``c``'s line is ``64 - DELAY[c]`` cycles.
     - ``chirp-zero_range`` (DELAY 0, 17, 40 and 63 on four channels, each target at bin 0 within 1/8 bin)
   * - CR4
     - Front-end settings switched at the NCO's frame boundary overtook the old frame's last samples, and a stop lost them. With R from 32 to 8 the last record samples were scaled by 2^10 and wrapped, and with GO cleared the last set was never handed over, so the block never went idle.
     - medium (high for the hang)
     - A frame marker travels with the samples, and every unit takes the frame's settings when the marker reaches it. After the last sweep of a stop, the front end runs on zero input until the last record sample has been accumulated.
     - ``chirp-config_changes`` (R, the FIR coefficients, DELAY and the chirp changed at a boundary, the old frame bit-exact), ``chirp-go_clear``
   * - CR5
     - The FIR check summed the 16 stored coefficients once, although each is used twice. All 16 at 1/16 passed with a DC gain of 2.0.
     - low
     - The check bounds the 32-tap magnitude sum by 2.0, and the 18-bit output keeps one bit of headroom, so no accepted set can overflow.
     - ``chirp-fir_bound`` (the bound and one above, and a full-scale DC input through the accepted worst-case set), ``chirp-check_rules``
   * - CR6
     - Twiddles of 18 bits with 16 fraction bits, as planned, missed the power accuracy target: the error reached 9 times the allowance on the CR1 record, 17.5 times on a 1-LSB echo beside a 2,000-LSB echo, and 2.6 to 19 times on white records.
     - high
     - The twiddles have 24 fraction bits in 26 bits, which meets the target with a margin of more than ten on the same records.
     - the model self-tests against NumPy float64 (``make test-model``), ``chirp-unit-fft``, and the accuracy check in ``chirp-basic``, ``chirp-dynamic_range`` and ``chirp-every_size``
   * - CR7
     - A CIC compensator of unity DC gain with its passband to 0.4 of the output band has a tap magnitude sum of 2.05 to 2.29, so the plan's reset coefficients could not pass the plan's own check.
     - low
     - The reset set has a DC gain of exactly 7/8 and a magnitude sum of 1.97. The check is unchanged.
     - ``chirp-registers`` (the reset configuration passes the check and runs), ``chirp-check_rules``
   * - CR8
     - Four guard fraction bits, as first specified, missed the power accuracy target by up to 1.7 times on a full-scale impulse under the last coefficients of a Blackman-Harris window, where the windowed record keeps only about 15 bits.
     - medium
     - Six guard fraction bits, which meet the target on that record with a margin of more than three.
     - the model self-tests against NumPy float64 (``make test-model``), ``chirp-unit-fft`` (impulses under the window)
