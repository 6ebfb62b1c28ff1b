// =============================================================================
// tb_common.sv
// Unit testbench of the common library
// =============================================================================

module tb_common #(
    parameter int BUILD = 0
);

  import shm_pkg::*;

  localparam shm_cfg_t CFG = (BUILD == 0) ? SHM_CFG_LARGE : SHM_CFG_SMALL;

  // LLR stage memory of the engine in this build: flops for the large build,
  // register-file macros for the small one
  localparam int unsigned StageWidth = CFG.num_paths * CFG.fg_per_path * SHM_LLR_W;
  localparam int unsigned StageDepth = (BUILD == 0) ? 6 : 30;

  localparam int unsigned Tests = 14;
  localparam int unsigned WatchdogCycles = 40000;

  // ===========================================================================
  // Clock, reset and watchdog
  // ===========================================================================

  logic        clk;
  logic        rst_ni;
  logic        done   [Tests];
  int          errors [Tests];
  int unsigned cycles;

  initial begin
    clk = 1'b0;
    forever #1ns clk = ~clk;
  end

  // one reset at start and one in mid-traffic
  initial begin
    rst_ni = 1'b0;
    repeat (5) @(posedge clk);
    rst_ni <= 1'b1;
    repeat (1500) @(posedge clk);
    rst_ni <= 1'b0;
    repeat (3) @(posedge clk);
    rst_ni <= 1'b1;
  end

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WatchdogCycles) begin
      $display("FAIL watchdog: not finished after %0d cycles", cycles);
      $fatal(1, "watchdog");
    end
  end

  initial cycles = 0;

  // ===========================================================================
  // Tests
  // ===========================================================================

  tb_common_fifo #(
      .DEPTH       (5),
      .FALL_THROUGH(1'b0)
  ) u_fifo (
      .clk     (clk),
      .rst_ni  (rst_ni),
      .done_o  (done[0]),
      .errors_o(errors[0])
  );

  tb_common_fifo #(
      .DEPTH       (4),
      .FALL_THROUGH(1'b1)
  ) u_fifo_ft (
      .clk     (clk),
      .rst_ni  (rst_ni),
      .done_o  (done[1]),
      .errors_o(errors[1])
  );

  tb_common_fifo #(
      .DEPTH       (1),
      .FALL_THROUGH(1'b0)
  ) u_fifo_one (
      .clk     (clk),
      .rst_ni  (rst_ni),
      .done_o  (done[2]),
      .errors_o(errors[2])
  );

  tb_common_skid u_skid (
      .clk     (clk),
      .rst_ni  (rst_ni),
      .done_o  (done[3]),
      .errors_o(errors[3])
  );

  tb_common_arb #(
      .N(5)
  ) u_arb (
      .clk     (clk),
      .rst_ni  (rst_ni),
      .done_o  (done[4]),
      .errors_o(errors[4])
  );

  // 1R1W: small flops, stage memory of the build, macro tiles in width and depth
  tb_common_ram_1r1w #(
      .DEPTH        (20),
      .WIDTH        (24),
      .FORCE_MACROS (1'b1),
      .EXPECT_MACROS(1'b0)
  ) u_ram_1r1w_small (
      .clk     (clk),
      .rst_ni  (rst_ni),
      .done_o  (done[5]),
      .errors_o(errors[5])
  );

  tb_common_ram_1r1w #(
      .DEPTH        (StageDepth),
      .WIDTH        (StageWidth),
      .MASK_W       (CFG.num_paths),
      .FORCE_MACROS (BUILD != 0),
      .EXPECT_MACROS(BUILD != 0)
  ) u_ram_1r1w_stage (
      .clk     (clk),
      .rst_ni  (rst_ni),
      .done_o  (done[6]),
      .errors_o(errors[6])
  );

  tb_common_ram_1r1w #(
      .DEPTH        (300),
      .WIDTH        (70),
      .MASK_W       (2),
      .FORCE_MACROS (1'b1),
      .EXPECT_MACROS(1'b1)
  ) u_ram_1r1w_tiled (
      .clk     (clk),
      .rst_ni  (rst_ni),
      .done_o  (done[7]),
      .errors_o(errors[7])
  );

  tb_common_ram_1r1w #(
      .DEPTH        (5000),
      .WIDTH        (3),
      .FORCE_MACROS (1'b0),
      .EXPECT_MACROS(1'b0)
  ) u_ram_1r1w_deep (
      .clk     (clk),
      .rst_ni  (rst_ni),
      .done_o  (done[8]),
      .errors_o(errors[8])
  );

  // lanes wider than a flop slice, written bit by bit
  tb_common_ram_1r1w #(
      .DEPTH        (30),
      .WIDTH        (512),
      .MASK_W       (2),
      .FORCE_MACROS (1'b0),
      .EXPECT_MACROS(1'b0)
  ) u_ram_1r1w_wide_lanes (
      .clk     (clk),
      .rst_ni  (rst_ni),
      .done_o  (done[13]),
      .errors_o(errors[13])
  );

  // 1RW: flops, macro tiles of 256 words, one 64-word macro, deep flops
  tb_common_ram_1rw #(
      .DEPTH        (64),
      .WIDTH        (16),
      .FORCE_MACROS (1'b0),
      .EXPECT_MACROS(1'b0)
  ) u_ram_1rw_flops (
      .clk     (clk),
      .rst_ni  (rst_ni),
      .done_o  (done[9]),
      .errors_o(errors[9])
  );

  tb_common_ram_1rw #(
      .DEPTH        (512),
      .WIDTH        (40),
      .FORCE_MACROS (1'b1),
      .EXPECT_MACROS(1'b1)
  ) u_ram_1rw_tiled (
      .clk     (clk),
      .rst_ni  (rst_ni),
      .done_o  (done[10]),
      .errors_o(errors[10])
  );

  tb_common_ram_1rw #(
      .DEPTH        (40),
      .WIDTH        (300),
      .FORCE_MACROS (1'b1),
      .EXPECT_MACROS(1'b1)
  ) u_ram_1rw_wide (
      .clk     (clk),
      .rst_ni  (rst_ni),
      .done_o  (done[11]),
      .errors_o(errors[11])
  );

  tb_common_ram_1rw #(
      .DEPTH        (5000),
      .WIDTH        (2),
      .FORCE_MACROS (1'b1),
      .EXPECT_MACROS(1'b1)
  ) u_ram_1rw_deep (
      .clk     (clk),
      .rst_ni  (rst_ni),
      .done_o  (done[12]),
      .errors_o(errors[12])
  );

  // ===========================================================================
  // Result
  // ===========================================================================

  initial begin
    int total;
    wait (rst_ni === 1'b1);
    forever begin
      bit all_done;
      @(posedge clk);
      all_done = 1'b1;
      foreach (done[i]) all_done &= (done[i] === 1'b1);
      if (all_done) break;
    end
    total = 0;
    foreach (errors[i]) begin
      if (errors[i] != 0) begin
        $display("tb_common: test %0d has %0d errors", i, errors[i]);
      end
      total += errors[i];
    end
    if (total == 0) begin
      $display("PASS");
      $finish;
    end else begin
      $display("FAIL tb_common: %0d errors", total);
      $fatal(1, "tb_common failed");
    end
  end

endmodule
