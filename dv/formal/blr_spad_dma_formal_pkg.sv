// SPAD DMA proof helpers

package blr_spad_dma_formal_pkg;
  import blr_spad_pkg::*;
  import blr_dma_ring_pkg::*;
  import blr_spad_dma_pkg::*;

  localparam int ENTRY_SEL_BITS = 4;

  // Place an entry by shifts and adds, independent of the DMA's two-step sum
  function automatic logic [PAGE_W-1:0] entry_page(input logic [PAGE_W-1:0] base,
                                                   input logic [PAGE_W-1:0] stride,
                                                   input logic [RING_IDX_W-1:0] index);
    entry_page = base;
    for (int bit_index = 0; bit_index < ENTRY_SEL_BITS; bit_index++) begin
      if (index[bit_index]) begin
        entry_page = entry_page + (stride << bit_index);
      end
    end
  endfunction

endpackage
