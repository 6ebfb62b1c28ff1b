// =============================================================================
// shm_fv_bind_regs.sv
// Job tracker progress assertion for simulation
// =============================================================================

module shm_fv_ring_check
  import shm_pkg::*;
#(
    parameter int unsigned RING  = 0,
    parameter int unsigned BOUND = 60
) (
    input logic                           clk,
    input logic                           rst_ni,
    input logic                           fetch_valid_o,
    input logic                           fetch_grant_i,
    input logic                           cancel_i,
    input logic                           issued_i,
    input logic                           beat_valid_i,
    input logic                           job_valid_o,
    input logic                           job_ready_i,
    input logic                           result_valid_i,
    input logic                           head_valid_o,
    input logic                           head_pop_i,
    input logic                           abort_o,
    input logic                           aborting_o,
    input logic                           busy_i,
    input logic [              2:0][15:0] fence_prod_i,
    input logic [              2:0][15:0] fence_done_i,
    input logic [     SHM_RJOB_W:0]       head_q,
    input logic [     SHM_RJOB_W:0]       tail_q,
    input logic [              1:0]       slot_busy_q,
    input logic [              1:0]       slot_done_q,
    input logic [              1:0]       slot_sent_q,
    input logic [SHM_RING_JOBS-1:0]       ent_wait_q
);

  // The latencies of the progress proof. The bound is checked only while the
  // simulated environment has kept to every one of them since the tracker
  // was last idle, because it holds for those latencies only.
  localparam int unsigned GrantWait = 1;
  localparam int unsigned IssueWait = 1;
  localparam int unsigned BeatWait = 1;
  localparam int unsigned JobWait = 1;
  localparam int unsigned ResultWait = 2;
  localparam int unsigned PopWait = 1;
  localparam int unsigned QuietWait = 2;

  // ===========================================================================
  // Environment
  // ===========================================================================

  int unsigned      grant_wait_q;
  int unsigned      issue_wait_q;
  int unsigned      beat_wait_q;
  int unsigned      job_wait_q;
  int unsigned      result_wait_q;
  int unsigned      pop_wait_q;
  int unsigned      abort_wait_q;
  int unsigned      wait_q;
  logic             kept_q;
  logic [2:0][15:0] fence_prod_q;

  logic             unsent;
  logic             unanswered;
  logic             held;
  logic             idle;
  logic             late;

  assign unsent     = |(slot_busy_q & ~slot_done_q & ~slot_sent_q);
  assign unanswered = |(slot_busy_q & ~slot_done_q & slot_sent_q);
  assign held       = |ent_wait_q && !aborting_o;
  assign idle       = head_q == tail_q && slot_busy_q == '0 && !aborting_o;

  // an answer that the proof's environment would have given by now
  assign late = (grant_wait_q >= GrantWait && fetch_valid_o && !fetch_grant_i)
      || (issue_wait_q >= IssueWait && unsent && !issued_i && !cancel_i)
      || (beat_wait_q >= BeatWait && unanswered && !beat_valid_i)
      || (job_wait_q >= JobWait && job_valid_o && !job_ready_i)
      || (result_wait_q >= ResultWait && held && !result_valid_i)
      || (pop_wait_q >= PopWait && head_valid_o && !head_pop_i)
      || (abort_wait_q >= QuietWait && busy_i)
      || (RING == SHM_RING_MAINT && (fence_done_i != fence_prod_i || fence_prod_i != fence_prod_q));

  always_ff @(posedge clk) fence_prod_q <= fence_prod_i;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      grant_wait_q  <= 0;
      issue_wait_q  <= 0;
      beat_wait_q   <= 0;
      job_wait_q    <= 0;
      result_wait_q <= 0;
      pop_wait_q    <= 0;
      abort_wait_q  <= 0;
      wait_q        <= 0;
      kept_q        <= 1'b0;
    end else begin
      grant_wait_q  <= (fetch_valid_o && !fetch_grant_i) ? grant_wait_q + 1 : 0;
      issue_wait_q  <= (unsent && !issued_i && !cancel_i) ? issue_wait_q + 1 : 0;
      beat_wait_q   <= (unanswered && !beat_valid_i) ? beat_wait_q + 1 : 0;
      job_wait_q    <= (job_valid_o && !job_ready_i) ? job_wait_q + 1 : 0;
      result_wait_q <= (held && !result_valid_i) ? result_wait_q + 1 : 0;
      pop_wait_q    <= (head_valid_o && !head_pop_i) ? pop_wait_q + 1 : 0;
      abort_wait_q  <= abort_o ? abort_wait_q + 1 : 0;
      wait_q        <= (head_q != tail_q && !head_pop_i) ? wait_q + 1 : 0;
      kept_q        <= idle || (kept_q && !late);
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // verilog_format: off
  oldest_closes :
  assert property (@(posedge clk) disable iff (!rst_ni) kept_q |-> wait_q < BOUND);
  // verilog_format: on

endmodule

bind shm_regs_ring shm_fv_ring_check #(
    .RING(RING)
) u_fv_ring_check (
    .clk           (clk),
    .rst_ni        (rst_ni),
    .fetch_valid_o (fetch_valid_o),
    .fetch_grant_i (fetch_grant_i),
    .cancel_i      (cancel_i),
    .issued_i      (issued_i),
    .beat_valid_i  (beat_valid_i),
    .job_valid_o   (job_valid_o),
    .job_ready_i   (job_ready_i),
    .result_valid_i(result_valid_i),
    .head_valid_o  (head_valid_o),
    .head_pop_i    (head_pop_i),
    .abort_o       (abort_o),
    .aborting_o    (aborting_o),
    .busy_i        (busy_i),
    .fence_prod_i  (fence_prod_i),
    .fence_done_i  (fence_done_i),
    .head_q        (head_q),
    .tail_q        (tail_q),
    .slot_busy_q   (slot_busy_q),
    .slot_done_q   (slot_done_q),
    .slot_sent_q   (slot_sent_q),
    .ent_wait_q    (ent_wait_q)
);
