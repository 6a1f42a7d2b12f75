// Chirped ranging engine top level

module blr_chirp_top
  import blr_chirp_pkg::*;
#(
    parameter int NUM_CHANNELS = MAX_CHANNELS,
    parameter int N_MAX = 4096
) (
    input logic i_clk,
    input logic i_rst_n,

    // Receiver and transmitter
    input logic i_adc_valid,
    input logic [NUM_CHANNELS-1:0][ADC_W-1:0] i_adc_data,
    output logic [DAC_W-1:0] o_dac,
    output logic o_tx_en,
    output logic o_sweep,

    // AXI4-Lite subordinate
    input logic i_axil_awvalid,
    output logic o_axil_awready,
    input logic [AXIL_ADDR_W-1:0] i_axil_awaddr,
    input logic [2:0] i_axil_awprot,
    input logic i_axil_wvalid,
    output logic o_axil_wready,
    input logic [AXIL_DATA_W-1:0] i_axil_wdata,
    input logic [AXIL_DATA_W/8-1:0] i_axil_wstrb,
    output logic o_axil_bvalid,
    input logic i_axil_bready,
    output logic [1:0] o_axil_bresp,
    input logic i_axil_arvalid,
    output logic o_axil_arready,
    input logic [AXIL_ADDR_W-1:0] i_axil_araddr,
    input logic [2:0] i_axil_arprot,
    output logic o_axil_rvalid,
    input logic i_axil_rready,
    output logic [AXIL_DATA_W-1:0] o_axil_rdata,
    output logic [1:0] o_axil_rresp,

    // AXI4 write manager
    output logic [AXI_ID_W-1:0] o_axi_awid,
    output logic [AXI_ADDR_W-1:0] o_axi_awaddr,
    output logic [AXI_LEN_W-1:0] o_axi_awlen,
    output logic [2:0] o_axi_awsize,
    output logic [1:0] o_axi_awburst,
    output logic o_axi_awlock,
    output logic [3:0] o_axi_awcache,
    output logic [2:0] o_axi_awprot,
    output logic o_axi_awvalid,
    input logic i_axi_awready,
    output logic [AXI_DATA_W-1:0] o_axi_wdata,
    output logic [AXI_DATA_W/8-1:0] o_axi_wstrb,
    output logic o_axi_wlast,
    output logic o_axi_wvalid,
    input logic i_axi_wready,
    input logic [AXI_ID_W-1:0] i_axi_bid,
    input logic [1:0] i_axi_bresp,
    input logic i_axi_bvalid,
    output logic o_axi_bready,

    // Interrupt
    output logic o_irq
);

  localparam int LOG_N_MAX = $clog2(N_MAX);
  localparam int ADDR_W = LOG_N_MAX;

  // Configuration and run control
  chirp_cfg_t active_cfg;
  chirp_cfg_t frame_cfg;
  logic run;
  logic boundary;
  logic block_idle;
  logic [RING_IDX_W-1:0] ring_rd;
  logic [RING_IDX_W-1:0] ring_wr;
  logic win_we;
  logic [LOG_N_MAX-1:0] win_addr;
  logic [WIN_W-1:0] win_data;

  // Front end
  chirp_tick_t nco_tick;
  chirp_ref_t nco_ref;
  logic nco_idle;
  logic drained;
  chirp_tick_t mix_tick;
  logic [NUM_CHANNELS-1:0][1:0][MIX_W-1:0] mix_iq;
  logic clip_valid;
  logic [NUM_CHANNELS-1:0][CLIP_W-1:0] clips;
  logic [3:0] clip_inc;
  logic cic_valid;
  logic [NUM_CHANNELS-1:0][1:0][MIX_W-1:0] cic_c;
  logic cic_fir_dump;
  chirp_tag_t cic_tag;
  logic fir_valid;
  logic [CHAN_W-1:0] fir_channel;
  logic fir_q;
  logic signed [DEC_W-1:0] fir_y;
  chirp_tag_t fir_tag;

  // Accumulator and banks
  logic [NUM_CHANNELS-1:0] acc_bank_en;
  logic [NUM_CHANNELS-1:0] acc_bank_we;
  logic [NUM_CHANNELS-1:0][SET_W-1:0] acc_bank_set;
  logic [NUM_CHANNELS-1:0][ADDR_W-1:0] acc_bank_addr;
  logic [NUM_CHANNELS-1:0][WORD_W-1:0] acc_bank_wdata;
  logic [NUM_CHANNELS-1:0][WORD_W-1:0] acc_bank_rdata;
  logic [NUM_SETS-1:0] chain_owns;
  logic handoff_valid;
  logic handoff_ready;
  chirp_frame_t handoff;
  logic acc_idle;
  logic ev_overrun;
  logic ev_gap;

  // Chain
  logic claim;
  logic claim_ready;
  logic claim_drop;
  logic job_valid;
  logic job_ready;
  chirp_job_t job;
  logic fft_bank_en;
  logic [SET_W-1:0] fft_bank_set;
  logic [CHAN_W-1:0] fft_bank_channel;
  logic [ADDR_W-1:0] fft_bank_addr;
  logic [WORD_W-1:0] fft_bank_rdata;
  logic release_fft;
  logic [SET_W-1:0] release_fft_set;
  logic chain_enable;
  logic bin_valid;
  chirp_bin_t bin;
  logic fft_idle;
  logic beat_valid;
  chirp_beat_t beat;
  logic hdr_valid;
  chirp_hdr_t hdr;
  logic echo_idle;
  logic dma_idle;
  logic ev_frame;
  logic ev_bus_error;
  logic ev_drop;

  // ---------------------------------------------------------------------------
  // Registers

  blr_chirp_csr #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .N_MAX       (N_MAX)
  ) u_csr (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_axil_awvalid(i_axil_awvalid),
      .o_axil_awready(o_axil_awready),
      .i_axil_awaddr (i_axil_awaddr),
      .i_axil_awprot (i_axil_awprot),
      .i_axil_wvalid (i_axil_wvalid),
      .o_axil_wready (o_axil_wready),
      .i_axil_wdata  (i_axil_wdata),
      .i_axil_wstrb  (i_axil_wstrb),
      .o_axil_bvalid (o_axil_bvalid),
      .i_axil_bready (i_axil_bready),
      .o_axil_bresp  (o_axil_bresp),
      .i_axil_arvalid(i_axil_arvalid),
      .o_axil_arready(o_axil_arready),
      .i_axil_araddr (i_axil_araddr),
      .i_axil_arprot (i_axil_arprot),
      .o_axil_rvalid (o_axil_rvalid),
      .i_axil_rready (i_axil_rready),
      .o_axil_rdata  (o_axil_rdata),
      .o_axil_rresp  (o_axil_rresp),
      .o_cfg         (active_cfg),
      .i_boundary    (boundary),
      .o_run         (run),
      .i_idle        (block_idle),
      .o_win_we      (win_we),
      .o_win_addr    (win_addr),
      .o_win_data    (win_data),
      .i_ev_frame    (ev_frame),
      .i_ev_bus_error(ev_bus_error),
      .i_ev_drop     (ev_drop),
      .i_ev_overrun  (ev_overrun),
      .i_ev_gap      (ev_gap),
      .i_clip_inc    (clip_inc),
      .o_ring_rd     (ring_rd),
      .i_ring_wr     (ring_wr),
      .o_irq         (o_irq)
  );

  // ---------------------------------------------------------------------------
  // Front end

  blr_chirp_nco u_nco (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_run       (run),
      .i_cfg       (active_cfg),
      .o_boundary  (boundary),
      .o_frame_cfg (frame_cfg),
      .o_dac       (o_dac),
      .o_tx_en     (o_tx_en),
      .o_sweep     (o_sweep),
      .o_tick      (nco_tick),
      .o_ref       (nco_ref),
      .i_drained   (drained),
      .o_idle      (nco_idle)
  );

  blr_chirp_mix #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_mix (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_adc_valid (i_adc_valid),
      .i_adc_data  (i_adc_data),
      .i_tick      (nco_tick),
      .i_ref       (nco_ref),
      .i_delay     (frame_cfg.delay),
      .o_tick      (mix_tick),
      .o_iq        (mix_iq),
      .o_clip_valid(clip_valid),
      .o_clips     (clips),
      .o_clip_inc  (clip_inc)
  );

  blr_chirp_cic #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_cic (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_tick    (mix_tick),
      .i_iq      (mix_iq),
      .i_log_r   (frame_cfg.log_r),
      .o_valid   (cic_valid),
      .o_c       (cic_c),
      .o_fir_dump(cic_fir_dump),
      .o_tag     (cic_tag)
  );

  blr_chirp_fir #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_fir (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_valid   (cic_valid),
      .i_c       (cic_c),
      .i_fir_dump(cic_fir_dump),
      .i_tag     (cic_tag),
      .i_fir     (frame_cfg.fir),
      .o_valid   (fir_valid),
      .o_channel (fir_channel),
      .o_q       (fir_q),
      .o_y       (fir_y),
      .o_tag     (fir_tag)
  );

  // ---------------------------------------------------------------------------
  // Accumulator and banks

  blr_chirp_accum #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .N_MAX       (N_MAX)
  ) u_accum (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_valid           (fir_valid),
      .i_channel         (fir_channel),
      .i_q               (fir_q),
      .i_y               (fir_y),
      .i_tag             (fir_tag),
      .i_frame_cfg       (frame_cfg),
      .i_clip_valid      (clip_valid),
      .i_clips           (clips),
      .o_bank_en         (acc_bank_en),
      .o_bank_we         (acc_bank_we),
      .o_bank_set        (acc_bank_set),
      .o_bank_addr       (acc_bank_addr),
      .o_bank_wdata      (acc_bank_wdata),
      .i_bank_rdata      (acc_bank_rdata),
      .o_chain_owns      (chain_owns),
      .o_handoff_valid   (handoff_valid),
      .o_handoff         (handoff),
      .i_handoff_ready   (handoff_ready),
      .i_release_fft     (release_fft),
      .i_release_fft_set (release_fft_set),
      .i_release_drop    (claim && claim_drop),
      .i_release_drop_set(handoff.set),
      .o_drained         (drained),
      .o_ev_overrun      (ev_overrun),
      .o_ev_gap          (ev_gap),
      .o_idle            (acc_idle)
  );

  blr_chirp_banks #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .N_MAX       (N_MAX)
  ) u_banks (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_chain_owns (chain_owns),
      .i_bank_en    (acc_bank_en),
      .i_bank_we    (acc_bank_we),
      .i_bank_set   (acc_bank_set),
      .i_bank_addr  (acc_bank_addr),
      .i_bank_wdata (acc_bank_wdata),
      .o_bank_rdata (acc_bank_rdata),
      .i_fft_en     (fft_bank_en),
      .i_fft_set    (fft_bank_set),
      .i_fft_channel(fft_bank_channel),
      .i_fft_addr   (fft_bank_addr),
      .o_fft_rdata  (fft_bank_rdata)
  );

  // ---------------------------------------------------------------------------
  // Handoff: the DMA claims the ring entry as the set passes, and a dropped frame returns its
  // set at once instead of becoming the transform's job

  assign handoff_ready = claim_ready && job_ready;
  assign claim = handoff_valid && handoff_ready;
  assign job_valid = claim && !claim_drop;

  always_comb begin
    job = '0;
    job.set = handoff.set;
    job.log_n = handoff.cfg.log_n;
    job.win_en = handoff.cfg.win_en;
    job.bg_lo = handoff.cfg.bg_lo;
    job.bg_hi = handoff.cfg.bg_hi;
    job.echo_k = handoff.cfg.echo_k;
    job.headroom = handoff.headroom;
  end

  // ---------------------------------------------------------------------------
  // Chain

  blr_chirp_fft #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .N_MAX       (N_MAX)
  ) u_fft (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_job_valid    (job_valid),
      .i_job          (job),
      .o_job_ready    (job_ready),
      .o_bank_en      (fft_bank_en),
      .o_bank_set     (fft_bank_set),
      .o_bank_channel (fft_bank_channel),
      .o_bank_addr    (fft_bank_addr),
      .i_bank_rdata   (fft_bank_rdata),
      .o_release      (release_fft),
      .o_release_set  (release_fft_set),
      .i_win_we       (win_we),
      .i_win_addr     (win_addr),
      .i_win_data     (win_data),
      .i_enable       (chain_enable),
      .o_bin_valid    (bin_valid),
      .o_bin          (bin),
      .o_idle         (fft_idle)
  );

  blr_chirp_echo #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_echo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_enable    (chain_enable),
      .i_bin_valid (bin_valid),
      .i_bin       (bin),
      .o_beat_valid(beat_valid),
      .o_beat      (beat),
      .o_hdr_valid (hdr_valid),
      .o_hdr       (hdr),
      .o_idle      (echo_idle)
  );

  blr_chirp_dma #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .N_MAX       (N_MAX)
  ) u_dma (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_claim       (claim),
      .i_claim_frame (handoff),
      .o_claim_ready (claim_ready),
      .o_claim_drop  (claim_drop),
      .o_enable      (chain_enable),
      .i_beat_valid  (beat_valid),
      .i_beat        (beat),
      .i_hdr_valid   (hdr_valid),
      .i_hdr         (hdr),
      .i_ring_rd     (ring_rd),
      .o_ring_wr     (ring_wr),
      .o_ev_frame    (ev_frame),
      .o_ev_bus_error(ev_bus_error),
      .o_ev_drop     (ev_drop),
      .o_idle        (dma_idle),
      .o_axi_awid    (o_axi_awid),
      .o_axi_awaddr  (o_axi_awaddr),
      .o_axi_awlen   (o_axi_awlen),
      .o_axi_awsize  (o_axi_awsize),
      .o_axi_awburst (o_axi_awburst),
      .o_axi_awlock  (o_axi_awlock),
      .o_axi_awcache (o_axi_awcache),
      .o_axi_awprot  (o_axi_awprot),
      .o_axi_awvalid (o_axi_awvalid),
      .i_axi_awready (i_axi_awready),
      .o_axi_wdata   (o_axi_wdata),
      .o_axi_wstrb   (o_axi_wstrb),
      .o_axi_wlast   (o_axi_wlast),
      .o_axi_wvalid  (o_axi_wvalid),
      .i_axi_wready  (i_axi_wready),
      .i_axi_bid     (i_axi_bid),
      .i_axi_bresp   (i_axi_bresp),
      .i_axi_bvalid  (i_axi_bvalid),
      .o_axi_bready  (o_axi_bready)
  );

  assign block_idle = nco_idle && acc_idle && fft_idle && echo_idle && dma_idle;

`ifndef SYNTHESIS
  // ---------------------------------------------------------------------------
  // Assertions

  // The accumulator reaches only sets that it owns
  for (genvar channel = 0; channel < NUM_CHANNELS; channel++) begin : g_owner
    a_acc_owns_set :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        acc_bank_en[channel] |-> !chain_owns[acc_bank_set[channel]])
    else $error("accumulator reaches set %0d of the chain", acc_bank_set[channel]);
  end

  // The transform reads only a set that the chain owns
  a_fft_owns_set :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fft_bank_en |-> chain_owns[fft_bank_set])
  else $error("transform reads set %0d of the accumulator", fft_bank_set);

  // A set passes to the chain only while the accumulator owns it
  a_handoff_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      handoff_valid |-> !chain_owns[handoff.set])
  else $error("handoff of set %0d that the chain owns", handoff.set);

  // Only the chain returns a set after the transform
  a_release_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      release_fft |-> chain_owns[release_fft_set])
  else $error("release of set %0d that the chain does not own", release_fft_set);

  // A frame that passes becomes the transform's job or is dropped, never both
  a_claim_outcome :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      claim |-> (job_valid != claim_drop))
  else $error("claim with neither or both of job and drop");
`endif

endmodule
