// =============================================================================
// shm_regs_ring.sv
// Descriptor ring, prefetch slots and job tracker
// =============================================================================

module shm_regs_ring
  import shm_pkg::*;
#(
    /* verilator lint_off UNUSEDPARAM */
    // kept so that every unit takes the same parameter set
    parameter shm_cfg_t    CFG  = SHM_CFG_LARGE,
    /* verilator lint_on UNUSEDPARAM */
    parameter int unsigned RING = 0
) (
    input  logic                          clk,
    input  logic                          rst_ni,
    // ring registers
    input  logic                          active_i,
    input  logic            [ 25:0]       base_i,
    input  logic            [  3:0]       size_i,
    input  logic            [ 15:0]       prod_i,
    output logic            [ 15:0]       cons_o,
    // descriptor fetch
    output logic                          fetch_valid_o,
    output logic            [ 31:0]       fetch_addr_o,
    output logic                          fetch_slot_o,
    input  logic                          fetch_grant_i,
    input  logic                          beat_valid_i,
    input  logic                          beat_slot_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // the tag was decoded by the fetch arbiter
    input  shm_dma_rd_rsp_t               beat_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // search sets
    output logic                          set_valid_o,
    input  logic                          set_ready_i,
    output shm_set_desc_t                 set_o,
    // results from the search unit
    input  logic                          result_valid_i,
    input  shm_cpl_req_t                  result_i,
    // fence state of rings 0 to 2
    input  logic            [  2:0][15:0] fence_prod_i,
    input  logic            [  2:0][15:0] fence_done_i,
    output logic            [ 15:0]       done_idx_o,
    // completion head
    output logic                          head_valid_o,
    output logic            [127:0]       head_record_o,
    input  logic                          head_pop_i,
    output logic                          desc_err_o,
    output logic                          idle_o
);

  localparam int unsigned Slots = 2;
  localparam int unsigned Entries = SHM_RING_JOBS;
  localparam int unsigned PtrW = SHM_RJOB_W + 1;
  localparam int unsigned Words = (RING == SHM_RING_SEARCH) ? 10 : 2;
  localparam bit IsMaint = (RING == SHM_RING_MAINT);

  // ===========================================================================
  // State
  // ===========================================================================

  logic [       15:0]                  cons_q;
  logic                                fetch_hold_q;
  logic [       31:0]                  fetch_addr_q;
  logic [       15:0]                  done_idx_q;

  logic [  Slots-1:0]                  slot_busy_q;
  logic [  Slots-1:0]                  slot_done_q;
  logic [  Slots-1:0]                  slot_err_q;
  logic [  Slots-1:0]                  slot_discard_q;
  logic [  Slots-1:0][      1:0]       slot_beat_q;
  logic [  Slots-1:0][ PtrW-1:0]       slot_ptr_q;
  logic                                slot_wr_q;
  logic                                slot_rd_q;

  // reserved descriptor fields are stored with the rest and never read
  /* verilator lint_off UNUSEDSIGNAL */
  logic [  Slots-1:0][Words-1:0][31:0] slot_word_q;
  /* verilator lint_on UNUSEDSIGNAL */

  logic [   PtrW-1:0]                  head_q;
  logic [   PtrW-1:0]                  tail_q;
  logic [Entries-1:0]                  ent_done_q;
  logic [Entries-1:0]                  ent_wait_q;
  logic [Entries-1:0]                  ent_fence_q;
  logic [Entries-1:0][     15:0]       ent_idx_q;
  logic [Entries-1:0]                  ent_cookie_valid_q;
  logic [Entries-1:0][     31:0]       ent_cookie_q;
  logic [Entries-1:0][      7:0]       ent_status_q;
  logic [Entries-1:0][     15:0]       ent_count_q;
  logic [Entries-1:0][     15:0]       ent_skipped_q;
  logic [Entries-1:0][      7:0]       ent_fail_q;
  logic [Entries-1:0][      2:0][15:0] ent_fence_prod_q;

  // ===========================================================================
  // Fetch request
  // ===========================================================================

  logic [       15:0]                  index_mask;
  logic [   PtrW-1:0]                  used;
  logic                                err_seen;

  assign index_mask = ~(16'hFFFF << size_i);
  assign used = tail_q - head_q;
  assign err_seen = |(slot_busy_q & slot_err_q & ~slot_discard_q);

  // The address register follows CONS one cycle late, so the ring sits out the
  // cycle after every CONS update.
  assign fetch_valid_o = active_i && (prod_i != cons_q) && (used != PtrW'(Entries))
      && !slot_busy_q[slot_wr_q] && !err_seen && !fetch_hold_q;
  assign fetch_addr_o = fetch_addr_q;
  assign fetch_slot_o = slot_wr_q;
  assign cons_o = cons_q;

  always_ff @(posedge clk) begin
    fetch_addr_q <= {base_i + 26'(cons_q & index_mask), 6'b0};
  end

  // ===========================================================================
  // Descriptor decode at the slot head
  // ===========================================================================

  logic                               head_slot;
  logic        [     Words-1:0][31:0] word;
  logic        [           7:0]       desc_type;
  logic                               slot_ready;
  logic                               proc_discard;
  logic                               proc_err;
  logic                               proc_ok;
  logic                               is_search;
  logic                               is_fence;
  logic                               proc_now;
  logic                               proc_search;
  logic                               slot_pop;
  logic        [SHM_RJOB_W-1:0]       proc_entry;
  shm_status_e                        proc_status;

  assign head_slot    = slot_rd_q;
  assign word         = slot_word_q[head_slot];
  assign desc_type    = word[0][7:0];
  assign proc_entry   = slot_ptr_q[head_slot][SHM_RJOB_W-1:0];
  assign slot_ready   = slot_busy_q[head_slot] & slot_done_q[head_slot];
  assign proc_discard = slot_ready & slot_discard_q[head_slot];
  assign proc_err     = slot_ready & ~slot_discard_q[head_slot] & slot_err_q[head_slot];
  assign proc_ok      = slot_ready & ~slot_discard_q[head_slot] & ~slot_err_q[head_slot];

  if (RING == SHM_RING_SEARCH) begin : g_search
    logic [SHM_DCI_SIZES-1:0] size_used;
    logic [SHM_DCI_SIZES-1:0] size_big;
    logic                     param_ok;

    for (genvar s = 0; s < SHM_DCI_SIZES; s++) begin : g_size
      assign size_used[s] = (word[6][8*s+:8] != 8'd0);
      assign size_big[s]  = (word[6][8*s+:8] > 8'(SHM_A_MAX));
    end

    assign param_ok = (word[3][7:0] != 8'd0) && (word[3][7:0] <= 8'(SHM_CANDS_MAX))
        && (word[2][3:0] == 4'd0) && (word[4][3:0] == 4'd0) && (|size_used) && !(|size_big)
        && (word[7][3:0] != 4'd0);

    assign is_search = (desc_type == SHM_DESC_SEARCH) && param_ok;

    assign set_o.job.ring = SHM_RING_W'(RING);
    assign set_o.job.entry = proc_entry;
    assign set_o.cand_addr = word[2];
    assign set_o.cand_count = word[3][6:0];
    assign set_o.hit_addr = word[4];
    assign set_o.hit_cap = word[5][15:0];
    assign set_o.size_en = size_used;
    assign set_o.size_a = word[6];
    assign set_o.rnti_en = word[7][3:0];
    assign set_o.rnti = {word[9], word[8]};
    assign set_o.list_log = word[3][9:8];
    assign set_o.ee_dis = word[3][12];
    assign set_o.metric_limit = word[3][31:16];
  end else begin : g_no_search
    assign is_search = 1'b0;
    assign set_o     = '0;
  end

  assign is_fence = IsMaint && (desc_type == SHM_DESC_FENCE);
  assign proc_search = proc_ok & is_search;
  assign proc_now = proc_ok & ~is_search & ~is_fence;
  assign set_valid_o = proc_search;
  assign slot_pop = proc_discard | proc_err | (proc_ok & ~is_search) | (proc_search & set_ready_i);

  always_comb begin
    proc_status = SHM_ST_PARAM_ERR;
    if (desc_type == SHM_DESC_NOP) begin
      proc_status = SHM_ST_OK;
    end else if (desc_type == SHM_DESC_PBCH && RING == SHM_RING_PBCH) begin
      proc_status = SHM_ST_UNSUPPORTED;
    end else if (desc_type == SHM_DESC_UCI && RING == SHM_RING_UCI) begin
      proc_status = SHM_ST_UNSUPPORTED;
    end
  end

  // ===========================================================================
  // Prefetch slots
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_busy_q    <= '0;
      slot_done_q    <= '0;
      slot_err_q     <= '0;
      slot_discard_q <= '0;
      slot_beat_q    <= '0;
      slot_ptr_q     <= '0;
      slot_wr_q      <= 1'b0;
      slot_rd_q      <= 1'b0;
    end else begin
      if (fetch_grant_i) begin
        slot_busy_q[slot_wr_q]    <= 1'b1;
        slot_done_q[slot_wr_q]    <= 1'b0;
        slot_err_q[slot_wr_q]     <= 1'b0;
        slot_discard_q[slot_wr_q] <= 1'b0;
        slot_beat_q[slot_wr_q]    <= '0;
        slot_ptr_q[slot_wr_q]     <= tail_q;
        slot_wr_q                 <= ~slot_wr_q;
      end

      if (beat_valid_i) begin
        slot_beat_q[beat_slot_i] <= slot_beat_q[beat_slot_i] + 2'd1;
        if (beat_i.err) begin
          slot_err_q[beat_slot_i] <= 1'b1;
        end
        if (beat_i.last) begin
          slot_done_q[beat_slot_i] <= 1'b1;
        end
      end

      // reads of this ring issued after a failed one are dropped when they return
      if (proc_err && slot_busy_q[~head_slot]) begin
        slot_discard_q[~head_slot] <= 1'b1;
      end

      if (slot_pop) begin
        slot_busy_q[head_slot] <= 1'b0;
        slot_rd_q              <= ~slot_rd_q;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (beat_valid_i) begin
      for (int w = 0; w < Words; w++) begin
        if (slot_beat_q[beat_slot_i] == 2'(w / 4)) begin
          slot_word_q[beat_slot_i][w] <= beat_i.data[32*(w%4)+:32];
        end
      end
    end
  end

  // ===========================================================================
  // Consumer index
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      cons_q       <= '0;
      fetch_hold_q <= 1'b0;
    end else begin
      fetch_hold_q <= fetch_grant_i | proc_err;
      if (proc_err) begin
        cons_q <= ent_idx_q[proc_entry] + 16'd1;
      end else if (fetch_grant_i) begin
        cons_q <= cons_q + 16'd1;
      end
    end
  end

  // ===========================================================================
  // Job tracker
  // ===========================================================================

  logic [SHM_RJOB_W-1:0] head_entry;
  logic [SHM_RJOB_W-1:0] tail_entry;
  logic [SHM_RJOB_W-1:0] result_entry;
  logic                  result_take;
  logic                  fence_met;
  logic                  fence_close;

  assign head_entry   = head_q[SHM_RJOB_W-1:0];
  assign tail_entry   = tail_q[SHM_RJOB_W-1:0];
  assign result_entry = result_i.job.entry;
  assign result_take  = result_valid_i && ent_wait_q[result_entry];

  // A FENCE is met once every ring below it has completed up to the producer
  // index recorded at its fetch. The indices wrap, so the test is signed.
  always_comb begin
    fence_met = 1'b1;
    for (int k = 0; k < 3; k++) begin
      logic [15:0] diff;
      diff = ent_fence_prod_q[head_entry][k] - fence_done_i[k];
      if (diff != 16'd0 && !diff[15]) begin
        fence_met = 1'b0;
      end
    end
  end

  assign fence_close = IsMaint && (head_q != tail_q) && ent_fence_q[head_entry]
      && !ent_done_q[head_entry] && fence_met;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q      <= '0;
      tail_q      <= '0;
      ent_done_q  <= '0;
      ent_wait_q  <= '0;
      ent_fence_q <= '0;
      done_idx_q  <= '0;
    end else begin
      if (fetch_grant_i) begin
        ent_done_q[tail_entry]  <= 1'b0;
        ent_wait_q[tail_entry]  <= 1'b0;
        ent_fence_q[tail_entry] <= 1'b0;
        tail_q                  <= tail_q + PtrW'(1);
      end

      if (proc_now || proc_err) begin
        ent_done_q[proc_entry] <= 1'b1;
      end
      if (proc_ok && is_fence) begin
        ent_fence_q[proc_entry] <= 1'b1;
      end
      if (proc_search && set_ready_i) begin
        ent_wait_q[proc_entry] <= 1'b1;
      end

      // entries allocated after a failed descriptor are freed without completion
      if (proc_err) begin
        tail_q <= slot_ptr_q[head_slot] + PtrW'(1);
      end

      if (result_take) begin
        ent_done_q[result_entry] <= 1'b1;
        ent_wait_q[result_entry] <= 1'b0;
      end

      if (fence_close) begin
        ent_done_q[head_entry] <= 1'b1;
      end

      if (head_pop_i) begin
        head_q     <= head_q + PtrW'(1);
        done_idx_q <= ent_idx_q[head_entry] + 16'd1;
      end
    end
  end

  // entry payload, qualified by the flags above
  always_ff @(posedge clk) begin
    if (fetch_grant_i) begin
      ent_idx_q[tail_entry]        <= cons_q;
      ent_fence_prod_q[tail_entry] <= fence_prod_i;
    end

    if (proc_ok) begin
      ent_cookie_valid_q[proc_entry] <= 1'b1;
      ent_cookie_q[proc_entry]       <= word[1];
      ent_status_q[proc_entry]       <= proc_status;
      ent_count_q[proc_entry]        <= '0;
      ent_skipped_q[proc_entry]      <= '0;
      ent_fail_q[proc_entry]         <= 8'hFF;
    end
    if (proc_err) begin
      ent_cookie_valid_q[proc_entry] <= 1'b0;
      ent_cookie_q[proc_entry]       <= '0;
      ent_status_q[proc_entry]       <= SHM_ST_DESC_ERR;
      ent_count_q[proc_entry]        <= '0;
      ent_skipped_q[proc_entry]      <= '0;
      ent_fail_q[proc_entry]         <= 8'hFF;
    end

    if (result_take) begin
      ent_status_q[result_entry]  <= result_i.status;
      ent_count_q[result_entry]   <= result_i.count;
      ent_skipped_q[result_entry] <= result_i.skipped;
      ent_fail_q[result_entry]    <= result_i.fail_idx;
    end

    if (fence_close) begin
      ent_status_q[head_entry] <= SHM_ST_OK;
    end
  end

  // ===========================================================================
  // Completion head
  // ===========================================================================

  assign head_valid_o = (head_q != tail_q) && ent_done_q[head_entry];
  assign head_record_o = {
    8'h00,
    ent_fail_q[head_entry],
    ent_skipped_q[head_entry],
    ent_count_q[head_entry],
    8'h00,
    ent_status_q[head_entry],
    1'b0,
    ent_cookie_valid_q[head_entry],
    12'h000,
    SHM_RING_W'(RING),
    ent_idx_q[head_entry],
    ent_cookie_valid_q[head_entry] ? ent_cookie_q[head_entry] : 32'h0
  };

  assign done_idx_o = done_idx_q;
  assign desc_err_o = proc_err;
  assign idle_o = (head_q == tail_q) && !(|slot_busy_q);

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  grant_when_valid :
  assert property (@(posedge clk) disable iff (!rst_ni) fetch_grant_i |-> fetch_valid_o);

  beat_to_open_slot :
  assert property (@(posedge clk) disable iff (!rst_ni)
      beat_valid_i |-> slot_busy_q[beat_slot_i] && !slot_done_q[beat_slot_i]);

  four_beats :
  assert property (@(posedge clk) disable iff (!rst_ni)
      beat_valid_i |-> beat_i.last == (slot_beat_q[beat_slot_i] == 2'd3));

  tracker_bound :
  assert property (@(posedge clk) disable iff (!rst_ni) used <= PtrW'(Entries));

  // no late result in this release: nothing closes a job before the search unit
  no_late_result :
  assert property (@(posedge clk) disable iff (!rst_ni) result_valid_i |-> ent_wait_q[result_entry]);

  set_held :
  assert property (@(posedge clk) disable iff (!rst_ni)
      set_valid_o && !set_ready_i |=> set_valid_o && $stable(
      set_o
  ));

  pop_when_done :
  assert property (@(posedge clk) disable iff (!rst_ni) head_pop_i |-> head_valid_o);

  result_ring :
  assert property (@(posedge clk) disable iff (!rst_ni)
      result_valid_i |-> result_i.job.ring == SHM_RING_W'(RING));

  cons_bound :
  assert property (@(posedge clk) disable iff (!rst_ni) 16'(cons_q - done_idx_q) <= 16'(Entries));
`endif

endmodule
