// =============================================================================
// tb_dma_pkg.sv
// Memory contents and error windows of the DMA testbench
// =============================================================================

// Testbench helpers keep values in int and whole-word variables and read
// only the bits that matter.
/* verilator lint_off UNUSEDSIGNAL */

package tb_dma_pkg;

  // ===========================================================================
  // Address map
  // ===========================================================================

  // read-only memory, clean and with beat errors
  localparam logic [31:0] RD_CLEAN_BASE = 32'h1000_0000;
  localparam logic [31:0] RD_ERR_BASE = 32'h2000_0000;
  localparam logic [31:0] RD_SPAN = 32'h0100_0000;

  // write windows, one per client, clean and with page errors
  localparam logic [31:0] WR_CLEAN_BASE = 32'h8000_0000;
  localparam logic [31:0] WR_ERR_BASE = 32'hC000_0000;
  localparam logic [31:0] WR_SPAN = 32'h0400_0000;

  // ===========================================================================
  // Contents and errors
  // ===========================================================================

  function automatic logic [7:0] rd_byte(input logic [31:0] addr);
    logic [31:0] mixed;
    mixed = addr * 32'h9E37_79B1;
    return mixed[31:24] ^ addr[7:0];
  endfunction

  // AXI response of the read beat that holds addr
  function automatic logic [1:0] rd_resp(input logic [31:0] addr);
    logic [31:0] mixed;
    if (addr[31:28] != RD_ERR_BASE[31:28]) return 2'b00;
    mixed = {4'h0, addr[31:4]} * 32'h85EB_CA6B;
    if (mixed[31:27] != 5'd0) return 2'b00;
    return mixed[20] ? 2'b11 : 2'b10;
  endfunction

  // AXI response of any write burst inside the page of addr
  function automatic logic [1:0] wr_resp(input logic [31:0] addr);
    logic [31:0] mixed;
    if (addr[31:30] != WR_ERR_BASE[31:30]) return 2'b00;
    mixed = {12'h0, addr[31:12]} * 32'hC2B2_AE35;
    if (mixed[31:30] != 2'd0) return 2'b00;
    return mixed[16] ? 2'b11 : 2'b10;
  endfunction

  // ===========================================================================
  // Shared write state
  // ===========================================================================

  // bytes the clients asked for, and bytes the memory model has written
  logic [7:0] wr_expect[logic [31:0]];
  logic [7:0] wr_mem[logic [31:0]];

endpackage
