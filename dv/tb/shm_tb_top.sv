// =============================================================================
// shm_tb_top.sv
// Harness wrapper with flattened AXI and AXI-Lite ports
// =============================================================================

module shm_tb_top
  import shm_pkg::*;
#(
    parameter int BUILD = 0
) (
    input  logic                      clk,
    input  logic                      rst_ni,

    // AXI4 write address
    output logic [SHM_AXI_ID_W-1:0]   aw_id,
    output logic [SHM_ADDR_W-1:0]     aw_addr,
    output logic [7:0]                aw_len,
    output logic [2:0]                aw_size,
    output logic [1:0]                aw_burst,
    output logic                      aw_lock,
    output logic [3:0]                aw_cache,
    output logic [2:0]                aw_prot,
    output logic [3:0]                aw_qos,
    output logic                      aw_valid,
    input  logic                      aw_ready,

    // AXI4 write data
    output logic [SHM_AXI_DATA_W-1:0] w_data,
    output logic [SHM_AXI_STRB_W-1:0] w_strb,
    output logic                      w_last,
    output logic                      w_valid,
    input  logic                      w_ready,

    // AXI4 write response
    input  logic [SHM_AXI_ID_W-1:0]   b_id,
    input  logic [1:0]                b_resp,
    input  logic                      b_valid,
    output logic                      b_ready,

    // AXI4 read address
    output logic [SHM_AXI_ID_W-1:0]   ar_id,
    output logic [SHM_ADDR_W-1:0]     ar_addr,
    output logic [7:0]                ar_len,
    output logic [2:0]                ar_size,
    output logic [1:0]                ar_burst,
    output logic                      ar_lock,
    output logic [3:0]                ar_cache,
    output logic [2:0]                ar_prot,
    output logic [3:0]                ar_qos,
    output logic                      ar_valid,
    input  logic                      ar_ready,

    // AXI4 read data
    input  logic [SHM_AXI_ID_W-1:0]   r_id,
    input  logic [SHM_AXI_DATA_W-1:0] r_data,
    input  logic [1:0]                r_resp,
    input  logic                      r_last,
    input  logic                      r_valid,
    output logic                      r_ready,

    // AXI4-Lite slave
    input  logic [31:0]               lite_aw_addr,
    input  logic                      lite_aw_valid,
    output logic                      lite_aw_ready,
    input  logic [31:0]               lite_w_data,
    input  logic [3:0]                lite_w_strb,
    input  logic                      lite_w_valid,
    output logic                      lite_w_ready,
    output logic [1:0]                lite_b_resp,
    output logic                      lite_b_valid,
    input  logic                      lite_b_ready,
    input  logic [31:0]               lite_ar_addr,
    input  logic                      lite_ar_valid,
    output logic                      lite_ar_ready,
    output logic [31:0]               lite_r_data,
    output logic [1:0]                lite_r_resp,
    output logic                      lite_r_valid,
    input  logic                      lite_r_ready,

    output logic                      irq_o,

    // engine idle causes for the throughput tests
    output logic [2:0]                probe_cause0,
    output logic [2:0]                probe_cause1,
    output logic [1:0]                probe_sent,

    // jobs taken for decoding, with their LLR addresses and sizes
    output logic [1:0]                probe_take,
    output logic [SHM_ADDR_W-1:0]     probe_take_addr0,
    output logic [SHM_ADDR_W-1:0]     probe_take_addr1,
    output logic [SHM_A_W-1:0]        probe_take_a0,
    output logic [SHM_A_W-1:0]        probe_take_a1
);

  localparam shm_cfg_t CFG = (BUILD == 1) ? SHM_CFG_SMALL : SHM_CFG_LARGE;

  shm_axi_req_t  axi_req;
  shm_axi_rsp_t  axi_rsp;
  shm_lite_req_t lite_req;
  shm_lite_rsp_t lite_rsp;

  // ===========================================================================
  // Design under test
  // ===========================================================================

  shm_top #(
      .CFG(CFG)
  ) u_dut (
      .clk       (clk),
      .rst_ni    (rst_ni),
      .axi_req_o (axi_req),
      .axi_rsp_i (axi_rsp),
      .lite_req_i(lite_req),
      .lite_rsp_o(lite_rsp),
      .irq_o     (irq_o)
  );

  // ===========================================================================
  // AXI4 master
  // ===========================================================================

  assign aw_id    = axi_req.aw.id;
  assign aw_addr  = axi_req.aw.addr;
  assign aw_len   = axi_req.aw.len;
  assign aw_size  = axi_req.aw.size;
  assign aw_burst = axi_req.aw.burst;
  assign aw_lock  = axi_req.aw.lock;
  assign aw_cache = axi_req.aw.cache;
  assign aw_prot  = axi_req.aw.prot;
  assign aw_qos   = axi_req.aw.qos;
  assign aw_valid = axi_req.aw_valid;
  assign w_data   = axi_req.w.data;
  assign w_strb   = axi_req.w.strb;
  assign w_last   = axi_req.w.last;
  assign w_valid  = axi_req.w_valid;
  assign b_ready  = axi_req.b_ready;
  assign ar_id    = axi_req.ar.id;
  assign ar_addr  = axi_req.ar.addr;
  assign ar_len   = axi_req.ar.len;
  assign ar_size  = axi_req.ar.size;
  assign ar_burst = axi_req.ar.burst;
  assign ar_lock  = axi_req.ar.lock;
  assign ar_cache = axi_req.ar.cache;
  assign ar_prot  = axi_req.ar.prot;
  assign ar_qos   = axi_req.ar.qos;
  assign ar_valid = axi_req.ar_valid;
  assign r_ready  = axi_req.r_ready;

  assign axi_rsp.aw_ready = aw_ready;
  assign axi_rsp.w_ready  = w_ready;
  assign axi_rsp.b.id     = b_id;
  assign axi_rsp.b.resp   = b_resp;
  assign axi_rsp.b_valid  = b_valid;
  assign axi_rsp.ar_ready = ar_ready;
  assign axi_rsp.r.id     = r_id;
  assign axi_rsp.r.data   = r_data;
  assign axi_rsp.r.resp   = r_resp;
  assign axi_rsp.r.last   = r_last;
  assign axi_rsp.r_valid  = r_valid;

  // ===========================================================================
  // AXI4-Lite slave
  // ===========================================================================

  assign lite_req.aw.addr  = lite_aw_addr;
  assign lite_req.aw.prot  = 3'b000;
  assign lite_req.aw_valid = lite_aw_valid;
  assign lite_req.w.data   = lite_w_data;
  assign lite_req.w.strb   = lite_w_strb;
  assign lite_req.w_valid  = lite_w_valid;
  assign lite_req.b_ready  = lite_b_ready;
  assign lite_req.ar.addr  = lite_ar_addr;
  assign lite_req.ar.prot  = 3'b000;
  assign lite_req.ar_valid = lite_ar_valid;
  assign lite_req.r_ready  = lite_r_ready;

  assign lite_aw_ready = lite_rsp.aw_ready;
  assign lite_w_ready  = lite_rsp.w_ready;
  assign lite_b_resp   = lite_rsp.b_resp;
  assign lite_b_valid  = lite_rsp.b_valid;
  assign lite_ar_ready = lite_rsp.ar_ready;
  assign lite_r_data   = lite_rsp.r.data;
  assign lite_r_resp   = lite_rsp.r.resp;
  assign lite_r_valid  = lite_rsp.r_valid;

  // ===========================================================================
  // Engine idle causes
  // ===========================================================================

  // 0 decoding, 1 no slot occupied, 2 slots loading, 3 ready slot with the
  // result buffer full, 4 ready slot waiting to start
  logic [1:0][2:0] cause;
  logic [1:0][SHM_ADDR_W-1:0] take_addr;
  logic [1:0][SHM_A_W-1:0]    take_a;

`ifdef SHM_NETLIST
  // a netlist keeps no engine hierarchy to probe
  assign cause      = '0;
  assign probe_sent = '0;
  assign probe_take = '0;
  assign take_addr  = '0;
  assign take_a     = '0;
`else
  for (genvar e = 0; e < 2; e++) begin : g_probe
    if (e < CFG.num_engines) begin : g_on
      always_comb begin
        if (u_dut.g_engine[e].u_scl.busy) begin
          cause[e] = 3'd0;
        end else if (u_dut.g_engine[e].u_scl.occupied == '0) begin
          cause[e] = 3'd1;
        end else if (u_dut.g_engine[e].u_scl.slot_ready == '0) begin
          cause[e] = 3'd2;
        end else if (u_dut.g_engine[e].u_scl.hold_full) begin
          cause[e] = 3'd3;
        end else begin
          cause[e] = 3'd4;
        end
      end

      assign probe_sent[e] = u_dut.job_valid[e] && u_dut.job_ready[e];

      // taken follows the pick by a cycle, while the slot still holds the job
      logic [$clog2(SHM_SLOTS)-1:0] take_slot;

      always_comb begin
        take_slot = '0;
        for (int s = 0; s < SHM_SLOTS; s++) begin
          if (u_dut.eng_status[e].taken[s]) take_slot = s[$clog2(SHM_SLOTS)-1:0];
        end
      end

      assign probe_take[e] = u_dut.eng_status[e].taken != '0;
      assign take_addr[e]  = u_dut.g_engine[e].u_scl.slot_job[take_slot].llr_addr;
      assign take_a[e]     = u_dut.g_engine[e].u_scl.slot_job[take_slot].a;
    end else begin : g_off
      assign cause[e]      = 3'd0;
      assign probe_sent[e] = 1'b0;
      assign probe_take[e] = 1'b0;
      assign take_addr[e]  = '0;
      assign take_a[e]     = '0;
    end
  end
`endif

  // ===========================================================================
  // Idle engine beside a waiting job
  // ===========================================================================

  // An engine may stay idle beside a loaded job that waits behind the other
  // engine's decode, with nothing else to dispatch, only while that decode's
  // predicted rest is at most the dispatch's 128-cycle move limit. IdleBound
  // adds a few cycles for the status and job registers.
`ifndef SHM_NETLIST
  if (CFG.num_engines > 1) begin : g_idle_check
    localparam int unsigned IdleBound = 136;

    logic [1:0]  stranded;
    int unsigned stranded_cycles[2];

    for (genvar e = 0; e < 2; e++) begin : g_engine
      assign stranded[e] = !u_dut.eng_status[e].active && (u_dut.eng_status[e].slot_free == '1)
          && u_dut.eng_status[1-e].movable && !u_dut.u_search.u_dispatch.g_move.waiting_live
          && !u_dut.u_search.u_dispatch.out_valid_q;

      always_ff @(posedge clk or negedge rst_ni) begin
        if (!rst_ni) begin
          stranded_cycles[e] <= 0;
        end else begin
          stranded_cycles[e] <= stranded[e] ? stranded_cycles[e] + 1 : 0;
        end
      end

      idle_beside_waiting_job :
      assert property (@(posedge clk) disable iff (!rst_ni) stranded_cycles[e] <= IdleBound);
    end
  end
`endif

  assign probe_cause0     = cause[0];
  assign probe_cause1     = cause[1];
  assign probe_take_addr0 = take_addr[0];
  assign probe_take_addr1 = take_addr[1];
  assign probe_take_a0    = take_a[0];
  assign probe_take_a1    = take_a[1];

endmodule
