// =============================================================================
// shm_search.sv
// Search sets and PBCH jobs, dispatch and in-order results
// =============================================================================

module shm_search
  import shm_pkg::*;
#(
    parameter shm_cfg_t CFG = SHM_CFG_LARGE
) (
    input  logic                                 clk,
    input  logic                                 rst_ni,
    input  logic                                 set_valid_i,
    output logic                                 set_ready_o,
    input  shm_set_desc_t                        set_i,
    output logic                                 cpl_valid_o,
    input  logic                                 cpl_ready_i,
    output shm_cpl_req_t                         cpl_o,
    output logic                                 cand_rd_req_valid_o,
    input  logic                                 cand_rd_req_ready_i,
    output shm_dma_rd_req_t                      cand_rd_req_o,
    input  logic                                 cand_rd_rsp_valid_i,
    input  shm_dma_rd_rsp_t                      cand_rd_rsp_i,
    output logic                                 hit_wr_req_valid_o,
    input  logic                                 hit_wr_req_ready_i,
    output shm_dma_wr_req_t                      hit_wr_req_o,
    output logic                                 hit_wr_dat_valid_o,
    input  logic                                 hit_wr_dat_ready_i,
    output shm_dma_wr_dat_t                      hit_wr_dat_o,
    input  logic                                 hit_wr_rsp_valid_i,
    input  shm_dma_wr_rsp_t                      hit_wr_rsp_i,
    input  logic                                 pbch_valid_i,
    output logic                                 pbch_ready_o,
    input  shm_pbch_desc_t                       pbch_i,
    input  logic            [SHM_RINGS-1:0][1:0] ring_prio_i,
    output logic                                 pbch_wr_req_valid_o,
    input  logic                                 pbch_wr_req_ready_i,
    output shm_dma_wr_req_t                      pbch_wr_req_o,
    output logic                                 pbch_wr_dat_valid_o,
    input  logic                                 pbch_wr_dat_ready_i,
    output shm_dma_wr_dat_t                      pbch_wr_dat_o,
    input  logic                                 pbch_wr_rsp_valid_i,
    input  shm_dma_wr_rsp_t                      pbch_wr_rsp_i,
    input  logic            [SHM_RINGS-1:0]      abort_i,
    output logic            [SHM_RINGS-1:0]      busy_o,
    output logic                                 job_valid_o        [CFG.num_engines],
    input  logic                                 job_ready_i        [CFG.num_engines],
    output shm_slot_job_t                        job_o              [CFG.num_engines],
    output logic                                 look_valid_o,
    input  logic                                 look_ready_i,
    output shm_cons_key_t                        look_key_o,
    output logic            [SHM_RING_W-1:0]     look_ring_o,
    input  logic            [SHM_ENTRY_W-1:0]    look_entry_i,
    output logic            [3:0]                unref_valid_o,
    output logic            [3:0][SHM_ENTRY_W-1:0] unref_entry_o,
    output logic                                 fill_valid_o,
    input  logic                                 fill_ready_i,
    output shm_store_fill_t                      fill_o,
    input  logic                                 fill_done_i,
    output logic                                 rrec_req_valid_o,
    input  logic                                 rrec_req_ready_i,
    output shm_rrec_req_t                        rrec_req_o,
    output logic                                 rrec_bind_valid_o,
    input  logic                                 rrec_bind_ready_i,
    output shm_rrec_bind_t                       rrec_bind_o,
    output logic                                 rrec_move_valid_o,
    output shm_rrec_move_t                       rrec_move_o,
    output logic                                 eng_move_o         [CFG.num_engines],
    input  logic                                 res_valid_i        [CFG.num_engines],
    output logic                                 res_ready_o        [CFG.num_engines],
    input  shm_dec_result_t                      res_i              [CFG.num_engines],
    input  shm_eng_status_t                      eng_status_i       [CFG.num_engines]
);

  localparam int unsigned Ctxs = 2;

  // ===========================================================================
  // Set contexts
  // ===========================================================================

  logic                 ctx_valid_q     [Ctxs];
  shm_set_desc_t        desc_q          [Ctxs];
  logic                 alloc_ptr_q;
  logic                 head_ptr_q;

  logic          [ 1:0] cand_err_q;
  logic          [ 1:0] expanded_q;
  logic          [ 1:0] stop_q;
  logic          [ 1:0] failed_q;
  logic          [ 1:0] write_err_q;
  logic          [ 1:0] overflow_q;
  logic          [ 1:0] room_q;
  logic          [ 5:0] fail_cand_q     [Ctxs];
  logic          [ 8:0] fail_skip_q     [Ctxs];
  logic          [ 8:0] skipped_q       [Ctxs];
  logic          [15:0] hits_q          [Ctxs];
  logic          [ 8:0] writes_q        [Ctxs];
  logic          [SHM_WIN_W:0] jobs_q   [Ctxs];

  logic                 start;

  // events from the sub-units
  logic                 err_valid;
  logic                 err_ctx;
  logic                 skip_valid;
  logic                 skip_ctx;
  logic                 done_valid;
  logic                 done_ctx;
  logic                 alloc_valid;
  logic                 alloc_ctx;
  logic                 stop_valid;
  logic                 stop_ctx;
  logic                 retire_valid;
  logic                 retire_ctx;
  logic                 fail_valid;
  logic                 fail_ctx;
  logic          [ 5:0] fail_cand;
  logic          [ 8:0] fail_skipped;
  logic                 hit_valid;
  logic                 hit_ctx;
  logic                 overflow_valid;
  logic                 overflow_ctx;
  logic                 wr_rsp_ctx;
  logic                 cpl_take;
  logic                 cpl_take_search;

  logic                 alive_q;

  // no set is taken before the first clock edge after reset
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      alive_q <= 1'b0;
    end else begin
      alive_q <= 1'b1;
    end
  end

  logic abort_search;

  assign abort_search = abort_i[SHM_RING_SEARCH];
  assign set_ready_o  = alive_q && !ctx_valid_q[alloc_ptr_q] && !abort_search;
  assign start        = set_valid_i && set_ready_o;
  assign wr_rsp_ctx   = hit_wr_rsp_i.tag[0];

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_ptr_q <= 1'b0;
      head_ptr_q  <= 1'b0;
    end else if (abort_search) begin
      alloc_ptr_q <= 1'b0;
      head_ptr_q  <= 1'b0;
    end else begin
      if (start) begin
        alloc_ptr_q <= !alloc_ptr_q;
      end
      if (cpl_take_search) begin
        head_ptr_q <= !head_ptr_q;
      end
    end
  end

  for (genvar c = 0; c < Ctxs; c++) begin : g_ctx
    logic mine_start;
    logic mine_alloc;
    logic mine_retire;
    logic mine_hit;
    logic mine_rsp;

    assign mine_start  = start && (alloc_ptr_q == c[0]);
    assign mine_alloc  = alloc_valid && (alloc_ctx == c[0]);
    assign mine_retire = retire_valid && (retire_ctx == c[0]);
    assign mine_hit    = hit_valid && (hit_ctx == c[0]);
    assign mine_rsp    = hit_wr_rsp_valid_i && (wr_rsp_ctx == c[0]);

    always_ff @(posedge clk or negedge rst_ni) begin
      if (!rst_ni) begin
        ctx_valid_q[c] <= 1'b0;
        cand_err_q[c]  <= 1'b0;
        expanded_q[c]  <= 1'b0;
        stop_q[c]      <= 1'b0;
        failed_q[c]    <= 1'b0;
        write_err_q[c] <= 1'b0;
        overflow_q[c]  <= 1'b0;
        room_q[c]      <= 1'b0;
        fail_cand_q[c] <= '0;
        fail_skip_q[c] <= '0;
        skipped_q[c]   <= '0;
        hits_q[c]      <= '0;
        writes_q[c]    <= '0;
        jobs_q[c]      <= '0;
      end else if (abort_search) begin
        ctx_valid_q[c] <= 1'b0;
        writes_q[c]    <= '0;
        jobs_q[c]      <= '0;
      end else if (mine_start) begin
        ctx_valid_q[c] <= 1'b1;
        cand_err_q[c]  <= 1'b0;
        expanded_q[c]  <= 1'b0;
        stop_q[c]      <= 1'b0;
        failed_q[c]    <= 1'b0;
        write_err_q[c] <= 1'b0;
        overflow_q[c]  <= 1'b0;
        room_q[c]      <= set_i.hit_cap != '0;
        fail_cand_q[c] <= '0;
        fail_skip_q[c] <= '0;
        skipped_q[c]   <= '0;
        hits_q[c]      <= '0;
        writes_q[c]    <= '0;
        jobs_q[c]      <= '0;
      end else begin
        if (cpl_take_search && (head_ptr_q == c[0])) begin
          ctx_valid_q[c] <= 1'b0;
        end
        if (err_valid && (err_ctx == c[0])) begin
          cand_err_q[c] <= 1'b1;
        end
        if (done_valid && (done_ctx == c[0])) begin
          expanded_q[c] <= 1'b1;
        end
        if (stop_valid && (stop_ctx == c[0])) begin
          stop_q[c] <= 1'b1;
        end
        if (fail_valid && (fail_ctx == c[0])) begin
          failed_q[c]    <= 1'b1;
          fail_cand_q[c] <= fail_cand;
          fail_skip_q[c] <= fail_skipped;
        end
        if (mine_rsp && hit_wr_rsp_i.err) begin
          write_err_q[c] <= 1'b1;
        end
        if (overflow_valid && (overflow_ctx == c[0])) begin
          overflow_q[c] <= 1'b1;
        end
        if (skip_valid && (skip_ctx == c[0])) begin
          skipped_q[c] <= skipped_q[c] + 9'd1;
        end
        // the room flag keeps the capacity compare off the retire path
        if (mine_hit) begin
          hits_q[c] <= hits_q[c] + 16'd1;
          room_q[c] <= (hits_q[c] + 16'd1) < desc_q[c].hit_cap;
        end
        writes_q[c] <= writes_q[c] + 9'(mine_hit) - 9'(mine_rsp);
        jobs_q[c]   <= jobs_q[c] + (SHM_WIN_W + 1)'(mine_alloc) - (SHM_WIN_W + 1)'(mine_retire);
      end
    end

    always_ff @(posedge clk) begin
      if (mine_start) begin
        desc_q[c] <= set_i;
      end
    end
  end

  // ===========================================================================
  // Candidate fetch
  // ===========================================================================

  logic                     cand_valid;
  logic                     cand_ready;
  logic                     cand_ctx;
  logic [              5:0] cand_idx;
  logic                     cand_last;
  logic                     cand_drop;
  logic [   SHM_ADDR_W-1:0] cand_addr;
  logic [      SHM_E_W-1:0] cand_e;
  logic [SHM_DCI_SIZES-1:0] cand_mask;

  logic                     fetch_busy;

  shm_search_fetch #(
      .CFG(CFG)
  ) u_fetch (
      .clk                (clk),
      .rst_ni             (rst_ni),
      .abort_i            (abort_search),
      .busy_o             (fetch_busy),
      .start_valid_i      (start),
      .start_ctx_i        (alloc_ptr_q),
      .start_addr_i       (set_i.cand_addr),
      .start_count_i      (set_i.cand_count),
      .cand_rd_req_valid_o(cand_rd_req_valid_o),
      .cand_rd_req_ready_i(cand_rd_req_ready_i),
      .cand_rd_req_o      (cand_rd_req_o),
      .cand_rd_rsp_valid_i(cand_rd_rsp_valid_i),
      .cand_rd_rsp_i      (cand_rd_rsp_i),
      .err_valid_o        (err_valid),
      .err_ctx_o          (err_ctx),
      .cand_valid_o       (cand_valid),
      .cand_ready_i       (cand_ready),
      .cand_ctx_o         (cand_ctx),
      .cand_idx_o         (cand_idx),
      .cand_last_o        (cand_last),
      .cand_drop_o        (cand_drop),
      .cand_addr_o        (cand_addr),
      .cand_e_o           (cand_e),
      .cand_mask_o        (cand_mask)
  );

  // ===========================================================================
  // Expansion
  // ===========================================================================

  logic                         alloc_ready;
  logic         [SHM_WIN_W-1:0] alloc_tag;
  logic         [          5:0] alloc_cand;
  logic         [          1:0] alloc_size;
  logic         [  SHM_A_W-1:0] alloc_a;
  logic         [          8:0] alloc_skipped;
  logic                         queue_valid;
  logic                         queue_ready;
  shm_dec_job_t                 queue_job;
  logic                         queue_ctx;
  logic                         expand_busy;
  logic                         win_alloc_ready;

  shm_search_expand #(
      .CFG(CFG)
  ) u_expand (
      .clk            (clk),
      .rst_ni         (rst_ni),
      .abort_i        (abort_search),
      .busy_o         (expand_busy),
      .cand_valid_i   (cand_valid),
      .cand_ready_o   (cand_ready),
      .cand_ctx_i     (cand_ctx),
      .cand_idx_i     (cand_idx),
      .cand_last_i    (cand_last),
      .cand_drop_i    (cand_drop),
      .cand_addr_i    (cand_addr),
      .cand_e_i       (cand_e),
      .cand_mask_i    (cand_mask),
      .desc_i         (desc_q),
      .stop_i         (stop_q),
      .skipped_i      (skipped_q),
      .skip_valid_o   (skip_valid),
      .skip_ctx_o     (skip_ctx),
      .done_valid_o   (done_valid),
      .done_ctx_o     (done_ctx),
      .alloc_ready_i  (alloc_ready),
      .alloc_tag_i    (alloc_tag),
      .alloc_valid_o  (alloc_valid),
      .alloc_ctx_o    (alloc_ctx),
      .alloc_cand_o   (alloc_cand),
      .alloc_size_o   (alloc_size),
      .alloc_a_o      (alloc_a),
      .alloc_skipped_o(alloc_skipped),
      .job_valid_o    (queue_valid),
      .job_ready_i    (queue_ready),
      .job_o          (queue_job),
      .job_ctx_o      (queue_ctx)
  );

  // ===========================================================================
  // PBCH jobs
  // ===========================================================================

  logic                             pbch_alloc;
  logic                             pbch_alloc_ready;
  logic                             pbch_job_valid;
  logic                             pbch_job_ready;
  shm_dec_job_t                     pbch_job;
  logic                             pbch_retire_ready;
  logic                             pbch_retire_valid;
  shm_dec_status_e                  pbch_retire_status;
  logic                             pbch_retire_early;
  logic            [SHM_PBCH_A-1:0] pbch_load_bits;
  logic            [  SHM_PM_W-1:0] pbch_load_metric;
  logic                             pbch_cpl_valid;
  logic                             pbch_cpl_ready;
  shm_cpl_req_t                     pbch_cpl;
  logic                             pbch_busy;
  logic                             pbch_intake_ready;

  // A PBCH job takes the window ahead of the expansion. At most four are
  // open, so the search sets cannot be starved.
  assign pbch_alloc_ready = win_alloc_ready && !abort_i[SHM_RING_PBCH];
  assign alloc_ready      = win_alloc_ready && !abort_search && !pbch_alloc;
  assign pbch_ready_o     = alive_q && pbch_intake_ready;

  shm_search_pbch u_pbch (
      .clk            (clk),
      .rst_ni         (rst_ni),
      .abort_i        (abort_i[SHM_RING_PBCH]),
      .busy_o         (pbch_busy),
      .pbch_valid_i   (pbch_valid_i && alive_q),
      .pbch_ready_o   (pbch_intake_ready),
      .pbch_i         (pbch_i),
      .alloc_ready_i  (pbch_alloc_ready),
      .alloc_tag_i    (alloc_tag),
      .alloc_valid_o  (pbch_alloc),
      .job_valid_o    (pbch_job_valid),
      .job_ready_i    (pbch_job_ready),
      .job_o          (pbch_job),
      .retire_ready_o (pbch_retire_ready),
      .retire_valid_i (pbch_retire_valid),
      .retire_status_i(pbch_retire_status),
      .retire_early_i (pbch_retire_early),
      .load_bits_i    (pbch_load_bits),
      .load_metric_i  (pbch_load_metric),
      .wr_req_valid_o (pbch_wr_req_valid_o),
      .wr_req_ready_i (pbch_wr_req_ready_i),
      .wr_req_o       (pbch_wr_req_o),
      .wr_dat_valid_o (pbch_wr_dat_valid_o),
      .wr_dat_ready_i (pbch_wr_dat_ready_i),
      .wr_dat_o       (pbch_wr_dat_o),
      .wr_rsp_valid_i (pbch_wr_rsp_valid_i),
      .wr_rsp_i       (pbch_wr_rsp_i),
      .cpl_valid_o    (pbch_cpl_valid),
      .cpl_ready_i    (pbch_cpl_ready),
      .cpl_o          (pbch_cpl)
  );

  // ===========================================================================
  // Jobs waiting for dispatch
  // ===========================================================================

  logic                         flush_valid;
  logic         [SHM_WIN_W-1:0] flush_tag;
  logic                         pick_valid;
  logic                         pick_take;
  shm_dec_job_t                 pick_job;
  logic                         pool_busy;
  logic         [SHM_WIN_W-1:0] release_tag;

  shm_search_pool #(
      .CFG(CFG)
  ) u_pool (
      .clk          (clk),
      .rst_ni       (rst_ni),
      .abort_i      (abort_search),
      .busy_o       (pool_busy),
      .in_valid_i   (queue_valid),
      .in_ready_o   (queue_ready),
      .in_job_i     (queue_job),
      .in_ctx_i     (queue_ctx),
      .tail_i       (alloc_tag),
      .stop_i       (stop_q),
      .failed_i     (failed_q),
      .stop_valid_i (stop_valid),
      .stop_ctx_i   (stop_ctx),
      .stop_tag_i   (release_tag),
      .flush_valid_o(flush_valid),
      .flush_tag_o  (flush_tag),
      .pick_valid_o (pick_valid),
      .pick_take_i  (pick_take),
      .pick_job_o   (pick_job)
  );

  // ===========================================================================
  // Dispatch
  // ===========================================================================

  logic                 launch_valid;
  logic [SHM_WIN_W-1:0] launch_tag;
  logic [          1:0] feed_busy;
  logic [          1:0] dispatch_busy;
  logic                 release_valid;
  logic [SHM_ENG_W-1:0] release_engine;
  logic                 unhold_valid;
  logic [SHM_WIN_W-1:0] unhold_tag;

  shm_search_dispatch #(
      .CFG(CFG)
  ) u_dispatch (
      .clk              (clk),
      .rst_ni           (rst_ni),
      .pick_valid_i     (pick_valid),
      .pick_take_o      (pick_take),
      .pick_job_i       (pick_job),
      .pbch_valid_i     (pbch_job_valid),
      .pbch_ready_o     (pbch_job_ready),
      .pbch_job_i       (pbch_job),
      .ring_prio_i      (ring_prio_i),
      .abort_i          (abort_i),
      .launch_valid_o   (launch_valid),
      .launch_tag_o     (launch_tag),
      .release_valid_i  (release_valid),
      .release_engine_i (release_engine),
      .release_tag_i    (release_tag),
      .unhold_valid_o   (unhold_valid),
      .unhold_tag_o     (unhold_tag),
      .job_valid_o      (job_valid_o),
      .job_ready_i      (job_ready_i),
      .job_o            (job_o),
      .eng_status_i     (eng_status_i),
      .look_valid_o     (look_valid_o),
      .look_ready_i     (look_ready_i),
      .look_key_o       (look_key_o),
      .look_ring_o      (look_ring_o),
      .look_entry_i     (look_entry_i),
      .unref_valid_o    (unref_valid_o),
      .unref_entry_o    (unref_entry_o),
      .fill_valid_o     (fill_valid_o),
      .fill_ready_i     (fill_ready_i),
      .fill_o           (fill_o),
      .fill_done_i      (fill_done_i),
      .rrec_req_valid_o (rrec_req_valid_o),
      .rrec_req_ready_i (rrec_req_ready_i),
      .rrec_req_o       (rrec_req_o),
      .rrec_bind_valid_o(rrec_bind_valid_o),
      .rrec_bind_ready_i(rrec_bind_ready_i),
      .rrec_bind_o      (rrec_bind_o),
      .rrec_move_valid_o(rrec_move_valid_o),
      .rrec_move_o      (rrec_move_o),
      .eng_move_o       (eng_move_o),
      .busy_o           (feed_busy)
  );

  // jobs in the pool count as queued on the search ring
  assign dispatch_busy = feed_busy | {1'b0, pool_busy};

  // ===========================================================================
  // Reorder window and hit records
  // ===========================================================================

  logic [1:0] window_busy;
  logic       hit_commit;

  shm_search_window #(
      .CFG(CFG)
  ) u_window (
      .clk                 (clk),
      .rst_ni              (rst_ni),
      .abort_i             (abort_i),
      .busy_o              (window_busy),
      .start_valid_i       (start),
      .start_ctx_i         (alloc_ptr_q),
      .alloc_valid_i       (alloc_valid || pbch_alloc),
      .alloc_ready_o       (win_alloc_ready),
      .alloc_tag_o         (alloc_tag),
      .alloc_pbch_i        (pbch_alloc),
      .alloc_ctx_i         (alloc_ctx),
      .alloc_cand_i        (alloc_cand),
      .alloc_size_i        (alloc_size),
      .alloc_a_i           (alloc_a),
      .alloc_skipped_i     (alloc_skipped),
      .launch_valid_i      (launch_valid),
      .launch_tag_i        (launch_tag),
      .flush_valid_i       (flush_valid),
      .flush_tag_i         (flush_tag),
      .unhold_valid_i      (unhold_valid),
      .unhold_tag_i        (unhold_tag),
      .release_valid_o     (release_valid),
      .release_engine_o    (release_engine),
      .release_tag_o       (release_tag),
      .res_valid_i         (res_valid_i),
      .res_ready_o         (res_ready_o),
      .res_i               (res_i),
      .desc_i              (desc_q),
      .failed_i            (failed_q),
      .hits_i              (hits_q),
      .room_i              (room_q),
      .stop_valid_o        (stop_valid),
      .stop_ctx_o          (stop_ctx),
      .retire_valid_o      (retire_valid),
      .retire_ctx_o        (retire_ctx),
      .fail_valid_o        (fail_valid),
      .fail_ctx_o          (fail_ctx),
      .fail_cand_o         (fail_cand),
      .fail_skipped_o      (fail_skipped),
      .hit_valid_o         (hit_valid),
      .hit_ctx_o           (hit_ctx),
      .overflow_valid_o    (overflow_valid),
      .overflow_ctx_o      (overflow_ctx),
      .hit_wr_req_valid_o  (hit_wr_req_valid_o),
      .hit_wr_req_ready_i  (hit_wr_req_ready_i),
      .hit_wr_req_o        (hit_wr_req_o),
      .hit_wr_dat_valid_o  (hit_wr_dat_valid_o),
      .hit_wr_dat_ready_i  (hit_wr_dat_ready_i),
      .hit_wr_dat_o        (hit_wr_dat_o),
      .hit_commit_o        (hit_commit),
      .pbch_retire_ready_i (pbch_retire_ready),
      .pbch_retire_valid_o (pbch_retire_valid),
      .pbch_retire_status_o(pbch_retire_status),
      .pbch_retire_early_o (pbch_retire_early),
      .pbch_load_bits_o    (pbch_load_bits),
      .pbch_load_metric_o  (pbch_load_metric)
  );

  // ===========================================================================
  // Completion
  // ===========================================================================

  logic         cpl_valid_q;
  logic         cpl_pbch_q;
  logic         cpl_turn_q;
  shm_cpl_req_t cpl_q;
  logic         head_ready;
  logic         search_ready;
  logic         load_search;
  logic         load_pbch;
  shm_cpl_req_t cpl_next;

  assign head_ready = ctx_valid_q[head_ptr_q] && expanded_q[head_ptr_q]
      && (jobs_q[head_ptr_q] == '0) && (writes_q[head_ptr_q] == '0);
  assign cpl_take = cpl_valid_q && cpl_ready_i;
  assign cpl_take_search = cpl_take && !cpl_pbch_q;

  always_comb begin
    cpl_next          = '0;
    cpl_next.job      = desc_q[head_ptr_q].job;
    cpl_next.count    = hits_q[head_ptr_q];
    cpl_next.skipped  = 16'(skipped_q[head_ptr_q]);
    cpl_next.fail_idx = 8'hFF;
    if (cand_err_q[head_ptr_q]) begin
      cpl_next.status  = SHM_ST_READ_ERR;
      cpl_next.count   = '0;
      cpl_next.skipped = '0;
    end else if (failed_q[head_ptr_q]) begin
      cpl_next.status   = SHM_ST_READ_ERR;
      cpl_next.skipped  = 16'(fail_skip_q[head_ptr_q]);
      cpl_next.fail_idx = 8'(fail_cand_q[head_ptr_q]);
    end else if (write_err_q[head_ptr_q]) begin
      cpl_next.status = SHM_ST_WRITE_ERR;
    end else if (overflow_q[head_ptr_q]) begin
      cpl_next.status = SHM_ST_OVERFLOW;
    end else begin
      cpl_next.status = SHM_ST_OK;
    end
  end

  // The search context stays valid until the handshake, so its record is
  // loaded once. A PBCH record leaves its queue when loaded. The two sources
  // take turns when both are ready.
  assign search_ready   = head_ready && !abort_search;
  assign load_pbch      = !cpl_valid_q && pbch_cpl_valid && (!search_ready || cpl_turn_q);
  assign load_search    = !cpl_valid_q && search_ready && !load_pbch;
  assign pbch_cpl_ready = load_pbch;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      cpl_valid_q <= 1'b0;
      cpl_pbch_q  <= 1'b0;
      cpl_turn_q  <= 1'b0;
    end else if (cpl_take) begin
      cpl_valid_q <= 1'b0;
    end else if (load_search || load_pbch) begin
      cpl_valid_q <= 1'b1;
      cpl_pbch_q  <= load_pbch;
      cpl_turn_q  <= load_search;
    end
  end

  always_ff @(posedge clk) begin
    if (load_search) begin
      cpl_q <= cpl_next;
    end else if (load_pbch) begin
      cpl_q <= pbch_cpl;
    end
  end

  assign cpl_valid_o = cpl_valid_q;
  assign cpl_o       = cpl_q;

  // ===========================================================================
  // Ring occupancy
  // ===========================================================================

  localparam int unsigned WritesW = 9;

  logic [WritesW-1:0] hit_writes_q;

  // hit writes offered to the DMA and not yet answered, kept apart from the
  // set contexts because an abort clears those
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      hit_writes_q <= '0;
    end else begin
      hit_writes_q <= hit_writes_q + WritesW'(hit_commit) - WritesW'(hit_wr_rsp_valid_i);
    end
  end

  always_comb begin
    busy_o = '0;
    busy_o[SHM_RING_SEARCH] = ctx_valid_q[0] || ctx_valid_q[1] || (hit_writes_q != '0)
        || fetch_busy || expand_busy || dispatch_busy[SHM_RING_SEARCH]
        || window_busy[SHM_RING_SEARCH] || (cpl_valid_q && !cpl_pbch_q);
    busy_o[SHM_RING_PBCH] = pbch_busy || dispatch_busy[SHM_RING_PBCH]
        || window_busy[SHM_RING_PBCH] || (cpl_valid_q && cpl_pbch_q);
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  cpl_stable :
  assert property (@(posedge clk) disable iff (!rst_ni)
      cpl_valid_o && !cpl_ready_i |=> cpl_valid_o && $stable(
      cpl_o
  ));

  engines_fit :
  assert property (@(posedge clk) CFG.num_engines >= 1 && CFG.num_engines <= SHM_MAX_ENGINES);

  jobs_bound :
  assert property (@(posedge clk) disable iff (!rst_ni)
      jobs_q[0] + jobs_q[1] <= (SHM_WIN_W + 1)'(CFG.reorder_depth));

  writes_balanced :
  assert property (@(posedge clk) disable iff (!rst_ni)
      hit_wr_rsp_valid_i |-> (hit_writes_q != '0)
      && (abort_search || (ctx_valid_q[wr_rsp_ctx] && (writes_q[wr_rsp_ctx] != '0))));

  set_counted :
  assert property (@(posedge clk) disable iff (!rst_ni)
      set_valid_i |-> (set_i.cand_count != '0) && (set_i.cand_count <= 7'(SHM_CANDS_MAX)));

  cpl_in_order :
  assert property (@(posedge clk) disable iff (!rst_ni)
      cpl_valid_o && !cpl_pbch_q && !abort_search |-> ctx_valid_q[head_ptr_q]
      && expanded_q[head_ptr_q]);

  pbch_cpl_ring :
  assert property (@(posedge clk) disable iff (!rst_ni)
      cpl_valid_o && cpl_pbch_q |-> cpl_o.skipped == '0 && cpl_o.fail_idx == 8'hFF);

  no_set_in_abort :
  assert property (@(posedge clk) disable iff (!rst_ni) abort_search |-> !start);

  idle_rings :
  assert property (@(posedge clk) disable iff (!rst_ni)
      busy_o[SHM_RING_UCI] == 1'b0 && busy_o[SHM_RING_MAINT] == 1'b0);
`endif

endmodule
