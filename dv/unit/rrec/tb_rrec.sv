// =============================================================================
// tb_rrec.sv
// Rate recovery unit testbench
// =============================================================================

module tb_rrec;
  import shm_pkg::*;

  parameter int BUILD = 0;

  localparam shm_cfg_t CFG = (BUILD == 0) ? SHM_CFG_LARGE : SHM_CFG_SMALL;
  localparam int MemBytes = 1 << 20;
  localparam int Watchdog = 2_000_000;

  // ===========================================================================
  // Clock, reset and DUT
  // ===========================================================================

  logic clk = 1'b0;
  logic rst_ni = 1'b0;

  always #5 clk = ~clk;

  logic            req_valid;
  logic            req_ready;
  shm_rrec_req_t   req;
  logic            rd_req_valid;
  logic            rd_req_ready;
  shm_dma_rd_req_t rd_req;
  logic            rd_rsp_valid;
  shm_dma_rd_rsp_t rd_rsp;
  logic            wr_valid;
  shm_llr_wr_t     wr;

  shm_rrec #(
      .CFG(CFG)
  ) u_dut (
      .clk               (clk),
      .rst_ni            (rst_ni),
      .req_valid_i       (req_valid),
      .req_ready_o       (req_ready),
      .req_i             (req),
      .llr_rd_req_valid_o(rd_req_valid),
      .llr_rd_req_ready_i(rd_req_ready),
      .llr_rd_req_o      (rd_req),
      .llr_rd_rsp_valid_i(rd_rsp_valid),
      .llr_rd_rsp_i      (rd_rsp),
      .llr_wr_valid_o    (wr_valid),
      .llr_wr_o          (wr)
  );

  // ===========================================================================
  // Reference model of rate recovery
  // ===========================================================================

  // 38.212 Table 5.4.1.1-1
  int pattern[32] = '{
      0,
      1,
      2,
      4,
      3,
      5,
      6,
      7,
      8,
      16,
      9,
      17,
      10,
      18,
      11,
      19,
      12,
      20,
      13,
      21,
      14,
      22,
      15,
      23,
      24,
      25,
      26,
      28,
      27,
      29,
      30,
      31
  };

  typedef struct {
    int engine;
    int slot;
    int addr;
    int e;
    int n_log;
    int mode;
    bit err;
    bit ideal;
    int llr[512];
  } job_t;

  logic [7:0] mem        [MemBytes];
  job_t       jobs       [       $];
  int         errors = 0;
  int         cycle = 0;

  function automatic int to_llr(logic [7:0] value);
    int v;
    v = int'(value[5:0]);
    if (v >= 32) v -= 64;
    if (v == -32) v = -31;
    return v;
  endfunction

  function automatic int saturate(int v);
    if (v > 127) return 127;
    if (v < -127) return -127;
    return v;
  endfunction

  function automatic void model(ref job_t job);
    int n;
    int s;
    int w [512];
    n = 1 << job.n_log;
    s = n / 32;
    for (int m = 0; m < n; m++) w[m] = 0;
    unique case (job.mode)
      0: begin
        for (int e = 0; e < job.e; e++) begin
          w[e%n] = saturate(w[e%n] + to_llr(mem[job.addr+e]));
        end
      end
      1: begin
        for (int e = 0; e < job.e; e++) w[n-job.e+e] = to_llr(mem[job.addr+e]);
      end
      default: begin
        for (int m = 0; m < n; m++) begin
          w[m] = (m < job.e) ? to_llr(mem[job.addr+m]) : 127;
        end
      end
    endcase
    for (int m = 0; m < n; m++) begin
      job.llr[pattern[m/s]*s+m%s] = w[m];
    end
  endfunction

  // 38.212 clause 5.3.1 choice of n and clause 5.4.1.1 mode, as doc 6.1 gives them
  function automatic int ceil_log2(int x);
    int c = 0;
    while ((1 << c) < x) c++;
    return c;
  endfunction

  function automatic int code_n_log(int k, int e);
    int ce = ceil_log2(e);
    int n1 = ((8 * e <= 9 * (1 << (ce - 1))) && (16 * k < 9 * e)) ? ce - 1 : ce;
    int n2 = ceil_log2(8 * k);
    int n = n1;
    if (n2 < n) n = n2;
    if (n > 9) n = 9;
    if (n < 5) n = 5;
    return n;
  endfunction

  function automatic int code_mode(int k, int e, int n_log);
    if (e >= (1 << n_log)) return 0;
    if (16 * k <= 7 * e) return 1;
    return 2;
  endfunction

  // ===========================================================================
  // Stimulus list
  // ===========================================================================

  int next_addr = 0;
  int random_jobs;
  int reset_job;

  // E, n and mode of the measured jobs
  localparam int Shapes[6][3] = '{
      '{128, 7, 0},
      '{216, 7, 0},
      '{100, 7, 1},
      '{864, 9, 0},
      '{432, 9, 1},
      '{8192, 9, 0}
  };

  // fill: 0 random bytes, 1 all +31, 2 all -31, 3 all -32
  function automatic void add_job(int e, int n_log, int mode, int fill);
    job_t job;
    if (next_addr + e + 64 > MemBytes) return;
    job.engine = $urandom_range(CFG.num_engines - 1);
    job.slot   = $urandom_range(1);
    job.addr   = next_addr + $urandom_range(15);
    job.e      = e;
    job.n_log  = n_log;
    job.mode   = mode;
    job.err    = 1'b0;
    job.ideal  = 1'b0;
    for (int i = 0; i < e; i++) begin
      logic [7:0] value;
      value = 8'($urandom);
      unique case (fill)
        1: value = {value[7:6], 6'h1f};
        2: value = {value[7:6], 6'h21};
        3: value = {value[7:6], 6'h20};
        default: ;
      endcase
      mem[job.addr+i] = value;
    end
    next_addr = job.addr + e + $urandom_range(40);
    model(job);
    jobs.push_back(job);
  endfunction

  function automatic void add_code(int k, int e);
    int n_log;
    n_log = code_n_log(k, e);
    add_job(e, n_log, code_mode(k, e, n_log), 0);
  endfunction

  function automatic void build_list();
    // every N and mode, aligned and partial beats
    for (int n_log = 5; n_log <= 9; n_log++) begin
      int n = 1 << n_log;
      add_job(n, n_log, 0, 0);
      add_job(n + 1 + $urandom_range(n), n_log, 0, 0);
      add_job(3 * n + 5, n_log, 0, 0);
      add_job(n - 1, n_log, 1, 0);
      add_job(n / 2 + 3, n_log, 1, 0);
      add_job(3 * n / 4, n_log, 1, 0);
      add_job(1 + $urandom_range(n - 2), n_log, 1, 0);
      add_job(n - 1, n_log, 2, 0);
      add_job(n / 2 + 5, n_log, 2, 0);
      add_job(1 + $urandom_range(n - 2), n_log, 2, 0);
    end

    // repetition at saturation
    add_job(8192, 5, 0, 1);
    add_job(8192, 5, 0, 2);
    add_job(8192, 5, 0, 3);
    add_job(8192, 9, 0, 1);
    add_job(8192, 9, 0, 2);
    add_job(4000, 7, 0, 1);

    // the puncturing and shortening switch near K = 7E/16
    for (int e = 100; e < 520; e += 23) begin
      add_code((7 * e) / 16, e);
      add_code((7 * e) / 16 + 1, e);
    end

    // random jobs
    for (int i = 0; i < 80; i++) begin
      int n_log = 5 + $urandom_range(4);
      int n = 1 << n_log;
      int e;
      int mode;
      e = ($urandom_range(3) == 0) ? 1 + $urandom_range(8191) : 1 + $urandom_range(2 * n);
      mode = (e >= n) ? 0 : 1 + $urandom_range(1);
      add_job(e, n_log, mode, ($urandom_range(7) == 0) ? 1 + $urandom_range(2) : 0);
    end
    random_jobs = jobs.size();

    // cycle measurement with a DMA that never stalls, each shape twice
    for (int i = 0; i < 2 * $size(Shapes); i++) begin
      add_job(Shapes[i/2][0], Shapes[i/2][1], Shapes[i/2][2], 0);
      jobs[jobs.size()-1].ideal = 1'b1;
    end

    // reset during this job, then a request in the first cycle after reset
    add_job(600, 9, 0, 0);
    reset_job = jobs.size() - 1;
    add_job(300, 8, 0, 0);
  endfunction

  // ===========================================================================
  // Request driver
  // ===========================================================================

  int issued = 0;
  int checked = 0;
  int accept_cycle[$];
  int last_cycle  [$];

  initial begin
    req_valid = 1'b0;
    req       = '0;
    build_list();
    for (int i = 0; i < jobs.size(); i++) begin
      accept_cycle.push_back(0);
      last_cycle.push_back(0);
    end
    wait (rst_ni);
    while (issued < jobs.size()) begin
      @(negedge clk);
      // measured jobs start from an empty unit and then run back to back
      if ((issued >= random_jobs && issued < reset_job && (issued - random_jobs) % 2 == 0)
          || issued == reset_job) begin
        wait (checked == issued);
        @(negedge clk);
      end
      if (issued == reset_job + 1) begin
        wait (!rst_ni);
        wait (rst_ni);
      end
      if (!req_valid && (jobs[issued].ideal || issued > reset_job || $urandom_range(3) != 0)) begin
        req_valid    = 1'b1;
        req.engine   = SHM_ENG_W'(jobs[issued].engine);
        req.slot     = jobs[issued].slot[0];
        req.llr_addr = SHM_ADDR_W'(jobs[issued].addr);
        req.e        = SHM_E_W'(jobs[issued].e);
        req.n_log    = SHM_N_LOG_W'(jobs[issued].n_log);
        req.rm_mode  = shm_rm_mode_e'(jobs[issued].mode);
      end
      @(posedge clk);
      if (req_valid && req_ready) begin
        accept_cycle[issued] = cycle;
        issued++;
        #1 req_valid = 1'b0;
      end
    end
  end

  // The reset lands while the fetch waits, during the fill or during the
  // read-out, depending on the seed.
  initial begin
    wait (rst_ni);
    wait (issued == reset_job + 1);
    repeat (1 + $urandom_range(90)) @(posedge clk);
    $display("tb_rrec: reset with %0d of %0d rows of job %0d written", row_expected,
             (1 << jobs[reset_job].n_log) / 16, reset_job);
    #2 rst_ni = 1'b0;
    repeat (3) @(posedge clk);
    // the next request is already valid when reset ends
    #2 rst_ni = 1'b1;
  end

  // ===========================================================================
  // DMA LLR client
  // ===========================================================================

  // Random request acceptance, latency and gaps between beats. About one
  // fetch in eight gets an error on one beat, and every beat is still sent.
  // Latency runs from the request, so fetches overlap as on the bus.
  localparam int MaxLatency = 24;
  localparam int IdealLatency = 16;
  typedef struct {
    int addr;
    int len;
    int err_beat;
    bit ideal;
    int ready_at;
    int epoch;
  } fetch_t;

  fetch_t fetches    [$];
  int     resets = 0;

  always @(negedge rst_ni) resets++;
  int fetch_count = 0;

  always @(negedge clk) begin
    rd_req_ready <= (fetch_count < jobs.size() && jobs[fetch_count].ideal) ||
        ($urandom_range(3) != 0);
  end

  always @(posedge clk) begin
    if (rst_ni && rd_req_valid && rd_req_ready) begin
      fetch_t f;
      f.addr     = int'(rd_req.addr);
      f.len      = int'(rd_req.len);
      f.err_beat = ($urandom_range(7) == 0) ? $urandom_range((f.len + 15) / 16 - 1) : -1;
      f.ideal    = fetch_count < jobs.size() && jobs[fetch_count].ideal;
      if (f.ideal) f.err_beat = -1;
      f.epoch    = resets;
      f.ready_at = cycle + (f.ideal ? IdealLatency : $urandom_range(MaxLatency));
      if (fetch_count < jobs.size()) begin
        jobs[fetch_count].err = (f.err_beat >= 0);
        if (f.addr != jobs[fetch_count].addr || f.len != jobs[fetch_count].e) begin
          $display("ERROR fetch %0d: addr %0d len %0d", fetch_count, f.addr, f.len);
          errors++;
        end
      end
      fetch_count++;
      fetches.push_back(f);
    end
  end

  initial begin
    rd_rsp_valid = 1'b0;
    rd_rsp       = '0;
    wait (rst_ni);
    forever begin
      fetch_t f;
      int beats;
      @(negedge clk);
      if (!rst_ni) begin
        // the memory side is reset together with the unit
        fetches.delete();
        rd_rsp_valid = 1'b0;
        wait (rst_ni);
      end else if (fetches.size() != 0) begin
        f = fetches.pop_front();
        beats = (f.len + 15) / 16;
        while (cycle < f.ready_at && f.epoch == resets) @(negedge clk);
        for (int b = 0; b < beats && f.epoch == resets; b++) begin
          while (!f.ideal && $urandom_range(
              4
          ) == 0) begin
            rd_rsp_valid = 1'b0;
            @(negedge clk);
          end
          // a fetch cut by reset sends nothing more
          rd_rsp_valid = (f.epoch == resets);
          rd_rsp.tag   = '0;
          rd_rsp.last  = (b == beats - 1);
          rd_rsp.err   = (b == f.err_beat);
          for (int j = 0; j < 16; j++) begin
            rd_rsp.data[8*j+:8] = (16 * b + j < f.len) ? mem[f.addr+16*b+j] : 8'($urandom);
          end
          @(negedge clk);
        end
        rd_rsp_valid = 1'b0;
      end
    end
  end

  // ===========================================================================
  // Slot write checker
  // ===========================================================================

  int row_expected = 0;

  // rows of the job cut by reset are not checked
  always @(posedge clk) begin
    if (!rst_ni && issued > reset_job) begin
      checked      = reset_job + 1;
      fetch_count  = reset_job + 1;
      row_expected = 0;
    end
    if (rst_ni && wr_valid) begin
      if (checked >= jobs.size()) begin
        $display("ERROR row after the last job");
        errors++;
      end else begin
        job_t job;
        int   rows;
        bit   bad;
        job = jobs[checked];
        rows = (1 << job.n_log) / 16;
        bad  = (int'(wr.engine) != job.engine) || (int'(wr.slot) != job.slot)
            || (int'(wr.row) != row_expected) || (wr.last != (row_expected == rows - 1))
            || (wr.err != (wr.last && job.err));
        for (int t = 0; t < 16; t++) begin
          if (int'($signed(wr.llr[t])) != job.llr[16*row_expected+t]) bad = 1'b1;
        end
        if (bad) begin
          errors++;
          if (errors < 10) begin
            $display("ERROR job %0d (E %0d N %0d mode %0d) row %0d", checked, job.e,
                     1 << job.n_log, job.mode, row_expected);
            for (int t = 0; t < 16; t++) begin
              $display("  lane %0d: seen %0d expected %0d", t, $signed(wr.llr[t]),
                       job.llr[16*row_expected+t]);
            end
            $display("  engine %0d/%0d slot %0d/%0d row %0d last %0d err %0d/%0d", wr.engine,
                     job.engine, wr.slot, job.slot, wr.row, wr.last, wr.err, job.err);
          end
        end
        if (row_expected == rows - 1) begin
          row_expected = 0;
          last_cycle[checked] = cycle;
          checked++;
        end else begin
          row_expected++;
        end
      end
    end
  end

  // ===========================================================================
  // Run control
  // ===========================================================================

  initial begin
    repeat (3) @(posedge clk);
    #1 rst_ni = 1'b1;
  end

  // Latency runs from the request handshake to the last slot row. The
  // interval is between the last rows of the two jobs of one shape.
  task automatic report_cycles();
    $display("tb_rrec: cycles per job, DMA latency %0d and no stalls", IdealLatency);
    $display("      E    N  mode  latency  interval  (E+N)/16  max(E,N)/16");
    for (int i = random_jobs; i < random_jobs + 2 * $size(Shapes); i += 2) begin
      int n = 1 << jobs[i].n_log;
      int latency = last_cycle[i] - accept_cycle[i];
      int interval = last_cycle[i+1] - last_cycle[i];
      int serial = (jobs[i].e + n + 15) / 16;
      int overlap = ((jobs[i].e > n ? jobs[i].e : n) + 15) / 16;
      $display("  %5d  %3d  %4d  %7d  %8d  %8d  %11d", jobs[i].e, n, jobs[i].mode, latency,
               interval, serial, overlap);
      if (latency > serial + IdealLatency + 8 || interval > overlap + IdealLatency + 6) begin
        $display("ERROR cycles above (E + N)/16 + %0d or max(E, N)/16 + %0d", IdealLatency + 8,
                 IdealLatency + 6);
        errors++;
      end
    end
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > Watchdog) begin
      $fatal(1, "FAIL watchdog: %0d of %0d jobs checked", checked, jobs.size());
    end
    if (rst_ni && checked == jobs.size() && jobs.size() != 0) begin
      report_cycles();
      if (errors != 0) begin
        $fatal(1, "FAIL %0d errors in %0d jobs", errors, checked);
      end
      $display("tb_rrec: %0d jobs in %0d cycles", checked, cycle);
      $display("PASS");
      $finish;
    end
  end

endmodule
