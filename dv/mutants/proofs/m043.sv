// =============================================================================
// m043.sv
// Reset miter of the pool with stop_tag_q[1] left unreset
// =============================================================================

module shm_mutant_m043
  import shm_pkg::*;
#(
    parameter int BUILD = 0
) (
    input logic                         clk,
    input logic                         rst_ni,
    input logic                         abort_i,
    input logic                         in_valid_i,
    input shm_dec_job_t                 in_job_i,
    input logic                         in_ctx_i,
    input logic         [SHM_WIN_W-1:0] tail_i,
    input logic         [          1:0] stop_i,
    input logic         [          1:0] failed_i,
    input logic                         stop_valid_i,
    input logic                         stop_ctx_i,
    input logic         [SHM_WIN_W-1:0] stop_tag_i,
    input logic                         pick_take_i
);

  localparam shm_cfg_t CFG = (BUILD == 0) ? SHM_CFG_LARGE : SHM_CFG_SMALL;

  // ===========================================================================
  // Both copies
  // ===========================================================================

  typedef struct packed {
    logic                 busy;
    logic                 in_ready;
    logic                 flush_valid;
    logic [SHM_WIN_W-1:0] flush_tag;
    logic                 pick_valid;
    shm_dec_job_t         pick_job;
  } pool_out_t;

  pool_out_t gold;
  pool_out_t gate;

  shm_search_pool #(
      .CFG(CFG)
  ) u_gold (
      .clk          (clk),
      .rst_ni       (rst_ni),
      .abort_i      (abort_i),
      .busy_o       (gold.busy),
      .in_valid_i   (in_valid_i),
      .in_ready_o   (gold.in_ready),
      .in_job_i     (in_job_i),
      .in_ctx_i     (in_ctx_i),
      .tail_i       (tail_i),
      .stop_i       (stop_i),
      .failed_i     (failed_i),
      .stop_valid_i (stop_valid_i),
      .stop_ctx_i   (stop_ctx_i),
      .stop_tag_i   (stop_tag_i),
      .flush_valid_o(gold.flush_valid),
      .flush_tag_o  (gold.flush_tag),
      .pick_valid_o (gold.pick_valid),
      .pick_take_i  (pick_take_i),
      .pick_job_o   (gold.pick_job)
  );

  shm_search_pool_mutant #(
      .CFG(CFG)
  ) u_gate (
      .clk          (clk),
      .rst_ni       (rst_ni),
      .abort_i      (abort_i),
      .busy_o       (gate.busy),
      .in_valid_i   (in_valid_i),
      .in_ready_o   (gate.in_ready),
      .in_job_i     (in_job_i),
      .in_ctx_i     (in_ctx_i),
      .tail_i       (tail_i),
      .stop_i       (stop_i),
      .failed_i     (failed_i),
      .stop_valid_i (stop_valid_i),
      .stop_ctx_i   (stop_ctx_i),
      .stop_tag_i   (stop_tag_i),
      .flush_valid_o(gate.flush_valid),
      .flush_tag_o  (gate.flush_tag),
      .pick_valid_o (gate.pick_valid),
      .pick_take_i  (pick_take_i),
      .pick_job_o   (gate.pick_job)
  );

  // ===========================================================================
  // Reset and stop flags
  // ===========================================================================

  logic       first_q = 1'b1;
  logic [1:0] stop_was_q = '0;
  logic [1:0] stop_hit_q = '0;

  always_ff @(posedge clk) begin
    first_q    <= 1'b0;
    stop_was_q <= stop_i;
    for (int c = 0; c < 2; c++) begin
      stop_hit_q[c] <= rst_ni && stop_valid_i && (stop_ctx_i == c[0]);
    end
  end

  // The job fields have no reset and power up alike in both copies. The stop
  // flags are stop_q of shm_search. They are cleared by reset and set only on
  // the clock edge of a stop of their own set, the edge on which the pool
  // loads that set's tag.
  always_comb begin
    if (first_q) begin
      assume (!rst_ni);
      assume (u_gold.job_q == u_gate.job_q);
    end
    if (!rst_ni) begin
      assume (stop_i == '0);
    end
    for (int c = 0; c < 2; c++) begin
      if (stop_i[c] && !stop_was_q[c]) begin
        assume (stop_hit_q[c]);
      end
    end
  end

  // ===========================================================================
  // Compare
  // ===========================================================================

  always_comb begin
    assert (gold == gate);
  end

  // Every register is equal in both copies, but for the tag of set 1, which
  // the gate copy does not reset and which is read only while its flag is set.
  always_comb begin
    assert (u_gold.stop_tag_q[0] == u_gate.stop_tag_q[0]);
    assert (!stop_i[1] || (u_gold.stop_tag_q[1] == u_gate.stop_tag_q[1]));
    assert (u_gold.valid_q == u_gate.valid_q);
    assert (u_gold.ctx_q == u_gate.ctx_q);
    assert (u_gold.older_q == u_gate.older_q);
    assert (u_gold.job_q == u_gate.job_q);
    assert (u_gold.pick_valid_q == u_gate.pick_valid_q);
    assert (u_gold.pick_idx_q == u_gate.pick_idx_q);
  end

endmodule

// =============================================================================
// Stop flags of shm_search
// =============================================================================

// The stop flag rule that the miter assumes, checked on shm_search. Every
// input port but the clock and the reset is left open, and the prover drives
// an open input freely in every cycle.
module shm_mutant_m043_stop
  import shm_pkg::*;
#(
    parameter int BUILD = 0
) (
    input logic clk,
    input logic rst_ni
);

  localparam shm_cfg_t CFG = (BUILD == 0) ? SHM_CFG_LARGE : SHM_CFG_SMALL;

  shm_search #(
      .CFG(CFG)
  ) u_search (
      .clk   (clk),
      .rst_ni(rst_ni)
  );

  logic       first_q = 1'b1;
  logic [1:0] stop;
  logic [1:0] stop_was_q = '0;
  logic [1:0] stop_hit_q = '0;

  assign stop = u_search.u_pool.stop_i;

  always_ff @(posedge clk) begin
    first_q    <= 1'b0;
    stop_was_q <= stop;
    for (int c = 0; c < 2; c++) begin
      stop_hit_q[c] <= rst_ni && u_search.u_pool.stop_valid_i && (u_search.u_pool.stop_ctx_i == c[0]);
    end
  end

  always_comb begin
    if (first_q) begin
      assume (!rst_ni);
    end
    if (!rst_ni) begin
      assert (stop == '0);
    end
    for (int c = 0; c < 2; c++) begin
      if (stop[c] && !stop_was_q[c]) begin
        assert (stop_hit_q[c]);
      end
    end
  end

endmodule
