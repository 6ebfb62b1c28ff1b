// =============================================================================
// shm_scl_window.sv
// Two-row read window streaming a slot table
// =============================================================================

module shm_scl_window #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned ROW_W = 5
) (
    input  logic             clk,
    input  logic             rst_ni,
    input  logic             start_i,
    input  logic             advance_i,
    output logic             rd_o,
    output logic [ROW_W-1:0] rd_row_o,
    input  logic [WIDTH-1:0] rd_data_i,
    output logic             valid_o,
    output logic [WIDTH-1:0] current_o,
    output logic [WIDTH-1:0] next_o
);

  logic             current_valid_q;
  logic             next_valid_q;
  logic             pending_q;
  logic [ROW_W-1:0] fetch_row_q;
  logic [WIDTH-1:0] current_q;
  logic [WIDTH-1:0] next_q;

  // one read in flight, refilled as soon as the consumer leaves a row
  assign rd_o     = !start_i && !pending_q && (!current_valid_q || !next_valid_q || advance_i);
  assign rd_row_o = fetch_row_q;
  assign valid_o  = current_valid_q && next_valid_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      current_valid_q <= 1'b0;
      next_valid_q    <= 1'b0;
      pending_q       <= 1'b0;
      fetch_row_q     <= '0;
    end else if (start_i) begin
      current_valid_q <= 1'b0;
      next_valid_q    <= 1'b0;
      pending_q       <= 1'b0;
      fetch_row_q     <= '0;
    end else begin
      pending_q <= rd_o;
      if (rd_o) begin
        fetch_row_q <= fetch_row_q + 1'b1;
      end
      if (advance_i) begin
        current_valid_q <= next_valid_q;
        next_valid_q    <= 1'b0;
      end
      if (pending_q) begin
        if (!current_valid_q) begin
          current_valid_q <= 1'b1;
        end else begin
          next_valid_q <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (advance_i) begin
      current_q <= next_q;
    end
    if (pending_q) begin
      if (!current_valid_q) begin
        current_q <= rd_data_i;
      end else begin
        next_q <= rd_data_i;
      end
    end
  end

  assign current_o = current_q;
  assign next_o    = next_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  advance_when_full :
  assert property (@(posedge clk) disable iff (!rst_ni) advance_i |-> valid_o && !pending_q);

  fill_in_order :
  assert property (@(posedge clk) disable iff (!rst_ni) next_valid_q |-> current_valid_q);
`endif

endmodule
