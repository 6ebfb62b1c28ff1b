// =============================================================================
// shm_rrec.sv
// LLR prefetch and rate recovery into engine slots
// =============================================================================

module shm_rrec
  import shm_pkg::*;
#(
    parameter shm_cfg_t CFG = SHM_CFG_LARGE
) (
    input  logic                            clk,
    input  logic                            rst_ni,
    input  logic            [SHM_RINGS-1:0] abort_i,
    output logic            [SHM_RINGS-1:0] busy_o,
    input  logic                            req_valid_i,
    output logic                            req_ready_o,
    input  shm_rrec_req_t                   req_i,
    input  logic                            bind_valid_i,
    output logic                            bind_ready_o,
    input  shm_rrec_bind_t                  bind_i,
    input  logic                            move_valid_i,
    input  shm_rrec_move_t                  move_i,
    input  logic            [SHM_SLOTS-1:0] taken_i        [CFG.num_engines],
    output logic                            llr_rd_req_valid_o,
    input  logic                            llr_rd_req_ready_i,
    output shm_dma_rd_req_t                 llr_rd_req_o,
    input  logic                            llr_rd_rsp_valid_i,
    input  shm_dma_rd_rsp_t                 llr_rd_rsp_i,
    output logic                            llr_wr_valid_o,
    output shm_llr_wr_t                     llr_wr_o
);

  localparam int unsigned Lanes = SHM_ROW_LLRS;
  localparam int unsigned RowW = SHM_ROW_W - 1;
  localparam int unsigned Buffers = CFG.llr_buffers;
  localparam int unsigned BufW = $clog2(Buffers);
  localparam int unsigned FlightDepth = 1 << BufW;
  localparam int unsigned NE = CFG.num_engines;
  // With two engines a waiting job can move, so its buffer is held until
  // the job starts.
  localparam bit Hold = NE > 1;

  // Buffers are named by one-hot sets, so that no select can address a
  // buffer past the last one whatever the count.
  typedef logic [Buffers-1:0] buf_set_t;
  typedef logic [Buffers-1:0][Buffers-1:0] age_t;

  typedef struct packed {
    buf_set_t               buffer;
    logic [SHM_N_LOG_W-1:0] n_log;
    shm_rm_mode_e           rm_mode;
    logic [SHM_E_W-1:0]     e;
  } flight_t;

  // row b of the age matrix holds the buffers taken before buffer b
  function automatic buf_set_t first_of(input buf_set_t members, input age_t older);
    buf_set_t first;
    for (int b = 0; b < Buffers; b++) begin
      first[b] = members[b] && ((members & older[b]) == '0);
    end
    return first;
  endfunction

  function automatic buf_set_t lowest_of(input buf_set_t members);
    buf_set_t lowest;
    buf_set_t below;
    below = '0;
    for (int b = 0; b < Buffers; b++) begin
      lowest[b] = members[b] && !(|below);
      below[b]  = members[b];
    end
    return lowest;
  endfunction

  function automatic logic [BufW-1:0] index_of(input buf_set_t one_hot);
    logic [BufW-1:0] index;
    index = '0;
    for (int b = 0; b < Buffers; b++) begin
      if (one_hot[b]) index = index | BufW'(b);
    end
    return index;
  endfunction

  // ===========================================================================
  // Buffer state
  // ===========================================================================

  // A buffer is taken by a prefetch, fetched and filled at once, bound to a
  // slot later and read out only when both are done. Reads, binds and
  // read-outs follow the order in which the buffers were taken. A held
  // buffer has been read out and keeps its LLRs until its job starts, so a
  // move only rebinds it and reads it out again.
  shm_rrec_req_t           job_q         [Buffers];
  shm_rrec_bind_t          slot_q        [Buffers];
  buf_set_t                used_q;
  buf_set_t                pend_q;
  buf_set_t                full_q;
  buf_set_t                err_q;
  buf_set_t                bound_q;
  buf_set_t                drop_q;
  buf_set_t                kill_q;
  buf_set_t                held_q;
  age_t                    older_q;
  buf_set_t                write_buf_q;
  buf_set_t                read_buf_q;
  logic                    offered_q;
  logic                    reading_q;
  logic           [BufW:0] outstanding_q;

  buf_set_t                alloc;
  buf_set_t                aborting;
  buf_set_t                dropping;
  buf_set_t                killing;
  buf_set_t                gone;
  buf_set_t                bindable;
  buf_set_t                bind_sel;
  buf_set_t                pending;
  buf_set_t                fetch_sel;
  buf_set_t                skip;
  buf_set_t                returned;
  buf_set_t                release_buf;
  buf_set_t                read_sel;
  buf_set_t                move_sel;
  buf_set_t                started;
  buf_set_t                release_held;
  buf_set_t                hold_now;
  logic                    accept;
  logic                    accept_live;
  logic                    bind_take;
  logic                    bind_new;
  logic                    fetch_gone;
  logic                    fetch_issue;
  logic                    beat_last;
  logic                    fill_done;
  logic                    fill_err;
  logic                    read_start;
  logic                    read_done;
  flight_t                 flight;
  flight_t                 flight_next;
  logic                    flight_valid;

  always_comb begin
    for (int b = 0; b < Buffers; b++) begin
      aborting[b] = used_q[b] && abort_i[job_q[b].ring];
    end
  end

  // an unbound job of an aborted ring is dropped, a bound one is killed
  assign dropping     = aborting & ~bound_q;
  assign killing      = aborting & bound_q;
  assign gone         = drop_q | kill_q | aborting;

  // prefetch
  assign alloc        = lowest_of(~used_q);
  assign req_ready_o  = !(&used_q);
  assign accept       = req_valid_i && req_ready_o;
  assign accept_live  = accept && !abort_i[req_i.ring];

  // A bind goes to the oldest job that is neither bound nor dropped, with
  // the jobs dropped in this cycle already passed over, and otherwise to the
  // job taken in this cycle.
  assign bindable     = used_q & ~bound_q & ~drop_q & ~aborting;
  assign bind_ready_o = (|bindable) || accept_live;
  assign bind_take    = bind_valid_i && bind_ready_o;
  assign bind_new     = bind_take && !(|bindable);
  assign bind_sel     = first_of(bindable, older_q);

  // LLR read
  assign pending      = used_q & pend_q;
  assign fetch_sel    = first_of(pending, older_q);
  assign fetch_gone   = |(fetch_sel & gone);
  assign fetch_issue  = llr_rd_req_valid_o && llr_rd_req_ready_i;
  assign beat_last    = llr_rd_rsp_valid_i && llr_rd_rsp_i.last;

  // A job aborted before its read was offered is not fetched. A bound one
  // goes to read-out with an error, an unbound one is freed at once.
  assign skip         = pending & gone & ~(offered_q ? fetch_sel : '0);

  // a dropped job is freed once nothing more can land in its buffer
  assign returned     = full_q | (fill_done ? write_buf_q : '0) | skip;
  assign release_buf  = used_q & ~bound_q & (drop_q | dropping) & returned;

  // read-out
  assign read_sel     = first_of(used_q & bound_q & ~held_q, older_q);
  assign read_start   = !reading_q && |(read_sel & full_q);

  // hold until start, or until the ring aborts and the engine drops the slot
  always_comb begin
    for (int b = 0; b < Buffers; b++) begin
      move_sel[b] = move_valid_i && held_q[b] && (slot_q[b] == move_i.from);
      started[b]  = 1'b0;
      for (int e = 0; e < NE; e++) begin
        if (slot_q[b].engine == SHM_ENG_W'(e) && taken_i[e][slot_q[b].slot]) begin
          started[b] = 1'b1;
        end
      end
    end
  end

  assign release_held = held_q & (started | aborting | kill_q);
  assign hold_now     = (Hold && read_done) ? read_buf_q & ~kill_q : '0;

  always_ff @(posedge clk) begin
    for (int b = 0; b < Buffers; b++) begin
      if (accept && alloc[b]) begin
        job_q[b] <= req_i;
      end
      if ((bind_take && bind_sel[b]) || (bind_new && alloc[b])) begin
        slot_q[b] <= bind_i;
      end else if (move_sel[b]) begin
        slot_q[b] <= move_i.to;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      used_q        <= '0;
      pend_q        <= '0;
      full_q        <= '0;
      err_q         <= '0;
      bound_q       <= '0;
      drop_q        <= '0;
      kill_q        <= '0;
      held_q        <= '0;
      older_q       <= '0;
      write_buf_q   <= '0;
      read_buf_q    <= '0;
      offered_q     <= 1'b0;
      reading_q     <= 1'b0;
      outstanding_q <= '0;
    end else begin
      for (int b = 0; b < Buffers; b++) begin
        if (accept && alloc[b]) begin
          used_q[b]  <= 1'b1;
          pend_q[b]  <= 1'b1;
          full_q[b]  <= 1'b0;
          err_q[b]   <= 1'b0;
          bound_q[b] <= bind_new;
          drop_q[b]  <= abort_i[req_i.ring];
          kill_q[b]  <= 1'b0;
          held_q[b]  <= 1'b0;
          older_q[b] <= used_q;
        end else begin
          if (accept) begin
            older_q[b] <= older_q[b] & ~alloc;
          end
          if (bind_take && bind_sel[b]) begin
            bound_q[b] <= 1'b1;
          end
          if (dropping[b]) begin
            drop_q[b] <= 1'b1;
          end
          if (killing[b]) begin
            kill_q[b] <= 1'b1;
          end
          if (fetch_issue && fetch_sel[b]) begin
            pend_q[b] <= 1'b0;
          end
          if (skip[b]) begin
            pend_q[b] <= 1'b0;
            full_q[b] <= 1'b1;
            err_q[b]  <= 1'b1;
          end
          if (fill_done && write_buf_q[b]) begin
            full_q[b] <= 1'b1;
            err_q[b]  <= fill_err;
          end
          if (read_start && read_sel[b]) begin
            full_q[b] <= 1'b0;
          end
          if (hold_now[b]) begin
            held_q[b] <= 1'b1;
          end
          if (move_sel[b]) begin
            held_q[b] <= 1'b0;
            full_q[b] <= 1'b1;
          end
          if ((read_done && read_buf_q[b] && !hold_now[b]) || release_buf[b] || release_held[b]) begin
            used_q[b] <= 1'b0;
            held_q[b] <= 1'b0;
          end
        end
      end

      offered_q     <= llr_rd_req_valid_o && !llr_rd_req_ready_i;
      outstanding_q <= outstanding_q + (BufW + 1)'(fetch_issue) - (BufW + 1)'(beat_last);
      if (llr_rd_rsp_valid_i) begin
        write_buf_q <= flight.buffer;
      end

      if (read_start) begin
        read_buf_q <= read_sel;
        reading_q  <= 1'b1;
      end
      if (read_done) begin
        reading_q <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // LLR fetch
  // ===========================================================================

  // Every beat is taken as it arrives, so the read is issued at once. A
  // read offered before its ring was aborted stays offered until taken,
  // because the DMA requires held requests, and its data is dropped like
  // that of any read already issued.
  shm_rrec_req_t fetch_job;

  always_comb begin
    fetch_job = '0;
    for (int b = 0; b < Buffers; b++) begin
      if (fetch_sel[b]) fetch_job = fetch_job | job_q[b];
    end
  end

  assign llr_rd_req_valid_o = (|pending) && (offered_q || !fetch_gone);
  assign llr_rd_req_o.addr = fetch_job.llr_addr;
  assign llr_rd_req_o.len = SHM_DMA_LEN_W'(fetch_job.e);
  assign llr_rd_req_o.tag = SHM_DMA_TAG_W'(index_of(fetch_sel));

  assign flight_next = '{
          buffer: fetch_sel,
          n_log: fetch_job.n_log,
          rm_mode: fetch_job.rm_mode,
          e: fetch_job.e
      };

  // Reads in flight in issue order, the head names the buffer of the next
  // beat. The depth is rounded up to a power of two so that the FIFO
  // pointers never pass its last entry.
  shm_fifo #(
      .T    (flight_t),
      .DEPTH(FlightDepth)
  ) u_flight (
      .clk        (clk),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (fetch_issue),
      .in_ready_o (),
      .in_data_i  (flight_next),
      .out_valid_o(flight_valid),
      .out_ready_i(beat_last),
      .out_data_o (flight),
      .count_o    (),
      .full_o     (),
      .empty_o    ()
  );

  // ===========================================================================
  // Fill
  // ===========================================================================

  logic                            fill_rd_en;
  logic [ RowW-1:0]                fill_rd_row;
  logic                            fill_wr_en;
  logic [ RowW-1:0]                fill_wr_row;
  logic [Lanes-1:0][SHM_LLR_W-1:0] fill_wr_data;
  logic [Lanes-1:0][SHM_LLR_W-1:0] fill_rd_data;
  logic [Lanes-1:0][SHM_LLR_W-1:0] read_rd_data;
  logic [Lanes-1:0][SHM_LLR_W-1:0] buf_rd_data  [Buffers];

  always_comb begin
    fill_rd_data = '0;
    read_rd_data = '0;
    for (int b = 0; b < Buffers; b++) begin
      if (write_buf_q[b]) fill_rd_data = fill_rd_data | buf_rd_data[b];
      if (read_buf_q[b]) read_rd_data = read_rd_data | buf_rd_data[b];
    end
  end

  shm_rrec_fill #(
      .CFG(CFG)
  ) u_fill (
      .clk         (clk),
      .rst_ni      (rst_ni),
      .n_log_i     (flight.n_log),
      .rm_mode_i   (flight.rm_mode),
      .e_i         (flight.e),
      .beat_valid_i(llr_rd_rsp_valid_i),
      .beat_i      (llr_rd_rsp_i),
      .rd_en_o     (fill_rd_en),
      .rd_row_o    (fill_rd_row),
      .rd_data_i   (fill_rd_data),
      .wr_en_o     (fill_wr_en),
      .wr_row_o    (fill_wr_row),
      .wr_data_o   (fill_wr_data),
      .done_o      (fill_done),
      .err_o       (fill_err)
  );

  // ===========================================================================
  // Read-out
  // ===========================================================================

  logic           [Lanes-1:0]           read_rd_en;
  logic           [Lanes-1:0][RowW-1:0] read_rd_row;
  shm_rrec_req_t                        read_job;
  shm_rrec_bind_t                       read_slot;
  logic                                 read_err;
  logic                                 read_drop;

  always_comb begin
    read_job  = '0;
    read_slot = '0;
    for (int b = 0; b < Buffers; b++) begin
      if (read_sel[b]) begin
        read_job  = read_job | job_q[b];
        read_slot = read_slot | slot_q[b];
      end
    end
  end

  assign read_err  = |(read_sel & err_q);
  assign read_drop = |(read_sel & (kill_q | killing));

  shm_rrec_read #(
      .CFG(CFG)
  ) u_read (
      .clk           (clk),
      .rst_ni        (rst_ni),
      .start_i       (read_start),
      .engine_i      (read_slot.engine),
      .slot_i        (read_slot.slot),
      .n_log_i       (read_job.n_log),
      .rm_mode_i     (read_job.rm_mode),
      .e_i           (read_job.e),
      .err_i         (read_err),
      .drop_i        (read_drop),
      .rd_en_o       (read_rd_en),
      .rd_row_o      (read_rd_row),
      .rd_data_i     (read_rd_data),
      .llr_wr_valid_o(llr_wr_valid_o),
      .llr_wr_o      (llr_wr_o),
      .done_o        (read_done)
  );

  // ===========================================================================
  // Buffers
  // ===========================================================================

  for (genvar b = 0; b < Buffers; b++) begin : g_buffer
    logic                       reading;
    logic [Lanes-1:0]           rd_en;
    logic [Lanes-1:0][RowW-1:0] rd_row;

    // a buffer is read out only once its fill is complete
    assign reading = read_buf_q[b] && reading_q;

    always_comb begin
      for (int k = 0; k < Lanes; k++) begin
        if (reading) begin
          rd_en[k]  = read_rd_en[k];
          rd_row[k] = read_rd_row[k];
        end else begin
          rd_en[k]  = fill_rd_en && flight.buffer[b];
          rd_row[k] = fill_rd_row;
        end
      end
    end

    shm_rrec_buf #(
        .CFG(CFG)
    ) u_buf (
        .clk      (clk),
        .rst_ni   (rst_ni),
        .wr_en_i  (fill_wr_en && write_buf_q[b]),
        .wr_row_i (fill_wr_row),
        .wr_data_i(fill_wr_data),
        .rd_en_i  (rd_en),
        .rd_row_i (rd_row),
        .rd_data_o(buf_rd_data[b])
    );
  end

  // ===========================================================================
  // Ring activity
  // ===========================================================================

  // A buffer shows its ring from the prefetch handshake until it is freed,
  // which covers its LLR read, and the last slot row adds the cycle in which
  // it is on the output.
  logic                  last_out_q;
  logic [SHM_RING_W-1:0] last_ring_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      last_out_q <= 1'b0;
    end else begin
      last_out_q <= read_done;
    end
  end

  always_ff @(posedge clk) begin
    for (int b = 0; b < Buffers; b++) begin
      if (read_done && read_buf_q[b]) begin
        last_ring_q <= job_q[b].ring;
      end
    end
  end

  always_comb begin
    busy_o = '0;
    for (int b = 0; b < Buffers; b++) begin
      if (used_q[b]) begin
        busy_o[job_q[b].ring] = 1'b1;
      end
    end
    if (last_out_q) begin
      busy_o[last_ring_q] = 1'b1;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  if (Buffers < 2) begin : g_bad_buffers
    $fatal(1, "shm_rrec: CFG.llr_buffers must be at least 2");
  end

  logic     selects_one_hot;
  logic     ages_ordered;
  buf_set_t selects         [6];

  // every select names one buffer at most
  always_comb begin
    selects = '{fetch_sel, bind_sel, read_sel, write_buf_q, read_buf_q, flight.buffer};
    selects_one_hot = (!reading_q || read_buf_q != '0) && (!flight_valid || flight.buffer != '0);
    for (int i = 0; i < 6; i++) begin
      if ((i < 5 || flight_valid) && (selects[i] & (selects[i] - 1'b1)) != '0) begin
        selects_one_hot = 1'b0;
      end
    end
  end

  // every pair of taken buffers is ordered one way exactly
  always_comb begin
    ages_ordered = 1'b1;
    for (int b = 0; b < Buffers; b++) begin
      for (int j = 0; j < Buffers; j++) begin
        if (b != j && used_q[b] && used_q[j] && (older_q[b][j] == older_q[j][b])) begin
          ages_ordered = 1'b0;
        end
      end
      if (used_q[b] && older_q[b][b]) ages_ordered = 1'b0;
    end
  end

  // reads issued and not yet filled, to check the freeing of dropped jobs
  buf_set_t in_flight_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      in_flight_q <= '0;
    end else begin
      in_flight_q <= (in_flight_q & ~(fill_done ? write_buf_q : '0))
          | (fetch_issue ? fetch_sel : '0);
    end
  end

  selects_in_range :
  assert property (@(posedge clk) disable iff (!rst_ni) selects_one_hot);

  age_order :
  assert property (@(posedge clk) disable iff (!rst_ni) ages_ordered);

  request_held :
  assert property (@(posedge clk) disable iff (!rst_ni)
      req_valid_i && !req_ready_o |=> req_valid_i && $stable(
      req_i
  ));

  // the search unit binds only a job that rate recovery holds or takes now
  bind_with_job :
  assert property (@(posedge clk) disable iff (!rst_ni) bind_valid_i |-> bind_ready_o);

  bind_of_live_job :
  assert property (@(posedge clk) disable iff (!rst_ni)
      bind_take |-> (bind_new ? !abort_i[req_i.ring] : (bind_sel & (drop_q | aborting)) == '0));

  request_stable :
  assert property (@(posedge clk) disable iff (!rst_ni)
      llr_rd_req_valid_o && !llr_rd_req_ready_i |=> llr_rd_req_valid_o && $stable(
      llr_rd_req_o
  ));

  beats_only_when_fetching :
  assert property (@(posedge clk) disable iff (!rst_ni)
      llr_rd_rsp_valid_i |-> outstanding_q != '0 && flight_valid);

  logic [BufW-1:0] head_index;

  assign head_index = index_of(flight.buffer);

  beat_of_head_buffer :
  assert property (@(posedge clk) disable iff (!rst_ni)
      llr_rd_rsp_valid_i |-> llr_rd_rsp_i.tag == SHM_DMA_TAG_W'(head_index));

  fetches_bounded :
  assert property (@(posedge clk) disable iff (!rst_ni)
      fetch_issue |-> outstanding_q < (BufW + 1)'(Buffers));

  fetch_into_taken_buffer :
  assert property (@(posedge clk) disable iff (!rst_ni)
      fetch_issue |-> (fetch_sel & used_q & ~full_q) != '0);

  no_fill_while_reading :
  assert property (@(posedge clk) disable iff (!rst_ni)
      fill_wr_en && reading_q |-> (read_buf_q & write_buf_q) == '0);

  no_fetch_after_abort :
  assert property (@(posedge clk) disable iff (!rst_ni)
      llr_rd_req_valid_o && !offered_q |-> !fetch_gone);

  // a dropped buffer writes nothing and is freed only once its read is back
  dropped_not_read :
  assert property (@(posedge clk) disable iff (!rst_ni)
      read_start |-> (read_sel & (drop_q | ~bound_q)) == '0);

  freed_after_read :
  assert property (@(posedge clk) disable iff (!rst_ni)
      (release_buf & in_flight_q & ~(fill_done ? write_buf_q : '0)) == '0);

  // a move and a start each find the one held buffer of their slot
  move_of_held :
  assert property (@(posedge clk) disable iff (!rst_ni) move_valid_i |-> $onehot(move_sel));

  if (!Hold) begin : g_no_move_check
    no_move_with_one_engine :
    assert property (@(posedge clk) disable iff (!rst_ni) !move_valid_i);
  end

  for (genvar e = 0; e < NE; e++) begin : g_taken_check
    for (genvar s = 0; s < SHM_SLOTS; s++) begin : g_slot
      buf_set_t of_slot;

      always_comb begin
        for (int b = 0; b < Buffers; b++) begin
          of_slot[b] = held_q[b] && slot_q[b].engine == SHM_ENG_W'(e) && slot_q[b].slot == 1'(s);
        end
      end

      one_held_per_slot :
      assert property (@(posedge clk) disable iff (!rst_ni) $onehot0(of_slot));

      start_of_held :
      assert property (@(posedge clk) disable iff (!rst_ni) taken_i[e][s] |-> !Hold || $onehot(
          of_slot
      ));
    end
  end

  held_is_bound :
  assert property (@(posedge clk) disable iff (!rst_ni) (held_q & ~(used_q & bound_q)) == '0);

  request_fields :
  assert property (@(posedge clk) disable iff (!rst_ni)
      accept |-> req_i.e != '0 && req_i.n_log >= 4'd5 && req_i.n_log <= 4'(CFG.dec_n_log_max));
`endif

endmodule
