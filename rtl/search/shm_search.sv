// =============================================================================
// shm_search.sv
// Search-set expansion, dispatch and in-order hit return
// =============================================================================

module shm_search
  import shm_pkg::*;
#(
    parameter shm_cfg_t CFG = SHM_CFG_LARGE
) (
    input  logic            clk,
    input  logic            rst_ni,
    input  logic            set_valid_i,
    output logic            set_ready_o,
    input  shm_set_desc_t   set_i,
    output logic            cpl_valid_o,
    input  logic            cpl_ready_i,
    output shm_cpl_req_t    cpl_o,
    output logic            cand_rd_req_valid_o,
    input  logic            cand_rd_req_ready_i,
    output shm_dma_rd_req_t cand_rd_req_o,
    input  logic            cand_rd_rsp_valid_i,
    input  shm_dma_rd_rsp_t cand_rd_rsp_i,
    output logic            hit_wr_req_valid_o,
    input  logic            hit_wr_req_ready_i,
    output shm_dma_wr_req_t hit_wr_req_o,
    output logic            hit_wr_dat_valid_o,
    input  logic            hit_wr_dat_ready_i,
    output shm_dma_wr_dat_t hit_wr_dat_o,
    input  logic            hit_wr_rsp_valid_i,
    input  shm_dma_wr_rsp_t hit_wr_rsp_i,
    output logic            job_valid_o        [CFG.num_engines],
    input  logic            job_ready_i        [CFG.num_engines],
    output shm_slot_job_t   job_o              [CFG.num_engines],
    output logic            cons_req_valid_o,
    input  logic            cons_req_ready_i,
    output shm_cons_req_t   cons_req_o,
    output logic            rrec_req_valid_o,
    input  logic            rrec_req_ready_i,
    output shm_rrec_req_t   rrec_req_o,
    input  logic            res_valid_i        [CFG.num_engines],
    output logic            res_ready_o        [CFG.num_engines],
    input  shm_dec_result_t res_i              [CFG.num_engines],
    input  shm_eng_status_t eng_status_i       [CFG.num_engines]
);

  localparam int unsigned Ctxs = 2;

  // ===========================================================================
  // Set contexts
  // ===========================================================================

  logic                 ctx_valid_q    [Ctxs];
  shm_set_desc_t        desc_q         [Ctxs];
  logic                 alloc_ptr_q;
  logic                 head_ptr_q;

  logic          [ 1:0] cand_err_q;
  logic          [ 1:0] expanded_q;
  logic          [ 1:0] stop_q;
  logic          [ 1:0] failed_q;
  logic          [ 1:0] write_err_q;
  logic          [ 1:0] overflow_q;
  logic          [ 1:0] room_q;
  logic          [ 5:0] fail_cand_q    [Ctxs];
  logic          [ 8:0] fail_skip_q    [Ctxs];
  logic          [ 8:0] skipped_q      [Ctxs];
  logic          [15:0] hits_q         [Ctxs];
  logic          [ 8:0] writes_q       [Ctxs];
  logic          [ 4:0] jobs_q         [Ctxs];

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

  logic                 alive_q;

  // no set is taken before the first clock edge after reset
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      alive_q <= 1'b0;
    end else begin
      alive_q <= 1'b1;
    end
  end

  assign set_ready_o = alive_q && !ctx_valid_q[alloc_ptr_q];
  assign start       = set_valid_i && set_ready_o;
  assign wr_rsp_ctx  = hit_wr_rsp_i.tag[0];

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_ptr_q <= 1'b0;
      head_ptr_q  <= 1'b0;
    end else begin
      if (start) begin
        alloc_ptr_q <= !alloc_ptr_q;
      end
      if (cpl_take) begin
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
        if (cpl_take && (head_ptr_q == c[0])) begin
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
        jobs_q[c]   <= jobs_q[c] + 5'(mine_alloc) - 5'(mine_retire);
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

  shm_search_fetch #(
      .CFG(CFG)
  ) u_fetch (
      .clk                (clk),
      .rst_ni             (rst_ni),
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

  shm_search_expand #(
      .CFG(CFG)
  ) u_expand (
      .clk            (clk),
      .rst_ni         (rst_ni),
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
  // Dispatch
  // ===========================================================================

  logic                 flush_valid;
  logic [SHM_WIN_W-1:0] flush_tag;
  logic                 sent_valid;
  logic [SHM_WIN_W-1:0] sent_tag;
  logic                 release_valid;
  logic [SHM_ENG_W-1:0] release_engine;
  logic [SHM_WIN_W-1:0] release_tag;

  shm_search_dispatch #(
      .CFG(CFG)
  ) u_dispatch (
      .clk             (clk),
      .rst_ni          (rst_ni),
      .in_valid_i      (queue_valid),
      .in_ready_o      (queue_ready),
      .in_job_i        (queue_job),
      .in_ctx_i        (queue_ctx),
      .stop_i          (stop_q),
      .flush_valid_o   (flush_valid),
      .flush_tag_o     (flush_tag),
      .sent_valid_o    (sent_valid),
      .sent_tag_o      (sent_tag),
      .release_valid_i (release_valid),
      .release_engine_i(release_engine),
      .release_tag_i   (release_tag),
      .job_valid_o     (job_valid_o),
      .job_ready_i     (job_ready_i),
      .job_o           (job_o),
      .eng_status_i    (eng_status_i),
      .cons_req_valid_o(cons_req_valid_o),
      .cons_req_ready_i(cons_req_ready_i),
      .cons_req_o      (cons_req_o),
      .rrec_req_valid_o(rrec_req_valid_o),
      .rrec_req_ready_i(rrec_req_ready_i),
      .rrec_req_o      (rrec_req_o)
  );

  // ===========================================================================
  // Reorder window and hit records
  // ===========================================================================

  shm_search_window #(
      .CFG(CFG)
  ) u_window (
      .clk               (clk),
      .rst_ni            (rst_ni),
      .start_valid_i     (start),
      .start_ctx_i       (alloc_ptr_q),
      .alloc_valid_i     (alloc_valid),
      .alloc_ready_o     (alloc_ready),
      .alloc_tag_o       (alloc_tag),
      .alloc_ctx_i       (alloc_ctx),
      .alloc_cand_i      (alloc_cand),
      .alloc_size_i      (alloc_size),
      .alloc_a_i         (alloc_a),
      .alloc_skipped_i   (alloc_skipped),
      .sent_valid_i      (sent_valid),
      .sent_tag_i        (sent_tag),
      .flush_valid_i     (flush_valid),
      .flush_tag_i       (flush_tag),
      .release_valid_o   (release_valid),
      .release_engine_o  (release_engine),
      .release_tag_o     (release_tag),
      .res_valid_i       (res_valid_i),
      .res_ready_o       (res_ready_o),
      .res_i             (res_i),
      .desc_i            (desc_q),
      .failed_i          (failed_q),
      .hits_i            (hits_q),
      .room_i            (room_q),
      .stop_valid_o      (stop_valid),
      .stop_ctx_o        (stop_ctx),
      .retire_valid_o    (retire_valid),
      .retire_ctx_o      (retire_ctx),
      .fail_valid_o      (fail_valid),
      .fail_ctx_o        (fail_ctx),
      .fail_cand_o       (fail_cand),
      .fail_skipped_o    (fail_skipped),
      .hit_valid_o       (hit_valid),
      .hit_ctx_o         (hit_ctx),
      .overflow_valid_o  (overflow_valid),
      .overflow_ctx_o    (overflow_ctx),
      .hit_wr_req_valid_o(hit_wr_req_valid_o),
      .hit_wr_req_ready_i(hit_wr_req_ready_i),
      .hit_wr_req_o      (hit_wr_req_o),
      .hit_wr_dat_valid_o(hit_wr_dat_valid_o),
      .hit_wr_dat_ready_i(hit_wr_dat_ready_i),
      .hit_wr_dat_o      (hit_wr_dat_o)
  );

  // ===========================================================================
  // Completion
  // ===========================================================================

  logic         cpl_valid_q;
  shm_cpl_req_t cpl_q;
  logic         head_ready;
  shm_cpl_req_t cpl_next;

  assign head_ready = ctx_valid_q[head_ptr_q] && expanded_q[head_ptr_q]
      && (jobs_q[head_ptr_q] == '0) && (writes_q[head_ptr_q] == '0);
  assign cpl_take = cpl_valid_q && cpl_ready_i;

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

  // the context stays valid until the handshake, so the record is loaded once
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      cpl_valid_q <= 1'b0;
    end else if (cpl_take) begin
      cpl_valid_q <= 1'b0;
    end else if (head_ready) begin
      cpl_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!cpl_valid_q && head_ready) begin
      cpl_q <= cpl_next;
    end
  end

  assign cpl_valid_o = cpl_valid_q;
  assign cpl_o       = cpl_q;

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
      jobs_q[0] + jobs_q[1] <= 5'(CFG.reorder_depth));

  writes_balanced :
  assert property (@(posedge clk) disable iff (!rst_ni)
      hit_wr_rsp_valid_i |-> ctx_valid_q[wr_rsp_ctx] && (writes_q[wr_rsp_ctx] != '0));

  set_counted :
  assert property (@(posedge clk) disable iff (!rst_ni)
      set_valid_i |-> (set_i.cand_count != '0) && (set_i.cand_count <= 7'(SHM_CANDS_MAX)));

  cpl_in_order :
  assert property (@(posedge clk) disable iff (!rst_ni)
      cpl_valid_o |-> ctx_valid_q[head_ptr_q] && expanded_q[head_ptr_q]);
`endif

endmodule
