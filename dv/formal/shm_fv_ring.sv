// =============================================================================
// shm_fv_ring.sv
// Formal harness of the job tracker
// =============================================================================

module shm_fv_ring
  import shm_pkg::*;
#(
    parameter int unsigned RING     = SHM_RING_PBCH,
    // with the latencies of the progress section, the oldest fetched
    // descriptor must close within BOUND cycles
    parameter bit          PROGRESS = 1'b0,
    parameter int unsigned BOUND    = 60
) (
    input logic                          clk,
    input logic                          rst_ni,
    // ring registers
    input logic                          active_i,
    input logic            [ 25:0]       base_i,
    input logic            [  3:0]       size_i,
    input logic            [ 15:0]       prod_i,
    input logic                          abort_req_i,
    input logic                          busy_extra_i,
    // descriptor reads
    input logic                          fetch_grant_i,
    input logic                          cancel_i,
    input logic                          issued_i,
    input logic                          issued_slot_i,
    input logic                          beat_valid_i,
    input logic                          beat_slot_i,
    input shm_dma_rd_rsp_t               beat_i,
    // units
    input logic                          job_ready_i,
    input logic                          result_valid_i,
    input shm_cpl_req_t                  result_i,
    input logic            [SHM_RING_JOBS-1:0] drop_i,
    // other rings and the completion writer
    input logic            [  2:0][15:0] fence_prod_i,
    input logic            [  2:0][15:0] fence_done_i,
    input logic                          head_pop_i
);

  localparam int unsigned Entries = SHM_RING_JOBS;

  // ===========================================================================
  // Design
  // ===========================================================================

  logic                  abort;
  logic                  aborting;
  logic                  abort_done;
  logic                  fetch_valid;
  logic [          31:0] fetch_addr;
  logic                  fetch_slot;
  logic                  job_valid;
  shm_set_desc_t         set;
  shm_pbch_desc_t        pbch;
  shm_uci_desc_t         uci;
  logic [          15:0] cons;
  logic [          15:0] done_idx;
  logic                  head_valid;
  logic [         127:0] head_record;
  logic                  desc_err;
  logic                  idle;
  logic                  busy;

  shm_regs_ring #(
      .RING(RING)
  ) u_ring (
      .clk           (clk),
      .rst_ni        (rst_ni),
      .active_i      (active_i),
      .base_i        (base_i),
      .size_i        (size_i),
      .prod_i        (prod_i),
      .cons_o        (cons),
      .abort_req_i   (abort_req_i),
      .busy_i        (busy),
      .abort_o       (abort),
      .aborting_o    (aborting),
      .abort_done_o  (abort_done),
      .fetch_valid_o (fetch_valid),
      .fetch_addr_o  (fetch_addr),
      .fetch_slot_o  (fetch_slot),
      .fetch_grant_i (fetch_grant_i),
      .cancel_i      (cancel_i),
      .issued_i      (issued_i),
      .issued_slot_i (issued_slot_i),
      .beat_valid_i  (beat_valid_i),
      .beat_slot_i   (beat_slot_i),
      .beat_i        (beat_i),
      .job_valid_o   (job_valid),
      .job_ready_i   (job_ready_i),
      .set_o         (set),
      .pbch_o        (pbch),
      .uci_o         (uci),
      .result_valid_i(result_valid_i),
      .result_i      (result_i),
      .fence_prod_i  (fence_prod_i),
      .fence_done_i  (fence_done_i),
      .done_idx_o    (done_idx),
      .head_valid_o  (head_valid),
      .head_record_o (head_record),
      .head_pop_i    (head_pop_i),
      .desc_err_o    (desc_err),
      .idle_o        (idle)
  );

  // ===========================================================================
  // Environment
  // ===========================================================================

  logic first_q = 1'b1;

  always_ff @(posedge clk) first_q <= 1'b0;

  // Descriptor reads: a grant only answers a request. The DMA issues the
  // reads in grant order, never in the cycle of a cancel, and a cancel drops
  // every read that it has not issued. An issued read returns four beats to
  // its own slot. Reads of the two slots may interleave, which is more than
  // the single-ID read path does.
  logic [1:0]      open_q;
  logic [1:0]      sent_q;
  logic [1:0][1:0] beats_q;
  logic            older_q;
  logic [1:0]      open_next;

  always_comb begin
    open_next = open_q;
    if (beat_valid_i && beat_i.last) open_next[beat_slot_i] = 1'b0;
    if (cancel_i) open_next = open_next & sent_q;
    if (fetch_grant_i) open_next[fetch_slot] = 1'b1;
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q  <= '0;
      sent_q  <= '0;
      beats_q <= '0;
      older_q <= 1'b0;
    end else begin
      open_q <= open_next;
      if (open_next == 2'b01) older_q <= 1'b0;
      else if (open_next == 2'b10) older_q <= 1'b1;
      else if (fetch_grant_i) older_q <= !fetch_slot;
      if (fetch_grant_i) begin
        sent_q[fetch_slot]  <= 1'b0;
        beats_q[fetch_slot] <= '0;
      end
      if (issued_i) sent_q[issued_slot_i] <= 1'b1;
      if (beat_valid_i) beats_q[beat_slot_i] <= beats_q[beat_slot_i] + 2'd1;
    end
  end

  // Units: a job is held from its hand-over until its result or, under an
  // abort of this ring only, until the unit drops it. A unit reports the
  // ring busy while it holds one of its jobs.
  logic [Entries-1:0]    pending_q;
  logic [SHM_RJOB_W-1:0] job_entry;

  if (RING == SHM_RING_SEARCH) begin : g_search
    assign job_entry = set.job.entry;
  end else if (RING == SHM_RING_PBCH) begin : g_pbch
    assign job_entry = pbch.job.entry;
  end else begin : g_other
    assign job_entry = uci.job.entry;
  end

  assign busy = (|pending_q) || busy_extra_i;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
    end else begin
      pending_q <= pending_q & ~(abort ? drop_i : '0);
      if (result_valid_i) pending_q[result_i.job.entry] <= 1'b0;
      if (job_valid && job_ready_i) pending_q[job_entry] <= 1'b1;
    end
  end

  always_comb begin
    if (first_q) assume (!rst_ni);
    if (fetch_grant_i) assume (fetch_valid);
    if (issued_i) begin
      assume (open_q[issued_slot_i] && !sent_q[issued_slot_i] && !cancel_i);
      assume (issued_slot_i == older_q || !open_q[older_q] || sent_q[older_q]);
    end
    if (beat_valid_i) begin
      assume (open_q[beat_slot_i] && sent_q[beat_slot_i]);
      assume (beat_i.last == (beats_q[beat_slot_i] == 2'd3));
    end
    if (result_valid_i) begin
      assume (pending_q[result_i.job.entry]);
      assume (result_i.job.ring == SHM_RING_W'(RING));
    end
    if (head_pop_i) assume (head_valid);
  end

  // ===========================================================================
  // Progress
  // ===========================================================================

  // Latencies of the environment for the progress check. Each wait counter
  // counts the cycles in which the environment owes an answer, and once it
  // reaches its limit the answer must come.
  localparam logic [2:0] GrantWait = 3'd1;
  localparam logic [2:0] IssueWait = 3'd1;
  localparam logic [2:0] BeatWait = 3'd1;
  localparam logic [2:0] JobWait = 3'd1;
  localparam logic [2:0] ResultWait = 3'd2;
  localparam logic [2:0] PopWait = 3'd1;
  localparam logic [2:0] QuietWait = 3'd2;

  logic [2:0]       grant_wait_q;
  logic [2:0]       issue_wait_q;
  logic [2:0]       beat_wait_q;
  logic [2:0]       job_wait_q;
  logic [2:0]       result_wait_q;
  logic [2:0]       pop_wait_q;
  logic [2:0]       abort_wait_q;
  logic [7:0]       wait_q;
  logic [2:0][15:0] fence_prod_q;
  logic             unsent;
  logic             unanswered;

  assign unsent     = |(open_q & ~sent_q);
  assign unanswered = |(open_q & sent_q);

  always_ff @(posedge clk) fence_prod_q <= fence_prod_i;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      grant_wait_q  <= '0;
      issue_wait_q  <= '0;
      beat_wait_q   <= '0;
      job_wait_q    <= '0;
      result_wait_q <= '0;
      pop_wait_q    <= '0;
      abort_wait_q  <= '0;
      wait_q        <= '0;
    end else begin
      grant_wait_q  <= (fetch_valid && !fetch_grant_i) ? grant_wait_q + 3'd1 : '0;
      issue_wait_q  <= (unsent && !issued_i && !cancel_i) ? issue_wait_q + 3'd1 : '0;
      beat_wait_q   <= (unanswered && !beat_valid_i) ? beat_wait_q + 3'd1 : '0;
      job_wait_q    <= (job_valid && !job_ready_i) ? job_wait_q + 3'd1 : '0;
      result_wait_q <= ((|pending_q) && !result_valid_i) ? result_wait_q + 3'd1 : '0;
      pop_wait_q    <= (head_valid && !head_pop_i) ? pop_wait_q + 3'd1 : '0;
      abort_wait_q  <= !abort ? '0 : (abort_wait_q == 3'd7) ? abort_wait_q : abort_wait_q + 3'd1;
      // the oldest descriptor in the tracker, from the cycle it became the
      // oldest until its record is taken
      wait_q        <= (u_ring.head_q != u_ring.tail_q && !head_pop_i) ? wait_q + 8'd1 : '0;
    end
  end

  always_comb begin
    if (PROGRESS) begin
      if (grant_wait_q >= GrantWait && fetch_valid) assume (fetch_grant_i);
      if (issue_wait_q >= IssueWait && unsent) assume (issued_i || cancel_i);
      if (beat_wait_q >= BeatWait && unanswered) assume (beat_valid_i);
      // descriptor reads share one AXI ID, so they return in the order issued
      if (beat_valid_i) assume (beat_slot_i == older_q);
      if (job_wait_q >= JobWait && job_valid) assume (job_ready_i);
      if (result_wait_q >= ResultWait && (|pending_q)) assume (result_valid_i);
      if (pop_wait_q >= PopWait && head_valid) assume (head_pop_i);
      if (abort_wait_q >= QuietWait) assume (!busy_extra_i);
      // the other rings are idle and complete, so that every FENCE is met
      assume (fence_done_i == fence_prod_i);
      if (!first_q) assume (fence_prod_i == fence_prod_q);
      if (rst_ni && !first_q) oldest_closes : assert (wait_q < 8'(BOUND));
    end
  end

  // ===========================================================================
  // Remaining time of the oldest descriptor
  // ===========================================================================

  // An upper limit on the cycles that the oldest descriptor still needs,
  // which falls by one at least in every cycle until its record is taken.
  // Reads count their unissued reads and missing beats in order, a job held
  // by a unit waits for one result per unfinished tracker entry, and an
  // abort waits for busy_i to stay low and the ring's reads to return. An
  // abort may still start while the descriptor is on its normal path, so
  // that path adds the longest abort wait.
  localparam logic [7:0] AbortMax = 8'd22;
  localparam logic [7:0] HeldMax = 8'(Entries * (32'(ResultWait) + 1) + 1);

  logic [7:0] remain;
  logic [7:0] abort_left;

  function automatic logic [7:0] read_left(logic [1:0] slots);
    logic [1:0] unsent_slots;
    logic [7:0] left;
    unsent_slots = slots & open_q & ~sent_q;
    left = '0;
    for (int k = 0; k < 2; k++) begin
      if (unsent_slots[k]) left = left + 8'(IssueWait) + 8'd1;
      if (slots[k] && open_q[k]) left = left + (8'd4 - 8'(beats_q[k])) * (8'(BeatWait) + 8'd1);
    end
    if (unsent_slots != '0) left = left - 8'(issue_wait_q);
    if ((slots & open_q & sent_q) != '0) left = left - 8'(beat_wait_q);
    return left;
  endfunction

  always_comb begin
    logic [SHM_RJOB_W-1:0] head;
    logic [1:0]            held_by;
    logic                  older;
    logic [7:0]            done_count;
    logic [7:0]            pending_count;
    logic [7:0]            busy_left;
    logic [7:0]            quiet_left;
    logic [7:0]            reads_left;

    head  = u_ring.head_q[SHM_RJOB_W-1:0];
    older = u_ring.slot_rd_q;
    for (int k = 0; k < 2; k++) begin
      held_by[k] = u_ring.slot_busy_q[k] && !u_ring.slot_discard_q[k]
          && u_ring.slot_ptr_q[k][SHM_RJOB_W-1:0] == head;
    end
    done_count    = '0;
    pending_count = '0;
    for (int e = 0; e < Entries; e++) begin
      done_count    = done_count + 8'(u_ring.in_range[e] && u_ring.ent_done_q[e]);
      pending_count = pending_count + 8'(pending_q[e]);
    end

    // abort: busy_i low for good, then four quiet cycles, and every read back
    busy_left = (pending_count == '0) ? '0 : pending_count * (8'(ResultWait) + 8'd1) - 8'(result_wait_q);
    if (abort_wait_q < QuietWait && busy_left < 8'(QuietWait - abort_wait_q)) begin
      busy_left = 8'(QuietWait - abort_wait_q);
    end
    quiet_left = (busy_left == '0 && !busy) ? 8'd4 - 8'(u_ring.quiet_q) : busy_left + 8'd4;
    reads_left = read_left(2'b11);
    abort_left = ((quiet_left > reads_left) ? quiet_left : reads_left) + 8'd2;

    if (u_ring.head_q == u_ring.tail_q) begin
      remain = '0;
    end else if (u_ring.ent_done_q[head]) begin
      remain = 8'(PopWait) - 8'(pop_wait_q);
    end else if (aborting) begin
      remain = abort_left;
    end else if (u_ring.ent_fence_q[head]) begin
      remain = 8'd2 + AbortMax;
    end else if (u_ring.ent_wait_q[head]) begin
      remain = (8'(Entries) - done_count) * (8'(ResultWait) + 8'd1) - 8'(result_wait_q) + 8'd1 + AbortMax;
    end else if (held_by[older]) begin
      if (!u_ring.slot_done_q[older]) remain = read_left(2'b01 << older) + 8'(JobWait) + 8'd1;
      else if (job_valid) remain = 8'(JobWait) - 8'(job_wait_q) + 8'd1;
      else remain = 8'(JobWait) + 8'd1;
      remain = remain + HeldMax + AbortMax;
    end else begin
      remain = read_left(2'b11) + 8'd1 + 8'(JobWait) + 8'd1 + HeldMax + AbortMax;
    end
  end

  always_comb begin
    if (PROGRESS && rst_ni && !first_q) begin
      assert (issue_wait_q <= IssueWait && beat_wait_q <= BeatWait && job_wait_q <= JobWait);
      assert (result_wait_q <= ResultWait && pop_wait_q <= PopWait && grant_wait_q <= GrantWait);
      assert (u_ring.quiet_q <= 3'd4);
      if (u_ring.head_q != u_ring.tail_q) begin
        if (!u_ring.ent_done_q[u_ring.head_q[SHM_RJOB_W-1:0]] && aborting) assert (abort);
        wait_limit : assert (9'(wait_q) + 9'(remain) < 9'(BOUND));
      end
    end
  end

  // ===========================================================================
  // Completion order
  // ===========================================================================

  // the descriptor index of the next record, in ring order from reset
  logic [15:0] next_q;
  logic [15:0] head_idx;

  assign head_idx = head_record[47:32];

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) next_q <= '0;
    else if (head_pop_i) next_q <= next_q + 16'd1;
  end

  always_comb begin
    if (rst_ni && !first_q) begin
      ring_order : assert (!head_valid || head_idx == next_q);
      ring_read_ahead : assert (16'(cons - next_q) <= 16'(Entries));
      if (PROGRESS) cover (head_pop_i && aborting && next_q == 16'd2);
    end
  end

  // a record taken after a cancel dropped a read that was not yet issued
  logic rolled_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) rolled_q <= 1'b0;
    else if (cancel_i && unsent) rolled_q <= 1'b1;
  end

  always_comb begin
    if (rst_ni && !first_q) cover (head_pop_i && rolled_q && next_q == 16'd1);
  end

  // an aborted descriptor leaves through the completion ring, and a FENCE closes
  always_comb begin
    if (rst_ni && !first_q) begin
      cover (head_pop_i && head_record[71:64] == SHM_ST_ABORTED && next_q == 16'd2);
      if (RING == SHM_RING_MAINT) cover (u_ring.fence_close);
      if (RING != SHM_RING_MAINT) cover (result_valid_i && aborting);
    end
  end

  // ===========================================================================
  // Invariants for the induction step
  // ===========================================================================

  // The tracker holds the descriptors from the next record up to CONS, one
  // entry each in index order, and every prefetch slot that is not being discarded belongs to one of them.
  logic [SHM_RJOB_W:0] used;

  assign used = u_ring.tail_q - u_ring.head_q;

  always_comb begin
    if (rst_ni && !first_q) begin
      done_follows_pops : assert (done_idx == next_q);
      tracker_full : assert (used <= (SHM_RJOB_W + 1)'(Entries));
      cons_after_tracker : assert (cons == 16'(next_q + 16'(used)));
      for (int e = 0; e < Entries; e++) begin
        // a job is held by a unit only while its entry waits for it
        if (pending_q[e]) assert (u_ring.ent_wait_q[e]);
        if (!aborting && u_ring.ent_wait_q[e]) assert (pending_q[e]);
        if (u_ring.ent_wait_q[e]) begin
          assert (u_ring.in_range[e] && !u_ring.ent_done_q[e] && !u_ring.ent_fence_q[e]);
          assert (RING != SHM_RING_MAINT);
        end
        if (RING != SHM_RING_MAINT) assert (!u_ring.ent_fence_q[e]);
        if (PROGRESS && u_ring.in_range[e]) assert (u_ring.ent_fence_prod_q[e] == fence_prod_i);
        // every open entry is being read, held by a unit, a FENCE, or done
        if (u_ring.in_range[e]) begin
          assert (u_ring.ent_done_q[e] || u_ring.ent_wait_q[e] || u_ring.ent_fence_q[e]
              || (u_ring.slot_busy_q[0] && !u_ring.slot_discard_q[0]
                  && u_ring.slot_ptr_q[0][SHM_RJOB_W-1:0] == SHM_RJOB_W'(e))
              || (u_ring.slot_busy_q[1] && !u_ring.slot_discard_q[1]
                  && u_ring.slot_ptr_q[1][SHM_RJOB_W-1:0] == SHM_RJOB_W'(e)));
        end
        if (SHM_RJOB_W'(SHM_RJOB_W'(e) - u_ring.head_q[SHM_RJOB_W-1:0]) < used) begin
          assert (u_ring.ent_idx_q[e]
              == 16'(next_q + 16'(SHM_RJOB_W'(SHM_RJOB_W'(e) - u_ring.head_q[SHM_RJOB_W-1:0]))));
        end
      end
      for (int k = 0; k < 2; k++) begin
        assert (open_q[k] == (u_ring.slot_busy_q[k] && !u_ring.slot_done_q[k]));
        if (open_q[k]) assert (beats_q[k] == u_ring.slot_beat_q[k] && sent_q[k] == u_ring.slot_sent_q[k]);
        if (u_ring.slot_busy_q[k] && u_ring.slot_done_q[k]) assert (u_ring.slot_sent_q[k]);
        if (u_ring.slot_busy_q[k] && !u_ring.slot_discard_q[k]) begin
          assert ((SHM_RJOB_W + 1)'(u_ring.slot_ptr_q[k] - u_ring.head_q) < used);
          assert (!u_ring.ent_done_q[u_ring.slot_ptr_q[k][SHM_RJOB_W-1:0]]);
          assert (!u_ring.ent_wait_q[u_ring.slot_ptr_q[k][SHM_RJOB_W-1:0]]);
          assert (!u_ring.ent_fence_q[u_ring.slot_ptr_q[k][SHM_RJOB_W-1:0]]);
        end
      end

      // the slots fill and empty in turn
      slots_in_turn : assert (
          u_ring.slot_busy_q == 2'b00 && u_ring.slot_wr_q == u_ring.slot_rd_q
          || u_ring.slot_busy_q == 2'b11 && u_ring.slot_wr_q == u_ring.slot_rd_q
          || u_ring.slot_busy_q[u_ring.slot_rd_q] && !u_ring.slot_busy_q[u_ring.slot_wr_q]
             && u_ring.slot_wr_q != u_ring.slot_rd_q);
      // Only the older slot is ever being discarded, and the newest slot that
      // is not holds the last entry of the tracker.
      assert (!(u_ring.slot_busy_q[!u_ring.slot_rd_q] && u_ring.slot_discard_q[!u_ring.slot_rd_q]));
      if (u_ring.slot_busy_q[!u_ring.slot_rd_q]) begin
        assert ((SHM_RJOB_W + 1)'(u_ring.slot_ptr_q[!u_ring.slot_rd_q] + 1'b1) == u_ring.tail_q);
      end else if (u_ring.slot_busy_q[u_ring.slot_rd_q] && !u_ring.slot_discard_q[u_ring.slot_rd_q]) begin
        assert ((SHM_RJOB_W + 1)'(u_ring.slot_ptr_q[u_ring.slot_rd_q] + 1'b1) == u_ring.tail_q);
      end
      // reads are issued and answered in the order of their slots
      if (open_q == 2'b11) assert (older_q == u_ring.slot_rd_q);
      if (open_q == 2'b01) assert (!older_q);
      if (open_q == 2'b10) assert (older_q);
      if (u_ring.slot_busy_q == 2'b11 && u_ring.slot_sent_q[!u_ring.slot_rd_q]) begin
        assert (u_ring.slot_sent_q[u_ring.slot_rd_q]);
      end
      abort_within_aborting : assert (!abort || aborting);
      // the tracker is closed at once when the abort stops waiting
      if (u_ring.flushing) assert (u_ring.slot_busy_q == '0 && (u_ring.in_range & ~u_ring.ent_done_q) == '0);
      if (u_ring.slot_busy_q == 2'b11 && u_ring.slot_discard_q == 2'b00) begin
        slots_in_order : assert ((SHM_RJOB_W + 1)'(u_ring.slot_ptr_q[u_ring.slot_rd_q] + 1'b1)
            == u_ring.slot_ptr_q[!u_ring.slot_rd_q]);
      end
    end
  end

endmodule
