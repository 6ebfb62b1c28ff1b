// =============================================================================
// shm_fifo.sv
// Synchronous FIFO with occupancy count
// =============================================================================

module shm_fifo #(
    parameter  int unsigned WIDTH        = 8,
    parameter  type         T            = logic             [WIDTH-1:0],
    parameter  int unsigned DEPTH        = 4,
    parameter  bit          FALL_THROUGH = 1'b0,
    localparam int unsigned CountW       = $clog2(DEPTH + 1)
) (
    input  logic              clk,
    input  logic              rst_ni,
    input  logic              flush_i,
    input  logic              in_valid_i,
    output logic              in_ready_o,
    input  T                  in_data_i,
    output logic              out_valid_o,
    input  logic              out_ready_i,
    output T                  out_data_o,
    output logic [CountW-1:0] count_o,
    output logic              full_o,
    output logic              empty_o
);

  localparam int unsigned PtrW = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam logic [PtrW-1:0] LastPtr = PtrW'(DEPTH - 1);

  // ===========================================================================
  // Storage and pointers
  // ===========================================================================

  T                  storage  [DEPTH];
  logic [  PtrW-1:0] wr_ptr_q;
  logic [  PtrW-1:0] rd_ptr_q;
  logic [CountW-1:0] count_q;

  logic              push;
  logic              pop;
  logic              bypass;

  assign full_o      = (count_q == CountW'(DEPTH));
  assign empty_o     = (count_q == '0);
  assign count_o     = count_q;
  assign in_ready_o  = !full_o;

  // An empty fall-through FIFO hands the input straight to the output, and
  // nothing is stored when the consumer takes it in the same cycle.
  assign bypass      = FALL_THROUGH && empty_o && in_valid_i;
  assign out_valid_o = !empty_o || bypass;
  assign out_data_o  = (FALL_THROUGH && empty_o) ? in_data_i : storage[rd_ptr_q];

  assign push        = in_valid_i && in_ready_o && !(bypass && out_ready_i);
  assign pop         = out_valid_o && out_ready_i && !bypass;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else if (flush_i) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      if (push) begin
        wr_ptr_q <= (wr_ptr_q == LastPtr) ? '0 : wr_ptr_q + 1'b1;
      end
      if (pop) begin
        rd_ptr_q <= (rd_ptr_q == LastPtr) ? '0 : rd_ptr_q + 1'b1;
      end
      if (push && !pop) begin
        count_q <= count_q + 1'b1;
      end else if (pop && !push) begin
        count_q <= count_q - 1'b1;
      end
    end
  end

  // payload words carry no reset, the count qualifies them
  always_ff @(posedge clk) begin
    if (push) begin
      storage[wr_ptr_q] <= in_data_i;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  if (DEPTH < 1) begin : g_bad_depth
    $fatal(1, "shm_fifo: DEPTH must be at least 1");
  end

  no_overflow :
  assert property (@(posedge clk) disable iff (!rst_ni) full_o |-> !push);

  no_underflow :
  assert property (@(posedge clk) disable iff (!rst_ni) empty_o |-> !pop);

  count_bound :
  assert property (@(posedge clk) disable iff (!rst_ni) count_q <= CountW'(DEPTH));

  out_stable :
  assert property (@(posedge clk) disable iff (!rst_ni)
      out_valid_o && !out_ready_i && !flush_i && !bypass |=> out_valid_o && $stable(
      out_data_o
  ));
`endif

endmodule
