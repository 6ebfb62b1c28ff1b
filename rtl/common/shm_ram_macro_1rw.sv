// =============================================================================
// shm_ram_macro_1rw.sv
// One ASAP7 single-port RAM macro or its model
// =============================================================================

module shm_ram_macro_1rw #(
    parameter  int unsigned DEPTH = 256,
    parameter  int unsigned WIDTH = 32,
    localparam int unsigned AddrW = $clog2(DEPTH)
) (
    input  logic             clk,
    input  logic             en_i,
    input  logic             wr_en_i,
    input  logic [AddrW-1:0] addr_i,
    input  logic [WIDTH-1:0] wr_data_i,
    output logic [WIDTH-1:0] rd_data_o
);

`ifdef SYNTHESIS

  // ===========================================================================
  // Platform macros
  // ===========================================================================

  if (DEPTH == 64 && WIDTH == 21) begin : g_ram_64x21
    fakeram7_64x21 u_macro (
        .rd_out (rd_data_o),
        .addr_in(addr_i),
        .we_in  (wr_en_i),
        .wd_in  (wr_data_i),
        .clk    (clk),
        .ce_in  (en_i)
    );
  end else if (DEPTH == 64 && WIDTH == 25) begin : g_ram_64x25
    fakeram7_64x25 u_macro (
        .rd_out (rd_data_o),
        .addr_in(addr_i),
        .we_in  (wr_en_i),
        .wd_in  (wr_data_i),
        .clk    (clk),
        .ce_in  (en_i)
    );
  end else if (DEPTH == 64 && WIDTH == 28) begin : g_ram_64x28
    fakeram7_64x28 u_macro (
        .rd_out (rd_data_o),
        .addr_in(addr_i),
        .we_in  (wr_en_i),
        .wd_in  (wr_data_i),
        .clk    (clk),
        .ce_in  (en_i)
    );
  end else if (DEPTH == 64 && WIDTH == 256) begin : g_ram_64x256
    fakeram7_64x256 u_macro (
        .rd_out (rd_data_o),
        .addr_in(addr_i),
        .we_in  (wr_en_i),
        .wd_in  (wr_data_i),
        .clk    (clk),
        .ce_in  (en_i)
    );
  end else if (DEPTH == 128 && WIDTH == 64) begin : g_ram_128x64
    fakeram7_128x64 u_macro (
        .rd_out (rd_data_o),
        .addr_in(addr_i),
        .we_in  (wr_en_i),
        .wd_in  (wr_data_i),
        .clk    (clk),
        .ce_in  (en_i)
    );
  end else if (DEPTH == 256 && WIDTH == 32) begin : g_ram_256x32
    fakeram7_256x32 u_macro (
        .rd_out (rd_data_o),
        .addr_in(addr_i),
        .we_in  (wr_en_i),
        .wd_in  (wr_data_i),
        .clk    (clk),
        .ce_in  (en_i)
    );
  end else if (DEPTH == 256 && WIDTH == 34) begin : g_ram_256x34
    fakeram7_256x34 u_macro (
        .rd_out (rd_data_o),
        .addr_in(addr_i),
        .we_in  (wr_en_i),
        .wd_in  (wr_data_i),
        .clk    (clk),
        .ce_in  (en_i)
    );
  end else if (DEPTH == 256 && WIDTH == 256) begin : g_ram_256x256
    fakeram7_256x256 u_macro (
        .rd_out (rd_data_o),
        .addr_in(addr_i),
        .we_in  (wr_en_i),
        .wd_in  (wr_data_i),
        .clk    (clk),
        .ce_in  (en_i)
    );
  end else if (DEPTH == 2048 && WIDTH == 39) begin : g_ram_2048x39
    fakeram7_2048x39 u_macro (
        .rd_out (rd_data_o),
        .addr_in(addr_i),
        .we_in  (wr_en_i),
        .wd_in  (wr_data_i),
        .clk    (clk),
        .ce_in  (en_i)
    );
  end else begin : g_no_macro
    $error("shm_ram_macro_1rw: no RAM macro of this shape");
  end

`else

  // ===========================================================================
  // Simulation model
  // ===========================================================================

  // The output keeps the last word read, also through writes.
  logic [WIDTH-1:0] storage[DEPTH];

  always_ff @(posedge clk) begin
    if (en_i && wr_en_i) begin
      storage[addr_i] <= wr_data_i;
    end
    if (en_i && !wr_en_i) begin
      rd_data_o <= storage[addr_i];
    end
  end

`endif

endmodule
