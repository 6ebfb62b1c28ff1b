// =============================================================================
// shm_top.sv
// Synthesized small-build netlist in place of shm_top
// =============================================================================

// Stands in for the RTL top under dv/tb/shm_tb_top.sv, so that the harness
// runs unchanged on the netlist of syn/shm_syn_top.sv at BUILD 1.
module shm_top
  import shm_pkg::*;
#(
    parameter shm_cfg_t CFG = SHM_CFG_SMALL
) (
    input  logic          clk,
    input  logic          rst_ni,
    output shm_axi_req_t  axi_req_o,
    input  shm_axi_rsp_t  axi_rsp_i,
    input  shm_lite_req_t lite_req_i,
    output shm_lite_rsp_t lite_rsp_o,
    output logic          irq_o
);

  shm_syn_top u_netlist (
      .clk       (clk),
      .rst_ni    (rst_ni),
      .axi_req_o (axi_req_o),
      .axi_rsp_i (axi_rsp_i),
      .lite_req_i(lite_req_i),
      .lite_rsp_o(lite_rsp_o),
      .irq_o     (irq_o)
  );

  // The netlist holds the small build alone.
  initial begin
    if (CFG != SHM_CFG_SMALL) begin
      $fatal(1, "shm_top: the gate-level netlist is the small build");
    end
  end

endmodule
