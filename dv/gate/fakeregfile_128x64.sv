// =============================================================================
// fakeregfile_128x64.sv
// Simulation model of the ASAP7 128x64 register file
// =============================================================================

// The platform ships no model of this macro, so this one follows the RAM
// wrapper's own: a read of the word being written returns the old word.
module fakeregfile_128x64 (
    input  logic [ 6:0] raddr_in,
    input  logic        ren_in,
    input  logic        rclk,
    output logic [63:0] rdata_out,
    input  logic [ 6:0] waddr_in,
    input  logic        wen_in,
    input  logic        wclk,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in
);

  localparam int unsigned Depth = 128;

  logic [63:0] storage[Depth];

  always_ff @(posedge wclk) begin
    if (wen_in) begin
      storage[waddr_in] <= (storage[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  always_ff @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= storage[raddr_in];
    end
  end

endmodule
