// =============================================================================
// shm_cons_store.sv
// Construction store with lookup and slot fills
// =============================================================================

module shm_cons_store
  import shm_pkg::*;
#(
    parameter shm_cfg_t CFG = SHM_CFG_LARGE
) (
    input  logic                                 clk,
    input  logic                                 rst_ni,
    input  logic                                 look_valid_i,
    output logic                                 look_ready_o,
    input  shm_cons_key_t                        look_key_i,
    input  logic            [    SHM_RING_W-1:0] look_ring_i,
    output logic            [   SHM_ENTRY_W-1:0] look_entry_o,
    input  logic            [               3:0] unref_valid_i,
    input  logic            [3:0][SHM_ENTRY_W-1:0] unref_entry_i,
    input  logic                                 fill_valid_i,
    output logic                                 fill_ready_o,
    input  shm_store_fill_t                      fill_i,
    output logic                                 cons_req_valid_o,
    input  logic                                 cons_req_ready_i,
    output shm_cons_req_t                        cons_req_o,
    input  logic                                 cons_wr_valid_i,
    input  shm_cons_row_t                        cons_wr_i,
    output logic                                 wr_valid_o,
    output shm_cons_wr_t                         wr_o
);

  localparam int unsigned Entries   = CFG.cons_entries;
  localparam int unsigned EntryW    = SHM_ENTRY_W;
  localparam int unsigned PosW      = SHM_ROW_W;
  localparam int unsigned EntryRows = 1 << PosW;
  localparam int unsigned Depth     = Entries * EntryRows;
  localparam int unsigned AddrW     = $clog2(Depth);
  localparam int unsigned DataW     = SHM_ROW_LLRS * 8;
  localparam int unsigned FillDepth = 4;
  localparam int unsigned IlvW      = 4;
  localparam int unsigned Unrefs    = 4;

  // A job holds a reference from dispatch until it starts, and dispatch
  // holds at most llr_buffers jobs, so four bits leave room. Pins count the
  // queued fills, the running one and one whose last rows are still in the
  // output stages.
  localparam int unsigned RefW      = 4;
  localparam int unsigned PinMax    = FillDepth + 2;
  localparam int unsigned PinW      = $clog2(PinMax + 1);

  typedef logic [EntryW-1:0] entry_t;

  // ===========================================================================
  // Entry state
  // ===========================================================================

  shm_cons_key_t [Entries-1:0]                 key_q;
  logic          [Entries-1:0][SHM_RING_W-1:0] ring_q;
  logic          [Entries-1:0]                 valid_q;
  logic          [Entries-1:0]                 built_q;
  logic          [Entries-1:0][      RefW-1:0] refs_q;
  logic          [Entries-1:0][      PinW-1:0] pins_q;
  logic          [Entries-1:0][    EntryW-1:0] age_q;
  logic          [Entries-1:0][      IlvW-1:0] ilv_rows_q;
  logic          [Entries-1:0][      PosW-1:0] last_pos_q;

  // ===========================================================================
  // Lookup
  // ===========================================================================

  // A hit is a compare of the key against the registered keys. An entry
  // stays taken until its construction ends, also with no reference left,
  // because a construction cannot be stopped and would write into it.
  logic [Entries-1:0]              hit;
  logic [Entries-1:0]              free;
  logic [Entries-1:0][Entries-1:0] older;
  logic [Entries-1:0]              victim;
  logic [Entries-1:0]              chosen;
  logic                            look_hit;
  entry_t                          hit_entry;
  entry_t                          victim_entry;
  logic                            take;
  logic                            alloc;

  always_comb begin
    for (int e = 0; e < Entries; e++) begin
      hit[e]  = valid_q[e] && (key_q[e] == look_key_i);
      free[e] = (refs_q[e] == '0) && (pins_q[e] == '0) && (!valid_q[e] || built_q[e]);
    end
  end

  // Bit f of older[e] is set when entry f was used before entry e. The
  // order and the victim come from registered state only, so they settle
  // beside the key compare, and the age update needs no entry number.
  always_comb begin
    for (int e = 0; e < Entries; e++) begin
      for (int f = 0; f < Entries; f++) begin
        older[e][f] = age_q[f] > age_q[e];
      end
    end
  end

  // least recently used free entry, the largest age
  always_comb begin
    for (int e = 0; e < Entries; e++) begin
      victim[e] = free[e] && ((free & older[e]) == '0);
    end
  end

  // The ready leaves the key compare out, because the dispatch decision that
  // waits on it closes a loop through the pool's pick. A job whose key
  // equals an entry's therefore waits while no entry is free.
  assign look_hit     = |hit;
  assign look_ready_o = |free;
  assign chosen       = look_hit ? hit : victim;
  assign take         = look_valid_i && look_ready_o;
  assign alloc        = take && !look_hit;

  // entry numbers, encoded beside the hit so that only the select follows it
  always_comb begin
    hit_entry    = '0;
    victim_entry = '0;
    for (int e = 0; e < Entries; e++) begin
      if (hit[e]) hit_entry |= entry_t'(e);
      if (victim[e]) victim_entry |= entry_t'(e);
    end
  end

  assign look_entry_o = look_hit ? hit_entry : victim_entry;

  // ===========================================================================
  // References, pins and ages
  // ===========================================================================

  logic                         fill_push;
  logic                         fill_done;
  entry_t                       done_entry_q;
  logic [Entries-1:0][RefW-1:0] refs_back;

  // references given back in this cycle, up to one on each port
  always_comb begin
    for (int e = 0; e < Entries; e++) begin
      refs_back[e] = '0;
      for (int u = 0; u < Unrefs; u++) begin
        refs_back[e] += RefW'(unref_valid_i[u] && (unref_entry_i[u] == entry_t'(e)));
      end
    end
  end

  assign fill_push = fill_valid_i && fill_ready_o;
  assign fill_done = wr_valid_o && wr_o.last;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      refs_q <= '0;
      pins_q <= '0;
      for (int e = 0; e < Entries; e++) begin
        age_q[e] <= entry_t'(Entries - 1 - e);
      end
    end else begin
      for (int e = 0; e < Entries; e++) begin
        refs_q[e] <= refs_q[e] + RefW'(take && chosen[e]) - refs_back[e];
        pins_q[e] <= pins_q[e] + PinW'(fill_push && (fill_i.entry == entry_t'(e)))
                   - PinW'(fill_done && (done_entry_q == entry_t'(e)));
        if (take) begin
          if (chosen[e]) begin
            age_q[e] <= '0;
          end else if ((chosen & older[e]) != '0) begin
            age_q[e] <= age_q[e] + 1'b1;
          end
        end
      end
    end
  end

  // ===========================================================================
  // Allocation and construction requests
  // ===========================================================================

  logic   row_in;
  logic   row_end;
  entry_t req_entry;
  logic   req_room;

  assign row_in  = cons_wr_valid_i && !cons_wr_i.encode;
  assign row_end = row_in && cons_wr_i.last;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      built_q <= '0;
    end else begin
      if (row_end) begin
        built_q[cons_wr_i.entry] <= 1'b1;
      end
      if (alloc) begin
        valid_q[look_entry_o] <= 1'b1;
        built_q[look_entry_o] <= 1'b0;
      end
    end
  end

  // keys carry no reset, valid qualifies them
  always_ff @(posedge clk) begin
    if (alloc) begin
      key_q[look_entry_o]  <= look_key_i;
      ring_q[look_entry_o] <= look_ring_i;
    end
  end

  // An entry is queued at most once, because it is not free again before
  // its construction ends, so the queue never fills.
  shm_fifo #(
      .WIDTH(EntryW),
      .DEPTH(Entries)
  ) u_req (
      .clk        (clk),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (alloc),
      .in_ready_o (req_room),
      .in_data_i  (look_entry_o),
      .out_valid_o(cons_req_valid_o),
      .out_ready_i(cons_req_ready_i),
      .out_data_o (req_entry),
      .count_o    (),
      .full_o     (),
      .empty_o    ()
  );

  shm_cons_key_t req_key;

  assign req_key = key_q[req_entry];

  always_comb begin
    cons_req_o         = '0;
    cons_req_o.ring    = ring_q[req_entry];
    cons_req_o.entry   = req_entry;
    cons_req_o.encode  = 1'b0;
    cons_req_o.ilv_en  = 1'b1;
    cons_req_o.k       = SHM_ENC_K_W'(req_key.k);
    cons_req_o.e       = req_key.e;
    cons_req_o.n_log   = req_key.n_log;
    cons_req_o.rm_mode = req_key.rm_mode;
    cons_req_o.a       = req_key.a;
    cons_req_o.a_pad   = req_key.a_pad;
    cons_req_o.crc_dci = req_key.crc_dci;
    cons_req_o.n_pc    = 2'd0;
    cons_req_o.n_pc_wm = 1'b0;
  end

  // ===========================================================================
  // Row writes
  // ===========================================================================

  // Rows are stored by arrival position. The construction sends its
  // interleaver rows, then the parameter row, then the role rows, so the
  // kind and row number of each position follow from the interleaver row
  // count and only the data is stored.
  logic [PosW-1:0] wr_pos_q;
  logic [IlvW-1:0] ilv_count_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_pos_q    <= '0;
      ilv_count_q <= '0;
    end else if (row_end) begin
      wr_pos_q    <= '0;
      ilv_count_q <= '0;
    end else if (row_in) begin
      wr_pos_q    <= wr_pos_q + 1'b1;
      ilv_count_q <= ilv_count_q + IlvW'(cons_wr_i.kind == SHM_CONS_ILV);
    end
  end

  always_ff @(posedge clk) begin
    if (row_end) begin
      ilv_rows_q[cons_wr_i.entry] <= ilv_count_q;
      last_pos_q[cons_wr_i.entry] <= wr_pos_q;
    end
  end

  // ===========================================================================
  // Fill queue and replay
  // ===========================================================================

  shm_store_fill_t                 head;
  logic                            head_valid;
  logic                            start;
  logic                            run_q;
  logic                            run_end;
  entry_t                          run_entry_q;
  logic            [SHM_ENG_W-1:0] run_engine_q;
  logic                            run_slot_q;
  logic            [     PosW-1:0] run_last_q;
  logic            [     IlvW-1:0] run_ilv_q;
  logic            [     PosW-1:0] pos_q;

  shm_fifo #(
      .T    (shm_store_fill_t),
      .DEPTH(FillDepth)
  ) u_fill (
      .clk        (clk),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (fill_valid_i),
      .in_ready_o (fill_ready_o),
      .in_data_i  (fill_i),
      .out_valid_o(head_valid),
      .out_ready_i(start),
      .out_data_o (head),
      .count_o    (),
      .full_o     (),
      .empty_o    ()
  );

  // The next fill starts in the cycle of the last read, so fills of built
  // entries follow each other without a gap.
  assign run_end = run_q && (pos_q == run_last_q);
  assign start   = head_valid && built_q[head.entry] && (!run_q || run_end);

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q <= 1'b0;
    end else if (start) begin
      run_q <= 1'b1;
    end else if (run_end) begin
      run_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      run_entry_q  <= head.entry;
      run_engine_q <= head.engine;
      run_slot_q   <= head.slot;
      run_last_q   <= last_pos_q[head.entry];
      run_ilv_q    <= ilv_rows_q[head.entry];
      pos_q        <= '0;
    end else if (run_q) begin
      pos_q <= pos_q + 1'b1;
    end
  end

  // ===========================================================================
  // Row RAM
  // ===========================================================================

  logic [DataW-1:0] rd_data;

  shm_ram_1r1w #(
      .DEPTH(Depth),
      .WIDTH(DataW)
  ) u_rows (
      .clk      (clk),
      .rst_ni   (rst_ni),
      .wr_en_i  (row_in),
      .wr_addr_i(AddrW'({cons_wr_i.entry, wr_pos_q})),
      .wr_mask_i(1'b1),
      .wr_data_i(cons_wr_i.data),
      .rd_en_i  (run_q),
      .rd_addr_i(AddrW'({run_entry_q, pos_q})),
      .rd_data_o(rd_data)
  );

  // ===========================================================================
  // Output rows
  // ===========================================================================

  logic                           row_valid_q;
  entry_t                         row_entry_q;
  logic           [SHM_ENG_W-1:0] row_engine_q;
  logic                           row_slot_q;
  shm_cons_kind_e                 row_kind_q;
  logic           [     PosW-1:0] row_num_q;
  logic                           row_last_q;
  shm_cons_kind_e                 pos_kind;
  logic           [     PosW-1:0] pos_num;

  always_comb begin
    if (pos_q < PosW'(run_ilv_q)) begin
      pos_kind = SHM_CONS_ILV;
      pos_num  = pos_q;
    end else if (pos_q == PosW'(run_ilv_q)) begin
      pos_kind = SHM_CONS_PARAM;
      pos_num  = '0;
    end else begin
      pos_kind = SHM_CONS_ROLE;
      pos_num  = pos_q - PosW'(run_ilv_q) - 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      row_valid_q <= 1'b0;
      wr_valid_o  <= 1'b0;
    end else begin
      row_valid_q <= run_q;
      wr_valid_o  <= row_valid_q;
    end
  end

  // The rows fan out to both engines, so they leave from flops rather than
  // from the RAM's read port.
  always_ff @(posedge clk) begin
    if (run_q) begin
      row_entry_q  <= run_entry_q;
      row_engine_q <= run_engine_q;
      row_slot_q   <= run_slot_q;
      row_kind_q   <= pos_kind;
      row_num_q    <= pos_num;
      row_last_q   <= run_end;
    end
    if (row_valid_q) begin
      done_entry_q <= row_entry_q;
      wr_o.engine  <= row_engine_q;
      wr_o.slot    <= row_slot_q;
      wr_o.encode  <= 1'b0;
      wr_o.kind    <= row_kind_q;
      wr_o.row     <= row_num_q;
      wr_o.data    <= rd_data;
      wr_o.last    <= row_last_q;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  if (Entries < 1 || Entries > (1 << EntryW)) begin : g_bad_entries
    $fatal(1, "shm_cons_store: cons_entries must be 1 to %0d", 1 << EntryW);
  end

  // Shadow of every stored row, with the key of the construction that
  // wrote it, to check that a fill replays what that construction wrote.
  typedef struct packed {
    shm_cons_kind_e  kind;
    logic [PosW-1:0] row;
    logic            last;
    logic [DataW-1:0] data;
  } shadow_row_t;

  shadow_row_t   shadow_q      [Depth];
  shadow_row_t   shadow_rd_q;
  shadow_row_t   shadow_out_q;
  shm_cons_key_t asked_key_q   [Entries];
  shm_cons_key_t built_key_q   [Entries];
  logic          [Entries-1:0] asked_q;
  logic          [Entries-1:0] param_seen_q;
  shm_cons_key_t req_out_key;

  always_comb begin
    req_out_key         = '0;
    req_out_key.k       = cons_req_o.k[SHM_DEC_K_W-1:0];
    req_out_key.e       = cons_req_o.e;
    req_out_key.n_log   = cons_req_o.n_log;
    req_out_key.rm_mode = cons_req_o.rm_mode;
    req_out_key.a       = cons_req_o.a;
    req_out_key.a_pad   = cons_req_o.a_pad;
    req_out_key.crc_dci = cons_req_o.crc_dci;
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      asked_q      <= '0;
      param_seen_q <= '0;
    end else begin
      if (cons_req_valid_o && cons_req_ready_i) begin
        asked_q[req_entry]      <= 1'b1;
        param_seen_q[req_entry] <= 1'b0;
      end
      if (row_in && cons_wr_i.kind == SHM_CONS_PARAM) begin
        param_seen_q[cons_wr_i.entry] <= 1'b1;
      end
      if (row_end) begin
        asked_q[cons_wr_i.entry] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (cons_req_valid_o && cons_req_ready_i) begin
      asked_key_q[req_entry] <= req_out_key;
    end
    if (row_end) begin
      built_key_q[cons_wr_i.entry] <= asked_key_q[cons_wr_i.entry];
    end
    if (row_in) begin
      shadow_q[AddrW'({cons_wr_i.entry, wr_pos_q})] <= '{
          kind: cons_wr_i.kind,
          row: cons_wr_i.row,
          last: cons_wr_i.last,
          data: cons_wr_i.data
      };
    end
    if (run_q) begin
      shadow_rd_q <= shadow_q[AddrW'({run_entry_q, pos_q})];
    end
    if (row_valid_q) begin
      shadow_out_q <= shadow_rd_q;
    end
  end

  // lookup
  hit_one_entry :
  assert property (@(posedge clk) disable iff (!rst_ni) $onehot0(hit));

  hit_key :
  assert property (@(posedge clk) disable iff (!rst_ni)
      take && look_hit |-> valid_q[look_entry_o] && key_q[look_entry_o] == look_key_i);

  miss_key :
  assert property (@(posedge clk) disable iff (!rst_ni)
      alloc |=> valid_q[$past(look_entry_o)] && key_q[$past(look_entry_o)] == $past(look_key_i));

  alloc_free :
  assert property (@(posedge clk) disable iff (!rst_ni)
      alloc |-> refs_q[look_entry_o] == '0 && pins_q[look_entry_o] == '0);

  request_room :
  assert property (@(posedge clk) disable iff (!rst_ni) alloc |-> req_room);

  request_key :
  assert property (@(posedge clk) disable iff (!rst_ni)
      cons_req_valid_o |-> valid_q[req_entry] && !built_q[req_entry] && !asked_q[req_entry]);

  // rows
  rows_requested :
  assert property (@(posedge clk) disable iff (!rst_ni)
      row_in |-> asked_q[cons_wr_i.entry] && 32'(cons_wr_i.entry) < Entries);

  rows_one_entry :
  assert property (@(posedge clk) disable iff (!rst_ni) $onehot0(asked_q));

  rows_fit :
  assert property (@(posedge clk) disable iff (!rst_ni)
      row_in && wr_pos_q == PosW'(EntryRows - 1) |-> cons_wr_i.last);

  ilv_rows_first :
  assert property (@(posedge clk) disable iff (!rst_ni)
      row_in && cons_wr_i.kind == SHM_CONS_ILV
      |-> !param_seen_q[cons_wr_i.entry] && cons_wr_i.row == wr_pos_q && !cons_wr_i.last
          && ilv_count_q != '1);

  param_row_next :
  assert property (@(posedge clk) disable iff (!rst_ni)
      row_in && cons_wr_i.kind == SHM_CONS_PARAM
      |-> !param_seen_q[cons_wr_i.entry] && wr_pos_q == PosW'(ilv_count_q) && cons_wr_i.row == '0
          && !cons_wr_i.last);

  role_rows_last :
  assert property (@(posedge clk) disable iff (!rst_ni)
      row_in && cons_wr_i.kind == SHM_CONS_ROLE
      |-> param_seen_q[cons_wr_i.entry] && cons_wr_i.row == wr_pos_q - PosW'(ilv_count_q) - 1'b1);

  row_kinds :
  assert property (@(posedge clk) disable iff (!rst_ni)
      row_in |-> cons_wr_i.kind inside {SHM_CONS_ILV, SHM_CONS_PARAM, SHM_CONS_ROLE});

  // fills
  fill_entry_held :
  assert property (@(posedge clk) disable iff (!rst_ni)
      fill_push |-> 32'(fill_i.entry) < Entries
                    && (refs_q[fill_i.entry] != '0 || pins_q[fill_i.entry] != '0
                        || (take && look_entry_o == fill_i.entry)));

  fill_key :
  assert property (@(posedge clk) disable iff (!rst_ni)
      start |-> valid_q[head.entry] && built_key_q[head.entry] == key_q[head.entry]);

  fill_rows :
  assert property (@(posedge clk) disable iff (!rst_ni)
      wr_valid_o |-> wr_o.kind == shadow_out_q.kind && wr_o.row == shadow_out_q.row
                     && wr_o.last == shadow_out_q.last && wr_o.data == shadow_out_q.data);

  fill_target :
  assert property (@(posedge clk) disable iff (!rst_ni)
      wr_valid_o |-> 32'(wr_o.engine) < CFG.num_engines && !wr_o.encode);

  unref_entry :
  assert property (@(posedge clk) disable iff (!rst_ni)
      unref_valid_i != '0 |-> (!unref_valid_i[0] || 32'(unref_entry_i[0]) < Entries)
                              && (!unref_valid_i[1] || 32'(unref_entry_i[1]) < Entries)
                              && (!unref_valid_i[2] || 32'(unref_entry_i[2]) < Entries)
                              && (!unref_valid_i[3] || 32'(unref_entry_i[3]) < Entries));

  for (genvar e = 0; e < Entries; e++) begin : g_entry_checks
    logic [RefW:0] ref_add;
    logic [RefW:0] ref_sub;
    logic [PinW:0] pin_add;
    logic [PinW:0] pin_sub;

    assign ref_add = (RefW + 1)'(take && look_entry_o == entry_t'(e));
    assign ref_sub = (RefW + 1)'(unref_valid_i[0] && unref_entry_i[0] == entry_t'(e))
                   + (RefW + 1)'(unref_valid_i[1] && unref_entry_i[1] == entry_t'(e))
                   + (RefW + 1)'(unref_valid_i[2] && unref_entry_i[2] == entry_t'(e))
                   + (RefW + 1)'(unref_valid_i[3] && unref_entry_i[3] == entry_t'(e));
    assign pin_add = (PinW + 1)'(fill_push && fill_i.entry == entry_t'(e));
    assign pin_sub = (PinW + 1)'(fill_done && done_entry_q == entry_t'(e));

    refs_no_underflow :
    assert property (@(posedge clk) disable iff (!rst_ni) (RefW + 1)'(refs_q[e]) + ref_add >= ref_sub);

    refs_no_overflow :
    assert property (@(posedge clk) disable iff (!rst_ni)
        (RefW + 1)'(refs_q[e]) + ref_add - ref_sub < (RefW + 1)'(1 << RefW));

    pins_no_underflow :
    assert property (@(posedge clk) disable iff (!rst_ni) (PinW + 1)'(pins_q[e]) + pin_add >= pin_sub);

    pins_bound :
    assert property (@(posedge clk) disable iff (!rst_ni) pins_q[e] <= PinW'(PinMax));

    held_entry_kept :
    assert property (@(posedge clk) disable iff (!rst_ni)
        valid_q[e] && (refs_q[e] != '0 || pins_q[e] != '0) |=> valid_q[e] && $stable(key_q[e]));

    building_entry_kept :
    assert property (@(posedge clk) disable iff (!rst_ni)
        valid_q[e] && !built_q[e] |=> valid_q[e] && $stable(key_q[e]));

    unbuilt_not_running :
    assert property (@(posedge clk) disable iff (!rst_ni)
        (run_q && run_entry_q == entry_t'(e)) |-> built_q[e]);
  end

  // ages stay a permutation of 0 to Entries - 1, also where the age field
  // is wider than the entry count needs
  logic ages_distinct;
  logic ages_in_range;

  always_comb begin
    ages_distinct = 1'b1;
    ages_in_range = 1'b1;
    for (int e = 0; e < Entries; e++) begin
      if (32'(age_q[e]) >= Entries) ages_in_range = 1'b0;
      for (int f = e + 1; f < Entries; f++) begin
        if (age_q[e] == age_q[f]) ages_distinct = 1'b0;
      end
    end
  end

  ages_order :
  assert property (@(posedge clk) disable iff (!rst_ni) ages_distinct && ages_in_range);

  victim_one_entry :
  assert property (@(posedge clk) disable iff (!rst_ni) look_ready_o |-> $onehot(victim));
`endif

endmodule
