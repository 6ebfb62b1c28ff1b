// =============================================================================
// tb_search.sv
// Self-checking testbench for shm_search
// =============================================================================

module tb_search;
  import shm_pkg::*;

  parameter int BUILD = 0;

  localparam shm_cfg_t CFG = (BUILD == 0) ? SHM_CFG_LARGE : SHM_CFG_SMALL;
  localparam int NE = CFG.num_engines;
  localparam int Watchdog = 3_000_000;
  localparam int RandomSets = (BUILD == 0) ? 200 : 120;
  localparam int ResetAfter = 12;

  localparam logic [31:0] CandBase = 32'h1000_0000;
  localparam logic [31:0] LlrBase = 32'h4000_0000;
  localparam logic [31:0] HitBase = 32'h8000_0000;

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

  logic            set_valid;
  logic            set_ready;
  shm_set_desc_t   set_desc;
  logic            cpl_valid;
  logic            cpl_ready;
  shm_cpl_req_t    cpl;
  logic            rq_valid;
  logic            rq_ready;
  shm_dma_rd_req_t rq;
  logic            rs_valid;
  shm_dma_rd_rsp_t rs;
  logic            wq_valid;
  logic            wq_ready;
  shm_dma_wr_req_t wq;
  logic            wd_valid;
  logic            wd_ready;
  shm_dma_wr_dat_t wd;
  logic            ws_valid;
  shm_dma_wr_rsp_t ws;
  logic            job_valid [NE];
  logic            job_ready [NE];
  shm_slot_job_t   job       [NE];
  logic            cq_valid;
  logic            cq_ready;
  shm_cons_req_t   cq;
  logic            rr_valid;
  logic            rr_ready;
  shm_rrec_req_t   rr;
  logic            res_valid [NE];
  logic            res_ready [NE];
  shm_dec_result_t res       [NE];
  shm_eng_status_t eng_status[NE];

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
      .job_valid_o        (job_valid),
      .job_ready_i        (job_ready),
      .job_o              (job),
      .cons_req_valid_o   (cq_valid),
      .cons_req_ready_i   (cq_ready),
      .cons_req_o         (cq),
      .rrec_req_valid_o   (rr_valid),
      .rrec_req_ready_i   (rr_ready),
      .rrec_req_o         (rr),
      .res_valid_i        (res_valid),
      .res_ready_o        (res_ready),
      .res_i              (res),
      .eng_status_i       (eng_status)
  );

  // ===========================================================================
  // Test data
  // ===========================================================================

  class outcome_c;
    shm_dec_status_e                 status;
    logic            [SHM_A_MAX-1:0] payload;
    logic            [         15:0] metric;
    logic            [          1:0] rnti_idx;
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
    bit                    shared;
    // expectations
    logic          [255:0] exp_rec     [ $];
    shm_cpl_req_t          exp_cpl;
    int                    exp_jobs;
  endclass

  set_c             sets          [$];
  outcome_c         outcomes      [logic [53:0]];
  int               dispatched    [logic [61:0]];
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

  function automatic int set_of_job(shm_dec_job_t j);
    logic [79:0] sig;
    sig = sig_of(j.rnti, j.metric_limit);
    return set_by_sig.exists(sig) ? set_by_sig[sig] : -1;
  endfunction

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

  function automatic logic [255:0] record_of(set_c s, int j, int size, outcome_c o);
    logic [255:0] r;
    int a;
    a = int'(s.desc.size_a[size]);
    r = '0;
    r[7:0] = 8'(j);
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
    int fail_skipped;
    int fail_j;
    s.exp_rec.delete();
    s.exp_jobs = 0;
    skipped = 0;
    hits = 0;
    overflow = 0;
    write_err = 0;
    failed = 0;
    fail_skipped = 0;
    fail_j = 0;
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
        if (!failed) s.exp_jobs++;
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
          do o.rnti_idx = 2'($urandom_range(0, 3)); while (!s.desc.rnti_en[o.rnti_idx]);
          outcomes[key] = o;
        end
        // jobs after the failing one may still be sent, so they get outcomes too
        if (failed) continue;
        case (outcomes[key].status)
          SHM_DEC_LLR_ERR: begin
            failed = 1;
            fail_skipped = skipped;
            fail_j = j;
          end
          SHM_DEC_HIT: begin
            if (hits < int'(s.desc.hit_cap)) begin
              s.exp_rec.push_back(record_of(s, j, z, outcomes[key]));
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
      s.exp_jobs = 0;
      s.exp_cpl.status = SHM_ST_READ_ERR;
      s.exp_cpl.count = '0;
      s.exp_cpl.skipped = '0;
    end else if (failed) begin
      s.exp_cpl.status   = SHM_ST_READ_ERR;
      s.exp_cpl.skipped  = 16'(fail_skipped);
      s.exp_cpl.fail_idx = 8'(fail_j);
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
    s.desc.ee_dis = 1'($urandom_range(0, 1));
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
  // Set driver
  // ===========================================================================

  int set_next = 0;
  int set_gap = 0;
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
      if (!(set_valid && !set_ready)) begin
        if (set_next < sets.size() && set_gap == 0) begin
          set_valid <= 1'b1;
          set_desc  <= sets[set_next].desc;
        end else begin
          set_valid <= 1'b0;
        end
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

  bit                  eng_busy       [NE] [2];
  shm_dec_job_t        eng_job        [NE] [2];
  bit                  eng_cons       [NE] [2];
  bit                  eng_rrec       [NE] [2];
  longint              eng_ready      [NE] [2];
  int                  eng_res_slot   [NE];
  bit                  in_engine      [16];
  logic         [15:0] eng_remaining  [NE];
  int                  eng_linger     [NE];
  int                  tag_set        [16];
  int                  mixed_sets = 0;
  int                  lat_max = 400;

  for (genvar g = 0; g < NE; g++) begin : g_engine
    assign job_ready[g] = !eng_busy[g][job[g].slot];
    always_comb begin
      eng_status[g] = '0;
      eng_status[g].slot_free = {!eng_busy[g][1], !eng_busy[g][0]};
      // an engine may still report active for a few cycles after its result
      eng_status[g].active    = (eng_busy[g][0] && eng_cons[g][0] && eng_rrec[g][0])
          || (eng_busy[g][1] && eng_cons[g][1] && eng_rrec[g][1]) || (eng_linger[g] > 0);
      eng_status[g].remaining = eng_status[g].active ? eng_remaining[g] : '0;
    end
  end

  function automatic void check_job(shm_dec_job_t j);
    logic [53:0] key;
    int id;
    int k;
    key = key_of(j.llr_addr, j.e, j.a);
    id  = set_of_job(j);
    if (!outcomes.exists(key) || id < 0 || id >= sets.size()) begin
      error($sformatf("unexpected job addr %h e %0d a %0d", j.llr_addr, j.e, j.a));
      return;
    end
    if (dispatched.exists({8'(id), key}))
      error($sformatf("job dispatched twice addr %h e %0d a %0d", j.llr_addr, j.e, j.a));
    dispatched[{8'(id), key}] = 1;
    dispatch_count[id]++;
    k = pad_of(int'(j.a)) + 24;
    if (int'(j.k) != k || int'(j.a_pad) != pad_of(int'(j.a))) error("job k or a_pad");
    if (int'(j.n_log) != ref_n_log(k, int'(j.e)))
      error($sformatf("job n_log %0d for k %0d e %0d", j.n_log, k, j.e));
    if (j.rm_mode != ref_rm(k, int'(j.e), int'(j.n_log))) error("job rm_mode");
    if (j.list_log != sets[id].desc.list_log || j.rnti_en != sets[id].desc.rnti_en ||
        j.rnti != sets[id].desc.rnti || j.ee_dis != sets[id].desc.ee_dis ||
        j.metric_limit != sets[id].desc.metric_limit)
      error("job set fields");
  endfunction

  always @(posedge clk) begin
    if (!rst_ni) begin
      cq_ready <= 1'b0;
      rr_ready <= 1'b0;
      for (int g = 0; g < NE; g++) begin
        res_valid[g]     <= 1'b0;
        res[g]           <= '0;
        eng_remaining[g] <= '0;
        eng_linger[g]    <= 0;
        eng_res_slot[g] = 0;
        for (int z = 0; z < 2; z++) begin
          eng_busy[g][z]  <= 1'b0;
          eng_cons[g][z]  <= 1'b0;
          eng_rrec[g][z]  <= 1'b0;
          eng_ready[g][z] <= 0;
        end
      end
      for (int t = 0; t < 16; t++) in_engine[t] = 0;
    end else begin
      cq_ready <= $urandom_range(0, 2) != 0;
      rr_ready <= $urandom_range(0, 2) != 0;
      for (int g = 0; g < NE; g++) begin
        eng_remaining[g] <= 16'($urandom_range(0, 3));
        if (eng_linger[g] > 0) eng_linger[g] <= eng_linger[g] - 1;
      end

      // construction and rate-recovery requests follow their job
      if (cq_valid && cq_ready) begin
        int g;
        int z;
        g = int'(cq.engine);
        z = int'(cq.slot);
        if (g >= NE || !eng_busy[g][z] || eng_cons[g][z]) error("cons request for no job");
        else if (cq.encode || !cq.ilv_en || !cq.crc_dci || cq.n_pc != 0 || cq.n_pc_wm ||
                 cq.k != 11'(eng_job[g][z].k) || cq.e != eng_job[g][z].e ||
                 cq.n_log != eng_job[g][z].n_log || cq.rm_mode != eng_job[g][z].rm_mode ||
                 cq.a != eng_job[g][z].a || cq.a_pad != eng_job[g][z].a_pad)
          error("cons request fields");
        if (g < NE) eng_cons[g][z] <= 1'b1;
      end
      if (rr_valid && rr_ready) begin
        int g;
        int z;
        g = int'(rr.engine);
        z = int'(rr.slot);
        if (g >= NE || !eng_busy[g][z] || eng_rrec[g][z]) error("rrec request for no job");
        else if (rr.llr_addr != eng_job[g][z].llr_addr || rr.e != eng_job[g][z].e ||
                 rr.n_log != eng_job[g][z].n_log || rr.rm_mode != eng_job[g][z].rm_mode)
          error("rrec request fields");
        if (g < NE) eng_rrec[g][z] <= 1'b1;
      end

      for (int g = 0; g < NE; g++) begin
        // job acceptance
        if (job_valid[g] && job_ready[g]) begin
          int z;
          z = int'(job[g].slot);
          check_job(job[g].job);
          if (in_engine[job[g].job.tag]) error("tag already in an engine");
          for (int t = 0; t < 16; t++) begin
            if (in_engine[t] && tag_set[t] != set_of_job(job[g].job)) mixed_sets++;
          end
          tag_set[job[g].job.tag]   = set_of_job(job[g].job);
          in_engine[job[g].job.tag] = 1;
          eng_busy[g][z]  <= 1'b1;
          eng_job[g][z]   <= job[g].job;
          eng_cons[g][z]  <= 1'b0;
          eng_rrec[g][z]  <= 1'b0;
          eng_ready[g][z] <= cycle + longint'($urandom_range(8, lat_max));
        end

        // results, out of order between slots and engines
        if (res_valid[g] && res_ready[g]) begin
          res_valid[g] <= 1'b0;
          eng_busy[g][eng_res_slot[g]] <= 1'b0;
          eng_linger[g] <= ($urandom_range(0, 1) != 0) ? $urandom_range(1, 6) : 0;
          in_engine[res[g].tag] = 0;
        end else if (!res_valid[g]) begin
          bit picked;
          picked = 0;
          for (int z0 = 0; z0 < 2; z0++) begin
            int z;
            z = (z0 + int'(cycle[0])) % 2;
            if (!picked && eng_busy[g][z] && eng_cons[g][z] && eng_rrec[g][z] &&
                cycle >= eng_ready[g][z] && !(job_valid[g] && job_ready[g] && job[g].slot == z[0])) begin
              logic [53:0] key;
              shm_dec_result_t r;
              key = key_of(eng_job[g][z].llr_addr, eng_job[g][z].e, eng_job[g][z].a);
              r = '0;
              r.tag = eng_job[g][z].tag;
              r.cycles = 16'($urandom());
              if (outcomes.exists(key)) begin
                r.status   = outcomes[key].status;
                r.payload  = outcomes[key].payload;
                r.metric   = outcomes[key].metric;
                r.rnti_idx = outcomes[key].rnti_idx;
              end
              res_valid[g] <= 1'b1;
              res[g] <= r;
              eng_res_slot[g] = z;
              picked = 1;
              eng_ready[g][z] <= longint'(1) << 60;
            end
          end
        end
      end
    end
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
      snap_free[g] = int'(!eng_busy[g][0]) + int'(!eng_busy[g][1]);
      snap_idle[g] = !eng_status[g].active && snap_free[g] == 2;
      snap_low[g]  = !eng_busy[g][0];
      snap_rem[g]  = eng_status[g].remaining;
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

  wr_req_t         wr_queue    [$];
  wr_rsp_t         rsp_queue   [$];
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
      if (rsp_queue.size() > 0 && cycle >= rsp_queue[0].at) begin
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

  always @(posedge clk) begin
    if (!rst_ni) begin
      // sets cut off by a reset never complete
      cpl_ready <= 1'b0;
      for (int i = cpl_count; i < set_next; i++) sets[i].abandoned = 1;
      cpl_count <= set_next;
    end else begin
      cpl_ready <= $urandom_range(0, 3) != 0;
      if (cpl_valid && cpl_ready) begin
        if (cpl_count >= set_next) begin
          error("completion for a set not sent");
        end else begin
          set_c s;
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
            error(
                $sformatf(
                "set %0d dispatched %0d jobs, expected %0d", s.id, dispatch_count[s.id], s.exp_jobs
                ));
        end
        cpl_count <= cpl_count + 1;
      end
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


  int status_count[int];
  int resets = 0;

  initial begin
    directed_sets();
    for (int i = 0; i < RandomSets; i++) random_set();
    foreach (sets[i]) status_count[int'(sets[i].exp_cpl.status)]++;
    $display("tb_search: build %0d, %0d engines, %0d sets", BUILD, NE, sets.size());
    repeat (5) @(posedge clk);
    rst_ni <= 1'b1;

    // reset in mid-traffic, with jobs in the engines
    while (!(cpl_count >= ResetAfter && in_engine.sum() with (int'(item)) >= 2)) @(posedge clk);
    rst_ni <= 1'b0;
    repeat ($urandom_range(1, 4)) @(posedge clk);
    rst_ni <= 1'b1;
    resets++;

    wait (cpl_count == sets.size());
    repeat (200) @(posedge clk);
    if (cpl_valid) error("completion beyond the last set");
    if (overlap == 0) error("no set was accepted while another was open");
    foreach (status_count[st]) $display("  status 0x%02h: %0d sets", st, status_count[st]);
    $display("  %0d hit records, %0d sets accepted with another open, %0d cycles", records,
             overlap, cycle);
    $display("  %0d dispatch choices checked, %0d resets in traffic, %0d sets cut off",
             policy_checks, resets, sets.find(x) with (x.abandoned).size());
    $display("  %0d jobs sent beside a decoding job of another set", mixed_sets);
    if (resets == 0) error("no reset in traffic");
    if (mixed_sets == 0) error("no job sent while a job of another set was decoding");
    if (errors != 0) begin
      $display("FAIL %0d errors", errors);
      $fatal(1, "errors");
    end
    $display("PASS");
    $finish;
  end

endmodule
