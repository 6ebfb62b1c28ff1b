// =============================================================================
// shm_fv_dma.sv
// Formal harness of the DMA read path
// =============================================================================

module shm_fv_dma
  import shm_pkg::*;
#(
    // bursts and their addresses, or what each client receives
    parameter bit DELIVERY = 1'b0
) (
    input logic            clk,
    input logic            rst_ni,
    input logic            enable_i,
    input logic            ar_ready_i,
    input logic            r_valid_i,
    input logic [     1:0] r_id_i,
    input logic [     1:0] r_resp_i,
    input logic            req_valid_i[SHM_RD_CLIENTS],
    input shm_dma_rd_req_t req_i      [SHM_RD_CLIENTS]
);

  // Two bursts in flight instead of eight: the limit is CFG.read_bursts in
  // every check of the read path, and two reach it within the depth.
  localparam shm_cfg_t CFG = '{
      num_engines:   2,
      fg_per_path:   32,
      num_paths:     8,
      dec_n_log_max: 9,
      enc_n_log_max: 10,
      e_max:         8192,
      read_bursts:   2,
      write_bursts:  8,
      reorder_depth: 16,
      ring_jobs:     4,
      llr_buffers:   3
  };

  localparam int unsigned Clients = SHM_RD_CLIENTS;
  localparam int unsigned MaxBursts = CFG.read_bursts;
  localparam int unsigned CountW = $clog2(MaxBursts + 1);

  // ===========================================================================
  // Design
  // ===========================================================================

  shm_axi_ax_t     ar;
  logic            ar_valid;
  shm_axi_r_t      r;
  logic            r_ready;
  logic            req_ready[Clients];
  logic            rsp_valid[Clients];
  shm_dma_rd_rsp_t rsp      [Clients];

  shm_dma_rd #(
      .CFG(CFG)
  ) u_rd (
      .clk        (clk),
      .rst_ni     (rst_ni),
      .enable_i   (enable_i),
      .ar_o       (ar),
      .ar_valid_o (ar_valid),
      .ar_ready_i (ar_ready_i),
      .r_i        (r),
      .r_valid_i  (r_valid_i),
      .r_ready_o  (r_ready),
      .req_valid_i(req_valid_i),
      .req_ready_o(req_ready),
      .req_i      (req_i),
      .rsp_valid_o(rsp_valid),
      .rsp_o      (rsp)
  );

  // ===========================================================================
  // AXI slave
  // ===========================================================================

  // Each ID keeps its bursts in order, and the IDs interleave freely. Every
  // byte of a beat carries the ID that it answers.
  logic first_q = 1'b1;

  always_ff @(posedge clk) first_q <= 1'b0;

  logic [Clients-1:0][MaxBursts-1:0][3:0] len_q;
  logic [Clients-1:0][   CountW-1:0]      queued_q;
  logic [Clients-1:0][          3:0]      beat_q;
  logic [   CountW-1:0]                   inflight_q;
  logic                                   ar_take;
  logic                                   r_take;
  logic [          1:0]                   ar_id;

  assign ar_id   = ar.id[1:0];
  assign ar_take = ar_valid && ar_ready_i;
  assign r_take  = r_valid_i && r_ready;

  assign r.id   = SHM_AXI_ID_W'(r_id_i);
  assign r.data = {SHM_BEAT_BYTES{4'hA, r_id_i, 2'b00}};
  assign r.resp = r_resp_i;
  assign r.last = beat_q[r_id_i] == len_q[r_id_i][0];

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      queued_q   <= '0;
      beat_q     <= '0;
      inflight_q <= '0;
    end else begin
      if (r_take) begin
        beat_q[r_id_i] <= r.last ? '0 : beat_q[r_id_i] + 4'd1;
        if (r.last) begin
          for (int b = 0; b < MaxBursts - 1; b++) len_q[r_id_i][b] <= len_q[r_id_i][b+1];
        end
      end
      if (ar_take) begin
        len_q[ar_id][queued_q[ar_id]-CountW'(r_take && r.last && r_id_i == ar_id)] <= ar.len[3:0];
      end
      for (int c = 0; c < Clients; c++) begin
        queued_q[c] <= queued_q[c] + CountW'(ar_take && ar_id == 2'(c))
            - CountW'(r_take && r.last && r_id_i == 2'(c));
      end
      inflight_q <= inflight_q + CountW'(ar_take) - CountW'(r_take && r.last);
    end
  end

  // Clients: every request has a length, and each client numbers its
  // requests in its tags. The DMA only carries tags, so numbering them
  // hides nothing.
  logic [Clients-1:0][SHM_DMA_TAG_W-1:0] req_count_q;
  logic [Clients-1:0][SHM_DMA_TAG_W-1:0] done_count_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      req_count_q  <= '0;
      done_count_q <= '0;
    end else begin
      for (int c = 0; c < Clients; c++) begin
        if (req_valid_i[c] && req_ready[c]) req_count_q[c] <= req_count_q[c] + 1'b1;
        if (rsp_valid[c] && rsp[c].last) done_count_q[c] <= done_count_q[c] + 1'b1;
      end
    end
  end

  always_comb begin
    if (first_q) assume (!rst_ni);
    if (r_valid_i) assume (r_ready && queued_q[r_id_i] != '0);
    for (int c = 0; c < Clients; c++) begin
      if (req_valid_i[c]) assume (req_i[c].len != '0 && req_i[c].tag == req_count_q[c]);
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  always_comb begin
    if (rst_ni && !first_q && !DELIVERY) begin
      // at most CFG.read_bursts bursts between the address and the last beat
      bursts_in_flight : assert (inflight_q <= CountW'(MaxBursts));

      // no burst crosses a 4 KB boundary
      if (ar_valid) begin
        burst_in_page : assert (ar.len[7:4] == '0 && {1'b0, ar.addr[11:4]} + 9'(ar.len[3:0]) < 9'd256);
      end
    end
  end

  // Every response beat of a client carries the tag of its oldest open
  // request and bytes of that client's R beats only, and a request closes
  // once.
  always_comb begin
    if (rst_ni && !first_q && DELIVERY) begin
      for (int c = 0; c < Clients; c++) begin
        if (rsp_valid[c]) begin
          assert (rsp[c].tag == done_count_q[c]);
          assert (done_count_q[c] != req_count_q[c]);
          for (int b = 0; b < SHM_BEAT_BYTES; b++) begin
            assert (rsp[c].data[8*b+:8] == 8'h00 || rsp[c].data[8*b+:8] == {4'hA, 2'(c), 2'b00});
          end
        end
      end
    end
  end

endmodule
