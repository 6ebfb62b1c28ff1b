// =============================================================================
// tb_common_ram_1r1w.sv
// Random read/write check of one 1R1W wrapper shape
// =============================================================================

// Testbench bookkeeping (counts, queues, expected values and model state) is
// updated with blocking assignments in clocked processes.
/* verilator lint_off BLKSEQ */

module tb_common_ram_1r1w #(
    parameter int unsigned DEPTH         = 32,
    parameter int unsigned WIDTH         = 32,
    parameter int unsigned MASK_W        = 1,
    parameter bit          FORCE_MACROS  = 1'b0,
    parameter bit          EXPECT_MACROS = 1'b0,
    parameter int unsigned CYCLES        = 3000
) (
    input  logic clk,
    input  logic rst_ni,
    output logic done_o,
    output int   errors_o
);

  localparam int unsigned AddrW = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int unsigned LaneW = WIDTH / MASK_W;

  logic              wr_en;
  logic [ AddrW-1:0] wr_addr;
  logic [MASK_W-1:0] wr_mask;
  logic [ WIDTH-1:0] wr_data;
  logic              rd_en;
  logic [ AddrW-1:0] rd_addr;
  logic [ WIDTH-1:0] rd_data;

  shm_ram_1r1w #(
      .DEPTH       (DEPTH),
      .WIDTH       (WIDTH),
      .MASK_W      (MASK_W),
      .FORCE_MACROS(FORCE_MACROS)
  ) u_dut (
      .clk      (clk),
      .rst_ni   (rst_ni),
      .wr_en_i  (wr_en),
      .wr_addr_i(wr_addr),
      .wr_mask_i(wr_mask),
      .wr_data_i(wr_data),
      .rd_en_i  (rd_en),
      .rd_addr_i(rd_addr),
      .rd_data_o(rd_data)
  );

  // ===========================================================================
  // Stimulus and reference
  // ===========================================================================

  logic        [WIDTH-1:0] model        [DEPTH];
  logic        [WIDTH-1:0] expect_data;
  logic                    expect_valid;
  int unsigned             cycle;
  int unsigned             reads;
  int unsigned             collisions;

  initial begin
    errors_o     = 0;
    done_o       = 1'b0;
    cycle        = 0;
    reads        = 0;
    collisions   = 0;
    expect_valid = 1'b0;
    wr_en        = 1'b0;
    rd_en        = 1'b0;
    wr_addr      = '0;
    rd_addr      = '0;
    wr_mask      = '0;
    wr_data      = '0;
    if (u_dut.UseMacros != EXPECT_MACROS) begin
      $display("tb_common_ram_1r1w %0dx%0d: mapped to %s", DEPTH, WIDTH,
               u_dut.UseMacros ? "macros" : "flops");
      errors_o++;
    end
  end

  task automatic check(input bit ok, input string what);
    if (!ok) begin
      errors_o++;
      if (errors_o < 10) begin
        $display("tb_common_ram_1r1w %0dx%0d macros=%0d cycle %0d: %s", DEPTH, WIDTH, FORCE_MACROS,
                 cycle, what);
      end
    end
  endtask

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int b = 0; b < WIDTH; b += 32) begin
      word = (word << 32) | WIDTH'($urandom);
    end
    return word;
  endfunction

  // Every word is written once in full before random traffic starts.
  always @(negedge clk) begin
    if (!rst_ni) begin
      wr_en <= 1'b0;
      rd_en <= 1'b0;
    end else if (!done_o) begin
      if (cycle < DEPTH) begin
        wr_en   <= 1'b1;
        wr_addr <= AddrW'(cycle);
        wr_mask <= '1;
        rd_en   <= 1'b0;
      end else begin
        logic [AddrW-1:0] next_wr_addr;
        next_wr_addr = AddrW'($urandom_range(DEPTH - 1));
        wr_en   <= 1'($urandom_range(1));
        wr_addr <= next_wr_addr;
        wr_mask <= MASK_W'($urandom);
        rd_en   <= $urandom_range(2) != 0;
        if ($urandom_range(3) == 0) begin
          rd_addr <= next_wr_addr;
        end else begin
          rd_addr <= AddrW'($urandom_range(DEPTH - 1));
        end
      end
      wr_data <= random_word();
      cycle++;
      if (cycle >= DEPTH + CYCLES) begin
        check(reads > CYCLES / 2 && collisions > 0, $sformatf(
              "weak stimulus: %0d reads, %0d collisions", reads, collisions));
        wr_en  <= 1'b0;
        rd_en  <= 1'b0;
        done_o <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_ni) begin
      expect_valid <= 1'b0;
    end else if (!done_o) begin
      if (expect_valid) begin
        check(rd_data == expect_data, $sformatf("read data %h, expected %h", rd_data, expect_data));
      end
      if (rd_en) begin
        // the old word, also when the same address is written now
        expect_data  <= model[rd_addr];
        expect_valid <= 1'b1;
        reads++;
        if (wr_en && wr_addr == rd_addr) begin
          collisions++;
        end
      end
      if (wr_en) begin
        for (int lane = 0; lane < MASK_W; lane++) begin
          if (wr_mask[lane]) begin
            model[wr_addr][lane*LaneW+:LaneW] = wr_data[lane*LaneW+:LaneW];
          end
        end
      end
    end
  end

endmodule
