// =============================================================================
// shm_regs.sv
// Registers, descriptor rings, job tracker and completions
// =============================================================================

module shm_regs
  import shm_pkg::*;
#(
    parameter shm_cfg_t CFG        = SHM_CFG_LARGE,
    parameter type      lite_req_t = shm_lite_req_t,
    parameter type      lite_rsp_t = shm_lite_rsp_t
) (
    input  logic                                     clk,
    input  logic                                     rst_ni,
    // register slave
    input  lite_req_t                                lite_req_i,
    output lite_rsp_t                                lite_rsp_o,
    output logic                                     irq_o,
    // descriptor reads
    output logic                                     desc_rd_req_valid_o,
    input  logic                                     desc_rd_req_ready_i,
    output shm_dma_rd_req_t                          desc_rd_req_o,
    input  logic                                     desc_rd_rsp_valid_i,
    input  shm_dma_rd_rsp_t                          desc_rd_rsp_i,
    output logic                                     desc_rd_cancel_o,
    output logic            [SHM_DMA_TAG_W-1:0]      desc_rd_cancel_tag_o,
    output logic            [SHM_DMA_TAG_W-1:0]      desc_rd_cancel_mask_o,
    input  logic                                     desc_rd_issued_i,
    input  logic            [SHM_DMA_TAG_W-1:0]      desc_rd_issued_tag_i,
    // completion record writes
    output logic                                     cpl_wr_req_valid_o,
    input  logic                                     cpl_wr_req_ready_i,
    output shm_dma_wr_req_t                          cpl_wr_req_o,
    output logic                                     cpl_wr_dat_valid_o,
    input  logic                                     cpl_wr_dat_ready_i,
    output shm_dma_wr_dat_t                          cpl_wr_dat_o,
    input  logic                                     cpl_wr_rsp_valid_i,
    input  shm_dma_wr_rsp_t                          cpl_wr_rsp_i,
    // search unit
    output logic                                     set_valid_o,
    input  logic                                     set_ready_i,
    output shm_set_desc_t                            set_o,
    input  logic                                     cpl_valid_i,
    output logic                                     cpl_ready_o,
    input  shm_cpl_req_t                             cpl_i,
    // PBCH jobs to the search unit
    output logic                                     pbch_valid_o,
    input  logic                                     pbch_ready_i,
    output shm_pbch_desc_t                           pbch_o,
    // UCI jobs to the encoder and its completions
    output logic                                     uci_valid_o,
    input  logic                                     uci_ready_i,
    output shm_uci_desc_t                            uci_o,
    input  logic                                     enc_cpl_valid_i,
    output logic                                     enc_cpl_ready_o,
    input  shm_cpl_req_t                             enc_cpl_i,
    // ring priorities for the decode queue
    output logic            [    SHM_RINGS-1:0][1:0] ring_prio_o,
    // ring abort
    output logic            [    SHM_RINGS-1:0]      abort_o,
    input  logic            [    SHM_RINGS-1:0]      busy_i,
    // engines
    input  shm_eng_status_t                          eng_status_i         [CFG.num_engines]
);

  // ===========================================================================
  // Register access
  // ===========================================================================

  logic        wr_en;
  logic [11:2] wr_addr;
  logic [31:0] wr_data;
  logic [ 3:0] wr_strb;
  logic        wr_err;
  logic        rd_en;
  logic [11:2] rd_addr;
  logic [31:0] rd_data;
  logic        rd_err;

  shm_regs_lite #(
      .CFG       (CFG),
      .lite_req_t(lite_req_t),
      .lite_rsp_t(lite_rsp_t)
  ) u_lite (
      .clk       (clk),
      .rst_ni    (rst_ni),
      .lite_req_i(lite_req_i),
      .lite_rsp_o(lite_rsp_o),
      .wr_en_o   (wr_en),
      .wr_addr_o (wr_addr),
      .wr_data_o (wr_data),
      .wr_strb_o (wr_strb),
      .wr_err_i  (wr_err),
      .rd_en_o   (rd_en),
      .rd_addr_o (rd_addr),
      .rd_data_i (rd_data),
      .rd_err_i  (rd_err)
  );

  // the register file reads without side effects, so the strobe is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_rd_en;
  assign unused_rd_en = rd_en;
  /* verilator lint_on UNUSEDSIGNAL */

  // ===========================================================================
  // Register file
  // ===========================================================================

  logic [SHM_RINGS-1:0]       ring_active;
  logic [SHM_RINGS-1:0][25:0] ring_base;
  logic [SHM_RINGS-1:0][ 3:0] ring_size;
  logic [SHM_RINGS-1:0][15:0] ring_prod;
  logic [SHM_RINGS-1:0][ 1:0] ring_prio;
  logic [SHM_RINGS-1:0][15:0] ring_cons;
  logic [SHM_RINGS-1:0]       desc_err;
  logic [SHM_RINGS-1:0]       abort_req;
  logic [SHM_RINGS-1:0]       fetch_stop;
  logic [SHM_RINGS-1:0]       aborting;
  logic [SHM_RINGS-1:0]       abort_done;
  // ring 3 completions gate no FENCE
  /* verilator lint_off UNUSEDSIGNAL */
  logic [SHM_RINGS-1:0][15:0] done_idx;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [SHM_RINGS-1:0]       ring_idle;

  logic [         27:0]       cpl_base;
  logic [          3:0]       cpl_size;
  logic [         15:0]       cpl_cons;
  logic                       cpl_active;
  logic [         15:0]       cpl_prod;
  logic                       cpl_commit;
  logic                       cpl_err;
  logic [         31:0]       cpl_err_addr;
  logic                       fetch_idle;
  logic                       cplw_idle;
  logic                       idle;

  assign idle = (&ring_idle) & fetch_idle & cplw_idle;

  shm_regs_csr #(
      .CFG(CFG)
  ) u_csr (
      .clk              (clk),
      .rst_ni           (rst_ni),
      .wr_en_i          (wr_en),
      .wr_addr_i        (wr_addr),
      .wr_data_i        (wr_data),
      .wr_strb_i        (wr_strb),
      .wr_err_o         (wr_err),
      .rd_addr_i        (rd_addr),
      .rd_data_o        (rd_data),
      .rd_err_o         (rd_err),
      .ring_active_o    (ring_active),
      .ring_base_o      (ring_base),
      .ring_size_o      (ring_size),
      .ring_prod_o      (ring_prod),
      .ring_prio_o      (ring_prio),
      .ring_cons_i      (ring_cons),
      .desc_err_i       (desc_err),
      .ring_abort_o     (abort_req),
      .fetch_stop_o     (fetch_stop),
      .ring_aborting_i  (aborting),
      .ring_abort_done_i(abort_done),
      .cpl_base_o       (cpl_base),
      .cpl_size_o       (cpl_size),
      .cpl_cons_o       (cpl_cons),
      .cpl_active_o     (cpl_active),
      .cpl_prod_i       (cpl_prod),
      .cpl_commit_i     (cpl_commit),
      .cpl_err_i        (cpl_err),
      .cpl_err_addr_i   (cpl_err_addr),
      .idle_i           (idle),
      .eng_status_i     (eng_status_i),
      .irq_o            (irq_o)
  );

  // ===========================================================================
  // Descriptor fetch
  // ===========================================================================

  logic            [SHM_RINGS-1:0]       fetch_valid;
  logic            [SHM_RINGS-1:0][31:0] fetch_addr;
  logic            [SHM_RINGS-1:0]       fetch_slot;
  logic            [SHM_RINGS-1:0]       fetch_grant;
  logic            [SHM_RINGS-1:0]       fetch_cancel;
  logic            [SHM_RINGS-1:0]       fetch_issued;
  logic                                  issued_slot;
  logic            [SHM_RINGS-1:0]       beat_valid;
  logic                                  beat_slot;
  shm_dma_rd_rsp_t                       beat;

  shm_regs_fetch #(
      .CFG(CFG)
  ) u_fetch (
      .clk                  (clk),
      .rst_ni               (rst_ni),
      .fetch_valid_i        (fetch_valid),
      .fetch_addr_i         (fetch_addr),
      .fetch_slot_i         (fetch_slot),
      .prio_i               (ring_prio),
      .fetch_grant_o        (fetch_grant),
      .stop_i               (fetch_stop),
      .cancel_o             (fetch_cancel),
      .issued_o             (fetch_issued),
      .issued_slot_o        (issued_slot),
      .desc_rd_req_valid_o  (desc_rd_req_valid_o),
      .desc_rd_req_ready_i  (desc_rd_req_ready_i),
      .desc_rd_req_o        (desc_rd_req_o),
      .desc_rd_rsp_valid_i  (desc_rd_rsp_valid_i),
      .desc_rd_rsp_i        (desc_rd_rsp_i),
      .desc_rd_cancel_o     (desc_rd_cancel_o),
      .desc_rd_cancel_tag_o (desc_rd_cancel_tag_o),
      .desc_rd_cancel_mask_o(desc_rd_cancel_mask_o),
      .desc_rd_issued_i     (desc_rd_issued_i),
      .desc_rd_issued_tag_i (desc_rd_issued_tag_i),
      .beat_valid_o         (beat_valid),
      .beat_slot_o          (beat_slot),
      .beat_o               (beat),
      .idle_o               (fetch_idle)
  );

  // ===========================================================================
  // Rings and job tracker
  // ===========================================================================

  logic           [SHM_RINGS-1:0]        head_valid;
  logic           [SHM_RINGS-1:0][127:0] head_record;
  logic           [SHM_RINGS-1:0]        head_pop;
  logic           [SHM_RINGS-1:0]        result_valid;
  shm_cpl_req_t   [SHM_RINGS-1:0]        result;
  logic           [SHM_RINGS-1:0]        job_ready;

  // each ring drives only the descriptor port of its own unit
  /* verilator lint_off UNUSEDSIGNAL */
  logic           [SHM_RINGS-1:0]        job_valid;
  shm_set_desc_t  [SHM_RINGS-1:0]        ring_set;
  shm_pbch_desc_t [SHM_RINGS-1:0]        ring_pbch;
  shm_uci_desc_t  [SHM_RINGS-1:0]        ring_uci;
  /* verilator lint_on UNUSEDSIGNAL */

  // Results are taken in any cycle: each one lands in its own tracker entry.
  // Search sets and PBCH jobs return on one port and encode jobs on the other,
  // so two results of different rings can arrive together.
  assign cpl_ready_o     = 1'b1;
  assign enc_cpl_ready_o = 1'b1;

  assign job_ready       = {1'b0, uci_ready_i, pbch_ready_i, set_ready_i};

  for (genvar r = 0; r < SHM_RINGS; r++) begin : g_ring
    if (r == SHM_RING_UCI) begin : g_enc
      assign result_valid[r] = enc_cpl_valid_i;
      assign result[r]       = enc_cpl_i;
    end else if (r == SHM_RING_MAINT) begin : g_none
      assign result_valid[r] = 1'b0;
      assign result[r]       = '0;
    end else begin : g_dec
      assign result_valid[r] = cpl_valid_i && (cpl_i.job.ring == SHM_RING_W'(r));
      assign result[r]       = cpl_i;
    end

    shm_regs_ring #(
        .CFG (CFG),
        .RING(r)
    ) u_ring (
        .clk           (clk),
        .rst_ni        (rst_ni),
        .active_i      (ring_active[r]),
        .base_i        (ring_base[r]),
        .size_i        (ring_size[r]),
        .prod_i        (ring_prod[r]),
        .cons_o        (ring_cons[r]),
        .abort_req_i   (abort_req[r]),
        .busy_i        (busy_i[r]),
        .abort_o       (abort_o[r]),
        .aborting_o    (aborting[r]),
        .abort_done_o  (abort_done[r]),
        .fetch_valid_o (fetch_valid[r]),
        .fetch_addr_o  (fetch_addr[r]),
        .fetch_slot_o  (fetch_slot[r]),
        .fetch_grant_i (fetch_grant[r]),
        .cancel_i      (fetch_cancel[r]),
        .issued_i      (fetch_issued[r]),
        .issued_slot_i (issued_slot),
        .beat_valid_i  (beat_valid[r]),
        .beat_slot_i   (beat_slot),
        .beat_i        (beat),
        .job_valid_o   (job_valid[r]),
        .job_ready_i   (job_ready[r]),
        .set_o         (ring_set[r]),
        .pbch_o        (ring_pbch[r]),
        .uci_o         (ring_uci[r]),
        .result_valid_i(result_valid[r]),
        .result_i      (result[r]),
        .fence_prod_i  (ring_prod[2:0]),
        .fence_done_i  (done_idx[2:0]),
        .done_idx_o    (done_idx[r]),
        .head_valid_o  (head_valid[r]),
        .head_record_o (head_record[r]),
        .head_pop_i    (head_pop[r]),
        .desc_err_o    (desc_err[r]),
        .idle_o        (ring_idle[r])
    );
  end

  assign set_valid_o  = job_valid[SHM_RING_SEARCH];
  assign set_o        = ring_set[SHM_RING_SEARCH];
  assign pbch_valid_o = job_valid[SHM_RING_PBCH];
  assign pbch_o       = ring_pbch[SHM_RING_PBCH];
  assign uci_valid_o  = job_valid[SHM_RING_UCI];
  assign uci_o        = ring_uci[SHM_RING_UCI];
  assign ring_prio_o  = ring_prio;

  // ===========================================================================
  // Completion ring
  // ===========================================================================

  shm_regs_cplw #(
      .CFG(CFG)
  ) u_cplw (
      .clk               (clk),
      .rst_ni            (rst_ni),
      .head_valid_i      (head_valid),
      .head_record_i     (head_record),
      .head_pop_o        (head_pop),
      .cpl_base_i        (cpl_base),
      .cpl_size_i        (cpl_size),
      .cpl_cons_i        (cpl_cons),
      .cpl_active_i      (cpl_active),
      .cpl_prod_o        (cpl_prod),
      .commit_o          (cpl_commit),
      .err_o             (cpl_err),
      .err_addr_o        (cpl_err_addr),
      .cpl_wr_req_valid_o(cpl_wr_req_valid_o),
      .cpl_wr_req_ready_i(cpl_wr_req_ready_i),
      .cpl_wr_req_o      (cpl_wr_req_o),
      .cpl_wr_dat_valid_o(cpl_wr_dat_valid_o),
      .cpl_wr_dat_ready_i(cpl_wr_dat_ready_i),
      .cpl_wr_dat_o      (cpl_wr_dat_o),
      .cpl_wr_rsp_valid_i(cpl_wr_rsp_valid_i),
      .cpl_wr_rsp_i      (cpl_wr_rsp_i),
      .idle_o            (cplw_idle)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  set_held :
  assert property (@(posedge clk) disable iff (!rst_ni)
      set_valid_o && !set_ready_i |=> (set_valid_o && $stable(
      set_o
  )) || abort_o[SHM_RING_SEARCH]);

  pbch_held :
  assert property (@(posedge clk) disable iff (!rst_ni)
      pbch_valid_o && !pbch_ready_i |=> (pbch_valid_o && $stable(
      pbch_o
  )) || abort_o[SHM_RING_PBCH]);

  uci_held :
  assert property (@(posedge clk) disable iff (!rst_ni)
      uci_valid_o && !uci_ready_i |=> (uci_valid_o && $stable(
      uci_o
  )) || abort_o[SHM_RING_UCI]);

  set_from_search_ring :
  assert property (@(posedge clk) disable iff (!rst_ni)
      set_valid_o |-> set_o.job.ring == SHM_RING_W'(SHM_RING_SEARCH));

  pbch_from_pbch_ring :
  assert property (@(posedge clk) disable iff (!rst_ni)
      pbch_valid_o |-> pbch_o.job.ring == SHM_RING_W'(SHM_RING_PBCH));

  uci_from_uci_ring :
  assert property (@(posedge clk) disable iff (!rst_ni)
      uci_valid_o |-> uci_o.job.ring == SHM_RING_W'(SHM_RING_UCI));

  maint_ring_has_no_jobs :
  assert property (@(posedge clk) disable iff (!rst_ni) !job_valid[SHM_RING_MAINT]);

  decode_results_of_rings_0_and_1 :
  assert property (@(posedge clk) disable iff (!rst_ni)
      cpl_valid_i |-> cpl_i.job.ring == SHM_RING_W'(SHM_RING_SEARCH)
      || cpl_i.job.ring == SHM_RING_W'(SHM_RING_PBCH));

  encode_results_of_ring_2 :
  assert property (@(posedge clk) disable iff (!rst_ni)
      enc_cpl_valid_i |-> enc_cpl_i.job.ring == SHM_RING_W'(SHM_RING_UCI));
`endif

endmodule
