// =============================================================================
// shm_cov_top.sv
// Cover points across units of the top level
// =============================================================================

module shm_cov_top
  import shm_pkg::*;
#(
    parameter int unsigned NE = 2
) (
    input logic                            clk,
    input logic                            rst_ni,
    input logic                            res_valid       [NE],
    input logic                            res_ready       [NE],
    input shm_dec_result_t                 res             [NE],
    input shm_eng_status_t                 eng_status      [NE],
    input logic                            enc_req_valid,
    input logic                            enc_req_ready,
    input shm_cons_req_t                   enc_req,
    input logic                            uci_valid,
    input logic                            uci_ready,
    input shm_uci_desc_t                   uci_desc,
    input logic            [SHM_RINGS-1:0] ring_abort,
    input logic            [SHM_RINGS-1:0] rrec_busy,
    input logic            [SHM_RINGS-1:0] cons_busy,
    input logic            [SHM_RINGS-1:0] ring_unread,
    input logic            [SHM_RINGS-1:0] ring_reads_out,
    input logic            [SHM_RINGS-1:0] ring_read_done,
    input logic                            expand_busy,
    input logic                            pbch_busy,
    input logic            [          1:0] dispatch_busy,
    input logic            [          1:0] window_busy,
    input logic                            enc_fetch_busy,
    input logic                            enc_ugen_busy,
    input logic                            enc_xform_busy,
    input logic                            enc_out_busy,
    input logic                            fence_waiting
);

  // ===========================================================================
  // Per-engine state
  // ===========================================================================

  logic [SHM_RINGS-1:0] decoding [SHM_MAX_ENGINES];
  logic [SHM_RINGS-1:0] held     [SHM_MAX_ENGINES];
  logic                 killed   [SHM_MAX_ENGINES];

  // Engine 1 exists in the large build only, so it is reached by name.
  if (NE == 2) begin : g_two
    assign killed[1]   = shm_top.g_engine[1].u_scl.apply && shm_top.g_engine[1].u_scl.all_failed;
    assign held[1]     = shm_top.g_engine[1].u_scl.hold_busy;
    assign decoding[1] = eng_status[NE-1].active ?
        SHM_RINGS'(1) << shm_top.g_engine[1].u_scl.job.ring : '0;
  end else begin : g_one
    assign killed[1]   = 1'b0;
    assign held[1]     = '0;
    assign decoding[1] = '0;
  end
  assign killed[0]   = shm_top.g_engine[0].u_scl.apply && shm_top.g_engine[0].u_scl.all_failed;
  assign held[0]     = shm_top.g_engine[0].u_scl.hold_busy;
  assign decoding[0] = eng_status[0].active ? SHM_RINGS'(1) << shm_top.g_engine[0].u_scl.job.ring : '0;

  // ===========================================================================
  // Encode rate matching
  // ===========================================================================

  // K on either side of the puncturing and shortening switch (16 K <= 7 E) at
  // the nearest E
  typedef enum logic [2:0] {
    RmRepeat,
    RmPuncture,
    RmShorten,
    RmPunctureAtSwitch,
    RmShortenAtSwitch
  } rm_point_e;

  function automatic rm_point_e rm_point(shm_rm_mode_e mode, int unsigned k, int unsigned e);
    if (mode == SHM_RM_PUNCTURE && 7 * e - 16 * k < 7) return RmPunctureAtSwitch;
    if (mode == SHM_RM_SHORTEN && 16 * k - 7 * e <= 7) return RmShortenAtSwitch;
    if (mode == SHM_RM_PUNCTURE) return RmPuncture;
    if (mode == SHM_RM_SHORTEN) return RmShorten;
    return RmRepeat;
  endfunction

  covergroup cg_enc_rate with function sample (rm_point_e point);
    enc_rm: coverpoint point {
      bins repeat_mode = {RmRepeat};
      bins puncture = {RmPuncture};
      bins shorten = {RmShorten};
      bins puncture_at_switch = {RmPunctureAtSwitch};
      bins shorten_at_switch = {RmShortenAtSwitch};
    }
  endgroup

  cg_enc_rate enc_rate_cg = new;

  always_ff @(posedge clk) begin
    if (rst_ni && enc_req_valid && enc_req_ready) begin
      enc_rate_cg.sample(rm_point(enc_req.rm_mode, int'(enc_req.k), int'(enc_req.e)));
    end
  end

  // ===========================================================================
  // UCI jobs
  // ===========================================================================

  // Two code blocks for A >= 1,013, or A >= 360 with E >= 1,088; parity-check
  // bits for A of 12 to 19 only, so two blocks never carry them.
  covergroup cg_uci with function sample (logic two_blocks, logic [1:0] n_pc, logic n_pc_wm);
    uci_shape: coverpoint {two_blocks, n_pc != 2'd0, n_pc_wm} {
      bins one_block = {3'b000};
      bins one_block_pc = {3'b010};
      bins one_block_pc_wm = {3'b011};
      bins two_blocks = {3'b100};
    }
  endgroup

  cg_uci uci_cg = new;

  logic uci_two_blocks;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      uci_two_blocks <= 1'b0;
    end else if (uci_valid && uci_ready) begin
      uci_two_blocks <= uci_desc.a >= 11'd1013 || (uci_desc.a >= 11'd360 && uci_desc.e >= 14'd1088);
    end
  end

  always_ff @(posedge clk) begin
    if (rst_ni && enc_req_valid && enc_req_ready) begin
      uci_cg.sample(uci_two_blocks, enc_req.n_pc, enc_req.n_pc_wm);
    end
  end

  // ===========================================================================
  // Ring abort against the place of a job
  // ===========================================================================

  typedef enum logic [3:0] {
    AtUnread,
    AtReadInFlight,
    AtQueued,
    AtRateRecovery,
    AtDecoding,
    AtResultHeld,
    AtReorderWindow,
    AtEncodeFetch,
    AtEncodeCrc,
    AtEncodeTransform,
    AtEncodeOutput,
    AtFenceWait
  } place_e;

  covergroup cg_abort with function sample (logic [SHM_RING_W-1:0] ring, place_e place);
    abort_place: coverpoint {ring, place} {
      bins search_unread = {{2'd0, AtUnread}};
      bins search_read_in_flight = {{2'd0, AtReadInFlight}};
      bins search_queued = {{2'd0, AtQueued}};
      bins search_rate_recovery = {{2'd0, AtRateRecovery}};
      bins search_decoding = {{2'd0, AtDecoding}};
      bins search_result_held = {{2'd0, AtResultHeld}};
      bins search_reorder_window = {{2'd0, AtReorderWindow}};
      bins pbch_unread = {{2'd1, AtUnread}};
      bins pbch_read_in_flight = {{2'd1, AtReadInFlight}};
      bins pbch_queued = {{2'd1, AtQueued}};
      bins pbch_rate_recovery = {{2'd1, AtRateRecovery}};
      bins pbch_decoding = {{2'd1, AtDecoding}};
      bins pbch_result_held = {{2'd1, AtResultHeld}};
      bins pbch_reorder_window = {{2'd1, AtReorderWindow}};
      bins uci_unread = {{2'd2, AtUnread}};
      bins uci_read_in_flight = {{2'd2, AtReadInFlight}};
      bins uci_queued = {{2'd2, AtQueued}};
      bins uci_fetch = {{2'd2, AtEncodeFetch}};
      bins uci_crc = {{2'd2, AtEncodeCrc}};
      bins uci_transform = {{2'd2, AtEncodeTransform}};
      bins uci_output = {{2'd2, AtEncodeOutput}};
      bins maint_unread = {{2'd3, AtUnread}};
      bins maint_read_in_flight = {{2'd3, AtReadInFlight}};
      bins maint_fence_wait = {{2'd3, AtFenceWait}};
    }
  endgroup

  cg_abort abort_cg = new;

  logic [SHM_RINGS-1:0] abort_q;
  logic [SHM_RINGS-1:0] abort_start;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      abort_q <= '0;
    end else begin
      abort_q <= ring_abort;
    end
  end

  assign abort_start = ring_abort & ~abort_q;

  always_ff @(posedge clk) begin
    if (rst_ni) begin
      for (int r = 0; r < SHM_RINGS; r++) begin
        if (abort_start[r]) begin
          logic queued;
          logic in_engine;
          logic in_hold;
          // A UCI job queues in its prefetch slot, because the abort itself
          // closes the descriptor handshake to the encoder.
          queued    = (r == SHM_RING_SEARCH) ? expand_busy || dispatch_busy[0] :
                      (r == SHM_RING_PBCH) ? pbch_busy || dispatch_busy[1] :
                      (r == SHM_RING_UCI) ? ring_read_done[r] : 1'b0;
          in_engine = decoding[0][r] || decoding[1][r];
          in_hold   = held[0][r] || held[1][r];
          if (ring_unread[r]) abort_cg.sample(SHM_RING_W'(r), AtUnread);
          if (ring_reads_out[r]) abort_cg.sample(SHM_RING_W'(r), AtReadInFlight);
          if (queued) abort_cg.sample(SHM_RING_W'(r), AtQueued);
          if (rrec_busy[r]) abort_cg.sample(SHM_RING_W'(r), AtRateRecovery);
          if (in_engine) abort_cg.sample(SHM_RING_W'(r), AtDecoding);
          if (in_hold) abort_cg.sample(SHM_RING_W'(r), AtResultHeld);
          if (r < 2 && window_busy[r]) abort_cg.sample(SHM_RING_W'(r), AtReorderWindow);
          if (r == SHM_RING_UCI) begin
            if (enc_fetch_busy) abort_cg.sample(SHM_RING_W'(r), AtEncodeFetch);
            if (enc_ugen_busy || cons_busy[r]) abort_cg.sample(SHM_RING_W'(r), AtEncodeCrc);
            if (enc_xform_busy) abort_cg.sample(SHM_RING_W'(r), AtEncodeTransform);
            if (enc_out_busy) abort_cg.sample(SHM_RING_W'(r), AtEncodeOutput);
          end
          if (r == SHM_RING_MAINT && fence_waiting) abort_cg.sample(SHM_RING_W'(r), AtFenceWait);
        end
      end
    end
  end

  // ===========================================================================
  // Every path failed on one engine while the other returns a hit
  // ===========================================================================

  logic [1:0] killed_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      killed_q <= '0;
    end else begin
      for (int e = 0; e < 2; e++) begin
        if (e < NE && res_valid[e] && res_ready[e]) begin
          killed_q[e] <= 1'b0;
        end else if (killed[e]) begin
          killed_q[e] <= 1'b1;
        end
      end
    end
  end

  logic hit_0;
  logic hit_1;

  assign hit_0 = res_valid[0] && res_ready[0] && res[0].status == SHM_DEC_HIT;
  assign hit_1 = res_valid[NE-1] && res_ready[NE-1] && res[NE-1].status == SHM_DEC_HIT && NE == 2;

  kill_beside_hit :
  cover property (@(posedge clk) disable iff (!rst_ni) (hit_0 && killed_q[1]) || (hit_1 && killed_q[0]));

endmodule

bind shm_top shm_cov_top #(
    .NE(NE)
) u_cover (
    .clk           (clk),
    .rst_ni        (rst_ni),
    .res_valid     (res_valid),
    .res_ready     (res_ready),
    .res           (res),
    .eng_status    (eng_status),
    .enc_req_valid (enc_req_valid),
    .enc_req_ready (enc_req_ready),
    .enc_req       (enc_req),
    .uci_valid     (uci_valid),
    .uci_ready     (uci_ready),
    .uci_desc      (uci_desc),
    .ring_abort    (abort),
    .rrec_busy     (rrec_busy),
    .cons_busy     (cons_busy),
    .ring_unread   ({
        u_regs.g_ring[3].u_ring.cons_q != u_regs.g_ring[3].u_ring.abort_prod_q,
        u_regs.g_ring[2].u_ring.cons_q != u_regs.g_ring[2].u_ring.abort_prod_q,
        u_regs.g_ring[1].u_ring.cons_q != u_regs.g_ring[1].u_ring.abort_prod_q,
        u_regs.g_ring[0].u_ring.cons_q != u_regs.g_ring[0].u_ring.abort_prod_q
    }),
    .ring_read_done({
        |(u_regs.g_ring[3].u_ring.slot_busy_q & u_regs.g_ring[3].u_ring.slot_done_q),
        |(u_regs.g_ring[2].u_ring.slot_busy_q & u_regs.g_ring[2].u_ring.slot_done_q),
        |(u_regs.g_ring[1].u_ring.slot_busy_q & u_regs.g_ring[1].u_ring.slot_done_q),
        |(u_regs.g_ring[0].u_ring.slot_busy_q & u_regs.g_ring[0].u_ring.slot_done_q)
    }),
    .ring_reads_out({
        u_regs.g_ring[3].u_ring.reads_out,
        u_regs.g_ring[2].u_ring.reads_out,
        u_regs.g_ring[1].u_ring.reads_out,
        u_regs.g_ring[0].u_ring.reads_out
    }),
    .expand_busy   (u_search.expand_busy),
    .pbch_busy     (u_search.pbch_busy),
    .dispatch_busy (u_search.dispatch_busy),
    .window_busy   (u_search.window_busy),
    .enc_fetch_busy(u_enc.fetch_busy),
    .enc_ugen_busy (u_enc.ugen_busy),
    .enc_xform_busy(u_enc.xform_busy),
    .enc_out_busy  (u_enc.out_busy),
    .fence_waiting (|(u_regs.g_ring[3].u_ring.ent_fence_q & ~u_regs.g_ring[3].u_ring.ent_done_q))
);
