// =============================================================================
// shm_arb_rr.sv
// Round-robin arbiter holding its grant until accepted
// =============================================================================

module shm_arb_rr #(
    parameter int unsigned N    = 4,
    localparam int unsigned IdxW = (N > 1) ? $clog2(N) : 1
) (
    input  logic            clk,
    input  logic            rst_ni,
    input  logic [   N-1:0] req_i,
    output logic [   N-1:0] gnt_o,
    output logic            gnt_valid_o,
    output logic [IdxW-1:0] gnt_idx_o,
    input  logic            gnt_ready_i
);

  // ===========================================================================
  // Priority pointer and hold
  // ===========================================================================

  // next_q has one bit set: the requester that has priority next
  logic [N-1:0] next_q;
  logic         hold_q;
  logic [N-1:0] hold_gnt_q;

  logic [N-1:0] above;
  logic [N-1:0] pick_above;
  logic [N-1:0] pick_all;
  logic [N-1:0] pick;
  logic [N-1:0] pick_rotated;

  // requests at or above the pointer win over those below it
  always_comb begin
    above = '0;
    for (int i = 0; i < N; i++) begin
      for (int j = 0; j <= i; j++) begin
        if (next_q[j]) begin
          above[i] = 1'b1;
        end
      end
    end
  end

  // lowest requester at or above the pointer, else the lowest of all
  always_comb begin
    pick_above = '0;
    pick_all   = '0;
    for (int i = N - 1; i >= 0; i--) begin
      if (req_i[i] && above[i]) begin
        pick_above    = '0;
        pick_above[i] = 1'b1;
      end
      if (req_i[i]) begin
        pick_all    = '0;
        pick_all[i] = 1'b1;
      end
    end
  end

  assign pick        = (|(req_i & above)) ? pick_above : pick_all;

  // A stalled grant stays on the same requester, so a later request of higher
  // priority never changes a request that the consumer already sees.
  assign gnt_o       = hold_q ? hold_gnt_q : pick;
  assign gnt_valid_o = |gnt_o;

  always_comb begin
    gnt_idx_o = '0;
    for (int i = 0; i < N; i++) begin
      if (gnt_o[i]) begin
        gnt_idx_o = IdxW'(i);
      end
    end
  end

  if (N > 1) begin : g_rotate
    assign pick_rotated = {gnt_o[N-2:0], gnt_o[N-1]};
  end else begin : g_single
    assign pick_rotated = gnt_o;
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      next_q     <= N'(1);
      hold_q     <= 1'b0;
      hold_gnt_q <= '0;
    end else if (gnt_valid_o && gnt_ready_i) begin
      next_q <= pick_rotated;
      hold_q <= 1'b0;
    end else if (gnt_valid_o) begin
      hold_q     <= 1'b1;
      hold_gnt_q <= gnt_o;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  grant_onehot :
  assert property (@(posedge clk) disable iff (!rst_ni) $onehot0(gnt_o));

  pointer_onehot :
  assert property (@(posedge clk) disable iff (!rst_ni) $onehot(next_q));

  // requesters must keep their request up until it is granted and accepted
  grant_held :
  assert property (@(posedge clk) disable iff (!rst_ni) gnt_valid_o && !gnt_ready_i |=> $stable(
      gnt_o
  ));

  grant_requested :
  assert property (@(posedge clk) disable iff (!rst_ni) (gnt_o & ~req_i) == '0);
`endif

endmodule
