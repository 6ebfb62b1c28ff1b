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
    // abort
    input  logic                          abort_req_i,
    input  logic                          busy_i,
    output logic                          abort_o,
    output logic                          aborting_o,
    output logic                          abort_done_o,
    // descriptor fetch
    output logic                          fetch_valid_o,
    output logic            [ 31:0]       fetch_addr_o,
    output logic                          fetch_slot_o,
    input  logic                          fetch_grant_i,
    input  logic                          cancel_i,
    input  logic                          issued_i,
    input  logic                          issued_slot_i,
    input  logic                          beat_valid_i,
    input  logic                          beat_slot_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // the tag was decoded by the fetch arbiter
    input  shm_dma_rd_rsp_t               beat_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // jobs to the search unit or the encoder
    output logic                          job_valid_o,
    input  logic                          job_ready_i,
    output shm_set_desc_t                 set_o,
    output shm_pbch_desc_t                pbch_o,
    output shm_uci_desc_t                 uci_o,
    // results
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
  localparam int unsigned Words = (RING == SHM_RING_SEARCH) ? 10 :
                                  (RING == SHM_RING_PBCH) ? 7 : (RING == SHM_RING_UCI) ? 6 : 2;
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
  logic [  Slots-1:0]                  slot_late_q;
  logic [  Slots-1:0]                  slot_sent_q;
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

  logic                                aborting_q;
  logic                                was_aborting_q;
  logic                                abort_q;
  logic [        2:0]                  quiet_q;
  logic [       15:0]                  abort_prod_q;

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
  // cycle after every CONS update and every cancel.
  assign fetch_valid_o = active_i && !aborting_q && (prod_i != cons_q)
      && (used != PtrW'(Entries)) && !slot_busy_q[slot_wr_q] && !err_seen && !fetch_hold_q
      && !cancel_i;
  assign fetch_addr_o = fetch_addr_q;
  assign fetch_slot_o = slot_wr_q;
  assign cons_o = cons_q;

  always_ff @(posedge clk) begin
    fetch_addr_q <= {base_i + 26'(cons_q & index_mask), 6'b0};
  end

  // ===========================================================================
  // Cancel
  // ===========================================================================

  // A cancel drops every read of the ring that the DMA has not yet issued.
  // Those are the newest reads, because the DMA issues them in order, so
  // CONS, the tracker tail and the slot pointer step back over them and the
  // descriptors are read again later or completed as never read. A slot
  // already being discarded has no tracker entry.
  logic [Slots-1:0] drop;
  logic [Slots-1:0] drop_open;
  logic [      1:0] drop_entries;

  assign drop         = cancel_i ? (slot_busy_q & ~slot_sent_q) : '0;
  assign drop_open    = drop & ~slot_discard_q;
  assign drop_entries = 2'(drop_open[0]) + 2'(drop_open[1]);

  // ===========================================================================
  // Descriptor decode at the slot head
  // ===========================================================================

  logic                         head_slot;
  logic        [           7:0] desc_type;
  logic                         slot_ready;
  logic                         proc_discard;
  logic                         proc_err;
  logic                         proc_ok;
  logic                         is_job;
  logic                         is_fence;
  logic                         proc_now;
  logic                         proc_job;
  logic                         slot_pop;
  logic        [SHM_RJOB_W-1:0] proc_entry;
  shm_status_e                  proc_status;

  // The slots are frozen during an abort and their descriptors complete ABORTED.
  assign head_slot    = slot_rd_q;
  assign desc_type    = slot_word_q[head_slot][0][7:0];
  assign proc_entry   = slot_ptr_q[head_slot][SHM_RJOB_W-1:0];
  assign slot_ready   = slot_busy_q[head_slot] & slot_done_q[head_slot] & ~aborting_q;
  assign proc_discard = slot_ready & slot_discard_q[head_slot];
  assign proc_err     = slot_ready & ~slot_discard_q[head_slot] & slot_err_q[head_slot];
  assign proc_ok      = slot_ready & ~slot_discard_q[head_slot] & ~slot_err_q[head_slot];

  shm_regs_desc #(
      .RING (RING),
      .WORDS(Words)
  ) u_desc (
      .clk        (clk),
      .rst_ni     (rst_ni),
      .slot_word_i(slot_word_q),
      .head_slot_i(head_slot),
      .entry_i    (proc_entry),
      .job_o      (is_job),
      .status_o   (proc_status),
      .set_o      (set_o),
      .pbch_o     (pbch_o),
      .uci_o      (uci_o)
  );

  assign is_fence = IsMaint && (desc_type == SHM_DESC_FENCE);
  assign proc_job = proc_ok & is_job;
  assign proc_now = proc_ok & ~is_job & ~is_fence;
  assign job_valid_o = proc_job;
  assign slot_pop = proc_discard | proc_err | (proc_ok & ~is_job) | (proc_job & job_ready_i);

  // ===========================================================================
  // Abort
  // ===========================================================================

  logic [Entries-1:0] in_range;
  logic               flushing;
  logic               reads_out;
  logic               flush_start;
  logic               gen_valid;
  logic               abort_done;

  for (genvar e = 0; e < Entries; e++) begin : g_range
    logic [SHM_RJOB_W-1:0] offset;
    assign offset      = SHM_RJOB_W'(e) - head_q[SHM_RJOB_W-1:0];
    assign in_range[e] = ({1'b0, offset} < used);
  end

  // The wait ends once busy_i has been low for four cycles under abort_o and
  // the ring's own descriptor reads are back. The tracker is then closed at
  // once and the never-read descriptors follow one record at a time.
  assign flushing    = aborting_q & ~abort_q;
  assign reads_out   = |(slot_busy_q & ~slot_done_q);
  assign flush_start = abort_q && (quiet_q == 3'd4) && !reads_out;
  assign gen_valid   = flushing && (head_q == tail_q) && (cons_q != abort_prod_q);
  assign abort_done  = flushing && (head_q == tail_q) && (cons_q == abort_prod_q);

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      aborting_q     <= 1'b0;
      was_aborting_q <= 1'b0;
      abort_q        <= 1'b0;
      quiet_q        <= '0;
    end else begin
      was_aborting_q <= aborting_q;
      if (abort_req_i && !aborting_q) begin
        aborting_q <= 1'b1;
        abort_q    <= 1'b1;
        quiet_q    <= '0;
      end else if (abort_q) begin
        if (busy_i) begin
          quiet_q <= '0;
        end else if (quiet_q != 3'd4) begin
          quiet_q <= quiet_q + 3'd1;
        end
      end
      if (flush_start) begin
        abort_q <= 1'b0;
      end
      if (abort_done) begin
        aborting_q <= 1'b0;
      end
    end
  end

  // RING_PROD is sampled once, at the ABORT write
  always_ff @(posedge clk) begin
    if (abort_req_i && !aborting_q) begin
      abort_prod_q <= prod_i;
    end
  end

  assign abort_o      = abort_q;
  assign aborting_o   = aborting_q;
  assign abort_done_o = abort_done;

  // ===========================================================================
  // Prefetch slots
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_busy_q    <= '0;
      slot_done_q    <= '0;
      slot_err_q     <= '0;
      slot_discard_q <= '0;
      slot_late_q    <= '0;
      slot_sent_q    <= '0;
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
        slot_late_q[slot_wr_q]    <= 1'b0;
        slot_sent_q[slot_wr_q]    <= 1'b0;
        slot_beat_q[slot_wr_q]    <= '0;
        slot_ptr_q[slot_wr_q]     <= tail_q;
        slot_wr_q                 <= ~slot_wr_q;
      end

      if (issued_i) begin
        slot_sent_q[issued_slot_i] <= 1'b1;
      end

      // The last beat of a descriptor reaches the ring three cycles after it
      // is taken on the bus, and the ABORT write one cycle after it is
      // accepted. A last beat in the first cycle of the abort was therefore
      // taken before the write was accepted, and the read keeps its cookie.
      if (beat_valid_i) begin
        slot_beat_q[beat_slot_i] <= slot_beat_q[beat_slot_i] + 2'd1;
        if (beat_i.err) begin
          slot_err_q[beat_slot_i] <= 1'b1;
        end
        if (beat_i.last) begin
          slot_done_q[beat_slot_i] <= 1'b1;
          slot_late_q[beat_slot_i] <= aborting_q && was_aborting_q;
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

      for (int k = 0; k < Slots; k++) begin
        if (drop[k]) begin
          slot_busy_q[k] <= 1'b0;
        end
      end
      // one slot dropped moves the write pointer back, two leave it in place
      if (^drop) begin
        slot_wr_q <= ~slot_wr_q;
      end

      // every slot is done by now, and its entry is closed below
      if (flush_start) begin
        slot_busy_q <= '0;
        slot_rd_q   <= slot_wr_q;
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
      fetch_hold_q <= fetch_grant_i | proc_err | cancel_i;
      if (proc_err) begin
        cons_q <= ent_idx_q[proc_entry] + 16'd1;
      end else if (drop_entries != '0) begin
        cons_q <= cons_q - 16'(drop_entries);
      end else if (fetch_grant_i) begin
        cons_q <= cons_q + 16'd1;
      end else if (gen_valid && head_pop_i) begin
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
  logic [   Entries-1:0] flush_close;

  assign head_entry   = head_q[SHM_RJOB_W-1:0];
  assign tail_entry   = tail_q[SHM_RJOB_W-1:0];
  assign result_entry = result_i.job.entry;
  // results of an aborting ring and of closed jobs are dropped
  assign result_take  = result_valid_i && ent_wait_q[result_entry] && !aborting_q;
  assign flush_close  = flush_start ? (in_range & ~ent_done_q) : '0;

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

  assign fence_close = IsMaint && !aborting_q && (head_q != tail_q) && ent_fence_q[head_entry]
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
      if (proc_job && job_ready_i) begin
        ent_wait_q[proc_entry] <= 1'b1;
      end

      // entries allocated after a failed descriptor are freed without completion
      if (proc_err) begin
        tail_q <= slot_ptr_q[head_slot] + PtrW'(1);
      end else if (drop_entries != '0) begin
        tail_q <= tail_q - PtrW'(drop_entries);
      end

      if (result_take) begin
        ent_done_q[result_entry] <= 1'b1;
        ent_wait_q[result_entry] <= 1'b0;
      end

      if (fence_close) begin
        ent_done_q[head_entry] <= 1'b1;
      end

      if (flush_start) begin
        ent_done_q  <= ent_done_q | flush_close;
        ent_wait_q  <= '0;
        ent_fence_q <= '0;
      end

      if (head_pop_i) begin
        if (head_q != tail_q) begin
          head_q     <= head_q + PtrW'(1);
          done_idx_q <= ent_idx_q[head_entry] + 16'd1;
        end else begin
          done_idx_q <= cons_q + 16'd1;
        end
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
      ent_cookie_q[proc_entry]       <= slot_word_q[head_slot][1];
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

    // Entries still in a slot take their cookie from it: a read that finished
    // before the abort keeps it, one that was late or failed has none.
    if (flush_start) begin
      for (int e = 0; e < Entries; e++) begin
        if (flush_close[e]) begin
          ent_status_q[e]  <= SHM_ST_ABORTED;
          ent_count_q[e]   <= '0;
          ent_skipped_q[e] <= '0;
          ent_fail_q[e]    <= 8'hFF;
        end
      end
      for (int k = 0; k < Slots; k++) begin
        if (slot_busy_q[k] && !slot_discard_q[k]) begin
          ent_cookie_valid_q[slot_ptr_q[k][SHM_RJOB_W-1:0]] <= !slot_late_q[k] && !slot_err_q[k];
          ent_cookie_q[slot_ptr_q[k][SHM_RJOB_W-1:0]]       <= slot_word_q[k][1];
        end
      end
    end
  end

  // ===========================================================================
  // Completion head
  // ===========================================================================

  // Descriptors that were never read complete at the head once the tracker is
  // empty, with the consumer index as their descriptor index.
  logic [15:0] head_idx;
  logic [ 7:0] head_status;
  logic        head_cookie_valid;
  logic [31:0] head_cookie;
  logic [15:0] head_count;
  logic [15:0] head_skipped;
  logic [ 7:0] head_fail;

  always_comb begin
    if (head_q == tail_q) begin
      head_idx          = cons_q;
      head_status       = SHM_ST_ABORTED;
      head_cookie_valid = 1'b0;
      head_cookie       = '0;
      head_count        = '0;
      head_skipped      = '0;
      head_fail         = 8'hFF;
    end else begin
      head_idx          = ent_idx_q[head_entry];
      head_status       = ent_status_q[head_entry];
      head_cookie_valid = ent_cookie_valid_q[head_entry];
      head_cookie       = ent_cookie_valid_q[head_entry] ? ent_cookie_q[head_entry] : 32'h0;
      head_count        = ent_count_q[head_entry];
      head_skipped      = ent_skipped_q[head_entry];
      head_fail         = ent_fail_q[head_entry];
    end
  end

  assign head_valid_o = ((head_q != tail_q) && ent_done_q[head_entry]) || gen_valid;
  assign head_record_o = {
    8'h00,
    head_fail,
    head_skipped,
    head_count,
    8'h00,
    head_status,
    1'b0,
    head_cookie_valid,
    12'h000,
    SHM_RING_W'(RING),
    head_idx,
    head_cookie
  };

  assign done_idx_o = done_idx_q;
  assign desc_err_o = proc_err;
  assign idle_o = (head_q == tail_q) && !(|slot_busy_q) && !aborting_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  logic [Entries-1:0] close_proc;
  logic [Entries-1:0] close_result;
  logic [Entries-1:0] close_fence;
  logic [Entries-1:0] close_all;

  assign close_proc   = (proc_now || proc_err) ? Entries'(1) << proc_entry : '0;
  assign close_result = result_take ? Entries'(1) << result_entry : '0;
  assign close_fence  = fence_close ? Entries'(1) << head_entry : '0;
  assign close_all    = close_proc | close_result | close_fence | flush_close;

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

  // every job closes exactly once, from one source, while it is open
  job_closes_once :
  assert property (@(posedge clk) disable iff (!rst_ni)
      (close_all & (ent_done_q | ~in_range)) == '0
      && (close_proc & close_result) == '0 && (close_proc & close_fence) == '0
      && (close_result & close_fence) == '0
      && ((close_proc | close_result | close_fence) & flush_close) == '0);

  issue_of_open_read :
  assert property (@(posedge clk) disable iff (!rst_ni)
      issued_i |-> slot_busy_q[issued_slot_i] && !slot_sent_q[issued_slot_i] && !cancel_i);

  // reads are issued in the order in which the slots were filled
  issue_in_order :
  assert property (@(posedge clk) disable iff (!rst_ni)
      issued_i && issued_slot_i != slot_rd_q |-> slot_sent_q[slot_rd_q] || !slot_busy_q[slot_rd_q]);

  // only the newest reads are dropped
  drop_newest :
  assert property (@(posedge clk) disable iff (!rst_ni)
      drop[slot_rd_q] && slot_busy_q[~slot_rd_q] |-> drop[~slot_rd_q]);

  // no read of the ring is left to be issued after a cancel
  cancel_leaves_no_read :
  assert property (@(posedge clk) disable iff (!rst_ni)
      cancel_i |-> !fetch_grant_i ##1 (slot_busy_q & ~slot_sent_q) == '0);

  aborted_ring_reads_nothing :
  assert property (@(posedge clk) disable iff (!rst_ni) aborting_q |-> !fetch_valid_o && !fetch_grant_i);

  aborted_ring_hands_no_job :
  assert property (@(posedge clk) disable iff (!rst_ni) aborting_q |-> !job_valid_o);

  job_held :
  assert property (@(posedge clk) disable iff (!rst_ni)
      job_valid_o && !job_ready_i |=> (job_valid_o && $stable(
      set_o
  ) && $stable(
      pbch_o
  ) && $stable(
      uci_o
  )) || aborting_q);

  pop_when_done :
  assert property (@(posedge clk) disable iff (!rst_ni) head_pop_i |-> head_valid_o);

  result_ring :
  assert property (@(posedge clk) disable iff (!rst_ni)
      result_valid_i |-> result_i.job.ring == SHM_RING_W'(RING));

  cons_bound :
  assert property (@(posedge clk) disable iff (!rst_ni) 16'(cons_q - done_idx_q) <= 16'(Entries));

  abort_only_while_aborting :
  assert property (@(posedge clk) disable iff (!rst_ni) abort_q |-> aborting_q);

  flush_after_reads :
  assert property (@(posedge clk) disable iff (!rst_ni) flushing |-> slot_busy_q == '0);

  // records leave in ring order, one descriptor index after the other
  completes_in_ring_order :
  assert property (@(posedge clk) disable iff (!rst_ni) head_valid_o |-> head_idx == done_idx_q);

  done_index_steps :
  assert property (@(posedge clk) disable iff (!rst_ni) head_pop_i |=> done_idx_q == $past(
      done_idx_q
  ) + 16'd1);
`endif

endmodule
