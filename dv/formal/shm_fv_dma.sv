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
    input logic                                clk,
    input logic                                rst_ni,
    input logic                                enable_i,
    input logic                                ar_ready_i,
    input logic                                r_valid_i,
    input logic            [              1:0] r_id_i,
    input logic            [              1:0] r_resp_i,
    input logic                                req_valid_i  [SHM_RD_CLIENTS],
    input shm_dma_rd_req_t                     req_i        [SHM_RD_CLIENTS],
    input logic                                cancel_i     [SHM_RD_CLIENTS],
    input logic            [SHM_DMA_TAG_W-1:0] cancel_tag_i [SHM_RD_CLIENTS],
    input logic            [SHM_DMA_TAG_W-1:0] cancel_mask_i[SHM_RD_CLIENTS]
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
      llr_buffers:   3,
      cons_entries:  4
  };

  localparam int unsigned Clients = SHM_RD_CLIENTS;
  localparam int unsigned MaxBursts = CFG.read_bursts;
  localparam int unsigned CountW = $clog2(MaxBursts + 1);
  localparam int unsigned TagW = SHM_DMA_TAG_W;
  localparam int unsigned LenW = 6;

  // requests that wait for their first burst, and issued requests not yet
  // closed, per client
  localparam int unsigned Waiting = 2;
  localparam int unsigned Open = MaxBursts + 3;
  localparam int unsigned WaitW = $clog2(Waiting + 1);
  localparam int unsigned OpenW = $clog2(Open + 1);

  // ===========================================================================
  // Design
  // ===========================================================================

  shm_axi_ax_t     ar;
  logic            ar_valid;
  shm_axi_r_t      r;
  logic            r_ready;
  logic            req_ready   [Clients];
  logic            rsp_valid   [Clients];
  shm_dma_rd_rsp_t rsp         [Clients];
  logic            issued      [Clients];
  logic [TagW-1:0] issued_tag  [Clients];

  shm_dma_rd #(
      .CFG(CFG)
  ) u_rd (
      .clk          (clk),
      .rst_ni       (rst_ni),
      .enable_i     (enable_i),
      .ar_o         (ar),
      .ar_valid_o   (ar_valid),
      .ar_ready_i   (ar_ready_i),
      .r_i          (r),
      .r_valid_i    (r_valid_i),
      .r_ready_o    (r_ready),
      .req_valid_i  (req_valid_i),
      .req_ready_o  (req_ready),
      .req_i        (req_i),
      .rsp_valid_o  (rsp_valid),
      .rsp_o        (rsp),
      .cancel_i     (cancel_i),
      .cancel_tag_i (cancel_tag_i),
      .cancel_mask_i(cancel_mask_i),
      .issued_o     (issued),
      .issued_tag_o (issued_tag)
  );

  // ===========================================================================
  // AXI slave
  // ===========================================================================

  // Each ID keeps its bursts in order, and the IDs interleave freely. Every
  // byte of a beat carries the ID that it answers.
  logic first_q = 1'b1;

  always_ff @(posedge clk) first_q <= 1'b0;

  logic [Clients-1:0][MaxBursts-1:0][LenW-1:0] len_q;
  logic [Clients-1:0][   CountW-1:0]      queued_q;
  logic [Clients-1:0][LenW-1:0]           beat_q;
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
        beat_q[r_id_i] <= r.last ? '0 : beat_q[r_id_i] + 1'b1;
        if (r.last) begin
          for (int b = 0; b < MaxBursts - 1; b++) len_q[r_id_i][b] <= len_q[r_id_i][b+1];
        end
      end
      if (ar_take) begin
        len_q[ar_id][queued_q[ar_id]-CountW'(r_take && r.last && r_id_i == ar_id)] <= ar.len[LenW-1:0];
      end
      for (int c = 0; c < Clients; c++) begin
        queued_q[c] <= queued_q[c] + CountW'(ar_take && ar_id == 2'(c))
            - CountW'(r_take && r.last && r_id_i == 2'(c));
      end
      inflight_q <= inflight_q + CountW'(ar_take) - CountW'(r_take && r.last);
    end
  end

  // ===========================================================================
  // Clients
  // ===========================================================================

  // Every request has a length, and each client numbers its requests in its
  // tags. The DMA only carries tags and compares them with a cancel, so
  // numbering them hides nothing. Cancels are free.
  logic [Clients-1:0][TagW-1:0] req_count_q;

  function automatic logic cancel_hit(int unsigned client, logic [TagW-1:0] tag);
    return cancel_i[client] && ((tag ^ cancel_tag_i[client]) & cancel_mask_i[client]) == '0;
  endfunction

  always_comb begin
    if (first_q) assume (!rst_ni);
    if (r_valid_i) assume (r_ready && queued_q[r_id_i] != '0);
    for (int c = 0; c < Clients; c++) begin
      if (req_valid_i[c]) assume (req_i[c].len != '0 && req_i[c].tag == req_count_q[c]);
    end
  end

  // A request waits from its hand-over until the DMA reports its first burst
  // issued, unless a matching cancel comes first, and is then open until its
  // last response beat.
  logic [Clients-1:0][  WaitW-1:0]           wait_n_q;
  logic [Clients-1:0][Waiting-1:0][TagW-1:0] wait_tag_q;
  logic [Clients-1:0][  OpenW-1:0]           open_n_q;
  logic [Clients-1:0][   Open-1:0][TagW-1:0] open_tag_q;
  logic [Clients-1:0][        2:0]           issue_n_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      req_count_q <= '0;
      wait_n_q    <= '0;
      open_n_q    <= '0;
      issue_n_q   <= '0;
    end else begin
      for (int c = 0; c < Clients; c++) begin
        logic [  WaitW-1:0]           wait_n;
        logic [Waiting-1:0][TagW-1:0] wait_tag;
        logic [  OpenW-1:0]           open_n;
        logic [   Open-1:0][TagW-1:0] open_tag;

        // waiting requests: issue of the oldest, cancels, hand-over
        wait_n   = '0;
        wait_tag = wait_tag_q[c];
        for (int k = 0; k < Waiting; k++) begin
          if (WaitW'(k) < wait_n_q[c] && !(k == 0 && issued[c]) && !cancel_hit(c, wait_tag_q[c][k])) begin
            wait_tag[wait_n] = wait_tag_q[c][k];
            wait_n           = wait_n + 1'b1;
          end
        end
        if (req_valid_i[c] && req_ready[c]) begin
          req_count_q[c] <= req_count_q[c] + 1'b1;
          if (!cancel_hit(c, req_i[c].tag) && wait_n != WaitW'(Waiting)) begin
            wait_tag[wait_n] = req_i[c].tag;
            wait_n           = wait_n + 1'b1;
          end
        end
        wait_n_q[c]   <= wait_n;
        wait_tag_q[c] <= wait_tag;

        // open requests: the oldest closes with its last beat
        open_n   = open_n_q[c];
        open_tag = open_tag_q[c];
        if (rsp_valid[c] && rsp[c].last && open_n != '0) begin
          for (int k = 0; k < Open - 1; k++) open_tag[k] = open_tag[k+1];
          open_n = open_n - 1'b1;
        end
        if (issued[c] && open_n != OpenW'(Open)) begin
          open_tag[open_n] = issued_tag[c];
          open_n           = open_n + 1'b1;
        end
        if (issued[c]) issue_n_q[c] <= issue_n_q[c] + 3'd1;
        open_n_q[c]   <= open_n;
        open_tag_q[c] <= open_tag;
      end
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  function automatic logic in_block(shm_axi_ax_t ax);
    if (ax.id == SHM_AXI_ID_W'(SHM_RD_LLR)) begin
      return ax.len[7:6] == '0 && {1'b0, ax.addr[9:4]} + 7'(ax.len[5:0]) < 7'd64;
    end
    return ax.len[7:4] == '0 && {1'b0, ax.addr[7:4]} + 5'(ax.len[3:0]) < 5'd16
        && ax.id < SHM_AXI_ID_W'(Clients);
  endfunction

  always_comb begin
    if (rst_ni && !first_q && !DELIVERY) begin
      // at most CFG.read_bursts bursts between the address and the last beat
      bursts_in_flight : assert (inflight_q <= CountW'(MaxBursts));

      // LLR bursts stay inside 1 KB and the others inside 256 bytes, so
      // no burst crosses a 4 KB boundary
      if (ar_valid) begin
        burst_in_block : assert (in_block(ar));
      end
    end
  end

  // The first burst issued for a client belongs to its oldest waiting
  // request, which no cancel of that cycle matches. Every response beat of a
  // client carries the tag of its oldest open request and bytes of that
  // client's R beats only, and a request closes once.
  always_comb begin
    if (rst_ni && !first_q && DELIVERY) begin
      for (int c = 0; c < Clients; c++) begin
        if (issued[c]) begin
          assert (wait_n_q[c] != '0 && issued_tag[c] == wait_tag_q[c][0] && !cancel_hit(c, issued_tag[c]));
        end
        if (rsp_valid[c]) begin
          assert (open_n_q[c] != '0 && rsp[c].tag == open_tag_q[c][0]);
          for (int b = 0; b < SHM_BEAT_BYTES; b++) begin
            assert (rsp[c].data[8*b+:8] == 8'h00 || rsp[c].data[8*b+:8] == {4'hA, 2'(c), 2'b00});
          end
        end
      end
    end
  end

  // reachable cases: both bursts in flight, a burst that ends at a 4 KB
  // boundary, and a request closed after a cancel dropped a later one
  logic [Clients-1:0] dropped_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      dropped_q <= '0;
    end else begin
      for (int c = 0; c < Clients; c++) begin
        for (int k = 0; k < Waiting; k++) begin
          if (WaitW'(k) < wait_n_q[c] && cancel_hit(c, wait_tag_q[c][k])) dropped_q[c] <= 1'b1;
        end
      end
    end
  end

  always_comb begin
    if (rst_ni && !first_q) begin
      cover (inflight_q == CountW'(MaxBursts));
      cover (ar_valid && {1'b0, ar.addr[11:4]} + 9'(ar.len) == 9'd255);
      cover (ar_valid && ar.id == SHM_AXI_ID_W'(SHM_RD_LLR) && ar.len == 8'd63);
      cover (rsp_valid[0] && rsp[0].last && dropped_q[0] && open_n_q[0] == OpenW'(1));
      cover (rsp_valid[1] && rsp[1].last && dropped_q[1] && open_n_q[1] == OpenW'(1));
    end
  end

  // ===========================================================================
  // Burst record
  // ===========================================================================

  // Every burst from its issue to its last R beat, per client in issue order,
  // with the issue number of its request and its length.
  logic [Clients-1:0][   CountW-1:0]      burst_count_q;
  logic [Clients-1:0][MaxBursts-1:0][2:0] burst_req_q;
  logic [Clients-1:0][MaxBursts-1:0][LenW-1:0] burst_len_q;
  logic                                   issue;
  logic [          1:0]                   issue_client;
  logic                                   retire;

  assign issue        = u_rd.issue;
  assign issue_client = 2'(u_rd.arb_idx);
  assign retire       = r_take && r.last;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      burst_count_q <= '0;
    end else begin
      if (retire) begin
        for (int b = 0; b < MaxBursts - 1; b++) begin
          burst_req_q[r_id_i][b] <= burst_req_q[r_id_i][b+1];
          burst_len_q[r_id_i][b] <= burst_len_q[r_id_i][b+1];
        end
      end
      if (issue) begin
        burst_req_q[issue_client][burst_count_q[issue_client]-CountW'(retire && r_id_i == issue_client)]
            <= issue_n_q[issue_client] - 3'(!u_rd.burst.first);
        burst_len_q[issue_client][burst_count_q[issue_client]-CountW'(retire && r_id_i == issue_client)]
            <= u_rd.burst.len;
      end
      for (int c = 0; c < Clients; c++) begin
        burst_count_q[c] <= burst_count_q[c] + CountW'(issue && issue_client == 2'(c))
            - CountW'(retire && r_id_i == 2'(c));
      end
    end
  end

  // ===========================================================================
  // Invariants for the induction step
  // ===========================================================================

  // AR skid buffer
  logic              skid_out_valid;
  logic              skid_hold_valid;
  shm_axi_ax_t       skid_out;
  shm_axi_ax_t       skid_hold;
  logic [CountW-1:0] skid_count;

  assign skid_out_valid  = u_rd.u_ar_skid.out_valid_q;
  assign skid_hold_valid = u_rd.u_ar_skid.skid_valid_q;
  assign skid_out        = u_rd.u_ar_skid.out_data_q;
  assign skid_hold       = u_rd.u_ar_skid.skid_data_q;
  assign skid_count      = CountW'(skid_out_valid) + CountW'(skid_hold_valid);


  // the bursts counted by the DMA are in the skid buffer or on the bus
  always_comb begin
    if (rst_ni && !first_q) begin
      logic [CountW+1:0] queued_sum;
      queued_sum = '0;
      for (int c = 0; c < Clients; c++) queued_sum = queued_sum + (CountW + 2)'(queued_q[c]);
      assert (u_rd.outstanding_q <= CountW'(MaxBursts));
      assert ((CountW + 1)'(u_rd.outstanding_q) == (CountW + 1)'(inflight_q) + (CountW + 1)'(skid_count));
      assert ((CountW + 2)'(inflight_q) == queued_sum);
      assert (!skid_hold_valid || skid_out_valid);
      if (skid_out_valid) assert (in_block(skid_out));
      if (skid_hold_valid) assert (in_block(skid_hold));
      for (int c = 0; c < Clients; c++) begin
        if (queued_q[c] == '0) assert (beat_q[c] == '0);
        else assert (beat_q[c] <= len_q[c][0]);
        if (c != SHM_RD_LLR) begin
          for (int b = 0; b < MaxBursts; b++) begin
            if (CountW'(b) < queued_q[c]) assert (len_q[c][b][LenW-1:4] == '0);
          end
        end
      end
    end
  end

  // Per client: the request stage and burst stage of the splitter, and the
  // open-request FIFO of the realignment.
  localparam int unsigned BeatsW = SHM_DMA_LEN_W - 3;
  localparam int unsigned FifoDepth = MaxBursts + 1;
  localparam int unsigned FifoCountW = $clog2(FifoDepth + 1);
  localparam int unsigned FifoPtrW = $clog2(FifoDepth);
  localparam int unsigned EntryW = 4 + BeatsW + 1 + TagW;

  logic [Clients-1:0]                            split_req_valid;
  logic [Clients-1:0][TagW-1:0]                  split_req_tag;
  logic [Clients-1:0][BeatsW-1:0]                split_req_beats;
  logic [Clients-1:0]                            split_req_extra;
  logic [Clients-1:0]                            split_valid;
  logic [Clients-1:0]                            split_first;
  logic [Clients-1:0][TagW-1:0]                  split_tag;
  logic [Clients-1:0][BeatsW-1:0]                split_left;
  logic [Clients-1:0][BeatsW-1:0]                split_beats;
  logic [Clients-1:0][3:0]                       split_offset;
  logic [Clients-1:0]                            split_extra;
  logic [Clients-1:0][FifoCountW-1:0]            fifo_count;
  logic [Clients-1:0][FifoPtrW-1:0]              fifo_rd;
  logic [Clients-1:0][FifoPtrW-1:0]              fifo_wr;
  logic [Clients-1:0][FifoDepth-1:0][EntryW-1:0] fifo_entry;
  logic [Clients-1:0][BeatsW-1:0]                align_count;
  logic [Clients-1:0][SHM_AXI_DATA_W-1:0]        align_prev;

  for (genvar c = 0; c < Clients; c++) begin : g_client
    assign split_req_valid[c] = u_rd.g_split[c].u_split.req_valid_q;
    assign split_req_tag[c]   = u_rd.g_split[c].u_split.req_tag_q;
    assign split_req_beats[c] = u_rd.g_split[c].u_split.req_beats_q;
    assign split_req_extra[c] = u_rd.g_split[c].u_split.req_extra_q;
    assign split_valid[c]     = u_rd.g_split[c].u_split.burst_valid_q;
    assign split_first[c]     = u_rd.g_split[c].u_split.first_q;
    assign split_tag[c]       = u_rd.g_split[c].u_split.tag_q;
    assign split_left[c]      = u_rd.g_split[c].u_split.left_q;
    assign split_beats[c]     = u_rd.g_split[c].u_split.beats_q;
    assign split_offset[c]    = u_rd.g_split[c].u_split.offset_q;
    assign split_extra[c]     = u_rd.g_split[c].u_split.extra_q;
    assign fifo_count[c]      = u_rd.u_align.g_fifo[c].u_fifo.count_q;
    assign fifo_rd[c]         = u_rd.u_align.g_fifo[c].u_fifo.rd_ptr_q;
    assign fifo_wr[c]         = u_rd.u_align.g_fifo[c].u_fifo.wr_ptr_q;
    for (genvar k = 0; k < FifoDepth; k++) begin : g_entry
      assign fifo_entry[c][k] = u_rd.u_align.g_fifo[c].u_fifo.storage[k];
    end
    assign align_count[c] = u_rd.u_align.count_q[c];
    assign align_prev[c]  = u_rd.u_align.prev_q[c];
  end

  function automatic logic one_hot(logic [Clients-1:0] bits);
    return bits != '0 && (bits & (bits - 1'b1)) == '0;
  endfunction

  function automatic logic [SHM_AXI_DATA_W-1:0] pattern(int unsigned client);
    return {SHM_BEAT_BYTES{4'hA, 2'(client), 2'b00}};
  endfunction

  logic       beat_valid;
  logic [1:0] beat_client;
  logic       flush_valid;
  logic [1:0] flush_client;

  assign beat_valid   = u_rd.beat_valid_q;
  assign beat_client  = 2'(u_rd.beat_client_q);
  assign flush_valid  = u_rd.u_align.flush_valid_q;
  assign flush_client = 2'(u_rd.u_align.flush_client_q);

  always_comb begin
    if (rst_ni && !first_q && DELIVERY) begin
      // the round-robin pointer and a held grant
      assert (one_hot(u_rd.u_arb.next_q));
      if (u_rd.u_arb.hold_q) begin
        assert (one_hot(u_rd.u_arb.hold_gnt_q) && (u_rd.u_arb.hold_gnt_q & ~u_rd.arb_req) == '0);
      end

      if (beat_valid) assert (u_rd.beat_data_q == pattern(beat_client));
      if (flush_valid) assert (align_prev[flush_client] == pattern(flush_client));

      for (int c = 0; c < Clients; c++) begin
        logic [FifoPtrW-1:0] slot;
        logic [TagW-1:0]     entry_tag;
        logic [2:0]          entry_req;
        logic [2:0]          fifo_base;
        logic [15:0]         owed;
        logic [15:0]         supply;
        logic                pipe;
        logic                rsp_last;
        logic                flushing;
        logic [OpenW-1:0]    closing;

        pipe     = beat_valid && beat_client == 2'(c);
        rsp_last = rsp_valid[c] && rsp[c].last;
        flushing = flush_valid && flush_client == 2'(c);
        closing  = OpenW'(rsp_last) + OpenW'(flushing);

        // bursts recorded against the bus and the skid buffer, oldest first
        assert (burst_count_q[c] == queued_q[c]
            + CountW'(skid_out_valid && skid_out.id == SHM_AXI_ID_W'(c))
            + CountW'(skid_hold_valid && skid_hold.id == SHM_AXI_ID_W'(c)));
        for (int b = 0; b < MaxBursts; b++) begin
          if (CountW'(b) < queued_q[c]) assert (burst_len_q[c][b] == len_q[c][b]);
        end
        if (skid_out_valid && skid_out.id == SHM_AXI_ID_W'(c)) begin
          assert (burst_len_q[c][queued_q[c]] == skid_out.len[LenW-1:0]);
        end
        if (skid_hold_valid && skid_hold.id == SHM_AXI_ID_W'(c)) begin
          assert (burst_len_q[c][queued_q[c]+CountW'(skid_out_valid && skid_out.id == SHM_AXI_ID_W'(c))]
              == skid_hold.len[LenW-1:0]);
        end

        // a request with one AXI beat more than data beats has two at least
        if (split_req_valid[c] && split_req_extra[c]) assert (split_req_beats[c] != '0);
        if (split_valid[c] && split_extra[c]) assert (split_beats[c] != '0);
        for (int i = 0; i < FifoDepth; i++) begin
          slot = FifoPtrW'((32'(fifo_rd[c]) + i) % FifoDepth);
          if (FifoCountW'(i) < fifo_count[c] && fifo_entry[c][slot][TagW]) begin
            assert (fifo_entry[c][slot][TagW+1+:BeatsW] != '0);
          end
        end

        // waiting requests are in the splitter, oldest in the burst stage
        assert (wait_n_q[c] == WaitW'(split_req_valid[c]) + WaitW'(split_valid[c] && split_first[c]));
        if (split_valid[c] && split_first[c]) begin
          assert (wait_tag_q[c][0] == split_tag[c]);
          if (split_req_valid[c]) assert (wait_tag_q[c][1] == split_req_tag[c]);
          assert (split_left[c] == split_beats[c]);
        end else if (split_req_valid[c]) begin
          assert (wait_tag_q[c][0] == split_req_tag[c]);
        end

        // open requests: closing, then in the FIFO
        assert (fifo_count[c] <= FifoCountW'(FifoDepth));
        assert (32'(fifo_rd[c]) < FifoDepth && 32'(fifo_wr[c]) < FifoDepth);
        assert (32'(fifo_wr[c]) == (32'(fifo_rd[c]) + 32'(fifo_count[c])) % FifoDepth);
        assert (open_n_q[c] == closing + OpenW'(fifo_count[c]));
        if (flushing) assert (u_rd.u_align.flush_tag_q == open_tag_q[c][rsp_last]);
        if (rsp_valid[c] && !rsp[c].last) assert (flushing || fifo_count[c] != '0);
        if (split_valid[c] && !split_first[c]) begin
          slot = FifoPtrW'((32'(fifo_rd[c]) + 32'(fifo_count[c]) + FifoDepth - 1) % FifoDepth);
          assert (fifo_count[c] != '0);
          assert (fifo_entry[c][slot] == {split_offset[c], split_beats[c], split_extra[c], split_tag[c]});
        end

        // beats: each open request is owed its beats by the pipeline, the
        // recorded bursts and the splitter
        if (fifo_count[c] == '0) assert (align_count[c] == '0 && !pipe);
        else assert (align_count[c] <= fifo_entry[c][fifo_rd[c]][TagW+1+:BeatsW]);
        if (align_count[c] != '0) assert (align_prev[c] == pattern(c));
        fifo_base = issue_n_q[c] - 3'(fifo_count[c]);
        for (int b = 0; b < MaxBursts; b++) begin
          if (CountW'(b) < burst_count_q[c]) begin
            assert (3'(burst_req_q[c][b] - fifo_base) < 3'(fifo_count[c]));
          end
        end
        if (burst_count_q[c] == CountW'(2)) begin
          assert (3'(burst_req_q[c][1] - fifo_base) >= 3'(burst_req_q[c][0] - fifo_base));
        end
        for (int i = 0; i < FifoDepth; i++) begin
          if (FifoCountW'(i) < fifo_count[c]) begin
            slot      = FifoPtrW'((32'(fifo_rd[c]) + i) % FifoDepth);
            entry_tag = fifo_entry[c][slot][TagW-1:0];
            entry_req = fifo_base + 3'(i);
            assert (entry_tag == open_tag_q[c][32'(closing)+i]);
            owed = 16'(fifo_entry[c][slot][TagW+1+:BeatsW]) + 16'd1;
            if (i == 0) owed = owed - 16'(align_count[c]);
            supply = (i == 0 && pipe) ? 16'd1 : 16'd0;
            for (int b = 0; b < MaxBursts; b++) begin
              if (CountW'(b) < burst_count_q[c] && burst_req_q[c][b] == entry_req) begin
                supply = supply + 16'(burst_len_q[c][b]) + 16'd1 - ((b == 0) ? 16'(beat_q[c]) : 16'd0);
              end
            end
            if (split_valid[c] && !split_first[c] && FifoCountW'(i + 1) == fifo_count[c]) begin
              supply = supply + 16'(split_left[c]) + 16'd1;
            end
            assert (owed == supply);
          end
        end
      end
    end
  end

endmodule
