// =============================================================================
// shm_search_pool.sv
// Expanded search jobs waiting for dispatch, largest N first
// =============================================================================

module shm_search_pool
  import shm_pkg::*;
#(
    parameter shm_cfg_t CFG = SHM_CFG_LARGE
) (
    input  logic                         clk,
    input  logic                         rst_ni,
    input  logic                         abort_i,
    output logic                         busy_o,
    input  logic                         in_valid_i,
    output logic                         in_ready_o,
    input  shm_dec_job_t                 in_job_i,
    input  logic                         in_ctx_i,
    input  logic         [SHM_WIN_W-1:0] tail_i,
    input  logic         [          1:0] stop_i,
    input  logic         [          1:0] failed_i,
    input  logic                         stop_valid_i,
    input  logic                         stop_ctx_i,
    input  logic         [SHM_WIN_W-1:0] stop_tag_i,
    output logic                         flush_valid_o,
    output logic         [SHM_WIN_W-1:0] flush_tag_o,
    output logic                         pick_valid_o,
    input  logic                         pick_take_i,
    output shm_dec_job_t                 pick_job_o
);

  localparam int unsigned Depth = CFG.reorder_depth;
  // every window entry can wait here, so the pick spans the whole window
  localparam int unsigned Entries = Depth;
  localparam int unsigned IdxW = $clog2(Entries);

  // ===========================================================================
  // Expansion order
  // ===========================================================================

  // Live window tags counted from the allocation tail rise in expansion
  // order, and they keep that order as the tail moves. The tail is used
  // because it is a port of the window, and the head is not.
  function automatic logic [SHM_WIN_W-1:0] order_of(input logic [SHM_WIN_W-1:0] tag,
                                                    input logic [SHM_WIN_W-1:0] tail);
    logic [SHM_WIN_W:0] diff;
    diff = {1'b0, tag} - {1'b0, tail};
    if (diff[SHM_WIN_W]) begin
      diff = diff + (SHM_WIN_W + 1)'(Depth);
    end
    return diff[SHM_WIN_W-1:0];
  endfunction

  logic [SHM_WIN_W-1:0] stop_tag_q   [2];
  logic                 stop_earlier;

  // the earliest failing job of each set
  assign stop_earlier = order_of(stop_tag_i, tail_i) < order_of(stop_tag_q[stop_ctx_i], tail_i);

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      stop_tag_q[0] <= '0;
      stop_tag_q[1] <= '0;
    end else if (stop_valid_i && (!stop_i[stop_ctx_i] || stop_earlier)) begin
      stop_tag_q[stop_ctx_i] <= stop_tag_i;
    end
  end

  // ===========================================================================
  // Entries
  // ===========================================================================

  logic         [Entries-1:0] valid_q;
  logic         [Entries-1:0] ctx_q;
  logic         [Entries-1:0] older_q      [Entries];
  // a vector, not a memory, because every entry is compared at once
  shm_dec_job_t [Entries-1:0] job_q;

  logic         [Entries-1:0] doomed;
  logic         [Entries-1:0] free_one;
  logic         [   IdxW-1:0] free_idx;
  logic                       in_take;
  logic         [Entries-1:0] flush_one;
  logic         [   IdxW-1:0] flush_idx;

  logic                       pick_valid_q;
  logic         [   IdxW-1:0] pick_idx_q;
  logic                       pick_ok;
  logic                       take;

  // A job after the earliest failing job of its set is never dispatched.
  // Once that job has retired, every job of the set left here is after it.
  always_comb begin
    for (int i = 0; i < Entries; i++) begin
      doomed[i] = valid_q[i] && stop_i[ctx_q[i]] &&
          (failed_i[ctx_q[i]] ||
           (order_of(job_q[i].tag, tail_i) > order_of(stop_tag_q[ctx_q[i]], tail_i)));
    end
  end

  assign free_one  = ~valid_q & (valid_q + 1'b1);
  assign flush_one = doomed & (~doomed + 1'b1);

  always_comb begin
    free_idx  = '0;
    flush_idx = '0;
    for (int i = 0; i < Entries; i++) begin
      if (free_one[i]) begin
        free_idx = IdxW'(i);
      end
      if (flush_one[i]) begin
        flush_idx = IdxW'(i);
      end
    end
  end

  assign in_ready_o    = !abort_i && (valid_q != '1);
  assign in_take       = in_valid_i && in_ready_o;

  assign flush_valid_o = !abort_i && (doomed != '0);
  assign flush_tag_o   = job_q[flush_idx].tag;

  assign pick_ok       = pick_valid_q && valid_q[pick_idx_q] && !doomed[pick_idx_q];
  assign pick_valid_o  = pick_ok && !abort_i;
  assign pick_job_o    = job_q[pick_idx_q];
  assign take          = pick_valid_o && pick_take_i;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      ctx_q   <= '0;
      for (int i = 0; i < Entries; i++) begin
        older_q[i] <= '0;
      end
    end else if (abort_i) begin
      valid_q <= '0;
    end else begin
      if (take) begin
        valid_q[pick_idx_q] <= 1'b0;
      end
      if (flush_valid_o) begin
        valid_q[flush_idx] <= 1'b0;
      end
      // a new entry is younger than every other
      if (in_take) begin
        valid_q[free_idx] <= 1'b1;
        ctx_q[free_idx]   <= in_ctx_i;
        for (int i = 0; i < Entries; i++) begin
          older_q[i][free_idx] <= 1'b1;
        end
        older_q[free_idx] <= '0;
      end
    end
  end

  // job fields carry no reset, the valid bits qualify them
  always_ff @(posedge clk) begin
    if (in_take) begin
      job_q[free_idx] <= in_job_i;
    end
  end

  // ===========================================================================
  // Largest-N pick
  // ===========================================================================

  // The pick is registered. An entry taken in this cycle is left out of the
  // next pick, and an entry written in this cycle joins it one cycle later.
  logic [Entries-1:0] beats    [Entries];
  logic [Entries-1:0] eligible;
  logic [Entries-1:0] best;
  logic [   IdxW-1:0] best_idx;

  always_comb begin
    for (int i = 0; i < Entries; i++) begin
      for (int j = 0; j < Entries; j++) begin
        beats[i][j] = (job_q[i].n_log > job_q[j].n_log)
            || ((job_q[i].n_log == job_q[j].n_log) && older_q[i][j]);
      end
    end
    for (int i = 0; i < Entries; i++) begin
      eligible[i] = valid_q[i] && !doomed[i] && !(take && (pick_idx_q == IdxW'(i)));
    end
    for (int i = 0; i < Entries; i++) begin
      best[i] = eligible[i];
      for (int j = 0; j < Entries; j++) begin
        if (j != i && eligible[j] && !beats[i][j]) begin
          best[i] = 1'b0;
        end
      end
    end
    best_idx = '0;
    for (int i = 0; i < Entries; i++) begin
      if (best[i]) begin
        best_idx = IdxW'(i);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_valid_q <= 1'b0;
      pick_idx_q   <= '0;
    end else if (abort_i) begin
      pick_valid_q <= 1'b0;
    end else begin
      pick_valid_q <= eligible != '0;
      pick_idx_q   <= best_idx;
    end
  end

  assign busy_o = valid_q != '0;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  logic [Entries-1:0] fresh_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      fresh_q <= '0;
    end else begin
      fresh_q <= in_take ? free_one : '0;
    end
  end

  one_best :
  assert property (@(posedge clk) disable iff (!rst_ni) $onehot0(best));

  best_when_eligible :
  assert property (@(posedge clk) disable iff (!rst_ni) (eligible != '0) == (best != '0));

  // every job that waited here before the pick was made loses to it
  for (genvar j = 0; j < Entries; j++) begin : g_pick_check
    pick_largest_oldest :
    assert property (@(posedge clk) disable iff (!rst_ni)
        take && valid_q[j] && !fresh_q[j] && !doomed[j] && (pick_idx_q != IdxW'(j))
        |-> (job_q[pick_idx_q].n_log > job_q[j].n_log)
        || ((job_q[pick_idx_q].n_log == job_q[j].n_log) && older_q[pick_idx_q][j]));
  end

  for (genvar i = 0; i < Entries; i++) begin : g_age_check
    for (genvar j = i + 1; j < Entries; j++) begin : g_pair
      age_antisymmetric :
      assert property (@(posedge clk) disable iff (!rst_ni)
          valid_q[i] && valid_q[j] |-> older_q[i][j] != older_q[j][i]);
    end
  end

  take_of_stopped_set :
  assert property (@(posedge clk) disable iff (!rst_ni)
      take && stop_i[ctx_q[pick_idx_q]] |-> !failed_i[ctx_q[pick_idx_q]]
      && (order_of(
      job_q[pick_idx_q].tag, tail_i
  ) < order_of(
      stop_tag_q[ctx_q[pick_idx_q]], tail_i
  )));

  flush_not_taken :
  assert property (@(posedge clk) disable iff (!rst_ni)
      flush_valid_o && take |-> flush_idx != pick_idx_q);

  quiet_in_abort :
  assert property (@(posedge clk) disable iff (!rst_ni)
      abort_i |-> !in_take && !take && !flush_valid_o);

  search_only :
  assert property (@(posedge clk) disable iff (!rst_ni)
      in_valid_i |-> !in_job_i.pbch && (in_job_i.ring == SHM_RING_W'(SHM_RING_SEARCH)));

  pick_taken_only_offered :
  assert property (@(posedge clk) disable iff (!rst_ni) pick_take_i |-> pick_valid_o);
`endif

endmodule
