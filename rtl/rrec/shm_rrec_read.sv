// =============================================================================
// shm_rrec_read.sv
// Sub-block deinterleaver read-out into a slot
// =============================================================================

module shm_rrec_read
  import shm_pkg::*;
#(
    // same parameter list as every unit module, no build option applies here
    /* verilator lint_off UNUSEDPARAM */
    parameter shm_cfg_t CFG = SHM_CFG_LARGE
    /* verilator lint_on UNUSEDPARAM */
) (
    input  logic                                           clk,
    input  logic                                           rst_ni,
    input  logic                                           start_i,
    input  logic         [   SHM_ENG_W-1:0]                engine_i,
    input  logic                                           slot_i,
    input  logic         [ SHM_N_LOG_W-1:0]                n_log_i,
    input  shm_rm_mode_e                                   rm_mode_i,
    input  logic         [     SHM_E_W-1:0]                e_i,
    input  logic                                           err_i,
    input  logic                                           drop_i,
    output logic         [SHM_ROW_LLRS-1:0]                rd_en_o,
    output logic         [SHM_ROW_LLRS-1:0][SHM_ROW_W-2:0] rd_row_o,
    input  logic         [SHM_ROW_LLRS-1:0][SHM_LLR_W-1:0] rd_data_i,
    output logic                                           llr_wr_valid_o,
    output shm_llr_wr_t                                    llr_wr_o,
    output logic                                           done_o
);

  localparam int unsigned Lanes = SHM_ROW_LLRS;
  localparam int unsigned RowW = SHM_ROW_W - 1;

  function automatic logic [31:0][4:0] pattern_inverse();
    logic [31:0][4:0] inverse;
    for (int m = 0; m < 32; m++) begin
      inverse[SHM_SUBBLOCK_PATTERN[m]] = 5'(m);
    end
    return inverse;
  endfunction

  localparam logic [31:0][4:0] PatternInv = pattern_inverse();

  // ===========================================================================
  // Job
  // ===========================================================================

  // The job is copied at the start so that the buffer select stays off the
  // position path.
  logic [  SHM_ENG_W-1:0] engine_q;
  logic                   slot_q;
  logic [SHM_N_LOG_W-1:0] n_log_q;
  logic                   puncture_q;
  logic                   shorten_q;
  logic [            9:0] punct_lim_q;
  logic [    SHM_E_W-1:0] e_q;
  logic                   err_q;
  logic                   drop_q;

  always_ff @(posedge clk) begin
    if (start_i) begin
      engine_q    <= engine_i;
      slot_q      <= slot_i;
      n_log_q     <= n_log_i;
      puncture_q  <= rm_mode_i == SHM_RM_PUNCTURE;
      shorten_q   <= rm_mode_i == SHM_RM_SHORTEN;
      punct_lim_q <= (10'd1 << n_log_i) - e_i[9:0];
      e_q         <= e_i;
      err_q       <= err_i || drop_i;
      drop_q      <= drop_i;
    end
  end

  // ===========================================================================
  // Row issue
  // ===========================================================================

  logic [     9:0] code_n;
  logic [     3:0] block_shift;
  logic [     3:0] swizzle_mask;
  logic [RowW-1:0] last_row;
  logic            issue_q;
  logic [RowW-1:0] issue_row_q;

  assign code_n       = 10'd1 << n_log_q;
  assign block_shift  = n_log_q - 4'd5;
  assign swizzle_mask = 4'(10'd15 & ~((code_n >> 5) - 10'd1));
  // A dropped job writes one zero row with last and err, which is enough
  // for the slot to count its fill as ended.
  assign last_row     = drop_q ? '0 : RowW'((code_n >> 4) - 10'd1);

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_q     <= 1'b0;
      issue_row_q <= '0;
    end else if (start_i) begin
      issue_q     <= 1'b1;
      issue_row_q <= '0;
    end else if (issue_q) begin
      issue_row_q <= issue_row_q + 1'b1;
      if (issue_row_q == last_row) begin
        issue_q <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Stage 1, circular position of every code bit
  // ===========================================================================

  // Code bit i takes w at m = J^-1(i). Bank k of an odd buffer row holds lane
  // k ^ swizzle_mask, which keeps the sixteen reads of one row in sixteen
  // banks for every N.
  logic             s1_valid_q;
  logic             s1_last_q;
  logic [ RowW-1:0] s1_row_q;
  logic [      3:0] s1_bank_q      [Lanes];
  logic [ RowW-1:0] s1_buf_row_q   [Lanes];
  logic [Lanes-1:0] s1_fixed_q;
  logic [Lanes-1:0] s1_fixed_max_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s1_last_q  <= 1'b0;
    end else begin
      s1_valid_q <= issue_q;
      s1_last_q  <= issue_q && (issue_row_q == last_row);
    end
  end

  always_ff @(posedge clk) begin
    if (issue_q) begin
      s1_row_q <= issue_row_q;
      for (int t = 0; t < Lanes; t++) begin
        logic [8:0] index;
        logic [4:0] block;
        logic [8:0] offset_mask;
        logic [8:0] position;

        index       = {issue_row_q, 4'(t)};
        block       = 5'(index >> block_shift);
        offset_mask = (9'd1 << block_shift) - 9'd1;
        position    = (9'(PatternInv[block]) << block_shift) | (index & offset_mask);

        s1_buf_row_q[t] <= position[8:4];
        s1_bank_q[t] <= position[3:0] ^ (position[4] ? swizzle_mask : 4'd0);
        s1_fixed_q[t]     <= drop_q || (puncture_q && (10'(position) < punct_lim_q))
                          || (shorten_q && (SHM_E_W'(position) >= e_q));
        s1_fixed_max_q[t] <= shorten_q && !drop_q;
      end
    end
  end

  // ===========================================================================
  // Stage 2, bank reads
  // ===========================================================================

  logic             s2_valid_q;
  logic             s2_last_q;
  logic [ RowW-1:0] s2_row_q;
  logic [      3:0] s2_bank_q      [Lanes];
  logic [Lanes-1:0] s2_fixed_q;
  logic [Lanes-1:0] s2_fixed_max_q;

  always_comb begin
    for (int k = 0; k < Lanes; k++) begin
      rd_en_o[k]  = s1_valid_q;
      rd_row_o[k] = '0;
      for (int t = 0; t < Lanes; t++) begin
        if (s1_bank_q[t] == 4'(k)) begin
          rd_row_o[k] = rd_row_o[k] | s1_buf_row_q[t];
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
      s2_last_q  <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid_q;
      s2_last_q  <= s1_valid_q && s1_last_q;
    end
  end

  always_ff @(posedge clk) begin
    if (s1_valid_q) begin
      s2_row_q       <= s1_row_q;
      s2_bank_q      <= s1_bank_q;
      s2_fixed_q     <= s1_fixed_q;
      s2_fixed_max_q <= s1_fixed_max_q;
    end
  end

  // ===========================================================================
  // Stage 3, lanes back in natural order
  // ===========================================================================

  // Punctured positions read 0 and shortened ones +127, whatever the bank holds.
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      llr_wr_valid_o <= 1'b0;
    end else begin
      llr_wr_valid_o <= s2_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (s2_valid_q) begin
      llr_wr_o.engine <= engine_q;
      llr_wr_o.slot   <= slot_q;
      llr_wr_o.row    <= s2_row_q;
      llr_wr_o.last   <= s2_last_q;
      llr_wr_o.err    <= s2_last_q && err_q;
      for (int t = 0; t < Lanes; t++) begin
        if (!s2_fixed_q[t]) begin
          llr_wr_o.llr[t] <= rd_data_i[s2_bank_q[t]];
        end else if (s2_fixed_max_q[t]) begin
          llr_wr_o.llr[t] <= SHM_LLR_W'(SHM_LLR_MAX);
        end else begin
          llr_wr_o.llr[t] <= '0;
        end
      end
    end
  end

  assign done_o = s2_valid_q && s2_last_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  logic [Lanes-1:0] banks_read;

  always_comb begin
    banks_read = '0;
    for (int t = 0; t < Lanes; t++) begin
      banks_read[s1_bank_q[t]] = 1'b1;
    end
  end

  banks_distinct :
  assert property (@(posedge clk) disable iff (!rst_ni) s1_valid_q |-> &banks_read);

  start_when_idle :
  assert property (@(posedge clk) disable iff (!rst_ni) start_i |-> !issue_q && !s1_valid_q);
`endif

endmodule
