// Register unit types and helpers

package blr_csr_pkg;

  localparam int CSR_DATA_W = 32;
  localparam int CSR_STRB_W = CSR_DATA_W / 8;

  // Run state of a register unit
  typedef enum logic [1:0] {
    ST_IDLE,
    ST_START,
    ST_RUN,
    ST_STOP
  } run_state_e;

  // Replace the strobed bytes of a register image
  function automatic logic [CSR_DATA_W-1:0] apply_strobe(input logic [CSR_DATA_W-1:0] old_word,
                                                         input logic [CSR_DATA_W-1:0] new_word,
                                                         input logic [CSR_STRB_W-1:0] strobe);
    for (int i = 0; i < CSR_STRB_W; i++) begin
      apply_strobe[8*i+:8] = strobe[i] ? new_word[8*i+:8] : old_word[8*i+:8];
    end
  endfunction

endpackage
