// =============================================================================
// shm_fv_llr.sv
// Formal harness of the lazy-copy pointer table
// =============================================================================

module shm_fv_llr
  import shm_pkg::*;
(
    input logic                                clk,
    input logic                                rst_ni,
    // job start and kill
    input logic                                start_i,
    input logic [SHM_N_LOG_W-1:0]              n_log_i,
    input logic [            1:0]              list_log_i,
    input logic                                fast_dis_i,
    input logic                                ee_dis_i,
    input logic [   SHM_PM_W-1:0]              metric_limit_i,
    input logic                                stop_i,
    // units, CRC and selection
    input logic                                feed_valid_i,
    input logic [            1:0]              feed_info_i,
    input logic                                feed_node_i,
    input logic [SHM_N_LOG_W-1:0]              feed_stage_i,
    input shm_node_e                           feed_type_i,
    input logic                                all_failed_i,
    input logic                                node_all_failed_i,
    input logic [   SHM_PM_W-1:0]              offset_i,
    input logic                                select_done_i,
    // sorter outputs
    input logic                                sel_valid_i,
    input logic [  SHM_PATHS-1:0][        2:0] parent_i,
    input logic [  SHM_PATHS-1:0]              next_live_i,
    input logic [   SHM_PM_W-1:0]              next_offset_i,
    input logic [  SHM_PATHS-1:0][        1:0][SHM_LLR_W-1:0] wr_data_i,
    // tracked write
    input logic                                mark_i,
    input logic [            2:0]              mark_lane_i
);

  // Smallest engine at which copies collide: two elements per path and
  // N of 32, so that stages 3 and 4 are held in RAM.
  localparam shm_cfg_t CFG = '{
      num_engines:   1,
      fg_per_path:   2,
      num_paths:     8,
      dec_n_log_max: 5,
      enc_n_log_max: 10,
      e_max:         8192,
      read_bursts:   8,
      write_bursts:  8,
      reorder_depth: 16,
      ring_jobs:     4,
      llr_buffers:   3,
      cons_entries:  4
  };

  localparam int unsigned NP = SHM_PATHS;
  localparam int unsigned PLog = 1;
  localparam int unsigned FlopTop = PLog + 1;
  localparam int unsigned FirstRam = PLog + 2;
  localparam int unsigned LastRam = CFG.dec_n_log_max - 1;
  localparam int unsigned RamN = LastRam - FirstRam + 1;

  // ===========================================================================
  // Design
  // ===========================================================================

  logic                                    busy;
  logic                                    done;
  logic                                    early;
  logic                                    chan_rd;
  logic                                    ram_rd;
  logic [SHM_N_LOG_W-1:0]                  rd_stage;
  logic [            5:0]                  rd_row;
  logic                                    claim;
  logic [SHM_N_LOG_W-1:0]                  claim_stage;
  logic                                    ex_valid;
  logic [SHM_N_LOG_W-1:0]                  ex_stage;
  logic                                    ex_g;
  logic [            5:0]                  ex_row;
  logic [            1:0]                  ex_src;
  logic                                    ram_wr;
  logic                                    feed_pop;
  logic                                    node_load;
  logic                                    node_rank;
  logic [SHM_N_LOG_W-1:0]                  node_stage;
  shm_node_e                               node_type;
  logic                                    node_cand;
  logic                                    node_add;
  logic                                    node_apply;
  logic                                    node_psum;
  logic                                    node_zero;
  logic                                    node_end;
  logic [            7:0]                  pair;
  logic                                    leaf;
  logic                                    right_frozen;
  logic                                    add;
  logic                                    psum;
  logic                                    psum_zero;
  logic                                    cand;
  logic                                    right_bit;
  logic                                    apply;
  logic                                    select;
  logic [  SHM_PATHS-1:0][        2:0]     parent;
  logic [  SHM_PATHS-1:0]                  next_live;
  logic [  SHM_PATHS-1:0]                  live;
  logic [  SHM_PATHS-1:0][        1:0][SHM_LLR_W-1:0] ram_lower;
  logic [  SHM_PATHS-1:0][        1:0][SHM_LLR_W-1:0] ram_upper;

  shm_scl_ctrl #(
      .CFG(CFG)
  ) u_ctrl (
      .clk           (clk),
      .rst_ni        (rst_ni),
      .start_i       (start_i),
      .stop_i        (stop_i),
      .n_log_i          (n_log_i),
      .list_log_i       (list_log_i),
      .fast_dis_i       (fast_dis_i),
      .ee_dis_i         (ee_dis_i),
      .metric_limit_i   (metric_limit_i),
      .busy_o           (busy),
      .done_o           (done),
      .early_o          (early),
      .chan_rd_o        (chan_rd),
      .ram_rd_o         (ram_rd),
      .rd_stage_o       (rd_stage),
      .rd_row_o         (rd_row),
      .claim_o          (claim),
      .claim_stage_o    (claim_stage),
      .ex_valid_o       (ex_valid),
      .ex_stage_o       (ex_stage),
      .ex_g_o           (ex_g),
      .ex_row_o         (ex_row),
      .ex_src_o         (ex_src),
      .ram_wr_o         (ram_wr),
      .feed_valid_i     (feed_valid_i),
      .feed_info_i      (feed_info_i),
      .feed_node_i      (feed_node_i),
      .feed_stage_i     (feed_stage_i),
      .feed_type_i      (feed_type_i),
      .feed_pop_o       (feed_pop),
      .pair_o           (pair),
      .leaf_o           (leaf),
      .right_frozen_o   (right_frozen),
      .add_o            (add),
      .psum_o           (psum),
      .psum_zero_o      (psum_zero),
      .node_load_o      (node_load),
      .node_rank_o      (node_rank),
      .node_stage_o     (node_stage),
      .node_type_o      (node_type),
      .node_cand_o      (node_cand),
      .node_add_o       (node_add),
      .node_apply_o     (node_apply),
      .node_psum_o      (node_psum),
      .node_zero_o      (node_zero),
      .node_end_o       (node_end),
      .node_all_failed_i(node_all_failed_i),
      .offset_i         (offset_i),
      .cand_o           (cand),
      .right_bit_o      (right_bit),
      .sel_valid_i      (sel_valid_i),
      .apply_o          (apply),
      .all_failed_i     (all_failed_i),
      .next_offset_i    (next_offset_i),
      .select_o         (select),
      .select_done_i    (select_done_i)
  );

  // Survivor selection
  // The sorter is replaced by its outputs. It takes survivors only from
  // candidates of live paths and updates the live set at apply, which the
  // assumption below states. The sorter's assertion survivor_of_live_path
  // checks it in simulation.
  logic [SHM_PATHS-1:0] live_q;

  assign parent    = parent_i;
  assign next_live = next_live_i;
  assign live      = live_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) live_q <= '0;
    else if (start_i) live_q <= NP'(1);
    else if (apply) live_q <= next_live;
  end

  always_comb begin
    if (apply) begin
      for (int r = 0; r < NP; r++) begin
        if (next_live[r]) assume (live_q[parent[r]]);
      end
    end
  end

  shm_scl_llr #(
      .CFG(CFG)
  ) u_llr (
      .clk          (clk),
      .rst_ni       (rst_ni),
      .init_i       (start_i),
      .rd_valid_i   (ram_rd),
      .rd_stage_i   (rd_stage),
      .rd_row_i     (rd_row),
      .claim_i      (claim),
      .claim_stage_i(claim_stage),
      .ex_stage_i   (ex_stage),
      .lower_o      (ram_lower),
      .upper_o      (ram_upper),
      .wr_valid_i   (ram_wr),
      .wr_stage_i   (ex_stage - 1'b1),
      .wr_row_i     (ex_row),
      .wr_data_i    (wr_data_i),
      .live_i       (live),
      .apply_i      (apply),
      .parent_i     (parent)
  );

  // ===========================================================================
  // Environment
  // ===========================================================================

  logic first_q = 1'b1;

  always_ff @(posedge clk) first_q <= 1'b0;

  // The engine registers its start. The pick is made while the engine is
  // idle or in the last cycle of a decode, and the start follows a cycle
  // later, so a start comes in an idle cycle that follows an idle cycle or
  // the end of a decode, never a stop. Every job has N of 32.
  logic start_q;
  logic busy_q;
  logic done_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      start_q <= 1'b0;
      busy_q  <= 1'b0;
      done_q  <= 1'b0;
    end else begin
      start_q <= start_i;
      busy_q  <= busy;
      done_q  <= done;
    end
  end

  always_comb begin
    if (first_q) assume (!rst_ni);
    if (start_i) assume (!busy && !start_q && (!busy_q || done_q));
    if (start_i) assume (n_log_i >= 4'd5 && n_log_i <= 4'(CFG.dec_n_log_max));

    // An exit by the metric limit takes the same step as an exit with all
    // paths failed, which the free all_failed_i and node_all_failed_i give
    // at every sort and after every node, so the limit is held at zero
    // without losing a step of the sequencer.
    assume (metric_limit_i == '0);
  end

  // ===========================================================================
  // Feed
  // ===========================================================================

  // The feed is a queue of units, each a leaf pair or a node decoded whole.
  // Its head stays until the sequencer pops it, and the queue is flushed at
  // the start of a job.
  logic            held_q;
  logic            held_node_q;
  logic [     3:0] held_stage_q;
  shm_node_e       held_type_q;
  logic [     1:0] held_info_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q       <= 1'b0;
      held_node_q  <= 1'b0;
      held_stage_q <= '0;
      held_type_q  <= SHM_NODE_NONE;
      held_info_q  <= '0;
    end else begin
      held_q       <= feed_valid_i && !feed_pop && !start_i;
      held_node_q  <= feed_node_i;
      held_stage_q <= feed_stage_i;
      held_type_q  <= feed_type_i;
      held_info_q  <= feed_info_i;
    end
  end

  // A unit starts at the walk's pair, which it shares with the feed, since
  // both count the pairs of the units popped. The sequencer reads the list
  // size and the rule of the job, as the feed does.
  logic [1:0] list_log;
  logic       fast;
  logic [7:0] unit_pairs;

  assign list_log   = u_ctrl.list_log_q;
  assign fast       = u_ctrl.fast_q;
  assign unit_pairs = 8'(1 << (feed_stage_i - 1'b1));

  always_comb begin
    if (start_q) assume (!feed_valid_i);
    if (held_q) begin
      assume (feed_valid_i && feed_node_i == held_node_q && feed_stage_i == held_stage_q
              && feed_type_i == held_type_q && feed_info_i == held_info_q);
    end

    // Nodes are decoded whole under the fast rule only, rate-0 nodes at
    // every list size and the other types from list 2. An SPC node has at
    // least four leaves. The engine takes a node's LLRs from its flop
    // stages, which hold nodes of up to 16 leaves in both builds but only
    // up to 2P = 4 leaves here, so the harness limits nodes to stages 1
    // and 2.
    if (feed_valid_i && feed_node_i) begin
      assume (fast);
      assume (feed_stage_i >= 4'd1 && feed_stage_i <= 4'(FlopTop));
      assume (feed_type_i inside {SHM_NODE_R0, SHM_NODE_REP, SHM_NODE_R1, SHM_NODE_SPC});
      assume (feed_type_i != SHM_NODE_SPC || feed_stage_i >= 4'd2);
      assume (list_log != '0 || feed_type_i == SHM_NODE_R0);
      assume ((u_ctrl.pair_q & (unit_pairs - 8'd1)) == '0);
    end

    // A leaf pair under the fast rule is a pair that forms no node decoded
    // whole: not two frozen leaves, and from list 2 exactly the pair of an
    // information bit followed by a frozen one.
    if (feed_valid_i && !feed_node_i) begin
      assume (feed_stage_i == 4'd1 && feed_type_i == SHM_NODE_NONE);
      if (fast) assume (feed_info_i != 2'b00);
      if (fast && list_log != '0) assume (feed_info_i == 2'b01);
    end
  end

  // ===========================================================================
  // Tracked write
  // ===========================================================================

  // One write of one lane, at one stage and row, is chosen by the solver.
  // Every path that should see that data on a later read is followed
  // through writes, forks and job starts.
  logic                   marked_q;
  logic [SHM_N_LOG_W-1:0] mark_stage_q;
  logic [            5:0] mark_row_q;
  logic [            2:0] mark_lane_q;
  logic                   bank_holds_q;
  logic [         NP-1:0] expects_q;
  logic [SHM_N_LOG_W-1:0] wr_stage;
  logic                   mark_now;
  logic                   hit_write;

  assign wr_stage  = ex_stage - 1'b1;
  assign mark_now  = mark_i && !marked_q && ram_wr && live[mark_lane_i];
  assign hit_write = ram_wr && marked_q && wr_stage == mark_stage_q && ex_row == mark_row_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      marked_q     <= 1'b0;
      mark_stage_q <= '0;
      mark_row_q   <= '0;
      mark_lane_q  <= '0;
      bank_holds_q <= 1'b0;
      expects_q    <= '0;
    end else begin
      if (mark_now) begin
        marked_q     <= 1'b1;
        mark_stage_q <= wr_stage;
        mark_row_q   <= ex_row;
        mark_lane_q  <= mark_lane_i;
        bank_holds_q <= 1'b1;
        expects_q    <= NP'(1) << mark_lane_i;
      end else if (hit_write) begin
        if (live[mark_lane_q]) bank_holds_q <= 1'b0;
        expects_q <= expects_q & ~live;
      end else if (apply) begin
        for (int r = 0; r < NP; r++) expects_q[r] <= expects_q[parent[r]];
      end
      if (start_i) expects_q <= '0;
    end
  end

  // Between the claim of the tracked stage and the write of the tracked row,
  // every path points at its own bank, which does not hold the tracked data.
  logic pending_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= 1'b0;
    end else if (start_i) begin
      pending_q <= 1'b0;
    end else if (hit_write) begin
      pending_q <= 1'b0;
    end else if (claim && marked_q && claim_stage == mark_stage_q) begin
      pending_q <= 1'b1;
    end
  end

  // The RAM is read two cycles before the crossbar uses the pointer table.
  logic [            1:0]      rd_pipe_q;
  logic [            1:0]      holds_pipe_q;
  logic [            1:0][5:0] row_pipe_q;
  logic [            1:0][3:0] stage_pipe_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_pipe_q    <= '0;
      holds_pipe_q <= '0;
      row_pipe_q   <= '0;
      stage_pipe_q <= '0;
    end else begin
      rd_pipe_q    <= {rd_pipe_q[0], ram_rd};
      holds_pipe_q <= {holds_pipe_q[0], bank_holds_q};
      row_pipe_q   <= {row_pipe_q[0], rd_row};
      stage_pipe_q <= {stage_pipe_q[0], rd_stage};
    end
  end

  // a read of row r covers row r of the lower half and row r of the upper one
  logic [5:0] half_rows;
  logic       read_covers;

  assign half_rows   = 6'((1 << (mark_stage_q - 1'b1)) >> PLog);
  assign read_covers = rd_pipe_q[1] && marked_q && stage_pipe_q[1] == mark_stage_q
      && (row_pipe_q[1] == mark_row_q || row_pipe_q[1] + half_rows == mark_row_q);

  // ===========================================================================
  // Node window
  // ===========================================================================

  // A node runs from its load to the cycle that returns its value to the
  // partial sums, which is the load itself for a rate-0 node. Every apply
  // inside is a split, and its pointer rows are kept for the check one
  // cycle later.
  logic                          in_node_q;
  logic                          in_node;
  logic                          forked_q;
  logic                          forked_twice_q;
  logic [NP-1:0]                 entry_expects_q;
  logic                          copy_check_q;
  logic [NP-1:0][RamN-1:0][ 2:0] copy_rows_q;

  assign in_node = node_load || in_node_q;

  always_ff @(posedge clk) begin
    if (apply && in_node) begin
      for (int r = 0; r < NP; r++) copy_rows_q[r] <= u_llr.ptr_q[parent[r]];
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      in_node_q       <= 1'b0;
      forked_q        <= 1'b0;
      forked_twice_q  <= 1'b0;
      entry_expects_q <= '0;
      copy_check_q    <= 1'b0;
    end else begin
      in_node_q    <= in_node && !node_psum && !u_ctrl.node_exit && !stop_i && !start_i;
      copy_check_q <= apply && in_node;
      if (apply && in_node) begin
        forked_q <= 1'b1;
        if (forked_q && marked_q) forked_twice_q <= 1'b1;
      end
      if (node_load) begin
        forked_q        <= 1'b0;
        forked_twice_q  <= 1'b0;
        entry_expects_q <= expects_q;
      end
      if (start_i) forked_twice_q <= 1'b0;
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  logic stage_ok;
  logic exclusive_ok;
  logic lineage_ok;
  logic node_quiet_ok;
  logic node_copy_ok;

  always_comb begin
    // the crossbar follows the stage that was read
    stage_ok = !rd_pipe_q[1] || ex_stage == stage_pipe_q[1];

    // a write reaches no bank that another live path points to
    exclusive_ok = 1'b1;
    for (int w = 0; w < NP; w++) begin
      for (int p = 0; p < NP; p++) begin
        if (ram_wr && p != w && live[w] && live[p]
            && u_llr.ptr_q[p][wr_stage-4'(FirstRam)] == 3'(w)) begin
          exclusive_ok = 1'b0;
        end
      end
    end

    // a live path reads the data that its own line wrote
    lineage_ok = 1'b1;
    for (int l = 0; l < NP; l++) begin
      if (read_covers && live[l] && expects_q[l]
          && (!holds_pipe_q[1] || u_llr.ptr_q[l][mark_stage_q-4'(FirstRam)] != mark_lane_q)) begin
        lineage_ok = 1'b0;
      end
    end

    // no f/g step, write or claim inside a node
    node_quiet_ok = !in_node || !ex_valid && !ram_wr && !claim;

    // a split gives every live path its parent's pointer row
    node_copy_ok = 1'b1;
    for (int r = 0; r < NP; r++) begin
      if (copy_check_q && live[r] && u_llr.ptr_q[r] != copy_rows_q[r]) node_copy_ok = 1'b0;
    end
  end

  always_comb begin
    if (rst_ni && !first_q) begin
      lazy_stage : assert (stage_ok);
      lazy_exclusive : assert (exclusive_ok);
      lazy_lineage : assert (lineage_ok);
      lazy_node_quiet : assert (node_quiet_ok);
      lazy_node_copy : assert (node_copy_ok);
    end
  end

  // The tracked data is read through a pointer copied from another path,
  // and once by a path whose line reached it through two or more splits
  // of the last node.
  logic copied_read;
  logic node_copied_read;

  always_comb begin
    copied_read      = 1'b0;
    node_copied_read = 1'b0;
    for (int l = 0; l < NP; l++) begin
      if (read_covers && live[l] && expects_q[l] && 3'(l) != mark_lane_q) begin
        copied_read = 1'b1;
        if (forked_twice_q && !entry_expects_q[l]) node_copied_read = 1'b1;
      end
    end
  end

  always_comb begin
    if (rst_ni && !first_q) begin
      lazy_copied_read : cover (copied_read);
      lazy_node_forks : cover (node_copied_read);
    end
  end

  // ===========================================================================
  // Invariants for the induction step
  // ===========================================================================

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

  logic [3:0] state;
  logic [3:0] op_stage;
  logic [5:0] op_row;
  logic [5:0] op_rows;
  logic       first_row;
  logic       leaf_step;
  logic       node_step;

  assign state     = u_ctrl.state_q;
  assign op_stage  = u_ctrl.op_stage_q;
  assign op_row    = u_ctrl.op_row_q;
  assign op_rows   = (op_stage > 4'(PLog + 1)) ? 6'((1 << (op_stage - 1'b1)) >> PLog) : 6'd1;
  assign first_row = op_row == '0 && !u_ctrl.op_issued_q;
  assign leaf_step = state inside {StSort, StRightFrozen, StPsum};
  assign node_step = state inside {StNodeLoad, StNodeRank, StSplit};

  // Under the fast rule the walk goes below the largest unit that can start
  // at its pair only once it knows the head unit, which then stays queued.
  logic [3:0] child_stage;
  logic [3:0] unit_top;
  logic       walking;

  assign child_stage = op_stage - 1'b1;
  assign walking     = state inside {StOp, StHead};

  always_comb begin
    unique casez (u_ctrl.pair_q[2:0])
      3'b??1:  unit_top = 4'd1;
      3'b?10:  unit_top = 4'd2;
      3'b100:  unit_top = 4'd3;
      default: unit_top = 4'd4;
    endcase
  end

  // A node that ends the decode early leaves in the cycle after its fold,
  // when the next operation may have started, so its reads still drain in
  // the selection.
  always_comb begin
    if (rst_ni && !first_q) begin
      // sequencer
      assert (state <= StSplit);
      assert (u_ctrl.n_log_q == 4'd5);
      if (state == StOp) assert (op_stage >= 4'd2 && op_stage <= 4'd5);
      if (state == StOp && first_row) assert (u_ctrl.pipe_valid_q == '0);
      if (!(state inside {StOp, StIdle, StSelect})) assert (u_ctrl.pipe_valid_q == '0);
      if (state == StIdle && !busy_q) assert (!u_ctrl.pipe_valid_q[0]);
      if (state == StOp && u_ctrl.op_issued_q) assert (op_row == op_rows);
      if (state != StIdle && state != StSelect) assert (u_ctrl.pair_q < 8'd16);
      if (state == StOp && op_stage > 4'd2 && !u_ctrl.op_issued_q) assert (op_row < op_rows);
      if (!(state inside {StOp, StIdle, StSelect})) assert (first_row);
      if (state == StHead) assert (op_stage >= 4'd2 && op_stage <= 4'd5 && u_ctrl.fast_q);

      // units in progress
      if (walking && u_ctrl.fast_q) assert (child_stage >= unit_top || held_q);
      if (walking && held_q && held_node_q) assert (held_stage_q <= child_stage);
      if (held_q && held_node_q) assert (u_ctrl.fast_q);
      if (state == StLeaf) assert (op_stage == 4'd2 && (held_q ? !held_node_q : !u_ctrl.fast_q));
      if (leaf_step) assert (held_q && !held_node_q);
      if (node_step) begin
        assert (held_q && held_node_q && held_stage_q == u_ctrl.node_stage_q
                && held_type_q == u_ctrl.node_type_q);
        assert (u_ctrl.node_stage_q >= 4'd1 && u_ctrl.node_stage_q <= 4'(FlopTop));
      end
      if (state inside {StNodeRank, StSplit}) begin
        assert (u_ctrl.node_type_q != SHM_NODE_R0 && u_ctrl.splits_q != '0);
      end
      assert (in_node_q == (state inside {StNodeRank, StSplit}));

      // the stage written by an operation was claimed at its first row
      if (state == StOp && op_stage > 4'(FirstRam) && !first_row) begin
        for (int p = 0; p < NP; p++) begin
          assert (u_llr.ptr_q[p][op_stage-4'(FirstRam)-1'b1] == 3'(p));
        end
      end

      // the read pipeline follows the sequencer
      for (int i = 0; i < 2; i++) begin
        if (rd_pipe_q[i]) begin
          assert (u_ctrl.pipe_valid_q[i] && stage_pipe_q[i] == op_stage
                  && row_pipe_q[i] == u_ctrl.pipe_row_q[i]);
          if (marked_q && stage_pipe_q[i] == mark_stage_q) assert (holds_pipe_q[i] == bank_holds_q);
        end
      end

      // tracked write
      if (marked_q) begin
        assert (mark_stage_q >= 4'(FirstRam) && mark_stage_q <= 4'(LastRam));
        assert (mark_row_q < 6'(2 * ((1 << (mark_stage_q - 1'b1)) >> PLog)));
        for (int l = 0; l < NP; l++) begin
          if (live[l] && expects_q[l] && !pending_q) begin
            assert (bank_holds_q && u_llr.ptr_q[l][mark_stage_q-4'(FirstRam)] == mark_lane_q);
          end
        end
      end
      if (pending_q) begin
        assert (marked_q);
        assert (state inside {StIdle, StSelect}
                || state == StOp && op_stage == mark_stage_q + 1'b1 && !first_row
                   && (u_ctrl.op_issued_q ? op_rows : op_row)
                      - 6'(u_ctrl.pipe_valid_q[0]) - 6'(u_ctrl.pipe_valid_q[1]) <= mark_row_q);
      end
      if (!marked_q) assert (expects_q == '0 && !pending_q);
    end
  end

endmodule
