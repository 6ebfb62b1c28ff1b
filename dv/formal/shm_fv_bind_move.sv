// =============================================================================
// shm_fv_bind_move.sv
// Dispatch slot and move assertions for simulation
// =============================================================================

// The move ports are read in the large build only, and only the tag of a
// job is read.
/* verilator lint_off UNUSEDSIGNAL */
module shm_fv_bind_move
  import shm_pkg::*;
#(
    parameter shm_cfg_t CFG = SHM_CFG_LARGE,
    localparam int unsigned NE = CFG.num_engines
) (
    input logic                                 clk,
    input logic                                 rst_ni,
    input logic                                 launch_valid_o,
    input logic            [ SHM_WIN_W-1:0]     launch_tag_o,
    input logic                                 release_valid_i,
    input logic            [ SHM_WIN_W-1:0]     release_tag_i,
    input logic                                 unhold_valid_o,
    input logic            [ SHM_WIN_W-1:0]     unhold_tag_o,
    input logic                                 job_valid_o      [NE],
    input shm_slot_job_t                        job_o            [NE],
    input shm_eng_status_t                      eng_status_i     [NE],
    input logic                                 rrec_move_valid_o,
    input shm_rrec_move_t                       rrec_move_o,
    input logic                                 eng_move_o       [NE],
    input logic                                 out_valid_q,
    input shm_slot_job_t                        out_q,
    input logic            [ SHM_SLOTS-1:0]     busy_q           [NE],
    input logic            [ SHM_WIN_W-1:0]     slot_tag_q       [NE] [SHM_SLOTS]
);
  /* verilator lint_on UNUSEDSIGNAL */

  localparam int unsigned Tags   = 1 << SHM_WIN_W;
  localparam int unsigned Places = 1 + NE * SHM_SLOTS;
  // shortest predicted rest of a decode that a waiting job leaves behind
  localparam int unsigned MoveMin = 128;

  typedef logic [SHM_WIN_W-1:0] tag_t;

  // ===========================================================================
  // Places of a tag
  // ===========================================================================

  logic [Places-1:0] kept;
  tag_t              kept_tag [Places];

  always_comb begin
    kept[0]     = out_valid_q;
    kept_tag[0] = out_q.job.tag;
    for (int e = 0; e < NE; e++) begin
      for (int s = 0; s < SHM_SLOTS; s++) begin
        kept[1+SHM_SLOTS*e+s]     = busy_q[e][s];
        kept_tag[1+SHM_SLOTS*e+s] = slot_tag_q[e][s];
      end
    end
  end

  // A tag is held from its bind to its release, or to the drop that gives
  // it back after an abort.
  logic [Tags-1:0] held_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
    end else begin
      if (release_valid_i) held_q[release_tag_i] <= 1'b0;
      if (unhold_valid_o) held_q[unhold_tag_o] <= 1'b0;
      if (launch_valid_o) held_q[launch_tag_o] <= 1'b1;
    end
  end

  logic tag_once;
  logic held_kept;

  always_comb begin
    tag_once = 1'b1;
    for (int i = 0; i < Places; i++) begin
      for (int j = i + 1; j < Places; j++) begin
        if (kept[i] && kept[j] && kept_tag[i] == kept_tag[j]) tag_once = 1'b0;
      end
    end
    held_kept = 1'b1;
    for (int t = 0; t < Tags; t++) begin
      int unsigned count;
      count = 0;
      for (int p = 0; p < Places; p++) begin
        if (kept[p] && kept_tag[p] == tag_t'(t)) count++;
      end
      if (count != (held_q[t] ? 1 : 0)) held_kept = 1'b0;
    end
  end

  // ===========================================================================
  // Starts
  // ===========================================================================

  // A start is seen one cycle late in the taken field of the engine status,
  // while the dispatch still holds the slot.
  logic [Tags-1:0] started_q;
  logic [Tags-1:0] left_q;
  logic [Tags-1:0] left_engine_q;
  logic            start_ok;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q     <= '0;
      left_q        <= '0;
      left_engine_q <= '0;
    end else begin
      for (int e = 0; e < NE; e++) begin
        for (int s = 0; s < SHM_SLOTS; s++) begin
          if (eng_status_i[e].taken[s]) started_q[slot_tag_q[e][s]] <= 1'b1;
        end
        if (eng_move_o[e]) begin
          left_q[slot_tag_q[e][eng_status_i[e].wait_slot]]        <= 1'b1;
          left_engine_q[slot_tag_q[e][eng_status_i[e].wait_slot]] <= e[0];
        end
      end
      if (launch_valid_o) begin
        started_q[launch_tag_o] <= 1'b0;
        left_q[launch_tag_o]    <= 1'b0;
      end
    end
  end

  always_comb begin
    start_ok = 1'b1;
    for (int e = 0; e < NE; e++) begin
      for (int s = 0; s < SHM_SLOTS; s++) begin
        if (eng_status_i[e].taken[s]) begin
          if (!busy_q[e][s] || started_q[slot_tag_q[e][s]]) start_ok = 1'b0;
          if (left_q[slot_tag_q[e][s]] && left_engine_q[slot_tag_q[e][s]] == e[0]) start_ok = 1'b0;
        end
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // verilog_format: off
  move_tag_once :
  assert property (@(posedge clk) disable iff (!rst_ni) tag_once);

  move_launched_kept :
  assert property (@(posedge clk) disable iff (!rst_ni) held_kept);

  move_start_once :
  assert property (@(posedge clk) disable iff (!rst_ni) start_ok);

  if (NE > 1) begin : g_move
    logic                 moving;
    logic                 moved_q;
    logic [SHM_ENG_W-1:0] moved_to_q;
    logic                 moved_slot_q;
    tag_t                 moved_tag_q;

    always_comb begin
      moving = 1'b0;
      for (int e = 0; e < NE; e++) begin
        if (eng_move_o[e]) moving = 1'b1;
      end
    end

    always_ff @(posedge clk or negedge rst_ni) begin
      if (!rst_ni) begin
        moved_q      <= 1'b0;
        moved_to_q   <= '0;
        moved_slot_q <= 1'b0;
        moved_tag_q  <= '0;
      end else begin
        moved_q      <= rrec_move_valid_o;
        moved_to_q   <= rrec_move_o.to.engine;
        moved_slot_q <= rrec_move_o.to.slot;
        moved_tag_q  <= slot_tag_q[rrec_move_o.from.engine][rrec_move_o.from.slot];
      end
    end

    move_ports :
    assert property (@(posedge clk) disable iff (!rst_ni)
        rrec_move_valid_o == moving && !(eng_move_o[0] && eng_move_o[1]));

    move_from_decode :
    assert property (@(posedge clk) disable iff (!rst_ni)
        rrec_move_valid_o |-> eng_move_o[rrec_move_o.from.engine]
        && eng_status_i[rrec_move_o.from.engine].active
        && eng_status_i[rrec_move_o.from.engine].movable
        && eng_status_i[rrec_move_o.from.engine].wait_slot == rrec_move_o.from.slot
        && eng_status_i[rrec_move_o.from.engine].remaining > SHM_CYC_W'(MoveMin));

    move_to_idle :
    assert property (@(posedge clk) disable iff (!rst_ni)
        rrec_move_valid_o |-> rrec_move_o.to.engine != rrec_move_o.from.engine
        && !eng_status_i[rrec_move_o.to.engine].active
        && eng_status_i[rrec_move_o.to.engine].slot_free == '1);

    move_lands :
    assert property (@(posedge clk) disable iff (!rst_ni)
        moved_q |-> job_valid_o[moved_to_q] && job_o[moved_to_q].slot == moved_slot_q
        && job_o[moved_to_q].job.tag == moved_tag_q);
  end
  // verilog_format: on

endmodule

bind shm_search_dispatch shm_fv_bind_move #(
    .CFG(CFG)
) u_fv_move_check (
    .clk              (clk),
    .rst_ni           (rst_ni),
    .launch_valid_o   (launch_valid_o),
    .launch_tag_o     (launch_tag_o),
    .release_valid_i  (release_valid_i),
    .release_tag_i    (release_tag_i),
    .unhold_valid_o   (unhold_valid_o),
    .unhold_tag_o     (unhold_tag_o),
    .job_valid_o      (job_valid_o),
    .job_o            (job_o),
    .eng_status_i     (eng_status_i),
    .rrec_move_valid_o(rrec_move_valid_o),
    .rrec_move_o      (rrec_move_o),
    .eng_move_o       (eng_move_o),
    .out_valid_q      (out_valid_q),
    .out_q            (out_q),
    .busy_q           (busy_q),
    .slot_tag_q       (slot_tag_q)
);
