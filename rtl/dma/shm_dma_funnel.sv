// =============================================================================
// shm_dma_funnel.sv
// Byte funnel shifter across two beats
// =============================================================================

module shm_dma_funnel
  import shm_pkg::*;
#(
    localparam int unsigned Bytes = SHM_BEAT_BYTES
) (
    input  logic [SHM_AXI_DATA_W-1:0] hi_i,
    input  logic [SHM_AXI_DATA_W-1:0] lo_i,
    input  logic [               4:0] shift_i,
    output logic [SHM_AXI_DATA_W-1:0] data_o
);

  // ===========================================================================
  // Byte select
  // ===========================================================================

  // Output byte b is byte b + shift_i of {hi_i, lo_i}, shift_i from 0 to 16.
  logic [2*Bytes-1:0][7:0] window;

  assign window = {hi_i, lo_i};

  always_comb begin
    data_o = '0;
    for (int b = 0; b < Bytes; b++) begin
      for (int s = 0; s <= Bytes; s++) begin
        if (shift_i == 5'(s)) begin
          data_o[8*b+:8] = window[b+s];
        end
      end
    end
  end

endmodule
