// =============================================================================
// shm_search_dispatch.sv
// Engine slot choice, construction lookup and slot fills
// =============================================================================

module shm_search_dispatch
  import shm_pkg::*;
#(
    parameter shm_cfg_t CFG = SHM_CFG_LARGE
) (
    input  logic                                 clk,
    input  logic                                 rst_ni,
    input  logic                                 pick_valid_i,
    output logic                                 pick_take_o,
    input  shm_dec_job_t                         pick_job_i,
    input  logic                                 pbch_valid_i,
    output logic                                 pbch_ready_o,
    input  shm_dec_job_t                         pbch_job_i,
    input  logic            [SHM_RINGS-1:0][1:0] ring_prio_i,
    input  logic            [SHM_RINGS-1:0]      abort_i,
    output logic                                 launch_valid_o,
    output logic            [SHM_WIN_W-1:0]      launch_tag_o,
    input  logic                                 release_valid_i,
    input  logic            [SHM_ENG_W-1:0]      release_engine_i,
    input  logic            [SHM_WIN_W-1:0]      release_tag_i,
    output logic                                 unhold_valid_o,
    output logic            [SHM_WIN_W-1:0]      unhold_tag_o,
    output logic                                 job_valid_o      [CFG.num_engines],
    input  logic                                 job_ready_i      [CFG.num_engines],
    output shm_slot_job_t                        job_o            [CFG.num_engines],
    input  shm_eng_status_t                      eng_status_i     [CFG.num_engines],
    output logic                                 look_valid_o,
    input  logic                                 look_ready_i,
    output shm_cons_key_t                        look_key_o,
    output logic            [SHM_RING_W-1:0]     look_ring_o,
    input  logic            [SHM_ENTRY_W-1:0]    look_entry_i,
    output logic            [3:0]                unref_valid_o,
    output logic            [3:0][SHM_ENTRY_W-1:0] unref_entry_o,
    output logic                                 fill_valid_o,
    input  logic                                 fill_ready_i,
    output shm_store_fill_t                      fill_o,
    input  logic                                 fill_done_i,
    output logic                                 rrec_req_valid_o,
    input  logic                                 rrec_req_ready_i,
    output shm_rrec_req_t                        rrec_req_o,
    output logic                                 rrec_bind_valid_o,
    input  logic                                 rrec_bind_ready_i,
    output shm_rrec_bind_t                       rrec_bind_o,
    output logic                                 rrec_move_valid_o,
    output shm_rrec_move_t                       rrec_move_o,
    output logic                                 eng_move_o       [CFG.num_engines],
    output logic            [          1:0]      busy_o
);

  localparam int unsigned NE = CFG.num_engines;
  localparam int unsigned Tags = 1 << SHM_WIN_W;
  // Store fills issued and not yet ended: the store's queue, the running
  // fill and the one whose last rows are still in its output stages.
  localparam int unsigned FillsOut = 8;
  // Shortest predicted rest of a decode that a waiting job leaves behind. The
  // prediction runs up to about 80 cycles over a full decode, and a move
  // costs a reload of up to about 60, so a smaller limit would move jobs in
  // the last cycles of a decode for no gain.
  localparam int unsigned MoveMin = 128;

  // ===========================================================================
  // Slot occupancy
  // ===========================================================================

  // A slot counts as free only when the engine reports it free and no job
  // sent to it is still waiting for its result, so a status update that lags
  // the job handshake can never let two jobs into one slot.

  // A slot whose job was aborted gets no result. It is freed once the engine
  // reports it free, which the engine does only after the slot's last fill
  // row, so no row of the aborted job reaches the next one. The job's window
  // tag is released in the same cycle, one slot a cycle.

  logic          [  SHM_SLOTS-1:0] busy_q        [NE];
  logic          [  SHM_SLOTS-1:0] killed_q      [NE];
  logic          [  SHM_SLOTS-1:0] answered      [NE];
  logic          [  SHM_SLOTS-1:0] dropped       [NE];
  logic          [ SHM_RING_W-1:0] slot_ring_q   [NE] [SHM_SLOTS];
  logic          [  SHM_WIN_W-1:0] slot_tag_q    [NE] [SHM_SLOTS];
  logic          [SHM_ENTRY_W-1:0] slot_entry_q  [NE] [SHM_SLOTS];
  logic          [  SHM_SLOTS-1:0] started_q     [NE];
  logic          [  SHM_SLOTS-1:0] free          [NE];
  logic          [            1:0] free_cnt      [NE];
  logic          [         NE-1:0] idle;
  logic          [         NE-1:0] usable;
  logic          [       Tags-1:0] slot_of_q;

  logic                            out_valid_q;
  logic          [  SHM_ENG_W-1:0] out_engine_q;
  logic          [SHM_ENTRY_W-1:0] out_entry_q;
  shm_slot_job_t                   out_q;
  logic                            sent;
  logic                            drop;
  logic          [  SHM_ENG_W-1:0] drop_engine;
  logic                            drop_slot;
  logic                            move;
  logic          [  SHM_ENG_W-1:0] move_from;
  logic                            move_slot;
  shm_dec_job_t                    move_job;
  logic          [SHM_ENTRY_W-1:0] move_entry;

  always_comb begin
    sent = 1'b0;
    for (int e = 0; e < NE; e++) begin
      if (out_valid_q && (out_engine_q == SHM_ENG_W'(e)) && job_ready_i[e]) begin
        sent = 1'b1;
      end
    end
  end

  // lowest engine and slot first
  always_comb begin
    drop        = 1'b0;
    drop_engine = '0;
    drop_slot   = 1'b0;
    for (int e = NE - 1; e >= 0; e--) begin
      for (int s = SHM_SLOTS - 1; s >= 0; s--) begin
        if (dropped[e][s]) begin
          drop        = 1'b1;
          drop_engine = SHM_ENG_W'(e);
          drop_slot   = s[0];
        end
      end
    end
  end

  assign unhold_valid_o = drop;
  assign unhold_tag_o   = slot_tag_q[drop_engine][drop_slot];

  for (genvar e = 0; e < NE; e++) begin : g_engine
    assign free[e]     = ~busy_q[e] & eng_status_i[e].slot_free;
    assign free_cnt[e] = 2'(free[e][0]) + 2'(free[e][1]);
    assign idle[e]     = !eng_status_i[e].active && (free_cnt[e] == 2'd2);
    assign usable[e]   = free_cnt[e] != 2'd0;
    assign dropped[e]  = killed_q[e] & eng_status_i[e].slot_free & ~answered[e];

    for (genvar s = 0; s < SHM_SLOTS; s++) begin : g_slot
      assign answered[e][s] = release_valid_i && (release_engine_i == SHM_ENG_W'(e))
          && (slot_of_q[release_tag_i] == s[0]);
    end

    always_ff @(posedge clk or negedge rst_ni) begin
      if (!rst_ni) begin
        busy_q[e]    <= '0;
        killed_q[e]  <= '0;
        started_q[e] <= '0;
        for (int s = 0; s < SHM_SLOTS; s++) begin
          slot_ring_q[e][s]  <= '0;
          slot_tag_q[e][s]   <= '0;
          slot_entry_q[e][s] <= '0;
        end
      end else begin
        for (int s = 0; s < SHM_SLOTS; s++) begin
          if (sent && (out_engine_q == SHM_ENG_W'(e)) && (out_q.slot == s[0])) begin
            started_q[e][s] <= 1'b0;
          end else if (eng_status_i[e].taken[s]) begin
            started_q[e][s] <= 1'b1;
          end
          if (sent && (out_engine_q == SHM_ENG_W'(e)) && (out_q.slot == s[0])) begin
            busy_q[e][s]       <= 1'b1;
            killed_q[e][s]     <= 1'b0;
            slot_ring_q[e][s]  <= out_q.job.ring;
            slot_tag_q[e][s]   <= out_q.job.tag;
            slot_entry_q[e][s] <= out_entry_q;
          end else if (answered[e][s]) begin
            busy_q[e][s]   <= 1'b0;
            killed_q[e][s] <= 1'b0;
          end else if (drop && (drop_engine == SHM_ENG_W'(e)) && (drop_slot == s[0])) begin
            busy_q[e][s]   <= 1'b0;
            killed_q[e][s] <= 1'b0;
          end else if (move && (move_from == SHM_ENG_W'(e)) && (move_slot == s[0])) begin
            busy_q[e][s] <= 1'b0;
          end else if (busy_q[e][s] && abort_i[slot_ring_q[e][s]]) begin
            killed_q[e][s] <= 1'b1;
          end
        end
      end
    end

    assign job_valid_o[e] = out_valid_q && (out_engine_q == SHM_ENG_W'(e));
    assign job_o[e]       = out_q;
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_of_q <= '0;
    end else if (sent) begin
      slot_of_q[out_q.job.tag] <= out_q.slot;
    end
  end

  // ===========================================================================
  // Engine choice
  // ===========================================================================

  logic                 pick_any;
  logic [SHM_ENG_W-1:0] pick_engine;
  logic                 pick_slot;

  logic                 best_idle;
  logic [          1:0] best_free;
  logic [SHM_CYC_W-1:0] best_remaining;
  logic                 better;

  // idle first, then more free slots, then the shorter remaining decode
  always_comb begin
    pick_any       = 1'b0;
    pick_engine    = '0;
    pick_slot      = 1'b0;
    best_idle      = 1'b0;
    best_free      = '0;
    best_remaining = '0;
    better         = 1'b0;
    for (int e = 0; e < NE; e++) begin
      if (!pick_any) begin
        better = 1'b1;
      end else if (idle[e] != best_idle) begin
        better = idle[e];
      end else if (free_cnt[e] != best_free) begin
        better = free_cnt[e] > best_free;
      end else begin
        better = eng_status_i[e].remaining < best_remaining;
      end
      if (usable[e] && better) begin
        pick_any       = 1'b1;
        pick_engine    = SHM_ENG_W'(e);
        pick_slot      = !free[e][0];
        best_idle      = idle[e];
        best_free      = free_cnt[e];
        best_remaining = eng_status_i[e].remaining;
      end
    end
  end

  // ===========================================================================
  // Prefetch
  // ===========================================================================

  // A job is dispatched when rate recovery takes its prefetch request and
  // the construction store takes its lookup. Both are raised only while
  // rate recovery is ready, and the lookup is taken only while the store
  // is ready, so the job is taken in the cycle in which it is chosen and
  // never waits on a port, where an LLR error or an abort could make it
  // stale. The job holds the store entry that the lookup returns.

  localparam int unsigned Buffers = CFG.llr_buffers;

  logic                       search_go;
  logic                       pbch_go;
  logic                       prefer_pbch;
  logic                       take_pbch;
  logic                       last_pbch_q;
  logic                       fetch_ok;
  logic                       fetch;
  shm_dec_job_t               fetch_job;

  // prefetched jobs in dispatch order, waiting for a slot
  shm_dec_job_t                   wait_job_q    [Buffers];
  logic         [SHM_ENTRY_W-1:0] wait_entry_q  [Buffers];
  logic         [    Buffers-1:0] wait_valid_q;
  logic         [    Buffers-1:0] wait_drop_q;
  logic         [    Buffers-1:0] wait_head_q;
  logic         [    Buffers-1:0] wait_tail_q;
  shm_dec_job_t                   head_job;
  logic         [SHM_ENTRY_W-1:0] head_entry;
  logic                           head_valid;
  logic                           head_drop;
  logic                           head_live;
  logic                           discard;
  logic                           launch;

  assign search_go = pick_valid_i;
  assign pbch_go   = pbch_valid_i && !abort_i[SHM_RING_PBCH];

  // ring choice, equal priorities take turns
  always_comb begin
    if (ring_prio_i[SHM_RING_PBCH] != ring_prio_i[SHM_RING_SEARCH]) begin
      prefer_pbch = ring_prio_i[SHM_RING_PBCH] > ring_prio_i[SHM_RING_SEARCH];
    end else begin
      prefer_pbch = !last_pbch_q;
    end
  end

  assign take_pbch        = pbch_go && (!search_go || prefer_pbch);
  assign fetch_job        = take_pbch ? pbch_job_i : pick_job_i;
  assign fetch_ok         = (search_go || pbch_go) && ((wait_valid_q & wait_tail_q) == '0);
  assign look_valid_o     = fetch_ok && rrec_req_ready_i;
  assign fetch            = look_valid_o && look_ready_i;

  assign rrec_req_valid_o = fetch;
  assign pick_take_o      = fetch && !take_pbch;
  assign pbch_ready_o     = fetch && take_pbch;

  always_comb begin
    rrec_req_o          = '0;
    rrec_req_o.ring     = fetch_job.ring;
    rrec_req_o.llr_addr = fetch_job.llr_addr;
    rrec_req_o.e        = fetch_job.e;
    rrec_req_o.n_log    = fetch_job.n_log;
    rrec_req_o.rm_mode  = fetch_job.rm_mode;
  end

  always_comb begin
    look_key_o         = '0;
    look_key_o.k       = fetch_job.k;
    look_key_o.e       = fetch_job.e;
    look_key_o.n_log   = fetch_job.n_log;
    look_key_o.rm_mode = fetch_job.rm_mode;
    look_key_o.a       = fetch_job.a;
    look_key_o.a_pad   = fetch_job.a_pad;
    look_key_o.crc_dci = !fetch_job.pbch;
  end

  assign look_ring_o = fetch_job.ring;

  // An unbound job of an aborting ring is dropped in every cycle of the
  // abort, as rate recovery drops it. A dropped job leaves from the head,
  // one a cycle, without a bind. Head and tail are one-hot, because the
  // queue has as many entries as there are LLR buffers.
  always_comb begin
    head_job   = wait_job_q[0];
    head_entry = wait_entry_q[0];
    for (int b = 1; b < Buffers; b++) begin
      if (wait_head_q[b]) begin
        head_job   = wait_job_q[b];
        head_entry = wait_entry_q[b];
      end
    end
  end

  assign head_valid = (wait_valid_q & wait_head_q) != '0;
  assign head_drop  = (wait_drop_q & wait_head_q) != '0;
  assign head_live  = head_valid && !head_drop && !abort_i[head_job.ring];
  assign discard    = head_valid && head_drop;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_valid_q <= '0;
      wait_drop_q  <= '0;
      wait_head_q  <= Buffers'(1);
      wait_tail_q  <= Buffers'(1);
      last_pbch_q  <= 1'b0;
    end else begin
      for (int b = 0; b < Buffers; b++) begin
        if (wait_valid_q[b] && abort_i[wait_job_q[b].ring]) begin
          wait_drop_q[b] <= 1'b1;
        end
        if ((launch || discard) && wait_head_q[b]) begin
          wait_valid_q[b] <= 1'b0;
        end
        if (fetch && wait_tail_q[b]) begin
          wait_valid_q[b] <= 1'b1;
          wait_drop_q[b]  <= 1'b0;
        end
      end
      if (launch || discard) begin
        wait_head_q <= {wait_head_q[Buffers-2:0], wait_head_q[Buffers-1]};
      end
      if (fetch) begin
        wait_tail_q <= {wait_tail_q[Buffers-2:0], wait_tail_q[Buffers-1]};
        last_pbch_q <= take_pbch;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int b = 0; b < Buffers; b++) begin
      if (fetch && wait_tail_q[b]) begin
        wait_job_q[b]   <= fetch_job;
        wait_entry_q[b] <= look_entry_i;
      end
    end
  end

  // ===========================================================================
  // Job register and bind
  // ===========================================================================

  // The oldest prefetched job takes a slot when one is free. The bind names
  // the slot to rate recovery in that cycle, and the job is offered to the
  // engine in the next. The bind is raised only while rate recovery is
  // ready, so that it is never held into a cycle of an abort. The store's
  // fill queue must have room too, because the fill is pushed when the
  // engine takes the job and cannot wait.

  logic fill_full;

  assign fill_full = !fill_ready_i;
  assign launch    = head_live && !out_valid_q && pick_any && !fill_full && rrec_bind_ready_i;

  assign rrec_bind_valid_o = launch;
  assign rrec_bind_o.engine = pick_engine;
  assign rrec_bind_o.slot = pick_slot;

  assign launch_valid_o = launch;
  assign launch_tag_o = head_job.tag;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q  <= 1'b0;
      out_engine_q <= '0;
    end else if (launch || move) begin
      out_valid_q  <= 1'b1;
      out_engine_q <= pick_engine;
    end else if (sent) begin
      out_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (launch) begin
      out_q.slot  <= pick_slot;
      out_q.job   <= head_job;
      out_entry_q <= head_entry;
    end else if (move) begin
      out_q.slot  <= pick_slot;
      out_q.job   <= move_job;
      out_entry_q <= move_entry;
    end
  end

  // ===========================================================================
  // Move of a waiting job
  // ===========================================================================

  // A loaded job waiting beside a decode moves to the other engine when that
  // engine is idle and no dispatched job is left to bind. The move takes the
  // job register like a bind, with the store entry that the job still
  // holds, and its store fill and LLR read-out run again. The engine choice
  // above names the idle engine, because an idle engine is always preferred.
  if (NE > 1) begin : g_move
    shm_dec_job_t          slot_job_q [NE] [SHM_SLOTS];
    logic         [NE-1:0] can_move;

    always_ff @(posedge clk) begin
      if (sent) begin
        slot_job_q[out_engine_q][out_q.slot] <= out_q.job;
      end
    end

    // engine e takes the job waiting in the other engine
    for (genvar e = 0; e < NE; e++) begin : g_target
      localparam int unsigned Other = NE - 1 - e;

      assign can_move[e] = idle[e] && eng_status_i[Other].movable
          && busy_q[Other][eng_status_i[Other].wait_slot]
          && (eng_status_i[Other].remaining > SHM_CYC_W'(MoveMin));
    end

    // no dispatched job of a ring that is not aborting waits anywhere in the
    // queue, also behind a head that is dropped
    logic waiting_live;

    always_comb begin
      waiting_live = 1'b0;
      for (int b = 0; b < Buffers; b++) begin
        if (wait_valid_q[b] && !wait_drop_q[b] && !abort_i[wait_job_q[b].ring]) begin
          waiting_live = 1'b1;
        end
      end
    end

    assign move       = (can_move != '0) && !waiting_live && !out_valid_q && !fill_full;
    assign move_from  = SHM_ENG_W'(NE - 1) - pick_engine;
    assign move_slot  = eng_status_i[move_from].wait_slot;
    assign move_job   = slot_job_q[move_from][move_slot];
    assign move_entry = slot_entry_q[move_from][move_slot];

    for (genvar e = 0; e < NE; e++) begin : g_move_out
      assign eng_move_o[e] = move && (move_from == SHM_ENG_W'(e));
    end
  end else begin : g_no_move
    assign move       = 1'b0;
    assign move_from  = '0;
    assign move_slot  = 1'b0;
    assign move_job   = '0;
    assign move_entry = '0;
    assign eng_move_o[0] = 1'b0;
  end

  assign rrec_move_valid_o       = move;
  assign rrec_move_o.from.engine = move_from;
  assign rrec_move_o.from.slot   = move_slot;
  assign rrec_move_o.to.engine   = pick_engine;
  assign rrec_move_o.to.slot     = pick_slot;

  // ===========================================================================
  // Store fills and references
  // ===========================================================================

  // The store writes the job's entry into its slot when the engine takes the
  // job, after a bind or a move alike.
  assign fill_valid_o  = sent;
  assign fill_o.entry  = out_entry_q;
  assign fill_o.engine = out_engine_q;
  assign fill_o.slot   = out_q.slot;

  // A job gives its reference back when its engine takes it, when its
  // killed slot is freed before it started, or when it is discarded from
  // the wait queue. All four can fall in one cycle, so each has its own
  // port: one per engine for the starts, then the drop and the discard.
  logic [SHM_ENTRY_W-1:0] taken_entry [NE];
  logic                   drop_unref;

  for (genvar e = 0; e < 2; e++) begin : g_take_unref
    if (e < NE) begin : g_engine
      assign taken_entry[e]   = slot_entry_q[e][eng_status_i[e].taken[1]];
      assign unref_valid_o[e] = eng_status_i[e].taken != '0;
      assign unref_entry_o[e] = taken_entry[e];
    end else begin : g_none
      assign unref_valid_o[e] = 1'b0;
      assign unref_entry_o[e] = '0;
    end
  end

  assign drop_unref = drop && !started_q[drop_engine][drop_slot]
      && !eng_status_i[drop_engine].taken[drop_slot];

  assign unref_valid_o[2] = drop_unref;
  assign unref_entry_o[2] = slot_entry_q[drop_engine][drop_slot];
  assign unref_valid_o[3] = discard;
  assign unref_entry_o[3] = head_entry;

  // ===========================================================================
  // Ring occupancy
  // ===========================================================================

  localparam int unsigned FillCountW = $clog2(FillsOut + 1);

  logic [  FillCountW-1:0] fills_q;
  logic [  FillCountW-1:0] fills_next;
  logic [    FillsOut-1:0] fill_ring_q;
  logic [    FillsOut-1:0] fill_ring_next;
  logic [    FillsOut-1:0] fill_live;
  logic [             1:0] filling_ring;
  logic [             1:0] killed_ring;
  logic [             1:0] waiting_ring;

  // Fills end in the order in which they were issued, so the ring of each
  // waits in a shift register, oldest in bit 0, until the store's last row
  // of its fill.
  always_comb begin
    fills_next     = fills_q;
    fill_ring_next = fill_ring_q;
    if (fill_done_i) begin
      fills_next     = fills_next - 1'b1;
      fill_ring_next = fill_ring_next >> 1;
    end
    if (fill_valid_o) begin
      fill_ring_next[fills_next[FillCountW-2:0]] = out_q.job.ring[0];
      fills_next = fills_next + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      fills_q     <= '0;
      fill_ring_q <= '0;
    end else begin
      fills_q     <= fills_next;
      fill_ring_q <= fill_ring_next;
    end
  end

  always_comb begin
    for (int i = 0; i < FillsOut; i++) begin
      fill_live[i] = FillCountW'(i) < fills_q;
    end
  end

  assign filling_ring[0] = (fill_live & ~fill_ring_q) != '0;
  assign filling_ring[1] = (fill_live & fill_ring_q) != '0;

  // A killed slot keeps its ring busy until it is freed. A dropped job
  // waiting for the head does not, because nothing is left to do for it.
  always_comb begin
    killed_ring  = '0;
    waiting_ring = '0;
    for (int e = 0; e < NE; e++) begin
      for (int s = 0; s < SHM_SLOTS; s++) begin
        if (killed_q[e][s]) begin
          killed_ring[slot_ring_q[e][s][0]] = 1'b1;
        end
      end
    end
    for (int b = 0; b < Buffers; b++) begin
      if (wait_valid_q[b] && !wait_drop_q[b]) begin
        waiting_ring[wait_job_q[b].ring[0]] = 1'b1;
      end
    end
  end

  for (genvar r = 0; r < 2; r++) begin : g_ring
    assign busy_o[r] = (out_valid_q && (out_q.job.ring == SHM_RING_W'(r))) || filling_ring[r]
        || killed_ring[r] || waiting_ring[r];
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  for (genvar e = 0; e < NE; e++) begin : g_check
    shm_slot_job_t job_seen;

    assign job_seen = job_o[e];

    job_stable :
    assert property (@(posedge clk) disable iff (!rst_ni)
        job_valid_o[e] && !job_ready_i[e] |=> job_valid_o[e] && $stable(
        job_seen
    ));

    free_slot_only :
    assert property (@(posedge clk) disable iff (!rst_ni)
        job_valid_o[e] |-> eng_status_i[e].slot_free[job_o[e].slot] && !busy_q[e][job_o[e].slot]);

    for (genvar s = 0; s < SHM_SLOTS; s++) begin : g_slot_check
      killed_busy :
      assert property (@(posedge clk) disable iff (!rst_ni) killed_q[e][s] |-> busy_q[e][s]);

      killed_within_abort :
      assert property (@(posedge clk) disable iff (!rst_ni)
          killed_q[e][s] |-> abort_i[slot_ring_q[e][s]]);

      // a slot freed by an abort is usable again within one cycle per freed slot
      dropped_slot_freed :
      assert property (@(posedge clk) disable iff (!rst_ni)
          dropped[e][s] |-> ##[1:2 * NE] !busy_q[e][s]);

      // an engine answers an aborted job only from a slot it still holds
      answer_from_held_slot :
      assert property (@(posedge clk) disable iff (!rst_ni)
          killed_q[e][s] && answered[e][s] |-> !eng_status_i[e].slot_free[s]);
    end
  end

  // the jobs in the slots carry distinct tags
  for (genvar i = 0; i < NE * SHM_SLOTS; i++) begin : g_tag_check
    for (genvar j = i + 1; j < NE * SHM_SLOTS; j++) begin : g_pair
      unique_slot_tags :
      assert property (@(posedge clk) disable iff (!rst_ni)
          busy_q[i/SHM_SLOTS][i%SHM_SLOTS] && busy_q[j/SHM_SLOTS][j%SHM_SLOTS]
          |-> slot_tag_q[i/SHM_SLOTS][i%SHM_SLOTS] != slot_tag_q[j/SHM_SLOTS][j%SHM_SLOTS]);
    end
  end

  // Each prefetched job leaves the queue once, bound or dropped. A dropped
  // one is never bound, and no job is bound while its ring aborts.
  localparam int unsigned TallyW = 8;

  logic [TallyW-1:0] fetched_q;
  logic [TallyW-1:0] left_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      fetched_q <= '0;
      left_q    <= '0;
    end else begin
      fetched_q <= fetched_q + TallyW'(fetch);
      left_q    <= left_q + TallyW'(launch) + TallyW'(discard);
    end
  end

  logic [TallyW-1:0] queued;
  int unsigned unbound;

  assign queued  = TallyW'($countones(wait_valid_q));
  assign unbound = $countones(wait_valid_q & ~wait_drop_q);

  bound_or_dropped_once :
  assert property (@(posedge clk) disable iff (!rst_ni)
      !(launch && discard) && (fetched_q - left_q == queued));

  unbound_within_buffers :
  assert property (@(posedge clk) disable iff (!rst_ni) unbound <= Buffers);

  bind_of_live_head :
  assert property (@(posedge clk) disable iff (!rst_ni)
      rrec_bind_valid_o |-> head_valid && !head_drop && !abort_i[head_job.ring]);

  for (genvar b = 0; b < Buffers; b++) begin : g_wait_check
    dropped_in_abort :
    assert property (@(posedge clk) disable iff (!rst_ni)
        wait_valid_q[b] && abort_i[wait_job_q[b].ring] |=> wait_drop_q[b] || !wait_valid_q[b]);
  end

  pointers_one_hot :
  assert property (@(posedge clk) disable iff (!rst_ni) $onehot(
      wait_head_q
  ) && $onehot(
      wait_tail_q
  ));

  fetch_with_room :
  assert property (@(posedge clk) disable iff (!rst_ni)
      fetch |-> ((wait_valid_q & wait_tail_q) == '0) && !abort_i[fetch_job.ring]);

  fill_fits :
  assert property (@(posedge clk) disable iff (!rst_ni)
      fill_valid_o |-> fill_ready_i && (fills_q < FillCountW'(FillsOut) || fill_done_i));

  fill_done_issued :
  assert property (@(posedge clk) disable iff (!rst_ni) fill_done_i |-> fills_q != '0);

  no_release_idle :
  assert property (@(posedge clk) disable iff (!rst_ni)
      release_valid_i |-> busy_q[release_engine_i][slot_of_q[release_tag_i]]);

  decode_rings_only :
  assert property (@(posedge clk) disable iff (!rst_ni)
      out_valid_q |-> out_q.job.ring inside {SHM_RING_W'(SHM_RING_SEARCH), SHM_RING_W'(SHM_RING_PBCH)});

  pbch_job_ring :
  assert property (@(posedge clk) disable iff (!rst_ni)
      pbch_valid_i |-> pbch_job_i.pbch && (pbch_job_i.ring == SHM_RING_W'(SHM_RING_PBCH)));

  search_job_ring :
  assert property (@(posedge clk) disable iff (!rst_ni)
      pick_valid_i |-> !pick_job_i.pbch && (pick_job_i.ring == SHM_RING_W'(SHM_RING_SEARCH)));

  one_fetch :
  assert property (@(posedge clk) disable iff (!rst_ni) !(pick_take_o && pbch_ready_o));

  // Store references. The references given out for an entry, less those
  // given back, are exactly the jobs that hold the entry: waiting, in the
  // job register, or in a slot that has not started.
  localparam int unsigned EntryCount = 1 << SHM_ENTRY_W;

  logic [TallyW-1:0] refs_out_q [EntryCount];
  logic [TallyW-1:0] holders    [EntryCount];

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int x = 0; x < EntryCount; x++) refs_out_q[x] <= '0;
    end else begin
      for (int x = 0; x < EntryCount; x++) begin
        logic [TallyW-1:0] back;
        back = '0;
        for (int u = 0; u < 4; u++) begin
          back += TallyW'(unref_valid_o[u] && (unref_entry_o[u] == SHM_ENTRY_W'(x)));
        end
        refs_out_q[x] <= refs_out_q[x] + TallyW'(fetch && (look_entry_i == SHM_ENTRY_W'(x))) - back;
      end
    end
  end

  always_comb begin
    for (int x = 0; x < EntryCount; x++) begin
      holders[x] = '0;
      for (int b = 0; b < Buffers; b++) begin
        holders[x] += TallyW'(wait_valid_q[b] && (wait_entry_q[b] == SHM_ENTRY_W'(x)));
      end
      holders[x] += TallyW'(out_valid_q && (out_entry_q == SHM_ENTRY_W'(x)));
      for (int e = 0; e < NE; e++) begin
        for (int s = 0; s < SHM_SLOTS; s++) begin
          holders[x] += TallyW'(busy_q[e][s] && !started_q[e][s]
                                && (slot_entry_q[e][s] == SHM_ENTRY_W'(x)));
        end
      end
    end
  end

  for (genvar x = 0; x < EntryCount; x++) begin : g_ref_check
    references_balanced :
    assert property (@(posedge clk) disable iff (!rst_ni) refs_out_q[x] == holders[x]);
  end

  for (genvar e = 0; e < NE; e++) begin : g_start_check
    for (genvar s = 0; s < SHM_SLOTS; s++) begin : g_slot
      start_unrefs_once :
      assert property (@(posedge clk) disable iff (!rst_ni)
          eng_status_i[e].taken[s] |-> busy_q[e][s] && !started_q[e][s]);
    end
  end

  // A fill names the entry that its job looked up, and follows the bind or
  // move of the job by one cycle, which is never made while the job's ring
  // aborts. A fill can therefore meet only an abort that began in the cycle
  // after the bind, and it must then run, because the slot frees only once
  // its rows are complete.
  logic [SHM_ENTRY_W-1:0] tag_entry_q [Tags];
  logic                   given_q;
  logic [  SHM_RINGS-1:0] abort_q;

  always_ff @(posedge clk) begin
    if (fetch) begin
      tag_entry_q[fetch_job.tag] <= look_entry_i;
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      given_q <= 1'b0;
      abort_q <= '0;
    end else begin
      given_q <= launch || move;
      abort_q <= abort_i;
    end
  end

  fill_of_lookup :
  assert property (@(posedge clk) disable iff (!rst_ni)
      fill_valid_o |-> fill_o.entry == tag_entry_q[out_q.job.tag]);

  fill_after_bind :
  assert property (@(posedge clk) disable iff (!rst_ni)
      fill_valid_o |-> given_q && !abort_q[out_q.job.ring]);

  // a move takes a bound job to an idle engine, never beside a bind
  move_to_idle :
  assert property (@(posedge clk) disable iff (!rst_ni)
      move |-> idle[pick_engine] && pick_any && (move_from != pick_engine) && !launch
      && busy_q[move_from][move_slot]);

  move_keeps_job :
  assert property (@(posedge clk) disable iff (!rst_ni)
      move |-> move_job.tag == slot_tag_q[move_from][move_slot]
      && !abort_i[move_job.ring]);
`endif

endmodule
