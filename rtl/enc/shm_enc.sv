// =============================================================================
// shm_enc.sv
// UCI polar encoder
// =============================================================================

module shm_enc
  import shm_pkg::*;
#(
    parameter shm_cfg_t CFG = SHM_CFG_LARGE
) (
    input  logic                            clk,
    input  logic                            rst_ni,
    input  logic                            uci_valid_i,
    output logic                            uci_ready_o,
    input  shm_uci_desc_t                   uci_i,
    output logic                            cpl_valid_o,
    input  logic                            cpl_ready_i,
    output shm_cpl_req_t                    cpl_o,
    output logic                            pay_rd_req_valid_o,
    input  logic                            pay_rd_req_ready_i,
    output shm_dma_rd_req_t                 pay_rd_req_o,
    input  logic                            pay_rd_rsp_valid_i,
    input  shm_dma_rd_rsp_t                 pay_rd_rsp_i,
    output logic                            cons_req_valid_o,
    input  logic                            cons_req_ready_i,
    output shm_cons_req_t                   cons_req_o,
    input  logic                            cons_wr_valid_i,
    input  shm_cons_row_t                   cons_wr_i,
    output logic                            coded_wr_req_valid_o,
    input  logic                            coded_wr_req_ready_i,
    output shm_dma_wr_req_t                 coded_wr_req_o,
    output logic                            coded_wr_dat_valid_o,
    input  logic                            coded_wr_dat_ready_i,
    output shm_dma_wr_dat_t                 coded_wr_dat_o,
    input  logic                            coded_wr_rsp_valid_i,
    input  shm_dma_wr_rsp_t                 coded_wr_rsp_i,
    input  logic            [SHM_RINGS-1:0] abort_i,
    output logic            [SHM_RINGS-1:0] busy_o
);

  logic abort;

  assign abort = abort_i[SHM_RING_UCI];

  // ===========================================================================
  // Job control
  // ===========================================================================

  logic                             cons_last;
  logic                             fetch_start;
  logic         [   SHM_ADDR_W-1:0] fetch_addr;
  logic         [  SHM_UCI_A_W-1:0] fetch_a;
  logic         [  SHM_UCI_A_W-2:0] fetch_mid;
  logic         [SHM_DMA_TAG_W-1:0] fetch_tag;
  logic                             fetch_done;
  logic                             fetch_err;
  logic                             fetch_busy;
  logic         [             10:0] crc_first;
  logic         [             10:0] crc_last;
  logic                             ugen_start;
  logic         [              5:0] ugen_words;
  logic         [  SHM_UCI_A_W-1:0] ugen_base;
  logic         [  SHM_ENC_K_W-1:0] ugen_block_bits;
  logic         [  SHM_ENC_K_W-1:0] ugen_k;
  logic         [             10:0] ugen_crc;
  logic                             ugen_reads_done;
  logic                             ugen_busy;
  logic                             claim;
  shm_enc_blk_t                     claim_hdr;
  logic         [              5:0] claim_words;
  logic                             claim_bank;
  logic                             claim_free;
  logic                             ctrl_busy;

  shm_enc_ctrl #(
      .CFG(CFG)
  ) u_ctrl (
      .clk              (clk),
      .rst_ni           (rst_ni),
      .abort_i          (abort),
      .uci_valid_i      (uci_valid_i),
      .uci_ready_o      (uci_ready_o),
      .uci_i            (uci_i),
      .cons_req_valid_o (cons_req_valid_o),
      .cons_req_ready_i (cons_req_ready_i),
      .cons_req_o       (cons_req_o),
      .cons_last_i      (cons_last),
      .fetch_start_o    (fetch_start),
      .fetch_addr_o     (fetch_addr),
      .fetch_a_o        (fetch_a),
      .fetch_mid_o      (fetch_mid),
      .fetch_tag_o      (fetch_tag),
      .fetch_done_i     (fetch_done),
      .fetch_err_i      (fetch_err),
      .fetch_busy_i     (fetch_busy),
      .crc_first_i      (crc_first),
      .crc_last_i       (crc_last),
      .ugen_start_o     (ugen_start),
      .ugen_words_o     (ugen_words),
      .ugen_base_o      (ugen_base),
      .ugen_block_bits_o(ugen_block_bits),
      .ugen_k_o         (ugen_k),
      .ugen_crc_o       (ugen_crc),
      .ugen_reads_done_i(ugen_reads_done),
      .ugen_busy_i      (ugen_busy),
      .claim_o          (claim),
      .claim_hdr_o      (claim_hdr),
      .claim_words_o    (claim_words),
      .claim_free_i     (claim_free),
      .busy_o           (ctrl_busy)
  );

  // ===========================================================================
  // Payload
  // ===========================================================================

  logic [   SHM_UCI_A_W-1:0] window_pos;
  logic [SHM_ENC_WORD_W-1:0] window;

  shm_enc_fetch #(
      .CFG(CFG)
  ) u_fetch (
      .clk           (clk),
      .rst_ni        (rst_ni),
      .abort_i       (abort),
      .start_i       (fetch_start),
      .addr_i        (fetch_addr),
      .a_i           (fetch_a),
      .mid_i         (fetch_mid),
      .tag_i         (fetch_tag),
      .rd_req_valid_o(pay_rd_req_valid_o),
      .rd_req_ready_i(pay_rd_req_ready_i),
      .rd_req_o      (pay_rd_req_o),
      .rd_rsp_valid_i(pay_rd_rsp_valid_i),
      .rd_rsp_i      (pay_rd_rsp_i),
      .done_o        (fetch_done),
      .err_o         (fetch_err),
      .crc_first_o   (crc_first),
      .crc_last_o    (crc_last),
      .window_pos_i  (window_pos),
      .window_o      (window),
      .busy_o        (fetch_busy)
  );

  // ===========================================================================
  // u vector and transform
  // ===========================================================================

  logic                               wr_valid;
  logic                               wr_bank;
  logic          [               4:0] wr_addr;
  logic          [SHM_ENC_WORD_W-1:0] wr_data;
  logic                               fill_done;
  logic                               xform_busy;
  logic                               blk_valid;
  logic                               blk_ready;
  shm_enc_blk_t                       blk;
  logic                               word_valid;
  logic                               word_ready;
  shm_enc_word_t                      word;

  shm_enc_ugen #(
      .CFG(CFG)
  ) u_ugen (
      .clk         (clk),
      .rst_ni      (rst_ni),
      .flush_i     (abort),
      .row_valid_i (cons_wr_valid_i),
      .row_i       (cons_wr_i),
      .row_last_o  (cons_last),
      .start_i     (ugen_start),
      .bank_i      (claim_bank),
      .words_i     (ugen_words),
      .base_i      (ugen_base),
      .block_bits_i(ugen_block_bits),
      .k_i         (ugen_k),
      .crc_i       (ugen_crc),
      .window_pos_o(window_pos),
      .window_i    (window),
      .reads_done_o(ugen_reads_done),
      .wr_valid_o  (wr_valid),
      .wr_bank_o   (wr_bank),
      .wr_addr_o   (wr_addr),
      .wr_data_o   (wr_data),
      .done_o      (fill_done),
      .busy_o      (ugen_busy)
  );

  shm_enc_xform #(
      .CFG(CFG)
  ) u_xform (
      .clk          (clk),
      .rst_ni       (rst_ni),
      .flush_i      (abort),
      .claim_i      (claim),
      .claim_hdr_i  (claim_hdr),
      .claim_words_i(claim_words),
      .claim_bank_o (claim_bank),
      .claim_free_o (claim_free),
      .wr_valid_i   (wr_valid),
      .wr_bank_i    (wr_bank),
      .wr_addr_i    (wr_addr),
      .wr_data_i    (wr_data),
      .fill_done_i  (fill_done),
      .blk_valid_o  (blk_valid),
      .blk_ready_i  (blk_ready),
      .blk_o        (blk),
      .word_valid_o (word_valid),
      .word_ready_i (word_ready),
      .word_o       (word),
      .busy_o       (xform_busy)
  );

  // ===========================================================================
  // Rate matching and output
  // ===========================================================================

  logic out_busy;

  shm_enc_out #(
      .CFG(CFG)
  ) u_out (
      .clk                 (clk),
      .rst_ni              (rst_ni),
      .blk_valid_i         (blk_valid),
      .blk_ready_o         (blk_ready),
      .blk_i               (blk),
      .word_valid_i        (word_valid),
      .word_ready_o        (word_ready),
      .word_i              (word),
      .coded_wr_req_valid_o(coded_wr_req_valid_o),
      .coded_wr_req_ready_i(coded_wr_req_ready_i),
      .coded_wr_req_o      (coded_wr_req_o),
      .coded_wr_dat_valid_o(coded_wr_dat_valid_o),
      .coded_wr_dat_ready_i(coded_wr_dat_ready_i),
      .coded_wr_dat_o      (coded_wr_dat_o),
      .coded_wr_rsp_valid_i(coded_wr_rsp_valid_i),
      .coded_wr_rsp_i      (coded_wr_rsp_i),
      .cpl_valid_o         (cpl_valid_o),
      .cpl_ready_i         (cpl_ready_i),
      .cpl_o               (cpl_o),
      .abort_i             (abort),
      .busy_o              (out_busy)
  );

  // ===========================================================================
  // Ring state
  // ===========================================================================

  always_comb begin
    busy_o               = '0;
    busy_o[SHM_RING_UCI] = ctrl_busy || fetch_busy || ugen_busy || xform_busy || out_busy;
  end

endmodule
