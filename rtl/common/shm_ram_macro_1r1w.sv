// =============================================================================
// shm_ram_macro_1r1w.sv
// One ASAP7 register-file macro or its model
// =============================================================================

module shm_ram_macro_1r1w #(
    parameter  int unsigned DEPTH = 32,
    parameter  int unsigned WIDTH = 46,
    localparam int unsigned AddrW = $clog2(DEPTH)
) (
    input  logic             clk,
    input  logic             wr_en_i,
    input  logic [AddrW-1:0] wr_addr_i,
    input  logic [WIDTH-1:0] wr_data_i,
    input  logic [WIDTH-1:0] wr_mask_i,
    input  logic             rd_en_i,
    input  logic [AddrW-1:0] rd_addr_i,
    output logic [WIDTH-1:0] rd_data_o
);

`ifdef SYNTHESIS

  // ===========================================================================
  // Platform macros
  // ===========================================================================

  if (DEPTH == 32 && WIDTH == 46) begin : g_rf_32x46
    fakeregfile_32x46 u_macro (
        .rdata_out(rd_data_o),
        .raddr_in (rd_addr_i),
        .ren_in   (rd_en_i),
        .wdata_in (wr_data_i),
        .waddr_in (wr_addr_i),
        .wen_in   (wr_en_i),
        .wmask_in (wr_mask_i),
        .rclk     (clk),
        .wclk     (clk)
    );
  end else if (DEPTH == 64 && WIDTH == 64) begin : g_rf_64x64
    fakeregfile_64x64 u_macro (
        .rdata_out(rd_data_o),
        .raddr_in (rd_addr_i),
        .ren_in   (rd_en_i),
        .wdata_in (wr_data_i),
        .waddr_in (wr_addr_i),
        .wen_in   (wr_en_i),
        .wmask_in (wr_mask_i),
        .rclk     (clk),
        .wclk     (clk)
    );
  end else if (DEPTH == 128 && WIDTH == 64) begin : g_rf_128x64
    fakeregfile_128x64 u_macro (
        .rdata_out(rd_data_o),
        .raddr_in (rd_addr_i),
        .ren_in   (rd_en_i),
        .wdata_in (wr_data_i),
        .waddr_in (wr_addr_i),
        .wen_in   (wr_en_i),
        .wmask_in (wr_mask_i),
        .rclk     (clk),
        .wclk     (clk)
    );
  end else begin : g_no_macro
    $error("shm_ram_macro_1r1w: no register-file macro of this shape");
  end

`else

  // ===========================================================================
  // Simulation model
  // ===========================================================================

  // A read of the word being written returns the old word.
  logic [WIDTH-1:0] storage[DEPTH];

  always_ff @(posedge clk) begin
    if (wr_en_i) begin
      storage[wr_addr_i] <= (storage[wr_addr_i] & ~wr_mask_i) | (wr_data_i & wr_mask_i);
    end
    if (rd_en_i) begin
      rd_data_o <= storage[rd_addr_i];
    end
  end

`endif

endmodule
