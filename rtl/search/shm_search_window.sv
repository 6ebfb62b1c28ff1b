// =============================================================================
// shm_search_window.sv
// Reorder window, in-order retirement and hit records
// =============================================================================

module shm_search_window
  import shm_pkg::*;
#(
    parameter shm_cfg_t CFG = SHM_CFG_LARGE
) (
    input  logic                             clk,
    input  logic                             rst_ni,
    input  logic            [ SHM_RINGS-1:0] abort_i,
    output logic            [           1:0] busy_o,
    input  logic                             start_valid_i,
    input  logic                             start_ctx_i,
    input  logic                             alloc_valid_i,
    output logic                             alloc_ready_o,
    output logic            [ SHM_WIN_W-1:0] alloc_tag_o,
    input  logic                             alloc_pbch_i,
    input  logic                             alloc_ctx_i,
    input  logic            [           5:0] alloc_cand_i,
    input  logic            [           1:0] alloc_size_i,
    input  logic            [   SHM_A_W-1:0] alloc_a_i,
    input  logic            [           8:0] alloc_skipped_i,
    input  logic                             launch_valid_i,
    input  logic            [ SHM_WIN_W-1:0] launch_tag_i,
    input  logic                             flush_valid_i,
    input  logic            [ SHM_WIN_W-1:0] flush_tag_i,
    input  logic                             unhold_valid_i,
    input  logic            [ SHM_WIN_W-1:0] unhold_tag_i,
    output logic                             release_valid_o,
    output logic            [ SHM_ENG_W-1:0] release_engine_o,
    output logic            [ SHM_WIN_W-1:0] release_tag_o,
    input  logic                             res_valid_i         [CFG.num_engines],
    output logic                             res_ready_o         [CFG.num_engines],
    input  shm_dec_result_t                  res_i               [CFG.num_engines],
    input  shm_set_desc_t                    desc_i              [              2],
    input  logic            [           1:0] failed_i,
    input  logic            [          15:0] hits_i              [              2],
    input  logic            [           1:0] room_i,
    output logic                             stop_valid_o,
    output logic                             stop_ctx_o,
    output logic                             retire_valid_o,
    output logic                             retire_ctx_o,
    output logic                             fail_valid_o,
    output logic                             fail_ctx_o,
    output logic            [           5:0] fail_cand_o,
    output logic            [           8:0] fail_skipped_o,
    output logic                             hit_valid_o,
    output logic                             hit_ctx_o,
    output logic                             overflow_valid_o,
    output logic                             overflow_ctx_o,
    output logic                             hit_wr_req_valid_o,
    input  logic                             hit_wr_req_ready_i,
    output shm_dma_wr_req_t                  hit_wr_req_o,
    output logic                             hit_wr_dat_valid_o,
    input  logic                             hit_wr_dat_ready_i,
    output shm_dma_wr_dat_t                  hit_wr_dat_o,
    output logic                             hit_commit_o,
    input  logic                             pbch_retire_ready_i,
    output logic                             pbch_retire_valid_o,
    output shm_dec_status_e                  pbch_retire_status_o,
    output logic                             pbch_retire_early_o,
    output logic            [SHM_PBCH_A-1:0] pbch_load_bits_o,
    output logic            [  SHM_PM_W-1:0] pbch_load_metric_o
);

  localparam int unsigned NE = CFG.num_engines;
  localparam int unsigned Depth = CFG.reorder_depth;
  localparam int unsigned CountW = SHM_WIN_W + 1;
  localparam int unsigned PayloadW = SHM_A_MAX + SHM_PM_W + 2;
  localparam int unsigned RecordW = SHM_HIT_BYTES * 8;

  // ===========================================================================
  // Window entries
  // ===========================================================================

  logic [SHM_WIN_W-1:0] head_q;
  logic [SHM_WIN_W-1:0] tail_q;
  logic [   CountW-1:0] count_q;

  logic [    Depth-1:0] live_q;
  logic [    Depth-1:0] done_q;
  logic [    Depth-1:0] hit_q;
  logic [    Depth-1:0] err_q;
  logic [    Depth-1:0] early_q;
  logic [    Depth-1:0] drop_q;
  logic [    Depth-1:0] launched_q;
  logic [    Depth-1:0] held_q;
  logic [    Depth-1:0] pbch_q;
  logic [    Depth-1:0] ctx_q;
  logic [          5:0] cand_q     [Depth];
  logic [          1:0] size_q     [Depth];
  logic [  SHM_A_W-1:0] a_q        [Depth];
  logic [          8:0] skipped_q  [Depth];

  logic                 retire;
  logic [    Depth-1:0] aborted;

  // A tag held after an abort stays out of use, so the next allocation waits
  // for it.
  assign alloc_ready_o = (count_q != CountW'(Depth)) && !held_q[tail_q];
  assign alloc_tag_o   = tail_q;

  // entries of an aborting ring
  always_comb begin
    for (int t = 0; t < Depth; t++) begin
      aborted[t] = live_q[t] && !drop_q[t] && abort_i[pbch_q[t]?SHM_RING_PBCH : SHM_RING_SEARCH];
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= '0;
    end else begin
      if (alloc_valid_i) begin
        tail_q <= (tail_q == SHM_WIN_W'(Depth - 1)) ? '0 : tail_q + 1'b1;
      end
      if (retire) begin
        head_q <= (head_q == SHM_WIN_W'(Depth - 1)) ? '0 : head_q + 1'b1;
      end
      count_q <= count_q + CountW'(alloc_valid_i) - CountW'(retire);
    end
  end

  // entry fields carry no reset, the count qualifies them
  always_ff @(posedge clk) begin
    if (alloc_valid_i) begin
      pbch_q[tail_q]    <= alloc_pbch_i;
      ctx_q[tail_q]     <= alloc_ctx_i;
      cand_q[tail_q]    <= alloc_cand_i;
      size_q[tail_q]    <= alloc_size_i;
      a_q[tail_q]       <= alloc_a_i;
      skipped_q[tail_q] <= alloc_skipped_i;
    end
  end

  // ===========================================================================
  // Results
  // ===========================================================================

  // One result is taken per cycle, round robin between the engines, because
  // the payload store has a single write port.

  logic            [SHM_ENG_W-1:0] rr_q;
  logic                            res_take;
  logic            [SHM_ENG_W-1:0] res_engine;
  // early exit and cycle count are the engine counters' business
  /* verilator lint_off UNUSEDSIGNAL */
  shm_dec_result_t                 res;
  /* verilator lint_on UNUSEDSIGNAL */

  logic                            alive_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      alive_q <= 1'b0;
    end else begin
      alive_q <= 1'b1;
    end
  end

  // engines from rr_q upwards first, then the rest
  always_comb begin
    res_take   = 1'b0;
    res_engine = '0;
    for (int e = 0; e < NE; e++) begin
      if (alive_q && !res_take && res_valid_i[e] && (SHM_ENG_W'(e) >= rr_q)) begin
        res_take   = 1'b1;
        res_engine = SHM_ENG_W'(e);
      end
    end
    for (int e = 0; e < NE; e++) begin
      if (alive_q && !res_take && res_valid_i[e]) begin
        res_take   = 1'b1;
        res_engine = SHM_ENG_W'(e);
      end
    end
    for (int e = 0; e < NE; e++) begin
      res_ready_o[e] = res_take && (res_engine == SHM_ENG_W'(e));
    end
    res = res_i[0];
    for (int e = 1; e < NE; e++) begin
      if (res_engine == SHM_ENG_W'(e)) begin
        res = res_i[e];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      rr_q <= '0;
    end else if (res_take) begin
      rr_q <= (int'(res_engine) == NE - 1) ? '0 : res_engine + 1'b1;
    end
  end

  // A result whose entry was dropped by an abort, or whose tag is held, is
  // taken from the engine and thrown away without touching the entry. One
  // marked aborted touches nothing at all, because its slot and tag were
  // given back when the engine dropped the job, and the tag may already
  // belong to a new job.
  logic res_live;
  logic res_keep;
  logic res_ring;

  assign res_live = res_take && !res.aborted;
  assign res_ring = pbch_q[res.tag];
  assign res_keep = res_live && !drop_q[res.tag] && !held_q[res.tag]
      && !abort_i[res_ring ? SHM_RING_PBCH : SHM_RING_SEARCH];

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q     <= '0;
      done_q     <= '0;
      hit_q      <= '0;
      err_q      <= '0;
      early_q    <= '0;
      drop_q     <= '0;
      launched_q <= '0;
      held_q     <= '0;
    end else begin
      if (alloc_valid_i) begin
        live_q[tail_q]  <= 1'b1;
        done_q[tail_q]  <= 1'b0;
        hit_q[tail_q]   <= 1'b0;
        err_q[tail_q]   <= 1'b0;
        early_q[tail_q] <= 1'b0;
        drop_q[tail_q]  <= 1'b0;
      end
      if (retire) begin
        live_q[head_q] <= 1'b0;
      end
      if (flush_valid_i) begin
        done_q[flush_tag_i] <= 1'b1;
      end
      if (launch_valid_i) begin
        launched_q[launch_tag_i] <= 1'b1;
      end
      if (res_keep) begin
        done_q[res.tag]  <= 1'b1;
        hit_q[res.tag]   <= res.status == SHM_DEC_HIT;
        err_q[res.tag]   <= res.status == SHM_DEC_LLR_ERR;
        early_q[res.tag] <= res.early_exit;
      end

      // Dropped entries retire in order with nothing written. A tag whose job
      // an engine may still answer is held until the answer comes or the
      // engine frees the job's slot.
      for (int t = 0; t < Depth; t++) begin
        if (aborted[t]) begin
          drop_q[t] <= 1'b1;
          done_q[t] <= 1'b1;
          held_q[t] <= launched_q[t] && !(res_live && (res.tag == SHM_WIN_W'(t)));
        end else if (unhold_valid_i && (unhold_tag_i == SHM_WIN_W'(t))) begin
          held_q[t]     <= 1'b0;
          launched_q[t] <= 1'b0;
        end
      end
      if (res_live) begin
        launched_q[res.tag] <= 1'b0;
        if (!aborted[res.tag]) begin
          held_q[res.tag] <= 1'b0;
        end
      end
    end
  end

  assign release_valid_o  = res_live;
  assign release_engine_o = res_engine;
  assign release_tag_o    = res.tag;

  assign stop_valid_o     = res_keep && !res_ring && (res.status == SHM_DEC_LLR_ERR);
  assign stop_ctx_o       = ctx_q[res.tag];

  // ===========================================================================
  // Retirement
  // ===========================================================================

  logic                  head_done;
  logic                  head_ctx;
  logic                  head_drop;
  logic                  head_pbch;
  logic                  head_search;
  logic                  head_live;
  logic                  head_hit;
  logic                  head_room;
  logic                  head_go;
  logic                  need_writer;
  logic                  writer_busy;

  logic                  load_valid_q;
  logic                  load_ctx_q;
  logic [           5:0] load_cand_q;
  logic [           1:0] load_size_q;
  logic [   SHM_A_W-1:0] load_a_q;
  logic [SHM_ADDR_W-1:0] load_addr_q;
  logic [  PayloadW-1:0] load_payload;

  // An LLR error takes effect here, in expansion order. The set is marked
  // failed, and every later entry of it retires without a record.
  assign head_done   = (count_q != '0) && done_q[head_q];
  assign head_ctx    = ctx_q[head_q];
  assign head_drop   = drop_q[head_q];
  assign head_pbch   = pbch_q[head_q];
  assign head_search = !head_drop && !head_pbch;
  assign head_live   = head_search && !failed_i[head_ctx];
  assign head_hit    = head_live && hit_q[head_q];
  assign head_room   = room_i[head_ctx];
  assign need_writer = head_hit && head_room;

  // a live entry of an aborting ring waits one cycle and then retires dropped
  always_comb begin
    if (head_drop) begin
      head_go = 1'b1;
    end else if (head_pbch) begin
      head_go = pbch_retire_ready_i && !abort_i[SHM_RING_PBCH];
    end else begin
      head_go = !abort_i[SHM_RING_SEARCH] && (!need_writer || !writer_busy);
    end
  end

  assign retire = head_done && head_go;

  assign retire_valid_o = retire && head_search;
  assign retire_ctx_o = head_ctx;
  assign fail_valid_o = retire && head_live && err_q[head_q];
  assign fail_ctx_o = head_ctx;
  assign fail_cand_o = cand_q[head_q];
  assign fail_skipped_o = skipped_q[head_q];
  assign hit_valid_o = retire && need_writer;
  assign hit_ctx_o = head_ctx;
  assign overflow_valid_o = retire && head_hit && !head_room;
  assign overflow_ctx_o = head_ctx;

  assign pbch_retire_valid_o = retire && !head_drop && head_pbch;
  assign pbch_retire_early_o = early_q[head_q];
  assign pbch_retire_status_o = err_q[head_q] ? SHM_DEC_LLR_ERR
      : hit_q[head_q] ? SHM_DEC_HIT : SHM_DEC_MISS;

  // Hit payloads in two halves of at most 4,096 bits, so that both stay in
  // flops. A 32-deep half-empty register file would need its own macro
  // placement for 5,056 bits.
  localparam int unsigned HalfW = PayloadW / 2;

  logic [PayloadW-1:0] keep_payload;
  logic                payload_wr;
  logic                payload_rd;

  assign keep_payload = {res.rnti_idx, res.metric, res.payload};
  assign payload_wr   = res_keep && (res.status == SHM_DEC_HIT);
  assign payload_rd   = hit_valid_o || pbch_retire_valid_o;

  shm_ram_1r1w #(
      .DEPTH(Depth),
      .WIDTH(HalfW)
  ) u_payload_low (
      .clk      (clk),
      .rst_ni   (rst_ni),
      .wr_en_i  (payload_wr),
      .wr_addr_i(res.tag),
      .wr_mask_i(1'b1),
      .wr_data_i(keep_payload[HalfW-1:0]),
      .rd_en_i  (payload_rd),
      .rd_addr_i(head_q),
      .rd_data_o(load_payload[HalfW-1:0])
  );

  shm_ram_1r1w #(
      .DEPTH(Depth),
      .WIDTH(PayloadW - HalfW)
  ) u_payload_high (
      .clk      (clk),
      .rst_ni   (rst_ni),
      .wr_en_i  (payload_wr),
      .wr_addr_i(res.tag),
      .wr_mask_i(1'b1),
      .wr_data_i(keep_payload[PayloadW-1:HalfW]),
      .rd_en_i  (payload_rd),
      .rd_addr_i(head_q),
      .rd_data_o(load_payload[PayloadW-1:HalfW])
  );

  assign pbch_load_bits_o   = load_payload[SHM_PBCH_A-1:0];
  assign pbch_load_metric_o = load_payload[SHM_A_MAX+:SHM_PM_W];

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      load_valid_q <= 1'b0;
    end else begin
      load_valid_q <= hit_valid_o;
    end
  end

  always_ff @(posedge clk) begin
    if (hit_valid_o) begin
      load_ctx_q  <= head_ctx;
      load_cand_q <= cand_q[head_q];
      load_size_q <= size_q[head_q];
      load_a_q    <= a_q[head_q];
      load_addr_q <= desc_i[head_ctx].hit_addr + SHM_ADDR_W'({hits_i[head_ctx], 5'b00000});
    end
  end

  // ===========================================================================
  // Hit record writer
  // ===========================================================================

  logic                  rec_valid_q;
  logic                  rec_req_sent_q;
  logic                  rec_beat_q;
  logic                  rec_dat_sent_q;
  logic                  rec_ctx_q;
  logic [SHM_ADDR_W-1:0] rec_addr_q;
  logic [   RecordW-1:0] rec_q;

  logic [   RecordW-1:0] record;
  logic [ SHM_A_MAX-1:0] payload_mask;
  logic [           1:0] load_rnti_idx;
  logic                  req_fire;
  logic                  dat_fire;
  logic                  req_sent;
  logic                  dat_sent;

  assign load_rnti_idx = load_payload[PayloadW-1-:2];

  always_comb begin
    for (int i = 0; i < SHM_A_MAX; i++) begin
      payload_mask[i] = SHM_A_W'(i) < load_a_q;
    end
    record                = '0;
    record[7:0]           = 8'(load_cand_q);
    record[9:8]           = load_size_q;
    record[11:10]         = load_rnti_idx;
    record[31:16]         = desc_i[load_ctx_q].rnti[load_rnti_idx];
    record[47:32]         = load_payload[SHM_A_MAX+:SHM_PM_W];
    record[55:48]         = load_a_q;
    record[64+:SHM_A_MAX] = load_payload[SHM_A_MAX-1:0] & payload_mask;
  end

  // A record not yet offered is dropped by an abort. One already offered is
  // sent whole, because the DMA may hold the request.
  assign hit_commit_o = load_valid_q && !abort_i[SHM_RING_SEARCH];
  assign writer_busy  = load_valid_q || rec_valid_q;
  assign req_fire    = hit_wr_req_valid_o && hit_wr_req_ready_i;
  assign dat_fire    = hit_wr_dat_valid_o && hit_wr_dat_ready_i;
  assign req_sent    = rec_req_sent_q || req_fire;
  assign dat_sent    = rec_dat_sent_q || (dat_fire && rec_beat_q);

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      rec_valid_q    <= 1'b0;
      rec_req_sent_q <= 1'b0;
      rec_beat_q     <= 1'b0;
      rec_dat_sent_q <= 1'b0;
    end else if (hit_commit_o) begin
      rec_valid_q    <= 1'b1;
      rec_req_sent_q <= 1'b0;
      rec_beat_q     <= 1'b0;
      rec_dat_sent_q <= 1'b0;
    end else if (rec_valid_q) begin
      rec_valid_q    <= !(req_sent && dat_sent);
      rec_req_sent_q <= req_sent;
      rec_dat_sent_q <= dat_sent;
      if (dat_fire) begin
        rec_beat_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (hit_commit_o) begin
      rec_q      <= record;
      rec_ctx_q  <= load_ctx_q;
      rec_addr_q <= load_addr_q;
    end
  end

  assign hit_wr_req_valid_o = rec_valid_q && !rec_req_sent_q;
  assign hit_wr_req_o.addr = rec_addr_q;
  assign hit_wr_req_o.len = SHM_DMA_LEN_W'(SHM_HIT_BYTES);
  assign hit_wr_req_o.tag = SHM_DMA_TAG_W'(rec_ctx_q);

  assign hit_wr_dat_valid_o = rec_valid_q && rec_req_sent_q && !rec_dat_sent_q;
  assign hit_wr_dat_o.data  = rec_beat_q ? rec_q[RecordW-1-:SHM_AXI_DATA_W] : rec_q[SHM_AXI_DATA_W-1:0];
  assign hit_wr_dat_o.last = rec_beat_q;

  assign busy_o[SHM_RING_SEARCH] = |(live_q & ~drop_q & ~pbch_q) || load_valid_q || rec_valid_q;
  assign busy_o[SHM_RING_PBCH] = |(live_q & ~drop_q & pbch_q);

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  logic last_hit_valid_q[2];
  logic [7:0] last_hit_key_q[2];

  for (genvar c = 0; c < 2; c++) begin : g_order
    always_ff @(posedge clk or negedge rst_ni) begin
      if (!rst_ni) begin
        last_hit_valid_q[c] <= 1'b0;
        last_hit_key_q[c]   <= '0;
      end else if ((start_valid_i && (start_ctx_i == c[0])) || abort_i[SHM_RING_SEARCH]) begin
        last_hit_valid_q[c] <= 1'b0;
      end else if (hit_valid_o && (head_ctx == c[0])) begin
        last_hit_valid_q[c] <= 1'b1;
        last_hit_key_q[c]   <= {cand_q[head_q], size_q[head_q]};
      end
    end
  end

  Depth_fits :
  assert property (@(posedge clk) Depth <= (1 << SHM_WIN_W));

  no_overflow :
  assert property (@(posedge clk) disable iff (!rst_ni) alloc_valid_i |-> alloc_ready_o);

  alloc_clean :
  assert property (@(posedge clk) disable iff (!rst_ni)
      alloc_valid_i |-> !live_q[tail_q] && !launched_q[tail_q] && !held_q[tail_q]);

  launched_once :
  assert property (@(posedge clk) disable iff (!rst_ni)
      launch_valid_i |-> live_q[launch_tag_i] && !launched_q[launch_tag_i] && !done_q[launch_tag_i]);

  result_once :
  assert property (@(posedge clk) disable iff (!rst_ni)
      res_live |-> launched_q[res.tag] && (held_q[res.tag] || !done_q[res.tag]));

  // an aborted result is taken within one cycle per engine
  for (genvar e = 0; e < NE; e++) begin : g_aborted_check
    aborted_taken :
    assert property (@(posedge clk) disable iff (!rst_ni)
        alive_q && res_valid_i[e] && res_i[e].aborted |-> ##[0:NE-1] res_ready_o[e]);
  end

  held_launched :
  assert property (@(posedge clk) disable iff (!rst_ni) (held_q & ~launched_q) == '0);

  unhold_held :
  assert property (@(posedge clk) disable iff (!rst_ni) unhold_valid_i |-> held_q[unhold_tag_i]);

  for (genvar t = 0; t < Depth; t++) begin : g_held
    held_within_abort :
    assert property (@(posedge clk) disable iff (!rst_ni)
        held_q[t] |-> abort_i[pbch_q[t]?SHM_RING_PBCH : SHM_RING_SEARCH]);
  end

  flush_unsent :
  assert property (@(posedge clk) disable iff (!rst_ni)
      flush_valid_i |-> !launched_q[flush_tag_i] && !done_q[flush_tag_i]);

  retire_returned :
  assert property (@(posedge clk) disable iff (!rst_ni)
      retire && !head_drop |-> !launched_q[head_q]);

  live_counted :
  assert property (@(posedge clk) disable iff (!rst_ni) $countones(live_q) == int'(count_q));

  // the live entries run from the head, so they retire in allocation order
  for (genvar t = 0; t < Depth; t++) begin : g_fifo_order
    live_from_head :
    assert property (@(posedge clk) disable iff (!rst_ni)
        live_q[t] == ((t - int'(head_q) + Depth) % Depth < int'(count_q)));
  end

  retire_of_live :
  assert property (@(posedge clk) disable iff (!rst_ni) retire |-> live_q[head_q]);

  hits_in_order :
  assert property (@(posedge clk) disable iff (!rst_ni)
      hit_valid_o && last_hit_valid_q[head_ctx]
      |-> {cand_q[head_q], size_q[head_q]} > last_hit_key_q[head_ctx]);

  req_stable :
  assert property (@(posedge clk) disable iff (!rst_ni)
      hit_wr_req_valid_o && !hit_wr_req_ready_i |=> hit_wr_req_valid_o && $stable(
      hit_wr_req_o
  ));

  dat_stable :
  assert property (@(posedge clk) disable iff (!rst_ni)
      hit_wr_dat_valid_o && !hit_wr_dat_ready_i |=> hit_wr_dat_valid_o && $stable(
      hit_wr_dat_o
  ));
`endif

endmodule
