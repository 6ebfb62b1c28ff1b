// =============================================================================
// tb_common_skid.sv
// Ordering and throughput check of the register slice
// =============================================================================

// Testbench bookkeeping (counts, queues, expected values and model state) is
// updated with blocking assignments in clocked processes.
/* verilator lint_off BLKSEQ */

module tb_common_skid #(
    parameter int unsigned CYCLES = 4000
) (
    input  logic clk,
    input  logic rst_ni,
    output logic done_o,
    output int   errors_o
);

  logic        in_valid;
  logic        in_ready;
  logic [15:0] in_data;
  logic        out_valid;
  logic        out_ready;
  logic [15:0] out_data;

  shm_skid #(
      .WIDTH(16)
  ) u_dut (
      .clk        (clk),
      .rst_ni     (rst_ni),
      .in_valid_i (in_valid),
      .in_ready_o (in_ready),
      .in_data_i  (in_data),
      .out_valid_o(out_valid),
      .out_ready_i(out_ready),
      .out_data_o (out_data)
  );

  // ===========================================================================
  // Stimulus and scoreboard
  // ===========================================================================

  logic        [15:0] model        [$];
  logic        [15:0] next_value;
  int unsigned        cycle;
  int unsigned        streaming;
  int unsigned        stream_moves;
  logic               in_taken;

  initial begin
    errors_o     = 0;
    done_o       = 1'b0;
    cycle        = 0;
    in_valid     = 1'b0;
    in_data      = '0;
    out_ready    = 1'b0;
    next_value   = '0;
    stream_moves = 0;
    in_taken     = 1'b0;
  end

  task automatic check(input bit ok, input string what);
    if (!ok) begin
      errors_o++;
      if (errors_o < 10) begin
        $display("tb_common_skid cycle %0d: %s", cycle, what);
      end
    end
  endtask

  // The last quarter streams at full rate to measure throughput.
  assign streaming = (cycle >= CYCLES * 3 / 4) ? 1 : 0;

  always @(negedge clk) begin
    if (!rst_ni) begin
      model.delete();
      in_valid  <= 1'b0;
      out_ready <= 1'b0;
    end else if (!done_o) begin
      // a producer holds its word until it is taken
      if (!in_valid || in_taken) begin
        in_valid <= streaming != 0 || $urandom_range(1) == 1;
        in_data  <= next_value;
      end
      out_ready <= streaming != 0 || $urandom_range(2) != 0;
      cycle++;
      if (cycle >= CYCLES) begin
        check(stream_moves + 4 >= CYCLES / 4, $sformatf(
              "throughput: %0d moves in %0d streaming cycles", stream_moves, CYCLES / 4));
        in_valid  <= 1'b0;
        out_ready <= 1'b0;
        done_o    <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    in_taken <= rst_ni && in_valid && in_ready;
    if (rst_ni && !done_o) begin
      if (in_valid && in_ready) begin
        model.push_back(in_data);
        next_value <= next_value + 1'b1;
      end
      if (out_valid && out_ready) begin
        stream_moves <= stream_moves + streaming;
        if (model.size() == 0) begin
          check(0, "output without input");
        end else begin
          check(out_data == model[0], $sformatf("got %h, expected %h", out_data, model[0]));
          void'(model.pop_front());
        end
      end
    end
  end

endmodule
