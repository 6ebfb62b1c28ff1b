// =============================================================================
// shm_regs_cplw.sv
// Completion ring writer
// =============================================================================

module shm_regs_cplw
  import shm_pkg::*;
#(
    /* verilator lint_off UNUSEDPARAM */
    // kept so that every unit takes the same parameter set
    parameter shm_cfg_t CFG = SHM_CFG_LARGE
    /* verilator lint_on UNUSEDPARAM */
) (
    input  logic                                   clk,
    input  logic                                   rst_ni,
    // ring heads
    input  logic            [SHM_RINGS-1:0]        head_valid_i,
    input  logic            [SHM_RINGS-1:0][127:0] head_record_i,
    output logic            [SHM_RINGS-1:0]        head_pop_o,
    // completion ring registers
    input  logic            [         27:0]        cpl_base_i,
    input  logic            [          3:0]        cpl_size_i,
    input  logic            [         15:0]        cpl_cons_i,
    input  logic                                   cpl_active_i,
    output logic            [         15:0]        cpl_prod_o,
    output logic                                   commit_o,
    output logic                                   err_o,
    output logic            [         31:0]        err_addr_o,
    // DMA completion write client
    output logic                                   cpl_wr_req_valid_o,
    input  logic                                   cpl_wr_req_ready_i,
    output shm_dma_wr_req_t                        cpl_wr_req_o,
    output logic                                   cpl_wr_dat_valid_o,
    input  logic                                   cpl_wr_dat_ready_i,
    output shm_dma_wr_dat_t                        cpl_wr_dat_o,
    input  logic                                   cpl_wr_rsp_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // the tag is only checked by an assertion
    input  shm_dma_wr_rsp_t                        cpl_wr_rsp_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                   idle_o
);

  typedef enum logic [1:0] {
    StIdle,
    StReq,
    StDat,
    StRsp
  } state_e;

  // ===========================================================================
  // Ring selection
  // ===========================================================================

  state_e                  state_q;
  logic   [          15:0] prod_q;
  logic   [SHM_RING_W-1:0] ring_q;
  logic                    lock_q;
  logic   [SHM_RING_W-1:0] lock_ring_q;
  logic   [          31:0] addr_q;
  logic   [         127:0] data_q;

  logic   [          15:0] fill;
  logic   [          15:0] capacity;
  logic   [          15:0] index_mask;
  logic                    full;
  logic   [ SHM_RINGS-1:0] lock_mask;
  logic   [ SHM_RINGS-1:0] arb_req;
  // the arbiter index is used, the one-hot grant only by an assertion
  /* verilator lint_off UNUSEDSIGNAL */
  logic   [ SHM_RINGS-1:0] arb_gnt;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                    arb_valid;
  logic   [SHM_RING_W-1:0] arb_idx;

  assign fill = prod_q - cpl_cons_i;
  assign capacity = 16'h1 << cpl_size_i;
  assign index_mask = capacity - 16'h1;
  assign full = (fill == capacity);

  // After a failed write the same record goes out again first.
  assign lock_mask = lock_q ? (SHM_RINGS'(1) << lock_ring_q) : '1;
  assign arb_req = (state_q == StIdle && cpl_active_i && !full) ? (head_valid_i & lock_mask) : '0;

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

  // ===========================================================================
  // Record write
  // ===========================================================================

  logic rsp_ok;
  logic rsp_err;

  assign rsp_ok  = (state_q == StRsp) && cpl_wr_rsp_valid_i && !cpl_wr_rsp_i.err;
  assign rsp_err = (state_q == StRsp) && cpl_wr_rsp_valid_i && cpl_wr_rsp_i.err;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q     <= StIdle;
      prod_q      <= '0;
      ring_q      <= '0;
      lock_q      <= 1'b0;
      lock_ring_q <= '0;
    end else begin
      unique case (state_q)
        StIdle: begin
          if (arb_valid) begin
            state_q <= StReq;
            ring_q  <= arb_idx;
          end
        end
        StReq: begin
          if (cpl_wr_req_ready_i) begin
            state_q <= StDat;
          end
        end
        StDat: begin
          if (cpl_wr_dat_ready_i) begin
            state_q <= StRsp;
          end
        end
        StRsp: begin
          if (cpl_wr_rsp_valid_i) begin
            state_q <= StIdle;
          end
        end
        default: state_q <= StIdle;
      endcase

      if (rsp_ok) begin
        prod_q <= prod_q + 16'd1;
        lock_q <= 1'b0;
      end
      if (rsp_err) begin
        lock_q      <= 1'b1;
        lock_ring_q <= ring_q;
      end
    end
  end

  // the phase bit is 1 on the first pass and flips on every wrap
  always_ff @(posedge clk) begin
    if (arb_valid) begin
      addr_q <= {cpl_base_i, 4'h0} + {12'h0, prod_q & index_mask, 4'h0};
      data_q <= head_record_i[arb_idx] | {64'h0, ~prod_q[cpl_size_i], 31'h0, 32'h0};
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================

  assign cpl_wr_req_valid_o = (state_q == StReq);
  assign cpl_wr_req_o.addr  = addr_q;
  assign cpl_wr_req_o.len   = SHM_DMA_LEN_W'(SHM_CPL_BYTES);
  assign cpl_wr_req_o.tag   = SHM_DMA_TAG_W'(ring_q);
  assign cpl_wr_dat_valid_o = (state_q == StDat);
  assign cpl_wr_dat_o.data  = data_q;
  assign cpl_wr_dat_o.last  = 1'b1;

  for (genvar r = 0; r < SHM_RINGS; r++) begin : g_pop
    assign head_pop_o[r] = rsp_ok && (ring_q == SHM_RING_W'(r));
  end

  assign cpl_prod_o = prod_q;
  assign commit_o   = rsp_ok;
  assign err_o      = rsp_err;
  assign err_addr_o = addr_q;
  assign idle_o     = (state_q == StIdle);

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  req_held :
  assert property (@(posedge clk) disable iff (!rst_ni)
      cpl_wr_req_valid_o && !cpl_wr_req_ready_i |=> cpl_wr_req_valid_o && $stable(
      cpl_wr_req_o
  ));

  dat_held :
  assert property (@(posedge clk) disable iff (!rst_ni)
      cpl_wr_dat_valid_o && !cpl_wr_dat_ready_i |=> cpl_wr_dat_valid_o && $stable(
      cpl_wr_dat_o
  ));

  rsp_expected :
  assert property (@(posedge clk) disable iff (!rst_ni) cpl_wr_rsp_valid_i |-> state_q == StRsp);

  rsp_tag :
  assert property (@(posedge clk) disable iff (!rst_ni)
      cpl_wr_rsp_valid_i |-> cpl_wr_rsp_i.tag == SHM_DMA_TAG_W'(ring_q));

  grant_onehot :
  assert property (@(posedge clk) disable iff (!rst_ni) $onehot0(arb_gnt));

  head_kept :
  assert property (@(posedge clk) disable iff (!rst_ni) state_q != StIdle |-> head_valid_i[ring_q]);
`endif

endmodule
