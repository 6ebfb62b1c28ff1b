// =============================================================================
// shm_dma.sv
// AXI4 master for descriptor, LLR and record traffic
// =============================================================================

module shm_dma
  import shm_pkg::*;
#(
    parameter shm_cfg_t                      CFG       = SHM_CFG_LARGE,
    parameter type                           axi_req_t = shm_axi_req_t,
    parameter type                           axi_rsp_t = shm_axi_rsp_t,
    // read clients whose bursts issue only into an empty AR register
    parameter logic     [SHM_RD_CLIENTS-1:0] RD_DIRECT = SHM_RD_CLIENTS'(1) << SHM_RD_DESC
) (
    input  logic                                clk,
    input  logic                                rst_ni,
    output axi_req_t                            axi_req_o,
    input  axi_rsp_t                            axi_rsp_i,
    input  logic                                rd_req_valid_i  [SHM_RD_CLIENTS],
    output logic                                rd_req_ready_o  [SHM_RD_CLIENTS],
    input  shm_dma_rd_req_t                     rd_req_i        [SHM_RD_CLIENTS],
    output logic                                rd_rsp_valid_o  [SHM_RD_CLIENTS],
    output shm_dma_rd_rsp_t                     rd_rsp_o        [SHM_RD_CLIENTS],
    input  logic                                rd_cancel_i     [SHM_RD_CLIENTS],
    input  logic            [SHM_DMA_TAG_W-1:0] rd_cancel_tag_i [SHM_RD_CLIENTS],
    input  logic            [SHM_DMA_TAG_W-1:0] rd_cancel_mask_i[SHM_RD_CLIENTS],
    output logic                                rd_issued_o     [SHM_RD_CLIENTS],
    output logic            [SHM_DMA_TAG_W-1:0] rd_issued_tag_o [SHM_RD_CLIENTS],
    input  logic                                wr_req_valid_i  [SHM_WR_CLIENTS],
    output logic                                wr_req_ready_o  [SHM_WR_CLIENTS],
    input  shm_dma_wr_req_t                     wr_req_i        [SHM_WR_CLIENTS],
    input  logic                                wr_dat_valid_i  [SHM_WR_CLIENTS],
    output logic                                wr_dat_ready_o  [SHM_WR_CLIENTS],
    input  shm_dma_wr_dat_t                     wr_dat_i        [SHM_WR_CLIENTS],
    output logic                                wr_rsp_valid_o  [SHM_WR_CLIENTS],
    output shm_dma_wr_rsp_t                     wr_rsp_o        [SHM_WR_CLIENTS]
);

  // ===========================================================================
  // Enable after reset
  // ===========================================================================

  // Every ready toward the clients and the bus is qualified with this flop,
  // so nothing is accepted while rst_ni is low.
  logic enable_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q <= 1'b0;
    end else begin
      enable_q <= 1'b1;
    end
  end

  // ===========================================================================
  // Read and write engines
  // ===========================================================================

  shm_axi_ax_t ar;
  logic        ar_valid;
  logic        r_ready;
  shm_axi_r_t  r;

  shm_axi_ax_t aw;
  logic        aw_valid;
  shm_axi_w_t  w;
  logic        w_valid;
  logic        b_ready;
  shm_axi_b_t  b;

  assign r = '{
          id: axi_rsp_i.r.id,
          data: axi_rsp_i.r.data,
          resp: axi_rsp_i.r.resp,
          last: axi_rsp_i.r.last
      };

  assign b = '{id: axi_rsp_i.b.id, resp: axi_rsp_i.b.resp};

  shm_dma_rd #(
      .CFG   (CFG),
      .DIRECT(RD_DIRECT)
  ) u_rd (
      .clk          (clk),
      .rst_ni       (rst_ni),
      .enable_i     (enable_q),
      .ar_o         (ar),
      .ar_valid_o   (ar_valid),
      .ar_ready_i   (axi_rsp_i.ar_ready),
      .r_i          (r),
      .r_valid_i    (axi_rsp_i.r_valid),
      .r_ready_o    (r_ready),
      .req_valid_i  (rd_req_valid_i),
      .req_ready_o  (rd_req_ready_o),
      .req_i        (rd_req_i),
      .rsp_valid_o  (rd_rsp_valid_o),
      .rsp_o        (rd_rsp_o),
      .cancel_i     (rd_cancel_i),
      .cancel_tag_i (rd_cancel_tag_i),
      .cancel_mask_i(rd_cancel_mask_i),
      .issued_o     (rd_issued_o),
      .issued_tag_o (rd_issued_tag_o)
  );

  shm_dma_wr #(
      .CFG(CFG)
  ) u_wr (
      .clk        (clk),
      .rst_ni     (rst_ni),
      .enable_i   (enable_q),
      .aw_o       (aw),
      .aw_valid_o (aw_valid),
      .aw_ready_i (axi_rsp_i.aw_ready),
      .w_o        (w),
      .w_valid_o  (w_valid),
      .w_ready_i  (axi_rsp_i.w_ready),
      .b_i        (b),
      .b_valid_i  (axi_rsp_i.b_valid),
      .b_ready_o  (b_ready),
      .req_valid_i(wr_req_valid_i),
      .req_ready_o(wr_req_ready_o),
      .req_i      (wr_req_i),
      .dat_valid_i(wr_dat_valid_i),
      .dat_ready_o(wr_dat_ready_o),
      .dat_i      (wr_dat_i),
      .rsp_valid_o(wr_rsp_valid_o),
      .rsp_o      (wr_rsp_o)
  );

  // ===========================================================================
  // AXI request
  // ===========================================================================

  always_comb begin
    axi_req_o          = '0;
    axi_req_o.aw.id    = aw.id;
    axi_req_o.aw.addr  = aw.addr;
    axi_req_o.aw.len   = aw.len;
    axi_req_o.aw.size  = aw.size;
    axi_req_o.aw.burst = aw.burst;
    axi_req_o.aw.lock  = aw.lock;
    axi_req_o.aw.cache = aw.cache;
    axi_req_o.aw.prot  = aw.prot;
    axi_req_o.aw.qos   = aw.qos;
    axi_req_o.aw_valid = aw_valid;
    axi_req_o.w.data   = w.data;
    axi_req_o.w.strb   = w.strb;
    axi_req_o.w.last   = w.last;
    axi_req_o.w_valid  = w_valid;
    axi_req_o.b_ready  = b_ready;
    axi_req_o.ar.id    = ar.id;
    axi_req_o.ar.addr  = ar.addr;
    axi_req_o.ar.len   = ar.len;
    axi_req_o.ar.size  = ar.size;
    axi_req_o.ar.burst = ar.burst;
    axi_req_o.ar.lock  = ar.lock;
    axi_req_o.ar.cache = ar.cache;
    axi_req_o.ar.prot  = ar.prot;
    axi_req_o.ar.qos   = ar.qos;
    axi_req_o.ar_valid = ar_valid;
    axi_req_o.r_ready  = r_ready;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // verilog_format: off
  localparam int unsigned Ids = 2 ** SHM_AXI_ID_W;

  // Open bursts per ID. W bursts may lead their AW, so the beat count of
  // each W burst is queued and matched against the AW lengths in order.
  int unsigned rd_open    [Ids];
  int unsigned rd_total;
  int unsigned wr_open    [Ids];
  int unsigned wr_total;
  int unsigned w_beat;
  int unsigned aw_lens    [$];
  int unsigned w_lens     [$];
  logic        wlast_wrong;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < Ids; i++) begin
        rd_open[i] <= 0;
        wr_open[i] <= 0;
      end
      rd_total <= 0;
      wr_total <= 0;
      w_beat      <= 0;
      wlast_wrong <= 1'b0;
      aw_lens.delete();
      w_lens.delete();
    end else begin
      if (ar_valid && axi_rsp_i.ar_ready && !(axi_rsp_i.r_valid && r_ready && axi_rsp_i.r.last
          && axi_rsp_i.r.id == ar.id)) begin
        rd_open[ar.id] <= rd_open[ar.id] + 1;
      end
      if (axi_rsp_i.r_valid && r_ready && axi_rsp_i.r.last && !(ar_valid && axi_rsp_i.ar_ready
          && axi_rsp_i.r.id == ar.id)) begin
        rd_open[axi_rsp_i.r.id] <= rd_open[axi_rsp_i.r.id] - 1;
      end
      rd_total <= rd_total + 32'(ar_valid && axi_rsp_i.ar_ready)
          - 32'(axi_rsp_i.r_valid && r_ready && axi_rsp_i.r.last);
      if (aw_valid && axi_rsp_i.aw_ready && !(axi_rsp_i.b_valid && b_ready
          && axi_rsp_i.b.id == aw.id)) begin
        wr_open[aw.id] <= wr_open[aw.id] + 1;
      end
      if (axi_rsp_i.b_valid && b_ready && !(aw_valid && axi_rsp_i.aw_ready
          && axi_rsp_i.b.id == aw.id)) begin
        wr_open[axi_rsp_i.b.id] <= wr_open[axi_rsp_i.b.id] - 1;
      end
      wr_total <= wr_total + 32'(aw_valid && axi_rsp_i.aw_ready)
          - 32'(axi_rsp_i.b_valid && b_ready);
      if (aw_valid && axi_rsp_i.aw_ready) begin
        aw_lens.push_back(32'(aw.len));
      end
      if (w_valid && axi_rsp_i.w_ready) begin
        if (w.last) begin
          w_beat <= 0;
          w_lens.push_back(w_beat);
        end else begin
          w_beat <= w_beat + 1;
        end
        if (w_beat == 15 && !w.last) begin
          wlast_wrong <= 1'b1;
        end
      end
      if (aw_lens.size() != 0 && w_lens.size() != 0) begin
        if (aw_lens[0] != w_lens[0]) begin
          wlast_wrong <= 1'b1;
        end
        void'(aw_lens.pop_front());
        void'(w_lens.pop_front());
      end
    end
  end

  ar_stable :
  assert property (@(posedge clk) disable iff (!rst_ni)
      ar_valid && !axi_rsp_i.ar_ready |=> ar_valid && $stable(ar));

  aw_stable :
  assert property (@(posedge clk) disable iff (!rst_ni)
      aw_valid && !axi_rsp_i.aw_ready |=> aw_valid && $stable(aw));

  w_stable :
  assert property (@(posedge clk) disable iff (!rst_ni)
      w_valid && !axi_rsp_i.w_ready |=> w_valid && $stable(w));

  // LLR bursts run to 64 beats inside 1 KB, the others to 16 inside 256 bytes
  ar_burst_len :
  assert property (@(posedge clk) disable iff (!rst_ni)
      ar_valid |-> (ar.id == SHM_AXI_ID_W'(SHM_RD_LLR)
      ? 9'(ar.addr[9:4]) + {1'b0, ar.len} <= 9'd63
      : 9'(ar.addr[7:4]) + {1'b0, ar.len} <= 9'd15));

  aw_burst_len :
  assert property (@(posedge clk) disable iff (!rst_ni) aw_valid |-> aw.len <= 8'd15);

  ar_no_4k_cross :
  assert property (@(posedge clk) disable iff (!rst_ni)
      ar_valid |-> {1'b0, ar.addr[11:4]} + {1'b0, ar.len} <= 9'd255);

  aw_no_4k_cross :
  assert property (@(posedge clk) disable iff (!rst_ni)
      aw_valid |-> {1'b0, aw.addr[11:4]} + {1'b0, aw.len} <= 9'd255);

  ar_fixed_fields :
  assert property (@(posedge clk) disable iff (!rst_ni)
      ar_valid |-> ar.size == 3'd4 && ar.burst == SHM_AXI_INCR && ar.addr[3:0] == 4'h0);

  aw_fixed_fields :
  assert property (@(posedge clk) disable iff (!rst_ni)
      aw_valid |-> aw.size == 3'd4 && aw.burst == SHM_AXI_INCR && aw.addr[3:0] == 4'h0);

  w_last_placed :
  assert property (@(posedge clk) disable iff (!rst_ni) !wlast_wrong);

  r_id_open :
  assert property (@(posedge clk) disable iff (!rst_ni)
      axi_rsp_i.r_valid |-> rd_open[axi_rsp_i.r.id] != 0);

  b_id_open :
  assert property (@(posedge clk) disable iff (!rst_ni)
      axi_rsp_i.b_valid |-> wr_open[axi_rsp_i.b.id] != 0);

  reads_in_flight :
  assert property (@(posedge clk) disable iff (!rst_ni) rd_total <= CFG.read_bursts);

  writes_in_flight :
  assert property (@(posedge clk) disable iff (!rst_ni) wr_total <= CFG.write_bursts);

  r_ready_when_open :
  assert property (@(posedge clk) disable iff (!rst_ni) rd_total != 0 |-> r_ready);

  // Clients hold their requests and data until taken. The previous cycle is
  // kept in flops here because $stable of an element of an unpacked port
  // array gives wrong results in Verilator.
  for (genvar c = 0; c < SHM_RD_CLIENTS; c++) begin : g_rd_client
    logic            held_q;
    shm_dma_rd_req_t req_q;

    always_ff @(posedge clk or negedge rst_ni) begin
      if (!rst_ni) begin
        held_q <= 1'b0;
      end else begin
        held_q <= rd_req_valid_i[c] && !rd_req_ready_o[c];
      end
    end

    always_ff @(posedge clk) begin
      req_q <= rd_req_i[c];
    end

    rd_req_held :
    assert property (@(posedge clk) disable iff (!rst_ni)
        held_q |-> rd_req_valid_i[c] && rd_req_i[c] == req_q);

    rd_req_length :
    assert property (@(posedge clk) disable iff (!rst_ni)
        rd_req_valid_i[c] |-> rd_req_i[c].len != '0);
  end

  for (genvar c = 0; c < SHM_WR_CLIENTS; c++) begin : g_wr_client
    logic            req_held_q;
    logic            dat_held_q;
    shm_dma_wr_req_t req_q;
    shm_dma_wr_dat_t dat_q;

    always_ff @(posedge clk or negedge rst_ni) begin
      if (!rst_ni) begin
        req_held_q <= 1'b0;
        dat_held_q <= 1'b0;
      end else begin
        req_held_q <= wr_req_valid_i[c] && !wr_req_ready_o[c];
        dat_held_q <= wr_dat_valid_i[c] && !wr_dat_ready_o[c];
      end
    end

    always_ff @(posedge clk) begin
      req_q <= wr_req_i[c];
      dat_q <= wr_dat_i[c];
    end

    wr_req_held :
    assert property (@(posedge clk) disable iff (!rst_ni)
        req_held_q |-> wr_req_valid_i[c] && wr_req_i[c] == req_q);

    wr_dat_held :
    assert property (@(posedge clk) disable iff (!rst_ni)
        dat_held_q |-> wr_dat_valid_i[c] && wr_dat_i[c] == dat_q);

    wr_req_length :
    assert property (@(posedge clk) disable iff (!rst_ni)
        wr_req_valid_i[c] |-> wr_req_i[c].len != '0);
  end
  // verilog_format: on
`endif

endmodule
