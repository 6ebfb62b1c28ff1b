// =============================================================================
// shm_scl.sv
// CRC-aided list decoding engine with two job slots
// =============================================================================

module shm_scl
  import shm_pkg::*;
#(
    parameter shm_cfg_t    CFG    = SHM_CFG_LARGE,
    parameter int unsigned ENGINE = 0
) (
    input  logic                            clk,
    input  logic                            rst_ni,
    input  logic                            job_valid_i,
    output logic                            job_ready_o,
    input  shm_slot_job_t                   job_i,
    input  logic                            cons_valid_i,
    input  shm_cons_wr_t                    cons_i,
    input  logic                            llr_valid_i,
    input  shm_llr_wr_t                     llr_i,
    output logic                            res_valid_o,
    input  logic                            res_ready_i,
    output shm_dec_result_t                 res_o,
    output shm_eng_status_t                 status_o,
    input  logic                            move_valid_i,
    input  logic            [SHM_RINGS-1:0] abort_i,
    output logic            [SHM_RINGS-1:0] busy_o
);

  localparam int unsigned NP = SHM_PATHS;
  localparam int unsigned P = CFG.fg_per_path;
  localparam int unsigned CycMax = (1 << SHM_CYC_W) - 1;
  localparam int unsigned HoldDepth = 2;

  typedef logic [P-1:0][SHM_LLR_W-1:0] row_t;

  // ===========================================================================
  // Slots
  // ===========================================================================

  logic                               accept;
  logic          [SHM_SLOTS-1:0]      release_slot;
  logic          [SHM_SLOTS-1:0]      occupied;
  logic          [SHM_SLOTS-1:0]      slot_ready;
  logic          [SHM_SLOTS-1:0]      llr_err;
  shm_dec_job_t  [SHM_SLOTS-1:0]      slot_job;
  logic                               active_slot_q;
  logic                               older_q;
  logic          [SHM_CRC_W-1:0]      crc_init;
  logic                               role_rd;
  logic          [          4:0]      role_row;
  shm_role_row_t                      role_data;
  logic                               ilv_rd;
  logic          [          3:0]      ilv_row;
  logic          [         15:0][7:0] ilv_data;
  logic                               chan_rd;
  logic          [          5:0]      rd_row;
  logic          [          5:0]      ex_row;
  row_t                               chan_lower;
  row_t                               chan_upper;

  assign job_ready_o = !occupied[job_i.slot];
  assign accept      = job_valid_i && job_ready_o;

  shm_scl_slots #(
      .CFG   (CFG),
      .ENGINE(ENGINE)
  ) u_slots (
      .clk          (clk),
      .rst_ni       (rst_ni),
      .accept_i     (accept),
      .job_i        (job_i),
      .release_i    (release_slot),
      .cons_valid_i (cons_valid_i),
      .cons_i       (cons_i),
      .llr_valid_i  (llr_valid_i),
      .llr_i        (llr_i),
      .occupied_o   (occupied),
      .ready_o      (slot_ready),
      .llr_err_o    (llr_err),
      .job_o        (slot_job),
      .active_slot_i(active_slot_q),
      .crc_init_o   (crc_init),
      .role_rd_i    (role_rd),
      .role_row_i   (role_row),
      .role_row_o   (role_data),
      .ilv_rd_i     (ilv_rd),
      .ilv_row_i    (ilv_row),
      .ilv_row_o    (ilv_data),
      .chan_rd_i    (chan_rd),
      .chan_row_i   (rd_row),
      .ex_row_i     (ex_row),
      .chan_lower_o (chan_lower),
      .chan_upper_o (chan_upper)
  );

  // ===========================================================================
  // Job start
  // ===========================================================================

  logic                         busy;
  logic                         done;
  logic                         early;
  logic                         hold_full;
  logic                         hold_spare;
  logic                         end_room;
  logic                         start_q;
  logic         [SHM_SLOTS-1:0] taken_q;
  logic                         pick;
  logic                         pick_slot;
  logic         [SHM_SLOTS-1:0] aborted;
  logic         [SHM_SLOTS-1:0] eligible;
  logic         [SHM_SLOTS-1:0] kill;
  logic                         stop;
  // the addressing and rate-matching fields are used by the feeders only
  /* verilator lint_off UNUSEDSIGNAL */
  shm_dec_job_t                 job;
  /* verilator lint_on UNUSEDSIGNAL */

  assign job = slot_job[active_slot_q];

  // A slot of an aborted ring is killed once its fills are complete, so that
  // no late row lands in the slot after it is reused. The decoding slot is
  // always complete and stops at once.
  always_comb begin
    for (int s = 0; s < SHM_SLOTS; s++) begin
      aborted[s] = abort_i[slot_job[s].ring];
    end
  end

  assign eligible = slot_ready & ~aborted;
  assign kill     = slot_ready & aborted;
  assign stop     = kill[active_slot_q];

  // A loaded job beside the decode may leave for the other engine. In the
  // last cycle of the decode it is taken for the next start instead, so it
  // never both starts and leaves.
  logic wait_slot;
  logic movable;
  logic moved_q;

  assign wait_slot = !active_slot_q;
  assign movable   = busy && !done && !stop && eligible[wait_slot];

  // The result of the ending decode goes into the buffer in the same cycle,
  // so a start taken beside it needs room for two.
  assign end_room  = stop ? !hold_full : hold_spare;

  // An idle engine takes the older slot first when both are ready. In the
  // last cycle of a decode the waiting slot is taken, unless its LLR read
  // failed, because its error result would meet the decode's own. A stopped
  // decode may leave operations in the pipelines, so the next job waits for
  // the engine to go idle. A job starts only while the result buffer has
  // room for its result.
  always_comb begin
    pick      = 1'b0;
    pick_slot = older_q;
    if (!busy && !start_q && !hold_full) begin
      if (eligible[older_q]) begin
        pick = 1'b1;
      end else if (eligible[!older_q]) begin
        pick      = 1'b1;
        pick_slot = !older_q;
      end
    end else if (done && end_room && eligible[wait_slot] && !llr_err[wait_slot]) begin
      pick      = 1'b1;
      pick_slot = wait_slot;
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      older_q       <= 1'b0;
      active_slot_q <= 1'b0;
      start_q       <= 1'b0;
      taken_q       <= '0;
      moved_q       <= 1'b0;
    end else begin
      start_q <= pick && !llr_err[pick_slot];
      taken_q <= pick ? SHM_SLOTS'(1) << pick_slot : '0;
      moved_q <= move_valid_i;
      if (pick) begin
        active_slot_q <= pick_slot;
      end
      if (accept) begin
        older_q <= occupied[!job_i.slot] ? !job_i.slot : job_i.slot;
      end
    end
  end

  // ===========================================================================
  // Sequencer and feeder
  // ===========================================================================

  logic                                      ram_rd;
  logic      [ SHM_N_LOG_W-1:0]              rd_stage;
  logic                                      claim;
  logic      [ SHM_N_LOG_W-1:0]              claim_stage;
  logic                                      ex_valid;
  logic      [ SHM_N_LOG_W-1:0]              ex_stage;
  logic                                      ex_g;
  logic      [             1:0]              ex_src;
  logic                                      ram_wr;
  logic                                      feed_valid;
  logic                                      feed_node;
  logic      [ SHM_N_LOG_W-1:0]              feed_stage;
  shm_node_e                                 feed_type;
  logic      [             1:0]              feed_info;
  logic      [SHM_ROW_LLRS-1:0]              feed_parity;
  logic      [SHM_ROW_LLRS-1:0][        4:0] feed_parity_r;
  logic      [SHM_ROW_LLRS-1:0]              feed_payload;
  logic      [SHM_ROW_LLRS-1:0][SHM_A_W-1:0] feed_index;
  logic                                      feed_pop;
  logic                                      node_load;
  logic                                      node_rank;
  logic      [ SHM_N_LOG_W-1:0]              node_stage;
  shm_node_e                                 node_type;
  logic                                      node_cand;
  logic                                      node_add;
  logic                                      node_apply;
  logic                                      node_psum;
  logic                                      node_zero;
  logic                                      node_end;
  logic                                      node_all_failed;
  logic      [    SHM_PM_W-1:0]              offset;
  logic      [             7:0]              pair;
  logic                                      leaf;
  logic                                      right_frozen;
  logic                                      add;
  logic                                      psum;
  logic                                      psum_zero;
  logic                                      cand;
  logic                                      right_bit;
  logic                                      sel_valid;
  logic                                      apply;
  logic                                      all_failed;
  logic      [    SHM_PM_W-1:0]              next_offset;
  logic                                      select;
  logic                                      select_done;

  shm_scl_ctrl #(
      .CFG(CFG)
  ) u_ctrl (
      .clk              (clk),
      .rst_ni           (rst_ni),
      .start_i          (start_q),
      .stop_i           (stop),
      .n_log_i          (job.n_log),
      .list_log_i       (job.list_log),
      .fast_dis_i       (job.fast_dis),
      .ee_dis_i         (job.ee_dis),
      .metric_limit_i   (job.metric_limit),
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
      .feed_valid_i     (feed_valid),
      .feed_info_i      (feed_info),
      .feed_node_i      (feed_node),
      .feed_stage_i     (feed_stage),
      .feed_type_i      (feed_type),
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
      .node_all_failed_i(node_all_failed),
      .offset_i         (offset),
      .cand_o           (cand),
      .right_bit_o      (right_bit),
      .sel_valid_i      (sel_valid),
      .apply_o          (apply),
      .all_failed_i     (all_failed),
      .next_offset_i    (next_offset),
      .select_o         (select),
      .select_done_i    (select_done)
  );

  shm_scl_feed #(
      .CFG(CFG)
  ) u_feed (
      .clk       (clk),
      .rst_ni    (rst_ni),
      .start_i   (start_q),
      .n_log_i   (job.n_log),
      .a_i       (job.a),
      .a_pad_i   (job.a_pad),
      .list_log_i(job.list_log),
      .fast_dis_i(job.fast_dis),
      .role_rd_o (role_rd),
      .role_row_o(role_row),
      .role_row_i(role_data),
      .ilv_rd_o  (ilv_rd),
      .ilv_row_o (ilv_row),
      .ilv_row_i (ilv_data),
      .valid_o   (feed_valid),
      .pop_i     (feed_pop),
      .node_o    (feed_node),
      .stage_o   (feed_stage),
      .type_o    (feed_type),
      .info_o    (feed_info),
      .parity_o  (feed_parity),
      .parity_r_o(feed_parity_r),
      .payload_o (feed_payload),
      .index_o   (feed_index)
  );

  // ===========================================================================
  // Datapath
  // ===========================================================================

  row_t [NP-1:0]                                  ram_lower;
  row_t [NP-1:0]                                  ram_upper;
  row_t [NP-1:0]                                  fg_out;
  logic [NP-1:0][             8:0]                leaf_penalty;
  logic [NP-1:0][   SHM_PEN_W-1:0]                penalty;
  logic [NP-1:0][             1:0][SHM_PEN_W-1:0] cand_penalty;
  logic [NP-1:0][             1:0][SHM_PEN_W-1:0] node_cand_penalty;
  logic [NP-1:0][   SHM_PEN_W-1:0]                rate0_penalty;
  logic [NP-1:0][SHM_ROW_LLRS-1:0][SHM_LLR_W-1:0] node_llr;
  logic [NP-1:0][SHM_ROW_LLRS-1:0]                node_x;
  logic [NP-1:0][SHM_ROW_LLRS-1:0]                node_u;
  logic [NP-1:0][   SHM_LLR_W-1:0]                cur_llr;
  logic [NP-1:0][             2:0]                parent;
  logic [NP-1:0]                                  bit_value;
  logic [NP-1:0]                                  next_live;
  logic [NP-1:0][    SHM_PM_W-1:0]                metric;
  logic [NP-1:0]                                  live;

  shm_scl_path #(
      .CFG(CFG)
  ) u_path (
      .clk              (clk),
      .rst_ni           (rst_ni),
      .init_i           (start_q),
      .ex_valid_i       (ex_valid),
      .ex_stage_i       (ex_stage),
      .ex_g_i           (ex_g),
      .ex_row_i         (ex_row),
      .ex_src_i         (ex_src),
      .chan_lower_i     (chan_lower),
      .chan_upper_i     (chan_upper),
      .ram_lower_i      (ram_lower),
      .ram_upper_i      (ram_upper),
      .fg_o             (fg_out),
      .leaf_i           (leaf),
      .leaf_left_info_i (feed_info[0]),
      .leaf_right_info_i(feed_info[1]),
      .leaf_penalty_o   (leaf_penalty),
      .right_frozen_i   (right_frozen),
      .llr_o            (cur_llr),
      .apply_i          (apply),
      .apply_right_i    (right_bit),
      .apply_node_i     (node_apply),
      .parent_i         (parent),
      .bit_i            (bit_value),
      .psum_i           (psum),
      .psum_zero_i      (psum_zero),
      .psum_node_i      (node_psum),
      .node_stage_i     (node_stage),
      .node_x_i         (node_zero ? '0 : node_x),
      .node_llr_o       (node_llr),
      .pair_i           (pair)
  );

  shm_scl_node u_node (
      .clk     (clk),
      .rst_ni  (rst_ni),
      .stage_i (node_stage),
      .type_i  (node_type),
      .llr_i   (node_llr),
      .load_i  (node_load),
      .rank_i  (node_rank),
      .rate0_o (rate0_penalty),
      .cand_o  (node_cand_penalty),
      .apply_i (node_apply),
      .parent_i(parent),
      .bit_i   (bit_value),
      .live_i  (live),
      .x_next_o(node_x),
      .u_o     (node_u)
  );

  // penalties from the node unit or from the leaf LLR
  always_comb begin
    for (int p = 0; p < NP; p++) begin
      logic [SHM_LLR_W-1:0] llr;
      llr = cur_llr[p];
      penalty[p] = node_add ? rate0_penalty[p] : SHM_PEN_W'(leaf_penalty[p]);
      if (node_cand) begin
        cand_penalty[p] = node_cand_penalty[p];
      end else begin
        cand_penalty[p][0] = llr[SHM_LLR_W-1] ? SHM_PEN_W'(8'(-llr)) : '0;
        cand_penalty[p][1] = llr[SHM_LLR_W-1] ? '0 : SHM_PEN_W'(llr);
      end
    end
  end

  shm_scl_llr #(
      .CFG(CFG)
  ) u_llr (
      .clk          (clk),
      .rst_ni       (rst_ni),
      .init_i       (start_q),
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
      .wr_data_i    (fg_out),
      .live_i       (live),
      .apply_i      (apply),
      .parent_i     (parent)
  );

  shm_sort #(
      .CFG(CFG)
  ) u_sort (
      .clk           (clk),
      .rst_ni        (rst_ni),
      .init_i        (start_q),
      .list_log_i    (job.list_log),
      .add_i         (add),
      .penalty_i     (penalty),
      .cand_i        (cand),
      .cand_penalty_i(cand_penalty),
      .sel_valid_o   (sel_valid),
      .apply_i       (apply),
      .parent_o      (parent),
      .bit_o         (bit_value),
      .next_live_o   (next_live),
      .next_offset_o (next_offset),
      .metric_o      (metric),
      .live_o        (live),
      .offset_o      (offset)
  );

  // ===========================================================================
  // CRC and selection
  // ===========================================================================

  logic                 found;
  logic [          2:0] best;
  logic [          1:0] rnti_idx;
  logic [SHM_A_MAX-1:0] payload;

  shm_crc #(
      .CFG(CFG)
  ) u_crc (
      .clk              (clk),
      .rst_ni           (rst_ni),
      .init_i           (start_q),
      .rnti_en_i        (job.rnti_en),
      .rnti_i           (job.rnti),
      .crc_init_i       (crc_init),
      .a_pad_i          (job.a_pad),
      .cand_i           (cand),
      .bit_parity_i     (feed_parity[4'(right_bit)] && !feed_node),
      .bit_r_i          (feed_parity_r[4'(right_bit)]),
      .bit_payload_i    (feed_payload[4'(right_bit)] && !feed_node),
      .bit_index_i      (feed_index[4'(right_bit)]),
      .apply_i          (apply),
      .parent_i         (parent),
      .bit_i            (bit_value),
      .live_i           (next_live),
      .all_failed_o     (all_failed),
      .node_start_i     (node_load),
      .node_parity_i    (feed_parity),
      .node_r_i         (feed_parity_r),
      .node_payload_i   (feed_payload),
      .node_index_i     (feed_index),
      .node_fold_i      (node_end),
      .node_u_i         (node_u),
      .node_all_failed_o(node_all_failed),
      .metric_i         (metric),
      .path_live_i      (live),
      .select_i         (select),
      .stop_i           (stop),
      .select_done_o    (select_done),
      .found_o          (found),
      .best_o           (best),
      .rnti_idx_o       (rnti_idx),
      .payload_o        (payload)
  );

  // ===========================================================================
  // PBCH payload
  // ===========================================================================

  logic                  pbch_ready;
  logic [SHM_PBCH_A-1:0] pbch_payload;

  shm_scl_pbch u_pbch (
      .clk        (clk),
      .rst_ni     (rst_ni),
      .start_i    (start_q && job.pbch),
      .cell_id_i  (job.cell_id),
      .lmax64_i   (job.lmax64),
      .ready_o    (pbch_ready),
      .scrambled_i(payload[SHM_PBCH_A-1:0]),
      .payload_o  (pbch_payload)
  );

  // ===========================================================================
  // Result
  // ===========================================================================

  shm_dec_result_t                 result;
  logic            [SHM_CYC_W-1:0] cycles_q;
  logic            [SHM_CYC_W-1:0] remaining_q;
  logic            [   SHM_PM_W:0] abs_metric;
  logic            [ SHM_PM_W-1:0] best_metric;
  logic            [SHM_A_MAX-1:0] hit_payload;
  logic                            hit;
  logic                            llr_fail;
  logic                            push;
  logic                            handshake;
  logic                            counted;
  logic            [SHM_RINGS-1:0] hold_busy;

  assign abs_metric = {1'b0, offset} + {1'b0, metric[best]};
  assign best_metric = abs_metric[SHM_PM_W] ? '1 : abs_metric[SHM_PM_W-1:0];
  assign hit = found && !early && (job.metric_limit == '0 || best_metric <= job.metric_limit);
  assign llr_fail = pick && llr_err[pick_slot];
  assign push = (done && !stop) || llr_fail;
  assign handshake = res_valid_o && res_ready_i;
  assign counted = handshake && !res_o.aborted;

  assign hit_payload = {
    payload[SHM_A_MAX-1:SHM_PBCH_A], job.pbch ? pbch_payload : payload[SHM_PBCH_A-1:0]
  };

  // a slot whose LLR fetch failed returns at once without decoding
  always_comb begin
    result = '0;
    if (llr_fail) begin
      result.tag    = slot_job[pick_slot].tag;
      result.status = SHM_DEC_LLR_ERR;
    end else begin
      result.tag        = job.tag;
      result.status     = hit ? SHM_DEC_HIT : SHM_DEC_MISS;
      result.early_exit = early;
      result.rnti_idx   = hit ? rnti_idx : 2'd0;
      result.payload    = hit ? hit_payload : '0;
      result.metric     = best_metric;
      result.cycles     = (cycles_q == SHM_CYC_W'(CycMax)) ? cycles_q : cycles_q + 1'b1;
    end
  end

  // the slot is free as soon as its result is in the buffer
  always_comb begin
    release_slot = kill;
    if (move_valid_i) begin
      release_slot[wait_slot] = 1'b1;
    end
    if (done) begin
      release_slot[active_slot_q] = 1'b1;
    end
    if (llr_fail) begin
      release_slot[pick_slot] = 1'b1;
    end
  end

  shm_scl_hold #(
      .DEPTH(HoldDepth)
  ) u_hold (
      .clk        (clk),
      .rst_ni     (rst_ni),
      .push_i     (push),
      .push_ring_i(llr_fail ? slot_job[pick_slot].ring : job.ring),
      .push_data_i(result),
      .full_o     (hold_full),
      .spare_o    (hold_spare),
      .abort_i    (abort_i),
      .out_valid_o(res_valid_o),
      .out_ready_i(res_ready_i),
      .out_data_o (res_o),
      .busy_o     (hold_busy)
  );

  shm_scl_cycles #(
      .CFG(CFG)
  ) u_cycles (
      .clk         (clk),
      .rst_ni      (rst_ni),
      .start_i     (start_q),
      .busy_i      (busy),
      .end_i       (done || stop),
      .n_log_i     (job.n_log),
      .k_i         (job.k),
      .list_log_i  (job.list_log),
      .node_load_i (node_load),
      .node_type_i (node_type),
      .node_stage_i(node_stage),
      .cycles_o    (cycles_q),
      .remaining_o (remaining_q)
  );

  // ===========================================================================
  // Status and ring activity
  // ===========================================================================

  always_comb begin
    busy_o = hold_busy;
    for (int s = 0; s < SHM_SLOTS; s++) begin
      if (occupied[s]) busy_o[slot_job[s].ring] = 1'b1;
    end
  end

  assign status_o.slot_free  = ~occupied;
  assign status_o.active     = busy;
  assign status_o.remaining  = remaining_q;
  assign status_o.movable    = movable;
  assign status_o.wait_slot  = wait_slot;
  assign status_o.taken      = taken_q;
  assign status_o.moved      = moved_q;
  assign status_o.job_done   = counted;
  assign status_o.early_exit = counted && res_o.early_exit;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  active_slot_occupied :
  assert property (@(posedge clk) disable iff (!rst_ni) busy |-> occupied[active_slot_q]);

  single_start :
  assert property (@(posedge clk) disable iff (!rst_ni) start_q |-> !busy && !$past(start_q));

  // a job loaded beside an ending decode is taken in the next cycle
  start_after_end :
  assert property (@(posedge clk) disable iff (!rst_ni)
      done && slot_ready[wait_slot] && !aborted[wait_slot] && !llr_err[wait_slot] && end_room
      |=> start_q && active_slot_q == !$past(active_slot_q));

  taken_decode_begins :
  assert property (@(posedge clk) disable iff (!rst_ni) start_q && !stop |=> busy);

  dispatch_to_free_slot :
  assert property (@(posedge clk) disable iff (!rst_ni) job_valid_i |-> job_ready_o);

  pbch_sequence_ready :
  assert property (@(posedge clk) disable iff (!rst_ni) done && job.pbch |-> pbch_ready);

  for (genvar s = 0; s < SHM_SLOTS; s++) begin : g_kill
    killed_slot_freed :
    assert property (@(posedge clk) disable iff (!rst_ni) kill[s] |=> !occupied[s]);
  end

  stopped_decode_idle :
  assert property (@(posedge clk) disable iff (!rst_ni) stop && busy |=> !busy);

  move_of_movable :
  assert property (@(posedge clk) disable iff (!rst_ni) move_valid_i |-> movable);

  // a job is either taken for a start or moved, never both
  move_not_picked :
  assert property (@(posedge clk) disable iff (!rst_ni) move_valid_i |-> !pick);

  no_move_at_end :
  assert property (@(posedge clk) disable iff (!rst_ni) done |-> !movable);

  // a job that left is never started here
  moved_not_started :
  assert property (@(posedge clk) disable iff (!rst_ni) move_valid_i |=> !occupied[$past(
      wait_slot
  )] && !start_q);

  no_hit_after_early_exit :
  assert property (@(posedge clk) disable iff (!rst_ni)
      push && !llr_fail && early |-> result.status != SHM_DEC_HIT);
`endif

endmodule
