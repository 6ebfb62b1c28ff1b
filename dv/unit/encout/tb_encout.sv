// =============================================================================
// tb_encout.sv
// Encoder output half against a bit-serial reference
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

// The job list is filled by the stimulus and marked done by the checker,
// each process writing its own fields.
/* verilator lint_off MULTIDRIVENPROC */

module tb_encout;
  import shm_pkg::*;

  parameter int BUILD = 0;

  localparam shm_cfg_t CFG = (BUILD == 0) ? SHM_CFG_LARGE : SHM_CFG_SMALL;
  localparam int Watchdog = 3_000_000;
  localparam int MaxJobs = 640;
  localparam int MemBytes = 1 << 20;
  localparam logic [31:0] MemBase = 32'hFFF0_0000;
  localparam int IdealLatency = 16;

  // ===========================================================================
  // Clock, reset and DUT
  // ===========================================================================

  logic clk = 1'b0;
  logic rst_ni = 1'b0;

  always #5 clk = ~clk;

  logic            blk_valid;
  logic            blk_ready;
  shm_enc_blk_t    blk;
  logic            word_valid;
  logic            word_ready;
  shm_enc_word_t   word;
  logic            req_valid;
  logic            req_ready;
  shm_dma_wr_req_t req;
  logic            dat_valid;
  logic            dat_ready;
  shm_dma_wr_dat_t dat;
  logic            rsp_valid;
  shm_dma_wr_rsp_t rsp;
  logic            cpl_valid;
  logic            cpl_ready;
  shm_cpl_req_t    cpl;
  logic            abort;
  logic            busy;

  shm_enc_out #(
      .CFG(CFG)
  ) u_dut (
      .clk                 (clk),
      .rst_ni              (rst_ni),
      .blk_valid_i         (blk_valid),
      .blk_ready_o         (blk_ready),
      .blk_i               (blk),
      .word_valid_i        (word_valid),
      .word_ready_o        (word_ready),
      .word_i              (word),
      .coded_wr_req_valid_o(req_valid),
      .coded_wr_req_ready_i(req_ready),
      .coded_wr_req_o      (req),
      .coded_wr_dat_valid_o(dat_valid),
      .coded_wr_dat_ready_i(dat_ready),
      .coded_wr_dat_o      (dat),
      .coded_wr_rsp_valid_i(rsp_valid),
      .coded_wr_rsp_i      (rsp),
      .cpl_valid_o         (cpl_valid),
      .cpl_ready_i         (cpl_ready),
      .cpl_o               (cpl),
      .abort_i             (abort),
      .busy_o              (busy)
  );

  // ===========================================================================
  // Jobs
  // ===========================================================================

  typedef struct {
    int blocks;
    bit err;
    int e_r;
    int e_total;
    int n_log;
    int mode;
    int out_addr;
    int bytes;
    int entry;
    bit force_err;
    bit ideal;
    bit write_err;
    bit aborted;
    bit completed;
    int outstanding;
    int start_cycle;
    int done_cycle;
  } job_t;

  job_t        jobs            [       $];
  logic [31:0] code_words      [ MaxJobs] [   2] [32];
  logic [ 7:0] expected        [ MaxJobs] [1024];
  logic [ 7:0] mem             [MemBytes];
  bit          written         [MemBytes];

  int          errors = 0;
  int          cycle = 0;
  int          next_offset = 0;

  task automatic fail(string text);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, text);
  endtask

  // ===========================================================================
  // Bit-serial reference
  // ===========================================================================

  // 38.212 Table 5.4.1.1-1
  int subblock[32] = '{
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

  bit ref_d[1024];
  bit ref_y[1024];
  bit ref_e[8192];
  bit ref_g[8200];
  byte ref_triangle[128][128];  // 0, 1, or 2 for an unused place

  function automatic int triangle_side(int e);
    int t = 0;
    while (t * (t + 1) / 2 < e) t++;
    return t;
  endfunction

  function automatic void reference(int index);
    job_t job = jobs[index];
    int   n = 1 << job.n_log;
    int   size = n / 32;
    int   pos = 0;
    for (int c = 0; c < job.blocks && !job.err; c++) begin
      int t;
      int k;
      for (int m = 0; m < n; m++) ref_d[m] = code_words[index][c][m/32][m%32];
      for (int m = 0; m < n; m++) ref_y[m] = ref_d[subblock[m/size]*size+m%size];
      for (k = 0; k < job.e_r; k++) begin
        case (job.mode)
          0: ref_e[k] = ref_y[k%n];
          1: ref_e[k] = ref_y[k+n-job.e_r];
          default: ref_e[k] = ref_y[k];
        endcase
      end
      t = triangle_side(job.e_r);
      k = 0;
      for (int i = 0; i < t; i++) begin
        for (int j = 0; j < t - i; j++) begin
          ref_triangle[i][j] = (k < job.e_r) ? byte'(ref_e[k]) : 8'sd2;
          k++;
        end
      end
      for (int j = 0; j < t; j++) begin
        for (int i = 0; i < t - j; i++) begin
          if (ref_triangle[i][j] != 2) begin
            ref_g[pos] = ref_triangle[i][j][0];
            pos++;
          end
        end
      end
    end
    while (pos < job.e_total) begin
      ref_g[pos] = 1'b0;
      pos++;
    end
    for (int b = 0; b < job.bytes; b++) begin
      for (int i = 0; i < 8; i++) begin
        expected[index][b][i] = (8 * b + i < job.e_total) ? ref_g[8*b+i] : 1'b0;
      end
    end
  endfunction

  // cycles of the row writes and column reads for one block
  function automatic int triangle_cycles(int e_r);
    int t = triangle_side(e_r);
    int k = 0;
    int total = 0;
    int i_last = 0;
    int j_last = 0;
    for (int i = 0; i < t && k < e_r; i++) begin
      int valid = (e_r - k < t - i) ? e_r - k : t - i;
      total += (valid + 31) / 32;
      if (k + valid == e_r) begin
        i_last = i;
        j_last = valid - 1;
      end
      k += t - i;
    end
    for (int j = 0; j < t; j++) begin
      int rows = (j <= j_last) ? i_last + 1 : i_last;
      if (t - j < rows) rows = t - j;
      total += (rows + 31) / 32;
    end
    return total;
  endfunction

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  // mode 0 repetition, 1 puncturing, 2 shortening; blocks 0 means an err header
  function automatic int add_job(int blocks, int e_r, int odd, int n_log, int mode, bit ideal);
    job_t job;
    int   index = jobs.size();
    if (index >= MaxJobs) $fatal(1, "FAIL too many jobs");
    job.err = (blocks == 0);
    job.blocks = job.err ? 1 : blocks;
    job.e_r = e_r;
    job.e_total = (blocks == 2) ? 2 * e_r + odd : e_r;
    job.n_log = n_log;
    job.mode = (e_r >= (1 << n_log)) ? 0 : mode;
    job.bytes = (job.e_total + 7) / 8;
    job.out_addr = next_offset + $urandom_range(15);
    next_offset = job.out_addr + job.bytes + 1 + $urandom_range(40);
    if (next_offset + 1100 > MemBytes) $fatal(1, "FAIL memory too small");
    job.entry = index % SHM_RING_JOBS;
    job.force_err = 1'b0;
    job.ideal = ideal;
    job.write_err = 1'b0;
    job.aborted = 1'b0;
    job.completed = 1'b0;
    job.outstanding = 0;
    job.start_cycle = 0;
    job.done_cycle = 0;
    for (int c = 0; c < 2; c++) begin
      for (int w = 0; w < 32; w++) code_words[index][c][w] = $urandom;
    end
    jobs.push_back(job);
    reference(index);
    return index;
  endfunction

  function automatic int random_e(int limit);
    unique case ($urandom_range(
        3
    ))
      0: return 1 + $urandom_range(limit < 200 ? limit - 1 : 199);
      1: return 1 + $urandom_range(limit < 2048 ? limit - 1 : 2047);
      default: return 1 + $urandom_range(limit - 1);
    endcase
  endfunction

  function automatic int add_random_job();
    int kind = $urandom_range(11);
    int n_log = 5 + $urandom_range(5);
    int mode = 1 + $urandom_range(1);
    if (kind == 0) return add_job(0, 1 + $urandom_range(8191), 0, n_log, 0, 1'b0);
    if (kind <= 4) begin
      int e_r = random_e(4096);
      return add_job(2, e_r, (e_r == 4096) ? 0 : $urandom_range(1), n_log, mode, 1'b0);
    end
    return add_job(1, random_e(8192), 0, n_log, mode, 1'b0);
  endfunction

  // headers and words waiting to be offered
  shm_enc_blk_t  header_queue  [$];
  shm_enc_word_t word_queue    [$];
  int            header_job    [$];
  int            submitted = 0;

  function automatic void submit(int index);
    job_t job = jobs[index];
    for (int c = 0; c < job.blocks; c++) begin
      shm_enc_blk_t header;
      header.job.ring = SHM_RING_W'(SHM_RING_UCI);
      header.job.entry = SHM_RJOB_W'(job.entry);
      header.err = job.err;
      header.first = (c == 0);
      header.last = (c == job.blocks - 1);
      header.n_log = SHM_N_LOG_W'(job.n_log);
      header.rm_mode = shm_rm_mode_e'(job.mode);
      header.e_r = SHM_E_W'(job.e_r);
      header.e_total = SHM_E_W'(job.e_total);
      header.out_addr = MemBase + 32'(job.out_addr);
      header_queue.push_back(header);
      header_job.push_back(index);
      if (!job.err) begin
        for (int w = 0; w < (1 << job.n_log) / 32; w++) begin
          word_queue.push_back('{data: code_words[index][c][w],
                               last: w == (1 << job.n_log) / 32 - 1});
        end
      end
    end
    submitted++;
  endfunction

  // ===========================================================================
  // Front end model
  // ===========================================================================

  bit ideal_mode = 1'b0;
  bit cpl_hold = 1'b0;
  int headers_taken = 0;
  int words_taken = 0;
  int last_header_job = -1;

  initial begin
    blk_valid = 1'b0;
    blk = '0;
    wait (rst_ni);
    forever begin
      @(negedge clk);
      if (!blk_valid && header_queue.size() != 0 && (ideal_mode || $urandom_range(2) == 0)) begin
        blk = header_queue.pop_front();
        last_header_job = header_job.pop_front();
        blk_valid = 1'b1;
      end
      @(posedge clk);
      if (blk_valid && blk_ready) begin
        if (!abort) begin
          headers_taken++;
          if (blk.first && jobs[last_header_job].start_cycle == 0) begin
            jobs[last_header_job].start_cycle = cycle;
          end
        end
        #1 blk_valid = 1'b0;
      end
    end
  end

  initial begin
    word_valid = 1'b0;
    word = '0;
    wait (rst_ni);
    forever begin
      @(negedge clk);
      if (!word_valid && word_queue.size() != 0 && (ideal_mode || $urandom_range(3) != 0)) begin
        word = word_queue.pop_front();
        word_valid = 1'b1;
      end
      @(posedge clk);
      if (word_valid && word_ready) begin
        words_taken++;
        #1 word_valid = 1'b0;
      end
    end
  end

  // ===========================================================================
  // Write client model
  // ===========================================================================

  typedef struct {
    int addr;
    int len;
    int tag;
    int beats;
    int got;
    int job;
  } write_t;

  typedef struct {
    int due;
    int tag;
    bit err;
    int job;
  } response_t;

  write_t    writes                [$];
  response_t responses             [$];
  int        pending_responses = 0;
  int        requests_seen = 0;
  bit        req_valid_seen = 1'b0;
  bit        abort_seen = 1'b0;
  int        rsp_job = -1;
  bit        header_taken = 1'b0;
  int        watch_job = -1;
  bit        watch_seen = 1'b0;
  int        forced_errors = 0;

  function automatic int job_of_range(int offset, int len);
    for (int j = 0; j < jobs.size(); j++) begin
      if (offset >= jobs[j].out_addr && offset + len <= jobs[j].out_addr + jobs[j].bytes) begin
        return j;
      end
    end
    return -1;
  endfunction

  always @(negedge clk) begin
    req_ready <= ideal_mode || $urandom_range(3) != 0;
    dat_ready <= writes.size() != 0 && (ideal_mode || $urandom_range(4) != 0);
    cpl_ready <= !cpl_hold && (ideal_mode || $urandom_range(2) != 0);
    if (responses.size() != 0 && responses[0].due <= cycle) begin
      automatic response_t r = responses.pop_front();
      rsp_valid <= 1'b1;
      rsp.tag   <= SHM_DMA_TAG_W'(r.tag);
      rsp.err   <= r.err;
      rsp_job   <= r.job;
      if (r.err && r.job >= 0) jobs[r.job].write_err = 1'b1;
    end else begin
      rsp_valid <= 1'b0;
      rsp       <= '0;
    end
  end

  always @(posedge clk) begin
    if (rst_ni) begin
      // nothing may be left once the unit reports idle
      if (!busy && (writes.size() != 0 || pending_responses != 0 || cpl_valid || req_valid
          || dat_valid)) begin
        fail($sformatf(
             "idle with %0d writes and %0d responses outstanding", writes.size(), pending_responses
             ));
      end

      // a header taken makes the unit busy from the next cycle
      if (header_taken && !busy) fail("not busy after taking a header");
      header_taken = blk_valid && blk_ready && !abort;

      // the abort is raised between edges, so the unit sees it one edge later
      if (req_valid && !req_valid_seen && abort_seen) fail("request raised under abort");
      req_valid_seen = req_valid && !req_ready;
      abort_seen = abort;

      if (req_valid && req_ready) begin
        write_t w;
        w.addr  = int'(req.addr - MemBase);
        w.len   = int'(req.len);
        w.tag   = int'(req.tag);
        w.beats = (w.len + 15) / 16;
        w.got   = 0;
        w.job   = job_of_range(w.addr, w.len);
        if (w.len == 0 || w.job < 0) begin
          fail($sformatf("request at %0d of %0d bytes outside every output", w.addr, w.len));
        end else begin
          jobs[w.job].outstanding++;
          if (w.job == watch_job
              && w.addr + w.len == jobs[w.job].out_addr + jobs[w.job].bytes) begin
            watch_seen = 1'b1;
          end
        end
        writes.push_back(w);
        pending_responses++;
        requests_seen++;
      end

      if (dat_valid && dat_ready) begin
        if (writes.size() == 0) begin
          fail("data beat without a request");
        end else begin
          automatic write_t w = writes[0];
          if (dat.last != (w.got == w.beats - 1)) fail("data last flag");
          for (int b = 0; b < 16; b++) begin
            automatic int byte_idx = 16 * w.got + b;
            if (byte_idx < w.len) begin
              automatic int a = w.addr + byte_idx;
              if (written[a]) fail($sformatf("byte %0d written twice", a));
              written[a] = 1'b1;
              mem[a] = dat.data[8*b+:8];
            end
          end
          writes[0].got++;
          if (writes[0].got == w.beats) begin
            response_t r;
            bit inject;
            inject = w.job >= 0 && !jobs[w.job].ideal &&
                (jobs[w.job].force_err || $urandom_range(79) == 0);
            if (w.job >= 0 && jobs[w.job].force_err) begin
              jobs[w.job].force_err = 1'b0;
              forced_errors++;
            end
            r.due = cycle + ((w.job >= 0 && jobs[w.job].ideal) ? IdealLatency : $urandom_range(40));
            r.tag = w.tag;
            r.err = inject;
            r.job = w.job;
            responses.push_back(r);
            void'(writes.pop_front());
          end
        end
      end

      if (rsp_valid) begin
        pending_responses--;
        if (rsp_job >= 0) jobs[rsp_job].outstanding--;
      end
    end
  end

  // ===========================================================================
  // Completion checker
  // ===========================================================================

  int expected_jobs[$];
  int checked = 0;

  task automatic check_job(int index);
    job_t job = jobs[index];
    if (job.outstanding != 0) fail($sformatf("job %0d completed with writes outstanding", index));
    for (int b = 0; b < job.bytes; b++) begin
      int a = job.out_addr + b;
      if (job.err) begin
        if (written[a]) fail($sformatf("job %0d with read error wrote byte %0d", index, b));
      end else if (!written[a]) begin
        fail($sformatf("job %0d byte %0d of %0d not written", index, b, job.bytes));
      end else if (mem[a] !== expected[index][b]) begin
        fail($sformatf(
             "job %0d (blocks %0d E_r %0d E %0d N %0d mode %0d) byte %0d: %02x, expected %02x",
             index,
             job.blocks,
             job.e_r,
             job.e_total,
             1 << job.n_log,
             job.mode,
             b,
             mem[a],
             expected[index][b]
             ));
      end
    end
  endtask

  always @(posedge clk) begin
    if (rst_ni && cpl_valid && cpl_ready) begin
      if (expected_jobs.size() == 0) begin
        fail("completion without a job");
      end else begin
        automatic int index = expected_jobs.pop_front();
        shm_status_e  status;
        status = jobs[index].err ? SHM_ST_READ_ERR :
            jobs[index].write_err ? SHM_ST_WRITE_ERR : SHM_ST_OK;
        if (cpl.job.ring != SHM_RING_W'(SHM_RING_UCI) || int'(cpl.job.entry) != jobs[index].entry
            || cpl.status != status || cpl.count != '0 || cpl.skipped != '0
            || cpl.fail_idx != 8'hFF) begin
          fail($sformatf(
               "job %0d completion: entry %0d status %02x, expected entry %0d status %02x",
               index,
               cpl.job.entry,
               cpl.status,
               jobs[index].entry,
               status
               ));
        end
        check_job(index);
        jobs[index].completed  = 1'b1;
        jobs[index].done_cycle = cycle;
        checked++;
      end
    end
  end

  // ===========================================================================
  // Abort
  // ===========================================================================

  // The abort is held for at least four cycles and until the unit is idle,
  // as the register block does. Jobs not yet completed are dropped, except
  // a completion already on offer.
  int aborts = 0;

  task automatic run_abort();
    @(negedge clk);
    abort = 1'b1;
    header_queue.delete();
    header_job.delete();
    word_queue.delete();
    #1;
    for (int i = 0; i < expected_jobs.size(); i++) begin
      if (!(i == 0 && cpl_valid)) jobs[expected_jobs[i]].aborted = 1'b1;
    end
    if (cpl_valid && expected_jobs.size() != 0) begin
      expected_jobs = '{expected_jobs[0]};
    end else begin
      expected_jobs.delete();
    end
    repeat (4) @(posedge clk);
    cpl_hold = 1'b0;
    while (busy) @(posedge clk);
    @(negedge clk);
    abort = 1'b0;
    aborts++;
  endtask

  // ===========================================================================
  // Run control
  // ===========================================================================

  typedef struct {
    int n_log;
    int e_r;
  } shape_t;

  localparam int Repeats = 3;
  shape_t shapes  [3] = '{'{10, 4096}, '{10, 8192}, '{5, 100}};
  int     measured[$];

  task automatic wait_idle();
    while (expected_jobs.size() != 0 || header_queue.size() != 0 || busy) @(posedge clk);
  endtask

  task automatic queue_job(int index);
    expected_jobs.push_back(index);
    submit(index);
  endtask

  initial begin
    int abort_job;
    int error_job;

    abort = 1'b0;
    repeat (3) @(posedge clk);
    #1 rst_ni = 1'b1;

    // aborts at random points of a large job
    for (int a = 0; a < 6; a++) begin
      int big;
      for (int i = 0; i < 3; i++) queue_job(add_random_job());
      big = (a % 2 == 0) ? add_job(2, 4096 - $urandom_range(200), int'(a % 4 == 0), 10, 0, 1'b0) :
          add_job(1, 8192 - $urandom_range(200), 0, 9, 0, 1'b0);
      queue_job(big);
      for (int i = 0; i < 3; i++) queue_job(add_random_job());
      wait (jobs[big].start_cycle != 0);
      repeat ($urandom_range(150 * a)) @(posedge clk);
      $display("tb_encout: abort %0d cycles after job %0d started, %0d jobs checked",
               cycle - jobs[big].start_cycle, big, checked);
      run_abort();
    end

    // an abort with the last write of a job waiting for its response
    abort_job = add_job(1, 3000, 0, 10, 0, 1'b0);
    watch_job = abort_job;
    queue_job(abort_job);
    for (int i = 0; i < 2; i++) queue_job(add_random_job());
    wait (watch_seen);
    run_abort();

    // an abort with a completion on offer, which must still be taken
    wait_idle();
    cpl_hold  = 1'b1;
    abort_job = add_job(1, 600, 0, 9, 2, 1'b0);
    queue_job(abort_job);
    for (int i = 0; i < 2; i++) queue_job(add_random_job());
    wait (cpl_valid);
    repeat (3) @(posedge clk);
    run_abort();
    if (!jobs[abort_job].completed) fail("completion on offer at the abort was lost");

    // an abort with nothing to remove
    wait_idle();
    repeat (20) @(posedge clk);
    run_abort();

    // the fixed cases, then random jobs
    queue_job(add_job(1, 8128, 0, 10, 0, 1'b0));
    queue_job(add_job(1, 8128, 0, 9, 0, 1'b0));
    queue_job(add_job(2, 4096, 0, 10, 0, 1'b0));
    queue_job(add_job(2, 4095, 1, 10, 0, 1'b0));
    queue_job(add_job(2, 4, 1, 5, 0, 1'b0));
    queue_job(add_job(2, 1020, 1, 10, 1, 1'b0));
    queue_job(add_job(2, 517, 0, 10, 2, 1'b0));
    queue_job(add_job(1, 1, 0, 5, 1, 1'b0));
    queue_job(add_job(1, 8192, 0, 5, 0, 1'b0));
    error_job = add_job(2, 2000, 1, 9, 0, 1'b0);
    jobs[error_job].force_err = 1'b1;
    queue_job(error_job);
    queue_job(add_job(0, 100, 0, 5, 0, 1'b0));
    for (int i = 0; i < 450; i++) queue_job(add_random_job());
    wait_idle();

    // cycle measurement with no stalls, one shape at a time
    ideal_mode = 1'b1;
    for (int s = 0; s < $size(shapes); s++) begin
      for (int r = 0; r < Repeats; r++) begin
        automatic int index = add_job(1, shapes[s].e_r, 0, shapes[s].n_log, 0, 1'b1);
        measured.push_back(index);
        queue_job(index);
      end
      wait_idle();
    end

    repeat (20) @(posedge clk);
    finish();
  end

  task automatic finish();
    int aborted = 0;
    $display("tb_encout: cycles per block with no stalls and write latency %0d", IdealLatency);
    $display("     N     E_r  latency  interval  triangle");
    for (int s = 0; s < $size(shapes); s++) begin
      int first = measured[s*Repeats];
      int latency = jobs[first].done_cycle - jobs[first].start_cycle;
      int interval = jobs[first+Repeats-1].done_cycle - jobs[first+Repeats-2].done_cycle;
      $display("  %4d  %6d  %7d  %8d  %8d", 1 << shapes[s].n_log, shapes[s].e_r, latency, interval,
               triangle_cycles(shapes[s].e_r));
    end
    for (int j = 0; j < jobs.size(); j++) begin
      if (jobs[j].aborted) begin
        aborted++;
        if (jobs[j].completed) fail($sformatf("aborted job %0d completed", j));
      end else if (!jobs[j].completed) begin
        fail($sformatf("job %0d never completed", j));
      end
    end
    if (forced_errors == 0) fail("the write error case did not run");
    if (aborted == 0) fail("the abort removed no job");
    if (writes.size() != 0 || responses.size() != 0) fail("writes left at the end");
    $display("tb_encout: %0d jobs checked, %0d aborted in %0d aborts, %0d requests, %0d cycles",
             checked, aborted, aborts, requests_seen, cycle);
    if (errors != 0) begin
      $display("FAIL %0d errors", errors);
      $fatal(1, "FAIL tb_encout");
    end
    $display("PASS");
    $finish;
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > Watchdog) begin
      $display("FAIL watchdog: %0d jobs checked, %0d expected", checked, expected_jobs.size());
      $fatal(1, "FAIL watchdog");
    end
  end

endmodule
