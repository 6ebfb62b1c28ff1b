// =============================================================================
// shm_fv_bind_search.sv
// Reorder window outcome assertions for simulation
// =============================================================================

module shm_fv_window_check
  import shm_pkg::*;
#(
    parameter shm_cfg_t CFG = SHM_CFG_LARGE,
    localparam int unsigned NE = CFG.num_engines,
    localparam int unsigned Depth = CFG.reorder_depth
) (
    input logic                             clk,
    input logic                             rst_ni,
    input logic                             alloc_valid_i,
    input logic            [ SHM_WIN_W-1:0] alloc_tag_o,
    input logic                             flush_valid_i,
    input logic            [ SHM_WIN_W-1:0] flush_tag_i,
    input logic                             res_valid_i   [NE],
    input logic                             res_ready_o   [NE],
    input shm_dec_result_t                  res_i         [NE],
    input logic            [           1:0] failed_i,
    input logic                             retire,
    input logic            [ SHM_WIN_W-1:0] head_q,
    input logic            [     Depth-1:0] drop_q,
    input logic            [     Depth-1:0] pbch_q,
    input logic            [     Depth-1:0] ctx_q,
    input logic                             retire_valid_o,
    input logic                             hit_valid_o,
    input logic                             overflow_valid_o,
    input logic                             fail_valid_o
);

  // ===========================================================================
  // What each entry was told
  // ===========================================================================

  logic [Depth-1:0] answered_q;
  logic [Depth-1:0] got_hit_q;
  logic [Depth-1:0] got_err_q;
  logic [Depth-1:0] flushed_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      answered_q <= '0;
      got_hit_q  <= '0;
      got_err_q  <= '0;
      flushed_q  <= '0;
    end else begin
      for (int e = 0; e < NE; e++) begin
        if (res_valid_i[e] && res_ready_o[e] && !res_i[e].aborted) begin
          answered_q[res_i[e].tag] <= 1'b1;
          got_hit_q[res_i[e].tag]  <= res_i[e].status == SHM_DEC_HIT;
          got_err_q[res_i[e].tag]  <= res_i[e].status == SHM_DEC_LLR_ERR;
        end
      end
      if (flush_valid_i) flushed_q[flush_tag_i] <= 1'b1;
      if (alloc_valid_i) begin
        answered_q[alloc_tag_o] <= 1'b0;
        got_hit_q[alloc_tag_o]  <= 1'b0;
        got_err_q[alloc_tag_o]  <= 1'b0;
        flushed_q[alloc_tag_o]  <= 1'b0;
      end
    end
  end

  logic kept;

  assign kept = retire && !drop_q[head_q];

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // verilog_format: off
  outcome_search_record :
  assert property (@(posedge clk) disable iff (!rst_ni)
      kept && !pbch_q[head_q] |-> retire_valid_o);

  outcome_hit :
  assert property (@(posedge clk) disable iff (!rst_ni)
      kept && (hit_valid_o || overflow_valid_o) |-> got_hit_q[head_q] && !failed_i[ctx_q[head_q]]);

  outcome_llr_error :
  assert property (@(posedge clk) disable iff (!rst_ni)
      kept && fail_valid_o |-> got_err_q[head_q] && !failed_i[ctx_q[head_q]]);

  outcome_flushed :
  assert property (@(posedge clk) disable iff (!rst_ni)
      kept && flushed_q[head_q] |-> !answered_q[head_q] && !hit_valid_o && !fail_valid_o);

  outcome_answered :
  assert property (@(posedge clk) disable iff (!rst_ni)
      kept && !flushed_q[head_q] |-> answered_q[head_q]);
  // verilog_format: on

endmodule

bind shm_search_window shm_fv_window_check #(
    .CFG(CFG)
) u_fv_window_check (
    .clk             (clk),
    .rst_ni          (rst_ni),
    .alloc_valid_i   (alloc_valid_i),
    .alloc_tag_o     (alloc_tag_o),
    .flush_valid_i   (flush_valid_i),
    .flush_tag_i     (flush_tag_i),
    .res_valid_i     (res_valid_i),
    .res_ready_o     (res_ready_o),
    .res_i           (res_i),
    .failed_i        (failed_i),
    .retire          (retire),
    .head_q          (head_q),
    .drop_q          (drop_q),
    .pbch_q          (pbch_q),
    .ctx_q           (ctx_q),
    .retire_valid_o  (retire_valid_o),
    .hit_valid_o     (hit_valid_o),
    .overflow_valid_o(overflow_valid_o),
    .fail_valid_o    (fail_valid_o)
);
