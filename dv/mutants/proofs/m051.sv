// =============================================================================
// m051.sv
// Reset miter of the ring with slot_sent_q held
// =============================================================================

module shm_mutant_m051
  import shm_pkg::*;
#(
    parameter int unsigned RING = SHM_RING_SEARCH
) (
    input logic                          clk,
    input logic                          rst_ni,
    input logic                          active_i,
    input logic            [ 25:0]       base_i,
    input logic            [  3:0]       size_i,
    input logic            [ 15:0]       prod_i,
    input logic                          abort_req_i,
    input logic                          busy_i,
    input logic                          fetch_grant_i,
    input logic                          cancel_i,
    input logic                          issued_i,
    input logic                          issued_slot_i,
    input logic                          beat_valid_i,
    input logic                          beat_slot_i,
    input shm_dma_rd_rsp_t               beat_i,
    input logic                          job_ready_i,
    input logic                          result_valid_i,
    input shm_cpl_req_t                  result_i,
    input logic            [  2:0][15:0] fence_prod_i,
    input logic            [  2:0][15:0] fence_done_i,
    input logic                          head_pop_i
);

  // ===========================================================================
  // Both copies
  // ===========================================================================

  typedef struct packed {
    logic [15:0]    cons;
    logic           abort;
    logic           aborting;
    logic           abort_done;
    logic           fetch_valid;
    logic [31:0]    fetch_addr;
    logic           fetch_slot;
    logic           job_valid;
    shm_set_desc_t  set;
    shm_pbch_desc_t pbch;
    shm_uci_desc_t  uci;
    logic [15:0]    done_idx;
    logic           head_valid;
    logic [127:0]   head_record;
    logic           desc_err;
    logic           idle;
  } ring_out_t;

  ring_out_t gold;
  ring_out_t gate;

  shm_regs_ring #(
      .RING(RING)
  ) u_gold (
      .clk           (clk),
      .rst_ni        (rst_ni),
      .active_i      (active_i),
      .base_i        (base_i),
      .size_i        (size_i),
      .prod_i        (prod_i),
      .cons_o        (gold.cons),
      .abort_req_i   (abort_req_i),
      .busy_i        (busy_i),
      .abort_o       (gold.abort),
      .aborting_o    (gold.aborting),
      .abort_done_o  (gold.abort_done),
      .fetch_valid_o (gold.fetch_valid),
      .fetch_addr_o  (gold.fetch_addr),
      .fetch_slot_o  (gold.fetch_slot),
      .fetch_grant_i (fetch_grant_i),
      .cancel_i      (cancel_i),
      .issued_i      (issued_i),
      .issued_slot_i (issued_slot_i),
      .beat_valid_i  (beat_valid_i),
      .beat_slot_i   (beat_slot_i),
      .beat_i        (beat_i),
      .job_valid_o   (gold.job_valid),
      .job_ready_i   (job_ready_i),
      .set_o         (gold.set),
      .pbch_o        (gold.pbch),
      .uci_o         (gold.uci),
      .result_valid_i(result_valid_i),
      .result_i      (result_i),
      .fence_prod_i  (fence_prod_i),
      .fence_done_i  (fence_done_i),
      .done_idx_o    (gold.done_idx),
      .head_valid_o  (gold.head_valid),
      .head_record_o (gold.head_record),
      .head_pop_i    (head_pop_i),
      .desc_err_o    (gold.desc_err),
      .idle_o        (gold.idle)
  );

  shm_regs_ring_mutant #(
      .RING(RING)
  ) u_gate (
      .clk           (clk),
      .rst_ni        (rst_ni),
      .active_i      (active_i),
      .base_i        (base_i),
      .size_i        (size_i),
      .prod_i        (prod_i),
      .cons_o        (gate.cons),
      .abort_req_i   (abort_req_i),
      .busy_i        (busy_i),
      .abort_o       (gate.abort),
      .aborting_o    (gate.aborting),
      .abort_done_o  (gate.abort_done),
      .fetch_valid_o (gate.fetch_valid),
      .fetch_addr_o  (gate.fetch_addr),
      .fetch_slot_o  (gate.fetch_slot),
      .fetch_grant_i (fetch_grant_i),
      .cancel_i      (cancel_i),
      .issued_i      (issued_i),
      .issued_slot_i (issued_slot_i),
      .beat_valid_i  (beat_valid_i),
      .beat_slot_i   (beat_slot_i),
      .beat_i        (beat_i),
      .job_valid_o   (gate.job_valid),
      .job_ready_i   (job_ready_i),
      .set_o         (gate.set),
      .pbch_o        (gate.pbch),
      .uci_o         (gate.uci),
      .result_valid_i(result_valid_i),
      .result_i      (result_i),
      .fence_prod_i  (fence_prod_i),
      .fence_done_i  (fence_done_i),
      .done_idx_o    (gate.done_idx),
      .head_valid_o  (gate.head_valid),
      .head_record_o (gate.head_record),
      .head_pop_i    (head_pop_i),
      .desc_err_o    (gate.desc_err),
      .idle_o        (gate.idle)
  );

  // ===========================================================================
  // Reset and power-up
  // ===========================================================================

  logic first_q = 1'b1;

  always_ff @(posedge clk) first_q <= 1'b0;

  // Registers without a reset power up alike in both copies. The mutated
  // flags are left free in the gate copy.
  always_comb begin
    if (first_q) begin
      assume (!rst_ni);
      assume (u_gold.fetch_addr_q == u_gate.fetch_addr_q);
      assume (u_gold.abort_prod_q == u_gate.abort_prod_q);
      assume (u_gold.slot_word_q == u_gate.slot_word_q);
      assume (u_gold.ent_idx_q == u_gate.ent_idx_q);
      assume (u_gold.ent_fence_prod_q == u_gate.ent_fence_prod_q);
      assume (u_gold.ent_cookie_valid_q == u_gate.ent_cookie_valid_q);
      assume (u_gold.ent_cookie_q == u_gate.ent_cookie_q);
      assume (u_gold.ent_status_q == u_gate.ent_status_q);
      assume (u_gold.ent_count_q == u_gate.ent_count_q);
      assume (u_gold.ent_skipped_q == u_gate.ent_skipped_q);
      assume (u_gold.ent_fail_q == u_gate.ent_fail_q);
    end
  end

  // ===========================================================================
  // Ports
  // ===========================================================================

  always_comb begin
    assert (gold == gate);
  end

  // ===========================================================================
  // Induction invariant
  // ===========================================================================

  // Every register is equal in both copies, but for the sent flags of idle
  // slots, which the mutant keeps through reset. A slot turns busy only on a
  // fetch grant, which clears its flag, and drop reads the flag only with
  // the busy bit.
  always_comb begin
    assert ((u_gold.slot_sent_q & u_gold.slot_busy_q) == (u_gate.slot_sent_q & u_gate.slot_busy_q));
    assert (u_gold.cons_q == u_gate.cons_q);
    assert (u_gold.fetch_hold_q == u_gate.fetch_hold_q);
    assert (u_gold.fetch_addr_q == u_gate.fetch_addr_q);
    assert (u_gold.done_idx_q == u_gate.done_idx_q);
    assert (u_gold.slot_busy_q == u_gate.slot_busy_q);
    assert (u_gold.slot_done_q == u_gate.slot_done_q);
    assert (u_gold.slot_err_q == u_gate.slot_err_q);
    assert (u_gold.slot_discard_q == u_gate.slot_discard_q);
    assert (u_gold.slot_late_q == u_gate.slot_late_q);
    assert (u_gold.slot_beat_q == u_gate.slot_beat_q);
    assert (u_gold.slot_ptr_q == u_gate.slot_ptr_q);
    assert (u_gold.slot_wr_q == u_gate.slot_wr_q);
    assert (u_gold.slot_rd_q == u_gate.slot_rd_q);
    assert (u_gold.slot_word_q == u_gate.slot_word_q);
    assert (u_gold.head_q == u_gate.head_q);
    assert (u_gold.tail_q == u_gate.tail_q);
    assert (u_gold.ent_done_q == u_gate.ent_done_q);
    assert (u_gold.ent_wait_q == u_gate.ent_wait_q);
    assert (u_gold.ent_fence_q == u_gate.ent_fence_q);
    assert (u_gold.ent_idx_q == u_gate.ent_idx_q);
    assert (u_gold.ent_fence_prod_q == u_gate.ent_fence_prod_q);
    assert (u_gold.ent_cookie_valid_q == u_gate.ent_cookie_valid_q);
    assert (u_gold.ent_cookie_q == u_gate.ent_cookie_q);
    assert (u_gold.ent_status_q == u_gate.ent_status_q);
    assert (u_gold.ent_count_q == u_gate.ent_count_q);
    assert (u_gold.ent_skipped_q == u_gate.ent_skipped_q);
    assert (u_gold.ent_fail_q == u_gate.ent_fail_q);
    assert (u_gold.aborting_q == u_gate.aborting_q);
    assert (u_gold.was_aborting_q == u_gate.was_aborting_q);
    assert (u_gold.abort_q == u_gate.abort_q);
    assert (u_gold.quiet_q == u_gate.quiet_q);
    assert (u_gold.abort_prod_q == u_gate.abort_prod_q);
  end

  if (RING == SHM_RING_UCI) begin : g_uci
    always_comb begin
      assert (u_gold.u_desc.g_uci.slot_ok_q == u_gate.u_desc.g_uci.slot_ok_q);
    end
  end

endmodule
