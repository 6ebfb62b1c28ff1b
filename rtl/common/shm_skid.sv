// =============================================================================
// shm_skid.sv
// Valid/ready register slice at full throughput
// =============================================================================

module shm_skid #(
    parameter int unsigned WIDTH = 8,
    parameter type         T     = logic [WIDTH-1:0]
) (
    input  logic clk,
    input  logic rst_ni,
    input  logic in_valid_i,
    output logic in_ready_o,
    input  T     in_data_i,
    output logic out_valid_o,
    input  logic out_ready_i,
    output T     out_data_o
);

  // ===========================================================================
  // Output and skid registers
  // ===========================================================================

  logic out_valid_q;
  logic skid_valid_q;
  T     out_data_q;
  T     skid_data_q;

  // Ready is registered: the skid register catches the one word that arrives
  // in the cycle after the output stalls.
  assign in_ready_o  = !skid_valid_q;
  assign out_valid_o = out_valid_q;
  assign out_data_o  = out_data_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q  <= 1'b0;
      skid_valid_q <= 1'b0;
    end else if (!out_valid_q || out_ready_i) begin
      out_valid_q  <= skid_valid_q || in_valid_i;
      skid_valid_q <= 1'b0;
    end else if (in_valid_i && in_ready_o) begin
      skid_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!out_valid_q || out_ready_i) begin
      out_data_q <= skid_valid_q ? skid_data_q : in_data_i;
    end
    if (in_valid_i && in_ready_o) begin
      skid_data_q <= in_data_i;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  out_hold :
  assert property (@(posedge clk) disable iff (!rst_ni)
      out_valid_o && !out_ready_i |=> out_valid_o && $stable(
      out_data_o
  ));

  skid_only_on_stall :
  assert property (@(posedge clk) disable iff (!rst_ni) skid_valid_q |-> out_valid_q);
`endif

endmodule
