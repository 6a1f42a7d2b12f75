Chirped ranging engine design
=============================

This page gives the contracts between the units of the chirped ranging engine
and the RAM mapping. What the ports and memory show is specified in
``doc/chirp_interface.rst``, and every width, rounding and constant that the
units share is in ``rtl/blr_chirp_pkg.sv``.

.. code-block:: text

    ADC xC -> blr_chirp_mix -> blr_chirp_cic -> blr_chirp_fir -> blr_chirp_accum <-> blr_chirp_banks
                  ^ tick, ref                                        |  handoff
    DAC  <- blr_chirp_nco (frames, sweeps, CORDIC)                   v
                                                     blr_chirp_dma claim, blr_chirp_fft job
    AXI4-Lite -> blr_chirp_csr                                       |
                                                     blr_chirp_fft -> blr_chirp_echo -> blr_chirp_dma -> AXI4

Timeline and frame marker
-------------------------

The NCO runs a timeline of one tick per cycle while a frame is sent and while
the front end drains after a stop. A tick (``chirp_tick_t``) travels with the
reference from the NCO to the mixer and on with the products. It carries:

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Field
     - Meaning
   * - ``tick``
     - the products of this cycle belong to the timeline; the integrators advance only on ticks
   * - ``in_frame``
     - the tick is a sample of a frame's sweep; drain ticks after a stop have it low and carry zero products
   * - ``frame_start``
     - sample ``t = 0`` of a frame's first sweep: the mixer takes the frame's DELAY here, the CIC its ``LOG_R``
   * - ``frame_end``
     - the last sample of the frame's last sweep: the mixer hands over the frame's clip counts after it
   * - ``cic_dump``
     - ``t mod R = R - 1``: the CIC forms an output from this product on
   * - ``fir_dump``
     - ``t mod 2R = 2R - 1``: the CIC output of this tick completes a decimated sample, and ``tag`` is valid
   * - ``tag``
     - the decimated sample's bookkeeping (``chirp_tag_t``), passed on by the CIC and FIR with the sample

The tag holds ``frame_first`` (decimated sample 0 of the frame's first sweep),
``record`` (the sample is record sample ``index`` of its sweep),
``first_sweep``, ``last_sweep``, ``frame_last`` (record sample ``N - 1`` of
the last sweep) and ``gap``, which the NCO sends low and the mixer sets when a
channel missed a sample in the ``2R`` ticks of the decimated sample.

The NCO keeps the configuration of the frame that it sends in
``o_frame_cfg``, from the cycle after the frame boundary to the cycle after
the next one. Every front-end unit and the accumulator copies the fields that
it needs from ``o_frame_cfg`` when the frame's marker (``frame_start`` or
``frame_first``) reaches it. The marker reaches the accumulator a few hundred
cycles after the boundary at most, and frames are at least 4,480 cycles long,
so the NCO's copy is still that frame's when any unit takes it.

Units
-----

Every unit has ``i_clk`` and ``i_rst_n`` and the ports below. Parameters are
NUM_CHANNELS (``C``) and N_MAX where a unit is sized by them. Arrays are
indexed by channel.

blr_chirp_nco
~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 8 62

   * - Port
     - Dir
     - Contract
   * - ``i_run``
     - in
     - frames may start while high (the run state of the register unit)
   * - ``i_cfg`` (``chirp_cfg_t``)
     - in
     - the active configuration, taken in the cycle after ``o_boundary``
   * - ``o_boundary``
     - out
     - one-cycle pulse in the frame boundary, exactly NCO_LEAD = 24 cycles before the frame's first ``o_sweep``
   * - ``o_frame_cfg`` (``chirp_cfg_t``)
     - out
     - the configuration of the frame being sent
   * - ``o_dac``, ``o_tx_en``, ``o_sweep``
     - out
     - the top-level outputs, registered
   * - ``o_tick`` (``chirp_tick_t``), ``o_ref`` (``chirp_ref_t``)
     - out
     - tick and reference of the DAC sample shown on ``o_dac`` exactly DMAX = 64 cycles earlier
   * - ``i_drained``
     - in
     - the accumulator has taken the tag with ``frame_last``; after a stop the drain ticks end here
   * - ``o_idle``
     - out
     - no frame is being sent and no drain runs

The first boundary after ``i_run`` rises comes at once. A boundary follows the
last sample of a frame while ``i_run`` is high, and otherwise the drain starts.

blr_chirp_mix
~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 8 62

   * - Port
     - Dir
     - Contract
   * - ``i_adc_valid``, ``i_adc_data[C]``
     - in
     - the top-level inputs
   * - ``i_tick``, ``i_ref``
     - in
     - from the NCO. The reference of cycle ``T`` is mixed with channel ``c``'s ADC sample of cycle ``T - 64 + DELAY[c]``
   * - ``i_delay[8]``
     - in
     - ``o_frame_cfg.delay``, taken at ``frame_start``
   * - ``o_tick``, ``o_iq[C]`` (I and Q, 16 bits signed each)
     - out
     - the tick with ``tag.gap`` filled in, and the products, at a fixed latency
   * - ``o_clip_valid``, ``o_clips[C]``
     - out
     - pulse after a frame's ``frame_end`` with the frame's clip counts (32 bits each)
   * - ``o_clip_inc``
     - out
     - clipped samples of the cycle over all channels (4 bits), for CLIPS

The delay lines of 64 samples and valid bits sit behind ``blr_ram_1r1w``.

blr_chirp_cic
~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 8 62

   * - Port
     - Dir
     - Contract
   * - ``i_tick``, ``i_iq[C]``
     - in
     - from the mixer
   * - ``i_log_r``
     - in
     - ``o_frame_cfg.log_r``, taken at ``frame_start``
   * - ``o_valid``, ``o_c[C]`` (I and Q, 16 bits signed)
     - out
     - one CIC output per ``cic_dump``, all channels at once
   * - ``o_fir_dump``, ``o_tag``
     - out
     - with ``o_valid``: the output completes a decimated sample, and its tag

blr_chirp_fir
~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 8 62

   * - Port
     - Dir
     - Contract
   * - ``i_valid``, ``i_c[C]``, ``i_fir_dump``, ``i_tag``
     - in
     - from the CIC
   * - ``i_fir[16]``
     - in
     - ``o_frame_cfg.fir``, taken for the decimated sample whose tag has ``frame_first``
   * - ``o_valid``, ``o_channel``, ``o_q``, ``o_y`` (18 bits signed), ``o_tag``
     - out
     - the ``2C`` outputs of a decimated sample, one per cycle in the order I then Q of channel 0, then channel 1 and so on, each with the sample's tag

blr_chirp_accum and blr_chirp_banks
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 8 62

   * - Port
     - Dir
     - Contract
   * - ``i_valid``, ``i_channel``, ``i_q``, ``i_y``, ``i_tag``
     - in
     - from the FIR
   * - ``i_frame_cfg``
     - in
     - ``o_frame_cfg``, taken at ``frame_first``
   * - ``i_clip_valid``, ``i_clips[C]``
     - in
     - from the mixer, kept for the frame that ends next
   * - ``o_bank_en[C]``, ``o_bank_we[C]``, ``o_bank_set[C]``, ``o_bank_addr[C]``, ``o_bank_wdata[C]``, ``i_bank_rdata[C]``
     - 
     - one port per channel into the banks; read data comes BANK_RD_LAT = 2 cycles after the read
   * - ``o_chain_owns[2]``
     - out
     - the set belongs to the chain (the banks switch that set's RAMs to the FFT port)
   * - ``o_handoff_valid``, ``o_handoff`` (``chirp_frame_t``), ``i_handoff_ready``
     - 
     - a frame's set is ready for the chain, held until taken
   * - ``i_release_fft``, ``i_release_fft_set``, ``i_release_drop``, ``i_release_drop_set``
     - in
     - a set returns: the FFT has read its last word, or the DMA dropped the frame at its claim
   * - ``o_drained``
     - out
     - pulse when the last output of the sample with ``frame_last`` has been taken
   * - ``o_ev_overrun``, ``o_ev_gap``, ``o_idle``
     - out
     - events for the counters, and no frame accumulating or waiting for handoff

The frame number is counted here: every ``frame_first`` tag starts a new
frame. ``blr_chirp_banks`` holds the two sets of ``C`` banks of N_MAX words
of 52 bits (the real part in bits 25:0, the imaginary part in bits 51:26), one
``blr_ram_1p`` each, and gives every RAM to the accumulator's
port of its channel or to the FFT's port by ``o_chain_owns``. The FFT port is
``i_fft_en``, ``i_fft_set``, ``i_fft_channel``, ``i_fft_addr`` and
``o_fft_rdata``, with the same read latency.

blr_chirp_fft
~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 8 62

   * - Port
     - Dir
     - Contract
   * - ``i_job_valid``, ``i_job`` (``chirp_job_t``), ``o_job_ready``
     - 
     - a frame's set to transform; one job may wait while another runs
   * - ``o_bank_en``, ``o_bank_set``, ``o_bank_channel``, ``o_bank_addr``, ``i_bank_rdata``
     - 
     - bank reads, data BANK_RD_LAT cycles later
   * - ``o_release``, ``o_release_set``
     - out
     - pulse when the data of the set's last word has been taken
   * - ``i_win_we``, ``i_win_addr``, ``i_win_data``
     - in
     - window table writes from the register unit, only while the block is idle
   * - ``i_enable``
     - in
     - the FFT and the echo unit advance only in cycles with ``i_enable`` high
   * - ``o_bin_valid``, ``o_bin`` (``chirp_bin_t``)
     - out
     - every bin of every channel in natural order, channel after channel; a bin passes in a cycle with ``o_bin_valid`` and ``i_enable`` high; ``frame_last`` marks only the last bin of the frame's last channel
   * - ``o_idle``
     - out
     - no job is held and the stages are empty

blr_chirp_echo
~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 8 62

   * - Port
     - Dir
     - Contract
   * - ``i_enable``, ``i_bin_valid``, ``i_bin``
     - in
     - from the FFT, same enable
   * - ``o_beat_valid``, ``o_beat`` (``chirp_beat_t``)
     - out
     - profile words of bins 0 to ``N/2 - 1``; a beat passes in a cycle with ``o_beat_valid`` and ``i_enable`` high
   * - ``o_hdr_valid``, ``o_hdr`` (``chirp_hdr_t``)
     - out
     - the channel header after the channel's last bin; passes like a beat
   * - ``o_idle``
     - out
     - no channel in progress, and no beat, header or division owed

The bin stream and both outputs hold while ``i_enable`` is low. The divisions
of a channel's header run on regardless, which only lets them finish earlier.

blr_chirp_dma
~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 8 62

   * - Port
     - Dir
     - Contract
   * - ``i_claim``, ``i_claim_frame`` (``chirp_frame_t``), ``o_claim_ready``, ``o_claim_drop``
     - 
     - a frame claims its entry in a cycle with ``i_claim`` and ``o_claim_ready``; ``o_claim_drop`` in the same cycle drops it
   * - ``o_enable``
     - out
     - the chain may advance: every beat and header offered in a cycle with ``o_enable`` high is taken; low while no frame is being fed
   * - ``i_beat_valid``, ``i_beat``, ``i_hdr_valid``, ``i_hdr``
     - in
     - from the echo unit
   * - ``i_ring_rd``, ``o_ring_wr``
     - 
     - ring indices
   * - ``o_ev_frame``, ``o_ev_bus_error``, ``o_ev_drop``, ``o_idle``
     - out
     - events, and no entry in flight or response owed
   * - ``o_axi_*``, ``i_axi_*``
     - 
     - the AXI4 write manager

The DMA is built on the ring core ``blr_dma_ring`` and the stream packer
``blr_dma_stream`` that it shares with the SPAD histogram processor. It feeds
one frame at a time, so ``o_claim_ready`` rises only when the previous frame's
last header has been taken. The FFT's waiting-job slot therefore stays unused,
and every frame pays the chain's pipeline latency once, about ``N + 110``
cycles.

blr_chirp_csr
~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 8 62

   * - Port
     - Dir
     - Contract
   * - ``i_axil_*``, ``o_axil_*``
     - 
     - the register port, through ``blr_axil_port``
   * - ``o_cfg`` (``chirp_cfg_t``), ``i_boundary``
     - 
     - the active copy; a pending copy becomes active at ``i_boundary`` and shows on ``o_cfg`` from the next cycle
   * - ``o_run``, ``i_idle``
     - 
     - run state from ``blr_run_ctrl``, and the whole block idle
   * - ``o_win_we``, ``o_win_addr``, ``o_win_data``
     - out
     - window table writes, clamped to 32,768
   * - ``i_ev_frame``, ``i_ev_bus_error``, ``i_ev_drop``, ``i_ev_overrun``, ``i_ev_gap``, ``i_clip_inc``
     - in
     - counter and interrupt events
   * - ``o_ring_rd``, ``i_ring_wr``
     - 
     - ring indices
   * - ``o_irq``
     - out
     - the interrupt

blr_chirp_top
~~~~~~~~~~~~~

The top level wires the units and holds the handoff. A set passes to the chain
when the accumulator offers it and both the DMA and the FFT can take it. The
DMA claims the entry in that cycle. A dropped frame returns its set in that
same cycle (``i_release_drop``), so the set never shows ``o_chain_owns``, and
any other becomes the FFT's job. ``o_chain_owns`` rises in the cycle after the
handoff, which is the first cycle in which the FFT may read the set. The block
is idle when every unit is.

RAM mapping
-----------

Arrays over 4,096 bits are mapped to the platform's one-port 2,048 x 39
macros by ``blr_ram_1p`` (and ``blr_ram_1r1w`` keeps smaller arrays in
flops).

.. list-table::
   :header-rows: 1

   * - Array
     - Size
     - Macros at 8 channels and N_MAX = 4,096
   * - banks
     - 2 sets x C x N_MAX x 52 bits
     - 16 banks of 2 columns x 2 rows, 64
   * - window table
     - N_MAX x 16 bits
     - 2
   * - FFT delay of stage 12
     - 2,048 words, two per address (1,024 x 182 bits, read and written on alternate cycles)
     - 5
   * - FFT delays of stages 7 to 11
     - 64 to 1,024 words of 2 x (33 + s) bits and a valid bit, behind ``blr_ram_1r1w``, in banks of at most 256 words (128 at stage 9) with their own address registers
     - 62 register files of 64 x 64
   * - FFT delays of stages 1 to 6
     - 1 to 32 words
     - flops (4,863 bits)

In all, 71 one-port macros of 2,048 x 39 and 62 register files of 64 x 64 at
eight channels and N_MAX = 4,096.

FFT pipeline
------------

The reader holds two jobs, issues one bit-reversed bank read and one window
table read per enabled cycle, and catches bank data that arrives during a hold
in a four-word FIFO. Stage ``s`` is a radix-2 delay-feedback stage with a delay
of ``2^(s-1)`` words. Stages 1 and 2 need no multiplier. Stages 3 to 12 form
each complex twiddle product from three real products, each of three 16 x 19
partial products added over successive cycles. A stage above the frame's size
passes its input by with a latency ``2^(s-1)`` shorter, so when N falls the
reader waits ``N_old - N_new`` enabled cycles between the old frame's last read
and the new frame's first. The first bin of a channel passes ``N - 1 + 14 + 7
(log2(N_MAX) - 2)`` enabled cycles after its first bank read (``N + 83`` at
N_MAX = 4,096).
