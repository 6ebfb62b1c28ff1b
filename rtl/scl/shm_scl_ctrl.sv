// =============================================================================
// shm_scl_ctrl.sv
// Successive-cancellation schedule and list decoding sequencer
// =============================================================================

module shm_scl_ctrl
  import shm_pkg::*;
#(
    parameter shm_cfg_t CFG = SHM_CFG_LARGE
) (
    input  logic                        clk,
    input  logic                        rst_ni,
    input  logic                        start_i,
    input  logic                        stop_i,
    input  logic      [SHM_N_LOG_W-1:0] n_log_i,
    input  logic      [            1:0] list_log_i,
    input  logic                        fast_dis_i,
    input  logic                        ee_dis_i,
    input  logic      [   SHM_PM_W-1:0] metric_limit_i,
    output logic                        busy_o,
    output logic                        done_o,
    output logic                        early_o,
    // node operations
    output logic                        chan_rd_o,
    output logic                        ram_rd_o,
    output logic      [SHM_N_LOG_W-1:0] rd_stage_o,
    output logic      [            5:0] rd_row_o,
    output logic                        claim_o,
    output logic      [SHM_N_LOG_W-1:0] claim_stage_o,
    output logic                        ex_valid_o,
    output logic      [SHM_N_LOG_W-1:0] ex_stage_o,
    output logic                        ex_g_o,
    output logic      [            5:0] ex_row_o,
    output logic      [            1:0] ex_src_o,
    output logic                        ram_wr_o,
    // units: leaf pairs and nodes decoded whole
    input  logic                        feed_valid_i,
    input  logic      [            1:0] feed_info_i,
    input  logic                        feed_node_i,
    input  logic      [SHM_N_LOG_W-1:0] feed_stage_i,
    input  shm_node_e                   feed_type_i,
    output logic                        feed_pop_o,
    output logic      [            7:0] pair_o,
    output logic                        leaf_o,
    output logic                        right_frozen_o,
    output logic                        add_o,
    output logic                        psum_o,
    output logic                        psum_zero_o,
    // nodes
    output logic                        node_load_o,
    output logic                        node_rank_o,
    output logic      [SHM_N_LOG_W-1:0] node_stage_o,
    output shm_node_e                   node_type_o,
    output logic                        node_cand_o,
    output logic                        node_add_o,
    output logic                        node_apply_o,
    output logic                        node_psum_o,
    output logic                        node_zero_o,
    output logic                        node_end_o,
    input  logic                        node_all_failed_i,
    input  logic      [   SHM_PM_W-1:0] offset_i,
    // sort loop
    output logic                        cand_o,
    output logic                        right_bit_o,
    input  logic                        sel_valid_i,
    output logic                        apply_o,
    input  logic                        all_failed_i,
    input  logic      [   SHM_PM_W-1:0] next_offset_i,
    // selection
    output logic                        select_o,
    input  logic                        select_done_i
);

  localparam int unsigned P = CFG.fg_per_path;
  localparam int unsigned PLog = $clog2(P);
  localparam int unsigned FlopTop = PLog + 1;

  localparam logic [1:0] SrcChan = 2'd0;
  localparam logic [1:0] SrcRam = 2'd1;
  localparam logic [1:0] SrcFlop = 2'd2;

  // The states of the bitwise walk keep the codes that the formal harness
  // of the pointer table names.
  typedef enum logic [3:0] {
    StIdle,
    StOp,
    StLeaf,
    StSort,
    StRightFrozen,
    StPsum,
    StSelect,
    StHead,
    StNodeLoad,
    StNodeRank,
    StSplit
  } state_e;

  state_e                        state_q;
  logic   [SHM_N_LOG_W-1:0]      n_log_q;
  logic   [            1:0]      list_log_q;
  logic                          fast_q;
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
  // Unit bookkeeping
  // ===========================================================================

  logic                        right_q;
  logic      [            1:0] sort_step_q;
  logic      [SHM_N_LOG_W-1:0] node_stage_q;
  shm_node_e                   node_type_q;
  logic      [            2:0] splits_q;
  logic                        add_q;
  logic                        fold_q;
  logic                        check_q;
  logic                        last_split;
  logic                        unit_done;
  logic      [SHM_N_LOG_W-1:0] unit_stage;
  logic      [            8:0] pair_end;
  logic                        last_unit;
  logic      [            7:0] next_pair;
  logic      [            3:0] next_stage;
  logic                        exit_now;
  logic                        node_exit;
  logic      [SHM_N_LOG_W-1:0] child_stage;
  logic                        head_here;
  logic                        descend;

  // splits of a node of 2^stage leaves at the job's list size
  function automatic logic [2:0] node_splits(
      input shm_node_e kind, input logic [SHM_N_LOG_W-1:0] stage, input logic [1:0] list_log);
    int unsigned leaves;
    int unsigned list;
    leaves = 1 << stage;
    list   = 1 << list_log;
    unique case (kind)
      SHM_NODE_REP: return 3'd1;
      SHM_NODE_R1:  return 3'((list - 1 < leaves) ? list - 1 : leaves);
      SHM_NODE_SPC: return 3'(((list < leaves) ? list : leaves) - 1);
      default:      return 3'd0;
    endcase
  endfunction

  assign unit_stage = node_psum_o ? node_stage_q : SHM_N_LOG_W'(1);
  assign pair_end   = 9'(pair_q) + 9'(1 << (unit_stage - 1'b1));
  assign next_pair  = pair_end[7:0];
  assign last_unit  = pair_end == 9'(1 << (n_log_q - 1'b1));

  // first operation of the next unit: g at two plus its trailing zeros
  always_comb begin
    next_stage = 4'd2;
    for (int b = 7; b >= 0; b--) begin
      if (next_pair[b]) begin
        next_stage = 4'(b + 2);
      end
    end
  end

  // Below the largest node size the walk asks the feed whether the child
  // just written is the head unit, a node decoded whole.
  assign child_stage = op_stage_q - 1'b1;
  assign head_here   = feed_valid_i && feed_node_i && feed_stage_i == child_stage;
  always_comb begin
    if (!fast_q || child_stage > 4'(SHM_NODE_LOG)) begin
      descend = child_stage != 4'd1;
    end else begin
      descend = feed_valid_i && !head_here && child_stage != 4'd1;
    end
  end

  // A leaf waits out the exit test of the node before it, so that no
  // penalty is added after a decode that ends there.
  assign leaf_o = state_q == StLeaf && feed_valid_i && !check_q;
  assign right_frozen_o = state_q == StRightFrozen;
  assign add_o = (leaf_o && !feed_info_i[0]) || right_frozen_o || node_add_o;
  assign psum_o = (leaf_o && feed_info_i == 2'b00) || right_frozen_o || state_q == StPsum
                  || node_psum_o;
  assign psum_zero_o = leaf_o;
  assign unit_done = psum_o;
  assign feed_pop_o = unit_done;
  assign pair_o = pair_q;

  assign node_load_o = state_q == StNodeLoad;
  assign node_rank_o = state_q == StNodeRank;
  assign node_stage_o = node_stage_q;
  assign node_type_o = node_type_q;
  assign node_cand_o  = (node_rank_o && node_type_q == SHM_NODE_REP) || (state_q == StSplit && sort_step_q == 2'd0);
  assign node_apply_o = state_q == StSplit && sort_step_q == 2'd3;
  assign last_split = node_apply_o && splits_q == 3'd1;

  // A rate-0 node ends in its load cycle with x = 0 and adds its sum in the
  // next cycle, beside the next operation. Any other node returns x to the
  // partial sums with its last split, and its bits reach the CRC state in
  // the cycle after.
  assign node_zero_o = node_load_o && node_type_q == SHM_NODE_R0;
  assign node_psum_o = node_zero_o || last_split;
  assign node_add_o = add_q;
  assign node_end_o = fold_q;

  assign cand_o = (state_q == StSort && sort_step_q == 2'd0) || node_cand_o;
  assign right_bit_o = right_q;
  assign apply_o = (state_q == StSort || state_q == StSplit) && sort_step_q == 2'd3;
  assign exit_now       = state_q == StSort && apply_o && !ee_dis_q
                          && (all_failed_i || (limit_q != '0 && next_offset_i > limit_q));
  // a node's exit test follows the fold of its bits into the CRC state
  assign node_exit      = check_q && !ee_dis_q
                          && (node_all_failed_i || (limit_q != '0 && offset_i > limit_q));
  assign select_o = state_q == StSelect && sort_step_q == 2'd0;

  // ===========================================================================
  // Sequencer
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= StIdle;
      n_log_q      <= 4'd5;
      list_log_q   <= '0;
      fast_q       <= 1'b0;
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
      node_stage_q <= 4'd1;
      node_type_q  <= SHM_NODE_NONE;
      splits_q     <= '0;
      add_q        <= 1'b0;
      fold_q       <= 1'b0;
      check_q      <= 1'b0;
    end else begin
      pipe_valid_q <= {pipe_valid_q[0], issue};
      pipe_row_q   <= {pipe_row_q[0], op_row_q};
      add_q        <= node_zero_o;
      fold_q       <= last_split;
      check_q      <= fold_q;
      unique case (state_q)
        StIdle: begin
          if (start_i) begin
            state_q     <= StOp;
            n_log_q     <= n_log_i;
            list_log_q  <= list_log_i;
            fast_q      <= !fast_dis_i;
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
            if (descend) begin
              op_stage_q <= child_stage;
              op_g_q     <= 1'b0;
            end else if (head_here) begin
              state_q <= StNodeLoad;
            end else if (feed_valid_i || !fast_q) begin
              state_q <= StLeaf;
            end else begin
              state_q <= StHead;
            end
          end
        end
        StHead: begin
          if (feed_valid_i) begin
            if (descend) begin
              state_q    <= StOp;
              op_stage_q <= child_stage;
              op_g_q     <= 1'b0;
            end else if (head_here) begin
              state_q <= StNodeLoad;
            end else begin
              state_q <= StLeaf;
            end
          end
        end
        StLeaf: begin
          if (feed_valid_i && !check_q) begin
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
        StNodeLoad: begin
          state_q <= StNodeRank;
          right_q <= 1'b0;
        end
        StNodeRank: begin
          state_q     <= StSplit;
          sort_step_q <= node_cand_o ? 2'd1 : 2'd0;
        end
        StSplit: begin
          sort_step_q <= sort_step_q + 2'd1;
          if (sort_step_q == 2'd3) begin
            splits_q <= splits_q - 3'd1;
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

      // the node's type and split count, as the walk reaches it
      if ((state_q == StOp && op_done) || state_q == StHead) begin
        node_stage_q <= feed_stage_i;
        node_type_q  <= feed_type_i;
        splits_q     <= node_splits(feed_type_i, feed_stage_i, list_log_q);
      end

      // leave the unit for the next node operation or the selection
      if (unit_done) begin
        pair_q <= next_pair;
        if (last_unit) begin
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

      // A node that ends the decode early does so in the cycle after its
      // fold, and abandons the operation that has started meanwhile.
      if (node_exit) begin
        early_q <= 1'b1;
        add_q   <= 1'b0;
        if (state_q != StSelect) begin
          state_q     <= StSelect;
          sort_step_q <= '0;
        end
      end

      // a killed job leaves whatever step it is in
      if (stop_i) begin
        state_q <= StIdle;
        add_q   <= 1'b0;
        fold_q  <= 1'b0;
        check_q <= 1'b0;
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

  // A start follows an idle cycle or the last cycle of a decode. A stopped
  // decode may still have operations in the pipeline, so none follows it.
  start_when_idle :
  assert property (@(posedge clk) disable iff (!rst_ni)
      start_i |-> state_q == StIdle && ($past(state_q == StIdle) || $past(done_o)));

  leaf_has_roles :
  assert property (@(posedge clk) disable iff (!rst_ni)
      state_q == StSort || state_q == StRightFrozen || state_q == StPsum |-> feed_valid_i);

  // every node step has its head unit, and a leaf pair is never a node
  node_has_unit :
  assert property (@(posedge clk) disable iff (!rst_ni)
      state_q inside {StNodeLoad, StNodeRank, StSplit}
      |-> feed_valid_i && feed_node_i && feed_stage_i == node_stage_q && feed_type_i == node_type_q);

  leaf_not_node :
  assert property (@(posedge clk) disable iff (!rst_ni) leaf_o |-> !feed_node_i);

  nodes_fast_only :
  assert property (@(posedge clk) disable iff (!rst_ni) state_q == StNodeLoad |-> fast_q);

  node_sequence :
  assert property (@(posedge clk) disable iff (!rst_ni)
      state_q == StNodeLoad && node_type_q != SHM_NODE_R0 && !node_exit && !stop_i
      |=> state_q == StNodeRank);

  split_count :
  assert property (@(posedge clk) disable iff (!rst_ni)
      state_q == StNodeRank |-> node_type_q != SHM_NODE_R0 && splits_q != '0);

  rate0_alone_at_list1 :
  assert property (@(posedge clk) disable iff (!rst_ni)
      state_q == StNodeLoad && list_log_q == '0 |-> node_type_q == SHM_NODE_R0);

  no_leaf_exit_in_node :
  assert property (@(posedge clk) disable iff (!rst_ni) state_q == StSplit |-> !exit_now);

  node_check_after_fold :
  assert property (@(posedge clk) disable iff (!rst_ni) check_q |-> $past(node_end_o));

  // the walk never passes the stage of the head node
  head_below_child :
  assert property (@(posedge clk) disable iff (!rst_ni)
      (state_q == StOp && op_done || state_q == StHead) && fast_q && feed_valid_i && feed_node_i
      |-> feed_stage_i <= child_stage);

  fold_after_last_split :
  assert property (@(posedge clk) disable iff (!rst_ni) node_end_o |-> $past(last_split));

  // the deferred rate-0 add and the fold meet no other metric or CRC update
  rate0_add_alone :
  assert property (@(posedge clk) disable iff (!rst_ni)
      node_add_o |-> !cand_o && !apply_o && !leaf_o && !right_frozen_o);

  fold_alone :
  assert property (@(posedge clk) disable iff (!rst_ni) node_end_o |-> !cand_o && !apply_o);

  op_stage_range :
  assert property (@(posedge clk) disable iff (!rst_ni)
      state_q == StOp |-> op_stage_q >= 4'd2 && op_stage_q <= n_log_q);

  early_when_enabled :
  assert property (@(posedge clk) disable iff (!rst_ni) early_q |-> !ee_dis_q);

  early_ends_decode :
  assert property (@(posedge clk) disable iff (!rst_ni) early_q |-> !apply_o && !node_add_o);
`endif

endmodule
