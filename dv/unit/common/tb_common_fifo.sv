// =============================================================================
// tb_common_fifo.sv
// Random push/pop check of one FIFO configuration
// =============================================================================

// Testbench bookkeeping (counts, queues, expected values and model state) is
// updated with blocking assignments in clocked processes.
/* verilator lint_off BLKSEQ */

module tb_common_fifo #(
    parameter int unsigned DEPTH        = 4,
    parameter bit          FALL_THROUGH = 1'b0,
    parameter int unsigned CYCLES       = 4000
) (
    input  logic clk,
    input  logic rst_ni,
    output logic done_o,
    output int   errors_o
);

  localparam int unsigned CountW = $clog2(DEPTH + 1);

  typedef struct packed {
    logic [3:0]  tag;
    logic [11:0] value;
  } word_t;

  logic               flush;
  logic               in_valid;
  logic               in_ready;
  word_t              in_data;
  logic               out_valid;
  logic               out_ready;
  word_t              out_data;
  logic  [CountW-1:0] count;
  logic               full;
  logic               empty;

  shm_fifo #(
      .T           (word_t),
      .DEPTH       (DEPTH),
      .FALL_THROUGH(FALL_THROUGH)
  ) u_dut (
      .clk        (clk),
      .rst_ni     (rst_ni),
      .flush_i    (flush),
      .in_valid_i (in_valid),
      .in_ready_o (in_ready),
      .in_data_i  (in_data),
      .out_valid_o(out_valid),
      .out_ready_i(out_ready),
      .out_data_o (out_data),
      .count_o    (count),
      .full_o     (full),
      .empty_o    (empty)
  );

  // ===========================================================================
  // Stimulus and scoreboard
  // ===========================================================================

  word_t       model      [$];
  int unsigned cycle;
  int unsigned push_pct;
  int unsigned pop_pct;
  int unsigned seen_full;
  int unsigned seen_empty;
  int unsigned popped;

  initial begin
    errors_o   = 0;
    done_o     = 1'b0;
    cycle      = 0;
    seen_full  = 0;
    seen_empty = 0;
    popped     = 0;
    flush      = 1'b0;
    in_valid   = 1'b0;
    in_data    = '0;
    out_ready  = 1'b0;
    push_pct   = 50;
    pop_pct    = 50;
  end

  task automatic check(input bit ok, input string what);
    if (!ok) begin
      errors_o++;
      if (errors_o < 10) begin
        $display("tb_common_fifo DEPTH=%0d FT=%0d cycle %0d: %s", DEPTH, FALL_THROUGH, cycle, what);
      end
    end
  endtask

  always @(negedge clk) begin
    if (!rst_ni) begin
      model.delete();
      in_valid  <= 1'b0;
      out_ready <= 1'b0;
      flush     <= 1'b0;
    end else if (!done_o) begin
      // phases that fill, drain and mix
      if (cycle % 200 == 0) begin
        case ($urandom_range(
            2
        ))
          0: begin
            push_pct = 90;
            pop_pct  = 20;
          end
          1: begin
            push_pct = 20;
            pop_pct  = 90;
          end
          default: begin
            push_pct = 60;
            pop_pct  = 60;
          end
        endcase
      end
      in_valid  <= ($urandom_range(99) < push_pct);
      in_data   <= word_t'($urandom);
      out_ready <= ($urandom_range(99) < pop_pct);
      flush     <= ($urandom_range(999) == 0);
      cycle++;
      if (cycle >= CYCLES) begin
        check(seen_full != 0 && seen_empty != 0 && popped >= CYCLES / 8, $sformatf(
              "weak stimulus: full %0d, empty %0d, popped %0d", seen_full, seen_empty, popped));
        in_valid  <= 1'b0;
        out_ready <= 1'b0;
        done_o    <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_ni && !done_o) begin
      check(full == (count == CountW'(DEPTH)), "full flag disagrees with count");
      check(empty == (count == '0), "empty flag disagrees with count");
      check(in_ready == !full, "ready while full");
      if (FALL_THROUGH) begin
        check(out_valid == (model.size() != 0 || in_valid), "fall-through valid");
      end else begin
        check(out_valid == (model.size() != 0), "output valid disagrees with model");
      end
      check(int'(count) == model.size(), $sformatf("count %0d, model %0d", count, model.size()));
      seen_full += full;
      seen_empty += empty;

      if (flush) begin
        model.delete();
      end else begin
        if (in_valid && in_ready) begin
          model.push_back(in_data);
        end
        if (out_valid && out_ready) begin
          if (model.size() == 0) begin
            check(0, "pop from empty model");
          end else begin
            check(out_data == model[0], $sformatf("order: got %h, expected %h", out_data, model[0]
                  ));
            void'(model.pop_front());
            popped++;
          end
        end
      end
    end
  end

endmodule
