// =============================================================================
// shm_fv_move.sv
// Formal harness of the waiting-job move
// =============================================================================

module shm_fv_move
  import shm_pkg::*;
#(
    // also check that no move is made while a dispatched job waits for a slot
    parameter bit FEED_FIRST = 1'b0
) (
    input logic                       clk,
    input logic                       rst_ni,
    // job sources
    input logic                       pick_valid_i,
    input logic [SHM_WIN_W-1:0]       pick_tag_i,
    input logic                       pbch_valid_i,
    input logic [SHM_WIN_W-1:0]       pbch_tag_i,
    input logic [SHM_RINGS-1:0][1:0]  ring_prio_i,
    input logic [SHM_RINGS-1:0]       abort_i,
    // rate recovery and construction store
    input logic                       rrec_req_ready_i,
    input logic                       rrec_bind_ready_i,
    input logic                       look_ready_i,
    input logic [SHM_ENTRY_W-1:0]     look_entry_i,
    input logic                       fill_end_i,
    // engines
    input logic [1:0]                 accept_i,
    input logic [1:0][1:0]            load_i,
    input logic [1:0][1:0]            kill_i,
    input logic [1:0]                 start_i,
    input logic [1:0]                 start_slot_i,
    input logic [1:0]                 llr_err_i,
    input logic [1:0]                 finish_i,
    input logic [1:0]                 wait_slot_i,
    input logic [SHM_CYC_W-1:0]       remaining_i [2],
    // results
    input logic                       release_i,
    input logic                       release_engine_i,
    input logic [1:0]                 discard_i,
    // tag whose life is followed, the same in every cycle
    input logic [SHM_WIN_W-1:0]       watch_i
);

  // Three buffers instead of seven. The tag space stays at 32, because the
  // dispatch keeps one slot index for every tag.
  localparam shm_cfg_t CFG = '{
      num_engines:   2,
      fg_per_path:   32,
      num_paths:     8,
      dec_n_log_max: 9,
      enc_n_log_max: 10,
      e_max:         8192,
      read_bursts:   8,
      write_bursts:  8,
      reorder_depth: 32,
      ring_jobs:     4,
      llr_buffers:   3,
      cons_entries:  4
  };

  localparam int unsigned NE      = CFG.num_engines;
  localparam int unsigned Buffers = CFG.llr_buffers;
  // shortest predicted rest of a decode that a waiting job leaves behind
  localparam int unsigned MoveMin = 128;
  localparam int unsigned Tags    = 1 << SHM_WIN_W;
  localparam int unsigned Entries = CFG.cons_entries;
  // fills that the store's queue holds
  localparam int unsigned FillDepth = 4;

  typedef logic [SHM_WIN_W-1:0] tag_t;
  typedef logic [SHM_RING_W-1:0] ring_t;

  // ===========================================================================
  // Design
  // ===========================================================================

  shm_dec_job_t    pick_job;
  shm_dec_job_t    pbch_job;
  logic            pick_take;
  logic            pbch_ready;
  logic            launch_valid;
  tag_t            launch_tag;
  logic            release_valid;
  tag_t            release_tag;
  logic            unhold_valid;
  tag_t            unhold_tag;
  logic            job_valid     [NE];
  logic            job_ready     [NE];
  shm_slot_job_t   job           [NE];
  shm_eng_status_t eng_status    [NE];
  logic            look_valid;
  shm_cons_key_t   look_key;
  ring_t           look_ring;
  logic [3:0]      unref_valid;
  logic [3:0][SHM_ENTRY_W-1:0] unref_entry;
  logic            fill_valid;
  logic            fill_ready;
  shm_store_fill_t fill;
  logic            fill_done;
  logic            rrec_req_valid;
  shm_rrec_req_t   rrec_req;
  logic            rrec_bind_valid;
  shm_rrec_bind_t  rrec_bind;
  logic            rrec_move_valid;
  shm_rrec_move_t  rrec_move;
  logic            eng_move      [NE];
  logic [1:0]      busy;

  // only the ring and the tag of a job matter here
  always_comb begin
    pick_job      = '0;
    pick_job.ring = ring_t'(SHM_RING_SEARCH);
    pick_job.tag  = pick_tag_i;
    pbch_job      = '0;
    pbch_job.ring = ring_t'(SHM_RING_PBCH);
    pbch_job.pbch = 1'b1;
    pbch_job.tag  = pbch_tag_i;
  end

  shm_search_dispatch #(
      .CFG(CFG)
  ) u_dut (
      .clk              (clk),
      .rst_ni           (rst_ni),
      .pick_valid_i     (pick_valid_i),
      .pick_take_o      (pick_take),
      .pick_job_i       (pick_job),
      .pbch_valid_i     (pbch_valid_i),
      .pbch_ready_o     (pbch_ready),
      .pbch_job_i       (pbch_job),
      .ring_prio_i      (ring_prio_i),
      .abort_i          (abort_i),
      .launch_valid_o   (launch_valid),
      .launch_tag_o     (launch_tag),
      .release_valid_i  (release_valid),
      .release_engine_i (release_engine_i),
      .release_tag_i    (release_tag),
      .unhold_valid_o   (unhold_valid),
      .unhold_tag_o     (unhold_tag),
      .job_valid_o      (job_valid),
      .job_ready_i      (job_ready),
      .job_o            (job),
      .eng_status_i     (eng_status),
      .look_valid_o     (look_valid),
      .look_ready_i     (look_ready_i),
      .look_key_o       (look_key),
      .look_ring_o      (look_ring),
      .look_entry_i     (look_entry_i),
      .unref_valid_o    (unref_valid),
      .unref_entry_o    (unref_entry),
      .fill_valid_o     (fill_valid),
      .fill_ready_i     (fill_ready),
      .fill_o           (fill),
      .fill_done_i      (fill_done),
      .rrec_req_valid_o (rrec_req_valid),
      .rrec_req_ready_i (rrec_req_ready_i),
      .rrec_req_o       (rrec_req),
      .rrec_bind_valid_o(rrec_bind_valid),
      .rrec_bind_ready_i(rrec_bind_ready_i),
      .rrec_bind_o      (rrec_bind),
      .rrec_move_valid_o(rrec_move_valid),
      .rrec_move_o      (rrec_move),
      .eng_move_o       (eng_move),
      .busy_o           (busy)
  );

  // ===========================================================================
  // Construction store
  // ===========================================================================

  // The store queues up to four fills and ends the oldest one when
  // fill_end_i says so. A lookup may return any of the store's entries, and
  // the model counts the references of each.
  logic [2:0] fills_q;
  logic [3:0] refs_q [Entries];

  assign fill_ready = fills_q < 3'(FillDepth);
  assign fill_done  = fill_end_i && (fills_q != '0);

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      fills_q <= '0;
      for (int x = 0; x < Entries; x++) refs_q[x] <= '0;
    end else begin
      fills_q <= fills_q + 3'(fill_valid && fill_ready) - 3'(fill_done);
      for (int x = 0; x < Entries; x++) begin
        logic [3:0] back;
        back = '0;
        for (int u = 0; u < 4; u++) begin
          back += 4'(unref_valid[u] && (unref_entry[u] == SHM_ENTRY_W'(x)));
        end
        refs_q[x] <= refs_q[x] + 4'(look_valid && look_ready_i && (look_entry_i == SHM_ENTRY_W'(x)))
            - back;
      end
    end
  end

  // ===========================================================================
  // Engines
  // ===========================================================================

  // Each engine takes a job into a free slot, loads it after a free number
  // of cycles and starts a loaded job while it decodes nothing and its
  // result buffer has room. A decode ends after a free number of cycles and
  // its result waits in a buffer of two until it is released. A job whose
  // LLR read failed returns its result when it starts, without a decode. Under an
  // abort of its ring the decoding job stops at once, a loaded slot is freed
  // at once and a loading one after a free number of cycles, and a waiting
  // result is thrown away without a release.
  //
  // The job beside a decode can also start in the decode's last cycle, also
  // when an abort stops the decode in that cycle, if its LLR read did not
  // fail and the buffer keeps room beside any ending result. It cannot move
  // in that cycle.
  logic [1:0] eng_occ_q      [NE];
  logic [1:0] eng_loaded_q   [NE];
  tag_t       eng_tag_q      [NE][SHM_SLOTS];
  ring_t      eng_ring_q     [NE][SHM_SLOTS];
  logic       eng_active_q   [NE];
  logic       eng_act_slot_q [NE];
  logic [1:0] eng_taken_q    [NE];
  logic       eng_moved_q    [NE];
  logic [1:0] res_valid_q    [NE];
  tag_t       res_tag_q      [NE][2];
  ring_t      res_ring_q     [NE][2];

  logic [1:0] accept         [NE];
  logic [1:0] kill           [NE];
  logic       stop           [NE];
  logic       done           [NE];
  logic       start          [NE];
  logic       fail           [NE];
  logic       push           [NE];
  tag_t       push_tag       [NE];
  ring_t      push_ring      [NE];
  logic       wait_slot      [NE];
  logic       movable        [NE];
  logic       idle           [NE];
  logic       res_pop        [NE];
  logic       discard        [NE];
  logic [1:0] freed          [NE];

  for (genvar e = 0; e < NE; e++) begin : g_engine
    logic act;
    logic next_slot;

    assign act       = eng_act_slot_q[e];
    assign next_slot = start_slot_i[e];
    assign wait_slot[e] = !act;

    assign job_ready[e] = accept_i[e] && !eng_occ_q[e][job[e].slot];

    always_comb begin
      for (int s = 0; s < SHM_SLOTS; s++) begin
        accept[e][s] = job_valid[e] && job_ready[e] && (job[e].slot == s[0]);
        kill[e][s] = eng_occ_q[e][s] && abort_i[eng_ring_q[e][s]]
            && !(eng_active_q[e] && act == s[0])
            && (eng_loaded_q[e][s] || kill_i[e][s]);
      end
    end

    assign stop[e]  = eng_active_q[e] && abort_i[eng_ring_q[e][act]];
    assign done[e]  = eng_active_q[e] && !stop[e] && finish_i[e];
    assign start[e] = start_i[e] && eng_loaded_q[e][next_slot] && !abort_i[eng_ring_q[e][next_slot]]
        && (!eng_active_q[e] ? !res_valid_q[e][1]
                             : finish_i[e] && next_slot != act && !llr_err_i[e] && !res_valid_q[e][1]
                               && (stop[e] || !res_valid_q[e][0] || res_pop[e]));
    assign fail[e]  = start[e] && llr_err_i[e];

    assign push[e]      = done[e] || fail[e];
    assign push_tag[e]  = fail[e] ? eng_tag_q[e][next_slot] : eng_tag_q[e][act];
    assign push_ring[e] = fail[e] ? eng_ring_q[e][next_slot] : eng_ring_q[e][act];

    assign movable[e] = eng_active_q[e] && !stop[e] && !finish_i[e] && eng_loaded_q[e][!act]
        && !abort_i[eng_ring_q[e][!act]];
    assign idle[e] = !eng_active_q[e] && (eng_occ_q[e] == 2'b00);

    always_comb begin
      freed[e] = kill[e];
      if (done[e] || stop[e]) freed[e][act] = 1'b1;
      if (fail[e]) freed[e][next_slot] = 1'b1;
      if (eng_move[e]) freed[e][!act] = 1'b1;
    end

    always_comb begin
      eng_status[e]            = '0;
      eng_status[e].slot_free  = ~eng_occ_q[e];
      eng_status[e].active     = eng_active_q[e];
      eng_status[e].remaining  = remaining_i[e];
      eng_status[e].movable    = movable[e];
      eng_status[e].wait_slot  = movable[e] ? wait_slot[e] : wait_slot_i[e];
      eng_status[e].taken      = eng_taken_q[e];
      eng_status[e].moved      = eng_moved_q[e];
    end

    assign res_pop[e] = (release_valid && release_engine_i == SHM_ENG_W'(e)) || discard[e];
    assign discard[e] = discard_i[e] && res_valid_q[e][0] && abort_i[res_ring_q[e][0]];

    always_ff @(posedge clk or negedge rst_ni) begin
      if (!rst_ni) begin
        eng_occ_q[e]      <= '0;
        eng_loaded_q[e]   <= '0;
        eng_active_q[e]   <= 1'b0;
        eng_act_slot_q[e] <= 1'b0;
        eng_taken_q[e]    <= '0;
        eng_moved_q[e]    <= 1'b0;
        for (int s = 0; s < SHM_SLOTS; s++) begin
          eng_tag_q[e][s]  <= '0;
          eng_ring_q[e][s] <= '0;
        end
      end else begin
        for (int s = 0; s < SHM_SLOTS; s++) begin
          if (accept[e][s]) begin
            eng_occ_q[e][s]    <= 1'b1;
            eng_loaded_q[e][s] <= 1'b0;
            eng_tag_q[e][s]    <= job[e].job.tag;
            eng_ring_q[e][s]   <= job[e].job.ring;
          end else if (freed[e][s]) begin
            eng_occ_q[e][s]    <= 1'b0;
            eng_loaded_q[e][s] <= 1'b0;
          end else if (eng_occ_q[e][s] && load_i[e][s]) begin
            eng_loaded_q[e][s] <= 1'b1;
          end
        end
        if (start[e] && !fail[e]) begin
          eng_active_q[e]   <= 1'b1;
          eng_act_slot_q[e] <= next_slot;
        end else if (done[e] || stop[e]) begin
          eng_active_q[e] <= 1'b0;
        end
        eng_taken_q[e] <= start[e] ? 2'(1) << next_slot : 2'b00;
        eng_moved_q[e] <= eng_move[e];
      end
    end

    // result buffer, entry 0 is the oldest
    logic [1:0] res_valid_next;
    tag_t       res_tag_next  [2];
    ring_t      res_ring_next [2];

    always_comb begin
      res_valid_next = res_valid_q[e];
      res_tag_next   = res_tag_q[e];
      res_ring_next  = res_ring_q[e];
      if (res_pop[e]) begin
        res_valid_next   = {1'b0, res_valid_next[1]};
        res_tag_next[0]  = res_tag_next[1];
        res_ring_next[0] = res_ring_next[1];
      end
      if (push[e] && !res_valid_next[0]) begin
        res_valid_next[0] = 1'b1;
        res_tag_next[0]   = push_tag[e];
        res_ring_next[0]  = push_ring[e];
      end else if (push[e]) begin
        res_valid_next[1] = 1'b1;
        res_tag_next[1]   = push_tag[e];
        res_ring_next[1]  = push_ring[e];
      end
    end

    always_ff @(posedge clk or negedge rst_ni) begin
      if (!rst_ni) begin
        res_valid_q[e] <= '0;
        for (int h = 0; h < 2; h++) begin
          res_tag_q[e][h]  <= '0;
          res_ring_q[e][h] <= '0;
        end
      end else begin
        res_valid_q[e] <= res_valid_next;
        res_tag_q[e]   <= res_tag_next;
        res_ring_q[e]  <= res_ring_next;
      end
    end
  end

  // The search unit releases the oldest result of one engine a cycle, never
  // one of an aborting ring.
  assign release_valid = release_i && res_valid_q[release_engine_i][0]
      && !abort_i[res_ring_q[release_engine_i][0]];
  assign release_tag   = res_tag_q[release_engine_i][0];

  // ===========================================================================
  // Job sources and aborts
  // ===========================================================================

  logic first_q = 1'b1;

  always_ff @(posedge clk) first_q <= 1'b0;

  // Tags that the window still holds for the dispatch: a job waiting for a
  // slot, in the job register, in a slot, or waiting for its release.
  logic [Tags-1:0] in_use;

  always_comb begin
    in_use = '0;
    for (int b = 0; b < Buffers; b++) begin
      if (u_dut.wait_valid_q[b] && !u_dut.wait_drop_q[b]) in_use[u_dut.wait_job_q[b].tag] = 1'b1;
    end
    if (u_dut.out_valid_q) in_use[u_dut.out_q.job.tag] = 1'b1;
    for (int e = 0; e < NE; e++) begin
      for (int s = 0; s < SHM_SLOTS; s++) begin
        if (u_dut.busy_q[e][s]) in_use[u_dut.slot_tag_q[e][s]] = 1'b1;
        if (eng_occ_q[e][s]) in_use[eng_tag_q[e][s]] = 1'b1;
      end
      for (int h = 0; h < 2; h++) begin
        if (res_valid_q[e][h] && !abort_i[res_ring_q[e][h]]) in_use[res_tag_q[e][h]] = 1'b1;
      end
    end
  end

  // An abort lasts until nothing of its ring is left in the dispatch or in
  // the engines.
  logic [SHM_RINGS-1:0] abort_q;
  logic [1:0]           ring_left;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) abort_q <= '0;
    else abort_q <= abort_i;
  end

  always_comb begin
    ring_left = busy;
    for (int e = 0; e < NE; e++) begin
      for (int s = 0; s < SHM_SLOTS; s++) begin
        if (eng_occ_q[e][s]) ring_left[eng_ring_q[e][s][0]] = 1'b1;
      end
      for (int h = 0; h < 2; h++) begin
        if (res_valid_q[e][h]) ring_left[res_ring_q[e][h][0]] = 1'b1;
      end
    end
  end

  // The search pool offers no job while its ring aborts, and the window
  // hands out only tags that are not in use.
  always_comb begin
    if (first_q) assume (!rst_ni);
    if (pick_valid_i) assume (!abort_i[SHM_RING_SEARCH]);
    if (pick_take) assume (!in_use[pick_tag_i]);
    if (pbch_ready) assume (!in_use[pbch_tag_i]);
    if (look_valid && look_ready_i) assume (32'(look_entry_i) < Entries);
    for (int r = 0; r < 2; r++) begin
      if (abort_q[r] && !abort_i[r]) assume (!ring_left[r]);
    end
  end

  // ===========================================================================
  // Watched tag
  // ===========================================================================

  tag_t watch;
  tag_t watch_q;

  assign watch = watch_i;

  always_ff @(posedge clk) watch_q <= watch_i;

  always_comb begin
    if (!first_q) assume (watch_i == watch_q);
  end

  logic                   fetch_watch;
  ring_t                  watch_ring_q;
  logic [SHM_ENTRY_W-1:0] watch_entry_q;
  logic                   launched_q;
  logic                   held_q;
  logic                   started_q;
  logic                   left_q;
  logic                   left_engine_q;
  logic                   watch_move;
  logic                   watch_move_from;
  logic                   watch_start;
  logic                   watch_start_engine;
  logic                   live;

  assign fetch_watch = (pick_take && pick_tag_i == watch) || (pbch_ready && pbch_tag_i == watch);

  always_comb begin
    watch_move         = 1'b0;
    watch_move_from    = 1'b0;
    watch_start        = 1'b0;
    watch_start_engine = 1'b0;
    for (int e = 0; e < NE; e++) begin
      if (eng_move[e] && eng_tag_q[e][wait_slot[e]] == watch) begin
        watch_move      = 1'b1;
        watch_move_from = e[0];
      end
      if (start[e] && eng_tag_q[e][start_slot_i[e]] == watch) begin
        watch_start        = 1'b1;
        watch_start_engine = e[0];
      end
    end
  end

  // The watched job counts as launched from its bind until its release or
  // an abort of its ring. The dispatch holds its tag from the bind until the
  // release, or until the drop that gives the tag back after an abort.
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      watch_ring_q  <= '0;
      watch_entry_q <= '0;
      launched_q    <= 1'b0;
      held_q        <= 1'b0;
      started_q     <= 1'b0;
      left_q        <= 1'b0;
      left_engine_q <= 1'b0;
    end else begin
      if (fetch_watch) begin
        watch_ring_q  <= pbch_ready ? ring_t'(SHM_RING_PBCH) : ring_t'(SHM_RING_SEARCH);
        watch_entry_q <= look_entry_i;
        started_q     <= 1'b0;
        left_q        <= 1'b0;
      end
      if (launch_valid && launch_tag == watch) begin
        launched_q <= 1'b1;
        held_q     <= 1'b1;
      end else begin
        if ((release_valid && release_tag == watch) || abort_i[watch_ring_q]) launched_q <= 1'b0;
        if ((release_valid && release_tag == watch) || (unhold_valid && unhold_tag == watch)) begin
          held_q <= 1'b0;
        end
      end
      if (watch_start) started_q <= 1'b1;
      if (watch_move) begin
        left_q        <= 1'b1;
        left_engine_q <= watch_move_from;
      end
    end
  end

  assign live = launched_q && !abort_i[watch_ring_q];

  // ===========================================================================
  // Places of a tag
  // ===========================================================================

  // The job register and the four slots as the dispatch records them, and
  // the job register, the engine slots and the live results as the engines
  // see them.
  localparam int unsigned Places = 1 + NE * SHM_SLOTS;
  localparam int unsigned Seen   = Places + NE * 2;

  logic [Places-1:0] kept;
  tag_t              kept_tag  [Places];
  logic [Seen-1:0]   seen;
  tag_t              seen_tag  [Seen];
  int unsigned       kept_watch;
  int unsigned       seen_watch;

  always_comb begin
    kept[0]     = u_dut.out_valid_q;
    kept_tag[0] = u_dut.out_q.job.tag;
    seen[0]     = job_valid[0] || job_valid[1];
    seen_tag[0] = job_valid[1] ? job[1].job.tag : job[0].job.tag;
    for (int e = 0; e < NE; e++) begin
      for (int s = 0; s < SHM_SLOTS; s++) begin
        kept[1+SHM_SLOTS*e+s]     = u_dut.busy_q[e][s];
        kept_tag[1+SHM_SLOTS*e+s] = u_dut.slot_tag_q[e][s];
        seen[1+SHM_SLOTS*e+s]     = eng_occ_q[e][s];
        seen_tag[1+SHM_SLOTS*e+s] = eng_tag_q[e][s];
      end
      for (int h = 0; h < 2; h++) begin
        seen[Places+2*e+h]     = res_valid_q[e][h] && !abort_i[res_ring_q[e][h]];
        seen_tag[Places+2*e+h] = res_tag_q[e][h];
      end
    end
    kept_watch = 0;
    for (int p = 0; p < Places; p++) begin
      if (kept[p] && kept_tag[p] == watch) kept_watch++;
    end
    seen_watch = 0;
    for (int p = 0; p < Seen; p++) begin
      if (seen[p] && seen_tag[p] == watch) seen_watch++;
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  logic kept_unique;
  logic seen_unique;

  always_comb begin
    kept_unique = 1'b1;
    for (int i = 0; i < Places; i++) begin
      for (int j = i + 1; j < Places; j++) begin
        if (kept[i] && kept[j] && kept_tag[i] == kept_tag[j]) kept_unique = 1'b0;
      end
    end
    seen_unique = 1'b1;
    for (int i = 0; i < Seen; i++) begin
      for (int j = i + 1; j < Seen; j++) begin
        if (seen[i] && seen[j] && seen_tag[i] == seen_tag[j]) seen_unique = 1'b0;
      end
    end
  end

  // a prefetched job of a ring that is not aborting waits for a slot
  logic waiting;

  always_comb begin
    waiting = 1'b0;
    for (int b = 0; b < Buffers; b++) begin
      if (u_dut.wait_valid_q[b] && !u_dut.wait_drop_q[b] && !abort_i[u_dut.wait_job_q[b].ring]) begin
        waiting = 1'b1;
      end
    end
  end

  // Store references held by the jobs in the dispatch, by entry: waiting,
  // in the job register, or in a slot that has not started.
  logic [3:0] holders [Entries];

  always_comb begin
    for (int x = 0; x < Entries; x++) begin
      holders[x] = '0;
      for (int b = 0; b < Buffers; b++) begin
        holders[x] += 4'(u_dut.wait_valid_q[b] && (u_dut.wait_entry_q[b] == SHM_ENTRY_W'(x)));
      end
      holders[x] += 4'(u_dut.out_valid_q && (u_dut.out_entry_q == SHM_ENTRY_W'(x)));
      for (int e = 0; e < NE; e++) begin
        for (int s = 0; s < SHM_SLOTS; s++) begin
          holders[x] += 4'(u_dut.busy_q[e][s] && !u_dut.started_q[e][s]
                           && (u_dut.slot_entry_q[e][s] == SHM_ENTRY_W'(x)));
        end
      end
    end
  end

  // the job of a move, as the next cycle must show it
  logic move_q;
  logic move_to_q;
  logic move_slot_q;
  tag_t move_tag_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      move_q      <= 1'b0;
      move_to_q   <= 1'b0;
      move_slot_q <= 1'b0;
      move_tag_q  <= '0;
    end else begin
      move_q      <= rrec_move_valid;
      move_to_q   <= rrec_move.to.engine;
      move_slot_q <= rrec_move.to.slot;
      move_tag_q  <= eng_tag_q[rrec_move.from.engine][rrec_move.from.slot];
    end
  end

  always_comb begin
    if (rst_ni && !first_q) begin
      // no tag in two places
      tag_once_kept : assert (kept_unique);
      tag_once_seen : assert (seen_unique);

      // a launched job stays in one place until its release or its drop
      launched_kept : assert (kept_watch == (held_q ? 1 : 0));
      if (live) launched_seen : assert (seen_watch == 1);

      // one start, never on the engine that the job left
      if (watch_start) begin
        start_once : assert (!started_q);
        start_not_left : assert (!(left_q && left_engine_q == watch_start_engine));
      end

      // a move leaves a decoding engine for an idle one
      move_ports : assert (rrec_move_valid == (eng_move[0] || eng_move[1])
                          && !(eng_move[0] && eng_move[1]));
      if (rrec_move_valid) begin
        move_from_decode : assert (movable[rrec_move.from.engine]
                                   && rrec_move.from.slot == wait_slot[rrec_move.from.engine]
                                   && eng_move[rrec_move.from.engine]);
        move_to_idle : assert (rrec_move.to.engine != rrec_move.from.engine
                               && idle[rrec_move.to.engine]);
        move_long_rest : assert (remaining_i[rrec_move.from.engine] > SHM_CYC_W'(MoveMin));
        if (FEED_FIRST) move_behind_feed : assert (!waiting);
      end
      if (move_q) begin
        move_lands : assert (job_valid[move_to_q] && job[move_to_q].slot == move_slot_q
                             && job[move_to_q].job.tag == move_tag_q);
      end

      // every fetched job holds one store reference until it starts or is
      // dropped, and its fills name the entry that it looked up
      for (int x = 0; x < Entries; x++) begin
        assert (refs_q[x] == holders[x]);
      end
      fill_fits : assert (!fill_valid || fill_ready);
      if (fill_valid && held_q && u_dut.out_q.job.tag == watch) begin
        fill_of_lookup : assert (fill.entry == watch_entry_q);
      end
    end
  end

  // ===========================================================================
  // Invariants for the induction step
  // ===========================================================================

  logic [Buffers-1:0] head;
  logic [Buffers-1:0] tail;

  assign head = u_dut.wait_head_q;
  assign tail = u_dut.wait_tail_q;

  logic [1:0] res_slot [NE];
  logic [1:0] slot_res [NE];

  always_comb begin
    for (int e = 0; e < NE; e++) begin
      res_slot[e] = '0;
      slot_res[e] = '0;
      for (int h = 0; h < 2; h++) begin
        for (int s = 0; s < SHM_SLOTS; s++) begin
          if (res_valid_q[e][h] && !abort_q[res_ring_q[e][h]] && u_dut.busy_q[e][s]
              && !eng_occ_q[e][s] && !u_dut.killed_q[e][s]
              && u_dut.slot_tag_q[e][s] == res_tag_q[e][h]
              && u_dut.slot_ring_q[e][s] == res_ring_q[e][h]) begin
            res_slot[e][h] = 1'b1;
            slot_res[e][s] = 1'b1;
          end
        end
      end
    end
  end

  always_comb begin
    if (rst_ni && !first_q) begin
      // engines
      for (int e = 0; e < NE; e++) begin
        assert ((eng_loaded_q[e] & ~eng_occ_q[e]) == '0);
        if (eng_active_q[e]) begin
          assert (eng_loaded_q[e][eng_act_slot_q[e]] && !res_valid_q[e][1]);
        end
        if (res_valid_q[e][1]) assert (res_valid_q[e][0]);
        for (int h = 0; h < 2; h++) begin
          if (res_valid_q[e][h]) assert (res_ring_q[e][h] < 2);
        end
        for (int s = 0; s < SHM_SLOTS; s++) begin
          if (eng_occ_q[e][s]) begin
            assert (u_dut.busy_q[e][s] && u_dut.slot_tag_q[e][s] == eng_tag_q[e][s]
                    && u_dut.slot_ring_q[e][s] == eng_ring_q[e][s]
                    && u_dut.g_move.slot_job_q[e][s].tag == eng_tag_q[e][s]
                    && u_dut.g_move.slot_job_q[e][s].ring == eng_ring_q[e][s]);
          end
        end
      end

      // a result waits for the slot that the dispatch still holds for it
      for (int e = 0; e < NE; e++) begin
        if (res_valid_q[e] == 2'b11 && !abort_q[res_ring_q[e][0]] && !abort_q[res_ring_q[e][1]]) begin
          assert (res_tag_q[e][0] != res_tag_q[e][1]);
        end
        for (int h = 0; h < 2; h++) begin
          if (res_valid_q[e][h] && !abort_q[res_ring_q[e][h]]) assert (res_slot[e][h]);
        end
        for (int s = 0; s < SHM_SLOTS; s++) begin
          if (u_dut.busy_q[e][s] && !eng_occ_q[e][s] && !u_dut.killed_q[e][s]) assert (slot_res[e][s]);
        end
      end

      // starts as the dispatch records them, one cycle behind the engine
      for (int e = 0; e < NE; e++) begin
        for (int s = 0; s < SHM_SLOTS; s++) begin
          if (eng_occ_q[e][s] && eng_active_q[e] && eng_act_slot_q[e] == s[0]) begin
            assert (u_dut.started_q[e][s] != eng_taken_q[e][s]);
          end else if (eng_occ_q[e][s]) begin
            assert (!u_dut.started_q[e][s] && !eng_taken_q[e][s]);
          end
          if (eng_taken_q[e][s]) assert (u_dut.busy_q[e][s] && !u_dut.started_q[e][s]);
          // a slot that the engine left and that was not killed holds a result
          if (u_dut.busy_q[e][s] && !eng_occ_q[e][s] && !u_dut.killed_q[e][s]) begin
            assert (u_dut.started_q[e][s] || eng_taken_q[e][s]);
          end
        end
        assert (!eng_taken_q[e][0] || !eng_taken_q[e][1]);
      end

      // fills, as the store and the dispatch count them
      assert (fills_q <= 3'(FillDepth));
      if (u_dut.out_valid_q) assert (fills_q < 3'(FillDepth));
      assert (32'(u_dut.fills_q) == 32'(fills_q));

      // dispatch records
      for (int e = 0; e < NE; e++) begin
        for (int s = 0; s < SHM_SLOTS; s++) begin
          if (u_dut.busy_q[e][s]) begin
            assert (u_dut.slot_of_q[u_dut.slot_tag_q[e][s]] == s[0]);
            assert (u_dut.slot_ring_q[e][s] < 2);
          end
          if (u_dut.killed_q[e][s]) begin
            assert (u_dut.busy_q[e][s] && abort_q[u_dut.slot_ring_q[e][s]]);
          end
        end
      end
      if (u_dut.out_valid_q) begin
        assert (u_dut.out_q.job.ring < 2);
        assert (!u_dut.busy_q[u_dut.out_engine_q][u_dut.out_q.slot]);
        assert (!eng_occ_q[u_dut.out_engine_q][u_dut.out_q.slot]);
      end
      assert (head != '0 && (head & (head - 1'b1)) == '0);
      assert (tail != '0 && (tail & (tail - 1'b1)) == '0);
      for (int b = 0; b < Buffers; b++) begin
        if (u_dut.wait_valid_q[b]) assert (u_dut.wait_job_q[b].ring < 2);
        if (u_dut.wait_valid_q[b] && !u_dut.wait_drop_q[b]) begin
          for (int p = 0; p < Places; p++) begin
            if (kept[p]) assert (kept_tag[p] != u_dut.wait_job_q[b].tag);
          end
          for (int c = b + 1; c < Buffers; c++) begin
            if (u_dut.wait_valid_q[c] && !u_dut.wait_drop_q[c]) begin
              assert (u_dut.wait_job_q[c].tag != u_dut.wait_job_q[b].tag);
            end
          end
        end
      end

      // watched tag
      assert (watch_ring_q < 2);
      if (launched_q) assert (held_q && !abort_q[watch_ring_q]);
      for (int e = 0; e < NE; e++) begin
        for (int s = 0; s < SHM_SLOTS; s++) begin
          if (eng_occ_q[e][s] && eng_tag_q[e][s] == watch) begin
            if (started_q) assert (eng_active_q[e] && eng_act_slot_q[e] == s[0]);
            if (left_q) assert (left_engine_q != e[0]);
          end
        end
      end
      for (int b = 0; b < Buffers; b++) begin
        if (u_dut.wait_valid_q[b] && !u_dut.wait_drop_q[b] && u_dut.wait_job_q[b].tag == watch) begin
          assert (!started_q && !left_q && !held_q && u_dut.wait_job_q[b].ring == watch_ring_q
                  && u_dut.wait_entry_q[b] == watch_entry_q);
        end
      end
      if (u_dut.out_valid_q && u_dut.out_q.job.tag == watch) begin
        assert (!started_q);
        if (left_q) assert (left_engine_q != u_dut.out_engine_q);
      end
      if (held_q) begin
        if (u_dut.out_valid_q && u_dut.out_q.job.tag == watch) begin
          assert (u_dut.out_q.job.ring == watch_ring_q && u_dut.out_entry_q == watch_entry_q);
        end
        for (int e = 0; e < NE; e++) begin
          for (int s = 0; s < SHM_SLOTS; s++) begin
            if (u_dut.busy_q[e][s] && u_dut.slot_tag_q[e][s] == watch) begin
              assert (u_dut.slot_ring_q[e][s] == watch_ring_q
                      && u_dut.slot_entry_q[e][s] == watch_entry_q);
            end
          end
        end
      end
    end
  end

  // ===========================================================================
  // Cover
  // ===========================================================================

  always_comb begin
    if (rst_ni && !first_q) begin
      // a move
      cover (rrec_move_valid);
      // a start in the cycle in which the decode beside the job ends
      cover (start[0] && done[0]);
      // a moved job returns its result from the engine that took it
      cover (release_valid && release_tag == watch && left_q);
      // a job moves back
      cover (watch_move && left_q);
      // a moved job returns its LLR error from the engine that took it
      cover (watch_start && left_q && fail[watch_start_engine]);
      // a moved job is filled again from its entry
      cover (fill_valid && left_q && u_dut.out_q.job.tag == watch);
    end
  end

endmodule
