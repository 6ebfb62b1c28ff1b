// =============================================================================
// shm_rrec_fill.sv
// LLR beats into the circular buffer
// =============================================================================

module shm_rrec_fill
  import shm_pkg::*;
#(
    // same parameter list as every unit module, no build option applies here
    /* verilator lint_off UNUSEDPARAM */
    parameter shm_cfg_t CFG = SHM_CFG_LARGE
    /* verilator lint_on UNUSEDPARAM */
) (
    input  logic                                              clk,
    input  logic                                              rst_ni,
    input  logic            [ SHM_N_LOG_W-1:0]                n_log_i,
    input  shm_rm_mode_e                                      rm_mode_i,
    input  logic            [     SHM_E_W-1:0]                e_i,
    input  logic                                              beat_valid_i,
    // beats come in fetch order, and shm_rrec checks the tag against it
    /* verilator lint_off UNUSEDSIGNAL */
    input  shm_dma_rd_rsp_t                                   beat_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                              rd_en_o,
    output logic            [   SHM_ROW_W-2:0]                rd_row_o,
    input  logic            [SHM_ROW_LLRS-1:0][SHM_LLR_W-1:0] rd_data_i,
    output logic                                              wr_en_o,
    output logic            [   SHM_ROW_W-2:0]                wr_row_o,
    output logic            [SHM_ROW_LLRS-1:0][SHM_LLR_W-1:0] wr_data_o,
    output logic                                              done_o,
    output logic                                              err_o
);

  localparam int unsigned Lanes = SHM_ROW_LLRS;
  localparam int unsigned RowW = SHM_ROW_W - 1;
  localparam int unsigned LlrW = SHM_LLR_W;

  typedef logic signed [LlrW-1:0] llr_t;

  localparam logic signed [LlrW:0] SumMax = (LlrW + 1)'(SHM_LLR_MAX);
  localparam logic signed [LlrW:0] SumMin = -SumMax;

  // ===========================================================================
  // Job geometry
  // ===========================================================================

  // Puncturing starts the E LLRs at circular position N - E. The beats are
  // shifted by (N - E) mod 16 so that every write is one whole row.
  logic [     9:0] code_n;
  logic [     9:0] start_pos;
  logic [     3:0] shift;
  logic [RowW-1:0] last_row;
  logic [     3:0] swizzle_mask;

  assign code_n       = 10'd1 << n_log_i;
  assign start_pos    = (rm_mode_i == SHM_RM_PUNCTURE) ? code_n - e_i[9:0] : 10'd0;
  assign shift        = start_pos[3:0];
  assign last_row     = RowW'((code_n >> 4) - 10'd1);
  assign swizzle_mask = 4'(10'd15 & ~((code_n >> 5) - 10'd1));

  // ===========================================================================
  // Stage 0, beat conversion and row placement
  // ===========================================================================

  // The first beat of a job takes its row from the job, later beats from
  // the running count, so a job can follow the previous one beat for beat.
  logic               first_beat_q;
  logic [   RowW-1:0] row_q;
  logic               first_pass_q;
  logic [SHM_E_W-1:0] beat_base_q;
  logic [   RowW-1:0] row;
  logic               first_pass;
  logic [SHM_E_W-1:0] beat_base;
  llr_t               carry_q      [Lanes];
  llr_t               llr          [Lanes];
  llr_t               aligned      [Lanes];
  logic [  Lanes-1:0] live;
  logic               accumulate;
  logic [        3:0] swizzle;

  assign row        = first_beat_q ? RowW'(start_pos >> 4) : row_q;
  assign first_pass = first_beat_q || first_pass_q;
  assign beat_base  = first_beat_q ? '0 : beat_base_q;

  // bits 7:6 are ignored and -32 counts as -31
  always_comb begin
    for (int t = 0; t < Lanes; t++) begin
      logic [5:0] raw;
      raw    = beat_i.data[8*t+:6];
      llr[t] = (raw == 6'b100000) ? -llr_t'(31) : llr_t'(signed'(raw));
    end
  end

  // The lanes below the shift in a job's first beat are punctured positions.
  // They take 0 rather than carry_q, which holds nothing of this job there.
  always_comb begin
    for (int j = 0; j < Lanes; j++) begin
      if (4'(j) >= shift) begin
        aligned[j] = llr[4'(j)-shift];
      end else begin
        aligned[j] = first_beat_q ? '0 : carry_q[4'(j)-shift];
      end
      live[j] = (beat_base + SHM_E_W'(j)) < e_i;
    end
  end

  assign accumulate = (rm_mode_i == SHM_RM_REPEAT) && !first_pass;
  assign swizzle    = row[0] ? swizzle_mask : 4'd0;
  assign rd_en_o    = beat_valid_i && accumulate;
  assign rd_row_o   = row;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      first_beat_q <= 1'b1;
      row_q        <= '0;
      first_pass_q <= 1'b1;
      beat_base_q  <= '0;
    end else if (beat_valid_i) begin
      first_beat_q <= beat_i.last;
      beat_base_q  <= beat_base + SHM_E_W'(Lanes);
      if (row == last_row) begin
        row_q        <= '0;
        first_pass_q <= 1'b0;
      end else begin
        row_q        <= row + 1'b1;
        first_pass_q <= first_pass;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (beat_valid_i) begin
      carry_q <= llr;
    end
  end

  // ===========================================================================
  // Stage 1, accumulate and write
  // ===========================================================================

  // A read and a write of one bank row in the same cycle would return the
  // old word. Consecutive beats step to the next row and N has at least two
  // rows, so the read of a beat always follows the write of the beat before
  // it on that row by a cycle, and no forwarding is needed.
  logic             s1_valid_q;
  logic             s1_last_q;
  logic             s1_accumulate_q;
  logic [ RowW-1:0] s1_row_q;
  llr_t             s1_llr_q        [Lanes];
  logic [Lanes-1:0] s1_live_q;
  logic             err_q;
  llr_t             sum             [Lanes];

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s1_last_q  <= 1'b0;
      err_q      <= 1'b0;
    end else begin
      s1_valid_q <= beat_valid_i;
      s1_last_q  <= beat_valid_i && beat_i.last;
      if (beat_valid_i) begin
        err_q <= (err_q && !first_beat_q) || beat_i.err;
      end
    end
  end

  // lanes are moved to their banks here, bank k holds lane k ^ swizzle
  always_ff @(posedge clk) begin
    if (beat_valid_i) begin
      s1_accumulate_q <= accumulate;
      s1_row_q        <= row;
      for (int k = 0; k < Lanes; k++) begin
        s1_llr_q[k]  <= aligned[4'(k)^swizzle];
        s1_live_q[k] <= live[4'(k)^swizzle];
      end
    end
  end

  always_comb begin
    for (int k = 0; k < Lanes; k++) begin
      logic signed [LlrW:0] total;
      llr_t                 old;

      old   = llr_t'(rd_data_i[k]);
      total = (LlrW + 1)'(old) + (LlrW + 1)'(s1_llr_q[k]);
      if (!s1_accumulate_q) begin
        sum[k] = s1_llr_q[k];
      end else if (!s1_live_q[k]) begin
        sum[k] = old;
      end else if (total > SumMax) begin
        sum[k] = llr_t'(SumMax);
      end else if (total < SumMin) begin
        sum[k] = llr_t'(SumMin);
      end else begin
        sum[k] = llr_t'(total);
      end
      wr_data_o[k] = sum[k];
    end
  end

  assign wr_en_o  = s1_valid_q;
  assign wr_row_o = s1_row_q;
  assign done_o   = s1_valid_q && s1_last_q;
  assign err_o    = err_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // the DMA returns ceil(E / 16) beats with last on the final one
  beats_match_length :
  assert property (@(posedge clk) disable iff (!rst_ni)
      beat_valid_i |-> beat_i.last == ((beat_base + SHM_E_W'(Lanes)) >= e_i) && beat_base < e_i);

  no_read_during_write :
  assert property (@(posedge clk) disable iff (!rst_ni) rd_en_o && wr_en_o |-> rd_row_o != wr_row_o);

  sum_in_range :
  assert property (@(posedge clk) disable iff (!rst_ni)
      s1_valid_q |-> wr_data_o[0] != 8'h80 && wr_data_o[Lanes-1] != 8'h80);
`endif

endmodule
