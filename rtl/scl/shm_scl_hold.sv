// =============================================================================
// shm_scl_hold.sv
// Finished results waiting for the consumer
// =============================================================================

module shm_scl_hold
  import shm_pkg::*;
#(
    parameter int unsigned DEPTH = 2
) (
    input  logic                             clk,
    input  logic                             rst_ni,
    input  logic                             push_i,
    input  logic            [SHM_RING_W-1:0] push_ring_i,
    input  shm_dec_result_t                  push_data_i,
    output logic                             full_o,
    output logic                             spare_o,
    input  logic            [ SHM_RINGS-1:0] abort_i,
    output logic                             out_valid_o,
    input  logic                             out_ready_i,
    output shm_dec_result_t                  out_data_o,
    output logic            [ SHM_RINGS-1:0] busy_o
);

  localparam int unsigned PtrW = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  logic            [DEPTH-1:0]                 valid_q;
  logic            [DEPTH-1:0][SHM_RING_W-1:0] ring_q;
  logic            [DEPTH-1:0]                 aborted_q;
  shm_dec_result_t [DEPTH-1:0]                 data_q;

  logic            [DEPTH-1:0]                 aborted;
  logic            [DEPTH-1:0]                 valid_next;
  logic            [DEPTH-1:0][SHM_RING_W-1:0] ring_next;
  logic            [DEPTH-1:0]                 aborted_next;
  shm_dec_result_t [DEPTH-1:0]                 data_next;
  logic                                        pop;

  // An entry of an aborted ring is marked in the first cycle of the abort and
  // stays in place until it is taken, so the consumer sees every result.
  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      aborted[i] = aborted_q[i] || abort_i[ring_q[i]];
    end
  end

  always_comb begin
    out_data_o         = data_q[0];
    out_data_o.aborted = aborted[0];
  end

  assign out_valid_o = valid_q[0];
  assign pop         = out_valid_o && out_ready_i;
  assign full_o      = valid_q[DEPTH-1];

  // room for two more results, counting a result taken in this cycle
  assign spare_o     = !valid_q[DEPTH-2] || (pop && !valid_q[DEPTH-1]);

  // entries close up behind a taken head
  always_comb begin
    int unsigned fill;
    fill         = 0;
    valid_next   = '0;
    ring_next    = ring_q;
    aborted_next = '0;
    data_next    = data_q;
    for (int i = 0; i < DEPTH; i++) begin
      if (valid_q[i] && !(i == 0 && pop)) begin
        valid_next[PtrW'(fill)]   = 1'b1;
        ring_next[PtrW'(fill)]    = ring_q[i];
        aborted_next[PtrW'(fill)] = aborted[i];
        data_next[PtrW'(fill)]    = data_q[i];
        fill                      = fill + 1;
      end
    end
    if (push_i && fill < DEPTH) begin
      valid_next[PtrW'(fill)]   = 1'b1;
      ring_next[PtrW'(fill)]    = push_ring_i;
      aborted_next[PtrW'(fill)] = abort_i[push_ring_i];
      data_next[PtrW'(fill)]    = push_data_i;
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q   <= '0;
      ring_q    <= '0;
      aborted_q <= '0;
    end else begin
      valid_q   <= valid_next;
      ring_q    <= ring_next;
      aborted_q <= aborted_next;
    end
  end

  always_ff @(posedge clk) begin
    data_q <= data_next;
  end

  // an aborted entry keeps its ring busy until it is taken
  always_comb begin
    busy_o = '0;
    for (int i = 0; i < DEPTH; i++) begin
      if (valid_q[i]) busy_o[ring_q[i]] = 1'b1;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  shm_dec_result_t out_fields;

  always_comb begin
    out_fields         = out_data_o;
    out_fields.aborted = 1'b0;
  end

  push_with_room :
  assert property (@(posedge clk) disable iff (!rst_ni) push_i |-> !full_o);

  push_not_aborted :
  assert property (@(posedge clk) disable iff (!rst_ni)
      push_i |-> !abort_i[push_ring_i] && !push_data_i.aborted);

  packed_from_head :
  assert property (@(posedge clk) disable iff (!rst_ni) (valid_q & (valid_q + 1'b1)) == '0);

  // The aborted flag may rise under a waiting result, which is the marking
  // itself. Every other field and the valid hold until the result is taken.
  out_held :
  assert property (@(posedge clk) disable iff (!rst_ni)
      out_valid_o && !out_ready_i |=> out_valid_o && $stable(
      out_fields
  ));

  aborted_kept :
  assert property (@(posedge clk) disable iff (!rst_ni)
      out_valid_o && !out_ready_i && out_data_o.aborted |=> out_data_o.aborted);
`endif

endmodule
