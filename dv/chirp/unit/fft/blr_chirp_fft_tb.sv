// FFT unit testbench wrapper

module blr_chirp_fft_tb
  import blr_chirp_pkg::*;
#(
    parameter int NUM_CHANNELS = MAX_CHANNELS,
    parameter int N_MAX = 4096
) (
    input logic clk,
    input logic rst_n,

    // Sizes, for the test to check its own layout
    output logic [15:0] job_bits,
    output logic [15:0] bin_bits,
    output logic [15:0] n_max,
    output logic [ 3:0] num_channels,

    // Bank set loading from fft_set<S>.hex, window table from fft_win.hex
    input  logic             load_en,
    input  logic [SET_W-1:0] load_set,
    input  logic             win_load,
    output logic             win_busy,

    // Job queue
    input  logic                          job_push,
    input  logic [$bits(chirp_job_t)-1:0] job_data,
    output logic [                   3:0] job_queued,

    // Enable pattern: a hold starts with probability stall_pct percent and lasts up to hold_max cycles
    input logic [7:0] stall_pct,
    input logic [7:0] hold_max,

    // Progress, protocol faults and the cycle count; flush_log flushes the event log
    input  logic        flush_log,
    output logic        idle,
    output logic        job_ready,
    output logic [31:0] bins_seen,
    output logic [31:0] releases_seen,
    output logic [31:0] faults,
    output logic [31:0] cycle
);

  localparam int ADDR_W = INDEX_W;
  localparam int SET_WORDS = NUM_CHANNELS * N_MAX;
  localparam int QUEUE_DEPTH = 4;

  // Unit ports
  logic job_valid;
  chirp_job_t job;
  logic bank_en;
  logic [SET_W-1:0] bank_set;
  logic [CHAN_W-1:0] bank_channel;
  logic [ADDR_W-1:0] bank_addr;
  logic [WORD_W-1:0] bank_rdata;
  logic release_pulse;
  logic [SET_W-1:0] release_set;
  logic win_we;
  logic [ADDR_W-1:0] win_addr;
  logic [WIN_W-1:0] win_data;
  logic enable;
  logic bin_valid;
  chirp_bin_t bin;

  // Bank sets and window source
  logic [WORD_W-1:0] set0_mem[SET_WORDS];
  logic [WORD_W-1:0] set1_mem[SET_WORDS];
  logic [WIN_W-1:0] win_src[N_MAX];

  // Read pipeline: exactly BANK_RD_LAT cycles
  logic read_valid_r;
  logic [WORD_W-1:0] read_data_r;
  logic rdata_valid_r;
  logic [WORD_W-1:0] rdata_r;

  // Job queue
  chirp_job_t queue[QUEUE_DEPTH];
  logic [2:0] queue_count_r;

  // Ownership and read bookkeeping per set
  logic [NUM_SETS-1:0] owned_r;
  logic [31:0] reads_r[NUM_SETS];
  logic [31:0] last_read_r[NUM_SETS];

  // Enable generator
  logic [7:0] hold_left_r;

  // Window loader
  logic [ADDR_W:0] win_count_r;

  // Held bin
  logic held_r;
  chirp_bin_t held_bin_r;

  integer log_fd;

  assign job_bits = 16'($bits(chirp_job_t));
  assign bin_bits = 16'($bits(chirp_bin_t));
  assign n_max = 16'(N_MAX);
  assign num_channels = 4'(NUM_CHANNELS);

  blr_chirp_fft #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .N_MAX(N_MAX)
  ) u_fft (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_job_valid(job_valid),
      .i_job(job),
      .o_job_ready(job_ready),
      .o_bank_en(bank_en),
      .o_bank_set(bank_set),
      .o_bank_channel(bank_channel),
      .o_bank_addr(bank_addr),
      .i_bank_rdata(bank_rdata),
      .o_release(release_pulse),
      .o_release_set(release_set),
      .i_win_we(win_we),
      .i_win_addr(win_addr),
      .i_win_data(win_data),
      .i_enable(enable),
      .o_bin_valid(bin_valid),
      .o_bin(bin),
      .o_idle(idle)
  );

  initial begin
    log_fd = $fopen("fft_events.txt", "w");
  end

  // Cycle count
  always_ff @(posedge clk) begin
    if (!rst_n) cycle <= '0;
    else cycle <= cycle + 32'd1;
  end

  // Load a set or the window source from the files the test wrote
  always @(posedge clk) begin
    if (load_en) begin
      if (load_set == 1'b0) $readmemh("fft_set0.hex", set0_mem);
      else $readmemh("fft_set1.hex", set1_mem);
    end
    if (win_load) $readmemh("fft_win.hex", win_src);
  end

  // Read the banks; data outside its one cycle is scrambled
  always_ff @(posedge clk) begin
    read_valid_r <= bank_en;
    if (bank_en) begin
      read_data_r <= (bank_set == 1'b0) ? set0_mem[int'(bank_channel)*N_MAX+int'(bank_addr)] :
          set1_mem[int'(bank_channel)*N_MAX+int'(bank_addr)];
    end
    rdata_valid_r <= read_valid_r;
    rdata_r <= read_valid_r ? read_data_r : {$urandom, $urandom};
  end
  assign bank_rdata = rdata_r;

  // Queue jobs in front of the unit
  assign job_valid = queue_count_r != 3'd0;
  assign job = queue[0];
  assign job_queued = 4'(queue_count_r);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queue_count_r <= '0;
    end else begin
      automatic logic pop = job_valid && job_ready;
      automatic int   count = int'(queue_count_r);
      if (pop) begin
        for (int i = 0; i < QUEUE_DEPTH - 1; i++) queue[i] <= queue[i+1];
        count--;
      end
      if (job_push) begin
        if (count >= QUEUE_DEPTH) begin
          $error("fft tb: job queue overflow");
        end else begin
          queue[count] <= chirp_job_t'(job_data);
        end
        count++;
      end
      queue_count_r <= 3'(count);
    end
  end

  // Window table writes, one per cycle after a load
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      win_count_r <= '0;
    end else if (win_load) begin
      win_count_r <= (ADDR_W + 1)'(N_MAX);
    end else if (win_count_r != 0) begin
      win_count_r <= win_count_r - 1'b1;
    end
  end
  assign win_busy = win_load || win_count_r != 0;
  assign win_we   = win_count_r != 0;
  assign win_addr = ADDR_W'(N_MAX - int'(win_count_r));
  assign win_data = win_we ? win_src[N_MAX-int'(win_count_r)] : '0;

  // Enable holds
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hold_left_r <= '0;
    end else if (hold_left_r != 0) begin
      hold_left_r <= hold_left_r - 1'b1;
    end else if (stall_pct != 0 && hold_max != 0 && ($urandom % 100) < int'(stall_pct)) begin
      hold_left_r <= 8'(1 + ($urandom % int'(hold_max)));
    end
  end
  assign enable = hold_left_r == 0;

  // Check the bank protocol, log every event
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owned_r <= '0;
      releases_seen <= '0;
      bins_seen <= '0;
      faults <= '0;
      held_r <= 1'b0;
      for (int s = 0; s < NUM_SETS; s++) begin
        reads_r[s] <= '0;
        last_read_r[s] <= '0;
      end
    end else begin
      automatic int fault_count = 0;
      if (job_valid && job_ready) begin
        $fwrite(log_fd, "J %0d %0d\n", cycle, job.set);
        owned_r[job.set] <= 1'b1;
        reads_r[job.set] <= '0;
        if (owned_r[job.set]) begin
          $fwrite(log_fd, "E %0d job for set %0d before its release\n", cycle, job.set);
          fault_count++;
        end
      end
      if (bank_en) begin
        if (!owned_r[bank_set] && !(job_valid && job_ready && job.set == bank_set)) begin
          $fwrite(log_fd, "E %0d read of set %0d outside a job\n", cycle, bank_set);
          fault_count++;
        end
        if (int'(bank_channel) >= NUM_CHANNELS || int'(bank_addr) >= N_MAX) begin
          $fwrite(log_fd, "E %0d read of channel %0d address %0d\n", cycle, bank_channel,
                  bank_addr);
          fault_count++;
        end
        if (reads_r[bank_set] == 0) $fwrite(log_fd, "F %0d %0d\n", cycle, bank_set);
        reads_r[bank_set] <= reads_r[bank_set] + 32'd1;
        last_read_r[bank_set] <= cycle;
      end
      if (release_pulse) begin
        $fwrite(log_fd, "R %0d %0d %0d %0d\n", cycle, release_set, reads_r[release_set],
                last_read_r[release_set]);
        releases_seen <= releases_seen + 32'd1;
        owned_r[release_set] <= 1'b0;
        if (!owned_r[release_set]) begin
          $fwrite(log_fd, "E %0d release of set %0d without a job\n", cycle, release_set);
          fault_count++;
        end
        if (bank_en && bank_set == release_set) begin
          $fwrite(log_fd, "E %0d release of set %0d in a read of it\n", cycle, release_set);
          fault_count++;
        end else if (cycle < last_read_r[release_set] + BANK_RD_LAT) begin
          $fwrite(log_fd, "E %0d release of set %0d before its last data (read %0d)\n", cycle,
                  release_set, last_read_r[release_set]);
          fault_count++;
        end
      end
      if (win_we && !idle) begin
        $fwrite(log_fd, "E %0d window write while not idle\n", cycle);
        fault_count++;
      end
      if (held_r && (!bin_valid || bin != held_bin_r)) begin
        $fwrite(log_fd, "E %0d bin changed while the enable was low\n", cycle);
        fault_count++;
      end
      held_r <= bin_valid && !enable;
      held_bin_r <= bin;
      if (bin_valid && enable) begin
        $fwrite(log_fd, "B %0d %h\n", cycle, bin);
        bins_seen <= bins_seen + 32'd1;
      end
      if (fault_count != 0) begin
        $error("fft tb: %0d protocol faults in cycle %0d", fault_count, cycle);
        faults <= faults + 32'(fault_count);
      end
    end
  end

  always @(posedge clk) begin
    if (flush_log) $fflush(log_fd);
  end

endmodule
