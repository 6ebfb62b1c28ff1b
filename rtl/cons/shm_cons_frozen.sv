// =============================================================================
// shm_cons_frozen.sv
// Pre-frozen test for sixteen bit indices
// =============================================================================

module shm_cons_frozen
  import shm_pkg::*;
  import shm_cons_rom_pkg::*;
#(
    // same parameter list as every unit module, no build option applies here
    /* verilator lint_off UNUSEDPARAM */
    parameter shm_cfg_t CFG = SHM_CFG_LARGE
    /* verilator lint_on UNUSEDPARAM */
) (
    input  logic         [ SHM_N_LOG_W-1:0] n_log_i,
    input  shm_rm_mode_e                    rm_mode_i,
    input  logic         [     SHM_E_W-1:0] e_i,
    input  logic         [             9:0] punct_lim_i,
    input  logic         [             9:0] low_lim_i,
    input  logic         [             9:0] index_i    [SHM_ROW_LLRS],
    output logic         [SHM_ROW_LLRS-1:0] frozen_o
);

  // ===========================================================================
  // Circular-buffer position of each index
  // ===========================================================================

  // The code bit with index i sits at circular position J^-1(i), so i is
  // punctured when that position is below N - E and shortened when it is at
  // or above E.
  logic [9:0] position[SHM_ROW_LLRS];

  always_comb begin
    for (int t = 0; t < SHM_ROW_LLRS; t++) begin
      logic [4:0] block;
      logic [9:0] offset_mask;

      block = 5'(index_i[t] >> (n_log_i - 4'd5));
      offset_mask = (10'd1 << (n_log_i - 4'd5)) - 10'd1;
      position[t] = (10'(SHM_CONS_SUBBLOCK_INV[block]) << (n_log_i - 4'd5))
                  | (index_i[t] & offset_mask);
    end
  end

  // ===========================================================================
  // Pre-frozen decision
  // ===========================================================================

  always_comb begin
    for (int t = 0; t < SHM_ROW_LLRS; t++) begin
      unique case (rm_mode_i)
        SHM_RM_PUNCTURE: frozen_o[t] = (position[t] < punct_lim_i) || (index_i[t] < low_lim_i);
        SHM_RM_SHORTEN:  frozen_o[t] = 14'(position[t]) >= e_i;
        default:         frozen_o[t] = 1'b0;
      endcase
    end
  end

endmodule
