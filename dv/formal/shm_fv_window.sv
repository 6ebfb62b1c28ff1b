// =============================================================================
// shm_fv_window.sv
// Formal harness of the search reorder window
// =============================================================================

module shm_fv_window
  import shm_pkg::*;
#(
    // expansion order only, or the outcome of each entry as well
    parameter bit OUTCOME = 1'b0
) (
    input logic                             clk,
    input logic                             rst_ni,
    input logic            [ SHM_RINGS-1:0] abort_i,
    input logic                             start_valid_i,
    input logic                             start_ctx_i,
    input logic                             alloc_valid_i,
    input logic                             alloc_pbch_i,
    input logic                             alloc_ctx_i,
    input logic            [           5:0] alloc_cand_i,
    input logic            [           1:0] alloc_size_i,
    input logic            [   SHM_A_W-1:0] alloc_a_i,
    input logic            [           8:0] alloc_skipped_i,
    input logic                             launch_valid_i,
    input logic            [ SHM_WIN_W-1:0] launch_tag_i,
    input logic                             flush_valid_i,
    input logic            [ SHM_WIN_W-1:0] flush_tag_i,
    input logic                             unhold_valid_i,
    input logic            [ SHM_WIN_W-1:0] unhold_tag_i,
    input logic            [           1:0] res_valid_i,
    input logic            [           1:0] res_aborted_i,
    input logic            [ SHM_WIN_W-1:0] res_tag_i   [2],
    input shm_dec_status_e                  res_status_i[2],
    input shm_set_desc_t                    desc_i      [2],
    input logic            [          15:0] hits_i      [2],
    input logic            [           1:0] room_i,
    input logic                             hit_wr_req_ready_i,
    input logic                             hit_wr_dat_ready_i,
    input logic                             pbch_retire_ready_i
);

  // Four entries instead of sixteen, so that the tags wrap within the depth.
  localparam shm_cfg_t CFG = '{
      num_engines:   2,
      fg_per_path:   32,
      num_paths:     8,
      dec_n_log_max: 9,
      enc_n_log_max: 10,
      e_max:         8192,
      read_bursts:   8,
      write_bursts:  8,
      reorder_depth: 4,
      ring_jobs:     4,
      llr_buffers:   3,
      cons_entries:  4
  };

  localparam int unsigned Depth = CFG.reorder_depth;
  localparam int unsigned NE = CFG.num_engines;

  // ===========================================================================
  // Design
  // ===========================================================================

  logic            [           1:0] busy;
  logic                             alloc_ready;
  logic            [ SHM_WIN_W-1:0] alloc_tag;
  logic                             release_valid;
  logic            [ SHM_ENG_W-1:0] release_engine;
  logic            [ SHM_WIN_W-1:0] release_tag;
  logic                             res_valid   [NE];
  logic                             res_ready   [NE];
  shm_dec_result_t                  res         [NE];
  logic            [           1:0] failed_q;
  logic                             stop_valid;
  logic                             stop_ctx;
  logic                             retire_valid;
  logic                             retire_ctx;
  logic                             fail_valid;
  logic                             fail_ctx;
  logic            [           5:0] fail_cand;
  logic            [           8:0] fail_skipped;
  logic                             hit_valid;
  logic                             hit_ctx;
  logic                             overflow_valid;
  logic                             overflow_ctx;
  logic                             hit_wr_req_valid;
  shm_dma_wr_req_t                  hit_wr_req;
  logic                             hit_wr_dat_valid;
  shm_dma_wr_dat_t                  hit_wr_dat;
  logic                             hit_commit;
  logic                             pbch_retire_valid;
  shm_dec_status_e                  pbch_retire_status;
  logic                             pbch_retire_early;
  logic            [SHM_PBCH_A-1:0] pbch_load_bits;
  logic            [  SHM_PM_W-1:0] pbch_load_metric;

  // results carry no payload, which only the hit record reads
  for (genvar e = 0; e < NE; e++) begin : g_engine
    assign res_valid[e] = res_valid_i[e];
    always_comb begin
      res[e]         = '0;
      res[e].tag     = res_tag_i[e];
      res[e].aborted = res_aborted_i[e];
      res[e].status  = res_status_i[e];
    end
  end

  // a result marked aborted belongs to a job that the engine already gave
  // back, and the window must ignore it
  logic [NE-1:0] res_taken;

  for (genvar e = 0; e < NE; e++) begin : g_taken
    assign res_taken[e] = res_valid[e] && res_ready[e] && !res_aborted_i[e];
  end

  shm_search_window #(
      .CFG(CFG)
  ) u_win (
      .clk                 (clk),
      .rst_ni              (rst_ni),
      .abort_i             (abort_i),
      .busy_o              (busy),
      .start_valid_i       (start_valid_i),
      .start_ctx_i         (start_ctx_i),
      .alloc_valid_i       (alloc_valid_i),
      .alloc_ready_o       (alloc_ready),
      .alloc_tag_o         (alloc_tag),
      .alloc_pbch_i        (alloc_pbch_i),
      .alloc_ctx_i         (alloc_ctx_i),
      .alloc_cand_i        (alloc_cand_i),
      .alloc_size_i        (alloc_size_i),
      .alloc_a_i           (alloc_a_i),
      .alloc_skipped_i     (alloc_skipped_i),
      .launch_valid_i      (launch_valid_i),
      .launch_tag_i        (launch_tag_i),
      .flush_valid_i       (flush_valid_i),
      .flush_tag_i         (flush_tag_i),
      .unhold_valid_i      (unhold_valid_i),
      .unhold_tag_i        (unhold_tag_i),
      .release_valid_o     (release_valid),
      .release_engine_o    (release_engine),
      .release_tag_o       (release_tag),
      .res_valid_i         (res_valid),
      .res_ready_o         (res_ready),
      .res_i               (res),
      .desc_i              (desc_i),
      .failed_i            (failed_q),
      .hits_i              (hits_i),
      .room_i              (room_i),
      .stop_valid_o        (stop_valid),
      .stop_ctx_o          (stop_ctx),
      .retire_valid_o      (retire_valid),
      .retire_ctx_o        (retire_ctx),
      .fail_valid_o        (fail_valid),
      .fail_ctx_o          (fail_ctx),
      .fail_cand_o         (fail_cand),
      .fail_skipped_o      (fail_skipped),
      .hit_valid_o         (hit_valid),
      .hit_ctx_o           (hit_ctx),
      .overflow_valid_o    (overflow_valid),
      .overflow_ctx_o      (overflow_ctx),
      .hit_wr_req_valid_o  (hit_wr_req_valid),
      .hit_wr_req_ready_i  (hit_wr_req_ready_i),
      .hit_wr_req_o        (hit_wr_req),
      .hit_wr_dat_valid_o  (hit_wr_dat_valid),
      .hit_wr_dat_ready_i  (hit_wr_dat_ready_i),
      .hit_wr_dat_o        (hit_wr_dat),
      .hit_commit_o        (hit_commit),
      .pbch_retire_ready_i (pbch_retire_ready_i),
      .pbch_retire_valid_o (pbch_retire_valid),
      .pbch_retire_status_o(pbch_retire_status),
      .pbch_retire_early_o (pbch_retire_early),
      .pbch_load_bits_o    (pbch_load_bits),
      .pbch_load_metric_o  (pbch_load_metric)
  );

  // ===========================================================================
  // Environment
  // ===========================================================================

  logic first_q = 1'b1;

  always_ff @(posedge clk) first_q <= 1'b0;

  // The expander allocates only into room, launches and flushes each entry
  // once before it is done, in any order and never while its ring aborts,
  // and starts a set in a context only when none of that context's entries
  // is left. An engine answers only a launched job that it was not asked to
  // drop, and two engines never hold one tag. A result marked aborted may
  // come at any time with any tag. A set is marked failed when its LLR
  // error retires, as the search unit does.
  logic [Depth-1:0] asked_q;
  logic             retire;

  assign retire = u_win.retire;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      asked_q  <= '0;
      failed_q <= '0;
    end else begin
      for (int e = 0; e < NE; e++) begin
        if (res_taken[e]) asked_q[res_tag_i[e]] <= 1'b0;
      end
      if (unhold_valid_i) asked_q[unhold_tag_i] <= 1'b0;
      if (launch_valid_i) asked_q[launch_tag_i] <= 1'b1;
      if (start_valid_i) failed_q[start_ctx_i] <= 1'b0;
      if (fail_valid) failed_q[fail_ctx] <= 1'b1;
    end
  end

  always_comb begin
    if (first_q) assume (!rst_ni);
    if (alloc_valid_i) assume (alloc_ready);
    if (launch_valid_i) begin
      assume (u_win.live_q[launch_tag_i] && !u_win.launched_q[launch_tag_i]
              && !u_win.done_q[launch_tag_i] && 32'(launch_tag_i) < Depth);
    end
    if (flush_valid_i) begin
      assume (u_win.live_q[flush_tag_i] && !u_win.launched_q[flush_tag_i]
              && !u_win.done_q[flush_tag_i] && 32'(flush_tag_i) < Depth);
    end
    if (launch_valid_i) begin
      assume (!abort_i[u_win.pbch_q[launch_tag_i] ? SHM_RING_PBCH : SHM_RING_SEARCH]);
    end
    if (flush_valid_i) begin
      assume (!abort_i[u_win.pbch_q[flush_tag_i] ? SHM_RING_PBCH : SHM_RING_SEARCH]);
    end
    if (launch_valid_i && flush_valid_i) assume (launch_tag_i != flush_tag_i);
    if (unhold_valid_i) assume (u_win.held_q[unhold_tag_i] && 32'(unhold_tag_i) < Depth);
    for (int e = 0; e < NE; e++) begin
      if (res_valid_i[e]) assume (32'(res_tag_i[e]) < Depth);
      if (res_valid_i[e] && !res_aborted_i[e]) assume (asked_q[res_tag_i[e]]);
    end
    if (res_valid_i == 2'b11 && res_aborted_i == 2'b00) assume (res_tag_i[0] != res_tag_i[1]);
    if (unhold_valid_i) begin
      for (int e = 0; e < NE; e++) begin
        if (res_valid_i[e] && !res_aborted_i[e]) assume (res_tag_i[e] != unhold_tag_i);
      end
    end
    if (start_valid_i) begin
      for (int t = 0; t < Depth; t++) begin
        if (u_win.live_q[t] && !u_win.pbch_q[t]) assume (u_win.ctx_q[t] != start_ctx_i);
      end
    end
  end

  // ===========================================================================
  // Expansion order
  // ===========================================================================

  // every entry takes the next number at allocation and must retire with it
  logic [7:0] seq_q     [Depth];
  logic [7:0] alloc_n_q;
  logic [7:0] retire_n_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_n_q  <= '0;
      retire_n_q <= '0;
    end else begin
      if (alloc_valid_i) alloc_n_q <= alloc_n_q + 8'd1;
      if (retire) retire_n_q <= retire_n_q + 8'd1;
    end
  end

  always_ff @(posedge clk) begin
    if (alloc_valid_i) seq_q[alloc_tag] <= alloc_n_q;
  end

  logic [SHM_WIN_W-1:0] head;
  logic [SHM_WIN_W:0]   count;

  assign head  = u_win.head_q;
  assign count = u_win.count_q;

  // Both tasks need these as induction invariants, so they are checked in
  // both.
  always_comb begin
    if (rst_ni && !first_q) begin
      if (retire) begin
        retire_in_order : assert (seq_q[head] == retire_n_q);
        retire_live : assert (u_win.live_q[head]);
      end
      window_count : assert (8'(count) == 8'(alloc_n_q - retire_n_q));
      window_bound : assert (32'(count) <= Depth);
      // the live entries are those from the head on, numbered in turn
      for (int t = 0; t < Depth; t++) begin
        if (32'((t - 32'(head) + Depth) % Depth) < 32'(count)) begin
          assert (u_win.live_q[t] && seq_q[t] == 8'(retire_n_q + 8'((t - 32'(head) + Depth) % Depth)));
        end else begin
          assert (!u_win.live_q[t]);
        end
      end
      assert (32'(head) < Depth && 32'(u_win.tail_q) == (32'(head) + 32'(count)) % Depth);
    end
  end

  // ===========================================================================
  // Outcome of each entry
  // ===========================================================================

  // what the engine answered for the entry now in each tag
  logic [Depth-1:0] answered_q;
  logic [Depth-1:0] got_hit_q;
  logic [Depth-1:0] got_err_q;
  logic [Depth-1:0] flushed_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      answered_q <= '0;
      got_hit_q  <= '0;
      got_err_q  <= '0;
      flushed_q  <= '0;
    end else begin
      for (int e = 0; e < NE; e++) begin
        if (res_taken[e]) begin
          answered_q[res_tag_i[e]] <= 1'b1;
          got_hit_q[res_tag_i[e]]  <= res_status_i[e] == SHM_DEC_HIT;
          got_err_q[res_tag_i[e]]  <= res_status_i[e] == SHM_DEC_LLR_ERR;
        end
      end
      if (flush_valid_i) flushed_q[flush_tag_i] <= 1'b1;
      if (alloc_valid_i) begin
        answered_q[alloc_tag] <= 1'b0;
        got_hit_q[alloc_tag]  <= 1'b0;
        got_err_q[alloc_tag]  <= 1'b0;
        flushed_q[alloc_tag]  <= 1'b0;
      end
    end
  end

  always_comb begin
    if (rst_ni && !first_q && OUTCOME) begin
      if (retire && !u_win.drop_q[head]) begin
        // a search entry leaves once, with a hit only if its engine found one
        // and no LLR error of its set retired before it
        if (!u_win.pbch_q[head]) assert (retire_valid);
        if (hit_valid || overflow_valid) begin
          assert (got_hit_q[head] && !failed_q[u_win.ctx_q[head]]);
        end
        if (fail_valid) assert (got_err_q[head] && !failed_q[u_win.ctx_q[head]]);
        // a duplicate or skipped entry is never decoded and leaves no record
        if (flushed_q[head]) assert (!answered_q[head] && !hit_valid && !fail_valid);
        if (!flushed_q[head]) assert (answered_q[head]);
      end
    end
  end

  // ===========================================================================
  // Invariants for the induction step
  // ===========================================================================

  // A launched tag waits for its engine. Once dropped it stays held until
  // the engine answers or frees it, and until then it is not allocated
  // again. The flags of a live entry that was not dropped follow what the
  // harness saw.
  always_comb begin
    if (rst_ni && !first_q && OUTCOME) begin
      for (int t = 0; t < Depth; t++) begin
        assert (asked_q[t] == u_win.launched_q[t]);
        if (u_win.held_q[t]) assert (u_win.launched_q[t] && u_win.drop_q[t]);
        if (u_win.launched_q[t] && !u_win.drop_q[t]) begin
          assert (u_win.live_q[t] && !u_win.done_q[t]);
        end
        if (u_win.launched_q[t] && u_win.drop_q[t]) assert (u_win.held_q[t]);
        if (u_win.live_q[t] && u_win.drop_q[t]) assert (u_win.done_q[t]);
        if (u_win.live_q[t] && !u_win.drop_q[t]) begin
          assert (u_win.done_q[t] == (answered_q[t] || flushed_q[t]));
          assert (!(answered_q[t] && flushed_q[t]));
          if (got_hit_q[t] || got_err_q[t]) assert (answered_q[t]);
          if (u_win.launched_q[t]) assert (!answered_q[t] && !flushed_q[t]);
          assert (u_win.hit_q[t] == got_hit_q[t]);
          assert (u_win.err_q[t] == got_err_q[t]);
        end
      end
    end
  end

  // ===========================================================================
  // Out-of-order cases
  // ===========================================================================

  // An entry overtook the head when it was launched while the head was
  // neither launched nor done.
  logic [Depth-1:0]     overtook_q;
  logic [SHM_WIN_W-1:0] next;

  assign next = (32'(head) == Depth - 1) ? '0 : head + 1'b1;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      overtook_q <= '0;
    end else begin
      if (launch_valid_i) begin
        overtook_q[launch_tag_i] <= launch_tag_i != head && !u_win.launched_q[head] && !u_win.done_q[head];
      end
      if (alloc_valid_i) overtook_q[alloc_tag] <= 1'b0;
    end
  end

  always_comb begin
    if (rst_ni && !first_q && OUTCOME) begin
      // a hit retires after a later entry that overtook it has its result
      cover (hit_valid && u_win.live_q[next] && overtook_q[next] && answered_q[next]);
      // a hit retires after a later entry of its set returned an LLR error
      cover (hit_valid && u_win.live_q[next] && !u_win.pbch_q[next]
             && u_win.ctx_q[next] == u_win.ctx_q[head] && got_err_q[next]);
      // an aborted result is taken for a tag that a new job holds
      cover (res_valid[0] && res_ready[0] && res_aborted_i[0] && u_win.live_q[res_tag_i[0]]
             && u_win.launched_q[res_tag_i[0]] && !u_win.drop_q[res_tag_i[0]]);
      // an LLR error retires after a later entry overtook it
      cover (fail_valid && u_win.live_q[next] && overtook_q[next]);
      // an LLR error retires with the next entry of its set flushed
      cover (fail_valid && u_win.live_q[next] && !u_win.pbch_q[next]
             && u_win.ctx_q[next] == u_win.ctx_q[head] && flushed_q[next]);
    end
  end

endmodule
