// =============================================================================
// shm_dma_rd_align.sv
// Read data realignment and per-client response
// =============================================================================

module shm_dma_rd_align
  import shm_pkg::*;
#(
    parameter  shm_cfg_t    CFG     = SHM_CFG_LARGE,
    parameter  int unsigned CLIENTS = SHM_RD_CLIENTS,
    localparam int unsigned ClientW = (CLIENTS > 1) ? $clog2(CLIENTS) : 1,
    localparam int unsigned CountW  = SHM_DMA_LEN_W - 3
) (
    input  logic                                 clk,
    input  logic                                 rst_ni,
    input  logic                                 push_valid_i,
    input  logic            [       ClientW-1:0] push_client_i,
    input  logic            [               3:0] push_offset_i,
    input  logic            [        CountW-1:0] push_beats_i,
    input  logic                                 push_extra_i,
    input  logic            [ SHM_DMA_TAG_W-1:0] push_tag_i,
    input  logic                                 beat_valid_i,
    input  logic            [       ClientW-1:0] beat_client_i,
    input  logic            [SHM_AXI_DATA_W-1:0] beat_data_i,
    input  logic                                 beat_err_i,
    output logic                                 rsp_valid_o  [CLIENTS],
    output shm_dma_rd_rsp_t                      rsp_o        [CLIENTS]
);

  localparam int unsigned Depth = CFG.read_bursts + 1;

  typedef struct packed {
    logic [3:0]               offset;
    logic [CountW-1:0]        beats;
    logic                     extra;
    logic [SHM_DMA_TAG_W-1:0] tag;
  } request_t;

  // ===========================================================================
  // Open requests per client
  // ===========================================================================

  request_t               push_entry;
  logic                   fifo_valid [CLIENTS];
  request_t               fifo_head  [CLIENTS];
  logic     [CLIENTS-1:0] fifo_pop;
  logic     [CLIENTS-1:0] fifo_full;

  assign push_entry = '{
          offset: push_offset_i,
          beats: push_beats_i,
          extra: push_extra_i,
          tag: push_tag_i
      };

  // A request is pushed when its first burst issues, which needs a free burst
  // slot. Its entry is popped one cycle after its last burst retires, so in
  // that cycle a client can hold one entry more than it has bursts open. The
  // extra place keeps a push in that cycle from being lost.
  for (genvar c = 0; c < CLIENTS; c++) begin : g_fifo
    shm_fifo #(
        .T    (request_t),
        .DEPTH(Depth)
    ) u_fifo (
        .clk        (clk),
        .rst_ni     (rst_ni),
        .flush_i    (1'b0),
        .in_valid_i (push_valid_i && push_client_i == ClientW'(c)),
        .in_ready_o (),
        .in_data_i  (push_entry),
        .out_valid_o(fifo_valid[c]),
        .out_ready_i(fifo_pop[c]),
        .out_data_o (fifo_head[c]),
        .count_o    (),
        .full_o     (fifo_full[c]),
        .empty_o    ()
    );
  end

  // ===========================================================================
  // Beat stage
  // ===========================================================================

  logic     [        CountW-1:0] count_q    [CLIENTS];
  logic     [SHM_AXI_DATA_W-1:0] prev_q     [CLIENTS];
  logic     [       CLIENTS-1:0] err_q;

  request_t                      head;
  logic                          first;
  logic                          final_beat;
  logic                          sticky;
  logic                          emit;
  logic     [SHM_AXI_DATA_W-1:0] beat_out;

  assign head       = fifo_head[beat_client_i];
  assign first      = count_q[beat_client_i] == '0;
  assign final_beat = count_q[beat_client_i] == head.beats;
  assign sticky     = (err_q[beat_client_i] && !first) || beat_err_i;
  assign emit       = beat_valid_i && !first;

  always_comb begin
    fifo_pop = '0;
    fifo_pop[beat_client_i] = beat_valid_i && final_beat;
  end

  shm_dma_funnel u_beat_funnel (
      .hi_i   (beat_data_i),
      .lo_i   (prev_q[beat_client_i]),
      .shift_i({1'b0, head.offset}),
      .data_o (beat_out)
  );

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int c = 0; c < CLIENTS; c++) begin
        count_q[c] <= '0;
      end
      err_q <= '0;
    end else if (beat_valid_i) begin
      count_q[beat_client_i] <= final_beat ? '0 : count_q[beat_client_i] + 1'b1;
      err_q[beat_client_i]   <= sticky;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_valid_i) begin
      prev_q[beat_client_i] <= beat_data_i;
    end
  end

  // ===========================================================================
  // Flush stage
  // ===========================================================================

  // A request whose last byte sits in its last AXI beat leaves one response
  // beat behind. It goes out in the next cycle, when that client can only be
  // starting a new request, which emits nothing.
  logic                      flush_valid_q;
  logic [       ClientW-1:0] flush_client_q;
  logic [               3:0] flush_offset_q;
  logic [ SHM_DMA_TAG_W-1:0] flush_tag_q;
  logic                      flush_err_q;
  logic [SHM_AXI_DATA_W-1:0] flush_out;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      flush_valid_q <= 1'b0;
    end else begin
      flush_valid_q <= beat_valid_i && final_beat && !head.extra;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_valid_i && final_beat) begin
      flush_client_q <= beat_client_i;
      flush_offset_q <= head.offset;
      flush_tag_q    <= head.tag;
      flush_err_q    <= sticky;
    end
  end

  shm_dma_funnel u_flush_funnel (
      .hi_i   ('0),
      .lo_i   (prev_q[flush_client_q]),
      .shift_i({1'b0, flush_offset_q}),
      .data_o (flush_out)
  );

  // ===========================================================================
  // Responses
  // ===========================================================================

  shm_dma_rd_rsp_t               beat_rsp;
  shm_dma_rd_rsp_t               flush_rsp;
  logic            [CLIENTS-1:0] rsp_valid_q;
  shm_dma_rd_rsp_t               rsp_q       [CLIENTS];

  assign beat_rsp = '{
          data: beat_out,
          tag: head.tag,
          last: final_beat && head.extra,
          err: (err_q[beat_client_i] || (beat_err_i && head.offset != '0))
      };

  assign flush_rsp = '{data: flush_out, tag: flush_tag_q, last: 1'b1, err: flush_err_q};

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q <= '0;
    end else begin
      for (int c = 0; c < CLIENTS; c++) begin
        rsp_valid_q[c] <= (emit && beat_client_i == ClientW'(c))
            || (flush_valid_q && flush_client_q == ClientW'(c));
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < CLIENTS; c++) begin
      if (flush_valid_q && flush_client_q == ClientW'(c)) begin
        rsp_q[c] <= flush_rsp;
      end else if (emit && beat_client_i == ClientW'(c)) begin
        rsp_q[c] <= beat_rsp;
      end
    end
  end

  for (genvar c = 0; c < CLIENTS; c++) begin : g_rsp
    assign rsp_valid_o[c] = rsp_valid_q[c];
    assign rsp_o[c]       = rsp_q[c];
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // verilog_format: off
  beat_has_request :
  assert property (@(posedge clk) disable iff (!rst_ni)
      beat_valid_i |-> fifo_valid[beat_client_i]);

  push_has_room :
  assert property (@(posedge clk) disable iff (!rst_ni)
      push_valid_i |-> !fifo_full[push_client_i]);

  flush_alone :
  assert property (@(posedge clk) disable iff (!rst_ni)
      flush_valid_q && beat_valid_i && beat_client_i == flush_client_q |-> first);
  // verilog_format: on
`endif

endmodule
