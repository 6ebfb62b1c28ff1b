// =============================================================================
// shm_fv_bind_dma.sv
// DMA read delivery assertions for simulation
// =============================================================================

module shm_fv_dma_check
  import shm_pkg::*;
#(
    localparam int unsigned Clients = SHM_RD_CLIENTS
) (
    input logic                                clk,
    input logic                                rst_ni,
    input logic                                req_valid_i  [Clients],
    input logic                                req_ready_o  [Clients],
    input shm_dma_rd_req_t                     req_i        [Clients],
    input logic                                cancel_i     [Clients],
    input logic            [SHM_DMA_TAG_W-1:0] cancel_tag_i [Clients],
    input logic            [SHM_DMA_TAG_W-1:0] cancel_mask_i[Clients],
    input logic                                issued_o     [Clients],
    input logic            [SHM_DMA_TAG_W-1:0] issued_tag_o [Clients],
    input shm_axi_r_t                          r_i,
    input logic                                r_valid_i,
    input logic                                r_ready_o,
    input logic                                rsp_valid_o  [Clients],
    input shm_dma_rd_rsp_t                     rsp_o        [Clients]
);

  localparam int unsigned History = 8;
  localparam int unsigned BeatsW = SHM_DMA_LEN_W - 3;

  typedef struct {
    logic [SHM_DMA_TAG_W-1:0] tag;
    logic [3:0]               offset;
    logic [BeatsW-1:0]        beats;
    int unsigned              seq;
  } request_t;

  typedef struct {
    int unsigned              seq;
    int unsigned              index;
    logic [SHM_AXI_DATA_W-1:0] data;
  } beat_t;

  // ===========================================================================
  // Requests and beats per client
  // ===========================================================================

  // A request waits from its hand-over until its first burst is issued,
  // unless a matching cancel comes first, and is then open until its last
  // response beat. R beats are given to the open requests in turn.
  request_t    waiting     [Clients][$];
  request_t    open        [Clients][$];
  beat_t       history     [Clients][History];
  int unsigned issue_seq   [Clients];
  int unsigned rx_request  [Clients];
  int unsigned rx_beat     [Clients];
  int unsigned rsp_beat    [Clients];
  int unsigned hist_next   [Clients];

  logic        issue_ok    [Clients];
  logic        rsp_ok      [Clients];
  logic        data_ok     [Clients];
  logic        beat_ok;

  function automatic logic hit(int unsigned c, logic [SHM_DMA_TAG_W-1:0] tag);
    return cancel_i[c] && ((tag ^ cancel_tag_i[c]) & cancel_mask_i[c]) == '0;
  endfunction

  // byte of the request's AXI beats, zero past the last one
  function automatic logic [7:0] stream_byte(int unsigned c, request_t req, int unsigned pos);
    int unsigned index;
    index = pos / SHM_BEAT_BYTES;
    if (index > int'(req.beats)) return 8'h00;
    for (int h = 0; h < History; h++) begin
      if (history[c][h].seq == req.seq && history[c][h].index == index) begin
        return history[c][h].data[8*(pos%SHM_BEAT_BYTES)+:8];
      end
    end
    return 8'hXX;
  endfunction

  always_comb begin
    beat_ok = !r_valid_i || !r_ready_o || r_i.id < SHM_AXI_ID_W'(Clients);
    for (int c = 0; c < Clients; c++) begin
      issue_ok[c] = 1'b1;
      rsp_ok[c]   = 1'b1;
      data_ok[c]  = 1'b1;
      if (issued_o[c]) begin
        issue_ok[c] = waiting[c].size() != 0 && !hit(c, issued_tag_o[c]);
        if (issue_ok[c]) issue_ok[c] = issued_tag_o[c] == waiting[c][0].tag;
      end
      if (rsp_valid_o[c]) begin
        rsp_ok[c] = open[c].size() != 0;
        if (rsp_ok[c]) begin
          rsp_ok[c] = rsp_o[c].tag == open[c][0].tag;
          for (int b = 0; b < SHM_BEAT_BYTES; b++) begin
            if (rsp_o[c].data[8*b+:8] !== stream_byte(
                    c, open[c][0], int'(open[c][0].offset) + SHM_BEAT_BYTES * rsp_beat[c] + b
                )) begin
              data_ok[c] = 1'b0;
            end
          end
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int c = 0; c < Clients; c++) begin
        waiting[c].delete();
        open[c].delete();
        issue_seq[c]  <= 0;
        rx_request[c] <= 0;
        rx_beat[c]    <= 0;
        rsp_beat[c]   <= 0;
        hist_next[c]  <= 0;
        for (int h = 0; h < History; h++) history[c][h].seq <= '1;
      end
    end else begin
      // R beats, in issue order per client
      if (r_valid_i && r_ready_o && r_i.id < SHM_AXI_ID_W'(Clients)) begin
        automatic int unsigned c = int'(r_i.id);
        automatic request_t rx;
        if (rx_request[c] - open[c][0].seq < open[c].size()) begin
          rx = open[c][rx_request[c]-open[c][0].seq];
          history[c][hist_next[c]] <= '{seq: rx.seq, index: rx_beat[c], data: r_i.data};
          hist_next[c] <= (hist_next[c] + 1) % History;
          if (rx_beat[c] == int'(rx.beats)) begin
            rx_request[c] <= rx_request[c] + 1;
            rx_beat[c]    <= 0;
          end else begin
            rx_beat[c] <= rx_beat[c] + 1;
          end
        end
      end

      for (int c = 0; c < Clients; c++) begin
        // responses close the oldest open request
        if (rsp_valid_o[c] && open[c].size() != 0) begin
          if (rsp_o[c].last) begin
            void'(open[c].pop_front());
            rsp_beat[c] <= 0;
          end else begin
            rsp_beat[c] <= rsp_beat[c] + 1;
          end
        end

        // issue, cancels, then hand-over
        if (issued_o[c] && waiting[c].size() != 0) begin
          automatic request_t req = waiting[c].pop_front();
          req.seq = issue_seq[c];
          open[c].push_back(req);
          issue_seq[c] <= issue_seq[c] + 1;
        end
        for (int k = waiting[c].size() - 1; k >= 0; k--) begin
          if (hit(c, waiting[c][k].tag)) waiting[c].delete(k);
        end
        if (req_valid_i[c] && req_ready_o[c] && !hit(c, req_i[c].tag)) begin
          automatic logic [SHM_DMA_LEN_W:0] span;
          span = {1'b0, req_i[c].len} + (SHM_DMA_LEN_W + 1)'(req_i[c].addr[3:0]) - 1'b1;
          waiting[c].push_back('{
              tag: req_i[c].tag,
              offset: req_i[c].addr[3:0],
              beats: BeatsW'(span[SHM_DMA_LEN_W:4]),
              seq: 0
          });
        end
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // verilog_format: off
  r_of_a_client :
  assert property (@(posedge clk) disable iff (!rst_ni) beat_ok);

  for (genvar c = 0; c < Clients; c++) begin : g_client
    // the first burst belongs to the oldest waiting request, not cancelled
    issue_of_oldest :
    assert property (@(posedge clk) disable iff (!rst_ni) issue_ok[c]);

    // a response carries the tag of the oldest open request, which closes once
    response_of_oldest :
    assert property (@(posedge clk) disable iff (!rst_ni) rsp_ok[c]);

    // and the bytes of that request's own R beats, realigned
    response_data :
    assert property (@(posedge clk) disable iff (!rst_ni) data_ok[c]);
  end
  // verilog_format: on

endmodule

bind shm_dma_rd shm_fv_dma_check u_fv_dma_check (
    .clk          (clk),
    .rst_ni       (rst_ni),
    .req_valid_i  (req_valid_i),
    .req_ready_o  (req_ready_o),
    .req_i        (req_i),
    .cancel_i     (cancel_i),
    .cancel_tag_i (cancel_tag_i),
    .cancel_mask_i(cancel_mask_i),
    .issued_o     (issued_o),
    .issued_tag_o (issued_tag_o),
    .r_i          (r_i),
    .r_valid_i    (r_valid_i),
    .r_ready_o    (r_ready_o),
    .rsp_valid_o  (rsp_valid_o),
    .rsp_o        (rsp_o)
);
