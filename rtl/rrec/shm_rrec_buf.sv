// =============================================================================
// shm_rrec_buf.sv
// Sixteen-bank circular-buffer accumulator
// =============================================================================

module shm_rrec_buf
  import shm_pkg::*;
#(
    // same parameter list as every unit module, no build option applies here
    /* verilator lint_off UNUSEDPARAM */
    parameter shm_cfg_t CFG = SHM_CFG_LARGE
    /* verilator lint_on UNUSEDPARAM */
) (
    input  logic                                   clk,
    input  logic                                   rst_ni,
    input  logic                                   wr_en_i,
    input  logic [   SHM_ROW_W-2:0]                wr_row_i,
    input  logic [SHM_ROW_LLRS-1:0][SHM_LLR_W-1:0] wr_data_i,
    input  logic [SHM_ROW_LLRS-1:0]                rd_en_i,
    input  logic [SHM_ROW_LLRS-1:0][SHM_ROW_W-2:0] rd_row_i,
    output logic [SHM_ROW_LLRS-1:0][SHM_LLR_W-1:0] rd_data_o
);

  localparam int unsigned Rows = SHM_DEC_N_MAX / SHM_ROW_LLRS;

  // Rows are always written whole, reads address each bank on its own.
  for (genvar k = 0; k < SHM_ROW_LLRS; k++) begin : g_bank
    shm_ram_1r1w #(
        .DEPTH (Rows),
        .WIDTH (SHM_LLR_W),
        .MASK_W(1)
    ) u_bank (
        .clk      (clk),
        .rst_ni   (rst_ni),
        .wr_en_i  (wr_en_i),
        .wr_addr_i(wr_row_i),
        .wr_mask_i(1'b1),
        .wr_data_i(wr_data_i[k]),
        .rd_en_i  (rd_en_i[k]),
        .rd_addr_i(rd_row_i[k]),
        .rd_data_o(rd_data_o[k])
    );
  end

endmodule
