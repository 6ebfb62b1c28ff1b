// =============================================================================
// tb_gate_reset.sv
// Control outputs of the netlist known after reset
// =============================================================================

module tb_gate_reset
  import shm_pkg::*;
();

  localparam int unsigned ResetCycles = 8;
  localparam int unsigned CheckCycles = 64;
  localparam int unsigned HalfPeriod = 5;

  logic                 clk;
  logic                 rst_ni;
  shm_axi_req_t         axi_req;
  shm_axi_rsp_t         axi_rsp;
  shm_lite_req_t        lite_req;
  shm_lite_rsp_t        lite_rsp;
  logic                 irq;
  logic          [10:0] controls;
  int unsigned          errors;

  shm_syn_top u_netlist (
      .clk       (clk),
      .rst_ni    (rst_ni),
      .axi_req_o (axi_req),
      .axi_rsp_i (axi_rsp),
      .lite_req_i(lite_req),
      .lite_rsp_o(lite_rsp),
      .irq_o     (irq)
  );

  assign controls = {
    axi_req.aw_valid,
    axi_req.w_valid,
    axi_req.b_ready,
    axi_req.ar_valid,
    axi_req.r_ready,
    lite_rsp.aw_ready,
    lite_rsp.w_ready,
    lite_rsp.b_valid,
    lite_rsp.ar_ready,
    lite_rsp.r_valid,
    irq
  };

  // Clock
  initial begin
    clk = 1'b0;
    forever #HalfPeriod clk = ~clk;
  end

  // Reset from unknown state, then idle ports
  initial begin
    errors   = 0;
    axi_rsp  = '0;
    lite_req = '0;
    rst_ni   = 1'bx;
    @(negedge clk);

    // A netlist that starts known would pass without showing anything.
    if (!$isunknown(controls)) begin
      errors++;
      $display("FAIL control outputs known before reset: %b", controls);
    end

    // Every valid and ready output is low while reset is held.
    rst_ni = 1'b0;
    repeat (ResetCycles) begin
      @(negedge clk);
      if (controls !== '0) begin
        errors++;
        $display("FAIL control outputs in reset: %b", controls);
      end
    end
    rst_ni = 1'b1;

    // Every control output is checked in the first cycles out of reset.
    for (int unsigned cycle = 0; cycle < CheckCycles; cycle++) begin
      @(negedge clk);
      if ($isunknown(controls)) begin
        errors++;
        $display("FAIL cycle %0d after reset: control outputs %b", cycle, controls);
      end
    end

    if (errors == 0) begin
      $display("control outputs known for %0d cycles after reset: %b", CheckCycles, controls);
      $display("PASS");
    end else begin
      $error("%0d cycles with unknown control outputs", errors);
    end
    $finish;
  end

endmodule
