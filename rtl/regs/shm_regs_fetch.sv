// =============================================================================
// shm_regs_fetch.sv
// Descriptor fetch arbitration and read data routing
// =============================================================================

module shm_regs_fetch
  import shm_pkg::*;
#(
    /* verilator lint_off UNUSEDPARAM */
    // kept so that every unit takes the same parameter set
    parameter shm_cfg_t CFG = SHM_CFG_LARGE
    /* verilator lint_on UNUSEDPARAM */
) (
    input  logic                                      clk,
    input  logic                                      rst_ni,
    // ring requests
    input  logic            [    SHM_RINGS-1:0]       fetch_valid_i,
    input  logic            [    SHM_RINGS-1:0][31:0] fetch_addr_i,
    input  logic            [    SHM_RINGS-1:0]       fetch_slot_i,
    input  logic            [    SHM_RINGS-1:0][ 1:0] prio_i,
    output logic            [    SHM_RINGS-1:0]       fetch_grant_o,
    // fetch stop by register writes
    input  logic            [    SHM_RINGS-1:0]       stop_i,
    output logic            [    SHM_RINGS-1:0]       cancel_o,
    output logic            [    SHM_RINGS-1:0]       issued_o,
    output logic                                      issued_slot_o,
    // DMA descriptor read client
    output logic                                      desc_rd_req_valid_o,
    input  logic                                      desc_rd_req_ready_i,
    output shm_dma_rd_req_t                           desc_rd_req_o,
    input  logic                                      desc_rd_rsp_valid_i,
    input  shm_dma_rd_rsp_t                           desc_rd_rsp_i,
    output logic                                      desc_rd_cancel_o,
    output logic            [SHM_DMA_TAG_W-1:0]       desc_rd_cancel_tag_o,
    output logic            [SHM_DMA_TAG_W-1:0]       desc_rd_cancel_mask_o,
    input  logic                                      desc_rd_issued_i,
    input  logic            [SHM_DMA_TAG_W-1:0]       desc_rd_issued_tag_i,
    // read data to the rings
    output logic            [    SHM_RINGS-1:0]       beat_valid_o,
    output logic                                      beat_slot_o,
    output shm_dma_rd_rsp_t                           beat_o,
    output logic                                      idle_o
);

  // ===========================================================================
  // Priority, then round robin among equals
  // ===========================================================================

  logic            [           1:0] top_prio;
  logic            [ SHM_RINGS-1:0] top_req;
  logic            [ SHM_RINGS-1:0] arb_req;
  logic            [ SHM_RINGS-1:0] arb_gnt;
  logic                             arb_valid;
  logic            [SHM_RING_W-1:0] arb_idx;

  logic                             req_valid_q;
  shm_dma_rd_req_t                  req_q;

  always_comb begin
    top_prio = '0;
    for (int r = 0; r < SHM_RINGS; r++) begin
      if (fetch_valid_i[r] && prio_i[r] > top_prio) begin
        top_prio = prio_i[r];
      end
    end
    for (int r = 0; r < SHM_RINGS; r++) begin
      top_req[r] = fetch_valid_i[r] && (prio_i[r] == top_prio);
    end
  end

  // one pick per free request register, so a grant is never held
  assign arb_req = req_valid_q ? '0 : top_req;

  shm_arb_rr #(
      .N(SHM_RINGS)
  ) u_arb (
      .clk        (clk),
      .rst_ni     (rst_ni),
      .req_i      (arb_req),
      .gnt_o      (arb_gnt),
      .gnt_valid_o(arb_valid),
      .gnt_idx_o  (arb_idx),
      .gnt_ready_i(1'b1)
  );

  assign fetch_grant_o = arb_gnt;

  // ===========================================================================
  // Request register
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
    end else if (arb_valid) begin
      req_valid_q <= 1'b1;
    end else if (desc_rd_req_ready_i) begin
      req_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (arb_valid) begin
      req_q.addr <= fetch_addr_i[arb_idx];
      req_q.len  <= SHM_DMA_LEN_W'(SHM_DESC_BYTES);
      req_q.tag  <= SHM_DMA_TAG_W'({arb_idx, fetch_slot_i[arb_idx]});
    end
  end

  assign desc_rd_req_valid_o = req_valid_q;
  assign desc_rd_req_o       = req_q;
  assign idle_o              = !req_valid_q;

  // ===========================================================================
  // Cancel and issue
  // ===========================================================================

  // The tag of a descriptor read is {ring, slot}. One register write stops
  // one ring, or every ring through CTRL, whose reads are then cancelled
  // together. Each ring rolls back exactly the reads that the DMA drops.
  localparam logic [SHM_DMA_TAG_W-1:0] RingMask = SHM_DMA_TAG_W'({SHM_RING_W{1'b1}}) << 1;

  logic                  stop_one;
  logic [SHM_RING_W-1:0] stop_ring;

  always_comb begin
    stop_ring = '0;
    for (int r = 0; r < SHM_RINGS; r++) begin
      if (stop_i[r]) begin
        stop_ring = SHM_RING_W'(r);
      end
    end
  end

  assign stop_one              = $onehot(stop_i);
  assign desc_rd_cancel_o      = |stop_i;
  assign desc_rd_cancel_tag_o  = SHM_DMA_TAG_W'(stop_ring) << 1;
  assign desc_rd_cancel_mask_o = stop_one ? RingMask : '0;
  assign cancel_o              = !desc_rd_cancel_o ? '0 : stop_one ? stop_i : '1;

  for (genvar r = 0; r < SHM_RINGS; r++) begin : g_issued
    assign issued_o[r] = desc_rd_issued_i && desc_rd_issued_tag_i[SHM_RING_W:1] == SHM_RING_W'(r);
  end
  assign issued_slot_o = desc_rd_issued_tag_i[0];

  // ===========================================================================
  // Read data
  // ===========================================================================

  // The tag carries {ring, slot}; the rings take every beat without a ready.
  logic [SHM_RING_W-1:0] beat_ring;

  assign beat_ring   = desc_rd_rsp_i.tag[SHM_RING_W:1];
  assign beat_slot_o = desc_rd_rsp_i.tag[0];
  assign beat_o      = desc_rd_rsp_i;

  for (genvar r = 0; r < SHM_RINGS; r++) begin : g_beat
    assign beat_valid_o[r] = desc_rd_rsp_valid_i && (beat_ring == SHM_RING_W'(r));
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  req_held :
  assert property (@(posedge clk) disable iff (!rst_ni)
      desc_rd_req_valid_o && !desc_rd_req_ready_i |=> desc_rd_req_valid_o && $stable(
      desc_rd_req_o
  ));

  grant_onehot :
  assert property (@(posedge clk) disable iff (!rst_ni) $onehot0(fetch_grant_o));

  no_grant_while_full :
  assert property (@(posedge clk) disable iff (!rst_ni) req_valid_q |-> fetch_grant_o == '0);

  grant_top_priority :
  assert property (@(posedge clk) disable iff (!rst_ni) arb_valid |-> prio_i[arb_idx] == top_prio);

  // the DMA takes and drops a held request of a cancelled ring
  held_request_cancelled :
  assert property (@(posedge clk) disable iff (!rst_ni)
      req_valid_q && cancel_o[req_q.tag[SHM_RING_W:1]] |-> desc_rd_req_ready_i);

  cancelled_ring_not_granted :
  assert property (@(posedge clk) disable iff (!rst_ni) (fetch_grant_o & cancel_o) == '0);

  no_issue_of_cancelled_ring :
  assert property (@(posedge clk) disable iff (!rst_ni) (issued_o & cancel_o) == '0);

  one_ring_or_all :
  assert property (@(posedge clk) disable iff (!rst_ni) $onehot0(stop_i) || stop_i == '1);

  issued_tag_known :
  assert property (@(posedge clk) disable iff (!rst_ni)
      desc_rd_issued_i |-> desc_rd_issued_tag_i[SHM_DMA_TAG_W-1:SHM_RING_W+1] == '0);

  rsp_tag_known :
  assert property (@(posedge clk) disable iff (!rst_ni)
      desc_rd_rsp_valid_i |-> desc_rd_rsp_i.tag[SHM_DMA_TAG_W-1:SHM_RING_W+1] == '0);
`endif

endmodule
