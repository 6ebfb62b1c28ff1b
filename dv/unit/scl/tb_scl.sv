// =============================================================================
// tb_scl.sv
// Decode engine against the model
// =============================================================================

module tb_scl;
  import shm_pkg::*;

  // The checkers are testbench processes that update their bookkeeping at
  // once, so they use blocking assignments on the clock.
  /* verilator lint_off BLKSEQ */

  parameter int BUILD = 0;

  localparam shm_cfg_t CFG         = (BUILD == 0) ? SHM_CFG_LARGE : SHM_CFG_SMALL;
  localparam int       TARGET_FAST = (BUILD == 0) ? 900 : 1100;
  localparam int       TARGET_BIT  = (BUILD == 0) ? 1800 : 2200;
  localparam int       JOB_TIMEOUT = 40_000;
  localparam int       RANDOM_JOBS = 160;  // +jobs=N overrides
  localparam int       NOISE_JOBS  = 40;

  // frame kinds of the DPI side
  localparam int KIND_DCI       = 0;
  localparam int KIND_NOISE     = 1;
  localparam int KIND_ALL_PLUS  = 2;
  localparam int KIND_ALL_MINUS = 3;
  localparam int KIND_CLEAN     = 4;
  localparam int KIND_CRC_WRONG = 5;
  localparam int KIND_CASE      = 6;
  localparam int KIND_ZERO      = 7;
  localparam int KIND_CLEAN_MAX = 8;

  // frame searches of the DPI side
  localparam int GOAL_FORK      = 1;
  localparam int GOAL_SPC_ODD   = 2;
  localparam int GOAL_TIES      = 3;
  localparam int GOAL_ZERO      = 4;
  localparam int GOAL_EE_LAST   = 5;
  localparam int GOAL_FAIL_NODE = 6;
  localparam int GOAL_HIT       = 7;
  localparam int SEARCH_TRIES   = 400;

  localparam int NODE_R0  = 1;
  localparam int NODE_REP = 2;
  localparam int NODE_R1  = 3;
  localparam int NODE_SPC = 4;

  localparam string RANK_CASES = "dv/tests/cases/scl_rank_cases.txt";
  localparam int    RANK_COUNT = 3;
  localparam string PBCH_CASES = "dv/tests/cases/scl_pbch_cases.txt";
  localparam int    PBCH_COUNT = 6;
  localparam int    KILL_CYCLES = 8;  // abort to slot free while decoding

  // metric limits of the early-exit sweep: none, small, large and the largest
  localparam int EE_LIMITS[4] = '{0, 40, 600, 65535};

  // ===========================================================================
  // Model
  // ===========================================================================

  import "DPI-C" function int scl_job_create(input int a, input int e, input int list_log,
                                             input int rnti_en, input int rnti01, input int rnti23,
                                             input int ee_dis, input int metric_limit, input int kind,
                                             input int snr_centi_db, input int seed, input int tx_idx,
                                             input int fast_dis);
  import "DPI-C" function int scl_job_search(input int a, input int e, input int list_log, input int rnti_en,
                                             input int rnti01, input int rnti23, input int ee_dis,
                                             input int metric_limit, input int kind, input int snr_centi_db,
                                             input int seed, input int tx_idx, input int fast_dis, input int goal,
                                             input int tries);
  import "DPI-C" function int scl_job_from_case(input string path, input int index, input int ee_dis,
                                                input int metric_limit, input int fast_dis);
  import "DPI-C" function void scl_job_release(input int id);
  import "DPI-C" function int scl_a(input int id);
  import "DPI-C" function int scl_e(input int id);
  import "DPI-C" function int scl_list(input int id);
  import "DPI-C" function int scl_rnti(input int id, input int t);
  import "DPI-C" function int scl_n_log(input int id);
  import "DPI-C" function int scl_mode(input int id);
  import "DPI-C" function int scl_k(input int id);
  import "DPI-C" function int scl_crc_init(input int id);
  import "DPI-C" function int scl_role(input int id, input int i);
  import "DPI-C" function int scl_pi(input int id, input int k);
  import "DPI-C" function int scl_llr(input int id, input int i);
  import "DPI-C" function int scl_exp_hit(input int id);
  import "DPI-C" function int scl_exp_early(input int id);
  import "DPI-C" function int scl_exp_rnti_idx(input int id);
  import "DPI-C" function int scl_exp_metric(input int id);
  import "DPI-C" function int scl_exp_payload(input int id, input int i);
  import "DPI-C" function int scl_exp_correct(input int id);
  import "DPI-C" function int scl_alt_hit(input int id);
  import "DPI-C" function int scl_alt_metric(input int id);
  import "DPI-C" function int scl_alt_payload(input int id, input int i);
  import "DPI-C" function int scl_alt_correct(input int id);
  import "DPI-C" function int scl_pbch_create(input int cell_id, input int lmax64, input int list_log,
                                              input int ee_dis, input int metric_limit, input int snr_centi_db,
                                              input int seed, input int fast_dis);
  import "DPI-C" function int scl_pbch_from_case(input string path, input int index, input int list_log,
                                                 input int fast_dis);
  import "DPI-C" function int scl_cell_id(input int id);
  import "DPI-C" function int scl_lmax64(input int id);
  import "DPI-C" function int scl_tx_payload(input int id, input int i);
  import "DPI-C" function int scl_trace_count(input int id);
  import "DPI-C" function int scl_trace_bit(input int id, input int k);
  import "DPI-C" function int scl_trace_width(input int id, input int k);
  import "DPI-C" function int scl_trace_parent(input int id, input int k, input int r);
  import "DPI-C" function int scl_trace_value(input int id, input int k, input int r);
  import "DPI-C" function int scl_sc_decision(input int id, input int i);
  import "DPI-C" function int scl_job_clone(input int id, input int ee_dis, input int metric_limit,
                                            input int fast_dis);
  import "DPI-C" function int scl_trace_smallest(input int id, input int k);
  import "DPI-C" function int scl_trace_all_failed(input int id, input int k);
  import "DPI-C" function int scl_limit_at(input int id, input int i);
  import "DPI-C" function int scl_exp_stop_bit(input int id);
  import "DPI-C" function int scl_fast_dis(input int id);
  import "DPI-C" function int scl_row_node(input int id, input int row, input int j);
  import "DPI-C" function int scl_node_row_errors(input int id);
  import "DPI-C" function int scl_walk_count(input int id, input int node_type, input int stage);
  import "DPI-C" function int scl_exp_nodes(input int id, input int node_type);
  import "DPI-C" function int scl_trace_last(input int id, input int k);
  import "DPI-C" function int scl_trace_more(input int id, input int k);
  import "DPI-C" function int scl_fork_nodes(input int id);
  import "DPI-C" function int scl_moved_flips(input int id);
  import "DPI-C" function int scl_parity_node(input int a, input int e, input int list_log, input int r,
                                              output int stage);
  import "DPI-C" function int scl_last_parity(input int a, input int e);

  // ===========================================================================
  // DUT
  // ===========================================================================

  logic            clk;
  logic            rst_ni;
  logic            job_valid;
  logic            job_ready;
  shm_slot_job_t   job;
  logic            cons_valid;
  shm_cons_wr_t    cons;
  logic            llr_valid;
  shm_llr_wr_t     llr;
  logic            res_valid;
  logic            res_ready;
  shm_dec_result_t res;
  // the slot flags and counter strobes of the status are checked here
  /* verilator lint_off UNUSEDSIGNAL */
  shm_eng_status_t status;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                 move_valid;
  logic [SHM_RINGS-1:0] abort;
  logic [SHM_RINGS-1:0] busy;

  shm_scl #(
      .CFG   (CFG),
      .ENGINE(0)
  ) u_dut (
      .clk         (clk),
      .rst_ni      (rst_ni),
      .job_valid_i (job_valid),
      .job_ready_o (job_ready),
      .job_i       (job),
      .cons_valid_i(cons_valid),
      .cons_i      (cons),
      .llr_valid_i (llr_valid),
      .llr_i       (llr),
      .res_valid_o (res_valid),
      .res_ready_i (res_ready),
      .res_o       (res),
      .status_o    (status),
      .move_valid_i(move_valid),
      .abort_i     (abort),
      .busy_o      (busy)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ===========================================================================
  // Bookkeeping
  // ===========================================================================

  typedef struct {
    int     id;
    int     a;
    int     e;
    int     list_log;
    bit     llr_err;
    int     kind;
    bit     ee_dis;
    bit     fast_dis;
    int     ring;
    bit     pbch;
    bit     py3gpp;
    int     pair;
    longint start;
    string  name;
  } flight_t;

  flight_t in_flight[int];  // by tag
  int      last_tag;
  int      last_slot;
  int      forced_ring = -1;
  bit      next_py3gpp;
  // the cycle counter starts from zero before the first edge
  /* verilator lint_off PROCASSINIT */
  longint  cycle = 0;
  /* verilator lint_on PROCASSINIT */
  longint  last_progress;
  int      errors;
  int      spec_only;
  int      rank_cases;
  int      wrong_sign_jobs;
  int      wrong_sign_found;
  int      wrong_sign_found_alt;
  int      jobs_sent;
  int      jobs_done;
  int      next_tag;
  int      noise_hits;
  int      noise_jobs_done;
  int      hits_total;
  int      target_cycles[2];  // by FAST_DIS
  int      target_tb_cycles[2];
  int      target_k64_cycles;
  int      target_pbch_cycles;
  int      mix_count[2][10][4];
  bit      bitwise_rule;  // FAST_DIS of the jobs made next
  int      node_cover[4][5][5];  // by list size code, node type and stage
  int      node_count_errors;
  int      fork_nodes[4];
  int      moved_flips[4];
  int      split_sorts;
  int      midnode_aborts;
  int      random_jobs;
  int      trace_pos[int];  // by tag, sorts compared so far
  int      trace_sorts;
  int      trace_errors;
  int      sc_bits;
  int      pbch_hits;
  int      pbch_jobs;
  int      held_done;
  bit      hold_ready_low;
  int      aborted_taken;
  int      aborted_wait;
  bit      offer_open;
  shm_dec_result_t offer_last;
  bit      killed_tags[int];
  int      killed_ring[int];  // by tag, ring of an aborted job
  int      next_pair = -1;
  int      last_bit[int];  // by tag, bit index of the last sort
  bit      over_seen[int];  // by tag, a sort above the limit
  shm_dec_result_t pair_first[int];
  int      ee_pairs;
  int      ee_pair_errors;
  int      ee_early;
  int      ee_early_over;
  int      ee_over_dis;
  int      ee_over_sorts;
  int      ee_stop_checked;

  // +stop_at_fail ends the run at the first error. The counters are read
  // from the first edge on, after the sequence has cleared them.
  initial begin
    if ($test$plusargs("stop_at_fail")) begin
      @(posedge clk);
      wait (errors != 0 || trace_errors != 0 || node_count_errors != 0);
      $display("FAIL stopped at the first error, %0d of %0d jobs done", jobs_done, jobs_sent);
      $fatal(1, "FAIL tb_scl");
    end
  end

  always_ff @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle - last_progress > longint'(JOB_TIMEOUT)) begin
      $display("FAIL watchdog, no result for %0d cycles, %0d of %0d jobs done", JOB_TIMEOUT, jobs_done,
               jobs_sent);
      $fatal(1, "FAIL tb_scl watchdog");
    end
  end

  // ===========================================================================
  // Start and move
  // ===========================================================================

  // Slot contents as the testbench sees them: the job accepted into each
  // slot, whether it still waits there (neither taken, moved nor freed) and
  // whether both of its fills are complete.
  int      slot_tag[SHM_SLOTS];
  int      slot_ring[SHM_SLOTS];
  bit      slot_waits[SHM_SLOTS];
  bit      cons_done[SHM_SLOTS];
  bit      llr_done[SHM_SLOTS];
  bit      slot_llr_err[SHM_SLOTS];
  int      active_slot;
  bit      started_tags[int];
  bit      move_q;
  int      move_slot_q;
  bit      movable_q;
  int      starts;
  int      llr_err_starts;
  int      moves;
  int      random_moves;
  int      movable_cycles;
  int      loading_beside;
  int      kill_beside;
  int      stop_beside;
  int      busy_cycles[int];  // by tag, cycles with the job in decode

  // Whether a decode went on is known one cycle later, so the movable flag
  // and the start after a decode's end are checked a cycle behind.
  bit      active_q;
  bit      stopped_q;
  bit      movable_base_q;
  bit      movable_seen_q;
  bit      take_expected_q;
  bit      pop_q;
  int      held;  // results in the result buffer
  int      end_starts;
  int      end_waits;

  function automatic void clear_status();
    for (int s = 0; s < SHM_SLOTS; s++) begin
      slot_waits[s] = 1'b0;
      cons_done[s]  = 1'b0;
      llr_done[s]   = 1'b0;
    end
    active_slot     = 0;
    move_q          = 1'b0;
    movable_q       = 1'b0;
    active_q        = 1'b0;
    stopped_q       = 1'b0;
    movable_base_q  = 1'b0;
    movable_seen_q  = 1'b0;
    take_expected_q = 1'b0;
    pop_q           = 1'b0;
    held            = 0;
  endfunction

  // Called on each clock edge ahead of the result check, so that the start
  // of a job whose LLR fetch failed is seen before its result.
  task automatic note_status();
    int wait_slot;
    bit loaded;
    bit expected;
    bit ended;
    bit llr_err_taken;
    int tag;

    // A decode ends in the last cycle in which it is active. The job beside
    // it could not move then, and it is taken in the next cycle when it is
    // loaded, its ring is not aborting, its LLR read did not fail and the
    // result buffer keeps room for one more beside the ending result. After
    // a stop the engine may take the job then or a cycle later.
    ended = active_q && !status.active;
    if (movable_seen_q != (movable_base_q && status.active)) begin
      errors++;
      $display("  %0d: movable %0d in the cycle before, expected %0d", cycle, movable_seen_q,
               movable_base_q && status.active);
    end
    movable_cycles += int'(movable_base_q && status.active);
    if (ended && !stopped_q && (status.taken != '0) != take_expected_q) begin
      errors++;
      $display("  %0d: taken %b after the end of a decode, a start expected %0d", cycle, status.taken,
               take_expected_q);
    end
    if (ended && !stopped_q && take_expected_q) end_starts++;
    if (ended && !stopped_q && !take_expected_q && slot_waits[1-active_slot]) end_waits++;

    // results held, from the pushes and the handshakes of the cycle before
    llr_err_taken = 1'b0;
    for (int s = 0; s < SHM_SLOTS; s++) begin
      if (status.taken[s] && slot_waits[s] && slot_llr_err[s]) llr_err_taken = 1'b1;
    end
    held = held + int'(ended && !stopped_q) + int'(llr_err_taken) - int'(pop_q);
    if (held > 2 || held < 0 || res_valid != (held != 0)) begin
      errors++;
      $display("  %0d: %0d results counted in the buffer, offered %0d", cycle, held, res_valid);
    end

    // the job the engine took last cycle, one slot at most
    if (!$onehot0(status.taken)) begin
      errors++;
      $display("  %0d: taken %b names both slots", cycle, status.taken);
    end
    for (int s = 0; s < SHM_SLOTS; s++) begin
      if (status.taken[s]) begin
        if (!slot_waits[s]) begin
          errors++;
          $display("  %0d: slot %0d taken with no job waiting in it", cycle, s);
        end else begin
          started_tags[slot_tag[s]] = 1'b1;
          starts++;
          if (in_flight.exists(slot_tag[s]) && in_flight[slot_tag[s]].llr_err) llr_err_starts++;
        end
        slot_waits[s] = 1'b0;
        active_slot   = s;
      end
    end
    if (movable_q && status.taken != '0) begin
      errors++;
      $display("  %0d: a job started in the cycle in which a waiting job could move", cycle);
    end

    // moved follows a move by one cycle, and the slot is free by then
    if (status.moved != move_q) begin
      errors++;
      $display("  %0d: moved %0d, a move in the cycle before %0d", cycle, status.moved, move_q);
    end
    if (move_q && !status.slot_free[move_slot_q]) begin
      errors++;
      $display("  %0d: slot %0d still taken in the cycle after its job moved", cycle, move_slot_q);
    end
    for (int s = 0; s < SHM_SLOTS; s++) begin
      if (status.slot_free[s]) slot_waits[s] = 1'b0;
    end

    // a predicted rest is held only while a job decodes
    if (!status.active && status.remaining != '0) begin
      errors++;
      $display("  %0d: remaining %0d with no decode running", cycle, status.remaining);
    end

    // A job can move while the engine decodes a job that is neither
    // stopping nor in its last cycle, and waits loaded in the other slot
    // with its ring not aborting.
    wait_slot = 1 - active_slot;
    loaded    = slot_waits[wait_slot] && cons_done[wait_slot] && llr_done[wait_slot];
    expected  = status.active && !abort[slot_ring[active_slot]] && loaded && !abort[slot_ring[wait_slot]];
    if ((status.movable && !expected) || (status.movable && status.wait_slot != 1'(wait_slot))) begin
      errors++;
      $display("  %0d: movable %0d wait slot %0d, expected %0d wait slot %0d", cycle, status.movable,
               status.wait_slot, expected, wait_slot);
    end
    if (status.active && slot_waits[wait_slot] && !(cons_done[wait_slot] && llr_done[wait_slot]))
      loading_beside++;
    if (status.active && loaded && abort[slot_ring[wait_slot]]) kill_beside++;
    if (status.active && loaded && abort[slot_ring[active_slot]]) stop_beside++;
    if (status.active) begin
      tag = slot_tag[active_slot];
      busy_cycles[tag] = busy_cycles.exists(tag) ? busy_cycles[tag] + 1 : 1;
    end
    movable_q       = status.movable;
    movable_base_q  = expected;
    movable_seen_q  = status.movable;
    active_q        = status.active;
    stopped_q       = abort[slot_ring[active_slot]];
    pop_q           = res_valid && res_ready;
    take_expected_q = loaded && !abort[slot_ring[wait_slot]] && !slot_llr_err[wait_slot]
                      && held - int'(pop_q) == 0;

    // the job that moved leaves the testbench, it never returns here
    move_q = move_valid;
    if (move_valid) begin
      move_slot_q             = int'(status.wait_slot);
      tag                     = slot_tag[move_slot_q];
      slot_waits[move_slot_q] = 1'b0;
      moves++;
      if (in_flight.exists(tag)) begin
        scl_job_release(in_flight[tag].id);
        in_flight.delete(tag);
      end
    end

    // slot contents from the next cycle
    if (job_valid && job_ready) begin
      tag                  = int'(job.job.tag);
      slot_tag[job.slot]   = tag;
      slot_ring[job.slot]  = int'(job.job.ring);
      slot_waits[job.slot] = 1'b1;
      cons_done[job.slot]  = 1'b0;
      llr_done[job.slot]   = 1'b0;
      slot_llr_err[job.slot] = 1'b0;
      started_tags.delete(tag);
      busy_cycles.delete(tag);
    end
    if (cons_valid && cons.last) cons_done[cons.slot] = 1'b1;
    if (llr_valid && llr.last) begin
      llr_done[llr.slot]     = 1'b1;
      slot_llr_err[llr.slot] = llr.err;
    end
  endtask

  // ===========================================================================
  // Result check
  // ===========================================================================

  function automatic shm_dec_status_e expected_status(input flight_t f);
    if (f.llr_err) return SHM_DEC_LLR_ERR;
    return (scl_exp_hit(f.id) != 0) ? SHM_DEC_HIT : SHM_DEC_MISS;
  endfunction

  function automatic bit payload_equal(input int id, input int a, input logic [SHM_A_MAX-1:0] payload,
                                       input bit alt);
    for (int i = 0; i < a; i++) begin
      int bit_expected = alt ? scl_alt_payload(id, i) : scl_exp_payload(id, i);
      if (int'(payload[i]) != bit_expected) return 1'b0;
    end
    return 1'b1;
  endfunction

  // The model's node counts against the walk of the specification, for a
  // decode that ran to its end, and the nodes reached by list size.
  function automatic void note_nodes(input flight_t f);
    int walk_total;
    if (f.fast_dis) begin
      for (int t = NODE_R0; t <= NODE_SPC; t++) begin
        if (scl_exp_nodes(f.id, t) != 0) begin
          node_count_errors++;
          $display("  %s: the model decodes %0d nodes of type %0d whole under FAST_DIS", f.name,
                   scl_exp_nodes(f.id, t), t);
        end
      end
      return;
    end
    if (scl_exp_early(f.id) != 0) return;
    for (int t = NODE_R0; t <= NODE_SPC; t++) begin
      walk_total = 0;
      for (int stage = 1; stage <= SHM_NODE_LOG; stage++) begin
        walk_total += scl_walk_count(f.id, t, stage);
        node_cover[f.list_log][t][stage] += scl_walk_count(f.id, t, stage);
      end
      if (walk_total != scl_exp_nodes(f.id, t)) begin
        node_count_errors++;
        $display("  %s: the model decodes %0d nodes of type %0d whole, the walk finds %0d", f.name,
                 scl_exp_nodes(f.id, t), t, walk_total);
      end
    end
    fork_nodes[f.list_log]  += scl_fork_nodes(f.id);
    moved_flips[f.list_log] += scl_moved_flips(f.id);
  endfunction

  task automatic check_result(input shm_dec_result_t r);
    flight_t         f;
    shm_dec_status_e st;
    bit              ok;
    bit              alt_ok;
    string           line;
    logic [3:0]      n_log;

    if (!in_flight.exists(int'(r.tag))) begin
      errors++;
      $display("  result with unknown tag %0d", r.tag);
      return;
    end
    f = in_flight[int'(r.tag)];
    in_flight.delete(int'(r.tag));
    st = expected_status(f);

    ok = (r.status == st);
    if (!f.llr_err) begin
      ok &= (r.early_exit == 1'(scl_exp_early(f.id)));
      if (st == SHM_DEC_HIT) begin
        ok &= (int'(r.rnti_idx) == scl_exp_rnti_idx(f.id));
        ok &= (int'(r.metric) == scl_exp_metric(f.id));
        ok &= payload_equal(f.id, f.a, r.payload, 1'b0);
      end
      for (int i = f.a; i < SHM_A_MAX; i++) ok &= (r.payload[i] == 1'b0);
    end

    // py3gpp blocks must decode to the a-bar they were built from
    if (f.py3gpp) begin
      bit case_ok = (r.status == SHM_DEC_HIT);
      for (int i = 0; i < SHM_PBCH_A; i++) case_ok &= (int'(r.payload[i]) == scl_tx_payload(f.id, i));
      if (!case_ok) begin
        errors++;
        $display("  %s: PBCH block of py3gpp not decoded to its a-bar (status %0d)", f.name, r.status);
      end
    end

    // every sort of the decode was seen
    if (!f.llr_err && trace_pos.exists(int'(r.tag)) && trace_pos[int'(r.tag)] != scl_trace_count(f.id)) begin
      errors++;
      $display("  %s: %0d sorts seen, the model made %0d", f.name, trace_pos[int'(r.tag)], scl_trace_count(f.id));
    end
    if (!f.llr_err && !trace_pos.exists(int'(r.tag)) && scl_trace_count(f.id) != 0) begin
      errors++;
      $display("  %s: no sort seen, the model made %0d", f.name, scl_trace_count(f.id));
    end
    trace_pos.delete(int'(r.tag));

    // an early exit ends at the model's stop point
    if (!f.llr_err && r.early_exit) begin
      ee_stop_checked++;
      if (!last_bit.exists(int'(r.tag)) || last_bit[int'(r.tag)] != scl_exp_stop_bit(f.id)) begin
        errors++;
        $display("  %s: early exit after u_%0d, the model stops after u_%0d", f.name,
                 last_bit.exists(int'(r.tag)) ? last_bit[int'(r.tag)] : -1, scl_exp_stop_bit(f.id));
      end
    end
    if (!f.llr_err) begin
      bit over;
      over = over_seen.exists(int'(r.tag)) && over_seen[int'(r.tag)];
      if (r.early_exit) ee_early++;
      if (r.early_exit && over) ee_early_over++;
      if (f.ee_dis && over) ee_over_dis++;
    end
    last_bit.delete(int'(r.tag));
    over_seen.delete(int'(r.tag));

    // the same frame with early exit on and off gives the same hit
    if (f.pair >= 0) begin
      if (!pair_first.exists(f.pair)) begin
        pair_first[f.pair] = r;
      end else begin
        // tag, cycle count and early-exit flag differ between the two decodes
        /* verilator lint_off UNUSEDSIGNAL */
        shm_dec_result_t p;
        /* verilator lint_on UNUSEDSIGNAL */
        p = pair_first[f.pair];
        pair_first.delete(f.pair);
        ee_pairs++;
        if (p.status != r.status || p.rnti_idx != r.rnti_idx || p.payload != r.payload
            || (r.status == SHM_DEC_HIT && p.metric != r.metric)) begin
          ee_pair_errors++;
          errors++;
          $display("  %s: EE_DIS changes the result, status %0d and %0d, metric %0d and %0d", f.name,
                   p.status, r.status, p.metric, r.metric);
        end
      end
    end

    if (f.pbch && !f.llr_err) begin
      pbch_jobs++;
      pbch_hits += (r.status == SHM_DEC_HIT);
    end

    if (!ok) begin
      // same outcome under validity-first ranking
      alt_ok = !f.llr_err && ((r.status == SHM_DEC_HIT) == (scl_alt_hit(f.id) != 0)) &&
               (r.status != SHM_DEC_HIT || (int'(r.metric) == scl_alt_metric(f.id) &&
                                            payload_equal(f.id, f.a, r.payload, 1'b1)));
      if (alt_ok) spec_only++;
      errors++;
      line = $sformatf(
          "%s: A=%0d E=%0d list=%0d kind=%0d ee_dis=%0d fast_dis=%0d | expected status %0d early %0d rnti %0d metric %0d | seen status %0d early %0d rnti %0d metric %0d%s",
          f.name, f.a, f.e, 1 << f.list_log, f.kind, f.ee_dis, f.fast_dis, st, scl_exp_early(f.id),
          scl_exp_rnti_idx(f.id), scl_exp_metric(f.id), r.status, r.early_exit, r.rnti_idx, r.metric,
          alt_ok ? " (matches validity-first ranking)" : "");
      if (errors <= 15) $display("  mismatch %s", line);
      $fflush();
    end

    if (f.kind == KIND_NOISE && f.a == 32 && f.list_log == 3 && !f.llr_err) begin
      noise_jobs_done++;
      noise_hits += (r.status == SHM_DEC_HIT);
    end
    hits_total += (r.status == SHM_DEC_HIT);
    if (!f.llr_err && (scl_alt_hit(f.id) != scl_exp_hit(f.id) ||
                       (scl_exp_hit(f.id) != 0 && scl_alt_metric(f.id) != scl_exp_metric(f.id))))
      rank_cases++;

    if (f.kind == KIND_CRC_WRONG || f.kind == KIND_CASE) begin
      wrong_sign_jobs++;
      wrong_sign_found += scl_exp_correct(f.id);
      wrong_sign_found_alt += scl_alt_correct(f.id);
    end

    // the reported count is that of the cycles spent in decode
    if (!f.llr_err) begin
      int seen;
      seen = busy_cycles.exists(int'(r.tag)) ? busy_cycles[int'(r.tag)] : 0;
      if (seen > (1 << SHM_CYC_W) - 1) seen = (1 << SHM_CYC_W) - 1;
      if (int'(r.cycles) != seen) begin
        errors++;
        $display("  %s: %0d cycles reported, %0d cycles seen in decode", f.name, r.cycles, seen);
      end
    end
    busy_cycles.delete(int'(r.tag));

    if (f.name == "target") begin
      target_cycles[f.fast_dis]    = int'(r.cycles);
      target_tb_cycles[f.fast_dis] = int'(cycle - f.start);
    end
    if (f.name == "target_k64") target_k64_cycles = int'(r.cycles);
    if (f.name == "target_pbch") target_pbch_cycles = int'(r.cycles);
    if (!f.llr_err) note_nodes(f);

    n_log = 4'(scl_n_log(f.id));
    mix_count[f.fast_dis][n_log][f.list_log]++;
    scl_job_release(f.id);
    jobs_done++;
    if (jobs_done % 25 == 0) begin
      $display("  %0d jobs checked at cycle %0d, %0d errors", jobs_done, cycle, errors);
      $fflush();
    end
    last_progress = cycle;
  endtask

  // A result stays offered with the same fields until it is taken, except
  // that the aborted flag rises in the first cycle of an abort of its ring.
  // The flag is set exactly for the jobs that an abort removed, and such a
  // result is counted in neither ENG_JOBS nor ENG_EARLY.
  function automatic bit same_fields(input shm_dec_result_t a, input shm_dec_result_t b);
    shm_dec_result_t x = a;
    shm_dec_result_t y = b;
    x.aborted = 1'b0;
    y.aborted = 1'b0;
    return x == y;
  endfunction

  always @(posedge clk) begin
    if (rst_ni) begin
      bit taken;
      note_status();
      taken = res_valid && res_ready;
      if (taken && !started_tags.exists(int'(res.tag))) begin
        errors++;
        $display("  %0d: result of tag %0d, which the engine never reported taken", cycle, res.tag);
      end
      if (offer_open && (!res_valid || !same_fields(res, offer_last) || (offer_last.aborted && !res.aborted))) begin
        errors++;
        $display("  %0d: result of tag %0d withdrawn or changed before it was taken", cycle, offer_last.tag);
      end
      if (res_valid && res.aborted != killed_tags.exists(int'(res.tag))) begin
        errors++;
        $display("  %0d: result of tag %0d offered with aborted %0d", cycle, res.tag, res.aborted);
      end else if (res_valid && res.aborted && !busy[killed_ring[int'(res.tag)]]) begin
        errors++;
        $display("  %0d: ring %0d quiet while its aborted result is offered", cycle, killed_ring[int'(res.tag)]);
      end
      if (status.job_done != (taken && !res.aborted) || status.early_exit != (taken && !res.aborted && res.early_exit)) begin
        errors++;
        $display("  %0d: counter strobes done %0d early %0d for a result taken %0d aborted %0d", cycle,
                 status.job_done, status.early_exit, taken, res.aborted);
      end
      offer_open = res_valid && !res_ready;
      offer_last = res;
      if (taken) aborted_wait = 0;
      if (taken && res.aborted) begin
        aborted_taken++;
        killed_tags.delete(int'(res.tag));
        last_progress = cycle;
      end else if (taken) begin
        check_result(res);
      end
    end else begin
      offer_open = 1'b0;
      clear_status();
    end
  end

`ifdef TB_TRACE
  shm_eng_status_t status_q;
  always @(posedge clk) begin
    status_q <= status;
    if (status != status_q) $display("%0d status free %b active %b done %b", cycle, status.slot_free, status.active, status.job_done);
    if (cons_valid) $display("%0d cons slot %0d kind %0d row %0d last %0d", cycle, cons.slot, cons.kind, cons.row, cons.last);
    if (llr_valid) $display("%0d llr slot %0d row %0d last %0d err %0d", cycle, llr.slot, llr.row, llr.last, llr.err);
    if (job_valid && job_ready) $display("%0d job slot %0d tag %0d", cycle, job.slot, job.job.tag);
  end
`endif

  // a job is taken only into a free slot
  assert property (@(posedge clk) disable iff (!rst_ni) job_valid && job_ready |-> status.slot_free[job.slot])
  else begin
    errors++;
    $display("  job accepted into busy slot %0d", job.slot);
  end

  // Random result backpressure. An aborted result is taken within two
  // cycles, as the search unit does, also while others are held back. A
  // directed case drives ready itself while ready_directed is set.
  bit ready_directed;

  always @(negedge clk) begin
    #1;
    if (ready_directed) begin
      aborted_wait = 0;
    end else if (res_valid && res.aborted) begin
      res_ready    = (aborted_wait >= 2) || ($urandom_range(0, 2) == 0);
      aborted_wait = aborted_wait + 1;
    end else begin
      res_ready    = !hold_ready_low && ($urandom_range(0, 3) != 0);
      aborted_wait = 0;
    end
  end

  // ===========================================================================
  // Sort trace
  // ===========================================================================

  // Every sort's survivors, parent slot and bit in rank order, against the
  // model, and at list 1 every decision against the SC decision function. A
  // split of a node decoded whole is named by the node's first leaf and
  // gives keep (0) or flip (1) in place of the bit.
  always @(posedge clk) begin
    if (rst_ni && u_dut.apply) begin
      int      tag;
      int      bit_index;
      flight_t f;
      int      k;
      int      width;
      bit      ok;
      bit      over;
      bit      split;
      bit      more;
      tag       = int'(u_dut.job.tag);
      bit_index = 2 * int'(u_dut.pair) + int'(u_dut.right_bit);
      if (!started_tags.exists(tag)) begin
        trace_errors++;
        $display("  %0d: tag %0d decodes, the engine never reported it taken", cycle, tag);
      end
      if (in_flight.exists(tag) && !killed_tags.exists(tag)) begin
        f = in_flight[tag];
        k = trace_pos.exists(tag) ? trace_pos[tag] : 0;
        trace_pos[tag] = k + 1;
        trace_sorts++;
        if (k >= scl_trace_count(f.id)) begin
          ok = 1'b0;
        end else begin
          width = scl_trace_width(f.id, k);
          ok    = (scl_trace_bit(f.id, k) == bit_index);
          for (int r = 0; r < SHM_PATHS; r++) begin
            ok &= (u_dut.next_live[r] == (r < width));
            if (r < width) begin
              ok &= (int'(u_dut.parent[r]) == scl_trace_parent(f.id, k, r));
              ok &= (int'(u_dut.bit_value[r]) == scl_trace_value(f.id, k, r));
            end
          end
          if (f.list_log == 0) begin
            ok &= (int'(u_dut.bit_value[0]) == scl_sc_decision(f.id, bit_index));
            sc_bits++;
          end

          // Early-exit check: smallest survivor metric, all-failed and the
          // decision to stop. No exit is taken between the splits of a node.
          // After its last split the node's bits still have to reach the CRC
          // state, so there the stop is checked by the result and its stop
          // point alone.
          split = scl_trace_last(f.id, k) != scl_trace_bit(f.id, k);
          more  = scl_trace_more(f.id, k) != 0;
          over  = u_dut.job.metric_limit != '0 && !more
              && scl_trace_smallest(f.id, k) > scl_limit_at(f.id, bit_index);
          ok &= (int'(u_dut.next_offset) == scl_trace_smallest(f.id, k));
          if (!split) begin
            ok &= (int'(u_dut.all_failed) == scl_trace_all_failed(f.id, k));
            ok &= (u_dut.u_ctrl.exit_now == (!f.ee_dis && (over || scl_trace_all_failed(f.id, k) != 0)));
          end else if (more) begin
            ok &= (int'(u_dut.all_failed) == scl_trace_all_failed(f.id, k));
            ok &= !u_dut.u_ctrl.exit_now;
          end
          split_sorts   += int'(split);
          ee_over_sorts += int'(over);
          if (over) over_seen[tag] = 1'b1;
        end
        last_bit[tag] = (k < scl_trace_count(f.id)) ? scl_trace_last(f.id, k) : bit_index;
        if (!ok) begin
          trace_errors++;
          if (trace_errors <= 10)
            $display("  %s tag %0d: sort %0d at u_%0d differs from the model (list %0d)", f.name, tag, k,
                     bit_index, 1 << f.list_log);
        end
      end
    end
  end

  // a unit holding a job of a ring shows it busy
  always @(negedge clk) begin
    if (rst_ni) begin
      foreach (in_flight[t]) begin
        if (!busy[in_flight[t].ring]) begin
          errors++;
          $display("  %0d: tag %0d in flight but ring %0d not busy", cycle, t, in_flight[t].ring);
        end
      end
    end
  end

  // ===========================================================================
  // Drivers
  // ===========================================================================

  // a row index always fits the row field
  /* verilator lint_off UNUSEDSIGNAL */
  task automatic send_cons_row(input shm_cons_kind_e kind, input int row, input logic [127:0] data,
                               input bit last, input bit slot);
  /* verilator lint_on UNUSEDSIGNAL */
    @(negedge clk);
    cons        = '0;
    cons.engine = '0;
    cons.slot   = slot;
    cons.encode = 1'b0;
    cons.kind   = kind;
    cons.row    = SHM_ROW_W'(row);
    cons.data   = data;
    cons.last   = last;
    cons_valid  = 1'b1;
    @(negedge clk);
    cons_valid = 1'b0;
    repeat ($urandom_range(0, 1)) @(negedge clk);
  endtask

  // The rows are read from the model before the first is sent, because an
  // abort can release the job while its fill goes on.
  task automatic send_construction(input int id, input bit slot, input bit ilv_first);
    int           n         = 1 << scl_n_log(id);
    int           k         = scl_k(id);
    int           role_rows = n / 16;
    int           ilv_rows  = (k + 15) / 16;
    int           total     = 1 + role_rows + ilv_rows;
    int           sent      = 0;
    logic [127:0] param;
    logic [127:0] roles     [$];
    logic [127:0] ilv       [$];
    logic [127:0] data;

    param       = '0;
    param[23:0] = 24'(scl_crc_init(id));
    for (int j = 0; j < role_rows; j++) begin
      data = '0;
      for (int t = 0; t < 16; t++) data[8*t+:2] = 2'(scl_role(id, 16 * j + t));
      for (int t = 0; t < SHM_ROW_NODES; t++) data[8*t+2+:3] = 3'(scl_row_node(id, j, t));
      roles.push_back(data);
    end
    for (int j = 0; j < ilv_rows; j++) begin
      data = '0;
      for (int t = 0; t < 16; t++) data[8*t+:8] = 8'(scl_pi(id, 16 * j + t));
      ilv.push_back(data);
    end

    if (ilv_first) begin
      foreach (ilv[j]) begin
        sent++;
        send_cons_row(SHM_CONS_ILV, j, ilv[j], sent == total, slot);
      end
    end
    sent++;
    send_cons_row(SHM_CONS_PARAM, 0, param, sent == total, slot);
    foreach (roles[j]) begin
      sent++;
      send_cons_row(SHM_CONS_ROLE, j, roles[j], sent == total, slot);
    end
    if (!ilv_first) begin
      foreach (ilv[j]) begin
        sent++;
        send_cons_row(SHM_CONS_ILV, j, ilv[j], sent == total, slot);
      end
    end
  endtask

  task automatic send_llrs(input int id, input bit slot, input bit err, input bit last_at_end = 1'b0);
    int                                     rows = (1 << scl_n_log(id)) / 16;
    logic [SHM_ROW_LLRS-1:0][SHM_LLR_W-1:0] values[$];
    logic [SHM_ROW_LLRS-1:0][SHM_LLR_W-1:0] row;

    for (int r = 0; r < rows; r++) begin
      for (int t = 0; t < 16; t++) row[t] = SHM_LLR_W'(scl_llr(id, 16 * r + t));
      values.push_back(row);
    end
    for (int r = 0; r < rows; r++) begin
      @(negedge clk);
      if (last_at_end && r == rows - 1) begin
        while (!u_dut.done) @(negedge clk);
      end
      llr        = '0;
      llr.engine = '0;
      llr.slot   = slot;
      llr.row    = (SHM_ROW_W - 1)'(r);
      llr.llr    = values[r];
      llr.last   = (r == rows - 1);
      llr.err    = err && (r == rows - 1);
      llr_valid  = 1'b1;
      @(negedge clk);
      llr_valid = 1'b0;
      repeat ($urandom_range(0, 2)) @(negedge clk);
    end
  endtask

  // ===========================================================================
  // Jobs
  // ===========================================================================

  task automatic run_job(input string name, input int a, input int e, input int list_log,
                         input int kind, input int snr_centi_db, input bit ee_dis,
                         input int metric_limit, input int rnti_en, input int tx_idx,
                         input bit llr_err, input int rnti_base);
    int id;
    int rnti [4];

    for (int t = 0; t < 4; t++) rnti[t] = (rnti_base ^ (t * 'h0101)) & 'hFFFF;
    id = scl_job_create(a, e, list_log, rnti_en, rnti[0] | (rnti[1] << 16), rnti[2] | (rnti[3] << 16),
                        int'(ee_dis), metric_limit, kind, snr_centi_db, $urandom(), tx_idx, int'(bitwise_rule));
    if (id == 0) begin
      errors++;
      $display("  %s: A=%0d E=%0d is not a job", name, a, e);
      return;
    end
    dispatch(name, id, kind, ee_dis, metric_limit, rnti_en, llr_err,
             (forced_ring >= 0) ? forced_ring : $urandom_range(0, SHM_RINGS - 1), 1'b0);
  endtask

  // A frame of the model's search, the first from seed on whose decode
  // reaches the goal
  task automatic run_search(input string name, input int a, input int e, input int list_log, input int kind,
                            input int snr_centi_db, input bit ee_dis, input int metric_limit, input int goal,
                            input int seed);
    int id;
    id = scl_job_search(a, e, list_log, 1, 'h3C5A, 0, int'(ee_dis), metric_limit, kind, snr_centi_db, seed, 0,
                        int'(bitwise_rule), goal, SEARCH_TRIES);
    if (id == 0) begin
      errors++;
      $display("  %s: no frame of A=%0d E=%0d list %0d reaches goal %0d in %0d tries", name, a, e, 1 << list_log,
               goal, SEARCH_TRIES);
      return;
    end
    dispatch(name, id, kind, ee_dis, metric_limit, 1, 1'b0,
             (forced_ring >= 0) ? forced_ring : $urandom_range(0, SHM_RINGS - 1), 1'b0);
  endtask

  // RNTIs 0 and 1 as given, both enabled, the frame sent with RNTI tx_idx
  task automatic run_rnti_pair(input string name, input int a, input int e, input int list_log,
                               input int snr_centi_db, input int rnti01, input int tx_idx);
    int id;
    id = scl_job_create(a, e, list_log, 'b0011, rnti01, 0, 0, 0, KIND_DCI, snr_centi_db, $urandom(), tx_idx,
                        int'(bitwise_rule));
    if (id == 0) begin
      errors++;
      $display("  %s: A=%0d E=%0d is not a job", name, a, e);
      return;
    end
    dispatch(name, id, KIND_DCI, 1'b0, 0, 'b0011, 1'b0, $urandom_range(0, SHM_RINGS - 1), 1'b0);
  endtask

  // one frame decoded with early exit on and then off, same limit
  task automatic run_ee_pair(input string name, input int a, input int e, input int list_log, input int kind,
                             input int snr_centi_db, input int metric_limit, input int key, input bit pbch);
    int id_on;
    int id_off;
    if (pbch)
      id_on = scl_pbch_create($urandom_range(0, SHM_CELL_MAX), $urandom_range(0, 1), list_log, 0, metric_limit,
                              snr_centi_db, $urandom(), int'(bitwise_rule));
    else
      id_on = scl_job_create(a, e, list_log, 'b0101, 32'h0F0F_3C3C, 0, 0, metric_limit, kind,
                             snr_centi_db, $urandom(), 0, int'(bitwise_rule));
    if (id_on == 0) begin
      errors++;
      $display("  %s: A=%0d E=%0d is not a job", name, a, e);
      return;
    end
    id_off = scl_job_clone(id_on, 1, metric_limit, int'(bitwise_rule));
    next_pair = key;
    dispatch(name, id_on, kind, 1'b0, metric_limit, pbch ? 1 : 'b0101, 1'b0,
             pbch ? SHM_RING_PBCH : $urandom_range(0, SHM_RINGS - 1), pbch);
    next_pair = key;
    dispatch(name, id_off, kind, 1'b1, metric_limit, pbch ? 1 : 'b0101, 1'b0,
             pbch ? SHM_RING_PBCH : $urandom_range(0, SHM_RINGS - 1), pbch);
  endtask

  task automatic run_pbch(input string name, input int cell_id, input bit lmax64, input int list_log,
                          input int snr_centi_db, input bit ee_dis, input int metric_limit);
    int id = scl_pbch_create(cell_id, int'(lmax64), list_log, int'(ee_dis), metric_limit, snr_centi_db, $urandom(),
                             int'(bitwise_rule));
    dispatch(name, id, KIND_DCI, ee_dis, metric_limit, 1, 1'b0, SHM_RING_PBCH, 1'b1);
  endtask

  task automatic run_pbch_case(input int index, input int list_log);
    int id = scl_pbch_from_case(PBCH_CASES, index, list_log, int'(bitwise_rule));
    if (id == 0) begin
      errors++;
      $display("  %s: block %0d missing, malformed or not reproduced by the local encoder", PBCH_CASES, index);
      return;
    end
    next_py3gpp = 1'b1;
    dispatch("pbch_py3gpp", id, KIND_CASE, 1'b1, 0, 1, 1'b0, SHM_RING_PBCH, 1'b1);
  endtask

  task automatic run_case(input int index);
    int id = scl_job_from_case(RANK_CASES, index, 0, 0, int'(bitwise_rule));
    if (id == 0) begin
      errors++;
      $display("  %s: frame %0d missing or malformed", RANK_CASES, index);
      return;
    end
    dispatch("rank_case", id, KIND_CASE, 1'b0, 0, 1, 1'b0, SHM_RING_SEARCH, 1'b0);
  endtask

  // the limit and the RNTI enables arrive as ints and fit their fields
  /* verilator lint_off UNUSEDSIGNAL */
  task automatic dispatch(input string name, input int id, input int kind, input bit ee_dis,
                          input int metric_limit, input int rnti_en, input bit llr_err, input int ring,
                          input bit pbch, input bit fill = 1'b1);
  /* verilator lint_on UNUSEDSIGNAL */
    int            a        = scl_a(id);
    int            e        = scl_e(id);
    int            list_log = $clog2(scl_list(id));
    int            slot;
    shm_slot_job_t sj;
    flight_t       f;

    // a free slot, then the job handshake
    @(negedge clk);
    #1;
    while (!(status.slot_free[0] || status.slot_free[1])) begin
      @(negedge clk);
      #1;
    end
    slot = status.slot_free[jobs_sent % 2] ? jobs_sent % 2 : 1 - jobs_sent % 2;

    sj                  = '0;
    sj.slot             = 1'(slot);
    sj.job.tag          = SHM_WIN_W'(next_tag);
    sj.job.llr_addr     = $urandom();
    sj.job.e            = SHM_E_W'(e);
    sj.job.a            = SHM_A_W'(a);
    sj.job.a_pad        = SHM_A_W'((a > 12) ? a : 12);
    sj.job.k            = SHM_DEC_K_W'(scl_k(id));
    sj.job.n_log        = SHM_N_LOG_W'(scl_n_log(id));
    sj.job.rm_mode      = shm_rm_mode_e'(scl_mode(id));
    sj.job.list_log     = 2'(list_log);
    sj.job.rnti_en      = 4'(rnti_en);
    for (int t = 0; t < 4; t++) sj.job.rnti[t] = 16'(scl_rnti(id, t));
    sj.job.ee_dis       = ee_dis;
    sj.job.fast_dis     = scl_fast_dis(id) != 0;
    sj.job.metric_limit = 16'(metric_limit);
    sj.job.ring         = SHM_RING_W'(ring);
    sj.job.pbch         = pbch;
    sj.job.cell_id      = pbch ? SHM_CELL_W'(scl_cell_id(id)) : SHM_CELL_W'($urandom());
    sj.job.lmax64       = pbch ? 1'(scl_lmax64(id)) : 1'($urandom());

    job       = sj;
    job_valid = 1'b1;
    #1;
    while (!job_ready) begin
      @(negedge clk);
      #1;
    end
    @(posedge clk);
    job_valid <= 1'b0;

    f.id       = id;
    f.a        = a;
    f.e        = e;
    f.list_log = list_log;
    f.llr_err  = llr_err;
    f.kind     = kind;
    f.ee_dis   = ee_dis;
    f.fast_dis = scl_fast_dis(id) != 0;
    f.ring     = ring;
    f.pbch     = pbch;
    f.py3gpp   = next_py3gpp;
    next_py3gpp = 1'b0;
    f.pair     = next_pair;
    next_pair  = -1;
    f.start    = cycle;
    f.name     = name;
    if (in_flight.exists(next_tag)) begin
      errors++;
      $display("  tag %0d reused while in flight", next_tag);
    end
    if (scl_node_row_errors(id) != 0) begin
      node_count_errors++;
      $display("  %s: %0d node types of the model's role rows differ from the node table", name,
               scl_node_row_errors(id));
    end
    in_flight[next_tag] = f;
    killed_tags.delete(next_tag);
    trace_pos.delete(next_tag);
    last_bit.delete(next_tag);
    over_seen.delete(next_tag);
    last_tag            = next_tag;
    last_slot           = slot;
    next_tag            = (next_tag + 1) % (1 << SHM_WIN_W);
    jobs_sent++;

    if (fill) begin
      fork
        send_construction(id, 1'(slot), jobs_sent % 3 == 0);
        send_llrs(id, 1'(slot), llr_err);
      join
    end
  endtask

  task automatic wait_idle();
    int guard = 0;
    while (in_flight.num() != 0 && guard < 4 * JOB_TIMEOUT) begin
      @(posedge clk);
      guard++;
    end
  endtask

  // E for a wanted N, across repetition, puncturing and shortening
  function automatic int pick_e(input int a, input int n_log);
    int k = ((a > 12) ? a : 12) + 24;
    int n = 1 << n_log;
    int choice = $urandom_range(0, 3);
    int e;
    case (choice)
      0:       e = n + $urandom_range(0, 3 * n);
      1:       e = (n * 3) / 4 + $urandom_range(0, n / 4);
      2:       e = (16 * k + 6) / 7 + $urandom_range(0, 4) - 2;
      default: e = k + $urandom_range(0, 40);
    endcase
    if (e < k) e = k;
    if (e > 8192) e = 8192;
    return e;
  endfunction

  // ===========================================================================
  // Abort and held results
  // ===========================================================================

  always @(posedge clk) begin
    if (rst_ni && u_dut.done && hold_ready_low) held_done++;
  end

  // Raises abort of a ring, as the register unit does, and keeps it high for
  // at least four cycles and until the engine shows the ring quiet. Returns
  // the cycles from the rise to the last busy cycle.
  task automatic abort_ring(input int ring, output int quiet_after, input bit now = 1'b0);
    int doomed[$];
    int count;
    if (!now) @(negedge clk);
    foreach (in_flight[t]) if (in_flight[t].ring == ring) doomed.push_back(t);
    foreach (doomed[i]) begin
      killed_tags[doomed[i]] = 1'b1;
      killed_ring[doomed[i]] = ring;
      scl_job_release(in_flight[doomed[i]].id);
      in_flight.delete(doomed[i]);
    end
    abort[ring] = 1'b1;
    count       = 0;
    quiet_after = -1;
    while ((busy[ring] || count < 4) && count < JOB_TIMEOUT) begin
      if (busy[ring]) quiet_after = count;
      @(negedge clk);
      count++;
    end
    if (busy[ring]) begin
      errors++;
      $display("  ring %0d still busy %0d cycles after its abort", ring, count);
    end
    abort[ring] = 1'b0;
    last_progress = cycle;
  endtask

  task automatic make_job(input int a, input int e, input int list_log, input int kind, output int id);
    id = scl_job_create(a, e, list_log, 1, 'h4321, 0, 1, 0, kind, 300, $urandom(), 0, int'(bitwise_rule));
  endtask

  task automatic wait_held(input int count);
    int guard = 0;
    while (held_done < count && guard < JOB_TIMEOUT) begin
      @(negedge clk);
      guard++;
    end
  endtask

  task automatic expect_aborted(input string name, input int start, input int count);
    if (aborted_taken - start != count) begin
      errors++;
      $display("  %s: %0d aborted results taken, %0d expected", name, aborted_taken - start, count);
    end
  endtask

  task automatic abort_tests();
    int id;
    int slot;
    int quiet;
    int guard;
    int taken_before;

    // kill while decoding, once late in the decode and then at random points
    // of the first node operations, each followed by a checked job
    for (int kill = 0; kill < 9; kill++) begin
      int delay = (kill == 0) ? 300 : $urandom_range(1, 150);
      bitwise_rule = 1'(kill % 2);
      forced_ring = SHM_RING_PBCH;
      run_job("kill_decode", 140, 864, 3, KIND_DCI, 300, 1'b1, 0, 1, 0, 1'b0, 'h0BAD);
      slot  = last_slot;
      guard = 0;
      while (!(u_dut.busy && int'(u_dut.job.tag) == last_tag) && guard < JOB_TIMEOUT) begin
        @(negedge clk);
        guard++;
      end
      repeat (delay) @(negedge clk);
      if (!u_dut.busy) begin
        errors++;
        $display("  kill_decode: the job was not decoding when the abort came");
      end
      abort_ring(SHM_RING_PBCH, quiet);
      if (quiet > KILL_CYCLES || u_dut.busy) begin
        errors++;
        $display("  kill_decode: ring busy %0d cycles after the abort, limit %0d", quiet, KILL_CYCLES);
      end
      if (kill == 0) $display("Abort while decoding: slot free %0d cycles after the abort", quiet + 1);
      forced_ring = -1;
      run_job("after_kill_decode", 60 + 10 * kill, 432 + 48 * kill, 2, KIND_DCI, 300, 1'b0, 0, 1, 0, 1'b0,
              'h0BAE);
      wait_idle();
    end

    // kill while filling, the slot stays taken until both fills have ended
    bitwise_rule = 1'b1;
    make_job(48, 600, 3, KIND_DCI, id);
    dispatch("kill_fill", id, KIND_DCI, 1'b0, 0, 1, 1'b0, SHM_RING_UCI, 1'b0, 1'b0);
    slot       = last_slot;
    fork
      fork
        send_construction(id, 1'(slot), 1'b0);
        send_llrs(id, 1'(slot), 1'b0);
      join
      begin
        repeat (12) @(negedge clk);
        fork
          abort_ring(SHM_RING_UCI, quiet);
          begin
            bit cons_last_seen;
            bit llr_last_seen;
            cons_last_seen = 1'b0;
            llr_last_seen  = 1'b0;
            while (!(cons_last_seen && llr_last_seen)) begin
              @(posedge clk);
              #1;
              if (status.slot_free[slot]) begin
                errors++;
                $display("  kill_fill: slot %0d freed before its last rows arrived", slot);
                break;
              end
              cons_last_seen |= cons_valid && cons.last && cons.slot == 1'(slot);
              llr_last_seen  |= llr_valid && llr.last && llr.slot == 1'(slot);
            end
          end
        join
      end
    join
    if (!status.slot_free[slot]) begin
      errors++;
      $display("  kill_fill: slot %0d not freed", slot);
    end
    run_job("after_kill_fill", 100, 700, 3, KIND_DCI, 300, 1'b0, 0, 1, 0, 1'b0, 'h0BAF);
    run_job("after_kill_fill", 20, 200, 1, KIND_DCI, 300, 1'b0, 0, 1, 0, 1'b0, 'h0BB0);
    wait_idle();

    // Results held while the next job starts and finishes. The held result
    // of the aborted ring at the head is taken as aborted, and the other one
    // is delivered.
    bitwise_rule   = 1'b0;
    hold_ready_low = 1'b1;
    held_done      = 0;
    taken_before   = aborted_taken;
    forced_ring    = SHM_RING_MAINT;
    run_job("held_aborted", 30, 300, 1, KIND_DCI, 300, 1'b0, 0, 1, 0, 1'b0, 'h0CA0);
    forced_ring    = SHM_RING_SEARCH;
    run_job("held_kept", 44, 400, 2, KIND_DCI, 300, 1'b0, 0, 1, 0, 1'b0, 'h0CA1);
    forced_ring = -1;
    wait_held(2);
    if (held_done < 2 || !res_valid || status.slot_free != 2'b11) begin
      errors++;
      $display("  held results: %0d decodes finished with the result held, slots free %b", held_done,
               status.slot_free);
    end

    // a third job waits for room in the result buffer
    run_job("held_third", 36, 300, 3, KIND_DCI, 300, 1'b0, 0, 1, 0, 1'b0, 'h0CA2);
    repeat (400) @(negedge clk);
    if (u_dut.busy || held_done != 2) begin
      errors++;
      $display("  held results: a job started with the result buffer full");
    end
    abort_ring(SHM_RING_MAINT, quiet);
    hold_ready_low = 1'b0;
    wait_idle();
    expect_aborted("head of two held results aborted", taken_before, 1);

    // the second held result aborted, taken after the head
    bitwise_rule   = 1'b1;
    hold_ready_low = 1'b1;
    held_done      = 0;
    taken_before   = aborted_taken;
    forced_ring    = SHM_RING_SEARCH;
    run_job("held_head_kept", 40, 432, 2, KIND_DCI, 300, 1'b0, 0, 1, 0, 1'b0, 'h0CB0);
    forced_ring    = SHM_RING_PBCH;
    run_job("held_second_aborted", 24, 300, 1, KIND_DCI, 300, 1'b0, 0, 1, 0, 1'b0, 'h0CB1);
    forced_ring = -1;
    wait_held(2);
    fork
      abort_ring(SHM_RING_PBCH, quiet);
      begin
        repeat (40) @(negedge clk);
        hold_ready_low = 1'b0;
      end
    join
    wait_idle();
    expect_aborted("second of two held results aborted", taken_before, 1);

    // both held results of the aborted ring
    bitwise_rule   = 1'b0;
    hold_ready_low = 1'b1;
    held_done      = 0;
    taken_before   = aborted_taken;
    forced_ring    = SHM_RING_UCI;
    run_job("held_both_aborted", 20, 200, 0, KIND_DCI, 300, 1'b0, 0, 1, 0, 1'b0, 'h0CC0);
    run_job("held_both_aborted", 52, 500, 3, KIND_DCI, 300, 1'b0, 0, 1, 0, 1'b0, 'h0CC1);
    forced_ring = -1;
    wait_held(2);
    abort_ring(SHM_RING_UCI, quiet);
    if (res_valid || status.slot_free != 2'b11) begin
      errors++;
      $display("  both held results aborted: result valid %0d, slots free %b", res_valid, status.slot_free);
    end
    hold_ready_low = 1'b0;
    expect_aborted("both held results aborted", taken_before, 2);

    // One abort meets a held result, a slot being loaded and, on the other
    // ring, a decode. The decode finishes and its result is delivered.
    bitwise_rule   = 1'b1;
    hold_ready_low = 1'b1;
    held_done      = 0;
    taken_before   = aborted_taken;
    forced_ring    = SHM_RING_PBCH;
    run_job("mixed_held", 28, 216, 1, KIND_DCI, 300, 1'b0, 0, 1, 0, 1'b0, 'h0CD0);
    wait_held(1);
    forced_ring = SHM_RING_SEARCH;
    run_job("mixed_decoding", 140, 864, 3, KIND_DCI, 300, 1'b1, 0, 1, 0, 1'b0, 'h0CD1);
    forced_ring = -1;
    make_job(40, 432, 2, KIND_DCI, id);
    dispatch("mixed_loading", id, KIND_DCI, 1'b0, 0, 1, 1'b0, SHM_RING_PBCH, 1'b0, 1'b0);
    slot = last_slot;
    fork
      send_construction(id, 1'(slot), 1'b0);
      send_llrs(id, 1'(slot), 1'b0);
      begin
        repeat (6) @(negedge clk);
        if (!u_dut.busy || !res_valid) begin
          errors++;
          $display("  mixed abort: decoding %0d, result held %0d when the abort came", u_dut.busy, res_valid);
        end
        abort_ring(SHM_RING_PBCH, quiet);
      end
    join
    if (!u_dut.busy) begin
      errors++;
      $display("  mixed abort: the decode of the other ring stopped");
    end
    hold_ready_low = 1'b0;
    wait_idle();
    expect_aborted("abort of a held result, a loading slot and a decode of the other ring", taken_before, 1);
    $display("Results held: %0d aborted results taken and discarded", aborted_taken);
  endtask

  // ===========================================================================
  // Abort meeting a result handshake
  // ===========================================================================

  typedef struct {
    longint cycle;
    int     tag;
    bit     aborted;
    bit     early_exit;
    bit     job_done;
    bit     early_strobe;
  } taken_t;

  bit                    meet_log;
  logic [SHM_RING_W-1:0] meet_ring;
  longint                meet_rise;
  taken_t                meet_taken[$];
  int                    meet_cases;
  int                    meet_aborted;
  int                    meet_counted;
  int                    meet_aborted_early;
  int                    meet_counted_early;

  // handshakes and the abort's first cycle, sampled as the checker samples
  always @(posedge clk) begin
    if (rst_ni && meet_log) begin
      taken_t t;
      if (abort[meet_ring] && meet_rise < 0) meet_rise = cycle;
      if (res_valid && res_ready) begin
        t.cycle        = cycle;
        t.tag          = int'(res.tag);
        t.aborted      = res.aborted;
        t.early_exit   = res.early_exit;
        t.job_done     = status.job_done;
        t.early_strobe = status.early_exit;
        meet_taken.push_back(t);
      end
    end
  end

  // A job of the aborted ring stops early on noise, so that a strobe of
  // ENG_EARLY would show. A job of the other ring is a decodable frame.
  task automatic meet_job(input int ring, input bit doomed, input int key);
    if (ring == SHM_RING_PBCH) begin
      run_pbch("meet_pbch", $urandom_range(0, SHM_CELL_MAX), 1'b0, 1, doomed ? -3000 : 300, 1'b0,
               doomed ? 400 : 0);
    end else begin
      forced_ring = ring;
      run_job("meet_search", 20, 200, 1, doomed ? KIND_NOISE : KIND_DCI, doomed ? -500 : 300, 1'b0,
              doomed ? 40 : 0, 1, 0, 1'b0, key);
      forced_ring = -1;
    end
  endtask

  // One or two results held, then the abort of doomed_ring and a ready
  // window that opens offset cycles from the abort's first cycle and takes
  // every held result on consecutive cycles. A result is aborted exactly
  // when it is of the aborted ring and taken from the abort's first cycle
  // on, and only a result that is not aborted gives counter strobes.
  task automatic meet_case(input int offset, input int doomed_ring, input int head_ring, input int second_ring,
                           input int key);
    int     tags[$];
    int     ring_of[int];
    int     quiet;
    bit     expected;
    taken_t t;
    string  name;

    name = $sformatf("meet offset %0d, abort ring %0d, held rings %0d %0d", offset, doomed_ring, head_ring,
                     second_ring);

    // results held under ready low
    @(negedge clk);
    ready_directed = 1'b1;
    res_ready      = 1'b0;
    hold_ready_low = 1'b1;
    held_done      = 0;
    meet_job(head_ring, head_ring == doomed_ring, key);
    tags.push_back(last_tag);
    ring_of[last_tag] = head_ring;
    wait_held(1);
    if (second_ring >= 0) begin
      meet_job(second_ring, second_ring == doomed_ring, key + 1);
      tags.push_back(last_tag);
      ring_of[last_tag] = second_ring;
      wait_held(2);
    end
    if (!res_valid || int'(res.tag) != tags[0] || res.aborted || held_done != tags.size()) begin
      errors++;
      $display("  %s: result valid %0d tag %0d aborted %0d with %0d decodes held", name, res_valid, res.tag,
               res.aborted, held_done);
    end

    // abort at the next falling edge, ready offset cycles from it
    meet_taken.delete();
    meet_ring = SHM_RING_W'(doomed_ring);
    meet_rise = -1;
    meet_log  = 1'b1;
    @(negedge clk);
    fork
      abort_ring(doomed_ring, quiet);
      begin
        repeat (offset + 1) @(negedge clk);
        res_ready = 1'b1;
        repeat (tags.size()) @(negedge clk);
        res_ready      = 1'b0;
        ready_directed = 1'b0;
        hold_ready_low = 1'b0;
      end
    join
    wait_idle();
    meet_log = 1'b0;
    meet_cases++;
    if (quiet > KILL_CYCLES) begin
      errors++;
      $display("  %s: ring busy %0d cycles after the abort", name, quiet);
    end

    // each held result taken once, in order and at its chosen cycle
    if (meet_rise < 0 || meet_taken.size() != tags.size()) begin
      errors++;
      $display("  %s: %0d of %0d held results taken, abort seen %0d", name, meet_taken.size(), tags.size(),
               meet_rise >= 0);
    end else begin
      foreach (tags[i]) begin
        t        = meet_taken[i];
        expected = (ring_of[tags[i]] == doomed_ring) && (t.cycle >= meet_rise);
        if (t.tag != tags[i] || t.cycle != meet_rise + longint'(offset) + longint'(i) || t.aborted != expected
            || t.job_done != !expected || t.early_strobe != (!expected && t.early_exit)) begin
          errors++;
          $display("  %s: result %0d is tag %0d at cycle %0d from the abort, aborted %0d, strobes done %0d early %0d; expected tag %0d at %0d, aborted %0d",
                   name, i, t.tag, t.cycle - meet_rise, t.aborted, t.job_done, t.early_strobe, tags[i],
                   offset + i, expected);
        end
        meet_aborted       += int'(t.aborted);
        meet_counted       += int'(t.job_done);
        meet_aborted_early += int'(t.aborted && t.early_exit);
        meet_counted_early += int'(t.early_strobe);
      end
    end
  endtask

  // Offsets -1, 0 and +1 for held results of the aborted ring alone, of the
  // other ring alone and both ways round, with the search and the PBCH ring
  // each taking the abort.
  task automatic meet_tests();
    int rings[2] = '{SHM_RING_SEARCH, SHM_RING_PBCH};
    int key = 'h0E00;

    meet_cases         = 0;
    meet_aborted       = 0;
    meet_counted       = 0;
    meet_aborted_early = 0;
    meet_counted_early = 0;
    foreach (rings[r]) begin
      int doomed = rings[r];
      int other  = rings[1 - r];
      for (int offset = -1; offset <= 1; offset++) begin
        bitwise_rule = 1'((offset + 1 + r) % 2);
        meet_case(offset, doomed, doomed, -1, key);
        meet_case(offset, doomed, other, -1, key + 2);
        meet_case(offset, doomed, doomed, doomed, key + 4);
        meet_case(offset, doomed, doomed, other, key + 6);
        meet_case(offset, doomed, other, doomed, key + 8);
        key += 16;
      end
    end
    $display("Abort meeting a result handshake: %0d cases, %0d results aborted (%0d early exits), %0d counted (%0d early exits)",
             meet_cases, meet_aborted, meet_aborted_early, meet_counted, meet_counted_early);
    if (meet_aborted_early == 0 || meet_counted_early == 0) begin
      errors++;
      $display("  meet: no early exit among the aborted or the counted results");
    end
  endtask

  // ===========================================================================
  // Nodes decoded whole
  // ===========================================================================

  // Constructions that between them hold nodes of every type at 2, 4, 8 and
  // 16 leaves (an SPC node has 4 leaves or more)
  localparam int NODE_JOBS         = 4;
  localparam int NODE_A[NODE_JOBS] = '{6, 27, 134, 64};
  localparam int NODE_E[NODE_JOBS] = '{60, 98, 218, 289};

  // the parity bit decided last inside a rate-1 or SPC node
  localparam int PARITY_JOBS              = 4;
  localparam int PARITY_A[PARITY_JOBS]    = '{1, 15, 1, 1};
  localparam int PARITY_E[PARITY_JOBS]    = '{36, 64, 48, 73};
  localparam int PARITY_TYPE[PARITY_JOBS] = '{NODE_R1, NODE_R1, NODE_SPC, NODE_SPC};

  // RNTI-masked parity bits inside rate-1 and SPC nodes
  localparam int RNTI_JOBS            = 4;
  localparam int RNTI_A[RNTI_JOBS]    = '{134, 134, 20, 20};
  localparam int RNTI_E[RNTI_JOBS]    = '{218, 218, 100, 100};
  localparam int RNTI_TYPE[RNTI_JOBS] = '{NODE_SPC, NODE_R1, NODE_SPC, NODE_R1};

  // rate matching on either side of 16 K = 7 E
  localparam int SWITCH_K[4] = '{36, 64, 100, 164};

  // The slot's ring is aborted right after a split that another split of
  // the same node follows.
  task automatic abort_mid_node(input int list_log, input int skip, input int key);
    int tag;
    int id;
    int seen;
    int k;
    int quiet;
    int guard;
    int slot;
    int sent_before;
    bit found;

    sent_before = jobs_sent;
    forced_ring = SHM_RING_UCI;
    run_search("abort_mid_node", 64, 289, list_log, KIND_DCI, 100, 1'b1, 0, GOAL_FORK, key);
    forced_ring = -1;
    tag  = last_tag;
    slot = last_slot;
    if (jobs_sent == sent_before || !in_flight.exists(tag)) return;
    id = in_flight[tag].id;

    found = 1'b0;
    seen  = 0;
    guard = 0;
    while (!found && in_flight.exists(tag) && guard < JOB_TIMEOUT) begin
      @(posedge clk);
      #1;
      guard++;
      k = trace_pos.exists(tag) ? trace_pos[tag] : 0;
      if (k > seen) begin
        seen = k;
        if (scl_trace_more(id, k - 1) != 0) begin
          if (skip == 0) found = 1'b1;
          else skip--;
        end
      end
    end
    if (!found) begin
      errors++;
      $display("  abort_mid_node: no split with another one to follow was seen (list %0d)", 1 << list_log);
      wait_idle();
      return;
    end

    abort_ring(SHM_RING_UCI, quiet);
    midnode_aborts++;
    if (quiet > KILL_CYCLES || u_dut.busy || !status.slot_free[slot]) begin
      errors++;
      $display("  abort_mid_node: ring busy %0d cycles after the abort, decoding %0d, slot %0d free %0d", quiet,
               u_dut.busy, slot, status.slot_free[slot]);
    end
    run_job("after_abort_mid_node", 64, 289, list_log, KIND_DCI, 150, 1'b0, 0, 1, 0, 1'b0, key + 1);
    wait_idle();
  endtask

  task automatic node_tests();
    int stage;
    int r;
    int rnti0;
    int rnti1;
    int id;
    int mode[3];
    int e_switch[3];

    bitwise_rule = 1'b0;

    // every node type at every list size, decoded to the end
    for (int list_log = 0; list_log < 4; list_log++)
      for (int c = 0; c < NODE_JOBS; c++)
        run_job("node_types", NODE_A[c], NODE_E[c], list_log, KIND_DCI, 100, 1'b1, 0, 1, 0, 1'b0, 'h3100 + c);

    // several live paths with their own LLRs forking through one node
    for (int list_log = 1; list_log < 4; list_log++) begin
      run_search("node_fork", 64, 289, list_log, KIND_DCI, 100, 1'b1, 0, GOAL_FORK, 'h100 + list_log);
      run_search("node_fork", 140, 864, list_log, KIND_DCI, 0, 1'b1, 0, GOAL_FORK, 'h110 + list_log);
    end

    // SPC nodes with odd parity, equal magnitudes and zero LLRs in a node
    for (int list_log = 1; list_log < 4; list_log++) begin
      run_search("node_spc_odd", 64, 289, list_log, KIND_DCI, -300, 1'b1, 0, GOAL_SPC_ODD, 'h200 + list_log);
      run_search("node_ties", 134, 218, list_log, KIND_DCI, 0, 1'b1, 0, GOAL_TIES, 'h300 + list_log);
      run_search("node_zero_llr", 64, 289, list_log, KIND_DCI, 100, 1'b1, 0, GOAL_ZERO, 'h400 + list_log);
    end

    // all-maximum LLRs of both signs, repetition to saturation and zero LLRs
    for (int list_log = 0; list_log < 4; list_log++) begin
      run_job("max_minus", 140, 8192, list_log, KIND_ALL_MINUS, 0, 1'b1, 0, 1, 0, 1'b0, 'h0001);
      run_job("max_plus_punctured", 64, 289, list_log, KIND_ALL_PLUS, 0, 1'b1, 0, 1, 0, 1'b0, 'h0001);
      run_job("max_clean_repeated", 20, 4096, list_log, KIND_CLEAN_MAX, 0, 1'b0, 0, 1, 0, 1'b0, 'h0002);
      run_job("zero_llrs", 134, 218, list_log, KIND_ZERO, 0, list_log[0], 0, 1, 0, 1'b0, 'h0003);
    end

    // the last parity bit inside rate-1 and SPC nodes
    for (int c = 0; c < PARITY_JOBS; c++) begin
      r = scl_last_parity(PARITY_A[c], PARITY_E[c]);
      if (scl_parity_node(PARITY_A[c], PARITY_E[c], 1, r, stage) != PARITY_TYPE[c]) begin
        errors++;
        $display("  parity_in_node: the last parity bit of A=%0d E=%0d is not in a node of type %0d",
                 PARITY_A[c], PARITY_E[c], PARITY_TYPE[c]);
      end
      $display("Last parity bit p_%0d of A=%0d E=%0d: node type %0d of %0d leaves", r, PARITY_A[c], PARITY_E[c],
               PARITY_TYPE[c], 1 << stage);
      for (int list_log = 1; list_log < 4; list_log++)
        run_job("parity_in_node", PARITY_A[c], PARITY_E[c], list_log, (list_log == 2) ? KIND_NOISE : KIND_DCI,
                (list_log == 3) ? -100 : 200, 1'b0, 0, 1, 0, 1'b0, 'h700 + c);
    end

    // two RNTIs that differ only in the mask of a parity bit inside a node
    for (int c = 0; c < RNTI_JOBS; c++) begin
      r = -1;
      for (int p = 23; p >= 8; p--)
        if (scl_parity_node(RNTI_A[c], RNTI_E[c], 1, p, stage) == RNTI_TYPE[c]) r = p;
      if (r < 0) begin
        errors++;
        $display("  rnti_in_node: no masked parity bit of A=%0d E=%0d in a node of type %0d", RNTI_A[c],
                 RNTI_E[c], RNTI_TYPE[c]);
        continue;
      end
      void'(scl_parity_node(RNTI_A[c], RNTI_E[c], 1, r, stage));
      $display("RNTIs differing in the mask of p_%0d of A=%0d E=%0d: node type %0d of %0d leaves", r, RNTI_A[c],
               RNTI_E[c], RNTI_TYPE[c], 1 << stage);
      rnti0 = 'h3C5A;
      rnti1 = rnti0 ^ (1 << (23 - r));
      for (int list_log = 1; list_log < 4; list_log++)
        run_rnti_pair("rnti_in_node", RNTI_A[c], RNTI_E[c], list_log, 200, rnti0 | (rnti1 << 16), (c + list_log) % 2);
    end

    // Every path failed after a node, beside a job that hits, in both
    // orders, and early exit at the node that holds the last information bit
    for (int list_log = 1; list_log < 4; list_log++) begin
      if (list_log != 2)
        run_search("fail_at_node", 64, 289, list_log, KIND_NOISE, -500, 1'b0, 0, GOAL_FAIL_NODE, 'h500 + list_log);
      run_search("hit_beside_fail", 140, 864, list_log, KIND_DCI, 200, 1'b0, 0, GOAL_HIT, 'h510 + list_log);
      if (list_log == 2)
        run_search("fail_at_node", 64, 289, list_log, KIND_NOISE, -500, 1'b0, 0, GOAL_FAIL_NODE, 'h500 + list_log);
      run_search("ee_last_node", 64, 289, list_log, KIND_NOISE, -500, 1'b0, 0, GOAL_EE_LAST, 'h520 + list_log);
    end

    // puncturing and shortening on either side of 16 K = 7 E, and K = E
    foreach (SWITCH_K[i]) begin
      e_switch[0] = (16 * SWITCH_K[i] + 6) / 7;
      e_switch[1] = e_switch[0] - 1;
      e_switch[2] = SWITCH_K[i];
      for (int j = 0; j < 3; j++) begin
        id      = scl_job_create(SWITCH_K[i] - 24, e_switch[j], 1, 1, 0, 0, 1, 0, KIND_NOISE, 0, 1, 0, 0);
        mode[j] = scl_mode(id);
        scl_job_release(id);
        run_job("rm_switch", SWITCH_K[i] - 24, e_switch[j], (i + j) % 2 == 0 ? 1 : 3, KIND_DCI, 100 + 50 * j, 1'b0,
                0, 1, 0, 1'b0, 'h800 + 4 * i + j);
      end
      if (mode[0] != 1 || mode[1] != 2 || mode[2] == 1) begin
        errors++;
        $display("  rm_switch: K=%0d modes %0d %0d %0d at E %0d %0d %0d", SWITCH_K[i], mode[0], mode[1], mode[2],
                 e_switch[0], e_switch[1], e_switch[2]);
      end
    end
    wait_idle();

    // aborts between the splits of a node
    for (int list_log = 2; list_log < 4; list_log++) begin
      abort_mid_node(list_log, 0, 'h900 + 4 * list_log);
      abort_mid_node(list_log, $urandom_range(1, 4), 'h902 + 4 * list_log);
    end

    // FAST_DIS from job to job, the same frame under both rules
    for (int i = 0; i < 3; i++) begin
      int a  = (i == 0) ? 140 : (i == 1) ? 27 : 64;
      int e  = (i == 0) ? 864 : (i == 1) ? 98 : 289;
      int ll = (i == 0) ? 3 : (i == 1) ? 1 : 2;
      int twin;
      id   = scl_job_create(a, e, ll, 1, 'h2468, 0, i % 2, 0, KIND_DCI, 150, $urandom(), 0, 0);
      twin = scl_job_clone(id, i % 2, 0, 1);
      dispatch("rule_switch", id, KIND_DCI, 1'(i % 2), 0, 1, 1'b0, $urandom_range(0, SHM_RINGS - 1), 1'b0);
      dispatch("rule_switch", twin, KIND_DCI, 1'(i % 2), 0, 1, 1'b0, $urandom_range(0, SHM_RINGS - 1), 1'b0);
    end
    wait_idle();
  endtask

  // ===========================================================================
  // Moves
  // ===========================================================================

  task automatic wait_decoding(input int tag);
    int guard = 0;
    while (!(u_dut.busy && int'(u_dut.job.tag) == tag) && guard < JOB_TIMEOUT) begin
      @(negedge clk);
      guard++;
    end
  endtask

  // Waits until a job can move, sampled late in the cycle after every
  // driver has settled.
  task automatic wait_movable(input string name, input int limit);
    int guard = 0;
    @(negedge clk);
    #3;
    while (!status.movable && guard < limit) begin
      @(negedge clk);
      #3;
      guard++;
    end
    if (!status.movable) begin
      errors++;
      $display("  %s: no job could move within %0d cycles", name, limit);
    end
  endtask

  // one cycle of move, raised in the cycle in which the caller checked movable
  task automatic move_now();
    move_valid = 1'b1;
    @(negedge clk);
    move_valid = 1'b0;
  endtask

  // A long decode on one ring and a job loaded beside it on another. The
  // job beside is left to wait for movable.
  task automatic decode_and_wait(input string name, input int decode_ring, input int wait_ring,
                                 input bit llr_err, input int key);
    bitwise_rule = ~bitwise_rule;
    forced_ring  = decode_ring;
    run_job({name, "_decoding"}, 140, 864, 3, KIND_DCI, 300, 1'b1, 0, 1, 0, 1'b0, key);
    wait_decoding(last_tag);
    bitwise_rule = ~bitwise_rule;
    forced_ring  = wait_ring;
    run_job({name, "_waiting"}, 40, 432, 2, KIND_DCI, 300, 1'b0, 0, 1, 0, llr_err, key + 1);
    bitwise_rule = ~bitwise_rule;
    forced_ring  = -1;
  endtask

  task automatic move_tests();
    int quiet;
    int moves_before;
    int slot;

    moves_before = moves;

    // the loaded job beside a decode moves, at once or some cycles later
    for (int i = 0; i < 3; i++) begin
      decode_and_wait("move", SHM_RING_SEARCH, SHM_RING_PBCH, 1'b0, 'h0D00 + 2 * i);
      slot = last_slot;
      wait_movable("move", 200);
      repeat ((i == 0) ? 0 : $urandom_range(1, 40)) begin
        @(negedge clk);
        #3;
      end
      if (status.wait_slot != 1'(slot) || !status.active) begin
        errors++;
        $display("  move: wait slot %0d for a job in slot %0d, decoding %0d", status.wait_slot, slot,
                 status.active);
      end
      move_now();
      wait_idle();
    end

    // the same with its LLR fetch failed, no LLR error comes back here
    decode_and_wait("move_llr_err", SHM_RING_SEARCH, SHM_RING_SEARCH, 1'b1, 'h0D10);
    wait_movable("move_llr_err", 200);
    move_now();
    wait_idle();

    // with a result held in the result buffer
    hold_ready_low = 1'b1;
    held_done      = 0;
    forced_ring    = SHM_RING_UCI;
    run_job("move_held_result", 30, 300, 1, KIND_DCI, 300, 1'b0, 0, 1, 0, 1'b0, 'h0D20);
    forced_ring = -1;
    wait_held(1);
    decode_and_wait("move_held", SHM_RING_SEARCH, SHM_RING_PBCH, 1'b0, 'h0D21);
    wait_movable("move_held", 200);
    if (!res_valid) begin
      errors++;
      $display("  move_held: no result held when the job moved");
    end
    move_now();
    hold_ready_low = 1'b0;
    wait_idle();

    // In the cycle in which the decode beside ends the job cannot move. It
    // starts here in the next cycle instead.
    decode_and_wait("move_at_end", SHM_RING_SEARCH, SHM_RING_PBCH, 1'b0, 'h0D30);
    slot = last_slot;
    wait_movable("move_at_end", 200);
    wait_end("move_at_end");
    check_after_end("move_at_end", slot, 1, 1'b1);
    wait_idle();

    // An abort of the waiting job's ring, then of the decoding job's ring,
    // each while the job beside could move. Neither job moves, the waiting
    // job is dropped in the first case and decoded in the second.
    decode_and_wait("kill_waiting", SHM_RING_SEARCH, SHM_RING_UCI, 1'b0, 'h0D40);
    wait_movable("kill_waiting", 200);
    abort_ring(SHM_RING_UCI, quiet);
    if (quiet > KILL_CYCLES || !status.active) begin
      errors++;
      $display("  kill_waiting: ring busy %0d cycles after the abort, decoding %0d", quiet, status.active);
    end
    wait_idle();
    decode_and_wait("stop_decoding", SHM_RING_PBCH, SHM_RING_SEARCH, 1'b0, 'h0D50);
    wait_movable("stop_decoding", 200);
    abort_ring(SHM_RING_PBCH, quiet);
    if (quiet > KILL_CYCLES) begin
      errors++;
      $display("  stop_decoding: ring busy %0d cycles after the abort", quiet);
    end
    wait_idle();

    if (moves - moves_before != 5 || loading_beside == 0 || kill_beside == 0 || stop_beside == 0) begin
      errors++;
      $display("  moves: %0d moves, %0d cycles loading, %0d killed and %0d stopping beside a decode",
               moves - moves_before, loading_beside, kill_beside, stop_beside);
    end
  endtask

  // In the random phase one waiting job in eight moves, at a random point
  // of its wait.
  bit     move_random;
  int     move_decided;
  longint move_at;

  always @(negedge clk) begin
    #3;
    if (move_random && rst_ni && status.movable && !move_valid) begin
      if (slot_tag[status.wait_slot] != move_decided) begin
        move_decided = slot_tag[status.wait_slot];
        move_at      = ($urandom_range(0, 7) == 0) ? cycle + longint'($urandom_range(0, 300)) : -1;
      end
      if (move_at >= 0 && cycle >= move_at) begin
        move_at = -1;
        random_moves++;
        move_now();
      end
    end
  end

  // ===========================================================================
  // Start after a decode ends
  // ===========================================================================

  // returns in the last cycle of a decode, before the clock edge
  task automatic wait_end(input string name);
    int guard = 0;
    @(negedge clk);
    while (!u_dut.done && guard < JOB_TIMEOUT) begin
      @(negedge clk);
      guard++;
    end
    if (!u_dut.done) begin
      errors++;
      $display("  %s: no decode ended", name);
    end
  endtask

  // Called in the last cycle of a decode. The job in the slot is taken
  // delay cycles later, or not within four cycles for a delay of 0, and
  // decodes from the cycle after unless its LLR read failed.
  task automatic check_after_end(input string name, input int slot, input int delay, input bit decodes);
    #3;
    if (!status.active || status.movable) begin
      errors++;
      $display("  %s: decoding %0d movable %0d in the last cycle of the decode", name, status.active,
               status.movable);
    end
    for (int d = 1; d <= 4; d++) begin
      logic [SHM_SLOTS-1:0] taken;
      bit                   active;
      @(negedge clk);
      #3;
      taken  = (d == delay) ? SHM_SLOTS'(1) << slot : '0;
      active = (delay != 0) && decodes && (d > delay);
      if (status.taken != taken || status.active != active) begin
        errors++;
        $display("  %s: %0d cycles after the end taken %b decoding %0d, expected %b and %0d", name, d,
                 status.taken, status.active, taken, active);
      end
      if (active && d == delay + 1 && status.remaining == '0) begin
        errors++;
        $display("  %s: no predicted rest in the first cycle of the next decode", name);
      end
    end
  endtask

  task automatic check_quiet(input string name, input int quiet);
    if (quiet > KILL_CYCLES) begin
      errors++;
      $display("  %s: ring busy %0d cycles after the abort", name, quiet);
    end
  endtask

  task automatic end_tests();
    int quiet;
    int slot;
    int id;
    int starts_before;

    starts_before  = end_starts;
    ready_directed = 1'b1;
    res_ready      = 1'b1;

    // two loaded slots, under each rule
    for (int i = 0; i < 2; i++) begin
      decode_and_wait("end_next", SHM_RING_SEARCH, SHM_RING_PBCH, 1'b0, 'h0E00 + 2 * i);
      slot = last_slot;
      wait_end("end_next");
      check_after_end("end_next", slot, 1, 1'b1);
      wait_idle();
    end

    // One result held in the buffer. It is taken in the last cycle, so the
    // next job starts, or it stays and the buffer fills with the ending
    // result, so the next job waits for room.
    for (int i = 0; i < 2; i++) begin
      string name;
      name        = (i == 0) ? "end_held_taken" : "end_held_kept";
      res_ready   = 1'b0;
      forced_ring = SHM_RING_UCI;
      run_job(name, 30, 300, 1, KIND_DCI, 300, 1'b0, 0, 1, 0, 1'b0, 'h0E10 + 4 * i);
      forced_ring = -1;
      wait (res_valid);
      decode_and_wait(name, SHM_RING_SEARCH, SHM_RING_PBCH, 1'b0, 'h0E11 + 4 * i);
      slot = last_slot;
      wait_end(name);
      res_ready = (i == 0);
      check_after_end(name, slot, (i == 0) ? 1 : 0, 1'b1);
      res_ready = 1'b1;
      wait_idle();
    end

    // An abort in the last cycle, of the decoding job's ring, of the
    // waiting job's ring and of the ring of both. The decoding job gives no
    // result, and the waiting job starts only when its ring goes on.
    decode_and_wait("end_stop", SHM_RING_SEARCH, SHM_RING_PBCH, 1'b0, 'h0E20);
    slot = last_slot;
    wait_end("end_stop");
    fork
      abort_ring(SHM_RING_SEARCH, quiet, 1'b1);
      check_after_end("end_stop", slot, 1, 1'b1);
    join
    check_quiet("end_stop", quiet);
    wait_idle();
    decode_and_wait("end_kill", SHM_RING_SEARCH, SHM_RING_PBCH, 1'b0, 'h0E22);
    slot = last_slot;
    wait_end("end_kill");
    fork
      abort_ring(SHM_RING_PBCH, quiet, 1'b1);
      check_after_end("end_kill", slot, 0, 1'b0);
    join
    check_quiet("end_kill", quiet);
    wait_idle();
    decode_and_wait("end_kill_both", SHM_RING_UCI, SHM_RING_UCI, 1'b0, 'h0E24);
    slot = last_slot;
    wait_end("end_kill_both");
    fork
      abort_ring(SHM_RING_UCI, quiet, 1'b1);
      check_after_end("end_kill_both", slot, 0, 1'b0);
    join
    check_quiet("end_kill_both", quiet);
    wait_idle();

    // a failed LLR read beside is returned a cycle later, without a decode
    decode_and_wait("end_llr_err", SHM_RING_SEARCH, SHM_RING_SEARCH, 1'b1, 'h0E26);
    slot = last_slot;
    wait_end("end_llr_err");
    check_after_end("end_llr_err", slot, 2, 1'b0);
    wait_idle();

    // the last LLR row of the job beside lands in the last cycle
    forced_ring = SHM_RING_SEARCH;
    run_job("end_fill_decoding", 140, 864, 3, KIND_DCI, 300, 1'b1, 0, 1, 0, 1'b0, 'h0E28);
    wait_decoding(last_tag);
    forced_ring = -1;
    make_job(40, 432, 2, KIND_DCI, id);
    dispatch("end_fill", id, KIND_DCI, 1'b1, 0, 1, 1'b0, SHM_RING_PBCH, 1'b0, 1'b0);
    slot = last_slot;
    fork
      send_construction(id, 1'(slot), 1'b0);
      send_llrs(id, 1'(slot), 1'b0, 1'b1);
      begin
        wait_end("end_fill");
        check_after_end("end_fill", slot, 2, 1'b1);
      end
    join
    wait_idle();

    // PBCH beside PBCH, and PBCH beside a DCI decode
    run_pbch("end_pbch_decoding", 17, 1'b0, 3, 300, 1'b1, 0);
    wait_decoding(last_tag);
    run_pbch("end_pbch", 101, 1'b1, 2, 300, 1'b0, 0);
    slot = last_slot;
    wait_end("end_pbch");
    check_after_end("end_pbch", slot, 1, 1'b1);
    wait_idle();
    forced_ring = SHM_RING_SEARCH;
    run_job("end_dci_decoding", 140, 864, 3, KIND_DCI, 300, 1'b1, 0, 1, 0, 1'b0, 'h0E2A);
    forced_ring = -1;
    wait_decoding(last_tag);
    run_pbch("end_pbch_after_dci", 502, 1'b0, 3, 200, 1'b1, 0);
    slot = last_slot;
    wait_end("end_pbch_after_dci");
    check_after_end("end_pbch_after_dci", slot, 1, 1'b1);
    wait_idle();

    ready_directed = 1'b0;
    if (end_starts - starts_before != 5) begin
      errors++;
      $display("  end tests: %0d starts in the cycle after a decode ended, 5 expected", end_starts - starts_before);
    end
  endtask

  // ===========================================================================
  // Directed jobs
  // ===========================================================================

  task automatic directed_jobs();
    // noiseless sanity and the cycle target
    run_job("clean", 40, 864, 3, KIND_CLEAN, 0, 1'b1, 0, 1, 0, 1'b0, 'h1234);
    wait_idle();
    run_job("target", 140, 864, 3, KIND_DCI, 300, 1'b1, 0, 1, 0, 1'b0, 'hBEEF);
    wait_idle();

    // all-maximum LLRs, repetition to saturation
    run_job("all_plus", 12, 2560, 3, KIND_ALL_PLUS, 0, 1'b1, 0, 1, 0, 1'b0, 'h0001);
    run_job("all_minus", 12, 2560, 3, KIND_ALL_MINUS, 0, 1'b1, 0, 1, 0, 1'b0, 'h0001);
    run_job("all_minus_l1", 140, 8192, 0, KIND_ALL_MINUS, 0, 1'b1, 0, 1, 0, 1'b0, 'h0001);
    run_job("all_plus_l2", 64, 8192, 1, KIND_ALL_PLUS, 0, 1'b0, 0, 1, 0, 1'b0, 'h0001);

    // RNTIs that disagree on distributed CRC bits
    for (int i = 0; i < 8; i++)
      run_job("two_rnti", 20 + 13 * i, 864, 1 + i % 3, KIND_DCI, 100 + 50 * i, 1'b0, 0, 'b0011, i % 2, 1'b0,
              'h5A5A + i);
    for (int i = 0; i < 4; i++)
      run_job("four_rnti", 33 + 9 * i, 432, 3, KIND_DCI, 200, 1'b0, 0, 'b1111, 3 - i, 1'b0, 'hC0DE + i);

    // all paths failed
    for (int i = 0; i < 4; i++) begin
      run_job("noise_l1", 40, 864, 0, KIND_NOISE, -500, 1'b0, 0, 1, 0, 1'b0, i);
      run_job("noise_l1_eedis", 40, 864, 0, KIND_NOISE, -500, 1'b1, 0, 1, 0, 1'b0, i);
      run_job("noise_l4", 20, 256, 2, KIND_NOISE, -500, 1'b0, 0, 3, 0, 1'b0, i);
    end

    // list 2 with a wrong-signed CRC-bit LLR on the transmitted path
    for (int i = 0; i < 6; i++)
      run_job("crc_wrong_sign", 24 + 16 * i, 864, 1, KIND_CRC_WRONG, -100 + 40 * i, 1'b0, 0, 1, 0, 1'b0,
              'h7000 + i);

    // frames that the ranking rules decode differently
    for (int i = 0; i < RANK_COUNT; i++) run_case(i);

    // PBCH blocks of py3gpp, then random ones and noise
    for (int i = 0; i < PBCH_COUNT; i++) run_pbch_case(i, i % 4);
    for (int i = 0; i < 8; i++)
      run_pbch("pbch", $urandom_range(0, SHM_CELL_MAX), 1'(i % 2), i % 4, 100 + 30 * i, i % 3 == 0, 0);
    for (int i = 0; i < 4; i++)
      run_pbch("pbch_noise", $urandom_range(0, SHM_CELL_MAX), 1'(i / 2), 3, -3000, 1'b0, (i % 2 != 0) ? 400 : 0);
    wait_idle();
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================

  initial begin
    errors           = 0;
    spec_only        = 0;
    rank_cases       = 0;
    wrong_sign_jobs      = 0;
    wrong_sign_found     = 0;
    wrong_sign_found_alt = 0;
    jobs_sent        = 0;
    jobs_done        = 0;
    next_tag         = 0;
    noise_hits       = 0;
    noise_jobs_done  = 0;
    hits_total       = 0;
    target_cycles    = '{-1, -1};
    target_tb_cycles = '{-1, -1};
    target_k64_cycles  = -1;
    target_pbch_cycles = -1;
    bitwise_rule     = 1'b0;
    node_count_errors = 0;
    split_sorts      = 0;
    midnode_aborts   = 0;
    foreach (node_cover[l, t, st]) node_cover[l][t][st] = 0;
    foreach (fork_nodes[l]) begin
      fork_nodes[l]  = 0;
      moved_flips[l] = 0;
    end
    trace_sorts      = 0;
    trace_errors     = 0;
    sc_bits          = 0;
    pbch_hits        = 0;
    pbch_jobs        = 0;
    held_done        = 0;
    hold_ready_low   = 1'b0;
    ready_directed   = 1'b0;
    meet_log         = 1'b0;
    aborted_taken    = 0;
    aborted_wait     = 0;
    offer_open       = 1'b0;
    next_py3gpp      = 1'b0;
    ee_pairs         = 0;
    ee_pair_errors   = 0;
    ee_early         = 0;
    ee_early_over    = 0;
    ee_over_dis      = 0;
    ee_over_sorts    = 0;
    ee_stop_checked  = 0;
    abort            = '0;
    move_valid       = 1'b0;
    move_random      = 1'b0;
    move_decided     = -1;
    move_at          = -1;
    starts           = 0;
    end_starts       = 0;
    end_waits        = 0;
    llr_err_starts   = 0;
    moves            = 0;
    random_moves     = 0;
    movable_cycles   = 0;
    loading_beside   = 0;
    kill_beside      = 0;
    stop_beside      = 0;
    clear_status();
    foreach (mix_count[rule, n, l]) mix_count[rule][n][l] = 0;
    last_progress    = 0;
    job_valid        = 1'b0;
    job              = '0;
    cons_valid       = 1'b0;
    cons             = '0;
    llr_valid        = 1'b0;
    llr              = '0;
    res_ready        = 1'b0;

    rst_ni = 1'b0;
    repeat (5) @(posedge clk);
    rst_ni <= 1'b1;
    repeat (3) @(posedge clk);
    $display("tb_scl: BUILD=%0d", BUILD);

    // each directed job under the fast rule, then under the bitwise rule
    for (int rule = 0; rule < 2; rule++) begin
      bitwise_rule = 1'(rule);
      directed_jobs();
    end

    // cycle figures of the fast rule at K 64 and for PBCH
    bitwise_rule = 1'b0;
    run_job("target_k64", 40, 864, 3, KIND_DCI, 300, 1'b1, 0, 1, 0, 1'b0, 'hBEF0);
    wait_idle();
    run_pbch("target_pbch", 17, 1'b0, 3, 300, 1'b1, 0);
    wait_idle();

    node_tests();

    // abort, result handshake and move cases, the rule alternating from case to case
    abort_tests();
    meet_tests();
    move_tests();
    end_tests();

    // LLR fetch error, and N, list size and rule changing on the two slots
    for (int rule = 0; rule < 2; rule++) begin
      bitwise_rule = 1'(rule);
      run_job("llr_err", 40, 864, 3, KIND_DCI, 300, 1'b0, 0, 1, 0, 1'b1, 'h1111);
      run_job("after_err", 40, 864, 3, KIND_DCI, 300, 1'b0, 0, 1, 0, 1'b0, 'h1111);
    end
    for (int i = 0; i < 8; i++) begin
      bitwise_rule = 1'(i / 2 % 2);
      run_job("switch", 12 + 16 * i, (i % 2 != 0) ? 864 : 100 + 20 * i, i % 4, KIND_DCI, 200, i % 3 == 0, 0, 1, 0,
              1'b0, 'h2000 + i);
    end
    wait_idle();

    // early exit over N, list size and metric limit, each frame with early
    // exit on and off, half of them noise-only, under each rule
    for (int rule = 0; rule < 2; rule++) begin
      int key;
      bitwise_rule = 1'(rule);
      key = 1000 * rule;
      for (int n_log = 6; n_log <= 9; n_log++) begin
        for (int list_log = 0; list_log < 4; list_log++) begin
          for (int li = 0; li < 4; li++) begin
            int a, e, kind;
            a    = (n_log == 6) ? $urandom_range(1, 16) : $urandom_range(1, (n_log == 7) ? 60 : 140);
            e    = pick_e(a, n_log);
            kind = (key % 2 == 0) ? KIND_DCI : KIND_NOISE;
            run_ee_pair("ee_sweep", a, e, list_log, kind, $urandom_range(0, 400) - 100, EE_LIMITS[li], key, 1'b0);
            key++;
          end
        end
      end
      for (int i = 0; i < 8; i++) begin
        run_ee_pair("ee_sweep_pbch", 32, 864, i % 4, KIND_DCI, (i < 4) ? 100 : -3000, EE_LIMITS[i % 4], key,
                    1'b1);
        key++;
      end
    end
    wait_idle();

    // random jobs, some of them moved
    move_random = 1'b1;
    if (!$value$plusargs("jobs=%d", random_jobs)) random_jobs = RANDOM_JOBS;
    for (int i = 0; i < random_jobs; i++) begin
      int a, n_log, e, kind, list_log, rnti_en, tx_idx, limit;
      a        = $urandom_range(1, 140);
      n_log    = $urandom_range(6, 9);
      e        = pick_e(a, n_log);
      kind     = ($urandom_range(0, 9) < 6) ? KIND_DCI : (($urandom_range(0, 3) == 0) ? KIND_CLEAN : KIND_NOISE);
      list_log = $urandom_range(0, 3);
      rnti_en  = $urandom_range(1, 15);
      tx_idx   = 0;
      limit    = ($urandom_range(0, 2) == 0) ? 0 : $urandom_range(20, 600);
      while (!rnti_en[tx_idx]) tx_idx++;
      if (($urandom_range(0, 3) == 0)) begin
        for (int t = 3; t >= 0; t--) if (rnti_en[t]) tx_idx = t;
      end
      bitwise_rule = 1'($urandom_range(0, 1));
      run_job("random", a, e, list_log, kind, $urandom_range(0, 600) - 200, $urandom_range(0, 3) == 0, limit,
              rnti_en, tx_idx, $urandom_range(0, 24) == 0, $urandom_range(0, 65535));
    end

    wait_idle();
    move_random = 1'b0;

    // N = 64, short DCIs
    for (int i = 0; i < 20; i++) begin
      int a, e;
      a = $urandom_range(1, 16);
      e = ((a > 12) ? a : 12) + 24 + $urandom_range(0, 36 - (((a > 12) ? a : 12) - 12));
      bitwise_rule = 1'(i % 2);
      run_job("short", a, e, $urandom_range(0, 3), (i % 4 == 3) ? KIND_NOISE : KIND_DCI, $urandom_range(0, 500) - 100,
              i % 2 == 0, (i % 3 == 0) ? 0 : 120, $urandom_range(1, 15), 0, 1'b0, $urandom_range(0, 65535));
    end

    // noise-only K = 56 at list 8, no limit
    for (int i = 0; i < NOISE_JOBS; i++) begin
      bitwise_rule = 1'(i % 2);
      run_job("noise_k56", 32, 864, 3, KIND_NOISE, 0, 1'b0, 0, 1, 0, 1'b0, $urandom_range(0, 65535));
    end
    wait_idle();

    if (in_flight.num() != 0) begin
      errors++;
      $display("  %0d jobs never returned a result", in_flight.num());
    end

    // summary
    $display("Jobs %0d sent, %0d checked, %0d hits", jobs_sent, jobs_done, hits_total);
    $display("  %8s %6s %6s %6s %6s %6s", "rule", "N", "L=1", "L=2", "L=4", "L=8");
    for (int rule = 0; rule < 2; rule++)
      for (int n = 6; n <= 9; n++)
        $display("  %8s %6d %6d %6d %6d %6d", (rule == 0) ? "fast" : "bitwise", 1 << n, mix_count[rule][n][0],
                 mix_count[rule][n][1], mix_count[rule][n][2], mix_count[rule][n][3]);
    $display("Noise-only K=56 list 8 without limit: %0d hits in %0d jobs", noise_hits, noise_jobs_done);
    $display("N=512 K=164 list 8 EE_DIS, fast rule: %0d cycles reported, %0d cycles job to result, target %0d",
             target_cycles[0], target_tb_cycles[0], TARGET_FAST);
    $display("N=512 K=164 list 8 EE_DIS, bitwise rule: %0d cycles reported, %0d cycles job to result, target %0d",
             target_cycles[1], target_tb_cycles[1], TARGET_BIT);
    $display("Fast rule, list 8 EE_DIS: N=512 K=64 %0d cycles, PBCH %0d cycles", target_k64_cycles,
             target_pbch_cycles);
    $display("Nodes decoded whole, fast rule, by list size and leaves (2 4 8 16):");
    for (int list_log = 0; list_log < 4; list_log++)
      $display("  L=%0d  rate-0 %3d %3d %3d %3d  repetition %3d %3d %3d %3d  rate-1 %3d %3d %3d %3d  SPC %3d %3d %3d %3d",
               1 << list_log,
               node_cover[list_log][NODE_R0][1], node_cover[list_log][NODE_R0][2], node_cover[list_log][NODE_R0][3],
               node_cover[list_log][NODE_R0][4], node_cover[list_log][NODE_REP][1], node_cover[list_log][NODE_REP][2],
               node_cover[list_log][NODE_REP][3], node_cover[list_log][NODE_REP][4], node_cover[list_log][NODE_R1][1],
               node_cover[list_log][NODE_R1][2], node_cover[list_log][NODE_R1][3], node_cover[list_log][NODE_R1][4],
               node_cover[list_log][NODE_SPC][1], node_cover[list_log][NODE_SPC][2],
               node_cover[list_log][NODE_SPC][3], node_cover[list_log][NODE_SPC][4]);
    $display("Node splits compared: %0d; nodes forking from several entry paths at L=2, 4, 8: %0d %0d %0d, flips by a path out of its entry slot: %0d %0d %0d",
             split_sorts, fork_nodes[1], fork_nodes[2], fork_nodes[3], moved_flips[1], moved_flips[2],
             moved_flips[3]);
    $display("Aborts between the splits of a node: %0d", midnode_aborts);
    $display("Jobs whose result depends on ranking failed candidates last: %0d", rank_cases);
    $display("Wrong-signed CRC-bit LLR and rank-case frames: DCI found in %0d of %0d jobs, %0d under validity-first ranking",
             wrong_sign_found, wrong_sign_jobs, wrong_sign_found_alt);
    if (spec_only != 0)
      $display("%0d mismatches agree with validity-first ranking instead of the specification", spec_only);
    $display("Sorts compared with the model: %0d, list-1 decisions against SC: %0d, differing: %0d", trace_sorts,
             sc_bits, trace_errors);
    $display("PBCH: %0d hits in %0d jobs", pbch_hits, pbch_jobs);
    $display("Starts: %0d jobs taken, %0d of them LLR errors; %0d cycles movable, %0d moves (%0d random)",
             starts, llr_err_starts, movable_cycles, moves, random_moves);
    $display("Decode ends beside a job: %0d taken in the next cycle, %0d left waiting", end_starts, end_waits);
    if (llr_err_starts == 0 || random_moves == 0) begin
      errors++;
      $display("  no LLR error start or no random move");
    end
    $display("Early exit: %0d pairs with EE_DIS on and off, %0d differing, %0d early exits (%0d over the limit), %0d stop points checked",
             ee_pairs, ee_pair_errors, ee_early, ee_early_over, ee_stop_checked);
    $display("Above the metric limit: %0d sorts, %0d jobs with EE_DIS set", ee_over_sorts, ee_over_dis);
    if (ee_pairs < 64 || ee_early_over == 0 || ee_over_dis == 0 || ee_stop_checked == 0) begin
      errors++;
      $display("  the early-exit sweep did not reach every case");
    end
    if (trace_errors != 0) begin
      errors += trace_errors;
      $display("  %0d sorts differ from the model", trace_errors);
    end
    if (trace_sorts == 0 || sc_bits == 0 || pbch_jobs == 0) begin
      errors++;
      $display("  a comparison did not run");
    end
    if (noise_hits > 2) begin
      errors++;
      $display("  noise-only jobs hit more than twice");
    end
    if (target_cycles[0] < 0 || target_cycles[0] > TARGET_FAST) begin
      errors++;
      $display("  cycle target of the fast rule missed");
    end
    if (target_cycles[1] < 0 || target_cycles[1] > TARGET_BIT) begin
      errors++;
      $display("  cycle target of the bitwise rule missed");
    end

    // every node type reached at 2 and at 16 leaves (SPC at 4 and 16) at
    // every list size that decodes it whole, and none other at list 1
    for (int list_log = 0; list_log < 4; list_log++) begin
      for (int t = NODE_R0; t <= NODE_SPC; t++) begin
        int smallest;
        bit whole;
        smallest = (t == NODE_SPC) ? 2 : 1;
        whole    = (t == NODE_R0) || (list_log > 0);
        for (int stage = 1; stage <= SHM_NODE_LOG; stage++) begin
          bit wanted;
          wanted = whole && (stage == smallest || stage == SHM_NODE_LOG);
          if ((wanted && node_cover[list_log][t][stage] == 0) || (!whole && node_cover[list_log][t][stage] != 0)) begin
            errors++;
            $display("  node type %0d of %0d leaves at list %0d decoded whole %0d times", t, 1 << stage,
                     1 << list_log, node_cover[list_log][t][stage]);
          end
        end
      end
    end
    if (fork_nodes[1] == 0 || fork_nodes[2] == 0 || fork_nodes[3] == 0 || moved_flips[2] == 0
        || moved_flips[3] == 0 || split_sorts == 0 || midnode_aborts != 4) begin
      errors++;
      $display("  a node case was not reached");
    end
    if (node_count_errors != 0) begin
      errors += node_count_errors;
      $display("  %0d node counts or node types of the model differ from the specification", node_count_errors);
    end

    if (errors != 0) begin
      $display("FAIL %0d errors in %0d jobs", errors, jobs_done);
      $fatal(1, "FAIL tb_scl");
    end
    $display("PASS");
    $finish;
  end

endmodule
