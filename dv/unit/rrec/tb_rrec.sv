// =============================================================================
// tb_rrec.sv
// Rate recovery unit testbench
// =============================================================================

// Testbench bookkeeping (counts, queues, expected values and model state) is
// updated with blocking assignments in clocked processes.
/* verilator lint_off BLKSEQ */

// Testbench variables are declared with their start value and then
// changed by the processes that own them.
/* verilator lint_off PROCASSINIT */

// Testbench helpers keep values in int and whole-word variables and read
// only the bits that matter.
/* verilator lint_off UNUSEDSIGNAL */

// The stimulus, memory and checker processes share the job list, the
// fetch pointer and the error count, each update made by the process
// that sees its event.
/* verilator lint_off MULTIDRIVENPROC */

module tb_rrec;
  import shm_pkg::*;

  parameter int BUILD = 0;

  localparam shm_cfg_t CFG = (BUILD == 0) ? SHM_CFG_LARGE : SHM_CFG_SMALL;
  localparam int MemBytes = 1 << 20;
  localparam int Watchdog = 3_000_000;

  // ===========================================================================
  // Clock, reset and DUT
  // ===========================================================================

  logic clk = 1'b0;
  logic rst_ni = 1'b0;

  always #5 clk = ~clk;

  logic            [SHM_RINGS-1:0] abort = '0;
  logic            [SHM_RINGS-1:0] busy;
  logic                            req_valid;
  logic                            req_ready;
  shm_rrec_req_t                   req;
  logic                            rd_req_valid;
  logic                            rd_req_ready;
  shm_dma_rd_req_t                 rd_req;
  logic                            rd_rsp_valid;
  shm_dma_rd_rsp_t                 rd_rsp;
  logic                            wr_valid;
  shm_llr_wr_t                     wr;

  shm_rrec #(
      .CFG(CFG)
  ) u_dut (
      .clk               (clk),
      .rst_ni            (rst_ni),
      .abort_i           (abort),
      .busy_o            (busy),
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

  // latency 0 draws a random one per fetch; abortable jobs belong to the
  // abort phase, where rings 1 and 2 are aborted at random
  typedef struct {
    int engine;
    int slot;
    int ring;
    int addr;
    int e;
    int n_log;
    int mode;
    bit err;
    bit ideal;
    int latency;
    bit abortable;
    bit accept_abort;
    bit abort_seen;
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

  localparam int LongLatency = 150;

  int next_addr = 0;
  int random_jobs;
  int reset_job;
  int latency_first;
  int latency_last;
  int abort_first;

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
    job.engine       = $urandom_range(CFG.num_engines - 1);
    job.slot         = $urandom_range(1);
    job.addr         = next_addr + $urandom_range(15);
    job.e            = e;
    job.n_log        = n_log;
    job.mode         = mode;
    job.ring         = $urandom_range(SHM_RINGS - 1);
    job.err          = 1'b0;
    job.ideal        = 1'b0;
    job.latency      = 0;
    job.abortable    = 1'b0;
    job.accept_abort = 1'b0;
    job.abort_seen   = 1'b0;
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

    // a long fixed read latency with requests back to back, so that reads
    // overlap, over short and long jobs and saturating fills
    latency_first = jobs.size();
    for (int i = 0; i < 40; i++) begin
      int n_log = 5 + $urandom_range(4);
      int n = 1 << n_log;
      int e = (i % 4 == 3) ? 1 + $urandom_range(4095) : 1 + $urandom_range(2 * n);
      add_job(e, n_log, (e >= n) ? 0 : 1 + $urandom_range(1), (i % 5 == 4) ? 1 + $urandom_range(2
              ) : 0);
      jobs[jobs.size()-1].latency = LongLatency;
    end
    latency_last = jobs.size();

    // rings 1 and 2 aborted at random while their jobs wait, fetch, fill or
    // drain, rings 0 and 3 never
    abort_first  = jobs.size();
    for (int i = 0; i < 120; i++) begin
      int n_log = 5 + $urandom_range(4);
      int n = 1 << n_log;
      int e = 1 + $urandom_range(2 * n);
      add_job(e, n_log, (e >= n) ? 0 : 1 + $urandom_range(1), 0);
      jobs[jobs.size()-1].latency   = 20 + $urandom_range(130);
      jobs[jobs.size()-1].abortable = 1'b1;
    end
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
      if (!req_valid && (jobs[issued].ideal || (issued > reset_job && !jobs[issued].abortable)
                         || $urandom_range(
              3
          ) != 0)) begin
        req_valid    = 1'b1;
        req.engine   = SHM_ENG_W'(jobs[issued].engine);
        req.slot     = jobs[issued].slot[0];
        req.llr_addr = SHM_ADDR_W'(jobs[issued].addr);
        req.e        = SHM_E_W'(jobs[issued].e);
        req.n_log    = SHM_N_LOG_W'(jobs[issued].n_log);
        req.rm_mode  = shm_rm_mode_e'(jobs[issued].mode);
        req.ring     = SHM_RING_W'(jobs[issued].ring);
      end
      @(posedge clk);
      if (req_valid && req_ready) begin
        accept_cycle[issued] = cycle;
        jobs[issued].accept_abort = abort[jobs[issued].ring];
        jobs[issued].abort_seen = abort[jobs[issued].ring];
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
  // Latency runs from the request, so fetches overlap as on the bus. Jobs
  // of the latency and abort phases take their own fixed latency.
  localparam int MaxLatency = 24;
  localparam int IdealLatency = 16;
  typedef struct {
    int addr;
    int len;
    int tag;
    int err_beat;
    bit ideal;
    bit gaps;
    int ready_at;
    int epoch;
  } fetch_t;

  fetch_t fetches    [$];
  int     resets = 0;

  always @(negedge rst_ni) resets++;

  // next job that may fetch, jobs dropped before their fetch are passed over
  int fetch_job = 0;
  int reads_open = 0;
  int reads_open_max = 0;
  int skipped_fetches = 0;

  always @(negedge clk) begin
    rd_req_ready <= (fetch_job < jobs.size() && (jobs[fetch_job].ideal
        || (jobs[fetch_job].latency != 0 && !jobs[fetch_job].abortable)))
        || ($urandom_range(3) != 0);
  end

  always @(posedge clk) begin
    if (rst_ni && rd_req_valid && rd_req_ready) begin
      fetch_t f;
      f.addr     = int'(rd_req.addr);
      f.len      = int'(rd_req.len);
      f.tag      = int'(rd_req.tag);
      f.err_beat = ($urandom_range(7) == 0) ? $urandom_range((f.len + 15) / 16 - 1) : -1;
      f.ideal    = 1'b0;
      f.gaps     = 1'b1;
      f.epoch    = resets;
      f.ready_at = cycle + $urandom_range(MaxLatency);
      while (fetch_job < jobs.size() && jobs[fetch_job].addr != f.addr && jobs[fetch_job].abort_seen) begin
        fetch_job++;
        skipped_fetches++;
      end
      if (fetch_job >= jobs.size() || f.addr != jobs[fetch_job].addr || f.len != jobs[fetch_job].e) begin
        $display("ERROR fetch for job %0d: addr %0d len %0d", fetch_job, f.addr, f.len);
        errors++;
      end else begin
        job_t job;
        job = jobs[fetch_job];
        if (job.accept_abort) begin
          $display("ERROR job %0d fetched although its ring was aborted when it was taken",
                   fetch_job);
          errors++;
        end
        if (job.ideal || job.latency != 0) begin
          f.err_beat = -1;
          f.ideal    = job.ideal;
          f.gaps     = !job.ideal && job.abortable;
          f.ready_at = cycle + (job.ideal ? IdealLatency : job.latency);
        end
        jobs[fetch_job].err = (f.err_beat >= 0);
      end
      fetch_job++;
      fetches.push_back(f);
      reads_open++;
      if (reads_open > reads_open_max && fetch_job > latency_first && fetch_job <= latency_last)
        reads_open_max = reads_open;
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
        reads_open   = 0;
        rd_rsp_valid = 1'b0;
        wait (rst_ni);
      end else if (fetches.size() != 0) begin
        f = fetches.pop_front();
        beats = (f.len + 15) / 16;
        while (cycle < f.ready_at && f.epoch == resets) @(negedge clk);
        for (int b = 0; b < beats && f.epoch == resets; b++) begin
          while (f.gaps && $urandom_range(
              4
          ) == 0) begin
            rd_rsp_valid = 1'b0;
            @(negedge clk);
          end
          // a fetch cut by reset sends nothing more
          rd_rsp_valid = (f.epoch == resets);
          rd_rsp.tag   = SHM_DMA_TAG_W'(f.tag);
          rd_rsp.last  = (b == beats - 1);
          rd_rsp.err   = (b == f.err_beat);
          for (int j = 0; j < 16; j++) begin
            rd_rsp.data[8*j+:8] = (16 * b + j < f.len) ? mem[f.addr+16*b+j] : 8'($urandom);
          end
          @(negedge clk);
        end
        rd_rsp_valid = 1'b0;
        if (f.epoch == resets) reads_open--;
      end
    end
  end

  // ===========================================================================
  // Abort driver
  // ===========================================================================

  // Rings 1 and 2 are aborted for 1 to 300 cycles at a time during the abort
  // phase. A job counts as seen by the abort from its handshake to its
  // first slot row.
  int aborts = 0;

  initial begin
    wait (issued > abort_first);
    while (checked < jobs.size()) begin
      repeat ($urandom_range(1, 250)) @(negedge clk);
      abort[1+$urandom_range(1)] = 1'b1;
      aborts++;
      repeat ($urandom_range(1, 300)) @(negedge clk);
      abort = '0;
    end
  end

  always @(posedge clk) begin
    for (int i = checked; i < issued; i++) begin
      if (abort[jobs[i].ring] && !(i == checked && row_expected != 0)) jobs[i].abort_seen = 1'b1;
    end
  end

  // ===========================================================================
  // Slot write checker
  // ===========================================================================

  int row_expected = 0;
  int dropped = 0;
  int abort_full = 0;

  // rows of the job cut by reset are not checked
  always @(posedge clk) begin
    if (!rst_ni && issued > reset_job) begin
      checked      = reset_job + 1;
      fetch_job    = reset_job + 1;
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
        bit   drop;
        job  = jobs[checked];
        rows = (1 << job.n_log) / 16;

        // one row with last and err at row 0 ends a job dropped by the abort
        drop = (row_expected == 0) && wr.last;
        if (drop) begin
          bad = (int'(wr.engine) != job.engine) || (int'(wr.slot) != job.slot) || (wr.row != '0)
              || !wr.err || (wr.llr != '0) || !job.abort_seen;
          if (bad) begin
            errors++;
            if (errors < 10)
              $display(
                  "ERROR job %0d ring %0d dropped (abort seen %0d): engine %0d slot %0d row %0d err %0d",
                  checked,
                  job.ring,
                  job.abort_seen,
                  wr.engine,
                  wr.slot,
                  wr.row,
                  wr.err
              );
          end
          dropped++;
          last_cycle[checked] = cycle;
          checked++;
        end else begin
          bad  = (int'(wr.engine) != job.engine) || (int'(wr.slot) != job.slot)
              || (int'(wr.row) != row_expected) || (wr.last != (row_expected == rows - 1))
              || (wr.err != (wr.last && job.err)) || job.accept_abort;
          for (int t = 0; t < 16; t++) begin
            if (int'($signed(wr.llr[t])) != job.llr[16*row_expected+t]) bad = 1'b1;
          end
          if (bad) begin
            errors++;
            if (errors < 10) begin
              $display("ERROR job %0d (E %0d N %0d mode %0d ring %0d abort %0d/%0d) row %0d",
                       checked, job.e, 1 << job.n_log, job.mode, job.ring, job.accept_abort,
                       job.abort_seen, row_expected);
              for (int t = 0; t < 16; t++) begin
                $display("  lane %0d: seen %0d expected %0d", t, $signed(wr.llr[t]),
                         job.llr[16*row_expected+t]);
              end
              $display("  engine %0d/%0d slot %0d/%0d row %0d last %0d err %0d/%0d", wr.engine,
                       job.engine, wr.slot, job.slot, wr.row, wr.last, wr.err, job.err);
            end
          end
          if (row_expected == rows - 1) begin
            if (job.abort_seen) abort_full++;
            row_expected = 0;
            last_cycle[checked] = cycle;
            checked++;
          end else begin
            row_expected++;
          end
        end
      end
    end
  end

  // ===========================================================================
  // Busy checker
  // ===========================================================================

  // busy[r] is high from the cycle after a request handshake of ring r up to
  // the cycle of its last slot row, and low otherwise.
  int open_ring[SHM_RINGS] = '{default: 0};
  int open_order[$];
  int busy_errors = 0;

  always @(posedge clk) begin
    if (!rst_ni) begin
      foreach (open_ring[r]) open_ring[r] = 0;
      open_order.delete();
    end else begin
      for (int r = 0; r < SHM_RINGS; r++) begin
        if (busy[r] != (open_ring[r] != 0)) begin
          busy_errors++;
          if (busy_errors < 10)
            $display(
                "ERROR cycle %0d busy[%0d] = %0d with %0d jobs open",
                cycle,
                r,
                busy[r],
                open_ring[r]
            );
        end
      end
      if (wr_valid && wr.last && open_order.size() != 0) open_ring[open_order.pop_front()]--;
      if (req_valid && req_ready) begin
        open_ring[req.ring]++;
        open_order.push_back(int'(req.ring));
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

  // With a fixed latency L and reads overlapped, a job takes about
  // L / (reads open) plus its transfer, and never the whole L + transfer.
  task automatic report_latency_phase();
    int span = last_cycle[latency_last-1] - accept_cycle[latency_first];
    int beats = 0;
    for (int i = latency_first; i < latency_last; i++) beats += (jobs[i].e + 15) / 16;
    $display(
        "tb_rrec: read latency %0d, %0d jobs (%0d beats) in %0d cycles, %0d reads open at most",
        LongLatency, latency_last - latency_first, beats, span, reads_open_max);
    if (reads_open_max < 2) begin
      $display("ERROR at most %0d LLR read open at a latency of %0d", reads_open_max, LongLatency);
      errors++;
    end
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > Watchdog) begin
      $fatal(1, "FAIL watchdog: %0d of %0d jobs checked", checked, jobs.size());
    end
    if (rst_ni && checked == jobs.size() && jobs.size() != 0) begin
      report_cycles();
      report_latency_phase();
      $display(
          "tb_rrec: abort phase, %0d aborts, %0d jobs dropped, %0d fetches passed over, %0d seen but written whole",
          aborts, dropped, skipped_fetches, abort_full);
      if (dropped == 0 || skipped_fetches == 0) begin
        $display("ERROR the abort phase dropped no job or passed over no fetch");
        errors++;
      end
      if (busy_errors != 0) begin
        $display("ERROR %0d busy mismatches", busy_errors);
        errors++;
      end
      if (errors != 0) begin
        $fatal(1, "FAIL %0d errors in %0d jobs", errors, checked);
      end
      $display("tb_rrec: %0d jobs in %0d cycles", checked, cycle);
      $display("PASS");
      $finish;
    end
  end

endmodule
