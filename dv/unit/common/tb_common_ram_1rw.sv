// =============================================================================
// tb_common_ram_1rw.sv
// Random access check of one 1RW wrapper shape
// =============================================================================

// Testbench bookkeeping (counts, queues, expected values and model state) is
// updated with blocking assignments in clocked processes.
/* verilator lint_off BLKSEQ */

module tb_common_ram_1rw #(
    parameter int unsigned DEPTH         = 256,
    parameter int unsigned WIDTH         = 32,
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

  logic             en;
  logic             wr_en;
  logic [AddrW-1:0] addr;
  logic [WIDTH-1:0] wr_data;
  logic [WIDTH-1:0] rd_data;

  shm_ram_1rw #(
      .DEPTH       (DEPTH),
      .WIDTH       (WIDTH),
      .FORCE_MACROS(FORCE_MACROS)
  ) u_dut (
      .clk      (clk),
      .rst_ni   (rst_ni),
      .en_i     (en),
      .wr_en_i  (wr_en),
      .addr_i   (addr),
      .wr_data_i(wr_data),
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

  initial begin
    errors_o     = 0;
    done_o       = 1'b0;
    cycle        = 0;
    reads        = 0;
    expect_valid = 1'b0;
    en           = 1'b0;
    wr_en        = 1'b0;
    addr         = '0;
    wr_data      = '0;
    if (u_dut.UseMacros != EXPECT_MACROS) begin
      $display("tb_common_ram_1rw %0dx%0d: mapped to %s", DEPTH, WIDTH,
               u_dut.UseMacros ? "macros" : "flops");
      errors_o++;
    end
  end

  task automatic check(input bit ok, input string what);
    if (!ok) begin
      errors_o++;
      if (errors_o < 10) begin
        $display("tb_common_ram_1rw %0dx%0d macros=%0d cycle %0d: %s", DEPTH, WIDTH, FORCE_MACROS,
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

  always @(negedge clk) begin
    if (!rst_ni) begin
      en <= 1'b0;
    end else if (!done_o) begin
      if (cycle < DEPTH) begin
        en    <= 1'b1;
        wr_en <= 1'b1;
        addr  <= AddrW'(cycle);
      end else begin
        en    <= $urandom_range(3) != 0;
        wr_en <= 1'($urandom_range(1));
        addr  <= AddrW'($urandom_range(DEPTH - 1));
      end
      wr_data <= random_word();
      cycle++;
      if (cycle >= DEPTH + CYCLES) begin
        check(reads > CYCLES / 4, $sformatf("weak stimulus: %0d reads", reads));
        en     <= 1'b0;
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
      if (en && wr_en) begin
        model[addr] = wr_data;
      end else if (en) begin
        expect_data  <= model[addr];
        expect_valid <= 1'b1;
        reads++;
      end
    end
  end

endmodule
