// =============================================================================
// tb_search.sv
// Self-checking testbench for shm_search
// =============================================================================

module tb_search;
  import shm_pkg::*;

  // The checkers and models are testbench processes that update their own
  // bookkeeping at once, so they use blocking assignments on the clock and
  // counters that start from their declared values. The set and PBCH lists
  // are marked both by the drivers and by the completion checker.
  /* verilator lint_off BLKSEQ */
  /* verilator lint_off PROCASSINIT */
  /* verilator lint_off MULTIDRIVENPROC */

  parameter int BUILD = 0;

  localparam shm_cfg_t CFG = (BUILD == 0) ? SHM_CFG_LARGE : SHM_CFG_SMALL;
  localparam int NE = CFG.num_engines;
  localparam int Tags = 1 << SHM_WIN_W;
  localparam int Watchdog = 3_000_000;
  localparam int RandomSets = (BUILD == 0) ? 200 : 120;
  localparam int ResetAfter = 12;

  localparam logic [31:0] CandBase = 32'h1000_0000;
  localparam logic [31:0] LlrBase = 32'h4000_0000;
  localparam logic [31:0] HitBase = 32'h8000_0000;
  localparam logic [31:0] PbchLlrBase = 32'h2000_0000;
  localparam logic [31:0] PbchResBase = 32'hC000_0000;
  localparam int RandomPbch = (BUILD == 0) ? 160 : 100;
  localparam int AbortRounds = 6;

  // ===========================================================================
  // Clock, reset and watchdog
  // ===========================================================================

  logic clk = 1'b0;
  logic rst_ni = 1'b0;
  longint cycle = 0;
  int errors = 0;

  always #5 clk = !clk;

  function automatic void error(input string msg);
    errors++;
    $display("[%0d] ERROR %s", cycle, msg);
    if (errors > 20) begin
      $display("FAIL too many errors");
      $fatal(1, "errors");
    end
  endfunction

  // ===========================================================================
  // Device under test
  // ===========================================================================

  logic                                 set_valid;
  logic                                 set_ready;
  shm_set_desc_t                        set_desc;
  logic                                 cpl_valid;
  logic                                 cpl_ready;
  shm_cpl_req_t                         cpl;
  logic                                 rq_valid;
  logic                                 rq_ready;
  shm_dma_rd_req_t                      rq;
  logic                                 rs_valid;
  shm_dma_rd_rsp_t                      rs;
  logic                                 wq_valid;
  logic                                 wq_ready;
  shm_dma_wr_req_t                      wq;
  logic                                 wd_valid;
  logic                                 wd_ready;
  shm_dma_wr_dat_t                      wd;
  logic                                 ws_valid;
  shm_dma_wr_rsp_t                      ws;
  logic                                 job_valid  [NE];
  logic                                 job_ready  [NE];
  shm_slot_job_t                        job        [NE];
  logic                                 lk_valid;
  logic                                 lk_ready;
  shm_cons_key_t                        lk_key;
  logic            [    SHM_RING_W-1:0] lk_ring;
  logic            [   SHM_ENTRY_W-1:0] lk_entry;
  logic            [               3:0] ur_valid;
  logic            [3:0][SHM_ENTRY_W-1:0] ur_entry;
  logic                                 fl_valid;
  logic                                 fl_ready;
  shm_store_fill_t                      fl;
  logic                                 fl_done;
  logic                                 cq_valid;
  logic                                 cq_ready;
  shm_cons_req_t                        cq;
  logic                                 cw_valid;
  shm_cons_row_t                        cw;
  logic                                 sw_valid;
  shm_cons_wr_t                         sw;
  logic                                 rr_valid;
  logic                                 rr_ready;
  shm_rrec_req_t                        rr;
  logic                                 rb_valid;
  logic                                 rb_ready;
  shm_rrec_bind_t                       rb;
  logic                                 mv_valid;
  shm_rrec_move_t                       mv;
  logic                                 eng_move   [NE];
  logic                                 res_valid  [NE];
  logic                                 res_ready  [NE];
  shm_dec_result_t                      res        [NE];
  shm_eng_status_t                      eng_status [NE];
  logic                                 pb_valid;
  logic                                 pb_ready;
  shm_pbch_desc_t                       pb;
  logic            [SHM_RINGS-1:0][1:0] ring_prio;
  logic                                 pq_valid;
  logic                                 pq_ready;
  // the PBCH record writes carry no tag to check
  /* verilator lint_off UNUSEDSIGNAL */
  shm_dma_wr_req_t                      pq;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                 pd_valid;
  logic                                 pd_ready;
  shm_dma_wr_dat_t                      pd;
  logic                                 ps_valid;
  shm_dma_wr_rsp_t                      ps;
  logic            [SHM_RINGS-1:0]      abort = '0;
  logic            [SHM_RINGS-1:0]      busy;

  shm_search #(
      .CFG(CFG)
  ) dut (
      .clk                (clk),
      .rst_ni             (rst_ni),
      .set_valid_i        (set_valid),
      .set_ready_o        (set_ready),
      .set_i              (set_desc),
      .cpl_valid_o        (cpl_valid),
      .cpl_ready_i        (cpl_ready),
      .cpl_o              (cpl),
      .cand_rd_req_valid_o(rq_valid),
      .cand_rd_req_ready_i(rq_ready),
      .cand_rd_req_o      (rq),
      .cand_rd_rsp_valid_i(rs_valid),
      .cand_rd_rsp_i      (rs),
      .hit_wr_req_valid_o (wq_valid),
      .hit_wr_req_ready_i (wq_ready),
      .hit_wr_req_o       (wq),
      .hit_wr_dat_valid_o (wd_valid),
      .hit_wr_dat_ready_i (wd_ready),
      .hit_wr_dat_o       (wd),
      .hit_wr_rsp_valid_i (ws_valid),
      .hit_wr_rsp_i       (ws),
      .pbch_valid_i       (pb_valid),
      .pbch_ready_o       (pb_ready),
      .pbch_i             (pb),
      .ring_prio_i        (ring_prio),
      .pbch_wr_req_valid_o(pq_valid),
      .pbch_wr_req_ready_i(pq_ready),
      .pbch_wr_req_o      (pq),
      .pbch_wr_dat_valid_o(pd_valid),
      .pbch_wr_dat_ready_i(pd_ready),
      .pbch_wr_dat_o      (pd),
      .pbch_wr_rsp_valid_i(ps_valid),
      .pbch_wr_rsp_i      (ps),
      .abort_i            (abort),
      .busy_o             (busy),
      .job_valid_o        (job_valid),
      .job_ready_i        (job_ready),
      .job_o              (job),
      .look_valid_o       (lk_valid),
      .look_ready_i       (lk_ready),
      .look_key_o         (lk_key),
      .look_ring_o        (lk_ring),
      .look_entry_i       (lk_entry),
      .unref_valid_o      (ur_valid),
      .unref_entry_o      (ur_entry),
      .fill_valid_o       (fl_valid),
      .fill_ready_i       (fl_ready),
      .fill_o             (fl),
      .fill_done_i        (fl_done),
      .rrec_req_valid_o   (rr_valid),
      .rrec_req_ready_i   (rr_ready),
      .rrec_req_o         (rr),
      .rrec_bind_valid_o  (rb_valid),
      .rrec_bind_ready_i  (rb_ready),
      .rrec_bind_o        (rb),
      .rrec_move_valid_o  (mv_valid),
      .rrec_move_o        (mv),
      .eng_move_o         (eng_move),
      .res_valid_i        (res_valid),
      .res_ready_o        (res_ready),
      .res_i              (res),
      .eng_status_i       (eng_status)
  );

  // The construction store is the design's own. Its rows come from the
  // construction model below and go to the engine model.
  shm_cons_store #(
      .CFG(CFG)
  ) u_store (
      .clk             (clk),
      .rst_ni          (rst_ni),
      .look_valid_i    (lk_valid),
      .look_ready_o    (lk_ready),
      .look_key_i      (lk_key),
      .look_ring_i     (lk_ring),
      .look_entry_o    (lk_entry),
      .unref_valid_i   (ur_valid),
      .unref_entry_i   (ur_entry),
      .fill_valid_i    (fl_valid),
      .fill_ready_o    (fl_ready),
      .fill_i          (fl),
      .cons_req_valid_o(cq_valid),
      .cons_req_ready_i(cq_ready),
      .cons_req_o      (cq),
      .cons_wr_valid_i (cw_valid),
      .cons_wr_i       (cw),
      .wr_valid_o      (sw_valid),
      .wr_o            (sw)
  );

  assign fl_done = sw_valid && sw.last;

  // ===========================================================================
  // Test data
  // ===========================================================================

  // Class members are read through handles, which lint does not follow, and
  // the classes belong to this testbench alone.
  /* verilator lint_off UNUSEDSIGNAL */
  /* verilator lint_off DECLFILENAME */
  class outcome_c;
    shm_dec_status_e                 status;
    logic            [SHM_A_MAX-1:0] payload;
    logic            [         15:0] metric;
    logic            [          1:0] rnti_idx;
    bit                              early;
  endclass

  class pbch_c;
    int                     id;
    shm_pbch_desc_t         desc;
    outcome_c               o;
    bit                     write_err;
    bit                     abandoned;
    bit                     aborted;
    bit                     rsp_seen;
    logic           [127:0] exp_rec;
    shm_cpl_req_t           exp_cpl;
  endclass

  class set_c;
    int                    id;
    shm_set_desc_t         desc;
    int                    n;
    logic          [ 31:0] addr        [64];
    logic          [ 13:0] e           [64];
    logic          [  3:0] mask        [64];
    bit                    cand_err;
    int                    err_beat;
    int                    write_err_h;
    int                    hit_prob;
    int                    err_prob;
    bit                    abandoned;
    bit                    aborted;
    bit                    shared;
    // expectations
    logic          [255:0] exp_rec     [ $];
    shm_cpl_req_t          exp_cpl;
    int                    exp_jobs;
    // expansion index of each decoded job, and the jobs up to a failing one
    int                    order[logic       [53:0]];
    logic          [ 53:0] must_keys   [ $];
  endclass
  /* verilator lint_on DECLFILENAME */
  /* verilator lint_on UNUSEDSIGNAL */

  set_c             sets          [$];
  outcome_c         outcomes      [logic [53:0]];
  int               dispatched    [logic [69:0]];
  logic     [127:0] cand_mem      [logic [31:0]];
  bit               cand_err_at   [logic [31:0]];
  bit               hit_err_at    [logic [31:0]];
  int               next_h        [int];
  int               dispatch_count[int];

  function automatic logic [53:0] key_of(logic [31:0] addr, logic [13:0] e, logic [7:0] a);
    return {addr, e, a};
  endfunction

  // sets share LLR buffers, so a job is traced to its set by the RNTIs and limit
  int set_by_sig[logic [79:0]];

  function automatic logic [79:0] sig_of(logic [3:0][15:0] rnti, logic [15:0] limit);
    return {rnti, limit};
  endfunction

  // a job is traced by its RNTIs and limit alone
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic int set_of_job(shm_dec_job_t j);
    logic [79:0] sig;
    sig = sig_of(j.rnti, j.metric_limit);
    return set_by_sig.exists(sig) ? set_by_sig[sig] : -1;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ===========================================================================
  // Reference rules
  // ===========================================================================

  // code geometry written from the decoding rules, apart from the package
  function automatic int ref_n_log(int k, int e);
    int ce;
    int n1;
    int n2;
    int n;
    ce = $clog2(e);
    if ((8 * e <= 9 * (1 << (ce - 1))) && (16 * k < 9 * e)) n1 = ce - 1;
    else n1 = ce;
    n2 = $clog2(8 * k);
    n  = n1;
    if (n2 < n) n = n2;
    if (n > 9) n = 9;
    if (n < 5) n = 5;
    return n;
  endfunction

  function automatic shm_rm_mode_e ref_rm(int k, int e, int n_log);
    if (e >= (1 << n_log)) return SHM_RM_REPEAT;
    if (16 * k <= 7 * e) return SHM_RM_PUNCTURE;
    return SHM_RM_SHORTEN;
  endfunction

  function automatic int pad_of(int a);
    return (a < 12) ? 12 : a;
  endfunction

  function automatic logic [255:0] record_of(set_c s, logic [7:0] j, int size, outcome_c o);
    logic [255:0] r;
    int a;
    a = int'(s.desc.size_a[size]);
    r = '0;
    r[7:0] = j;
    r[9:8] = 2'(size);
    r[11:10] = o.rnti_idx;
    r[31:16] = s.desc.rnti[o.rnti_idx];
    r[47:32] = o.metric;
    r[55:48] = 8'(a);
    for (int i = 0; i < a; i++) r[64+i] = o.payload[i];
    return r;
  endfunction

  // expansion, skips, duplicates, errors, overflow and status precedence
  function automatic void expect_set(set_c s);
    bit seen[logic [53:0]];
    int skipped;
    int hits;
    bit overflow;
    bit write_err;
    bit failed;
    logic [15:0] fail_skipped;
    logic [7:0] fail_j;
    s.exp_rec.delete();
    s.exp_jobs = 0;
    s.order.delete();
    s.must_keys.delete();
    skipped = 0;
    hits = 0;
    overflow = 0;
    write_err = 0;
    failed = 0;
    fail_skipped = '0;
    fail_j = '0;
    for (int j = 0; j < s.n; j++) begin
      for (int z = 0; z < 4; z++) begin
        logic [53:0] key;
        int a;
        int k;
        if (!(s.desc.size_en[z] && s.mask[j][z])) continue;
        a   = int'(s.desc.size_a[z]);
        key = key_of(s.addr[j], s.e[j], 8'(a));
        if (seen.exists(key)) continue;
        seen[key] = 1;
        k = pad_of(a) + 24;
        if (s.e[j] == 0 || s.e[j] > 8192 || k > int'(s.e[j])) begin
          skipped++;
          continue;
        end
        s.order[key] = s.order.num();
        if (!failed) begin
          s.exp_jobs++;
          s.must_keys.push_back(key);
        end
        if (!outcomes.exists(key)) begin
          outcome_c o;
          int r;
          o = new;
          r = $urandom_range(0, 99);
          if (r < s.err_prob) o.status = SHM_DEC_LLR_ERR;
          else if (r < s.err_prob + s.hit_prob) o.status = SHM_DEC_HIT;
          else o.status = SHM_DEC_MISS;
          for (int w = 0; w < SHM_A_MAX; w += 32) begin
            o.payload[w+:32] = $urandom();
          end
          o.metric = 16'($urandom());
          o.early  = 1'($urandom_range(0, 1)) && (o.status == SHM_DEC_MISS);
          do o.rnti_idx = 2'($urandom_range(0, 3)); while (!s.desc.rnti_en[o.rnti_idx]);
          outcomes[key] = o;
        end
        // jobs after the failing one may still be sent, so they get outcomes too
        if (failed) continue;
        case (outcomes[key].status)
          SHM_DEC_LLR_ERR: begin
            failed = 1;
            fail_skipped = 16'(skipped);
            fail_j = 8'(j);
          end
          SHM_DEC_HIT: begin
            if (hits < int'(s.desc.hit_cap)) begin
              s.exp_rec.push_back(record_of(s, 8'(j), z, outcomes[key]));
              if (hits == s.write_err_h) write_err = 1;
              hits++;
            end else begin
              overflow = 1;
            end
          end
          default: ;
        endcase
      end
    end
    s.exp_cpl = '0;
    s.exp_cpl.job = s.desc.job;
    s.exp_cpl.count = 16'(hits);
    s.exp_cpl.skipped = 16'(skipped);
    s.exp_cpl.fail_idx = 8'hFF;
    if (s.cand_err) begin
      s.exp_rec.delete();
      s.must_keys.delete();
      s.exp_jobs = 0;
      s.exp_cpl.status = SHM_ST_READ_ERR;
      s.exp_cpl.count = '0;
      s.exp_cpl.skipped = '0;
    end else if (failed) begin
      s.exp_cpl.status   = SHM_ST_READ_ERR;
      s.exp_cpl.skipped  = fail_skipped;
      s.exp_cpl.fail_idx = fail_j;
    end else if (write_err) begin
      s.exp_cpl.status = SHM_ST_WRITE_ERR;
    end else if (overflow) begin
      s.exp_cpl.status = SHM_ST_OVERFLOW;
    end else begin
      s.exp_cpl.status = SHM_ST_OK;
    end
  endfunction

  // ===========================================================================
  // Set generation
  // ===========================================================================

  function automatic set_c new_set(int n, int hit_prob, int err_prob);
    set_c s;
    s = new;
    s.id = sets.size();
    s.n = n;
    s.desc = '0;
    s.desc.job.ring = 2'd0;
    s.desc.job.entry = 2'($urandom_range(0, 3));
    s.desc.cand_addr = CandBase + 32'(s.id) * 32'h1000;
    s.desc.cand_count = 7'(n);
    s.desc.hit_addr = HitBase + 32'(s.id) * 32'h1_0000;
    s.desc.hit_cap = 16'd256;
    s.desc.list_log = 2'($urandom_range(0, 3));
    {s.desc.fast_dis, s.desc.ee_dis} = 2'($urandom_range(0, 3));
    s.desc.rnti_en = 4'($urandom_range(1, 15));
    do begin
      s.desc.metric_limit = 16'($urandom());
      for (int t = 0; t < 4; t++) s.desc.rnti[t] = 16'($urandom());
    end while (set_by_sig.exists(
        sig_of(s.desc.rnti, s.desc.metric_limit)
    ));
    set_by_sig[sig_of(s.desc.rnti, s.desc.metric_limit)] = s.id;
    s.cand_err = 0;
    s.abandoned = 0;
    s.aborted = 0;
    s.shared = 0;
    s.err_beat = 0;
    s.write_err_h = -1;
    s.hit_prob = hit_prob;
    s.err_prob = err_prob;
    for (int j = 0; j < 64; j++) begin
      s.addr[j] = '0;
      s.e[j] = '0;
      s.mask[j] = '0;
    end
    return s;
  endfunction

  function automatic logic [31:0] llr_addr(set_c s, int slot);
    return LlrBase + (s.shared ? 32'h0 : 32'(s.id + 1) * 32'h1_0000) + 32'(slot) * 32'h400
        + 32'(slot % 5);
  endfunction

  // store the table, then the expectations
  function automatic void commit_set(set_c s);
    for (int j = 0; j < s.n; j++) begin
      logic [127:0] w;
      w = {$urandom(), $urandom(), $urandom(), $urandom()};
      w[31:0] = s.addr[j];
      w[45:32] = s.e[j];
      w[51:48] = s.mask[j];
      cand_mem[s.desc.cand_addr+32'(16*j)] = w;
    end
    if (s.cand_err) cand_err_at[s.desc.cand_addr+32'(16*s.err_beat)] = 1;
    if (s.write_err_h >= 0) hit_err_at[s.desc.hit_addr+32'(32*s.write_err_h)] = 1;
    expect_set(s);
    next_h[s.id] = 0;
    dispatch_count[s.id] = 0;
    sets.push_back(s);
  endfunction

  function automatic void random_set();
    set_c s;
    int   n;
    int   pool;
    int   kind;
    kind = $urandom_range(0, 9);
    n = (kind < 2) ? $urandom_range(33, 64) : $urandom_range(1, 16);
    s = new_set(n, $urandom_range(5, 60), (kind == 3) ? 8 : 0);
    s.shared = $urandom_range(0, 1) != 0;
    s.desc.size_en = 4'($urandom_range(1, 15));
    for (int z = 0; z < 4; z++) begin
      case ($urandom_range(
          0, 7
      ))
        0: s.desc.size_a[z] = 8'd6;
        1: s.desc.size_a[z] = 8'd10;
        2: s.desc.size_a[z] = 8'd12;
        3: s.desc.size_a[z] = 8'd140;
        4: s.desc.size_a[z] = 8'd100;
        default: s.desc.size_a[z] = 8'($urandom_range(1, 140));
      endcase
      if (!s.desc.size_en[z] && ($urandom_range(0, 1) != 0)) s.desc.size_a[z] = 8'd0;
    end
    pool = $urandom_range(1, 12);
    for (int j = 0; j < n; j++) begin
      int slot;
      slot = $urandom_range(0, pool - 1);
      s.addr[j] = llr_addr(s, slot);
      case ($urandom_range(
          0, 11
      ))
        0: s.e[j] = 14'd0;
        1: s.e[j] = 14'd8193;
        2: s.e[j] = 14'd16383;
        3: s.e[j] = 14'd108;
        4: s.e[j] = 14'd8192;
        5: s.e[j] = 14'($urandom_range(1, 200));
        6: s.e[j] = 14'(pad_of(int'(s.desc.size_a[$urandom_range(0, 3)])) + 24);
        7: s.e[j] = 14'(pad_of(int'(s.desc.size_a[$urandom_range(0, 3)])) + 23);
        default: s.e[j] = 14'(54 * (1 << (slot % 5)));
      endcase
      s.mask[j] = 4'($urandom_range(0, 15));
    end
    if ($urandom_range(0, 5) == 0) s.desc.hit_cap = 16'($urandom_range(0, 4));
    if ($urandom_range(0, 9) == 0) begin
      s.cand_err = 1;
      s.err_beat = $urandom_range(0, n - 1);
    end
    if ($urandom_range(0, 9) == 0) s.write_err_h = $urandom_range(0, 3);
    commit_set(s);
  endfunction

  function automatic void directed_sets();
    set_c s;

    // sizes 6 and 10 on one candidate, both hitting
    s = new_set(2, 100, 0);
    s.desc.size_en = 4'b0011;
    s.desc.size_a[0] = 8'd6;
    s.desc.size_a[1] = 8'd10;
    for (int j = 0; j < 2; j++) begin
      s.addr[j] = llr_addr(s, j);
      s.e[j] = 14'd108;
      s.mask[j] = 4'b0011;
    end
    commit_set(s);

    // K above E beside a valid size
    s = new_set(3, 50, 0);
    s.desc.size_en = 4'b0101;
    s.desc.size_a[0] = 8'd100;
    s.desc.size_a[2] = 8'd40;
    for (int j = 0; j < 3; j++) begin
      s.addr[j] = llr_addr(s, j);
      s.e[j] = 14'd108;
      s.mask[j] = 4'b0101;
    end
    commit_set(s);

    // duplicates across candidates and equal sizes within one
    s = new_set(8, 60, 0);
    s.desc.size_en = 4'b1111;
    s.desc.size_a = {8'd20, 8'd39, 8'd20, 8'd39};
    for (int j = 0; j < 8; j++) begin
      s.addr[j] = llr_addr(s, j % 3);
      s.e[j] = (j == 7) ? 14'd432 : 14'd216;
      s.mask[j] = 4'($urandom_range(1, 15));
    end
    commit_set(s);

    // overflow
    s = new_set(12, 100, 0);
    s.desc.size_en = 4'b0001;
    s.desc.size_a[0] = 8'd31;
    s.desc.hit_cap = 16'd5;
    for (int j = 0; j < 12; j++) begin
      s.addr[j] = llr_addr(s, j);
      s.e[j] = 14'd216;
      s.mask[j] = 4'b0001;
    end
    commit_set(s);

    // LLR error in the middle, later hits discarded
    s = new_set(16, 70, 0);
    s.desc.size_en = 4'b0011;
    s.desc.size_a[0] = 8'd40;
    s.desc.size_a[1] = 8'd120;
    for (int j = 0; j < 16; j++) begin
      s.addr[j] = llr_addr(s, j);
      s.e[j] = (j % 4 == 1) ? 14'd108 : 14'd432;
      s.mask[j] = 4'b0011;
    end
    begin
      outcome_c o;
      o = new;
      o.status = SHM_DEC_LLR_ERR;
      o.payload = '0;
      o.metric = '0;
      o.rnti_idx = '0;
      outcomes[key_of(s.addr[6], s.e[6], 8'd40)] = o;
    end
    commit_set(s);

    // candidate table read error, full table
    s = new_set(64, 50, 0);
    s.desc.size_en = 4'b0001;
    s.desc.size_a[0] = 8'd12;
    for (int j = 0; j < 64; j++) begin
      s.addr[j] = llr_addr(s, j);
      s.e[j] = 14'd864;
      s.mask[j] = 4'b0001;
    end
    s.cand_err = 1;
    s.err_beat = 40;
    commit_set(s);

    // largest set, 256 jobs
    s = new_set(64, 30, 0);
    s.desc.size_en = 4'b1111;
    s.desc.size_a = {8'd140, 8'd60, 8'd20, 8'd1};
    for (int j = 0; j < 64; j++) begin
      s.addr[j] = llr_addr(s, j);
      s.e[j]    = 14'd1000;
      s.mask[j] = 4'b1111;
    end
    commit_set(s);

    // every job skipped
    s = new_set(64, 0, 0);
    s.desc.size_en = 4'b1111;
    s.desc.size_a = {8'd140, 8'd60, 8'd20, 8'd1};
    for (int j = 0; j < 64; j++) begin
      s.addr[j] = llr_addr(s, j);
      s.e[j]    = (j % 2 == 0) ? 14'd0 : 14'd8193;
      s.mask[j] = 4'b1111;
    end
    commit_set(s);

    // no room for any hit, and an LLR error on the first job
    s = new_set(4, 100, 0);
    s.desc.size_en = 4'b0001;
    s.desc.size_a[0] = 8'd24;
    s.desc.hit_cap = 16'd0;
    for (int j = 0; j < 4; j++) begin
      s.addr[j] = llr_addr(s, j);
      s.e[j]    = 14'd96;
      s.mask[j] = 4'b0001;
    end
    commit_set(s);

    s = new_set(4, 100, 0);
    s.desc.size_en = 4'b0001;
    s.desc.size_a[0] = 8'd24;
    for (int j = 0; j < 4; j++) begin
      s.addr[j] = llr_addr(s, j);
      s.e[j]    = 14'd96;
      s.mask[j] = 4'b0001;
    end
    begin
      outcome_c o;
      o = new;
      o.status = SHM_DEC_LLR_ERR;
      o.payload = '0;
      o.metric = '0;
      o.rnti_idx = '0;
      outcomes[key_of(s.addr[0], s.e[0], 8'd24)] = o;
    end
    commit_set(s);

    // hit write error together with overflow
    s = new_set(6, 100, 0);
    s.desc.size_en = 4'b0001;
    s.desc.size_a[0] = 8'd64;
    s.desc.hit_cap = 16'd3;
    s.write_err_h = 1;
    for (int j = 0; j < 6; j++) begin
      s.addr[j] = llr_addr(s, j);
      s.e[j] = 14'd8192;
      s.mask[j] = 4'b0001;
    end
    commit_set(s);
  endfunction

  // ===========================================================================
  // PBCH jobs
  // ===========================================================================

  pbch_c pbchs[$];

  // record of section 4.5, field by field
  function automatic logic [127:0] pbch_record(pbch_c p);
    logic [127:0] r;
    r = '0;
    if (p.o.status == SHM_DEC_HIT) begin
      for (int i = 0; i < 24; i++) r[i] = p.o.payload[i];
      r[35] = p.o.payload[24];
      r[34] = p.o.payload[25];
      r[33] = p.o.payload[26];
      r[32] = p.o.payload[27];
      r[36] = p.o.payload[28];
      r[39] = p.o.payload[29];
      r[38] = p.o.payload[30];
      r[37] = p.o.payload[31];
      r[40] = 1'b1;
      r[63:48] = p.o.metric;
    end
    r[41] = p.o.early;
    return r;
  endfunction

  function automatic pbch_c new_pbch(shm_dec_status_e status, bit early, bit write_err);
    pbch_c p;
    p = new;
    p.id = pbchs.size();
    p.desc = '0;
    p.desc.job.ring = 2'd1;
    p.desc.job.entry = 2'($urandom_range(0, 3));
    p.desc.llr_addr = PbchLlrBase + 32'(p.id) * 32'h1000 + 32'(p.id % 7);
    p.desc.cell_id = 10'($urandom_range(0, 1007));
    p.desc.lmax64 = 1'($urandom_range(0, 1));
    p.desc.list_log = 2'($urandom_range(0, 3));
    {p.desc.fast_dis, p.desc.ee_dis} = 2'($urandom_range(0, 3));
    p.desc.metric_limit = 16'($urandom());
    p.desc.result_addr = PbchResBase + 32'(p.id) * 32'h20;
    p.o = new;
    p.o.status = status;
    for (int w = 0; w < SHM_A_MAX; w += 32) p.o.payload[w+:32] = $urandom();
    p.o.metric = 16'($urandom());
    p.o.rnti_idx = '0;
    p.o.early = early;
    p.write_err = write_err && (status != SHM_DEC_LLR_ERR);
    p.abandoned = 0;
    p.aborted = 0;
    p.rsp_seen = 0;
    p.exp_rec = pbch_record(p);
    p.exp_cpl = '0;
    p.exp_cpl.job = p.desc.job;
    p.exp_cpl.fail_idx = 8'hFF;
    if (status == SHM_DEC_LLR_ERR) begin
      p.exp_cpl.status = SHM_ST_READ_ERR;
    end else begin
      p.exp_cpl.status = p.write_err ? SHM_ST_WRITE_ERR : SHM_ST_OK;
      p.exp_cpl.count  = (status == SHM_DEC_HIT) ? 16'd1 : 16'd0;
    end
    outcomes[key_of(p.desc.llr_addr, 14'(SHM_PBCH_E), 8'(SHM_PBCH_A))] = p.o;
    pbchs.push_back(p);
    return p;
  endfunction

  function automatic void random_pbch();
    pbch_c p;
    int r;
    shm_dec_status_e st;
    r = $urandom_range(0, 99);
    st = (r < 10) ? SHM_DEC_LLR_ERR : (r < 55) ? SHM_DEC_HIT : SHM_DEC_MISS;
    p = new_pbch(st, (st == SHM_DEC_MISS) && ($urandom_range(0, 1) != 0),
                 $urandom_range(0, 9) == 0);
  endfunction

  function automatic void directed_pbch();
    pbch_c p;
    p = new_pbch(SHM_DEC_HIT, 0, 0);
    p.o.payload[31:0] = 32'hA5C3_0F96;
    p.exp_rec = pbch_record(p);
    p = new_pbch(SHM_DEC_HIT, 0, 0);
    p.o.payload[31:0] = 32'hFFFF_FFFF;
    p.o.metric = 16'hFFFF;
    p.exp_rec = pbch_record(p);
    p = new_pbch(SHM_DEC_MISS, 1, 0);
    p = new_pbch(SHM_DEC_MISS, 0, 0);
    p = new_pbch(SHM_DEC_LLR_ERR, 0, 0);
    p = new_pbch(SHM_DEC_HIT, 0, 1);
    p = new_pbch(SHM_DEC_MISS, 1, 1);
  endfunction

  // ===========================================================================
  // Set driver
  // ===========================================================================

  int set_next = 0;
  int set_gap = 0;
  bit set_hold = 0;
  int cpl_count = 0;
  int overlap = 0;

  always @(posedge clk) begin
    if (!rst_ni) begin
      set_valid <= 1'b0;
      set_desc  <= '0;
      set_gap = 0;
    end else begin
      if (set_valid && set_ready) begin
        if (set_next - cpl_count >= 1) overlap <= overlap + 1;
        set_next = set_next + 1;
        set_gap  = $urandom_range(0, 3) == 0 ? $urandom_range(0, 3000) : 0;
      end
      if (set_gap > 0) set_gap = set_gap - 1;
      // a set offered when its ring aborts never reaches the unit
      if (abort[0]) begin
        if (set_valid && !set_ready) begin
          sets[set_next].aborted = 1;
          set_next = set_next + 1;
        end
        set_valid <= 1'b0;
      end else if (!(set_valid && !set_ready)) begin
        if (set_next < sets.size() && set_gap == 0 && !set_hold) begin
          set_valid <= 1'b1;
          set_desc  <= sets[set_next].desc;
        end else begin
          set_valid <= 1'b0;
        end
      end
    end
  end

  // ===========================================================================
  // PBCH driver and ring priorities
  // ===========================================================================

  int pbch_next = 0;
  int pbch_gap = 0;
  int pbch_cpl_count = 0;
  bit pbch_hold = 0;
  bit pbch_fast = 0;

  // at most four jobs of a ring are open in the tracker
  always @(posedge clk) begin
    if (!rst_ni) begin
      pb_valid <= 1'b0;
      pb       <= '0;
      pbch_gap = 0;
    end else begin
      if (pb_valid && pb_ready) begin
        pbch_next = pbch_next + 1;
        pbch_gap = ($urandom_range(0, 3) == 0 && !pbch_fast) ? $urandom_range(0, 4000) :
            $urandom_range(0, 40);
      end
      if (pbch_gap > 0) pbch_gap = pbch_gap - 1;
      if (abort[1]) begin
        if (pb_valid && !pb_ready) begin
          pbchs[pbch_next].aborted = 1;
          pbch_next = pbch_next + 1;
        end
        pb_valid <= 1'b0;
      end else if (!(pb_valid && !pb_ready)) begin
        if (pbch_next < pbchs.size() && pbch_gap == 0 && !pbch_hold
            && (pbch_next - pbch_cpl_count) < 4) begin
          pb_valid <= 1'b1;
          pb       <= pbchs[pbch_next].desc;
        end else begin
          pb_valid <= 1'b0;
        end
      end
    end
  end

  int       prio_timer = 0;
  bit       prio_force = 0;
  bit [1:0] prio_forced    [2];

  always @(posedge clk) begin
    if (!rst_ni) begin
      ring_prio <= '0;
    end else if (prio_force) begin
      ring_prio[0] <= prio_forced[0];
      ring_prio[1] <= prio_forced[1];
    end else if (prio_timer == 0) begin
      for (int r = 0; r < SHM_RINGS; r++) ring_prio[r] <= 2'($urandom_range(0, 3));
      if ($urandom_range(0, 2) == 0) ring_prio[1] <= ring_prio[0];
      prio_timer = $urandom_range(200, 3000);
    end else begin
      prio_timer = prio_timer - 1;
    end
  end

  // ===========================================================================
  // PBCH result sink
  // ===========================================================================

  typedef struct {
    int     id;
    bit     err;
    longint at;
  } pbch_rsp_t;

  int        pwr_queue          [$];
  pbch_rsp_t prsp_queue         [$];
  int        pbch_records = 0;
  bit        pbch_rsp_stall = 0;

  localparam int Fields = 10;
  string field_name[Fields] = '{
      "BCH transport block",
      "word 0 reserved",
      "SFN bits 3 to 0",
      "half-frame bit",
      "bits a-bar 29 to 31",
      "HIT",
      "EARLY_EXIT",
      "word 1 reserved",
      "path metric",
      "words 2 and 3"
  };
  int field_lo[Fields] = '{0, 24, 32, 36, 37, 40, 41, 42, 48, 64};
  int field_width[Fields] = '{24, 8, 4, 1, 3, 1, 1, 6, 16, 64};

  function automatic void check_pbch_record(int id, logic [127:0] seen);
    logic [127:0] exp;
    exp = pbchs[id].exp_rec;
    for (int f = 0; f < Fields; f++) begin
      logic [127:0] mask;
      mask = (128'(1) << field_width[f]) - 128'(1);
      if ((((seen ^ exp) >> field_lo[f]) & mask) != '0)
        error($sformatf(
              "PBCH %0d record field %s: seen %h expected %h",
              id,
              field_name[f],
              (seen >> field_lo[f]) & mask,
              (exp >> field_lo[f]) & mask
              ));
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_ni) begin
      pq_ready <= 1'b0;
      pd_ready <= 1'b0;
      ps_valid <= 1'b0;
      ps       <= '0;
      pwr_queue.delete();
      prsp_queue.delete();
    end else begin
      pq_ready <= $urandom_range(0, 2) != 0;
      pd_ready <= $urandom_range(0, 2) != 0;
      if (pq_valid && pq_ready) begin
        int id;
        id = int'((pq.addr - PbchResBase) >> 5);
        if (pq.len != 16'd16 || pq.addr[4:0] != 0 || id < 0 || id >= pbchs.size()) begin
          error($sformatf("PBCH record write at %h length %0d", pq.addr, pq.len));
          id = -1;
        end else if (pbchs[id].o.status == SHM_DEC_LLR_ERR) begin
          error($sformatf("PBCH %0d record written after an LLR error", id));
        end
        pwr_queue.push_back(id);
      end
      if (pd_valid && pd_ready) begin
        if (!pd.last) error("PBCH record data without last");
        if (pwr_queue.size() == 0) begin
          error("PBCH record data before request");
        end else begin
          pbch_rsp_t p;
          p.id = pwr_queue.pop_front();
          if (p.id >= 0) check_pbch_record(p.id, pd.data);
          p.err = (p.id >= 0) && pbchs[p.id].write_err;
          p.at  = cycle + longint'($urandom_range(1, 80));
          prsp_queue.push_back(p);
          pbch_records++;
        end
      end
      ps_valid <= 1'b0;
      if (prsp_queue.size() > 0 && cycle >= prsp_queue[0].at && !pbch_rsp_stall) begin
        pbch_rsp_t p;
        p = prsp_queue.pop_front();
        ps_valid <= 1'b1;
        ps.tag   <= '0;
        ps.err   <= p.err;
        if (p.id >= 0) pbchs[p.id].rsp_seen = 1;
      end
    end
  end

  // ===========================================================================
  // Candidate table memory
  // ===========================================================================

  typedef struct {
    logic [31:0] addr;
    int          beats;
    logic [7:0]  tag;
    longint      start;
  } rd_req_t;

  rd_req_t rd_queue      [$];
  int      rd_beat = 0;
  bit      rd_failed = 0;

  always @(posedge clk) begin
    if (!rst_ni) begin
      rq_ready <= 1'b0;
      rs_valid <= 1'b0;
      rs       <= '0;
      rd_queue.delete();
      rd_beat   = 0;
      rd_failed = 0;
    end else begin
      rq_ready <= $urandom_range(0, 3) != 0;
      if (rq_valid && rq_ready) begin
        rd_req_t r;
        if (rq.len == 0 || rq.len[3:0] != 0 || rq.addr[3:0] != 0) error("candidate read shape");
        r.addr  = rq.addr;
        r.beats = int'(rq.len) / 16;
        r.tag   = rq.tag;
        r.start = cycle + longint'($urandom_range(2, 60));
        rd_queue.push_back(r);
      end
      rs_valid <= 1'b0;
      if (rd_queue.size() > 0 && cycle >= rd_queue[0].start && $urandom_range(0, 4) != 0) begin
        logic [31:0] a;
        a = rd_queue[0].addr + 32'(16 * rd_beat);
        if (cand_err_at.exists(a)) rd_failed = 1;
        rs_valid <= 1'b1;
        rs.data  <= cand_mem.exists(a) ? cand_mem[a] : {4{$urandom()}};
        rs.tag   <= rd_queue[0].tag;
        rs.err   <= rd_failed;
        rs.last  <= rd_beat == rd_queue[0].beats - 1;
        if (rd_beat == rd_queue[0].beats - 1) begin
          void'(rd_queue.pop_front());
          rd_beat   = 0;
          rd_failed = 0;
        end else begin
          rd_beat = rd_beat + 1;
        end
      end
    end
  end

  // ===========================================================================
  // Engines and slot preparation
  // ===========================================================================

  bit                              eng_busy              [NE]           [2];
  shm_dec_job_t                    eng_job               [NE]           [2];
  bit                              eng_cons              [NE]           [2];
  int                              eng_rows              [NE]           [2];
  bit                              eng_rrec              [NE]           [2];
  longint                          eng_ready             [NE]           [2];
  int                              eng_res_slot          [NE];
  bit                              in_engine             [Tags];
  int                              eng_linger            [NE];
  int                              tag_set               [Tags];
  bit                              eng_dead              [NE]           [2];
  int                              abort_age             [ 2];
  int                              abort_delay           [ 2];
  logic            [          1:0] eng_sees;
  int                              kills = 0;
  int                              late_results = 0;
  int                              dead_age              [NE]           [2];
  logic            [SHM_WIN_W-1:0] dead_tag              [NE]           [2];
  int                              slot_reuse = 0;
  int                              tag_reuse = 0;
  bit                              tag_was_held          [Tags];
  shm_dec_result_t                 res_q                 [NE];
  logic            [          1:0] res_ring_q            [NE];
  int                              res_aborted_age       [NE];
  int                              aborted_held = 0;
  int                              aborted_taken = 0;
  bit                              abort_on_result = 0;
  bit                              abort_from_result = 0;
  bit                              abort_late = 0;
  bit                              abort_cmd             [ 2] = '{0, 0};

  // The engine model sees an abort after a random delay of 0 to 3 cycles, so
  // results may still come around it. From then on, a result it holds for the
  // ring is marked aborted and its slot is free.
  function automatic bit sees(bit r);
    return abort[{1'b0, r}] && (abort_age[r] >= abort_delay[r]);
  endfunction

  always_comb begin
    for (int r = 0; r < 2; r++) eng_sees[r] = abort[r] && (abort_age[r] >= abort_delay[r]);
  end

  // ring of the last job that left a slot, killed or answered, during the
  // abort of its ring, or -1
  int last_kill_ring[NE][2];

  // tags held by an abort and allocated again while it lasts
  always @(posedge clk) begin
    if (!rst_ni) begin
      for (int t = 0; t < Tags; t++) tag_was_held[t] = 0;
      for (int g = 0; g < NE; g++) for (int z = 0; z < 2; z++) last_kill_ring[g][z] = -1;
    end else begin
      if (dut.u_window.alloc_valid_i && tag_was_held[dut.u_window.alloc_tag_o]) begin
        if (abort[0] || abort[1]) tag_reuse++;
        tag_was_held[dut.u_window.alloc_tag_o] = 0;
      end
      for (int t = 0; t < CFG.reorder_depth; t++) begin
        if (dut.u_window.held_q[t]) tag_was_held[t] = 1;
      end
      for (int g = 0; g < NE; g++) begin
        for (int z = 0; z < 2; z++) begin
          if (last_kill_ring[g][z] >= 0 && !abort[last_kill_ring[g][z]]) last_kill_ring[g][z] = -1;
        end
      end
    end
  end

  // a job of the ring in a slot whose fills are not all done, which the abort
  // will kill rather than let answer
  function automatic bit unfilled_job(int r);
    for (int g = 0; g < NE; g++) begin
      for (int z = 0; z < 2; z++) begin
        if (eng_busy[g][z] && int'(eng_job[g][z].ring) == r && !(eng_cons[g][z] && eng_rrec[g][z]))
          return 1;
      end
    end
    return 0;
  endfunction

  function automatic bit engine_quiet(int r);
    for (int g = 0; g < NE; g++) begin
      for (int z = 0; z < 2; z++) begin
        if (eng_busy[g][z] && int'(eng_job[g][z].ring) == r) return 0;
      end
    end
    return 1;
  endfunction
  int mixed_sets = 0;
  int lat_max = 200;

  // ===========================================================================
  // Decode state
  // ===========================================================================

  // An engine decodes one job at a time, the older loaded slot first, and
  // reports the rest of the decode predicted at its start. A third of the
  // decodes end early, as an early exit does, up to twice lat_max cycles
  // before the prediction.
  typedef struct {
    int pred;
    int run;
  } timing_t;

  bit              eng_decoding     [NE];
  bit              eng_slot         [NE];
  bit              eng_started      [NE] [2];
  longint          eng_since        [NE] [2];
  longint          eng_pred_end     [NE];
  logic      [1:0] eng_taken        [NE];
  bit              eng_moved        [NE];
  bit              hold_active      [NE];
  longint          hold_until       [NE];
  bit              linger_off = 0;
  timing_t         job_timing       [logic [53:0]];
  longint          start_after      [logic [53:0]];
  longint          abort_from       [ 2] = '{0, 0};
  bit              movable          [NE];
  logic     [15:0] eng_remaining    [NE];

  for (genvar g = 0; g < NE; g++) begin : g_engine
    assign job_ready[g] = !eng_busy[g][job[g].slot];

    // decoding, with a loaded job beside it, and neither ring aborting
    assign movable[g] = eng_decoding[g] && !abort[eng_job[g][eng_slot[g]].ring]
        && eng_busy[g][!eng_slot[g]] && eng_cons[g][!eng_slot[g]] && eng_rrec[g][!eng_slot[g]]
        && !eng_started[g][!eng_slot[g]] && !abort[eng_job[g][!eng_slot[g]].ring];

    always_comb begin
      if (!eng_decoding[g] || eng_pred_end[g] <= cycle) eng_remaining[g] = '0;
      else if (eng_pred_end[g] - cycle > 64'd65535) eng_remaining[g] = 16'hFFFF;
      else eng_remaining[g] = 16'(eng_pred_end[g] - cycle);
    end

    always_comb begin
      eng_status[g] = '0;
      eng_status[g].slot_free = {!eng_busy[g][1], !eng_busy[g][0]};
      // an engine may still report active for a few cycles after its result
      eng_status[g].active    = eng_decoding[g] || (eng_linger[g] > 0) || hold_active[g];
      eng_status[g].remaining = eng_remaining[g];
      eng_status[g].movable   = movable[g];
      eng_status[g].wait_slot = !eng_slot[g];
      eng_status[g].taken     = eng_taken[g];
      eng_status[g].moved     = eng_moved[g];
      res[g] = res_q[g];
      if (res_valid[g] && eng_sees[res_ring_q[g][0]]) res[g].aborted = 1'b1;
    end
  end

  // a decode job by set and key, PBCH jobs under a set number of their own
  function automatic logic [69:0] job_id(shm_dec_job_t j);
    logic [53:0] key;
    key = key_of(j.llr_addr, j.e, j.a);
    return j.pbch ? {16'hFFFF, key} : {16'(set_of_job(j)), key};
  endfunction

  int pbch_dispatched[int];

  // the search-set fields of a PBCH job are not defined
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic int pbch_of_job(shm_dec_job_t j);
    int id;
    id = int'((j.llr_addr - PbchLlrBase) >> 12);
    if (j.llr_addr < PbchLlrBase || id >= pbchs.size()) begin
      error($sformatf("unexpected PBCH job addr %h", j.llr_addr));
      return -1;
    end
    return id;
  endfunction

  function automatic void check_pbch_job(shm_dec_job_t j);
    int id;
    id = pbch_of_job(j);
    if (id < 0) return;
    if (j.ring != 2'd1 || j.cell_id != pbchs[id].desc.cell_id || j.lmax64 != pbchs[id].desc.lmax64
        || j.llr_addr != pbchs[id].desc.llr_addr || j.e != 14'd864 || j.a != 8'd32
        || j.a_pad != 8'd32 || j.k != 8'd56 || j.n_log != 4'd9 || j.rm_mode != SHM_RM_REPEAT
        || j.list_log != pbchs[id].desc.list_log || j.ee_dis != pbchs[id].desc.ee_dis
        || j.fast_dis != pbchs[id].desc.fast_dis
        || j.metric_limit != pbchs[id].desc.metric_limit || j.rnti_en != 4'b0001
        || j.rnti[0] != 16'h0)
      error($sformatf("PBCH %0d job fields", id));
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic void check_job(shm_dec_job_t j);
    logic [53:0] key;
    int id;
    int k;
    if (j.pbch) begin
      check_pbch_job(j);
      return;
    end
    if (j.ring != 2'd0 || j.cell_id != '0 || j.lmax64) error("search job ring or PBCH fields");
    key = key_of(j.llr_addr, j.e, j.a);
    id  = set_of_job(j);
    if (!outcomes.exists(key) || id < 0 || id >= sets.size()) begin
      error($sformatf("unexpected job addr %h e %0d a %0d", j.llr_addr, j.e, j.a));
      return;
    end
    k = pad_of(int'(j.a)) + 24;
    if (int'(j.k) != k || int'(j.a_pad) != pad_of(int'(j.a))) error("job k or a_pad");
    if (int'(j.n_log) != ref_n_log(k, int'(j.e)))
      error($sformatf("job n_log %0d for k %0d e %0d", j.n_log, k, j.e));
    if (j.rm_mode != ref_rm(k, int'(j.e), int'(j.n_log))) error("job rm_mode");
    if (j.list_log != sets[id].desc.list_log || j.rnti_en != sets[id].desc.rnti_en ||
        j.rnti != sets[id].desc.rnti || j.ee_dis != sets[id].desc.ee_dis ||
        j.fast_dis != sets[id].desc.fast_dis ||
        j.metric_limit != sets[id].desc.metric_limit)
      error("job set fields");
  endfunction

  // ===========================================================================
  // Rate recovery
  // ===========================================================================

  // A prefetch takes a buffer, which is freed when the LLRs of a bound job
  // are in its slot or when the read of a dropped job has returned. A bind
  // goes to the oldest prefetched job that is neither bound nor dropped.
  // With two engines the buffer is held from then on until the job starts,
  // because a move writes the same LLRs again into the new slot.
  typedef struct {
    shm_dec_job_t job;
    bit           bound;
    bit           dropped;
    bit           held;
    bit           gated;
    int           engine;
    int           slot;
    longint       read_at;
    longint       bound_at;
  } rbuf_t;

  rbuf_t               rbufs                          [ $];
  int                  rrec_buffers = CFG.llr_buffers;
  int                  rrec_buffers_min = 0;
  bit                  rrec_loose = 1;
  bit                  rrec_hold = 0;
  bit                  rrec_steady = 0;
  int                  rrec_quota = -1;
  bit                  bind_hold = 0;
  int                  bind_quota = -1;
  int                  rrec_lat = 150;
  bit                  bind_due                       [NE] [2];
  shm_dec_job_t        bind_job                       [NE] [2];
  int                  prefetches = 0;
  int                  binds = 0;
  int                  rrec_drops = 0;
  int                  unbound_max = 0;
  int                  held_max = 0;
  bit                  fill_armed = 0;
  int                  writes_out_age = 0;
  bit                  gate_armed = 0;
  bit                  gate_waiting = 0;
  logic         [53:0] gate_key;
  int                  gate_set = -1;

  function automatic int unbound_count(int r);
    int n;
    n = 0;
    foreach (rbufs[i])
    if (!rbufs[i].bound && !rbufs[i].dropped && (r < 0 || int'(rbufs[i].job.ring) == r)) n++;
    return n;
  endfunction

  // unbound jobs that the unit may still give a slot
  function automatic int live_unbound();
    int n;
    n = 0;
    foreach (rbufs[i])
    if (!rbufs[i].bound && !rbufs[i].dropped && !abort[rbufs[i].job.ring]) n++;
    return n;
  endfunction

  function automatic int held_count();
    int n;
    n = 0;
    foreach (rbufs[i]) if (rbufs[i].held) n++;
    return n;
  endfunction

  // a PBCH job in flight that will write a record, known by its key alone
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic bit writes_record(shm_dec_job_t j);
    logic [53:0] key;
    key = key_of(j.llr_addr, j.e, j.a);
    return j.pbch && outcomes.exists(key) && outcomes[key].status != SHM_DEC_LLR_ERR;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic bit pbch_record_due();
    for (int g = 0; g < NE; g++) begin
      for (int z = 0; z < 2; z++) if (eng_busy[g][z] && writes_record(eng_job[g][z])) return 1;
    end
    foreach (rbufs[i]) if (!rbufs[i].dropped && writes_record(rbufs[i].job)) return 1;
    return 0;
  endfunction

  function automatic void take_prefetch(shm_dec_job_t j);
    rbuf_t b;
    if (rr.ring != j.ring || rr.llr_addr != j.llr_addr || rr.e != j.e || rr.n_log != j.n_log
        || rr.rm_mode != j.rm_mode)
      error("prefetch request fields");
    if (abort[rr.ring]) error($sformatf("prefetch of ring %0d during its abort", rr.ring));
    b.job      = j;
    b.bound    = 0;
    b.dropped  = 0;
    b.held     = 0;
    b.gated    = 0;
    b.engine   = 0;
    b.slot     = 0;
    b.read_at  = cycle + longint'($urandom_range(2, rrec_lat));
    b.bound_at = 0;
    if (fill_armed && j.ring == 2'd1 && pbch_record_due()) begin
      b.gated    = 1;
      fill_armed = 0;
    end
    rbufs.push_back(b);
    prefetches++;
    if (rrec_quota > 0) rrec_quota--;
  endfunction

  function automatic void take_bind();
    int g;
    int z;
    g = int'(rb.engine);
    z = int'(rb.slot);
    if (bind_quota > 0) bind_quota--;
    foreach (rbufs[i]) begin
      if (!rbufs[i].bound && !rbufs[i].dropped) begin
        if (g >= NE || bind_due[g][z]) error($sformatf("bind to engine %0d slot %0d twice", g, z));
        rbufs[i].bound    = 1;
        rbufs[i].engine   = g;
        rbufs[i].slot     = z;
        rbufs[i].bound_at = cycle;
        if (g < NE) begin
          bind_due[g][z] = 1;
          bind_job[g][z] = rbufs[i].job;
        end
        binds++;
        return;
      end
    end
    error("bind with no prefetched job");
  endfunction

  // A move takes the held buffer of the slot that the job leaves and writes
  // its LLRs into the new slot, as after a bind.
  function automatic void take_move();
    int from_g;
    int from_z;
    int to_g;
    int to_z;
    int found;
    from_g = int'(mv.from.engine);
    from_z = int'(mv.from.slot);
    to_g   = int'(mv.to.engine);
    to_z   = int'(mv.to.slot);
    found  = -1;
    foreach (rbufs[i]) begin
      if (rbufs[i].held && rbufs[i].engine == from_g && rbufs[i].slot == from_z) begin
        if (found >= 0)
          error($sformatf("two buffers held for engine %0d slot %0d", from_g, from_z));
        found = i;
      end
    end
    if (found < 0) begin
      error($sformatf("move from engine %0d slot %0d with no buffer held", from_g, from_z));
      return;
    end
    if (from_g >= NE || to_g >= NE) begin
      error($sformatf("move from engine %0d to engine %0d", from_g, to_g));
      return;
    end
    if (rbufs[found].job != eng_job[from_g][from_z])
      error($sformatf("buffer of engine %0d slot %0d held for another job", from_g, from_z));
    if (bind_due[to_g][to_z])
      error($sformatf("move to engine %0d slot %0d beside a bind", to_g, to_z));
    rbufs[found].held     = 0;
    rbufs[found].engine   = to_g;
    rbufs[found].slot     = to_z;
    rbufs[found].bound_at = cycle;
    bind_due[to_g][to_z]  = 1;
    bind_job[to_g][to_z]  = rbufs[found].job;
  endfunction

  // the buffer held for a slot is freed when its job starts or is dropped
  function automatic void release_held(int g, int z);
    for (int i = rbufs.size() - 1; i >= 0; i--) begin
      if (rbufs[i].held && rbufs[i].engine == g && rbufs[i].slot == z) rbufs.delete(i);
    end
  endfunction

  // Now and then rate recovery has more buffers than the unit may fill, so
  // that the unit's own bound is what holds the prefetches back.
  always @(posedge clk) begin
    if (cycle % 4000 == 0) begin
      rrec_buffers = (rrec_loose && rrec_buffers == CFG.llr_buffers) ? CFG.llr_buffers + 3 :
          CFG.llr_buffers;
    end
  end

  // ===========================================================================
  // Moves
  // ===========================================================================

  typedef struct {
    longint      at;
    int          from;
    int          to;
    logic [69:0] job;
  } move_t;

  move_t       move_log         [$];
  int          moved_to         [logic [69:0]];
  int          starts_at_move   [logic [69:0]];
  int          eng_starts       [NE];
  int          started_on       [logic [69:0]];
  longint      started_at       [logic [69:0]];
  int          starts = 0;
  int          moves_deferred = 0;

  localparam int MoveMin = 128;

  // idle as the unit sees it, with a killed slot busy until the unit frees it
  // and no result left to take
  function automatic bit target_idle(int g);
    bit idle;
    idle = 1;
    for (int e = 0; e < NE; e++) begin
      if (e != g) continue;
      if (eng_status[e].active || res_valid[e]) idle = 0;
      for (int z = 0; z < 2; z++) begin
        if (eng_busy[e][z] || (eng_dead[e][z] && dut.u_dispatch.busy_q[e][z])) idle = 0;
      end
    end
    return idle;
  endfunction

  // A waiting job moves in every cycle in which its engine reports it
  // movable with more than MoveMin cycles left, the other engine is idle and
  // no prefetched job waits for a slot. The job register and the construction
  // queue can hold a move back for a cycle, which is counted.
  function automatic void check_move();
    int from;
    from = -1;
    for (int g = 0; g < NE; g++) begin
      if (eng_move[g]) begin
        if (from >= 0) error("two moves in one cycle");
        from = g;
      end
    end
    if (NE == 1) begin
      if (mv_valid || from >= 0) error("move raised with one engine");
      return;
    end
    if (mv_valid != (from >= 0)) error("move to rate recovery and to the engine disagree");
    for (int g = 0; g < NE; g++) begin
      bit want;
      want = movable[g] && eng_remaining[g] > 16'(MoveMin) && target_idle(NE - 1 - g)
          && live_unbound() == 0;
      if (from == g && !want)
        error($sformatf(
              "move from engine %0d: movable %0d, %0d cycles left, target idle %0d, %0d unbound",
              g, movable[g], eng_remaining[g], target_idle(NE - 1 - g), live_unbound()));
      if (want && from != g) begin
        if (dut.u_dispatch.out_valid_q || !fl_ready) moves_deferred++;
        else
          error($sformatf("job waiting in engine %0d not moved to idle engine %0d", g, NE - 1 - g));
      end
    end
    if (from < 0) return;
    if (int'(mv.from.engine) != from || mv.from.slot != !eng_slot[from])
      error($sformatf("move from engine %0d names engine %0d slot %0d", from, mv.from.engine,
                      mv.from.slot));
    if (int'(mv.to.engine) != NE - 1 - from || mv.to.slot != 1'b0)
      error($sformatf("move to engine %0d slot %0d", mv.to.engine, mv.to.slot));
    begin
      move_t m;
      m.at   = cycle;
      m.from = from;
      m.to   = NE - 1 - from;
      m.job  = job_id(eng_job[from][!eng_slot[from]]);
      // a job moves back only once the engine that took it has started another
      if (moved_to.exists(m.job) && eng_starts[from] == starts_at_move[m.job])
        error("job moved back before its engine started another");
      moved_to[m.job]       = m.to;
      starts_at_move[m.job] = eng_starts[m.to];
      move_log.push_back(m);
    end
  endfunction

  function automatic void note_start(int g, shm_dec_job_t j);
    logic [69:0] id;
    id = job_id(j);
    if (started_on.exists(id))
      error($sformatf("job tag %0d started on engine %0d after engine %0d", j.tag, g,
                      started_on[id]));
    if (moved_to.exists(id) && moved_to[id] != g)
      error($sformatf("moved job tag %0d started on engine %0d, not %0d", j.tag, g, moved_to[id]));
    started_on[id] = g;
    started_at[id] = cycle;
    starts++;
    for (int e = 0; e < NE; e++) if (e == g) eng_starts[e]++;
  endfunction

  // ===========================================================================
  // Construction model and store traffic
  // ===========================================================================

  // The model takes one request at a time and, after a random delay, sends
  // the interleaver rows, the parameter row and one role row per 16 leaves.
  // Every row carries its key and position, so a slot shows which
  // construction reached it.
  typedef logic [$bits(shm_cons_key_t)-1:0] key_bits_t;

  // The model reads only the fields of a job that name its construction,
  // and a slot row is compared without the entry that it does not carry.
  /* verilator lint_off UNUSEDSIGNAL */

  function automatic shm_cons_key_t job_key(shm_dec_job_t j);
    shm_cons_key_t key;
    key         = '0;
    key.k       = j.k;
    key.e       = j.e;
    key.n_log   = j.n_log;
    key.rm_mode = j.rm_mode;
    key.a       = j.a;
    key.a_pad   = j.a_pad;
    key.crc_dci = !j.pbch;
    return key;
  endfunction

  function automatic int ilv_rows_of(shm_cons_key_t key);
    return 1 + int'(key.n_log) % 3;
  endfunction

  function automatic int rows_of(shm_cons_key_t key);
    return ilv_rows_of(key) + 1 + (1 << int'(key.n_log)) / 16;
  endfunction

  function automatic shm_cons_row_t model_row(shm_cons_key_t key, int entry, int pos);
    shm_cons_row_t r;
    int            ilv;
    ilv      = ilv_rows_of(key);
    r        = '0;
    r.entry  = SHM_ENTRY_W'(entry);
    r.encode = 1'b0;
    if (pos < ilv) begin
      r.kind = SHM_CONS_ILV;
      r.row  = SHM_ROW_W'(pos);
    end else if (pos == ilv) begin
      r.kind = SHM_CONS_PARAM;
      r.row  = '0;
    end else begin
      r.kind = SHM_CONS_ROLE;
      r.row  = SHM_ROW_W'(pos - ilv - 1);
    end
    r.data = $bits(r.data)'({8'(pos), key});
    r.last = pos == rows_of(key) - 1;
    return r;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  shm_cons_row_t cons_rows      [$];
  longint        cons_at = 0;
  int            cons_requests = 0;
  int            cons_of_key    [key_bits_t];
  int            look_entry_of  [logic [69:0]];
  int            lookups = 0;
  int            look_stalls = 0;
  int            fills = 0;
  int            refills = 0;
  bit            refilled       [logic [69:0]];
  int            fills_out      [2] = '{0, 0};
  bit            fill_ring      [$];

  // Reset is taken as the construction unit takes it, at once, so that no
  // row formed in the cycle of the reset reaches the store after it.
  always @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      cq_ready <= 1'b0;
      cw_valid <= 1'b0;
      cons_rows.delete();
    end else begin
      cw_valid <= 1'b0;
      if (cq_valid && cq_ready) begin
        shm_cons_key_t key;
        if (cq.encode || !cq.ilv_en || cq.n_pc != '0 || cq.n_pc_wm
            || int'(cq.entry) >= CFG.cons_entries)
          error("construction request fields");
        key         = '0;
        key.k       = SHM_DEC_K_W'(cq.k);
        key.e       = cq.e;
        key.n_log   = cq.n_log;
        key.rm_mode = cq.rm_mode;
        key.a       = cq.a;
        key.a_pad   = cq.a_pad;
        key.crc_dci = cq.crc_dci;
        for (int pos = 0; pos < rows_of(key); pos++) begin
          cons_rows.push_back(model_row(key, int'(cq.entry), pos));
        end
        cons_at = cycle + longint'($urandom_range(2, 30));
        cons_requests++;
        cons_of_key[key_bits_t'(key)]++;
      end
      if (cons_rows.size() > 0 && cycle >= cons_at && $urandom_range(0, 7) != 0) begin
        cw_valid <= 1'b1;
        cw       <= cons_rows.pop_front();
      end
      cq_ready <= cons_rows.size() == 0 && $urandom_range(0, 2) != 0;
    end
  end

  // Every prefetch looks its job up in the store, and the job keeps the
  // entry it was given.
  function automatic void check_lookup(shm_dec_job_t j);
    if (!(lk_valid && lk_ready)) error("prefetch without a store lookup");
    if (lk_key != job_key(j) || lk_ring != j.ring)
      error($sformatf("lookup of job tag %0d with another key or ring", j.tag));
    look_entry_of[job_id(j)] = int'(lk_entry);
    lookups++;
  endfunction

  // A fill goes with the job that an engine takes, from the job's entry,
  // also after a move.
  function automatic void check_fill();
    int          g;
    logic [69:0] id;
    g = -1;
    for (int e = 0; e < NE; e++) if (job_valid[e] && job_ready[e]) g = e;
    if (fl_valid != (g >= 0)) error("store fill and job handshake disagree");
    if (!fl_valid || g < 0) return;
    if (!fl_ready) error("store fill offered while the store's queue is full");
    id = job_id(job[g].job);
    if (int'(fl.engine) != g || fl.slot != job[g].slot)
      error($sformatf("store fill to engine %0d slot %0d for a job taken by engine %0d slot %0d",
                      fl.engine, fl.slot, g, job[g].slot));
    if (!look_entry_of.exists(id) || int'(fl.entry) != look_entry_of[id])
      error($sformatf("store fill of job tag %0d from entry %0d, not the one it looked up",
                      job[g].job.tag, fl.entry));
    fills++;
    fills_out[job[g].job.ring[0]]++;
    fill_ring.push_back(job[g].job.ring[0]);
    if (moved_to.exists(id) && moved_to[id] == g) begin
      refills++;
      refilled[id] = 1;
    end
  endfunction

  function automatic int store_refs();
    int n;
    n = 0;
    for (int x = 0; x < CFG.cons_entries; x++) n += int'(u_store.refs_q[x]);
    return n;
  endfunction

  function automatic int store_pins();
    int n;
    n = 0;
    for (int x = 0; x < CFG.cons_entries; x++) n += int'(u_store.pins_q[x]);
    return n;
  endfunction

  // ===========================================================================
  // Engine and rate-recovery model
  // ===========================================================================

  always @(posedge clk) begin
    if (!rst_ni) begin
      fills_out[0] = 0;
      fills_out[1] = 0;
      fill_ring.delete();
      for (int g = 0; g < NE; g++) begin
        res_valid[g]    <= 1'b0;
        res_q[g]        <= '0;
        res_ring_q[g]   <= '0;
        eng_linger[g]   <= 0;
        eng_decoding[g] <= 1'b0;
        eng_slot[g]     <= 1'b0;
        eng_pred_end[g] <= 0;
        eng_taken[g]    <= '0;
        eng_moved[g]    <= 1'b0;
        hold_active[g]  <= 1'b0;
        eng_res_slot[g] = 0;
        res_aborted_age[g] = 0;
        for (int z = 0; z < 2; z++) begin
          eng_busy[g][z]    <= 1'b0;
          eng_cons[g][z]    <= 1'b0;
          eng_rrec[g][z]    <= 1'b0;
          eng_ready[g][z]   <= 0;
          eng_dead[g][z]    <= 1'b0;
          eng_started[g][z] <= 1'b0;
          dead_age[g][z] = 0;
          eng_rows[g][z] = 0;
        end
      end
      for (int t = 0; t < Tags; t++) in_engine[t] = 0;
      rr_ready <= 1'b0;
      rb_ready <= 1'b0;
      rbufs.delete();
      gate_waiting = 0;
      for (int g = 0; g < NE; g++) for (int z = 0; z < 2; z++) bind_due[g][z] = 0;
      for (int r = 0; r < 2; r++) begin
        abort_age[r]   = 0;
        abort_delay[r] = 0;
      end
    end else begin
      // unbound jobs of an aborting ring are dropped before any bind, and
      // buffers held for the ring are freed
      for (int r = 0; r < 2; r++) begin
        if (abort[r]) begin
          foreach (rbufs[i]) begin
            if (!rbufs[i].bound && !rbufs[i].dropped && int'(rbufs[i].job.ring) == r) begin
              rbufs[i].dropped = 1;
              rrec_drops++;
            end
          end
          for (int i = rbufs.size() - 1; i >= 0; i--) begin
            if (rbufs[i].held && int'(rbufs[i].job.ring) == r) rbufs.delete(i);
          end
        end
      end
      if (rr_valid && !rr_ready) error("prefetch request offered while rate recovery is not ready");
      if (rb_valid && !rb_ready) error("bind offered while rate recovery is not ready");
      check_move();
      check_fill();
      if (lk_valid && !lk_ready) look_stalls++;
      if ((lk_valid && lk_ready) != (rr_valid && rr_ready))
        error("store lookup and prefetch taken apart");
      if (rr_valid && rr_ready) begin
        check_lookup(dut.u_dispatch.fetch_job);
        take_prefetch(dut.u_dispatch.fetch_job);
        if (gate_armed && !dut.u_dispatch.fetch_job.pbch && key_of(
                rr.llr_addr, rr.e, dut.u_dispatch.fetch_job.a
            ) == gate_key && set_of_job(
                dut.u_dispatch.fetch_job
            ) == gate_set) begin
          gate_armed   = 0;
          gate_waiting = 1;
        end
      end
      if (rb_valid && rb_ready) take_bind();
      if (mv_valid) take_move();
      if (unbound_count(-1) > CFG.llr_buffers)
        error($sformatf("%0d prefetched jobs unbound", unbound_count(-1)));
      if (unbound_count(-1) > unbound_max) unbound_max = unbound_count(-1);
      if (held_count() > held_max) held_max = held_count();

      // LLRs reach a bound slot once read and after the engine took the job
      writes_out_age = (pwr_queue.size() > 0 || prsp_queue.size() > 0) ? writes_out_age + 1 : 0;
      for (int i = rbufs.size() - 1; i >= 0; i--) begin
        bit due;
        due = rbufs[i].bound && !rbufs[i].held && cycle >= rbufs[i].read_at
            && cycle >= rbufs[i].bound_at + 3
            && !(rbufs[i].gated && writes_out_age < 4 && cycle < rbufs[i].read_at + 5000);
        if (rbufs[i].dropped && cycle >= rbufs[i].read_at) begin
          rbufs.delete(i);
        end else if (due) begin
          int g;
          int z;
          g = rbufs[i].engine;
          z = rbufs[i].slot;
          if (g < NE) begin
            if (!eng_busy[g][z] || eng_job[g][z].tag != rbufs[i].job.tag)
              error($sformatf("bound engine %0d slot %0d does not hold its job", g, z));
            eng_rrec[g][z] <= 1'b1;
          end
          if (NE > 1) rbufs[i].held = 1;
          else rbufs.delete(i);
        end
      end

      rr_ready <= !rrec_hold && !gate_waiting && rrec_quota != 0
          && (rbufs.size() < rrec_buffers || rbufs.size() < rrec_buffers_min)
          && ($urandom_range(0, 3) != 0 || rrec_steady);
      rb_ready <= !bind_hold && bind_quota != 0 && ($urandom_range(0, 4) != 0);

      for (int g = 0; g < NE; g++) begin
        if (eng_linger[g] > 0) eng_linger[g] <= eng_linger[g] - 1;
        hold_active[g] <= cycle + 1 < hold_until[g];
        eng_taken[g]   <= '0;
        eng_moved[g]   <= eng_move[g];
      end

      // Store rows reach the slot being filled, row by row, with the
      // construction of the slot's own job. The last one ends the fill.
      if (sw_valid) begin
        int g;
        bit z;
        g = int'(sw.engine);
        z = sw.slot;
        if (g >= NE || !eng_busy[g][z] || eng_cons[g][z]) begin
          error($sformatf("store row to engine %0d slot %0d, which is not being filled", g, z));
        end else begin
          /* verilator lint_off UNUSEDSIGNAL */
          shm_cons_row_t want;
          /* verilator lint_on UNUSEDSIGNAL */
          want = model_row(job_key(eng_job[g][z]), 0, eng_rows[g][z]);
          if (sw.encode != want.encode || sw.kind != want.kind || sw.row != want.row || sw.data != want.data
              || sw.last != want.last)
            error($sformatf("store row %0d of engine %0d slot %0d is not of the job's construction",
                            eng_rows[g][z], g, z));
          eng_rows[g][z]++;
          if (sw.last) eng_cons[g][z] <= 1'b1;
        end
      end
      if (fl_done) begin
        if (fill_ring.size() == 0) begin
          error("store fill ended that was never issued");
        end else begin
          bit r;
          r = fill_ring.pop_front();
          fills_out[r]--;
        end
      end

      for (int g = 0; g < NE; g++) begin
        int produce;
        int pick;

        // a move frees the waiting slot at once
        if (eng_move[g]) begin
          eng_busy[g][!eng_slot[g]] <= 1'b0;
          in_engine[eng_job[g][!eng_slot[g]].tag] = 0;
        end

        // job acceptance, into the slot named by the bind of the job
        if (job_valid[g] && job_ready[g]) begin
          bit z;
          z = job[g].slot;
          if (eng_dead[g][z]) error("job sent to a killed slot before the unit freed it");
          if (last_kill_ring[g][z] >= 0 && abort[last_kill_ring[g][z]]
              && last_kill_ring[g][z] != int'(job[g].job.ring))
            slot_reuse++;
          check_job(job[g].job);
          if (!bind_due[g][z])
            error($sformatf("job given to engine %0d slot %0d without a bind", g, z));
          else if (bind_job[g][z] != job[g].job)
            error($sformatf("bind of engine %0d slot %0d named another job", g, z));
          bind_due[g][z] = 0;
          if (in_engine[job[g].job.tag]) error("tag already in an engine");
          for (int t = 0; t < Tags; t++) begin
            if (in_engine[t] && tag_set[t] != set_of_job(job[g].job)) mixed_sets++;
          end
          tag_set[job[g].job.tag]   = set_of_job(job[g].job);
          in_engine[job[g].job.tag] = 1;
          eng_since[g][z]           = cycle;
          eng_rows[g][z] = 0;
          eng_busy[g][z]    <= 1'b1;
          eng_job[g][z]     <= job[g].job;
          eng_cons[g][z]    <= 1'b0;
          eng_rrec[g][z]    <= 1'b0;
          eng_started[g][z] <= 1'b0;
          eng_ready[g][z]   <= longint'(1) << 60;
        end

        // slots of an aborted ring are freed once filled, without a result,
        // and the decoding one may still answer before the engine sees the abort
        for (int z = 0; z < 2; z++) begin
          if (eng_busy[g][z] && abort[eng_job[g][z].ring] && !sees(
                  eng_job[g][z].ring[0]
              ) && eng_ready[g][z] < (longint'(1) << 60) && eng_ready[g][z] > cycle)
            eng_ready[g][z] <= cycle;
          // the unit takes a killed slot back one slot a cycle, with the tag of its job
          if (eng_dead[g][z]) begin
            if (!dut.u_dispatch.busy_q[g][z]) begin
              eng_dead[g][z] <= 1'b0;
              if (dut.u_window.held_q[dead_tag[g][z]])
                error($sformatf("tag %0d still held after its slot was freed", dead_tag[g][z]));
            end else if (dead_age[g][z] > 2 * NE + 1) begin
              error($sformatf(
                    "engine %0d slot %0d not freed %0d cycles after its kill", g, z, dead_age[g][z]
                    ));
            end
            dead_age[g][z]++;
          end
          if (eng_busy[g][z] && sees(
                  eng_job[g][z].ring[0]
              ) && eng_cons[g][z] && eng_rrec[g][z] && !(res_valid[g] && eng_res_slot[g] == z) &&
                  !(job_valid[g] && job_ready[g] && job[g].slot == z[0])) begin
            eng_busy[g][z] <= 1'b0;
            eng_dead[g][z] <= 1'b1;
            if (eng_decoding[g] && eng_slot[g] == z[0]) eng_decoding[g] <= 1'b0;
            release_held(g, z);
            dead_age[g][z] = 0;
            dead_tag[g][z] = eng_job[g][z].tag;
            last_kill_ring[g][z] = int'(eng_job[g][z].ring);
            in_engine[eng_job[g][z].tag] = 0;
            kills++;
          end
        end

        // A held result of a ring the engine sees aborting is marked aborted
        // and its slot freed. It stays offered until the unit takes it.
        if (res_valid[g] && res[g].aborted && !res_q[g].aborted) begin
          bit z;
          z = eng_res_slot[g][0];
          res_q[g].aborted <= 1'b1;
          eng_busy[g][z]   <= 1'b0;
          eng_dead[g][z]   <= 1'b1;
          dead_age[g][z] = 0;
          dead_tag[g][z] = res_q[g].tag;
          last_kill_ring[g][z] = int'(res_ring_q[g]);
          in_engine[res_q[g].tag] = 0;
          kills++;
          aborted_held++;
        end
        if (res_valid[g] && res[g].aborted) begin
          res_aborted_age[g]++;
          if (res_aborted_age[g] > 2 * NE)
            error($sformatf("aborted result of engine %0d not taken in %0d cycles", g, 2 * NE));
        end else begin
          res_aborted_age[g] = 0;
        end

        // results, out of order between slots and engines
        if (res_valid[g] && res_ready[g]) begin
          res_valid[g] <= 1'b0;
          if (res[g].aborted) begin
            aborted_taken++;
          end else begin
            eng_busy[g][eng_res_slot[g]] <= 1'b0;
            if (abort[eng_job[g][eng_res_slot[g]].ring])
              last_kill_ring[g][eng_res_slot[g]] = int'(eng_job[g][eng_res_slot[g]].ring);
            in_engine[res_q[g].tag] = 0;
            if (gate_waiting && key_of(
                    eng_job[g][eng_res_slot[g]].llr_addr,
                    eng_job[g][eng_res_slot[g]].e,
                    eng_job[g][eng_res_slot[g]].a
                ) == gate_key)
              gate_waiting = 0;
          end
          eng_linger[g] <= ($urandom_range(0, 1) != 0 && !linger_off) ? $urandom_range(1, 6) : 0;
        end

        // end of the decode
        produce = -1;
        if (!res_valid[g] && eng_decoding[g] && cycle >= eng_ready[g][eng_slot[g]]
            && !sees(eng_job[g][eng_slot[g]].ring[0])) begin
          produce = int'(eng_slot[g]);
          eng_decoding[g] <= 1'b0;
        end

        // start of the older loaded slot, never in the cycle in which a
        // decode ends or its job leaves; an LLR error returns at once
        pick = -1;
        if (!eng_decoding[g]) begin
          for (int z = 0; z < 2; z++) begin
            logic [53:0] key;
            key = key_of(eng_job[g][z].llr_addr, eng_job[g][z].e, eng_job[g][z].a);
            if (!eng_busy[g][z] || !eng_cons[g][z] || !eng_rrec[g][z] || eng_started[g][z]
                || abort[eng_job[g][z].ring] || (eng_move[g] && z[0] == !eng_slot[g])
                || (start_after.exists(key) && cycle < start_after[key]))
              continue;
            if (pick < 0 || eng_since[g][z] < eng_since[g][pick]) pick = z;
          end
        end
        if (pick >= 0) begin
          logic [53:0] key;
          bit llr_err;
          key = key_of(eng_job[g][pick].llr_addr, eng_job[g][pick].e, eng_job[g][pick].a);
          llr_err = outcomes.exists(key) && outcomes[key].status == SHM_DEC_LLR_ERR;
          if (!llr_err || (!res_valid[g] && produce < 0)) begin
            timing_t t;
            if (job_timing.exists(key)) begin
              t = job_timing[key];
            end else begin
              t.run  = $urandom_range(8, lat_max);
              t.pred = t.run;
              if ($urandom_range(0, 2) == 0) t.pred += $urandom_range(0, 2 * lat_max);
            end
            note_start(g, eng_job[g][pick]);
            release_held(g, pick);
            eng_slot[g]          <= pick[0];
            eng_started[g][pick] <= 1'b1;
            eng_taken[g]         <= 2'b01 << pick;
            if (llr_err) begin
              produce = pick;
            end else begin
              eng_decoding[g]    <= 1'b1;
              eng_ready[g][pick] <= cycle + longint'(t.run);
              eng_pred_end[g]    <= cycle + longint'(t.pred);
            end
          end
        end

        if (produce >= 0) begin
          logic [53:0] key;
          shm_dec_result_t r;
          int z;
          z = produce;
          key = key_of(eng_job[g][z].llr_addr, eng_job[g][z].e, eng_job[g][z].a);
          r = '0;
          r.tag = eng_job[g][z].tag;
          r.cycles = 16'($urandom());
          if (outcomes.exists(key)) begin
            r.status = outcomes[key].status;
            r.payload = outcomes[key].payload;
            r.metric = outcomes[key].metric;
            r.rnti_idx = outcomes[key].rnti_idx;
            r.early_exit = outcomes[key].early;
          end
          if (abort[eng_job[g][z].ring]) late_results++;
          // the directed abort starts with this result held
          if (abort_on_result && eng_job[g][z].ring == 2'd0 && !abort[0]) begin
            abort_on_result   = 0;
            abort_from_result = 1;
            abort_cmd[0]      = 1;
            rb_ready <= 1'b1;
          end
          res_valid[g] <= 1'b1;
          res_q[g] <= r;
          res_ring_q[g] <= eng_job[g][z].ring;
          eng_res_slot[g] = z;
          eng_ready[g][z] <= longint'(1) << 60;
        end
      end

      // abort age as the engine sees it, counted in edges since the rise
      for (int r = 0; r < 2; r++) begin
        if (!abort[r]) begin
          abort_age[r]   = 0;
          abort_delay[r] = $urandom_range(0, 3);
          if (abort_late) abort_delay[r] = 3;
        end else begin
          abort_age[r]++;
        end
      end
      if (abort_from_result) begin
        abort_delay[0]    = 0;
        abort_from_result = 0;
      end
      for (int r = 0; r < 2; r++) begin
        if (abort_from[r] != 0 && cycle + 1 == abort_from[r]) abort_cmd[r] = 1;
      end
    end
    // the sequence asks for aborts, and the edge that offers the directed
    // result raises one itself
    abort <= {2'b00, abort_cmd[1], abort_cmd[0]};
  end

  // ===========================================================================
  // Dispatch policy
  // ===========================================================================

  int          snap_free         [NE];
  bit          snap_idle         [NE];
  bit          snap_low          [NE];
  logic [15:0] snap_rem          [NE];
  bit          out_held = 0;
  int          policy_checks = 0;

  // the choice made in one cycle is seen on the job port in the next
  always @(posedge clk) begin
    if (!rst_ni) begin
      out_held = 0;
    end else begin
      bit any;
      int g_now;
      any   = 0;
      g_now = 0;
      for (int g = 0; g < NE; g++) begin
        if (job_valid[g]) begin
          if (any) error("jobs offered to two engines");
          any   = 1;
          g_now = g;
        end
      end
      if (any && !out_held) begin
        int best;
        best = -1;
        for (int g = 0; g < NE; g++) begin
          if (snap_free[g] == 0) continue;
          if (best < 0) best = g;
          else if (snap_idle[g] != snap_idle[best]) begin
            if (snap_idle[g]) best = g;
          end else if (snap_free[g] != snap_free[best]) begin
            if (snap_free[g] > snap_free[best]) best = g;
          end else if (snap_rem[g] < snap_rem[best]) best = g;
        end
        policy_checks++;
        if (best != g_now) error($sformatf("job sent to engine %0d, expected %0d", g_now, best));
        else if (job[g_now].slot != !snap_low[g_now]) error("job not in the lower free slot");
      end
      out_held = any && !(job_valid[g_now] && job_ready[g_now]);
    end
    for (int g = 0; g < NE; g++) begin
      snap_free[g] = int'(!eng_busy[g][0] && !(eng_dead[g][0] && dut.u_dispatch.busy_q[g][0]))
          + int'(!eng_busy[g][1] && !(eng_dead[g][1] && dut.u_dispatch.busy_q[g][1]));
      snap_idle[g] = !eng_status[g].active && snap_free[g] == 2;
      snap_low[g] = !eng_busy[g][0] && !(eng_dead[g][0] && dut.u_dispatch.busy_q[g][0]);
      snap_rem[g] = eng_status[g].remaining;
    end
  end

  // ===========================================================================
  // Dispatch order
  // ===========================================================================

  // A job is dispatched when rate recovery takes its prefetch. Among the
  // search jobs that wait in the pool, the largest N goes first and, of equal
  // N, the one expanded first. A job entered in cycle c is in the pick made
  // in cycle c + 1 and used from c + 2. A job that a later dispatch passed by
  // is marked, and it is an error when that job is dispatched after all,
  // rather than flushed by an LLR error of its set.
  typedef struct {
    int          set_id;
    logic [53:0] key;
    int          n;
    longint      seq;
    longint      enter;
    bit          passed;
  } waiting_t;

  waiting_t pool_wait        [int];
  longint   pool_seq = 0;
  int       out_of_order = 0;
  int       out_of_order_set [int];
  int       first_n          [int];
  int       pool_peak = 0;
  int       flushes = 0;
  int       prio_cases       [3];
  int       prio_turns       [2];
  int       prio_with_pool   [3];
  bit       last_pbch_tb = 0;

  // LLR errors of each set as the unit took them: expansion index and cycle
  int       err_index        [int]          [$];
  longint   err_cycle        [int]          [$];
  longint   dispatch_at      [logic [69:0]];

  function automatic void search_dispatch(shm_dec_job_t j);
    logic [53:0] key;
    int id;
    int x;
    key = key_of(j.llr_addr, j.e, j.a);
    id  = set_of_job(j);
    if (id < 0 || id >= sets.size()) begin
      error($sformatf("dispatch of unknown job addr %h e %0d a %0d", j.llr_addr, j.e, j.a));
      return;
    end
    if (dispatched.exists({16'(id), key}))
      error($sformatf("job dispatched twice addr %h e %0d a %0d", j.llr_addr, j.e, j.a));
    dispatched[{16'(id), key}]  = 1;
    dispatch_at[{16'(id), key}] = cycle;
    dispatch_count[id]++;
    if (!first_n.exists(id)) first_n[id] = int'(j.n_log);

    // never after an earlier failing job whose error the unit has taken
    x = sets[id].order.exists(key) ? sets[id].order[key] : -1;
    if (x < 0) error($sformatf("set %0d dispatched a job it does not expand", id));
    if (id == trace_set) dispatch_trace.push_back(x);
    if (err_index.exists(id)) begin
      foreach (err_index[id][i]) begin
        if (err_index[id][i] < x && err_cycle[id][i] < cycle)
          error($sformatf(
                "set %0d job %0d dispatched after the LLR error of job %0d", id, x, err_index[id][i]
                ));
      end
    end

    if (!pool_wait.exists(int'(j.tag))) begin
      error($sformatf("dispatched job tag %0d was not in the pool", j.tag));
      return;
    end
    if (pool_wait[int'(j.tag)].key != key || pool_wait[int'(j.tag)].set_id != id)
      error($sformatf("pool job tag %0d is another job", j.tag));
    if (pool_wait[int'(j.tag)].passed)
      error($sformatf("set %0d job %0d dispatched after a job it should have preceded", id, x));
    foreach (pool_wait[t]) begin
      waiting_t w;
      w = pool_wait[t];
      if (t == int'(j.tag) || w.enter > cycle - 2) continue;
      if (w.n > int'(j.n_log) || (w.n == int'(j.n_log) && w.seq < pool_wait[int'(j.tag)].seq))
        pool_wait[t].passed = 1;
      if (w.seq < pool_wait[int'(j.tag)].seq) begin
        out_of_order++;
        out_of_order_set[id]++;
      end
    end
    pool_wait.delete(int'(j.tag));
  endfunction

  always @(posedge clk) begin
    if (!rst_ni) begin
      pool_wait.delete();
    end else begin
      int depth;
      // the pick sees the pool one cycle late, so entries of this cycle
      // are recorded after the dispatch check
      if (rr_valid && rr_ready) begin
        shm_dec_job_t j;
        bit is_pbch;
        j = dut.u_dispatch.fetch_job;
        is_pbch = j.pbch;
        if (is_pbch != (rr.ring == 2'd1)) error("prefetch ring and job disagree");
        if (is_pbch) begin
          int id;
          id = pbch_of_job(j);
          if (id >= 0) begin
            if (pbch_dispatched.exists(id)) error($sformatf("PBCH %0d dispatched twice", id));
            pbch_dispatched[id] = 1;
          end
        end else begin
          search_dispatch(j);
        end

        // ring priority when both rings offer a job, equal priorities alternate
        if (dut.u_dispatch.search_go && dut.u_dispatch.pbch_go) begin
          int e;
          logic [1:0] c;
          if (ring_prio[1] > ring_prio[0]) begin
            e = 1;
            c = 0;
          end else if (ring_prio[1] < ring_prio[0]) begin
            e = 0;
            c = 1;
          end else begin
            e = int'(!last_pbch_tb);
            c = 2;
            prio_turns[e]++;
          end
          prio_cases[c]++;
          if ($countones(dut.u_pool.valid_q) >= 2) prio_with_pool[c]++;
          if (e != int'(is_pbch))
            error($sformatf(
                  "ring %0d dispatched first against priorities %0d and %0d",
                  is_pbch,
                  ring_prio[0],
                  ring_prio[1]
                  ));
        end
        last_pbch_tb = is_pbch;
      end
      if (dut.u_pool.flush_valid_o) begin
        int t;
        t = int'(dut.u_pool.flush_tag_o);
        if (!pool_wait.exists(t)) begin
          error($sformatf("flush of tag %0d not in the pool", t));
        end else begin
          waiting_t w;
          w = pool_wait[t];
          // only a job after a failing job whose error was taken is flushed
          if (!err_index.exists(w.set_id)) begin
            error($sformatf("set %0d job flushed without an LLR error", w.set_id));
          end else begin
            bit after;
            after = 0;
            foreach (err_index[w.set_id][i]) begin
              if (err_index[w.set_id][i] < sets[w.set_id].order[w.key]) after = 1;
            end
            if (!after) error($sformatf("set %0d job flushed ahead of its LLR error", w.set_id));
          end
          pool_wait.delete(t);
          flushes++;
        end
      end
      if (dut.u_pool.in_valid_i && dut.u_pool.in_ready_o) begin
        waiting_t w;
        w.set_id = set_of_job(dut.u_pool.in_job_i);
        w.key = key_of(dut.u_pool.in_job_i.llr_addr, dut.u_pool.in_job_i.e, dut.u_pool.in_job_i.a);
        w.n = int'(dut.u_pool.in_job_i.n_log);
        w.seq = pool_seq;
        w.enter = cycle;
        w.passed = 0;
        pool_seq++;
        if (pool_wait.exists(int'(dut.u_pool.in_job_i.tag))) error("pool job tag in use");
        pool_wait[int'(dut.u_pool.in_job_i.tag)] = w;
      end
      if (abort[0]) pool_wait.delete();
      depth = $countones(dut.u_pool.valid_q);
      if (depth > pool_peak) pool_peak = depth;
    end
  end

  // errors the unit takes from the engines, in the cycle it takes them
  always @(posedge clk) begin
    if (rst_ni && !abort[0]) begin
      for (int g = 0; g < NE; g++) begin
        if (res_valid[g] && res_ready[g] && !res[g].aborted && res_q[g].status == SHM_DEC_LLR_ERR
            && res_ring_q[g] == 2'd0) begin
          shm_dec_job_t j;
          int id;
          logic [53:0] key;
          j   = eng_job[g][eng_res_slot[g]];
          id  = set_of_job(j);
          key = key_of(j.llr_addr, j.e, j.a);
          if (id >= 0 && sets[id].order.exists(key)) begin
            err_index[id].push_back(sets[id].order[key]);
            err_cycle[id].push_back(cycle);
          end
        end
      end
    end
  end

  // ===========================================================================
  // Hit record sink
  // ===========================================================================

  typedef struct {
    logic [31:0] addr;
    logic [7:0]  tag;
  } wr_req_t;

  typedef struct {
    logic [7:0] tag;
    bit         err;
    longint     at;
  } wr_rsp_t;

  wr_req_t         wr_queue          [$];
  wr_rsp_t         rsp_queue         [$];
  bit              hit_rsp_stall = 0;
  logic    [127:0] wr_low;
  int              wr_beat = 0;
  int              records = 0;

  function automatic void take_record(logic [31:0] addr, logic [255:0] data);
    int id;
    int h;
    id = int'((addr - HitBase) >> 16);
    h  = int'((addr - HitBase) & 32'hFFFF) / 32;
    records++;
    if (id < 0 || id >= sets.size() || addr[4:0] != 0) begin
      error($sformatf("hit record at %h", addr));
      return;
    end
    if (h != next_h[id]) begin
      error($sformatf("set %0d record %0d written, expected %0d", id, h, next_h[id]));
      return;
    end
    next_h[id]++;
    if (h >= sets[id].exp_rec.size()) error($sformatf("set %0d extra record %0d", id, h));
    else if (data != sets[id].exp_rec[h])
      error($sformatf(
            "set %0d record %0d\n  seen     %h\n  expected %h", id, h, data, sets[id].exp_rec[h]));
  endfunction

  always @(posedge clk) begin
    if (!rst_ni) begin
      wq_ready <= 1'b0;
      wd_ready <= 1'b0;
      ws_valid <= 1'b0;
      ws       <= '0;
      wr_queue.delete();
      rsp_queue.delete();
      wr_beat = 0;
    end else begin
      wq_ready <= $urandom_range(0, 2) != 0;
      wd_ready <= $urandom_range(0, 2) != 0;
      if (wq_valid && wq_ready) begin
        wr_req_t r;
        if (wq.len != 16'd32) error("hit record length");
        r.addr = wq.addr;
        r.tag  = wq.tag;
        wr_queue.push_back(r);
      end
      if (wd_valid && wd_ready) begin
        if (wd.last != (wr_beat == 1)) error("hit data last");
        if (wr_beat == 0) begin
          wr_low  = wd.data;
          wr_beat = 1;
        end else begin
          wr_beat = 0;
          if (wr_queue.size() == 0) begin
            error("hit data before request");
          end else begin
            wr_rsp_t p;
            take_record(wr_queue[0].addr, {wd.data, wr_low});
            p.tag = wr_queue[0].tag;
            p.err = hit_err_at.exists(wr_queue[0].addr);
            p.at  = cycle + longint'($urandom_range(1, 80));
            rsp_queue.push_back(p);
            void'(wr_queue.pop_front());
          end
        end
      end
      ws_valid <= 1'b0;
      if (rsp_queue.size() > 0 && cycle >= rsp_queue[0].at && !hit_rsp_stall) begin
        ws_valid <= 1'b1;
        ws.tag   <= rsp_queue[0].tag;
        ws.err   <= rsp_queue[0].err;
        void'(rsp_queue.pop_front());
      end
    end
  end

  // ===========================================================================
  // Completion check
  // ===========================================================================

  bit abort_seen[2] = '{0, 0};
  int aborted_sets = 0;
  int aborted_pbch = 0;
  int pbch_done = 0;

  function automatic void check_set_cpl();
    set_c s;
    if (cpl_count >= set_next) begin
      error("completion for a set not sent");
      return;
    end
    s = sets[cpl_count];
    if (cpl != s.exp_cpl)
      error($sformatf(
            "set %0d completion status %h count %0d skipped %0d fail %h, expected %h %0d %0d %h",
            s.id,
            cpl.status,
            cpl.count,
            cpl.skipped,
            cpl.fail_idx,
            s.exp_cpl.status,
            s.exp_cpl.count,
            s.exp_cpl.skipped,
            s.exp_cpl.fail_idx
            ));
    if (next_h[s.id] != int'(s.exp_cpl.count))
      error($sformatf(
            "set %0d completed with %0d records written, expected %0d",
            s.id,
            next_h[s.id],
            s.exp_cpl.count
            ));
    if (s.exp_cpl.status != SHM_ST_READ_ERR && dispatch_count[s.id] != s.exp_jobs)
      error($sformatf(
            "set %0d dispatched %0d jobs, expected %0d", s.id, dispatch_count[s.id], s.exp_jobs));
    // after an LLR error, every job up to the failing one is still decoded
    foreach (s.must_keys[i]) begin
      if (!dispatched.exists({16'(s.id), s.must_keys[i]}))
        error($sformatf("set %0d job %0d before its LLR error never dispatched", s.id, i));
    end
  endfunction

  function automatic void check_pbch_cpl();
    pbch_c p;
    if (pbch_cpl_count >= pbch_next) begin
      error("PBCH completion for a job not sent");
      return;
    end
    p = pbchs[pbch_cpl_count];
    if (cpl != p.exp_cpl)
      error($sformatf(
            "PBCH %0d completion status %h count %0d skipped %0d fail %h job %h, expected %h %0d",
            p.id,
            cpl.status,
            cpl.count,
            cpl.skipped,
            cpl.fail_idx,
            cpl.job,
            p.exp_cpl.status,
            p.exp_cpl.count
            ));
    if (p.o.status != SHM_DEC_LLR_ERR && !p.rsp_seen)
      error($sformatf("PBCH %0d completed before its record write answered", p.id));
    pbch_done++;
  endfunction

  always @(posedge clk) begin
    if (!rst_ni) begin
      // jobs cut off by a reset never complete
      cpl_ready <= 1'b0;
      for (int i = cpl_count; i < set_next; i++) sets[i].abandoned = 1;
      cpl_count <= set_next;
      for (int i = pbch_cpl_count; i < pbch_next; i++) pbchs[i].abandoned = 1;
      pbch_cpl_count = pbch_next;
    end else begin
      cpl_ready <= $urandom_range(0, 3) != 0;
      if (cpl_valid && cpl_ready) begin
        if (cpl.job.ring == 2'd1) begin
          check_pbch_cpl();
          pbch_cpl_count = pbch_cpl_count + 1;
        end else begin
          check_set_cpl();
          cpl_count <= cpl_count + 1;
        end
      end

      // once an abort ends, the open jobs of its ring complete in the tracker
      if (abort_seen[0] && !abort[0]) begin
        for (
            int i = cpl_count + ((cpl_valid && cpl_ready && cpl.job.ring == 2'd0) ? 1 : 0);
            i < set_next;
            i++
        ) begin
          sets[i].aborted = 1;
          aborted_sets++;
        end
        cpl_count <= set_next;
      end
      if (abort_seen[1] && !abort[1]) begin
        for (int i = pbch_cpl_count; i < pbch_next; i++) begin
          pbchs[i].aborted = 1;
          aborted_pbch++;
        end
        pbch_cpl_count = pbch_next;
      end
      abort_seen[0] = abort[0];
      abort_seen[1] = abort[1];
    end
  end

  // ===========================================================================
  // Abort rules seen from outside
  // ===========================================================================

  bit rq_offer_q;
  bit wq_offer_q;
  bit pq_offer_q;
  bit cpl_offer_q;
  bit job_offer_q [NE];
  bit abort_q     [ 2];
  int quiet       [ 2];

  // An offer that starts in a cycle after the abort was seen is new work.
  function automatic void no_new_offer(bit offered, bit held_before, int r, string what);
    if (offered && !held_before && abort[r] && abort_q[r])
      error($sformatf("%s offered during the abort of ring %0d", what, r));
  endfunction

  always @(posedge clk) begin
    if (!rst_ni) begin
      rq_offer_q  = 0;
      wq_offer_q  = 0;
      pq_offer_q  = 0;
      cpl_offer_q = 0;
      for (int g = 0; g < NE; g++) job_offer_q[g] = 0;
      for (int r = 0; r < 2; r++) begin
        abort_q[r] = 0;
        quiet[r]   = 0;
      end
    end else begin
      no_new_offer(rq_valid, rq_offer_q, 0, "candidate read");
      no_new_offer(wq_valid, wq_offer_q, 0, "hit record write");
      no_new_offer(pq_valid, pq_offer_q, 1, "PBCH record write");
      no_new_offer(cpl_valid, cpl_offer_q, int'(cpl.job.ring[0]), "completion");
      for (int g = 0; g < NE; g++) begin
        no_new_offer(job_valid[g], job_offer_q[g], int'(job[g].job.ring[0]), "engine job");
        job_offer_q[g] = job_valid[g] && !job_ready[g];
      end
      rq_offer_q  = rq_valid && !rq_ready;
      wq_offer_q  = wq_valid && !wq_ready;
      pq_offer_q  = pq_valid && !pq_ready;
      cpl_offer_q = cpl_valid && !cpl_ready;
      for (int r = 0; r < 2; r++) begin
        quiet[r]   = (abort[r] && !busy[r]) ? quiet[r] + 1 : 0;
        abort_q[r] = abort[r];
      end
    end
  end

  // Work the testbench knows of must show as busy. Checked between edges, when
  // every driver has updated its counts for the cycle.
  int busy_checks = 0;

  always @(negedge clk) begin
    if (rst_ni) begin
      bit want[2];
      want[0] = rd_queue.size() > 0 || rs_valid || rq_valid || wr_queue.size() > 0 ||
          rsp_queue.size() > 0 || ws_valid || wq_valid;
      want[1] = pwr_queue.size() > 0 || prsp_queue.size() > 0 || ps_valid || pq_valid;
      for (int r = 0; r < 2; r++) if (unbound_count(r) > 0 || fills_out[r] > 0) want[r] = 1;
      // A job offered to an engine keeps its ring busy in the dispatch itself,
      // which the window's own busy would hide at the unit's port.
      for (int g = 0; g < NE; g++) begin
        if (job_valid[g] && job[g].job.ring < 2) begin
          want[job[g].job.ring[0]] = 1;
          if (!dut.u_dispatch.busy_o[job[g].job.ring[0]])
            error($sformatf("dispatch offers a job of ring %0d but its busy is low", job[g].job.ring));
        end
      end
      // the tracker closes the jobs of a ring one edge after its abort ends
      if (!abort[0] && !abort_seen[0] && set_next > cpl_count) want[0] = 1;
      if (!abort[1] && !abort_seen[1] && pbch_next > pbch_cpl_count) want[1] = 1;
      for (int r = 0; r < 2; r++) begin
        if (want[r]) begin
          busy_checks++;
          if (!busy[r]) error($sformatf("ring %0d holds work but busy is low", r));
        end
      end
      if (busy[2] || busy[3]) error("busy raised for a ring the unit does not serve");
    end
  end

  // ===========================================================================
  // Handshake rules seen from outside
  // ===========================================================================

  logic            rq_hold;
  logic            wq_hold;
  logic            wd_hold;
  logic            cq_hold;
  logic            rr_hold;
  logic            cpl_hold;
  logic            job_hold [NE];
  shm_dma_rd_req_t rq_last;
  shm_dma_wr_req_t wq_last;
  shm_dma_wr_dat_t wd_last;
  shm_cons_req_t   cq_last;
  shm_rrec_req_t   rr_last;
  shm_cpl_req_t    cpl_last;
  shm_slot_job_t   job_last [NE];

  // a valid that was not taken stays, with the same payload
  always @(posedge clk) begin
    if (!rst_ni) begin
      rq_hold  <= 1'b0;
      wq_hold  <= 1'b0;
      wd_hold  <= 1'b0;
      cq_hold  <= 1'b0;
      rr_hold  <= 1'b0;
      cpl_hold <= 1'b0;
      for (int g = 0; g < NE; g++) job_hold[g] <= 1'b0;
    end else begin
      if (rq_hold && !(rq_valid && rq == rq_last)) error("candidate read request dropped");
      if (wq_hold && !(wq_valid && wq == wq_last)) error("hit write request dropped");
      if (wd_hold && !(wd_valid && wd == wd_last)) error("hit write data dropped");
      if (cq_hold && !(cq_valid && cq == cq_last)) error("construction request dropped");
      if (rr_hold && !(rr_valid && rr == rr_last)) error("rate-recovery request dropped");
      if (cpl_hold && !(cpl_valid && cpl == cpl_last)) error("completion dropped");
      rq_hold  <= rq_valid && !rq_ready;
      wq_hold  <= wq_valid && !wq_ready;
      wd_hold  <= wd_valid && !wd_ready;
      cq_hold  <= cq_valid && !cq_ready;
      rr_hold  <= rr_valid && !rr_ready;
      cpl_hold <= cpl_valid && !cpl_ready;
      rq_last  <= rq;
      wq_last  <= wq;
      wd_last  <= wd;
      cq_last  <= cq;
      rr_last  <= rr;
      cpl_last <= cpl;
      for (int g = 0; g < NE; g++) begin
        if (job_hold[g] && !(job_valid[g] && job[g] == job_last[g])) error("job offer dropped");
        job_hold[g] <= job_valid[g] && !job_ready[g];
        job_last[g] <= job[g];
      end
    end
  end

  // ===========================================================================
  // Watchdog and sequence
  // ===========================================================================

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > longint'(Watchdog)) begin
      $display("window count %0d head %0d done %b, jobs %0d %0d, writes %0d %0d, expanded %b",
               dut.u_window.count_q, dut.u_window.head_q, dut.u_window.done_q, dut.jobs_q[0],
               dut.jobs_q[1], dut.writes_q[0], dut.writes_q[1], dut.expanded_q);
      $display("fetch used %0d armed %b pending %b, expand d %b x %b, dispatch out %b",
               dut.u_fetch.used_q, dut.u_fetch.armed_q, dut.u_fetch.pending_q,
               dut.u_expand.d_valid_q, dut.u_expand.x_valid_q, dut.u_dispatch.out_valid_q);
      for (int g = 0; g < NE; g++)
      $display(
          "engine %0d busy %b%b cons %b%b rrec %b%b res %b, mirror %b",
          g,
          eng_busy[g][1],
          eng_busy[g][0],
          eng_cons[g][1],
          eng_cons[g][0],
          eng_rrec[g][1],
          eng_rrec[g][0],
          res_valid[g],
          dut.u_dispatch.busy_q[g]
      );
      $display("queue %b cons %b rrec %b", dut.u_expand.job_valid_o, cq_valid, rr_valid);
      $display("FAIL watchdog after %0d cycles, %0d of %0d sets completed", cycle, cpl_count,
               sets.size());
      $fatal(1, "watchdog");
    end
  end


  // ===========================================================================
  // Abort scenarios
  // ===========================================================================

  function automatic void busy_set();
    set_c s;
    s = new_set(48, 60, 0);
    s.desc.size_en = 4'b0111;
    s.desc.size_a = {8'd0, 8'd70, 8'd40, 8'd20};
    for (int j = 0; j < 48; j++) begin
      s.addr[j] = llr_addr(s, j % 20);
      s.e[j]    = 14'd432;
      s.mask[j] = 4'($urandom_range(1, 7));
    end
    commit_set(s);
  endfunction

  // the same candidates as an aborted set, so a stale key would show as a
  // missing dispatch
  function automatic void repeat_set(int id);
    set_c o;
    set_c s;
    o = sets[id];
    s = new_set(o.n, o.hit_prob, 0);
    s.shared = o.shared;
    s.desc.size_en = o.desc.size_en;
    s.desc.size_a = o.desc.size_a;
    for (int j = 0; j < o.n; j++) begin
      s.addr[j] = o.addr[j];
      s.e[j]    = o.e[j];
      s.mask[j] = o.mask[j];
    end
    commit_set(s);
  endfunction

  localparam int Triggers = 3;

  int abort_hits[2][Triggers];
  string trigger_name[2][Triggers] = '{
      '{
          "jobs queued, in an engine and in the window",
          "candidate reads outstanding",
          "hit writes outstanding"
      },
      '{"jobs in an engine and in the window", "record writes outstanding", "jobs queued"}
  };
  int repeats = 0;

  function automatic bit window_has(bit pbch);
    for (int t = 0; t < CFG.reorder_depth; t++) begin
      if (dut.u_window.live_q[t] && !dut.u_window.drop_q[t] && dut.u_window.pbch_q[t] == pbch)
        return 1;
    end
    return 0;
  endfunction

  function automatic bit triggered(int r, int kind);
    bit reading;
    bit writing;
    if (r == 0) begin
      reading = rd_queue.size() > 0 || rq_valid;
      writing = wr_queue.size() > 0 || rsp_queue.size() > 0 || wq_valid;
      case (kind)
        0: return dut.u_expand.job_valid_o && !engine_quiet(0) && window_has(0) && window_has(1);
        1: return reading && !engine_quiet(0);
        default: return writing;
      endcase
    end
    writing = pwr_queue.size() > 0 || prsp_queue.size() > 0 || pq_valid;
    case (kind)
      0: return !engine_quiet(1) && window_has(1) && window_has(0);
      1: return writing;
      default: return dut.u_pbch.job_valid_o;
    endcase
  endfunction

  task automatic abort_ring(int r, int kind);
    longint start;
    int victim;
    for (int i = 0; i < 3; i++) busy_set();
    for (int i = 0; i < 8; i++) random_pbch();
    start = cycle;
    while (!triggered(r, kind) && cycle - start < 40000) @(posedge clk);
    if (triggered(r, kind)) abort_hits[r][kind]++;
    victim = cpl_count;
    abort_cmd[r] = 1;
    @(posedge clk);
    start = cycle;
    while (!(quiet[r] >= 4 && eng_sees[r] && engine_quiet(
        r
    ))) begin
      if (cycle - start > 20000) begin
        error($sformatf("abort of ring %0d never went quiet", r));
        break;
      end
      @(posedge clk);
    end
    abort_cmd[r] = 0;
    repeat (2) @(posedge clk);
    if (r == 0 && victim < sets.size()) begin
      repeat_set(victim);
      repeats++;
    end
  endtask

  // An abort held open by write responses that do not come, while the other
  // ring keeps going. Its jobs must take the slots and tags that the aborted
  // jobs leave, long before the abort ends.
  localparam int HoldOpen = 4000;

  int held_other_jobs[2];
  int held_slot_reuse[2];
  int held_tag_reuse [2];

  task automatic abort_held_open(int r);
    longint start;
    int other_jobs;
    int slots_before;
    int tags_before;
    for (int i = 0; i < 3; i++) busy_set();
    for (int i = 0; i < ((r == 0) ? 40 : 8); i++) random_pbch();
    pbch_fast = 1;
    // A PBCH job rarely loads while an earlier one writes its record, so the
    // LLRs of one are held back until a record write is outstanding.
    if (r == 1) fill_armed = 1;
    start = cycle;
    while (!(unfilled_job(
        r
    ) && (r == 0 ? (wr_queue.size() > 0 || rsp_queue.size() > 0) :
          (pwr_queue.size() > 0 || prsp_queue.size() > 0))) && cycle - start < 40000)
      @(posedge clk);
    fill_armed = 0;
    foreach (rbufs[i]) rbufs[i].gated = 0;
    if (!unfilled_job(r)) error($sformatf("held abort of ring %0d found no job being filled", r));
    if (r == 0) hit_rsp_stall = 1;
    else pbch_rsp_stall = 1;
    abort_cmd[r] = 1;
    slots_before = slot_reuse;
    tags_before  = tag_reuse;
    other_jobs   = 0;
    repeat (HoldOpen) begin
      @(posedge clk);
      for (int g = 0; g < NE; g++)
      if (job_valid[g] && job_ready[g] && int'(job[g].job.ring) != r) other_jobs++;
      if (quiet[r] != 0) error($sformatf("abort of ring %0d ended its wait while held open", r));
    end
    held_other_jobs[r] = other_jobs;
    held_slot_reuse[r] = slot_reuse - slots_before;
    held_tag_reuse[r]  = tag_reuse - tags_before;
    hit_rsp_stall      = 0;
    pbch_rsp_stall     = 0;
    pbch_fast          = 0;
    start              = cycle;
    while (!(quiet[r] >= 4 && eng_sees[r] && engine_quiet(
        r
    ))) begin
      if (cycle - start > 20000) begin
        error($sformatf("held abort of ring %0d never went quiet", r));
        break;
      end
      @(posedge clk);
    end
    abort_cmd[r] = 0;
    repeat (2) @(posedge clk);
  endtask

  // ===========================================================================
  // Pool scenarios
  // ===========================================================================

  // Rate recovery is held until the pool holds the jobs of a set, so that the
  // dispatch order is decided among them. E of 108, 216 and 432 with A of 40
  // gives N of 128, 256 and 512.
  localparam int E128 = 108;
  localparam int E256 = 216;
  localparam int E512 = 432;

  task automatic wait_pool(int jobs);
    longint start;
    start = cycle;
    while ($countones(dut.u_pool.valid_q) < jobs && cycle - start < 40000) @(posedge clk);
    if ($countones(dut.u_pool.valid_q) < jobs) error($sformatf("pool never held %0d jobs", jobs));
    // one more pick, so that the last entry is in it
    repeat (2) @(posedge clk);
  endtask

  // Once every job has left, no store entry is referenced or pinned.
  task automatic wait_idle();
    wait (cpl_count == sets.size() && pbch_cpl_count == pbchs.size());
    repeat (20) @(posedge clk);
    if (store_refs() != 0 || store_pins() != 0)
      error($sformatf("%0d store references and %0d fills left with no job in the unit",
                      store_refs(), store_pins()));
  endtask

  localparam longint CaseWait = 20000;

  function automatic logic [69:0] set_job(set_c s, logic [5:0] j);
    return {16'(s.id), key_of(s.addr[j], s.e[j], s.desc.size_a[0])};
  endfunction

  // in a slot with its construction and LLRs, not started
  function automatic bit job_loaded(logic [69:0] id);
    for (int g = 0; g < NE; g++) begin
      for (int z = 0; z < 2; z++) begin
        if (eng_busy[g][z] && eng_cons[g][z] && eng_rrec[g][z] && !eng_started[g][z]
            && job_id(eng_job[g][z]) == id)
          return 1;
      end
    end
    return 0;
  endfunction

  function automatic void fix_outcome(set_c s, logic [5:0] j, shm_dec_status_e status);
    outcome_c o;
    o = new;
    o.status = status;
    for (int w = 0; w < SHM_A_MAX; w += 32) o.payload[w+:32] = $urandom();
    o.metric = 16'($urandom());
    o.early = 0;
    o.rnti_idx = '0;
    while (!s.desc.rnti_en[o.rnti_idx]) o.rnti_idx++;
    outcomes[key_of(s.addr[j], s.e[j], s.desc.size_a[0])] = o;
  endfunction

  function automatic set_c sized_set(int n);
    set_c s;
    s = new_set(n, 50, 0);
    s.desc.size_en = 4'b0001;
    s.desc.size_a[0] = 8'd40;
    for (int j = 0; j < n; j++) begin
      s.addr[j] = llr_addr(s, j);
      s.mask[j] = 4'b0001;
    end
    return s;
  endfunction

  function automatic bit was_dispatched(set_c s, logic [5:0] j);
    return dispatched.exists({16'(s.id), key_of(s.addr[j], s.e[j], s.desc.size_a[0])});
  endfunction

  function automatic longint dispatched_at(set_c s, logic [5:0] j);
    return dispatch_at[{16'(s.id), key_of(s.addr[j], s.e[j], s.desc.size_a[0])}];
  endfunction

  // mixed N, largest first once the pool is full
  task automatic mixed_n_case();
    set_c s;
    s = sized_set(16);
    for (int j = 0; j < 16; j++) s.e[j] = 14'((j % 3 == 0) ? E128 : (j % 3 == 1) ? E256 : E512);
    rrec_hold = 1;
    commit_set(s);
    wait_pool(8);
    rrec_hold = 0;
    wait_idle();
    if (!first_n.exists(s.id) || first_n[s.id] != 9)
      error("mixed-N set did not start with an N of 512");
    if (!out_of_order_set.exists(s.id)) error("mixed-N set was dispatched in expansion order");
  endtask

  // An LLR error on job 1, which is dispatched after a later job of larger
  // N (later) or ahead of an earlier job of smaller N (earlier). Rate
  // recovery takes nothing more until the error has reached the unit.
  task automatic error_case(bit later);
    set_c s;
    s = sized_set(4);
    if (later) begin
      s.e[0] = 14'(E256);
      s.e[1] = 14'(E128);
      s.e[2] = 14'(E512);
      s.e[3] = 14'(E128);
    end else begin
      s.e[0] = 14'(E128);
      s.e[1] = 14'(E512);
      s.e[2] = 14'(E128);
      s.e[3] = 14'(E256);
    end
    fix_outcome(s, 0, SHM_DEC_HIT);
    fix_outcome(s, 1, SHM_DEC_LLR_ERR);
    fix_outcome(s, 2, SHM_DEC_HIT);
    fix_outcome(s, 3, SHM_DEC_HIT);
    gate_key   = key_of(s.addr[1], s.e[1], s.desc.size_a[0]);
    gate_set   = s.id;
    gate_armed = 1;
    rrec_hold  = 1;
    commit_set(s);
    wait_pool(4);
    rrec_hold = 0;
    wait_idle();
    if (gate_armed || gate_waiting) error("failing job never dispatched or answered");
    gate_armed = 0;
    if (s.exp_cpl.status != SHM_ST_READ_ERR || s.exp_cpl.fail_idx != 8'd1 || s.exp_cpl.count != 1)
      error("LLR error case expects the wrong record");
    if (!was_dispatched(s, 0) || !was_dispatched(s, 1)) error("job 0 or 1 not dispatched");
    if (was_dispatched(s, 3)) error("job 3 dispatched after the LLR error");
    if (later) begin
      if (!was_dispatched(s, 2) || dispatched_at(s, 2) > dispatched_at(s, 1))
        error("job 2 not dispatched ahead of the failing job");
    end else begin
      if (was_dispatched(s, 2)) error("job 2 dispatched after the LLR error");
      if (dispatched_at(s, 0) < dispatched_at(s, 1))
        error("job 0 dispatched ahead of the failing job");
    end
  endtask

  // equal LLR address, E and A on candidates far apart in the pool
  task automatic duplicate_case();
    set_c s;
    int slot[8] = '{0, 1, 0, 2, 1, 0, 3, 1};
    int e[8] = '{E128, E512, E128, E256, E512, E128, E128, E512};
    logic [3:0] mask[8] = '{4'b0001, 4'b0001, 4'b0011, 4'b0001, 4'b0011, 4'b0010, 4'b0001, 4'b0001};
    s = new_set(8, 100, 0);
    s.desc.size_en = 4'b0011;
    s.desc.size_a[0] = 8'd40;
    s.desc.size_a[1] = 8'd20;
    for (int j = 0; j < 8; j++) begin
      s.addr[j] = llr_addr(s, slot[j]);
      s.e[j]    = 14'(e[j]);
      s.mask[j] = mask[j];
    end
    rrec_hold = 1;
    commit_set(s);
    wait_pool(s.exp_jobs);
    rrec_hold = 0;
    wait_idle();
    if (s.exp_jobs != 6 || s.exp_rec.size() != 6) error("duplicate case expects the wrong jobs");
  endtask

  // PBCH jobs by ring priority beside a full pool. The set fills the window,
  // or every entry that the PBCH jobs leave it.
  task automatic pbch_pool_case(logic [1:0] search_prio, logic [1:0] pbch_prio);
    set_c   s;
    longint start;
    s = sized_set(CFG.reorder_depth);
    for (int j = 0; j < CFG.reorder_depth; j++)
      s.e[j] = 14'((j % 3 == 0) ? E512 : (j % 3 == 1) ? E128 : E256);
    prio_forced[0] = search_prio;
    prio_forced[1] = pbch_prio;
    prio_force = 1;
    pbch_fast = 1;
    rrec_hold = 1;
    commit_set(s);
    for (int i = 0; i < 4; i++) random_pbch();
    start = cycle;
    while (!(int'(dut.u_window.count_q) == CFG.reorder_depth && $countones(dut.u_pool.valid_q) >=
             CFG.reorder_depth - 4) && cycle - start < 40000)
      @(posedge clk);
    if (int'(dut.u_window.count_q) != CFG.reorder_depth)
      error("window never full beside PBCH jobs");
    repeat (2) @(posedge clk);
    full_pools++;
    rrec_hold = 0;
    wait_idle();
    prio_force = 0;
    pbch_fast  = 0;
  endtask

  // Every window entry waits in the pool, so the whole dispatch order of the
  // set follows from N and expansion order alone.
  int dispatch_trace[$];
  int trace_set = -1;
  int full_pools = 0;

  function automatic int n_of_e(int e);
    return (e == E512) ? 9 : (e == E256) ? 8 : 7;
  endfunction

  task automatic full_window_case();
    set_c s;
    int   order[$];
    s = sized_set(CFG.reorder_depth);
    for (int j = 0; j < CFG.reorder_depth; j++)
      s.e[j] = 14'(((j * 7) % 5 == 0) ? E512 : ((j * 7) % 5 < 3) ? E128 : E256);
    rrec_hold = 1;
    commit_set(s);
    wait_pool(CFG.reorder_depth);
    trace_set = s.id;
    dispatch_trace.delete();
    full_pools++;
    rrec_hold = 0;
    wait_idle();
    trace_set = -1;
    for (int n = 9; n >= 7; n--) begin
      for (int j = 0; j < CFG.reorder_depth; j++) if (n_of_e(int'(s.e[j])) == n) order.push_back(j);
    end
    if (dispatch_trace.size() != order.size()) begin
      error($sformatf("full window: %0d of %0d jobs dispatched", dispatch_trace.size(),
                      order.size()));
    end else begin
      foreach (order[i]) begin
        if (dispatch_trace[i] != order[i]) begin
          error($sformatf("full window: dispatch %0d was job %0d, expected job %0d", i,
                          dispatch_trace[i], order[i]));
          break;
        end
      end
    end
  endtask

  // Two LLR errors of one set a few cycles apart. Jobs 1 and 8 fail and have
  // N 512, so they are dispatched first, while job 0 ahead of them has N 128
  // and waits in the pool, which keeps job 1 from retiring. The six jobs in
  // between must all be flushed whichever error comes first. The pool
  // flushes one job a cycle, so six of them outlast a gap of five cycles.
  localparam int FailA = 1;
  localparam int FailB = 8;
  localparam int TwoErrorJobs = 10;

  int two_error_gaps[$];

  task automatic two_error_case(bit later_first, int gap);
    set_c        s;
    longint      start;
    longint      release_at;
    logic [53:0] first;
    logic [53:0] second;
    int          first_job;
    s = sized_set(TwoErrorJobs);
    for (int j = 0; j < TwoErrorJobs; j++) begin
      s.e[j] = 14'((j == FailA || j == FailB) ? E512 : (j == 0 || j > FailB) ? E128 : E256);
      fix_outcome(s, 6'(j), (j == FailA || j == FailB) ? SHM_DEC_LLR_ERR : SHM_DEC_HIT);
    end
    first_job = later_first ? FailB : FailA;
    first  = key_of(s.addr[first_job], s.e[first_job], s.desc.size_a[0]);
    second = key_of(s.addr[FailA+FailB-first_job], s.e[FailA+FailB-first_job], s.desc.size_a[0]);
    start_after[first]  = longint'(1) << 60;
    start_after[second] = longint'(1) << 60;
    rrec_hold = 1;
    commit_set(s);
    wait_pool(TwoErrorJobs);
    rrec_quota = 2;
    rrec_hold  = 0;

    // both failing jobs loaded, then released the given number of cycles apart
    start = cycle;
    while (!(job_loaded(set_job(s, 6'(FailA))) && job_loaded(set_job(s, 6'(FailB))))
           && cycle - start < CaseWait)
      @(posedge clk);
    if (!(job_loaded(set_job(s, 6'(FailA))) && job_loaded(set_job(s, 6'(FailB)))))
      error("two errors: failing jobs never loaded");
    release_at = cycle + 4;
    start_after[first]  = release_at;
    start_after[second] = release_at + longint'(gap);
    start = cycle;
    while (!(err_index.exists(s.id) && err_index[s.id].size() == 2) && cycle - start < CaseWait)
      @(posedge clk);
    if (!(err_index.exists(s.id) && err_index[s.id].size() == 2)) begin
      error("two errors: both errors never reached the unit");
    end else begin
      int apart;
      apart = int'(err_cycle[s.id][1] - err_cycle[s.id][0]);
      two_error_gaps.push_back(apart);
      if (err_index[s.id][0] != first_job)
        error($sformatf("two errors: job %0d failed first", err_index[s.id][0]));
      if (apart < 1 || apart > 5) error($sformatf("two errors: %0d cycles apart", apart));
    end
    repeat (3) @(posedge clk);
    rrec_quota = -1;
    wait_idle();
    start_after.delete(first);
    start_after.delete(second);
    if (s.exp_cpl.status != SHM_ST_READ_ERR || s.exp_cpl.fail_idx != 8'(FailA)
        || s.exp_cpl.count != 1)
      error("two errors: the wrong record is expected");
    if (!was_dispatched(s, 0)) error("two errors: job 0 ahead of both errors never dispatched");
    for (int j = FailA + 1; j < TwoErrorJobs; j++) begin
      if (j != FailB && was_dispatched(s, 6'(j)))
        error($sformatf("two errors: job %0d after the earlier error dispatched", j));
    end
  endtask

  // An abort of the search ring with prefetched jobs that have no slot, jobs
  // in the engines and a result held by an engine, while PBCH jobs go on.
  int pool_abort_tags = 0;
  int pool_abort_pbch = 0;
  int pool_abort_aborted = 0;

  task automatic pool_abort_case();
    longint start;
    int tags[$];
    int taken_before;
    int tries;
    for (int i = 0; i < 3; i++) busy_set();
    for (int i = 0; i < 40; i++) random_pbch();
    pbch_fast = 1;
    taken_before = aborted_taken;
    tries = 0;
    while (!abort[0] && tries < 10) begin
      tries++;
      start = cycle;
      while (engine_quiet(0) && cycle - start < 40000) @(posedge clk);
      bind_hold = 1;
      start = cycle;
      while (unbound_count(0) < 2 && cycle - start < 2000) @(posedge clk);
      // a free slot as well, so that only the abort keeps the head unbound
      while (!dut.u_dispatch.pick_any && !engine_quiet(0) && cycle - start < 4000) @(posedge clk);
      if (unbound_count(0) >= 2 && dut.u_dispatch.pick_any && !engine_quiet(0)) begin
        abort_on_result = 1;
        start = cycle;
        while (!abort[0] && !engine_quiet(0) && cycle - start < 2000) @(posedge clk);
        abort_on_result = 0;
      end
      if (!abort[0]) begin
        bind_hold = 0;
        repeat (50) @(posedge clk);
      end
    end
    if (!abort[0]) begin
      error("abort with a held result and unbound jobs never started");
      bind_hold = 0;
      pbch_fast = 0;
      return;
    end

    // the abort is high from this cycle, with the directed result offered
    abort_cmd[0] = 1;
    foreach (rbufs[i]) begin
      if (!rbufs[i].bound && rbufs[i].job.ring == 2'd0) tags.push_back(int'(rbufs[i].job.tag));
    end
    bind_hold = 0;
    repeat (CFG.llr_buffers + 1) @(posedge clk);
    foreach (tags[i]) begin
      if (dut.u_window.held_q[tags[i]])
        error($sformatf("window tag %0d of a dropped prefetch held", tags[i]));
      // a tag may have retired and gone to a PBCH job by now
      if (dut.u_window.live_q[tags[i]] && !dut.u_window.pbch_q[tags[i]]
          && !dut.u_window.drop_q[tags[i]])
        error($sformatf("window tag %0d of a dropped prefetch not dropped", tags[i]));
    end
    pool_abort_tags = tags.size();
    start = cycle;
    repeat (3000) begin
      @(posedge clk);
      if (rr_valid && rr_ready && rr.ring == 2'd1) pool_abort_pbch++;
    end
    pool_abort_aborted = aborted_taken - taken_before;
    while (!(quiet[0] >= 4 && eng_sees[0] && engine_quiet(
        0
    ))) begin
      if (cycle - start > 40000) begin
        error("pool abort never went quiet");
        break;
      end
      @(posedge clk);
    end
    abort_cmd[0] = 0;
    pbch_fast = 0;
    repeat (2) @(posedge clk);
    wait_idle();
  endtask


  // A pool holding jobs hands one out in every cycle in which rate recovery
  // is ready, so the prefetches that fill the buffers after a hold leave on
  // consecutive cycles.
  longint burst_at        [$];
  bit     burst_watch = 0;
  int     burst_span = -1;

  always @(posedge clk) begin
    if (burst_watch && rr_valid && rr_ready) burst_at.push_back(cycle);
  end

  task automatic burst_case();
    set_c   s;
    longint start;
    s = sized_set(8);
    for (int j = 0; j < 8; j++) s.e[j] = 14'(E256);
    rrec_hold = 1;
    commit_set(s);
    wait_pool(8);
    burst_at.delete();
    burst_watch = 1;
    rrec_steady = 1;
    rrec_hold   = 0;
    start       = cycle;
    while (burst_at.size() < CFG.llr_buffers && cycle - start < 200) @(posedge clk);
    burst_watch = 0;
    rrec_steady = 0;
    if (burst_at.size() < CFG.llr_buffers) begin
      error($sformatf("%0d of %0d prefetches left a held pool", burst_at.size(), CFG.llr_buffers));
    end else begin
      burst_span = int'(burst_at[CFG.llr_buffers-1] - burst_at[0]) + 1;
      if (burst_span != CFG.llr_buffers)
        error($sformatf(
              "%0d prefetches from a held pool took %0d cycles", CFG.llr_buffers, burst_span));
    end
    wait_idle();
  endtask

  // ===========================================================================
  // Move scenarios
  // ===========================================================================

  // Engine 0 decodes job X while job Y waits loaded beside it, and engine 1
  // decodes job W. X and W are bound first, one to each idle engine, and Y
  // once both decode, so it goes to engine 0, whose predicted rest is the
  // shorter. W ends early, as an early exit would.
  localparam int Other = NE - 1;
  localparam int LongRun = 3000;
  localparam int FarPred = 30000;

  int moves_in_traffic = 0;
  int move_cases = 0;

  function automatic logic [53:0] pbch_key(pbch_c p);
    return key_of(p.desc.llr_addr, 14'(SHM_PBCH_E), 8'(SHM_PBCH_A));
  endfunction

  function automatic logic [69:0] pbch_id(pbch_c p);
    return {16'hFFFF, pbch_key(p)};
  endfunction

  function automatic void set_timing(logic [53:0] key, int pred, int run);
    timing_t t;
    t.pred = pred;
    t.run  = run;
    job_timing[key] = t;
  endfunction

  function automatic bit decoding_on(logic [69:0] id, int g);
    for (int e = 0; e < NE; e++) begin
      if (e == g && eng_decoding[e] && eng_busy[e][eng_slot[e]]
          && job_id(eng_job[e][eng_slot[e]]) == id)
        return 1;
    end
    return 0;
  endfunction

  function automatic bit loaded_on(logic [69:0] id, int g);
    for (int e = 0; e < NE; e++) begin
      for (int z = 0; z < 2; z++) begin
        if (e == g && eng_busy[e][z] && eng_cons[e][z] && eng_rrec[e][z] && !eng_started[e][z]
            && job_id(eng_job[e][z]) == id)
          return 1;
      end
    end
    return 0;
  endfunction

  task automatic wait_stage(logic [69:0] x, logic [69:0] w, string what);
    longint start;
    start = cycle;
    while (!(decoding_on(x, 0) && decoding_on(w, Other)) && cycle - start < CaseWait)
      @(posedge clk);
    if (!(decoding_on(x, 0) && decoding_on(w, Other)))
      error($sformatf("%s: engines never both decoding", what));
  endtask

  task automatic wait_waiting(logic [69:0] y, string what);
    longint start;
    start = cycle;
    while (!loaded_on(y, 0) && cycle - start < CaseWait) @(posedge clk);
    if (!loaded_on(y, 0)) error($sformatf("%s: job never waiting beside the decode", what));
  endtask

  function automatic bit slots_empty(int g);
    for (int e = 0; e < NE; e++) begin
      if (e == g && (eng_busy[e][0] || eng_busy[e][1] || eng_decoding[e])) return 0;
    end
    return 1;
  endfunction

  task automatic wait_engine_empty(int g, string what);
    longint start;
    start = cycle;
    while (!slots_empty(g) && cycle - start < CaseWait) @(posedge clk);
    if (!slots_empty(g)) error($sformatf("%s: engine %0d never emptied", what, g));
  endtask

  task automatic finish_abort(int r);
    longint start;
    start = cycle;
    while (!(quiet[r] >= 4 && eng_sees[r] && engine_quiet(r))) begin
      if (cycle - start > 20000) begin
        error($sformatf("abort of ring %0d never went quiet", r));
        break;
      end
      @(posedge clk);
    end
    abort_cmd[r]  = 0;
    abort_from[r] = 0;
    repeat (2) @(posedge clk);
  endtask

  task automatic end_case(string what);
    bind_quota        = -1;
    hold_until[Other] = 0;
    linger_off        = 0;
    pbch_fast         = 0;
    wait_idle();
    if (held_count() != 0) error($sformatf("%s: %0d buffers held after the jobs left", what,
                                           held_count()));
    move_cases++;
  endtask

  function automatic int moves_of(logic [69:0] id);
    int n;
    n = 0;
    foreach (move_log[i]) if (move_log[i].job == id) n++;
    return n;
  endfunction

  // Jobs 0 and 1 of a set become X and W, job 2 becomes Y.
  function automatic set_c move_set(shm_dec_status_e y_status, int x_run, int w_run);
    set_c s;
    s = sized_set(3);
    for (int j = 0; j < 3; j++) s.e[j] = 14'(E512);
    fix_outcome(s, 0, SHM_DEC_HIT);
    fix_outcome(s, 1, SHM_DEC_HIT);
    fix_outcome(s, 2, y_status);
    set_timing(key_of(s.addr[0], s.e[0], s.desc.size_a[0]), LongRun, x_run);
    set_timing(key_of(s.addr[1], s.e[1], s.desc.size_a[0]), FarPred, w_run);
    set_timing(key_of(s.addr[2], s.e[2], s.desc.size_a[0]), 400, 400);
    return s;
  endfunction

  // W ends, and the job waiting on engine 0 moves once it is loaded. Its
  // result comes from engine 1 and the hits follow the candidates.
  task automatic move_case(shm_dec_status_e y_status);
    set_c s;
    int   moves_before;
    string what;
    what = (y_status == SHM_DEC_LLR_ERR) ? "move of a failed read" : "move";
    s = move_set(y_status, LongRun, 200);
    moves_before = move_log.size();
    bind_quota = 2;
    commit_set(s);
    wait_stage(set_job(s, 0), set_job(s, 1), what);
    bind_quota = 1;
    wait_waiting(set_job(s, 2), what);
    end_case(what);
    if (moves_of(set_job(s, 2)) != 1 || move_log.size() != moves_before + 1)
      error($sformatf("%s: %0d moves of the waiting job, %0d in all", what,
                      moves_of(set_job(s, 2)), move_log.size() - moves_before));
    if (!started_on.exists(set_job(s, 2)) || started_on[set_job(s, 2)] != Other)
      error($sformatf("%s: waiting job not taken by engine 1", what));
    if (!refilled.exists(set_job(s, 2)))
      error($sformatf("%s: the moved job's slot was not filled from its entry", what));
    if (y_status == SHM_DEC_LLR_ERR && (s.exp_cpl.status != SHM_ST_READ_ERR
        || s.exp_cpl.fail_idx != 8'd2 || s.exp_cpl.count != 2))
      error($sformatf("%s: the wrong record is expected", what));
  endtask

  // Job 1 fails on engine 1 before the move, and the moved job 3 lies after
  // it, so its hit is decoded and dropped.
  task automatic move_after_error_case();
    set_c   s;
    longint start;
    int     moves_before;
    s = sized_set(4);
    for (int j = 0; j < 4; j++) s.e[j] = 14'(E512);
    fix_outcome(s, 0, SHM_DEC_HIT);
    fix_outcome(s, 1, SHM_DEC_LLR_ERR);
    fix_outcome(s, 2, SHM_DEC_HIT);
    fix_outcome(s, 3, SHM_DEC_HIT);
    set_timing(key_of(s.addr[0], s.e[0], s.desc.size_a[0]), LongRun, LongRun);
    set_timing(key_of(s.addr[2], s.e[2], s.desc.size_a[0]), FarPred, 300);
    set_timing(key_of(s.addr[3], s.e[3], s.desc.size_a[0]), 400, 400);
    moves_before = move_log.size();
    bind_quota = 2;
    commit_set(s);
    start = cycle;
    while (!(err_index.exists(s.id) && decoding_on(set_job(s, 0), 0)) && cycle - start < CaseWait)
      @(posedge clk);
    for (int j = 0; j < 4; j++) begin
      if (!was_dispatched(s, 6'(j)))
        error($sformatf("error ahead of a move: job %0d not dispatched before the error", j));
    end
    bind_quota = 1;
    start = cycle;
    while (!decoding_on(set_job(s, 2), Other) && cycle - start < CaseWait) @(posedge clk);
    bind_quota = 1;
    wait_waiting(set_job(s, 3), "error ahead of a move");
    end_case("error ahead of a move");
    if (moves_of(set_job(s, 3)) != 1 || move_log.size() != moves_before + 1)
      error("error ahead of a move: job 3 did not move once");
    if (!started_on.exists(set_job(s, 3)) || started_on[set_job(s, 3)] != Other)
      error("error ahead of a move: job 3 not decoded on engine 1");
    if (s.exp_cpl.status != SHM_ST_READ_ERR || s.exp_cpl.fail_idx != 8'd1 || s.exp_cpl.count != 1)
      error("error ahead of a move: the wrong record is expected");
  endtask

  // The engines hold a PBCH job each and a search job waits on engine 0.
  // Engine 1 reports active until the release, and an abort of the ring
  // given comes in the cycle of the release or the one after.
  task automatic move_abort_case(int ring, int after);
    pbch_c  x;
    pbch_c  w;
    set_c   s;
    longint release_at;
    int     moves_before;
    string  what;
    what = $sformatf("abort of ring %0d %0d cycles after the release", ring, after);
    pbch_fast = 1;
    hold_until[Other] = longint'(1) << 60;
    bind_quota = 2;
    x = new_pbch(SHM_DEC_HIT, 0, 0);
    w = new_pbch(SHM_DEC_MISS, 0, 0);
    set_timing(pbch_key(x), LongRun, LongRun);
    set_timing(pbch_key(w), FarPred, 200);
    wait_stage(pbch_id(x), pbch_id(w), what);
    s = sized_set(1);
    s.e[0] = 14'(E512);
    fix_outcome(s, 0, SHM_DEC_HIT);
    commit_set(s);
    bind_quota = 1;
    wait_waiting(set_job(s, 0), what);
    wait_engine_empty(Other, what);
    moves_before = move_log.size();
    release_at = cycle + 8;
    hold_until[Other] = release_at;
    abort_from[ring] = release_at + longint'(after);
    while (cycle < release_at + 4) @(posedge clk);
    if (ring == 0 && after == 0 && move_log.size() != moves_before)
      error($sformatf("%s: the job moved", what));
    if (ring == 0 && after == 1 && !(move_log.size() == moves_before + 1
        && move_log[move_log.size()-1].at == release_at))
      error($sformatf("%s: no move in the cycle of the release", what));
    if (ring == 1 && move_log.size() != moves_before) error($sformatf("%s: the job moved", what));
    finish_abort(ring);
    end_case(what);
    if (ring == 0 && started_on.exists(set_job(s, 0)))
      error($sformatf("%s: the job of the aborted ring was decoded", what));
    if (ring == 1 && !(started_on.exists(set_job(s, 0)) && started_on[set_job(s, 0)] == 0))
      error($sformatf("%s: the waiting job was not decoded on its own engine", what));
    if (ring == 1 && started_on.exists(pbch_id(x)) && !x.aborted)
      error($sformatf("%s: the decoding job was not aborted", what));
  endtask

  // Engine 1 turns idle in the last cycle of the decode beside the waiting
  // job (at 0), so the job moves then, or one cycle later (at 1), when the
  // engine is no longer decoding and starts the job itself.
  task automatic move_at_end_case(int at);
    set_c   s;
    longint last;
    int     moves_before;
    string  what;
    what = (at == 0) ? "move at the end of the decode" : "start after the end of the decode";
    s = move_set(SHM_DEC_HIT, 1200, 200);
    hold_until[Other] = longint'(1) << 60;
    moves_before = move_log.size();
    bind_quota = 2;
    commit_set(s);
    wait_stage(set_job(s, 0), set_job(s, 1), what);
    bind_quota = 1;
    wait_waiting(set_job(s, 2), what);
    wait_engine_empty(Other, what);
    last = eng_ready[0][eng_slot[0]];
    if (!decoding_on(set_job(s, 0), 0) || !(last - cycle inside {[6 : longint'(LongRun)]})) begin
      error($sformatf("%s: the decode beside the job ends too soon", what));
      last = 0;
    end else begin
      hold_until[Other] = last + longint'(at);
      while (cycle < last + 1) @(posedge clk);
      if (!(res_valid[0] && res_q[0].tag == eng_job[0][eng_slot[0]].tag))
        error($sformatf("%s: no result in the cycle after the decode", what));
    end
    end_case(what);
    if (at == 0) begin
      if (!(move_log.size() == moves_before + 1 && move_log[move_log.size()-1].at == last))
        error($sformatf("%s: no move in the last cycle of the decode", what));
      if (!started_on.exists(set_job(s, 2)) || started_on[set_job(s, 2)] != Other)
        error($sformatf("%s: moved job not decoded on engine 1", what));
    end else begin
      if (move_log.size() != moves_before) error($sformatf("%s: the job moved", what));
      if (!started_on.exists(set_job(s, 2)) || started_on[set_job(s, 2)] != 0
          || started_at[set_job(s, 2)] != last + 1)
        error($sformatf("%s: job not started on engine 0 in the cycle after the decode", what));
    end
  endtask

  // The job moves in the cycle after the unit takes the result of engine 1.
  task automatic move_behind_result_case();
    set_c   s;
    longint taken;
    longint start;
    int     moves_before;
    s = move_set(SHM_DEC_HIT, LongRun, 600);
    linger_off = 1;
    moves_before = move_log.size();
    bind_quota = 2;
    commit_set(s);
    wait_stage(set_job(s, 0), set_job(s, 1), "move behind a result");
    bind_quota = 1;
    wait_waiting(set_job(s, 2), "move behind a result");
    taken = 0;
    start = cycle;
    while (move_log.size() == moves_before && cycle - start < CaseWait) begin
      @(posedge clk);
      if (res_valid[Other] && res_ready[Other]) taken = cycle;
    end
    end_case("move behind a result");
    if (taken == 0 || move_log.size() != moves_before + 1
        || move_log[move_log.size()-1].at != taken + 1)
      error("move behind a result: the job did not move in the cycle after the result was taken");
  endtask

  // A PBCH job and then a search job wait unbound when the PBCH ring aborts
  // in the cycle in which engine 1 turns idle. The dropped PBCH job leaves
  // the search job waiting for a slot, so nothing moves until it is bound.
  // The job may move later, once the search job has been decoded.
  task automatic move_beside_dropped_case();
    set_c   s;
    set_c   late;
    pbch_c  p;
    longint start;
    longint release_at;
    int     moves_before;
    string  what;
    what = "move beside a dropped job";
    s = move_set(SHM_DEC_HIT, LongRun, 200);
    hold_until[Other] = longint'(1) << 60;
    pbch_fast = 1;
    bind_quota = 2;
    commit_set(s);
    wait_stage(set_job(s, 0), set_job(s, 1), what);
    bind_quota = 1;
    wait_waiting(set_job(s, 2), what);
    wait_engine_empty(Other, what);
    bind_quota = 0;
    p = new_pbch(SHM_DEC_HIT, 0, 0);
    start = cycle;
    while (!pbch_dispatched.exists(p.id) && cycle - start < CaseWait) @(posedge clk);
    late = sized_set(1);
    late.e[0] = 14'(E512);
    fix_outcome(late, 0, SHM_DEC_HIT);
    commit_set(late);
    while (!was_dispatched(late, 0) && cycle - start < CaseWait) @(posedge clk);
    if (!(pbch_dispatched.exists(p.id) && was_dispatched(late, 0)))
      error($sformatf("%s: the jobs never waited for a slot", what));
    moves_before = move_log.size();
    release_at = cycle + 8;
    hold_until[Other] = release_at;
    abort_from[1] = release_at;
    while (cycle < release_at + 4) @(posedge clk);
    if (move_log.size() != moves_before)
      error($sformatf("%s: the job moved while a dispatched job waited", what));
    bind_quota = -1;
    finish_abort(1);
    end_case(what);
  endtask

  // With one engine a loaded job waits beside a long decode and never moves.
  task automatic wait_beside_case();
    set_c s;
    s = move_set(SHM_DEC_HIT, LongRun, 200);
    commit_set(s);
    end_case("wait beside a decode");
    if (!started_on.exists(set_job(s, 2)) || started_on[set_job(s, 2)] != 0)
      error("wait beside a decode: job 2 not decoded on engine 0");
  endtask

  // ===========================================================================
  // Store scenarios
  // ===========================================================================

  // E values of 1,001 and up occur nowhere else, so their keys are new to
  // the store.
  localparam int StoreE = 1001;

  int store_cases = 0;

  function automatic key_bits_t set_key(set_c s, logic [5:0] j, int z);
    shm_cons_key_t key;
    int            a;
    a           = int'(s.desc.size_a[z]);
    key         = '0;
    key.k       = SHM_DEC_K_W'(pad_of(a) + 24);
    key.e       = s.e[j];
    key.n_log   = SHM_N_LOG_W'(ref_n_log(pad_of(a) + 24, int'(s.e[j])));
    key.rm_mode = ref_rm(pad_of(a) + 24, int'(s.e[j]), int'(key.n_log));
    key.a       = SHM_A_W'(a);
    key.a_pad   = SHM_A_W'(pad_of(a));
    key.crc_dci = 1'b1;
    return key_bits_t'(key);
  endfunction

  function automatic int entry_of(set_c s, logic [5:0] j, int z);
    logic [69:0] id;
    id = {16'(s.id), key_of(s.addr[j], s.e[j], s.desc.size_a[z])};
    return look_entry_of.exists(id) ? look_entry_of[id] : -1;
  endfunction

  function automatic int builds_of(set_c s, logic [5:0] j, int z);
    return cons_of_key.exists(set_key(s, j, z)) ? cons_of_key[set_key(s, j, z)] : 0;
  endfunction

  // Two candidates with one key share an entry and one construction.
  task automatic share_case();
    set_c s;
    s = sized_set(2);
    for (int j = 0; j < 2; j++) s.e[j] = 14'(StoreE);
    commit_set(s);
    wait_idle();
    if (entry_of(s, 0, 0) < 0 || entry_of(s, 0, 0) != entry_of(s, 1, 0))
      error($sformatf("jobs of one key took entries %0d and %0d", entry_of(s, 0, 0),
                      entry_of(s, 1, 0)));
    if (builds_of(s, 0, 0) != 1)
      error($sformatf("jobs of one key built %0d times", builds_of(s, 0, 0)));
    store_cases++;
  endtask

  // A of 11 and 8 on one candidate of E 108 pad to the same A', K and N,
  // and still take two entries.
  task automatic two_sizes_case();
    set_c s;
    s = new_set(1, 50, 0);
    s.desc.size_en   = 4'b0011;
    s.desc.size_a[0] = 8'd11;
    s.desc.size_a[1] = 8'd8;
    s.addr[0]        = llr_addr(s, 0);
    s.e[0]           = 14'd108;
    s.mask[0]        = 4'b0011;
    commit_set(s);
    wait_idle();
    if (entry_of(s, 0, 0) < 0 || entry_of(s, 0, 1) < 0 || entry_of(s, 0, 0) == entry_of(s, 0, 1))
      error($sformatf("A of 11 and 8 took entries %0d and %0d", entry_of(s, 0, 0),
                      entry_of(s, 0, 1)));
    if (builds_of(s, 0, 0) == 0 || builds_of(s, 0, 1) == 0)
      error("A of 11 and 8 were not both built");
    store_cases++;
  endtask

  // Two jobs wait unbound when their ring aborts. Both references are given
  // back, and neither entry stays held.
  task automatic abort_waiting_case();
    set_c   s;
    longint start;
    s = sized_set(2);
    s.e[0] = 14'(StoreE + 2);
    s.e[1] = 14'(StoreE + 4);
    bind_quota = 0;
    commit_set(s);
    start = cycle;
    while (!(was_dispatched(s, 0) && was_dispatched(s, 1)) && cycle - start < CaseWait)
      @(posedge clk);
    if (!(was_dispatched(s, 0) && was_dispatched(s, 1)))
      error("abort of waiting jobs: the jobs were never dispatched");
    repeat (4) @(posedge clk);
    if (store_refs() != 2)
      error($sformatf("abort of waiting jobs: %0d store references held, expected 2",
                      store_refs()));
    abort_cmd[0] = 1;
    finish_abort(0);
    bind_quota = -1;
    if (store_refs() != 0)
      error($sformatf("abort of waiting jobs: %0d store references left after the abort",
                      store_refs()));
    wait_idle();
    store_cases++;
  endtask

  function automatic int starts_since(longint at);
    int n;
    n = 0;
    foreach (started_at[id]) if (started_at[id] >= at) n++;
    return n;
  endfunction

  // One job more than the store has entries, each of a new key, and none of
  // them may start. The first jobs take every entry, and the last waits in
  // the lookup until the first job starts. Rate recovery is given a buffer
  // for every job, because in the large build it holds a job's buffer until
  // the job starts, and the unit itself bounds only the jobs that wait for a
  // slot.
  task automatic full_store_case();
    localparam int Jobs = CFG.cons_entries + 1;
    set_c        s;
    longint      start;
    longint      release_at;
    int          stalls_before;
    int          looked_before;
    logic [53:0] keys[Jobs];
    s = sized_set(Jobs);
    for (int j = 0; j < Jobs; j++) begin
      s.e[j]  = 14'(StoreE + 10 + 2 * j);
      keys[j] = key_of(s.addr[j], s.e[j], s.desc.size_a[0]);
      start_after[keys[j]] = longint'(1) << 60;
    end
    stalls_before = look_stalls;
    looked_before = lookups;
    rrec_buffers_min = Jobs;
    commit_set(s);
    start = cycle;
    while (lookups - looked_before < CFG.cons_entries && cycle - start < CaseWait) @(posedge clk);
    repeat (200) @(posedge clk);
    if (lookups - looked_before != CFG.cons_entries)
      error($sformatf("full store: %0d lookups with every entry held", lookups - looked_before));
    if (look_stalls - stalls_before < 50)
      error($sformatf("full store: the last lookup waited %0d cycles", look_stalls - stalls_before));
    release_at = cycle;
    foreach (keys[j]) start_after.delete(keys[j]);
    start = cycle;
    while (lookups - looked_before < Jobs && cycle - start < CaseWait) @(posedge clk);
    if (lookups - looked_before != Jobs || starts_since(release_at) == 0)
      error("full store: the last lookup was not taken after a start");
    rrec_buffers_min = 0;
    wait_idle();
    store_cases++;
  endtask

  // a decode of ring r, with room for its result, that ends at the given cycle
  function automatic bit decode_ends_at(int r, longint at);
    for (int g = 0; g < NE; g++) begin
      if (eng_decoding[g] && !res_valid[g] && int'(eng_job[g][eng_slot[g]].ring) == r
          && eng_ready[g][eng_slot[g]] == at)
        return 1;
    end
    return 0;
  endfunction

  // A decode of ring 0 ends after the ring's abort has risen and before the
  // engine sees it. The abort rounds meet this only by chance, so the abort
  // is raised two cycles ahead of a decode's end, with the engine seeing it
  // three edges after its rise.
  task automatic late_result_case();
    longint start;
    int     results_before;
    int     victim;
    results_before = late_results;
    for (int i = 0; i < 3; i++) busy_set();
    start = cycle;
    while (!decode_ends_at(0, cycle + 2) && cycle - start < 40000) @(posedge clk);
    if (!decode_ends_at(0, cycle + 2)) error("late result: no decode of ring 0 was about to end");
    victim       = cpl_count;
    abort_late   = 1;
    abort_cmd[0] = 1;
    @(posedge clk);
    start = cycle;
    while (!(quiet[0] >= 4 && eng_sees[0] && engine_quiet(0))) begin
      if (cycle - start > 20000) begin
        error("late result: the abort never went quiet");
        break;
      end
      @(posedge clk);
    end
    abort_cmd[0] = 0;
    abort_late   = 0;
    repeat (2) @(posedge clk);
    if (victim < sets.size()) repeat_set(victim);
    if (late_results == results_before) error("late result: no result came between the abort and its sight");
    wait (cpl_count == sets.size() && pbch_cpl_count == pbchs.size());
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================

  int status_count[int];
  int resets = 0;

  initial begin
    directed_sets();
    directed_pbch();
    for (int i = 0; i < RandomSets; i++) random_set();
    for (int i = 0; i < RandomPbch; i++) random_pbch();
    foreach (sets[i]) status_count[int'(sets[i].exp_cpl.status)]++;
    $display("tb_search: build %0d, %0d engines, %0d sets, %0d PBCH jobs", BUILD, NE, sets.size(),
             pbchs.size());
    repeat (5) @(posedge clk);
    rst_ni <= 1'b1;

    // reset in mid-traffic, with jobs in the engines
    while (!(cpl_count >= ResetAfter && in_engine.sum() with (int'(item)) >= 2)) @(posedge clk);
    rst_ni <= 1'b0;
    repeat ($urandom_range(1, 4)) @(posedge clk);
    rst_ni <= 1'b1;
    resets++;

    wait (cpl_count == sets.size() && pbch_cpl_count == pbchs.size());
    $display("  interleaved traffic done at cycle %0d", cycle);

    // dispatch order, LLR errors, duplicates, PBCH and an abort around the pool
    rrec_loose = 0;
    mixed_n_case();
    error_case(1);
    error_case(0);
    duplicate_case();
    pbch_pool_case(2'd1, 2'd2);
    pbch_pool_case(2'd2, 2'd1);
    pbch_pool_case(2'd1, 2'd1);
    full_window_case();
    for (int gap = 1; gap <= 5; gap++) begin
      two_error_case(1, gap);
      two_error_case(0, gap);
    end
    pool_abort_case();
    rrec_loose = 1;
    $display("  pool scenarios done at cycle %0d", cycle);

    // construction store
    share_case();
    two_sizes_case();
    abort_waiting_case();
    full_store_case();
    $display("  store scenarios done at cycle %0d", cycle);

    // aborts of either ring while the other keeps going
    for (int round = 0; round < AbortRounds; round++) begin
      for (int r = 0; r < 2; r++) abort_ring(r, round % Triggers);
    end

    // aborts held open while the other ring runs
    abort_held_open(1);
    abort_held_open(0);

    // traffic after the last abort
    for (int i = 0; i < 4; i++) random_set();
    for (int i = 0; i < 6; i++) random_pbch();
    wait (cpl_count == sets.size() && pbch_cpl_count == pbchs.size());
    repeat (200) @(posedge clk);
    if (cpl_valid) error("completion beyond the last job");

    // back-to-back dispatch, last so that the random traffic above is unchanged
    burst_case();

    // a job waiting beside a decode and the idle engine
    moves_in_traffic = move_log.size();
    if (NE > 1) begin
      move_case(SHM_DEC_HIT);
      move_case(SHM_DEC_LLR_ERR);
      move_after_error_case();
      move_abort_case(0, 0);
      move_abort_case(0, 1);
      move_abort_case(1, 0);
      move_at_end_case(0);
      move_at_end_case(1);
      move_behind_result_case();
      move_beside_dropped_case();
    end else begin
      wait_beside_case();
    end

    // last, so that the random traffic above is unchanged
    late_result_case();

    if (overlap == 0) error("no set was accepted while another was open");
    foreach (status_count[st]) $display("  status 0x%02h: %0d sets", st, status_count[st]);
    $display("  %0d hit records, %0d sets accepted with another open, %0d cycles", records,
             overlap, cycle);
    $display("  %0d dispatch choices checked, %0d resets in traffic, %0d sets cut off",
             policy_checks, resets, sets.find(x) with (x.abandoned).size());
    $display("  %0d jobs sent beside a decoding job of another set", mixed_sets);
    $display("  %0d PBCH completions, %0d PBCH records, %0d PBCH jobs cut off", pbch_done,
             pbch_records, pbchs.find(x) with (x.abandoned).size());
    $display("  contested dispatch: PBCH higher %0d, search higher %0d, equal %0d (%0d to PBCH)",
             prio_cases[0], prio_cases[1], prio_cases[2], prio_turns[1]);
    $display("  aborts: %0d sets and %0d PBCH jobs dropped, %0d slots killed, %0d results",
             aborted_sets, aborted_pbch, kills, late_results);
    $display("  around an abort, %0d repeated sets, %0d busy checks", repeats, busy_checks);
    for (int r = 0; r < 2; r++) begin
      for (int k = 0; k < Triggers; k++) begin
        $display("  abort of ring %0d with %s: %0d", r, trigger_name[r][k], abort_hits[r][k]);
        if (abort_hits[r][k] == 0)
          error($sformatf("abort of ring %0d with %s never reached", r, trigger_name[r][k]));
      end
    end
    if (resets == 0) error("no reset in traffic");
    if (mixed_sets == 0) error("no job sent while a job of another set was decoding");
    if (prio_cases[0] == 0 || prio_cases[1] == 0) error("ring priority not seen in both orders");
    if (prio_turns[0] == 0 || prio_turns[1] == 0) error("equal priorities never took turns");
    if (kills == 0) error("no engine slot was killed by an abort");
    for (int r = 0; r < 2; r++) begin
      $display(
          "  abort of ring %0d held open %0d cycles: %0d jobs of the other ring, %0d into freed slots, %0d freed tags reused",
          r, HoldOpen, held_other_jobs[r], held_slot_reuse[r], held_tag_reuse[r]);
      if (held_other_jobs[r] == 0 || held_slot_reuse[r] == 0 || held_tag_reuse[r] == 0)
        error($sformatf("the abort of ring %0d held open kept slots or tags from the other ring", r
              ));
    end
    $display("  slots freed by an abort reused during it: %0d, tags: %0d", slot_reuse, tag_reuse);
    $display("  %0d prefetches, %0d binds, %0d dropped unbound, at most %0d unbound of %0d",
             prefetches, binds, rrec_drops, unbound_max, CFG.llr_buffers);
    $display("  pool: at most %0d jobs, %0d dispatches ahead of an older job, %0d flushed",
             pool_peak, out_of_order, flushes);
    $display("  %0d prefetches from a held pool in %0d cycles", CFG.llr_buffers, burst_span);
    $display(
        "  contested with a pool of two or more: PBCH higher %0d, search higher %0d, equal %0d",
        prio_with_pool[0], prio_with_pool[1], prio_with_pool[2]);
    $display("  aborted results: %0d marked, %0d taken", aborted_held, aborted_taken);
    $display("  %0d jobs started, %0d moves (%0d in random traffic), %0d moves held back a cycle",
             starts, move_log.size(), moves_in_traffic, moves_deferred);
    $display("  %0d directed move cases, at most %0d buffers held, %0d full pools",
             move_cases, held_max, full_pools);
    $display("  store: %0d lookups, %0d constructions, %0d fills (%0d after a move), %0d cycles of lookup stall, %0d directed cases",
             lookups, cons_requests, fills, refills, look_stalls, store_cases);
    if (cons_requests == 0 || cons_requests >= lookups) error("no job shared a construction");
    if (look_stalls == 0) error("no lookup waited for a free store entry");
    if (NE > 1 && refills == 0) error("no moved job was filled again from its entry");
    if (store_cases != 4) error("a store case did not run");
    begin
      string gaps;
      gaps = "";
      foreach (two_error_gaps[i]) gaps = {gaps, $sformatf(" %0d", two_error_gaps[i])};
      $display("  two LLR errors of a set taken apart by%s cycles", gaps);
    end
    $display("  pool abort: %0d dropped prefetches, %0d PBCH dispatches, %0d aborted results",
             pool_abort_tags, pool_abort_pbch, pool_abort_aborted);
    if (unbound_max != CFG.llr_buffers) error("the unbound prefetches never reached the buffers");
    if (pool_peak < CFG.reorder_depth || out_of_order == 0)
      error("the pool never filled or kept expansion order");
    if (full_pools < 4) error("a full window of jobs never waited in the pool");
    if (NE > 1 && (move_log.size() == 0 || held_max == 0))
      error("no job moved or no buffer was held");
    if (flushes == 0) error("no job was flushed after an LLR error");
    if (prio_with_pool[0] == 0 || prio_with_pool[1] == 0 || prio_with_pool[2] == 0)
      error("ring priority beside a pool not seen in every order");
    if (aborted_taken == 0) error("no aborted result was taken");
    if (pool_abort_tags < 2 || pool_abort_pbch == 0 || pool_abort_aborted == 0)
      error("pool abort missed dropped prefetches, PBCH traffic or the held result");
    if (late_results == 0) error("no result came from an engine around an abort");
    begin
      int st_seen[int];
      foreach (pbchs[i]) begin
        if (!pbchs[i].abandoned && !pbchs[i].aborted) begin
          st_seen[int'(pbchs[i].exp_cpl.status)*2+int'(pbchs[i].o.status==SHM_DEC_HIT)]++;
        end
      end
      if (!st_seen.exists(
              int'(SHM_ST_OK) * 2 + 1
          ) || !st_seen.exists(
              int'(SHM_ST_OK) * 2
          ) || !st_seen.exists(
              int'(SHM_ST_READ_ERR) * 2
          ) || !(st_seen.exists(
              int'(SHM_ST_WRITE_ERR) * 2
          ) || st_seen.exists(
              int'(SHM_ST_WRITE_ERR) * 2 + 1
          )))
        error("PBCH hit, miss, LLR error or write error not completed");
    end
    if (errors != 0) begin
      $display("FAIL %0d errors", errors);
      $fatal(1, "errors");
    end
    $display("PASS");
    $finish;
  end

endmodule
