// =============================================================================
// shm_dma_wr.sv
// AXI4 write channels with client packing
// =============================================================================

module shm_dma_wr
  import shm_pkg::*;
#(
    parameter shm_cfg_t CFG = SHM_CFG_LARGE,
    localparam int unsigned Clients = SHM_WR_CLIENTS,
    localparam int unsigned ClientW = $clog2(Clients)
) (
    input  logic            clk,
    input  logic            rst_ni,
    input  logic            enable_i,
    output shm_axi_ax_t     aw_o,
    output logic            aw_valid_o,
    input  logic            aw_ready_i,
    output shm_axi_w_t      w_o,
    output logic            w_valid_o,
    input  logic            w_ready_i,
    input  shm_axi_b_t      b_i,
    input  logic            b_valid_i,
    output logic            b_ready_o,
    input  logic            req_valid_i[Clients],
    output logic            req_ready_o[Clients],
    input  shm_dma_wr_req_t req_i      [Clients],
    input  logic            dat_valid_i[Clients],
    output logic            dat_ready_o[Clients],
    input  shm_dma_wr_dat_t dat_i      [Clients],
    output logic            rsp_valid_o[Clients],
    output shm_dma_wr_rsp_t rsp_o      [Clients]
);

  // the write limit is the same as the read limit
  localparam int unsigned MaxBursts = CFG.write_bursts;
  localparam int unsigned OutW = $clog2(MaxBursts + 1);
  localparam int unsigned BeatW = SHM_ADDR_W - 4;

  typedef struct packed {
    logic [ClientW-1:0] client;
    logic [3:0]         len;
    logic               first;
    logic               last;
    logic [3:0]         offset;
    logic [3:0]         last_byte;
    logic               extra;
  } burst_t;

  typedef struct packed {
    shm_axi_ax_t              ax;
    burst_t                   burst;
    logic [SHM_DMA_TAG_W-1:0] tag;
  } aw_entry_t;

  typedef struct packed {
    logic [SHM_DMA_TAG_W-1:0] tag;
    logic                     last;
  } pending_t;

  // ===========================================================================
  // Burst splitting per client
  // ===========================================================================

  typedef struct packed {
    logic [BeatW-1:0]         beat;
    logic [3:0]               len;
    logic                     first;
    logic                     last;
    logic [3:0]               offset;
    logic [3:0]               last_byte;
    logic                     extra;
    logic [SHM_DMA_TAG_W-1:0] tag;
  } split_t;

  logic                 split_valid[Clients];
  split_t               split      [Clients];

  logic   [Clients-1:0] arb_req;
  logic   [Clients-1:0] arb_gnt;
  logic                 arb_valid;
  logic   [ClientW-1:0] arb_idx;
  logic                 arb_ready;

  for (genvar c = 0; c < Clients; c++) begin : g_split
    shm_dma_split u_split (
        .clk           (clk),
        .rst_ni        (rst_ni),
        .enable_i      (enable_i),
        .req_valid_i   (req_valid_i[c]),
        .req_ready_o   (req_ready_o[c]),
        .req_addr_i    (req_i[c].addr),
        .req_len_i     (req_i[c].len),
        .req_tag_i     (req_i[c].tag),
        .cancel_i      (1'b0),
        .cancel_tag_i  ('0),
        .cancel_mask_i ('0),
        .burst_valid_o (split_valid[c]),
        .burst_ready_i (arb_gnt[c] && arb_ready),
        .burst_beat_o  (split[c].beat),
        .burst_len_o   (split[c].len),
        .burst_first_o (split[c].first),
        .burst_last_o  (split[c].last),
        .req_offset_o  (split[c].offset),
        .req_end_o     (split[c].last_byte),
        .req_beats_o   (),
        .req_extra_o   (split[c].extra),
        .req_tag_o     (split[c].tag),
        .burst_cancel_o()
    );

    assign arb_req[c] = split_valid[c];
  end

  shm_arb_rr #(
      .N(Clients)
  ) u_arb (
      .clk        (clk),
      .rst_ni     (rst_ni),
      .req_i      (arb_req),
      .gnt_o      (arb_gnt),
      .gnt_valid_o(arb_valid),
      .gnt_idx_o  (arb_idx),
      .gnt_ready_i(arb_ready)
  );

  // ===========================================================================
  // Outstanding bursts
  // ===========================================================================

  logic   [OutW-1:0] outstanding_q;
  logic              aw_in_ready;
  logic              issue;
  logic              retire;
  split_t            pick;

  assign arb_ready = enable_i && aw_in_ready && outstanding_q < OutW'(MaxBursts);
  assign issue     = arb_valid && arb_ready;
  assign retire    = b_valid_i && b_ready_o;
  assign pick      = split[arb_idx];

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
    end else if (issue != retire) begin
      outstanding_q <= issue ? outstanding_q + 1'b1 : outstanding_q - 1'b1;
    end
  end

  // ===========================================================================
  // AW channel
  // ===========================================================================

  aw_entry_t   aw_next;
  shm_axi_ax_t aw_out;

  assign aw_next = '{
          ax: '{
              id: SHM_AXI_ID_W'(arb_idx),
              addr: {pick.beat, 4'h0},
              len: {4'h0, pick.len},
              size: 3'd4,
              burst: SHM_AXI_INCR,
              lock: 1'b0,
              cache: 4'b0011,
              prot: 3'b000,
              qos: 4'h0
          },
          burst: '{
              client: arb_idx,
              len: pick.len,
              first: pick.first,
              last: pick.last,
              offset: pick.offset,
              last_byte: pick.last_byte,
              extra: pick.extra
          },
          tag: pick.tag
      };

  shm_skid #(
      .T(shm_axi_ax_t)
  ) u_aw_skid (
      .clk        (clk),
      .rst_ni     (rst_ni),
      .in_valid_i (issue),
      .in_ready_o (aw_in_ready),
      .in_data_i  (aw_next.ax),
      .out_valid_o(aw_valid_o),
      .out_ready_i(aw_ready_i),
      .out_data_o (aw_out)
  );

  assign aw_o = aw_valid_o ? aw_out : '0;

  // ===========================================================================
  // W order
  // ===========================================================================

  // W bursts are queued when their AW enters the slice, so W can lead AW on
  // the bus. A slave may wait for WVALID before it raises AWREADY.
  logic   order_valid;
  logic   order_ready;
  logic   order_room;
  burst_t head;

  shm_fifo #(
      .T    (burst_t),
      .DEPTH(MaxBursts)
  ) u_order (
      .clk        (clk),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (issue),
      .in_ready_o (order_room),
      .in_data_i  (aw_next.burst),
      .out_valid_o(order_valid),
      .out_ready_i(order_ready),
      .out_data_o (head),
      .count_o    (),
      .full_o     (),
      .empty_o    ()
  );

  // ===========================================================================
  // W packing
  // ===========================================================================

  logic            [               3:0] beat_q;
  logic            [SHM_AXI_DATA_W-1:0] prev_q         [Clients];

  logic                                 w_in_ready;
  logic                                 req_first_beat;
  logic                                 req_last_beat;
  logic                                 consume;
  logic                                 dat_present;
  shm_dma_wr_dat_t                      dat;
  logic                                 w_go;
  logic            [SHM_AXI_DATA_W-1:0] w_data;
  logic            [SHM_AXI_STRB_W-1:0] w_strb;
  shm_axi_w_t                           w_next;
  shm_axi_w_t                           w_out;

  assign req_first_beat = head.first && beat_q == '0;
  assign req_last_beat  = head.last && beat_q == head.len;

  // the trailing AXI beat of a request that spills into one more beat than
  // its data only drains prev_q
  assign consume        = !(head.extra && req_last_beat);
  assign dat            = dat_i[head.client];
  assign dat_present    = dat_valid_i[head.client];
  assign w_go           = enable_i && order_valid && w_in_ready && (!consume || dat_present);
  assign order_ready    = w_go && beat_q == head.len;

  for (genvar c = 0; c < Clients; c++) begin : g_dat_ready
    assign dat_ready_o[c] = enable_i && order_valid && w_in_ready && consume
        && head.client == ClientW'(c);
  end

  shm_dma_funnel u_funnel (
      .hi_i   (consume ? dat.data : '0),
      .lo_i   (prev_q[head.client]),
      .shift_i(5'd16 - {1'b0, head.offset}),
      .data_o (w_data)
  );

  always_comb begin
    w_strb = '1;
    for (int b = 0; b < SHM_AXI_STRB_W; b++) begin
      if (req_first_beat && 4'(b) < head.offset) begin
        w_strb[b] = 1'b0;
      end
      if (req_last_beat && 4'(b) > head.last_byte) begin
        w_strb[b] = 1'b0;
      end
    end
  end

  assign w_next = '{data: w_data, strb: w_strb, last: beat_q == head.len};

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q <= '0;
    end else if (w_go) begin
      beat_q <= (beat_q == head.len) ? '0 : beat_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (w_go && consume) begin
      prev_q[head.client] <= dat.data;
    end
  end

  shm_skid #(
      .T(shm_axi_w_t)
  ) u_w_skid (
      .clk        (clk),
      .rst_ni     (rst_ni),
      .in_valid_i (w_go),
      .in_ready_o (w_in_ready),
      .in_data_i  (w_next),
      .out_valid_o(w_valid_o),
      .out_ready_i(w_ready_i),
      .out_data_o (w_out)
  );

  assign w_o = w_valid_o ? w_out : '0;

  // ===========================================================================
  // B channel and responses
  // ===========================================================================

  logic                          b_ready_q;
  logic            [ClientW-1:0] b_client;
  logic                          pend_valid  [Clients];
  pending_t                      pend_head   [Clients];
  logic            [Clients-1:0] pend_room;
  logic            [Clients-1:0] sticky_q;
  logic            [Clients-1:0] rsp_valid_q;
  shm_dma_wr_rsp_t               rsp_q       [Clients];

  assign b_ready_o = b_ready_q;
  assign b_client  = b_i.id[ClientW-1:0];

  for (genvar c = 0; c < Clients; c++) begin : g_pending
    shm_fifo #(
        .T    (pending_t),
        .DEPTH(MaxBursts)
    ) u_pending (
        .clk        (clk),
        .rst_ni     (rst_ni),
        .flush_i    (1'b0),
        .in_valid_i (issue && arb_idx == ClientW'(c)),
        .in_ready_o (pend_room[c]),
        .in_data_i  ('{tag: aw_next.tag, last: aw_next.burst.last}),
        .out_valid_o(pend_valid[c]),
        .out_ready_i(retire && b_client == ClientW'(c)),
        .out_data_o (pend_head[c]),
        .count_o    (),
        .full_o     (),
        .empty_o    ()
    );

    assign rsp_valid_o[c] = rsp_valid_q[c];
    assign rsp_o[c]       = rsp_q[c];
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      b_ready_q   <= 1'b0;
      sticky_q    <= '0;
      rsp_valid_q <= '0;
    end else begin
      b_ready_q   <= enable_i;
      rsp_valid_q <= '0;
      if (retire) begin
        sticky_q[b_client]    <= !pend_head[b_client].last && (sticky_q[b_client] || b_i.resp[1]);
        rsp_valid_q[b_client] <= pend_head[b_client].last;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (retire) begin
      rsp_q[b_client] <= '{tag: pend_head[b_client].tag, err: sticky_q[b_client] || b_i.resp[1]};
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // verilog_format: off
  // last flag of the latest data beat taken from each client
  logic [Clients-1:0] dat_last_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      dat_last_q <= '0;
    end else if (w_go && consume) begin
      dat_last_q[head.client] <= dat.last;
    end
  end

  outstanding_bound :
  assert property (@(posedge clk) disable iff (!rst_ni) outstanding_q <= OutW'(MaxBursts));

  order_has_room :
  assert property (@(posedge clk) disable iff (!rst_ni) issue |-> order_room);

  pending_has_room :
  assert property (@(posedge clk) disable iff (!rst_ni)
      issue |-> pend_room[arb_idx]);

  b_has_burst :
  assert property (@(posedge clk) disable iff (!rst_ni) retire |-> pend_valid[b_client]);

  data_last_on_final :
  assert property (@(posedge clk) disable iff (!rst_ni)
      w_go && req_last_beat |-> (consume ? dat.last : dat_last_q[head.client]));

  data_last_early :
  assert property (@(posedge clk) disable iff (!rst_ni)
      w_go && consume && dat_last_q[head.client] |-> req_first_beat);
  // verilog_format: on
`endif

endmodule
