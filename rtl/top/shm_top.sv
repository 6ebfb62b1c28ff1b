// =============================================================================
// shm_top.sv
// Polar codec subsystem top level
// =============================================================================

module shm_top
  import shm_pkg::*;
#(
    parameter shm_cfg_t CFG        = SHM_CFG_LARGE,
    parameter type      axi_req_t  = shm_axi_req_t,
    parameter type      axi_rsp_t  = shm_axi_rsp_t,
    parameter type      lite_req_t = shm_lite_req_t,
    parameter type      lite_rsp_t = shm_lite_rsp_t
) (
    input  logic      clk,
    input  logic      rst_ni,
    output axi_req_t  axi_req_o,
    input  axi_rsp_t  axi_rsp_i,
    input  lite_req_t lite_req_i,
    output lite_rsp_t lite_rsp_o,
    output logic      irq_o
);

  localparam int unsigned NE = CFG.num_engines;

  // ===========================================================================
  // DMA client buses
  // ===========================================================================

  logic            rd_req_valid [SHM_RD_CLIENTS];
  logic            rd_req_ready [SHM_RD_CLIENTS];
  shm_dma_rd_req_t rd_req       [SHM_RD_CLIENTS];
  logic            rd_rsp_valid [SHM_RD_CLIENTS];
  shm_dma_rd_rsp_t rd_rsp       [SHM_RD_CLIENTS];
  logic            rd_cancel     [SHM_RD_CLIENTS];
  logic [SHM_DMA_TAG_W-1:0] rd_cancel_tag [SHM_RD_CLIENTS];
  logic [SHM_DMA_TAG_W-1:0] rd_cancel_mask[SHM_RD_CLIENTS];
  logic            rd_issued     [SHM_RD_CLIENTS];
  logic [SHM_DMA_TAG_W-1:0] rd_issued_tag [SHM_RD_CLIENTS];

  // only the descriptor reads are ever cancelled
  for (genvar c = 0; c < SHM_RD_CLIENTS; c++) begin : g_rd_cancel
    if (c != SHM_RD_DESC) begin : g_none
      assign rd_cancel[c]      = 1'b0;
      assign rd_cancel_tag[c]  = '0;
      assign rd_cancel_mask[c] = '0;
    end
  end

  logic            wr_req_valid [SHM_WR_CLIENTS];
  logic            wr_req_ready [SHM_WR_CLIENTS];
  shm_dma_wr_req_t wr_req       [SHM_WR_CLIENTS];
  logic            wr_dat_valid [SHM_WR_CLIENTS];
  logic            wr_dat_ready [SHM_WR_CLIENTS];
  shm_dma_wr_dat_t wr_dat       [SHM_WR_CLIENTS];
  logic            wr_rsp_valid [SHM_WR_CLIENTS];
  shm_dma_wr_rsp_t wr_rsp       [SHM_WR_CLIENTS];

  // ===========================================================================
  // Unit buses
  // ===========================================================================

  logic            set_valid;
  logic            set_ready;
  shm_set_desc_t   set_desc;

  logic            cpl_valid;
  logic            cpl_ready;
  shm_cpl_req_t    cpl_req;

  logic            job_valid    [NE];
  logic            job_ready    [NE];
  shm_slot_job_t   job          [NE];
  logic            res_valid    [NE];
  logic            res_ready    [NE];
  shm_dec_result_t res          [NE];
  shm_eng_status_t eng_status   [NE];
  logic            eng_move     [NE];
  logic [SHM_SLOTS-1:0] eng_taken [NE];

  logic            pbch_valid;
  logic            pbch_ready;
  shm_pbch_desc_t  pbch_desc;

  logic            uci_valid;
  logic            uci_ready;
  shm_uci_desc_t   uci_desc;
  logic            enc_cpl_valid;
  logic            enc_cpl_ready;
  shm_cpl_req_t    enc_cpl;

  logic [SHM_RINGS-1:0][1:0] ring_prio;

  logic            cons_req_valid;
  logic            cons_req_ready;
  shm_cons_req_t   cons_req;
  logic            enc_req_valid;
  logic            enc_req_ready;
  shm_cons_req_t   enc_req;
  logic            cons_row_valid;
  shm_cons_row_t   cons_row;
  logic            cons_wr_valid;
  shm_cons_wr_t    cons_wr;

  logic                        look_valid;
  logic                        look_ready;
  shm_cons_key_t               look_key;
  logic [ SHM_RING_W-1:0]      look_ring;
  logic [SHM_ENTRY_W-1:0]      look_entry;
  logic [            3:0]      unref_valid;
  logic [3:0][SHM_ENTRY_W-1:0] unref_entry;
  logic                        fill_valid;
  logic                        fill_ready;
  shm_store_fill_t             fill;
  logic                        fill_done;

  logic            rrec_req_valid;
  logic            rrec_req_ready;
  shm_rrec_req_t   rrec_req;
  logic            rrec_bind_valid;
  logic            rrec_bind_ready;
  shm_rrec_bind_t  rrec_bind;
  logic            rrec_move_valid;
  shm_rrec_move_t  rrec_move;
  logic            llr_wr_valid;
  shm_llr_wr_t     llr_wr;

  // ===========================================================================
  // Ring abort
  // ===========================================================================

  logic [SHM_RINGS-1:0] abort;
  logic [SHM_RINGS-1:0] busy;
  logic [SHM_RINGS-1:0] search_busy;
  logic [SHM_RINGS-1:0] rrec_busy;
  logic [SHM_RINGS-1:0] cons_busy;
  logic [SHM_RINGS-1:0] enc_busy;
  logic [SHM_RINGS-1:0] eng_busy    [NE];

  always_comb begin
    busy = search_busy | rrec_busy | cons_busy | enc_busy;
    for (int e = 0; e < NE; e++) begin
      busy |= eng_busy[e];
    end
  end

  // ===========================================================================
  // Registers, rings and job tracker
  // ===========================================================================

  shm_regs #(
      .CFG       (CFG),
      .lite_req_t(lite_req_t),
      .lite_rsp_t(lite_rsp_t)
  ) u_regs (
      .clk                (clk),
      .rst_ni             (rst_ni),
      .lite_req_i         (lite_req_i),
      .lite_rsp_o         (lite_rsp_o),
      .irq_o              (irq_o),
      .desc_rd_req_valid_o(rd_req_valid[SHM_RD_DESC]),
      .desc_rd_req_ready_i(rd_req_ready[SHM_RD_DESC]),
      .desc_rd_req_o      (rd_req[SHM_RD_DESC]),
      .desc_rd_rsp_valid_i(rd_rsp_valid[SHM_RD_DESC]),
      .desc_rd_rsp_i      (rd_rsp[SHM_RD_DESC]),
      .desc_rd_cancel_o     (rd_cancel[SHM_RD_DESC]),
      .desc_rd_cancel_tag_o (rd_cancel_tag[SHM_RD_DESC]),
      .desc_rd_cancel_mask_o(rd_cancel_mask[SHM_RD_DESC]),
      .desc_rd_issued_i     (rd_issued[SHM_RD_DESC]),
      .desc_rd_issued_tag_i (rd_issued_tag[SHM_RD_DESC]),
      .cpl_wr_req_valid_o (wr_req_valid[SHM_WR_CPL]),
      .cpl_wr_req_ready_i (wr_req_ready[SHM_WR_CPL]),
      .cpl_wr_req_o       (wr_req[SHM_WR_CPL]),
      .cpl_wr_dat_valid_o (wr_dat_valid[SHM_WR_CPL]),
      .cpl_wr_dat_ready_i (wr_dat_ready[SHM_WR_CPL]),
      .cpl_wr_dat_o       (wr_dat[SHM_WR_CPL]),
      .cpl_wr_rsp_valid_i (wr_rsp_valid[SHM_WR_CPL]),
      .cpl_wr_rsp_i       (wr_rsp[SHM_WR_CPL]),
      .set_valid_o        (set_valid),
      .set_ready_i        (set_ready),
      .set_o              (set_desc),
      .cpl_valid_i        (cpl_valid),
      .cpl_ready_o        (cpl_ready),
      .cpl_i              (cpl_req),
      .eng_status_i       (eng_status),
      .pbch_valid_o       (pbch_valid),
      .pbch_ready_i       (pbch_ready),
      .pbch_o             (pbch_desc),
      .uci_valid_o        (uci_valid),
      .uci_ready_i        (uci_ready),
      .uci_o              (uci_desc),
      .enc_cpl_valid_i    (enc_cpl_valid),
      .enc_cpl_ready_o    (enc_cpl_ready),
      .enc_cpl_i          (enc_cpl),
      .ring_prio_o        (ring_prio),
      .abort_o            (abort),
      .busy_i             (busy)
  );

  // ===========================================================================
  // AXI4 master
  // ===========================================================================

  shm_dma #(
      .CFG      (CFG),
      .axi_req_t(axi_req_t),
      .axi_rsp_t(axi_rsp_t)
  ) u_dma (
      .clk           (clk),
      .rst_ni        (rst_ni),
      .axi_req_o     (axi_req_o),
      .axi_rsp_i     (axi_rsp_i),
      .rd_req_valid_i(rd_req_valid),
      .rd_req_ready_o(rd_req_ready),
      .rd_req_i      (rd_req),
      .rd_rsp_valid_o(rd_rsp_valid),
      .rd_rsp_o      (rd_rsp),
      .rd_cancel_i     (rd_cancel),
      .rd_cancel_tag_i (rd_cancel_tag),
      .rd_cancel_mask_i(rd_cancel_mask),
      .rd_issued_o     (rd_issued),
      .rd_issued_tag_o (rd_issued_tag),
      .wr_req_valid_i(wr_req_valid),
      .wr_req_ready_o(wr_req_ready),
      .wr_req_i      (wr_req),
      .wr_dat_valid_i(wr_dat_valid),
      .wr_dat_ready_o(wr_dat_ready),
      .wr_dat_i      (wr_dat),
      .wr_rsp_valid_o(wr_rsp_valid),
      .wr_rsp_o      (wr_rsp)
  );

  // ===========================================================================
  // Search sets and dispatch
  // ===========================================================================

  shm_search #(
      .CFG(CFG)
  ) u_search (
      .clk                (clk),
      .rst_ni             (rst_ni),
      .set_valid_i        (set_valid),
      .set_ready_o        (set_ready),
      .set_i              (set_desc),
      .cpl_valid_o        (cpl_valid),
      .cpl_ready_i        (cpl_ready),
      .cpl_o              (cpl_req),
      .cand_rd_req_valid_o(rd_req_valid[SHM_RD_CAND]),
      .cand_rd_req_ready_i(rd_req_ready[SHM_RD_CAND]),
      .cand_rd_req_o      (rd_req[SHM_RD_CAND]),
      .cand_rd_rsp_valid_i(rd_rsp_valid[SHM_RD_CAND]),
      .cand_rd_rsp_i      (rd_rsp[SHM_RD_CAND]),
      .hit_wr_req_valid_o (wr_req_valid[SHM_WR_HIT]),
      .hit_wr_req_ready_i (wr_req_ready[SHM_WR_HIT]),
      .hit_wr_req_o       (wr_req[SHM_WR_HIT]),
      .hit_wr_dat_valid_o (wr_dat_valid[SHM_WR_HIT]),
      .hit_wr_dat_ready_i (wr_dat_ready[SHM_WR_HIT]),
      .hit_wr_dat_o       (wr_dat[SHM_WR_HIT]),
      .hit_wr_rsp_valid_i (wr_rsp_valid[SHM_WR_HIT]),
      .hit_wr_rsp_i       (wr_rsp[SHM_WR_HIT]),
      .job_valid_o        (job_valid),
      .job_ready_i        (job_ready),
      .job_o              (job),
      .look_valid_o       (look_valid),
      .look_ready_i       (look_ready),
      .look_key_o         (look_key),
      .look_ring_o        (look_ring),
      .look_entry_i       (look_entry),
      .unref_valid_o      (unref_valid),
      .unref_entry_o      (unref_entry),
      .fill_valid_o       (fill_valid),
      .fill_ready_i       (fill_ready),
      .fill_o             (fill),
      .fill_done_i        (fill_done),
      .rrec_req_valid_o   (rrec_req_valid),
      .rrec_req_ready_i   (rrec_req_ready),
      .rrec_req_o         (rrec_req),
      .rrec_bind_valid_o  (rrec_bind_valid),
      .rrec_bind_ready_i  (rrec_bind_ready),
      .rrec_bind_o        (rrec_bind),
      .rrec_move_valid_o  (rrec_move_valid),
      .rrec_move_o        (rrec_move),
      .eng_move_o         (eng_move),
      .res_valid_i        (res_valid),
      .res_ready_o        (res_ready),
      .res_i              (res),
      .eng_status_i       (eng_status),
      .pbch_valid_i       (pbch_valid),
      .pbch_ready_o       (pbch_ready),
      .pbch_i             (pbch_desc),
      .ring_prio_i        (ring_prio),
      .pbch_wr_req_valid_o(wr_req_valid[SHM_WR_PBCH]),
      .pbch_wr_req_ready_i(wr_req_ready[SHM_WR_PBCH]),
      .pbch_wr_req_o      (wr_req[SHM_WR_PBCH]),
      .pbch_wr_dat_valid_o(wr_dat_valid[SHM_WR_PBCH]),
      .pbch_wr_dat_ready_i(wr_dat_ready[SHM_WR_PBCH]),
      .pbch_wr_dat_o      (wr_dat[SHM_WR_PBCH]),
      .pbch_wr_rsp_valid_i(wr_rsp_valid[SHM_WR_PBCH]),
      .pbch_wr_rsp_i      (wr_rsp[SHM_WR_PBCH]),
      .abort_i            (abort),
      .busy_o             (search_busy)
  );

  // ===========================================================================
  // Slot preparation
  // ===========================================================================

  shm_rrec #(
      .CFG(CFG)
  ) u_rrec (
      .clk               (clk),
      .rst_ni            (rst_ni),
      .req_valid_i       (rrec_req_valid),
      .req_ready_o       (rrec_req_ready),
      .req_i             (rrec_req),
      .bind_valid_i      (rrec_bind_valid),
      .bind_ready_o      (rrec_bind_ready),
      .bind_i            (rrec_bind),
      .move_valid_i      (rrec_move_valid),
      .move_i            (rrec_move),
      .taken_i           (eng_taken),
      .llr_rd_req_valid_o(rd_req_valid[SHM_RD_LLR]),
      .llr_rd_req_ready_i(rd_req_ready[SHM_RD_LLR]),
      .llr_rd_req_o      (rd_req[SHM_RD_LLR]),
      .llr_rd_rsp_valid_i(rd_rsp_valid[SHM_RD_LLR]),
      .llr_rd_rsp_i      (rd_rsp[SHM_RD_LLR]),
      .llr_wr_valid_o    (llr_wr_valid),
      .llr_wr_o          (llr_wr),
      .abort_i           (abort),
      .busy_o            (rrec_busy)
  );

  shm_cons #(
      .CFG(CFG)
  ) u_cons (
      .clk            (clk),
      .rst_ni         (rst_ni),
      .dec_req_valid_i(cons_req_valid),
      .dec_req_ready_o(cons_req_ready),
      .dec_req_i      (cons_req),
      .enc_req_valid_i(enc_req_valid),
      .enc_req_ready_o(enc_req_ready),
      .enc_req_i      (enc_req),
      .wr_valid_o     (cons_row_valid),
      .wr_o           (cons_row),
      .abort_i        (abort),
      .busy_o         (cons_busy)
  );

  shm_cons_store #(
      .CFG(CFG)
  ) u_store (
      .clk             (clk),
      .rst_ni          (rst_ni),
      .look_valid_i    (look_valid),
      .look_ready_o    (look_ready),
      .look_key_i      (look_key),
      .look_ring_i     (look_ring),
      .look_entry_o    (look_entry),
      .unref_valid_i   (unref_valid),
      .unref_entry_i   (unref_entry),
      .fill_valid_i    (fill_valid),
      .fill_ready_o    (fill_ready),
      .fill_i          (fill),
      .cons_req_valid_o(cons_req_valid),
      .cons_req_ready_i(cons_req_ready),
      .cons_req_o      (cons_req),
      .cons_wr_valid_i (cons_row_valid),
      .cons_wr_i       (cons_row),
      .wr_valid_o      (cons_wr_valid),
      .wr_o            (cons_wr)
  );

  assign fill_done = cons_wr_valid && cons_wr.last;

  // ===========================================================================
  // Decode engines
  // ===========================================================================

  for (genvar e = 0; e < NE; e++) begin : g_engine
    assign eng_taken[e] = eng_status[e].taken;

    shm_scl #(
        .CFG   (CFG),
        .ENGINE(e)
    ) u_scl (
        .clk         (clk),
        .rst_ni      (rst_ni),
        .job_valid_i (job_valid[e]),
        .job_ready_o (job_ready[e]),
        .job_i       (job[e]),
        .cons_valid_i(cons_wr_valid),
        .cons_i      (cons_wr),
        .llr_valid_i (llr_wr_valid),
        .llr_i       (llr_wr),
        .res_valid_o (res_valid[e]),
        .res_ready_i (res_ready[e]),
        .res_o       (res[e]),
        .status_o    (eng_status[e]),
        .move_valid_i(eng_move[e]),
        .abort_i     (abort),
        .busy_o      (eng_busy[e])
    );
  end

  // ===========================================================================
  // UCI encoder
  // ===========================================================================

  shm_enc #(
      .CFG(CFG)
  ) u_enc (
      .clk                 (clk),
      .rst_ni              (rst_ni),
      .uci_valid_i         (uci_valid),
      .uci_ready_o         (uci_ready),
      .uci_i               (uci_desc),
      .cpl_valid_o         (enc_cpl_valid),
      .cpl_ready_i         (enc_cpl_ready),
      .cpl_o               (enc_cpl),
      .pay_rd_req_valid_o  (rd_req_valid[SHM_RD_PAYLOAD]),
      .pay_rd_req_ready_i  (rd_req_ready[SHM_RD_PAYLOAD]),
      .pay_rd_req_o        (rd_req[SHM_RD_PAYLOAD]),
      .pay_rd_rsp_valid_i  (rd_rsp_valid[SHM_RD_PAYLOAD]),
      .pay_rd_rsp_i        (rd_rsp[SHM_RD_PAYLOAD]),
      .cons_req_valid_o    (enc_req_valid),
      .cons_req_ready_i    (enc_req_ready),
      .cons_req_o          (enc_req),
      .cons_wr_valid_i     (cons_row_valid),
      .cons_wr_i           (cons_row),
      .coded_wr_req_valid_o(wr_req_valid[SHM_WR_CODED]),
      .coded_wr_req_ready_i(wr_req_ready[SHM_WR_CODED]),
      .coded_wr_req_o      (wr_req[SHM_WR_CODED]),
      .coded_wr_dat_valid_o(wr_dat_valid[SHM_WR_CODED]),
      .coded_wr_dat_ready_i(wr_dat_ready[SHM_WR_CODED]),
      .coded_wr_dat_o      (wr_dat[SHM_WR_CODED]),
      .coded_wr_rsp_valid_i(wr_rsp_valid[SHM_WR_CODED]),
      .coded_wr_rsp_i      (wr_rsp[SHM_WR_CODED]),
      .abort_i             (abort),
      .busy_o              (enc_busy)
  );

endmodule
