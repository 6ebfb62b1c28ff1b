// =============================================================================
// shm_dma_rd.sv
// AXI4 read channel with client realignment
// =============================================================================

module shm_dma_rd
  import shm_pkg::*;
#(
    parameter shm_cfg_t CFG = SHM_CFG_LARGE,
    // clients whose bursts issue only into an empty AR register
    parameter logic [SHM_RD_CLIENTS-1:0] DIRECT = SHM_RD_CLIENTS'(1) << SHM_RD_DESC,
    // clients whose bursts run to 64 beats, split at 1 KB
    parameter logic [SHM_RD_CLIENTS-1:0] LONG = SHM_RD_CLIENTS'(1) << SHM_RD_LLR,
    localparam int unsigned Clients = SHM_RD_CLIENTS,
    localparam int unsigned ClientW = $clog2(Clients)
) (
    input  logic                                clk,
    input  logic                                rst_ni,
    input  logic                                enable_i,
    output shm_axi_ax_t                         ar_o,
    output logic                                ar_valid_o,
    input  logic                                ar_ready_i,
    input  shm_axi_r_t                          r_i,
    input  logic                                r_valid_i,
    output logic                                r_ready_o,
    input  logic                                req_valid_i  [Clients],
    output logic                                req_ready_o  [Clients],
    input  shm_dma_rd_req_t                     req_i        [Clients],
    output logic                                rsp_valid_o  [Clients],
    output shm_dma_rd_rsp_t                     rsp_o        [Clients],
    input  logic                                cancel_i     [Clients],
    input  logic            [SHM_DMA_TAG_W-1:0] cancel_tag_i [Clients],
    input  logic            [SHM_DMA_TAG_W-1:0] cancel_mask_i[Clients],
    output logic                                issued_o     [Clients],
    output logic            [SHM_DMA_TAG_W-1:0] issued_tag_o [Clients]
);

  localparam int unsigned MaxBursts = CFG.read_bursts;
  localparam int unsigned OutW = $clog2(MaxBursts + 1);
  localparam int unsigned BeatW = SHM_ADDR_W - 4;
  localparam int unsigned CountW = SHM_DMA_LEN_W - 3;

  // log2 of the beats in a burst block
  localparam int unsigned ShortW = 4;
  localparam int unsigned LongW = 6;

  // ===========================================================================
  // Burst splitting per client
  // ===========================================================================

  typedef struct packed {
    logic [BeatW-1:0]         beat;
    logic [LongW-1:0]         len;
    logic                     first;
    logic [3:0]               offset;
    logic [CountW-1:0]        beats;
    logic                     extra;
    logic [SHM_DMA_TAG_W-1:0] tag;
  } burst_t;

  logic                 split_valid  [Clients];
  burst_t               split        [Clients];
  logic   [Clients-1:0] split_cancel;

  logic   [Clients-1:0] arb_req;
  logic   [Clients-1:0] arb_gnt;
  logic                 arb_valid;
  logic   [ClientW-1:0] arb_idx;
  logic                 arb_ready;
  logic                 issue;

  for (genvar c = 0; c < Clients; c++) begin : g_split
    localparam int unsigned BlockW = LONG[c] ? LongW : ShortW;

    logic [BlockW-1:0] len;

    shm_dma_split #(
        .BLOCK_W(BlockW)
    ) u_split (
        .clk           (clk),
        .rst_ni        (rst_ni),
        .enable_i      (enable_i),
        .req_valid_i   (req_valid_i[c]),
        .req_ready_o   (req_ready_o[c]),
        .req_addr_i    (req_i[c].addr),
        .req_len_i     (req_i[c].len),
        .req_tag_i     (req_i[c].tag),
        .cancel_i      (cancel_i[c]),
        .cancel_tag_i  (cancel_tag_i[c]),
        .cancel_mask_i (cancel_mask_i[c]),
        .burst_valid_o (split_valid[c]),
        .burst_ready_i (arb_gnt[c] && issue),
        .burst_beat_o  (split[c].beat),
        .burst_len_o   (len),
        .burst_first_o (split[c].first),
        .burst_last_o  (),
        .req_offset_o  (split[c].offset),
        .req_end_o     (),
        .req_beats_o   (split[c].beats),
        .req_extra_o   (split[c].extra),
        .req_tag_o     (split[c].tag),
        .burst_cancel_o(split_cancel[c])
    );

    assign split[c].len = LongW'(len);
    assign arb_req[c]   = split_valid[c];
  end

  // Bursts, not requests, take turns, so a long LLR read never holds up a
  // descriptor fetch for more than a few bursts.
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
  logic              ar_in_ready;
  logic              ar_room;
  logic              drop;
  logic              retire;
  burst_t            burst;

  // A burst whose request was cancelled still completes its grant, so that
  // the arbiter lets go of it, but nothing is issued.
  assign ar_room   = DIRECT[arb_idx] ? !ar_valid_o : ar_in_ready;
  assign drop      = arb_valid && split_cancel[arb_idx];
  assign arb_ready = drop || (enable_i && ar_room && outstanding_q < OutW'(MaxBursts));
  assign issue     = arb_valid && arb_ready && !drop;
  assign retire    = r_valid_i && r_ready_o && r_i.last;
  assign burst     = split[arb_idx];

  for (genvar c = 0; c < Clients; c++) begin : g_issued
    assign issued_o[c]     = issue && burst.first && arb_idx == ClientW'(c);
    assign issued_tag_o[c] = split[c].tag;
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
    end else if (issue != retire) begin
      outstanding_q <= issue ? outstanding_q + 1'b1 : outstanding_q - 1'b1;
    end
  end

  // ===========================================================================
  // AR channel
  // ===========================================================================

  shm_axi_ax_t ar_next;
  shm_axi_ax_t ar_out;

  assign ar_next = '{
          id: SHM_AXI_ID_W'(arb_idx),
          addr: {burst.beat, 4'h0},
          len: 8'(burst.len),
          size: 3'd4,
          burst: SHM_AXI_INCR,
          lock: 1'b0,
          cache: 4'b0011,
          prot: 3'b000,
          qos: 4'h0
      };

  shm_skid #(
      .T(shm_axi_ax_t)
  ) u_ar_skid (
      .clk        (clk),
      .rst_ni     (rst_ni),
      .in_valid_i (issue),
      .in_ready_o (ar_in_ready),
      .in_data_i  (ar_next),
      .out_valid_o(ar_valid_o),
      .out_ready_i(ar_ready_i),
      .out_data_o (ar_out)
  );

  assign ar_o = ar_valid_o ? ar_out : '0;

  // ===========================================================================
  // R channel
  // ===========================================================================

  // R is always taken, because every client has room for all its data.
  logic                      r_ready_q;
  logic                      beat_valid_q;
  logic [       ClientW-1:0] beat_client_q;
  logic [SHM_AXI_DATA_W-1:0] beat_data_q;
  logic                      beat_err_q;

  assign r_ready_o = r_ready_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      r_ready_q    <= 1'b0;
      beat_valid_q <= 1'b0;
    end else begin
      r_ready_q    <= enable_i;
      beat_valid_q <= r_valid_i && r_ready_o;
    end
  end

  always_ff @(posedge clk) begin
    if (r_valid_i && r_ready_o) begin
      beat_client_q <= r_i.id[ClientW-1:0];
      beat_data_q   <= r_i.data;
      beat_err_q    <= r_i.resp[1];
    end
  end

  shm_dma_rd_align #(
      .CFG    (CFG),
      .CLIENTS(Clients)
  ) u_align (
      .clk          (clk),
      .rst_ni       (rst_ni),
      .push_valid_i (issue && burst.first),
      .push_client_i(arb_idx),
      .push_offset_i(burst.offset),
      .push_beats_i (burst.beats),
      .push_extra_i (burst.extra),
      .push_tag_i   (burst.tag),
      .beat_valid_i (beat_valid_q),
      .beat_client_i(beat_client_q),
      .beat_data_i  (beat_data_q),
      .beat_err_i   (beat_err_q),
      .rsp_valid_o  (rsp_valid_o),
      .rsp_o        (rsp_o)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // verilog_format: off
  outstanding_bound :
  assert property (@(posedge clk) disable iff (!rst_ni) outstanding_q <= OutW'(MaxBursts));

  no_retire_when_idle :
  assert property (@(posedge clk) disable iff (!rst_ni)
      retire |-> outstanding_q != '0);

  r_id_in_range :
  assert property (@(posedge clk) disable iff (!rst_ni)
      r_valid_i |-> r_i.id < SHM_AXI_ID_W'(Clients));

  // a burst stays inside one block of its client, so inside 4 KB
  ar_in_block :
  assert property (@(posedge clk) disable iff (!rst_ni)
      ar_valid_o |-> (LONG[ar_o.id[ClientW-1:0]]
      ? ar_o.len[7:6] == '0 && {1'b0, ar_o.addr[9:4]} + 7'(ar_o.len[5:0]) < 7'd64
      : ar_o.len[7:4] == '0 && {1'b0, ar_o.addr[7:4]} + 5'(ar_o.len[3:0]) < 5'd16));

  // ARVALID of a direct client rises in the cycle after its issue
  direct_issue_raises_next :
  assert property (@(posedge clk) disable iff (!rst_ni)
      issue && DIRECT[arb_idx] |-> !ar_valid_o ##1 ar_valid_o && ar_o.id == SHM_AXI_ID_W'($past(
      arb_idx
  )));

  for (genvar c = 0; c < Clients; c++) begin : g_cancel_check
    // no burst of a matching request is issued in the cycle of its cancel
    no_issue_when_cancelled :
    assert property (@(posedge clk) disable iff (!rst_ni)
        issue && arb_idx == ClientW'(c) && burst.first && cancel_i[c] |->
        ((burst.tag ^ cancel_tag_i[c]) & cancel_mask_i[c]) != '0);
  end
  // verilog_format: on
`endif

endmodule
