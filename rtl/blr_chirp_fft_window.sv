// Transform bank reader and window

module blr_chirp_fft_window
  import blr_chirp_pkg::*;
#(
    parameter  int NUM_CHANNELS = MAX_CHANNELS,
    parameter  int N_MAX        = 4096,
    localparam int LOG_N_MAX    = $clog2(N_MAX)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_enable,

    // Jobs
    input  logic       i_job_valid,
    input  chirp_job_t i_job,
    output logic       o_job_ready,
    output logic       o_job_held,

    // Bank reads
    output logic                 o_bank_en,
    output logic [    SET_W-1:0] o_bank_set,
    output logic [   CHAN_W-1:0] o_bank_channel,
    output logic [LOG_N_MAX-1:0] o_bank_addr,
    input  logic [   WORD_W-1:0] i_bank_rdata,
    output logic                 o_release,
    output logic [    SET_W-1:0] o_release_set,

    // Window table writes
    input logic                 i_win_we,
    input logic [LOG_N_MAX-1:0] i_win_addr,
    input logic [    WIN_W-1:0] i_win_data,

    // Job whose first word is read in this cycle
    output logic       o_start,
    output chirp_job_t o_start_job,

    // Windowed samples xw in bit-reversed order
    output logic o_valid,
    output logic o_first,
    output logic [LOG_N_W-1:0] o_log_n,
    output logic signed [FFT_IN_W-1:0] o_re,
    output logic signed [FFT_IN_W-1:0] o_im
);

  localparam int SIZE_W = LOG_N_MAX + 1;
  localparam logic [SIZE_W-1:0] GAP_MAX = SIZE_W'(N_MAX);
  localparam int POP_LAT = BANK_RD_LAT + 1;
  localparam int DATA_W = WORD_W + WIN_W;
  localparam int FIFO_DEPTH = 4;

  // Record word in two halves for the window product, the high one signed
  localparam int LOW_W = ACC_W / 2;
  localparam int HIGH_W = ACC_W - LOW_W;
  localparam int PART_W = HIGH_W + WIN_W + 1;
  localparam int PRODUCT_W = ACC_W + WIN_W + 1;
  localparam logic [PART_W-1:0] ROUND = PART_W'(1) << (WIN_SHIFT - 1);
  localparam int WINDOW_LAT = 2;

  // Tag of one read, from the read to the pop of its data
  typedef struct packed {
    logic first;
    logic [LOG_N_W-1:0] log_n;
    logic [HEADROOM_W-1:0] headroom;
    logic win_en;
  } tag_t;

  // Job slots
  logic head_valid_r;
  logic head_valid_nxt;
  chirp_job_t head_r;
  chirp_job_t head_nxt;
  logic wait_valid_r;
  logic wait_valid_nxt;
  chirp_job_t wait_r;
  chirp_job_t wait_nxt;
  logic job_ready_r;
  logic accept;

  // Read position and the gap before a smaller frame
  logic running_r;
  logic running_nxt;
  logic [LOG_N_MAX-1:0] index_r;
  logic [LOG_N_MAX-1:0] index_nxt;
  logic [CHAN_W-1:0] channel_r;
  logic [CHAN_W-1:0] channel_nxt;
  logic [SIZE_W-1:0] size;
  logic [SIZE_W-1:0] size_nxt;
  logic [SIZE_W-1:0] last_size_r;
  logic [SIZE_W-1:0] last_size_nxt;
  logic [SIZE_W-1:0] gap_r;
  logic [SIZE_W-1:0] gap_nxt;
  logic [SIZE_W-1:0] need;
  logic [SIZE_W-1:0] need_nxt;
  logic ready_r;
  logic ready_nxt;
  logic issue;
  logic start;
  logic last_in_channel;
  logic last_channel;
  logic done;

  // Addresses of the next read
  logic [LOG_N_MAX-1:0] reversed;
  logic [LOG_N_MAX-1:0] bank_addr_r;
  logic [LOG_N_MAX-1:0] win_addr_r;

  // Read data
  logic [BANK_RD_LAT-1:0] arrive_r;
  logic [BANK_RD_LAT-1:0] arrive_last_r;
  logic [BANK_RD_LAT-1:0][SET_W-1:0] arrive_set_r;
  logic win_ram_en;
  logic [LOG_N_MAX-1:0] win_ram_addr;
  logic [WIN_W-1:0] win_rd_data;
  logic [WIN_W-1:0] win_hold_r;
  logic fifo_pop;
  logic [DATA_W-1:0] fifo_data;
  logic fifo_empty;
  logic fifo_full;
  logic [$clog2(FIFO_DEPTH+1)-1:0] fifo_count;
  tag_t tag_in;
  logic [POP_LAT-1:0] tag_valid_r;
  tag_t tag_r[POP_LAT];

  // Registered record word
  logic word_valid_r;
  logic word_first_r;
  logic [LOG_N_W-1:0] word_log_n_r;
  logic [HEADROOM_W-1:0] word_headroom_r;
  logic word_win_en_r;
  logic [WIN_W-1:0] word_win_r;
  logic signed [ACC_W-1:0] word_re_r;
  logic signed [ACC_W-1:0] word_im_r;

  // Window products
  logic [WINDOW_LAT-1:0] valid_r;
  logic [WINDOW_LAT-1:0] first_r;
  logic [WINDOW_LAT-1:0][LOG_N_W-1:0] log_n_r;
  logic signed [ACC_W-1:0] shifted_re_r;
  logic signed [ACC_W-1:0] shifted_im_r;
  logic [WIN_W-1:0] coef_r;
  logic signed [PART_W-1:0] low_re_r;
  logic signed [PART_W-1:0] low_im_r;
  logic signed [PART_W-1:0] high_re_r;
  logic signed [PART_W-1:0] high_im_r;
  logic signed [PRODUCT_W-1:0] product_re;
  logic signed [PRODUCT_W-1:0] product_im;

  // Size of a frame
  function automatic logic [SIZE_W-1:0] frame_size(input logic [LOG_N_W-1:0] log_n);
    frame_size = SIZE_W'(1) << log_n;
  endfunction

  // Wait before a smaller frame
  function automatic logic [SIZE_W-1:0] gap_need(input logic [SIZE_W-1:0] last_size,
                                                 input logic [SIZE_W-1:0] new_size);
    gap_need = (last_size > new_size) ? last_size - new_size : '0;
  endfunction

  // Take a job while the waiting slot is free
  assign accept = i_job_valid && job_ready_r;
  assign o_job_ready = job_ready_r;
  assign o_job_held = head_valid_r;

  // Read one word in every enabled cycle while a job runs
  assign issue = i_enable && ready_r;
  assign start = issue && !running_r;
  assign size = frame_size(head_r.log_n);
  assign last_in_channel = index_r == LOG_N_MAX'(size - 1'b1);
  assign last_channel = channel_r == CHAN_W'(NUM_CHANNELS - 1);
  assign done = issue && last_in_channel && last_channel;
  assign need = gap_need(last_size_r, size);

  always_comb begin
    head_valid_nxt = head_valid_r;
    head_nxt = head_r;
    wait_valid_nxt = wait_valid_r;
    wait_nxt = wait_r;
    if (done) begin
      head_valid_nxt = wait_valid_r;
      head_nxt = wait_r;
      wait_valid_nxt = 1'b0;
    end
    if (accept) begin
      if (!head_valid_nxt) begin
        head_valid_nxt = 1'b1;
        head_nxt = i_job;
      end else begin
        wait_valid_nxt = 1'b1;
        wait_nxt = i_job;
      end
    end
  end

  always_comb begin
    running_nxt = running_r;
    index_nxt = index_r;
    channel_nxt = channel_r;
    last_size_nxt = last_size_r;
    gap_nxt = gap_r;
    if (issue) begin
      running_nxt = !done;
      index_nxt   = last_in_channel ? '0 : index_r + 1'b1;
      if (last_in_channel) begin
        channel_nxt = last_channel ? '0 : channel_r + 1'b1;
      end
      last_size_nxt = size;
      gap_nxt = '0;
    end else if (i_enable && gap_r != GAP_MAX) begin
      gap_nxt = gap_r + 1'b1;
    end
    size_nxt  = frame_size(head_nxt.log_n);
    need_nxt  = gap_need(last_size_nxt, size_nxt);
    ready_nxt = head_valid_nxt && (running_nxt || gap_nxt >= need_nxt);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_valid_r <= 1'b0;
      wait_valid_r <= 1'b0;
      job_ready_r <= 1'b0;
      running_r <= 1'b0;
      index_r <= '0;
      channel_r <= '0;
      last_size_r <= '0;
      gap_r <= GAP_MAX;
      ready_r <= 1'b0;
    end else begin
      head_valid_r <= head_valid_nxt;
      wait_valid_r <= wait_valid_nxt;
      job_ready_r <= !wait_valid_nxt;
      running_r <= running_nxt;
      index_r <= index_nxt;
      channel_r <= channel_nxt;
      last_size_r <= last_size_nxt;
      gap_r <= gap_nxt;
      ready_r <= ready_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    head_r <= head_nxt;
    wait_r <= wait_nxt;
  end

  // Address the next read in bit-reversed order
  // Reversing all LOG_N_MAX bits gives the window index m x N_MAX / N, and the bank address is
  // that index shifted down to N.
  always_comb begin
    for (int bit_idx = 0; bit_idx < LOG_N_MAX; bit_idx++) begin
      reversed[bit_idx] = index_nxt[LOG_N_MAX-1-bit_idx];
    end
  end

  always_ff @(posedge i_clk) begin
    bank_addr_r <= reversed >> (LOG_N_MAX - int'(head_nxt.log_n));
    win_addr_r  <= reversed;
  end

  assign o_bank_en = issue;
  assign o_bank_set = head_r.set;
  assign o_bank_channel = channel_r;
  assign o_bank_addr = bank_addr_r;

  assign o_start = start;
  assign o_start_job = head_r;

  // Window table, written only while the block is idle
  assign win_ram_en = i_win_we || (issue && head_r.win_en);
  assign win_ram_addr = i_win_we ? i_win_addr : win_addr_r;

  blr_ram_1p #(
      .WIDTH(WIN_W),
      .DEPTH(N_MAX)
  ) u_win_ram (
      .i_clk    (i_clk),
      .i_en     (win_ram_en),
      .i_we     (i_win_we),
      .i_addr   (win_ram_addr),
      .i_wdata  (i_win_data),
      .o_rd_data(win_rd_data)
  );

  // Follow each read to its data, in every cycle whether enabled or not
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      arrive_r <= '0;
    end else begin
      arrive_r <= {arrive_r[BANK_RD_LAT-2:0], issue};
    end
  end

  always_ff @(posedge i_clk) begin
    arrive_last_r <= {arrive_last_r[BANK_RD_LAT-2:0], done};
    arrive_set_r  <= {arrive_set_r[BANK_RD_LAT-2:0], head_r.set};
  end

  // Keep the window coefficient from the cycle after its read
  always_ff @(posedge i_clk) begin
    if (arrive_r[0]) begin
      win_hold_r <= win_rd_data;
    end
  end

  // Queue the words until the pipeline takes them, so a hold loses nothing
  blr_fifo #(
      .WIDTH(DATA_W),
      .DEPTH(FIFO_DEPTH)
  ) u_fifo (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_push     (arrive_r[BANK_RD_LAT-1]),
      .i_push_data({win_hold_r, i_bank_rdata}),
      .i_pop      (fifo_pop),
      .o_pop_data (fifo_data),
      .o_empty    (fifo_empty),
      .o_full     (fifo_full),
      .o_count    (fifo_count)
  );

  // Return the set once its last word is in
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_release <= 1'b0;
    end else begin
      o_release <= arrive_r[BANK_RD_LAT-1] && arrive_last_r[BANK_RD_LAT-1];
    end
  end

  always_ff @(posedge i_clk) begin
    o_release_set <= arrive_set_r[BANK_RD_LAT-1];
  end

  // Tag each read, and pop its data a fixed number of enabled cycles later
  always_comb begin
    tag_in.first = start;
    tag_in.log_n = head_r.log_n;
    tag_in.headroom = head_r.headroom[channel_r];
    tag_in.win_en = head_r.win_en;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tag_valid_r <= '0;
    end else if (i_enable) begin
      tag_valid_r <= {tag_valid_r[POP_LAT-2:0], issue};
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_enable) begin
      tag_r[0] <= tag_in;
      for (int step = 1; step < POP_LAT; step++) begin
        tag_r[step] <= tag_r[step-1];
      end
    end
  end

  assign fifo_pop = i_enable && tag_valid_r[POP_LAT-1];

  // Registered record word
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      word_valid_r <= 1'b0;
    end else if (i_enable) begin
      word_valid_r <= tag_valid_r[POP_LAT-1];
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_enable) begin
      word_first_r <= tag_r[POP_LAT-1].first;
      word_log_n_r <= tag_r[POP_LAT-1].log_n;
      word_headroom_r <= tag_r[POP_LAT-1].headroom;
      word_win_en_r <= tag_r[POP_LAT-1].win_en;
      word_win_r <= fifo_data[WORD_W+:WIN_W];
      word_re_r <= fifo_data[ACC_W-1:0];
      word_im_r <= fifo_data[WORD_W-1:ACC_W];
    end
  end

  // Carry the tags through the window
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else if (i_enable) begin
      valid_r <= {valid_r[WINDOW_LAT-2:0], word_valid_r};
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_enable) begin
      first_r <= {first_r[WINDOW_LAT-2:0], word_first_r};
      log_n_r <= {log_n_r[WINDOW_LAT-2:0], word_log_n_r};
    end
  end

  // Shift by the headroom and pick the coefficient
  always_ff @(posedge i_clk) begin
    if (i_enable) begin
      shifted_re_r <= word_re_r <<< word_headroom_r;
      shifted_im_r <= word_im_r <<< word_headroom_r;
      coef_r <= word_win_en_r ? word_win_r : WIN_W'(WIN_ONE);
    end
  end

  // Multiply each half by the coefficient, with the rounding constant in the low product
  always_ff @(posedge i_clk) begin
    if (i_enable) begin
      low_re_r  <= $signed({1'b0, shifted_re_r[LOW_W-1:0]}) * $signed({1'b0, coef_r}) + ROUND;
      low_im_r  <= $signed({1'b0, shifted_im_r[LOW_W-1:0]}) * $signed({1'b0, coef_r}) + ROUND;
      high_re_r <= $signed(shifted_re_r[ACC_W-1:LOW_W]) * $signed({1'b0, coef_r});
      high_im_r <= $signed(shifted_im_r[ACC_W-1:LOW_W]) * $signed({1'b0, coef_r});
    end
  end

  // Add the halves and drop the fraction
  assign product_re = (PRODUCT_W'(high_re_r) <<< LOW_W) + PRODUCT_W'(low_re_r);
  assign product_im = (PRODUCT_W'(high_im_r) <<< LOW_W) + PRODUCT_W'(low_im_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_valid <= 1'b0;
    end else if (i_enable) begin
      o_valid <= valid_r[WINDOW_LAT-1];
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_enable) begin
      o_first <= first_r[WINDOW_LAT-1];
      o_log_n <= log_n_r[WINDOW_LAT-1];
      o_re    <= FFT_IN_W'(product_re >>> WIN_SHIFT);
      o_im    <= FFT_IN_W'(product_im >>> WIN_SHIFT);
    end
  end

`ifndef SYNTHESIS
  // Assertions
  a_queue_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) accept |-> !wait_valid_r)
  else $error("job queue overflow");

  a_size_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      head_valid_r |-> (head_r.log_n >= LOG_N_W'(LOG_N_MIN)) && (head_r.log_n <= LOG_N_W'(LOG_N_MAX)))
  else $error("job size 2^%0d outside 2^%0d to %0d", head_r.log_n, LOG_N_MIN, N_MAX);

  a_gap_before_smaller :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) start |-> gap_r >= need)
  else $error("frame of %0d words read %0d cycles after one of %0d", size, gap_r, last_size_r);

  a_data_in_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fifo_pop |-> !fifo_empty)
  else $error("bank data missing when due");

  a_fifo_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !fifo_full && (fifo_count <= $bits(
      fifo_count
  )'(POP_LAT)))
  else $error("%0d words wait for the pipeline", fifo_count);

  a_shift_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_enable && word_valid_r |->
      ((word_re_r <<< word_headroom_r) >>> word_headroom_r) == word_re_r &&
      ((word_im_r <<< word_headroom_r) >>> word_headroom_r) == word_im_r)
  else $error("headroom %0d shifts a record word out of %0d bits", word_headroom_r, ACC_W);

  a_coef_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_enable && word_valid_r && word_win_en_r |-> word_win_r <= WIN_W'(WIN_ONE))
  else $error("window coefficient %0d above one", word_win_r);
  a_no_read_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) issue |-> head_valid_r)
  else $error("read without a job");
`endif

endmodule
