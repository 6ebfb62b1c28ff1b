// =============================================================================
// shm_arb_prio.sv
// Fixed-priority arbiter, lowest index first
// =============================================================================

module shm_arb_prio #(
    parameter int unsigned N    = 4,
    localparam int unsigned IdxW = (N > 1) ? $clog2(N) : 1
) (
    input  logic [   N-1:0] req_i,
    output logic [   N-1:0] gnt_o,
    output logic            gnt_valid_o,
    output logic [IdxW-1:0] gnt_idx_o
);

  always_comb begin
    gnt_o     = '0;
    gnt_idx_o = '0;
    for (int i = N - 1; i >= 0; i--) begin
      if (req_i[i]) begin
        gnt_o     = '0;
        gnt_o[i]  = 1'b1;
        gnt_idx_o = IdxW'(i);
      end
    end
  end

  assign gnt_valid_o = |req_i;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  always_comb begin
    assert ($onehot0(gnt_o))
    else $error("shm_arb_prio: grant not one-hot");
    assert ((gnt_o & ~req_i) == '0)
    else $error("shm_arb_prio: grant without request");
  end
`endif

endmodule
