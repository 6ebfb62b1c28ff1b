// =============================================================================
// shm_scl_ctrl.sv
// Successive-cancellation schedule and list decoding sequencer
// =============================================================================

module shm_scl_ctrl
  import shm_pkg::*;
#(
    parameter shm_cfg_t CFG = SHM_CFG_LARGE
) (
    input  logic                   clk,
    input  logic                   rst_ni,
    input  logic                   start_i,
    input  logic                   stop_i,
    input  logic [SHM_N_LOG_W-1:0] n_log_i,
    input  logic                   ee_dis_i,
    input  logic [   SHM_PM_W-1:0] metric_limit_i,
    output logic                   busy_o,
    output logic                   done_o,
    output logic                   early_o,
    // node operations
    output logic                   chan_rd_o,
    output logic                   ram_rd_o,
    output logic [SHM_N_LOG_W-1:0] rd_stage_o,
    output logic [            5:0] rd_row_o,
    output logic                   claim_o,
    output logic [SHM_N_LOG_W-1:0] claim_stage_o,
    output logic                   ex_valid_o,
    output logic [SHM_N_LOG_W-1:0] ex_stage_o,
    output logic                   ex_g_o,
    output logic [            5:0] ex_row_o,
    output logic [            1:0] ex_src_o,
    output logic                   ram_wr_o,
    // leaf pairs
    input  logic                   feed_valid_i,
    input  logic [            1:0] feed_info_i,
    output logic                   feed_pop_o,
    output logic [            7:0] pair_o,
    output logic                   leaf_o,
    output logic                   right_frozen_o,
    output logic                   add_o,
    output logic                   psum_o,
    output logic                   psum_zero_o,
    // sort loop
    output logic                   cand_o,
    output logic                   right_bit_o,
    input  logic                   sel_valid_i,
    output logic                   apply_o,
    input  logic                   all_failed_i,
    input  logic [   SHM_PM_W-1:0] next_offset_i,
    // selection
    output logic                   select_o,
    input  logic                   select_done_i
);

  localparam int unsigned P = CFG.fg_per_path;
  localparam int unsigned PLog = $clog2(P);
  localparam int unsigned FlopTop = PLog + 1;

  localparam logic [1:0] SrcChan = 2'd0;
  localparam logic [1:0] SrcRam = 2'd1;
  localparam logic [1:0] SrcFlop = 2'd2;

  typedef enum logic [2:0] {
    StIdle,
    StOp,
    StLeaf,
    StSort,
    StRightFrozen,
    StPsum,
    StSelect
  } state_e;

  state_e                        state_q;
  logic   [SHM_N_LOG_W-1:0]      n_log_q;
  logic                          ee_dis_q;
  logic   [   SHM_PM_W-1:0]      limit_q;
  logic   [            7:0]      pair_q;
  logic                          early_q;

  // ===========================================================================
  // Node operation
  // ===========================================================================

  logic   [SHM_N_LOG_W-1:0]      op_stage_q;
  logic                          op_g_q;
  logic   [            5:0]      op_row_q;
  logic                          op_issued_q;
  logic   [            1:0]      pipe_valid_q;
  logic   [            1:0][5:0] pipe_row_q;
  logic   [            1:0]      op_src;
  logic   [            5:0]      op_rows;
  logic                          op_last_issue;
  logic                          op_done;
  logic                          issue;

  assign op_src = (op_stage_q == n_log_q) ? SrcChan : (op_stage_q > 4'(FlopTop)) ? SrcRam : SrcFlop;
  assign op_rows = (op_stage_q > 4'(PLog + 1)) ? 6'((1 << (op_stage_q - 1'b1)) >> PLog) : 6'd1;
  assign issue = state_q == StOp && !op_issued_q && op_src != SrcFlop;
  assign op_last_issue = issue && op_row_q == op_rows - 6'd1;

  // a flop operation runs in its own cycle, a RAM one drains two cycles later
  always_comb begin
    if (op_src == SrcFlop) begin
      op_done = state_q == StOp;
    end else begin
      op_done = state_q == StOp && op_issued_q && pipe_valid_q[1] && !pipe_valid_q[0];
    end
  end

  assign chan_rd_o = issue && op_src == SrcChan;
  assign ram_rd_o = issue && op_src == SrcRam;
  assign rd_stage_o = op_stage_q;
  assign rd_row_o = op_row_q;
  assign claim_o       = state_q == StOp && op_row_q == '0 && !op_issued_q && !pipe_valid_q[1]
                         && op_stage_q > 4'(FlopTop + 1);
  assign claim_stage_o = op_stage_q - 1'b1;

  assign ex_valid_o = (state_q == StOp) && ((op_src == SrcFlop) || pipe_valid_q[1]);
  assign ex_stage_o = op_stage_q;
  assign ex_g_o = op_g_q;
  assign ex_row_o = (op_src == SrcFlop) ? 6'd0 : pipe_row_q[1];
  assign ex_src_o = op_src;
  assign ram_wr_o = ex_valid_o && op_stage_q > 4'(FlopTop + 1);

  // ===========================================================================
  // Pair bookkeeping
  // ===========================================================================

  logic       right_q;
  logic [1:0] sort_step_q;
  logic       pair_done;
  logic       last_pair;
  logic [7:0] next_pair;
  logic [3:0] next_stage;
  logic       exit_now;

  assign next_pair = pair_q + 8'd1;
  assign last_pair = 9'(pair_q) == 9'((1 << (n_log_q - 1'b1)) - 1);

  // first operation of the next pair: g at two plus its trailing zeros
  always_comb begin
    next_stage = 4'd2;
    for (int b = 7; b >= 0; b--) begin
      if (next_pair[b]) begin
        next_stage = 4'(b + 2);
      end
    end
  end

  assign leaf_o = state_q == StLeaf && feed_valid_i;
  assign right_frozen_o = state_q == StRightFrozen;
  assign add_o = (leaf_o && !feed_info_i[0]) || right_frozen_o;
  assign psum_o = (leaf_o && feed_info_i == 2'b00) || right_frozen_o || state_q == StPsum;
  assign psum_zero_o = leaf_o;
  assign pair_done = psum_o;
  assign feed_pop_o = pair_done;
  assign pair_o = pair_q;

  assign cand_o = state_q == StSort && sort_step_q == 2'd0;
  assign right_bit_o = right_q;
  assign apply_o = state_q == StSort && sort_step_q == 2'd3;
  assign exit_now       = apply_o && !ee_dis_q
                          && (all_failed_i || (limit_q != '0 && next_offset_i > limit_q));
  assign select_o = state_q == StSelect && sort_step_q == 2'd0;

  // ===========================================================================
  // Sequencer
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= StIdle;
      n_log_q      <= 4'd5;
      ee_dis_q     <= 1'b0;
      limit_q      <= '0;
      pair_q       <= '0;
      early_q      <= 1'b0;
      op_stage_q   <= '0;
      op_g_q       <= 1'b0;
      op_row_q     <= '0;
      op_issued_q  <= 1'b0;
      pipe_valid_q <= '0;
      pipe_row_q   <= '0;
      right_q      <= 1'b0;
      sort_step_q  <= '0;
    end else begin
      pipe_valid_q <= {pipe_valid_q[0], issue};
      pipe_row_q   <= {pipe_row_q[0], op_row_q};
      unique case (state_q)
        StIdle: begin
          if (start_i) begin
            state_q     <= StOp;
            n_log_q     <= n_log_i;
            ee_dis_q    <= ee_dis_i;
            limit_q     <= metric_limit_i;
            pair_q      <= '0;
            early_q     <= 1'b0;
            op_stage_q  <= n_log_i;
            op_g_q      <= 1'b0;
            op_row_q    <= '0;
            op_issued_q <= 1'b0;
          end
        end
        StOp: begin
          if (issue) begin
            op_row_q <= op_row_q + 6'd1;
            if (op_last_issue) begin
              op_issued_q <= 1'b1;
            end
          end
          if (op_done) begin
            op_row_q    <= '0;
            op_issued_q <= 1'b0;
            if (op_stage_q == 4'd2) begin
              state_q <= StLeaf;
            end else begin
              op_stage_q <= op_stage_q - 1'b1;
              op_g_q     <= 1'b0;
            end
          end
        end
        StLeaf: begin
          if (feed_valid_i) begin
            sort_step_q <= '0;
            if (feed_info_i[0]) begin
              state_q <= StSort;
              right_q <= 1'b0;
            end else if (feed_info_i[1]) begin
              state_q <= StSort;
              right_q <= 1'b1;
            end
          end
        end
        StSort: begin
          sort_step_q <= sort_step_q + 2'd1;
          if (sort_step_q == 2'd3) begin
            if (exit_now) begin
              early_q     <= 1'b1;
              state_q     <= StSelect;
              sort_step_q <= '0;
            end else if (!right_q) begin
              sort_step_q <= '0;
              if (feed_info_i[1]) begin
                right_q <= 1'b1;
              end else begin
                state_q <= StRightFrozen;
              end
            end else begin
              state_q <= StPsum;
            end
          end
        end
        StSelect: begin
          sort_step_q <= 2'd1;
          if (select_done_i) begin
            state_q <= StIdle;
          end
        end
        default: ;
      endcase

      // leave the pair for the next node operation or the selection
      if (pair_done) begin
        pair_q <= next_pair;
        if (last_pair) begin
          state_q     <= StSelect;
          sort_step_q <= '0;
        end else begin
          state_q     <= StOp;
          op_stage_q  <= next_stage;
          op_g_q      <= 1'b1;
          op_row_q    <= '0;
          op_issued_q <= 1'b0;
        end
      end

      // a killed job leaves whatever step it is in
      if (stop_i) begin
        state_q <= StIdle;
      end
    end
  end

  assign busy_o  = state_q != StIdle;
  assign done_o  = state_q == StSelect && select_done_i;
  assign early_o = early_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  apply_has_selection :
  assert property (@(posedge clk) disable iff (!rst_ni) apply_o |-> sel_valid_i);

  start_when_idle :
  assert property (@(posedge clk) disable iff (!rst_ni) start_i |-> state_q == StIdle);

  leaf_has_roles :
  assert property (@(posedge clk) disable iff (!rst_ni)
      state_q == StSort || state_q == StRightFrozen || state_q == StPsum |-> feed_valid_i);

  op_stage_range :
  assert property (@(posedge clk) disable iff (!rst_ni)
      state_q == StOp |-> op_stage_q >= 4'd2 && op_stage_q <= n_log_q);

  early_when_enabled :
  assert property (@(posedge clk) disable iff (!rst_ni) early_q |-> !ee_dis_q);

  early_ends_decode :
  assert property (@(posedge clk) disable iff (!rst_ni) early_q |-> !apply_o);
`endif

endmodule
