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

// The stimulus, memory and checker processes share the job list and the
// error count, each update made by the process that sees its event.
/* verilator lint_off MULTIDRIVENPROC */

module tb_rrec;
  import shm_pkg::*;

  parameter int BUILD = 0;

  localparam shm_cfg_t CFG = (BUILD == 0) ? SHM_CFG_LARGE : SHM_CFG_SMALL;
  localparam int Buffers = CFG.llr_buffers;
  localparam int MemBytes = 1 << 20;
  localparam int Watchdog = 3_000_000;
  localparam int Never = 1 << 30;
  localparam int Engines = CFG.num_engines;
  // with two engines a buffer stays taken until its job starts
  localparam bit Hold = Engines > 1;
  // The buffers that feed the engines. The large build adds one per engine
  // for a job that waits in a loaded slot.
  localparam int FeedBuffers = Hold ? Buffers - Engines : Buffers;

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
  logic                            bind_valid;
  logic                            bind_ready;
  shm_rrec_bind_t                  slot_bind;
  logic                            rd_req_valid;
  logic                            rd_req_ready;
  shm_dma_rd_req_t                 rd_req;
  logic                            rd_rsp_valid;
  shm_dma_rd_rsp_t                 rd_rsp;
  logic                            wr_valid;
  shm_llr_wr_t                     wr;
  logic                            move_valid;
  shm_rrec_move_t                  move;
  logic            [SHM_SLOTS-1:0] taken      [CFG.num_engines];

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
      .bind_valid_i      (bind_valid),
      .bind_ready_o      (bind_ready),
      .bind_i            (slot_bind),
      .move_valid_i      (move_valid),
      .move_i            (move),
      .taken_i           (taken),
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

  typedef enum int {
    BindAsap,
    BindLate,
    BindBatch
  } bind_mode_e;

  // A job is written by its request and bind settings and then by the
  // monitor as its handshakes, beats, drop and rows are seen. Cycles are
  // counted in rising edges.
  typedef struct {
    // request
    int ring;
    int addr;
    int e;
    int n_log;
    int mode;
    bit wait_empty;
    // memory side: latency 0 draws a random one per fetch
    int latency;
    bit stall;
    bit read_errors;
    bit ideal;
    // bind
    bind_mode_e bind_mode;
    int bind_delay;
    int engine;
    int slot;
    // seen
    bit err;
    bit accepted;
    int acc_cycle;
    bit bound;
    bit dropped;
    int drop_cycle;
    bit held_at_drop;
    bit fetched;
    int last_beat;
    int close_at;
    bit abort_seen;
    int kill_cycle;
    bit cut;
    // engine side: the job waits in its slot from its last row until the
    // engine takes it, a move sends it to another slot
    bit fail_read;
    int take_delay;
    int moves;
    int moves_done;
    int move_delay;
    int move_to[2];
    int abort_after_move;
    int abort_waiting;
    int out_cycle;
    int take_due;
    int move_due;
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
  localparam int ThroughputJobs = 24;

  int next_addr = 0;
  int random_jobs;
  int ideal_first;
  int reset_job;
  int reset_waiting;
  int latency_first;
  int latency_last;
  int rate_first[2];
  int rate_last[2];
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

  // E, n and mode of the throughput blocks
  localparam int RateShapes[2][3] = '{'{108, 7, 1}, '{432, 9, 1}};

  // fill: 0 random bytes, 1 all +31, 2 all -31, 3 all -32
  function automatic void add_job(int e, int n_log, int mode, int fill);
    job_t job;
    if (next_addr + e + 64 > MemBytes) return;
    job.ring         = $urandom_range(SHM_RINGS - 1);
    job.addr         = next_addr + $urandom_range(15);
    job.e            = e;
    job.n_log        = n_log;
    job.mode         = mode;
    job.wait_empty   = 1'b0;
    job.latency      = 0;
    job.stall        = 1'b1;
    job.read_errors  = 1'b1;
    job.ideal        = 1'b0;
    job.bind_mode    = BindAsap;
    job.bind_delay   = 0;
    job.engine       = $urandom_range(CFG.num_engines - 1);
    job.slot         = $urandom_range(1);
    job.err          = 1'b0;
    job.accepted     = 1'b0;
    job.acc_cycle    = 0;
    job.bound        = 1'b0;
    job.dropped      = 1'b0;
    job.drop_cycle   = 0;
    job.held_at_drop = 1'b0;
    job.fetched      = 1'b0;
    job.last_beat    = -1;
    job.close_at     = Never;
    job.abort_seen   = 1'b0;
    job.kill_cycle   = Never;
    job.cut          = 1'b0;
    job.fail_read    = 1'b0;
    job.take_delay   = $urandom_range(2, 4);
    job.moves        = 0;
    job.moves_done   = 0;
    job.move_delay   = Never;
    job.move_to      = '{0, 0};
    job.abort_after_move = 0;
    job.abort_waiting    = Never;
    job.out_cycle    = -1;
    job.take_due     = Never;
    job.move_due     = Never;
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

  // a memory that answers every read after a fixed latency and never stalls
  function automatic void set_steady(int latency);
    jobs[jobs.size()-1].latency     = latency;
    jobs[jobs.size()-1].stall       = 1'b0;
    jobs[jobs.size()-1].read_errors = 1'b0;
  endfunction

  // Binds come at once, after a delay, or are held until every buffer is
  // taken, so that several jobs are prefetched before the first bind.
  function automatic void set_bind_mix(int late_max);
    int draw = $urandom_range(9);
    if (draw < 3) begin
      jobs[jobs.size()-1].bind_mode = BindAsap;
    end else if (draw < 8) begin
      jobs[jobs.size()-1].bind_mode  = BindLate;
      jobs[jobs.size()-1].bind_delay = $urandom_range(late_max);
    end else begin
      jobs[jobs.size()-1].bind_mode  = BindBatch;
      jobs[jobs.size()-1].bind_delay = 300;
    end
  endfunction

  // ring and slot of the last job, with the slots of the second engine
  // folded onto the first in the small build
  function automatic void place(int ring, int engine, int slot);
    jobs[jobs.size()-1].ring   = ring;
    jobs[jobs.size()-1].engine = engine % Engines;
    jobs[jobs.size()-1].slot   = slot;
  endfunction

  // One more move of the last job, a delay after the last row of each of
  // its read-outs. The small build never moves a job.
  function automatic void plan_move(int delay, int engine, int slot);
    int i = jobs.size() - 1;
    if (!Hold) return;
    jobs[i].move_to[jobs[i].moves] = 2 * engine + slot;
    jobs[i].move_delay             = delay;
    jobs[i].moves++;
  endfunction

  function automatic void add_placed(int e, int n_log, int mode, int ring, int engine, int slot,
                                     bit wait_empty, int take_delay);
    add_job(e, n_log, mode, 0);
    set_steady(16);
    place(ring, engine, slot);
    jobs[jobs.size()-1].wait_empty = wait_empty;
    jobs[jobs.size()-1].take_delay = take_delay;
  endfunction

  function automatic void build_list();
    // first job after reset, puncturing with N - E = 40 (a shift of 8)
    add_job(216, 8, 1, 0);
    jobs[0].read_errors = 1'b0;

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
    for (int i = 0; i < random_jobs; i++) begin
      int draw = $urandom_range(9);
      jobs[i].bind_mode  = (draw < 4) ? BindAsap : ((draw < 8) ? BindLate : BindBatch);
      jobs[i].bind_delay = (draw < 8) ? $urandom_range(40) : 300;
    end

    // cycle measurement with a memory that never stalls, each shape twice
    // from an empty unit
    ideal_first = jobs.size();
    for (int i = 0; i < 2 * $size(Shapes); i++) begin
      add_job(Shapes[i/2][0], Shapes[i/2][1], Shapes[i/2][2], 0);
      set_steady(16);
      jobs[jobs.size()-1].ideal      = 1'b1;
      jobs[jobs.size()-1].wait_empty = (i % 2 == 0);
    end

    // Reset during this job, with two jobs waiting in their slots, then a
    // request in the first cycle after reset
    reset_waiting = jobs.size();
    add_placed(64, 6, 0, 0, 0, 0, 1'b1, Never);
    add_placed(64, 6, 0, 3, 1, 1, 1'b0, Never);
    add_job(600, 9, 0, 0);
    reset_job = jobs.size() - 1;
    place(jobs[reset_job].ring, 0, 1);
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
      set_steady(LongLatency);
    end
    latency_last = jobs.size();

    // sustained rate of one shape at the long latency, from an empty unit
    for (int s = 0; s < 2; s++) begin
      rate_first[s] = jobs.size();
      for (int i = 0; i < ThroughputJobs; i++) begin
        add_job(RateShapes[s][0], RateShapes[s][1], RateShapes[s][2], 0);
        set_steady(LongLatency);
        jobs[jobs.size()-1].wait_empty = (i == 0);
      end
      rate_last[s] = jobs.size();
    end

    // Jobs that wait in their slots: started late and out of order, moved,
    // moved and back, moved after a failed read and moved while a younger
    // read is in flight. Rings 1 and 2 are aborted while a job waits, in the
    // cycle after a move and once the read-out after a move has started.
    add_placed(280, 8, 0, 0, 0, 0, 1'b1, 300);
    add_placed(100, 7, 1, 3, 0, 1, 1'b1, 120);
    add_placed(300, 8, 0, 0, 1, 0, 1'b0, 40);
    add_placed(50, 6, 2, 3, 1, 1, 1'b0, 80);

    add_placed(432, 9, 1, 0, 0, 1, 1'b1, 6);
    plan_move(12, 1, 0);

    add_placed(216, 7, 0, 3, 1, 1, 1'b1, 3);
    plan_move(20, 0, 0);
    plan_move(20, 1, 1);

    add_placed(600, 9, 0, 0, 0, 0, 1'b1, 10);
    jobs[jobs.size()-1].fail_read = 1'b1;
    plan_move(5, 1, 1);

    add_placed(128, 7, 0, 3, 0, 0, 1'b1, 4);
    plan_move(30, 1, 0);
    add_placed(256, 8, 0, 0, 0, 1, 1'b0, 4);
    set_steady(LongLatency);

    add_placed(300, 8, 0, 1, 1, 0, 1'b1, Never);
    jobs[jobs.size()-1].abort_waiting = 15;

    add_placed(270, 8, 0, 2, 0, 1, 1'b1, Never);
    plan_move(7, 1, 1);
    jobs[jobs.size()-1].abort_after_move = 1;

    add_placed(200, 8, 2, 1, 1, 0, 1'b1, 5);
    plan_move(7, 0, 0);
    jobs[jobs.size()-1].abort_after_move = 2;

    add_placed(150, 8, 1, 0, 0, 1, 1'b1, 4);

    // rings 1 and 2 aborted at random while their jobs wait for a bind,
    // fetch, fill or drain, rings 0 and 3 never
    abort_first = jobs.size();
    for (int i = 0; i < 400; i++) begin
      int n_log = 5 + $urandom_range(4);
      int n = 1 << n_log;
      int e = 1 + $urandom_range(2 * n);
      add_job(e, n_log, (e >= n) ? 0 : 1 + $urandom_range(1), 0);
      jobs[jobs.size()-1].latency = 20 + $urandom_range(130);
      set_bind_mix(400);
    end
  endfunction

  // ===========================================================================
  // Request driver
  // ===========================================================================

  int issued = 0;
  int checked = 0;
  int open_first = 0;

  function automatic bit unit_empty();
    return checked == issued && open_first == issued;
  endfunction

  initial begin
    req_valid = 1'b0;
    req       = '0;
    build_list();
    wait (rst_ni);
    while (issued < jobs.size()) begin
      int mine;
      bit present;
      @(negedge clk);
      if (!req_valid && jobs[issued].wait_empty) begin
        while (!unit_empty()) @(negedge clk);
        @(negedge clk);
      end
      if (issued == reset_job + 1) begin
        wait (!rst_ni);
        wait (rst_ni);
      end
      present = !jobs[issued].stall || (issued > reset_job && issued < abort_first);
      if ($urandom_range(3) != 0) present = 1'b1;
      if (!req_valid && present) begin
        req_valid    = 1'b1;
        req.llr_addr = SHM_ADDR_W'(jobs[issued].addr);
        req.e        = SHM_E_W'(jobs[issued].e);
        req.n_log    = SHM_N_LOG_W'(jobs[issued].n_log);
        req.rm_mode  = shm_rm_mode_e'(jobs[issued].mode);
        req.ring     = SHM_RING_W'(jobs[issued].ring);
      end
      mine = issued;
      @(posedge clk);
      #1;
      if (issued != mine) req_valid = 1'b0;
    end
  end

  // The reset lands while the fetch waits, during the fill or during the
  // read-out, depending on the seed, and once the two jobs ahead wait in
  // their slots.
  initial begin
    wait (rst_ni);
    wait (issued == reset_job + 1);
    while (jobs[reset_waiting].out_cycle < 0 || jobs[reset_waiting+1].out_cycle < 0) @(posedge clk);
    repeat (1 + $urandom_range(60)) @(posedge clk);
    $display("tb_rrec: reset with %0d of %0d rows of job %0d written", row_expected,
             (1 << jobs[reset_job].n_log) / 16, reset_job);
    #2 rst_ni = 1'b0;
    repeat (3) @(posedge clk);
    // the next request is already valid when reset ends
    #2 rst_ni = 1'b1;
  end

  // ===========================================================================
  // Bind driver
  // ===========================================================================

  // The oldest job that is taken, or taken in this cycle, and neither bound
  // nor dropped. A job of a ring aborted in this cycle is dropped now and
  // passed over.
  function automatic int bind_target();
    for (int i = bind_first; i <= issued && i < jobs.size(); i++) begin
      if (i == issued) begin
        if (!(req_valid && req_ready) || abort[jobs[i].ring]) return -1;
        return i;
      end
      if (!(jobs[i].bound || jobs[i].dropped || jobs[i].cut || abort[jobs[i].ring])) return i;
    end
    return -1;
  endfunction

  function automatic bit bind_due(int i);
    unique case (jobs[i].bind_mode)
      BindAsap: return 1'b1;
      BindLate: return jobs[i].accepted && cycle >= jobs[i].acc_cycle + jobs[i].bind_delay;
      default:
      return jobs[i].accepted && (!req_ready || cycle >= jobs[i].acc_cycle + jobs[i].bind_delay);
    endcase
  endfunction

  int bind_first = 0;
  int bind_job = -1;

  initial begin
    bind_valid = 1'b0;
    slot_bind  = '0;
    forever begin
      @(negedge clk);
      #2;
      bind_valid = 1'b0;
      bind_job   = -1;
      if (rst_ni) begin
        int target;
        target = bind_target();
        if (target >= 0 && bind_due(target)) begin
          bind_valid  = 1'b1;
          bind_job    = target;
          slot_bind.engine = SHM_ENG_W'(jobs[target].engine);
          slot_bind.slot   = jobs[target].slot[0];
        end
      end
    end
  end

  // ===========================================================================
  // DMA LLR client
  // ===========================================================================

  // Random request acceptance, latency and gaps between beats. About one
  // fetch in eight gets an error on one beat, and every beat is still sent.
  // Latency runs from the request, so fetches overlap as on the bus. Jobs
  // with a fixed latency take it as given.
  localparam int MaxLatency = 24;
  typedef struct {
    int job;
    int len;
    int addr;
    int tag;
    int err_beat;
    bit gaps;
    int ready_at;
    int epoch;
  } fetch_t;

  fetch_t fetches       [$];
  int     resets = 0;
  int     beat_job = -1;

  always @(negedge rst_ni) resets++;

  // next job that may fetch, jobs dropped before their fetch are passed over
  int fetch_next = 0;
  int reads_open = 0;
  int reads_open_max = 0;

  always @(negedge clk) begin
    rd_req_ready <= (fetch_next < jobs.size() && !jobs[fetch_next].stall) ||
        ($urandom_range(3) != 0);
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
          beat_job     = f.job;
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

  // Rings 1 and 2 are aborted for 1 to 200 cycles at a time during the abort
  // phase, one abort in four for at most 3 cycles. Every other abort waits for an LLR read of one of them that the
  // memory has not yet taken, so that the read is held through the abort.
  int aborts = 0;

  function automatic int held_ring();
    if (!(rd_req_valid && !rd_req_ready)) return -1;
    for (int i = fetch_next; i < issued; i++) begin
      if (jobs[i].addr == int'(rd_req.addr)) begin
        return (jobs[i].ring == 1 || jobs[i].ring == 2) ? jobs[i].ring : -1;
      end
    end
    return -1;
  endfunction

  initial begin
    wait (issued > abort_first);
    while (checked < jobs.size()) begin
      int ring;
      ring = 1 + $urandom_range(1);
      if (aborts % 2 == 0) begin
        repeat ($urandom_range(1, 150)) @(negedge clk);
      end else begin
        for (int wait_cycles = 0; wait_cycles < 500; wait_cycles++) begin
          @(negedge clk);
          if (held_ring() >= 0) begin
            ring = held_ring();
            @(negedge clk);
            break;
          end
        end
      end
      abort[ring] = 1'b1;
      aborts++;
      repeat (($urandom_range(
          3
      ) == 0) ? $urandom_range(
          1, 3
      ) : $urandom_range(
          1, 200
      ))
      @(negedge clk);
      abort = '0;
    end
  end

  // ===========================================================================
  // Engine side
  // ===========================================================================

  // A job whose rows are all written waits in its slot until the engine
  // takes it, a few cycles later unless the job says otherwise, or until a
  // move sends it to another slot. The monitor keeps the waiting list and
  // this process raises taken and move for the cycle in which they are due.
  // Directed aborts of one ring are raised here too.
  int waiting[$];
  int dir_ring = -1;
  int dir_from = 0;
  int dir_until = 0;

  initial begin
    move_valid = 1'b0;
    move       = '0;
    for (int e = 0; e < Engines; e++) taken[e] = '0;
    forever begin
      @(negedge clk);
      #2;
      move_valid = 1'b0;
      move       = '0;
      for (int e = 0; e < Engines; e++) taken[e] = '0;
      if (rst_ni) begin
        foreach (waiting[k]) begin
          int j;
          int to;
          j = waiting[k];
          if (jobs[j].move_due == cycle + 1) begin
            to               = jobs[j].move_to[jobs[j].moves_done];
            move_valid       = 1'b1;
            move.from.engine = SHM_ENG_W'(jobs[j].engine);
            move.from.slot   = 1'(jobs[j].slot);
            move.to.engine   = SHM_ENG_W'(to / 2);
            move.to.slot     = 1'(to % 2);
          end else if (jobs[j].take_due == cycle + 1) begin
            taken[jobs[j].engine][jobs[j].slot] = 1'b1;
          end
        end
        if (dir_ring >= 0) begin
          abort[dir_ring] = (cycle + 1 >= dir_from) && (cycle + 1 < dir_until);
          if (cycle + 1 >= dir_until) dir_ring = -1;
        end
      end
    end
  end

  // ===========================================================================
  // Monitor
  // ===========================================================================

  // Every event of a rising edge is taken here in a fixed order: fetch,
  // beat, request, drops, bind, rows, then the busy check. A dropped job
  // frees its buffer once its read is back, or at once when no read was
  // offered for it, and an unbound job has no rows.
  int row_expected = 0;
  int rows_seen = 0;
  int rows_expected = 0;
  int killed = 0;
  int abort_full = 0;
  int skipped_fetches = 0;
  int drops_before_fetch = 0;
  int drops_in_flight = 0;
  int drops_after_read = 0;
  int drops_held = 0;
  int binds_same_cycle = 0;
  int binds_late = 0;
  int unbound_max = 0;
  int busy_errors = 0;
  int held_addr = -1;
  bit reset_seen = 1'b0;
  int reread_q[$];
  int reread_job = -1;
  int waits = 0;
  int starts = 0;
  int moves_seen = 0;
  int rereads = 0;
  int rereads_err = 0;
  int moved_drops = 0;
  int moved_aborts = 0;
  int waits_aborted = 0;
  int waiting_at_reset = 0;

  function automatic int max2(int a, int b);
    return (a > b) ? a : b;
  endfunction

  task automatic note_fetch();
    fetch_t f;
    int     job;
    job = -1;
    for (int i = fetch_next; i < issued; i++) begin
      if (jobs[i].addr == int'(rd_req.addr)) begin
        job = i;
        break;
      end
    end
    if (job < 0) begin
      $display("ERROR cycle %0d fetch of addr %0d matches no waiting job", cycle, rd_req.addr);
      errors++;
      return;
    end
    for (int i = fetch_next; i < job; i++) begin
      if (jobs[i].abort_seen || jobs[i].cut) begin
        skipped_fetches++;
      end else begin
        $display("ERROR fetch of job %0d passes over job %0d", job, i);
        errors++;
      end
    end
    if (int'(rd_req.len) != jobs[job].e) begin
      $display("ERROR fetch for job %0d: len %0d, E %0d", job, rd_req.len, jobs[job].e);
      errors++;
    end
    if (jobs[job].dropped && !jobs[job].held_at_drop) begin
      $display("ERROR job %0d fetched after its drop in cycle %0d", job, jobs[job].drop_cycle);
      errors++;
    end
    f.job      = job;
    f.addr     = int'(rd_req.addr);
    f.len      = int'(rd_req.len);
    f.tag      = int'(rd_req.tag);
    f.epoch    = resets;
    f.gaps     = jobs[job].stall && !jobs[job].ideal;
    f.err_beat = -1;
    if (jobs[job].fail_read || (jobs[job].read_errors && $urandom_range(7) == 0)) begin
      f.err_beat = $urandom_range((f.len + 15) / 16 - 1);
    end
    f.ready_at = cycle +
        ((jobs[job].latency != 0) ? jobs[job].latency : $urandom_range(MaxLatency));
    jobs[job].fetched = 1'b1;
    jobs[job].err = (f.err_beat >= 0);
    fetch_next = job + 1;
    fetches.push_back(f);
    reads_open++;
    if (reads_open > reads_open_max && job >= latency_first && job < latency_last)
      reads_open_max = reads_open;
  endtask

  task automatic note_last_beat();
    int job = beat_job;
    jobs[job].last_beat = cycle;
    if (jobs[job].dropped) jobs[job].close_at = max2(cycle + 1, jobs[job].drop_cycle);
  endtask

  task automatic note_drops();
    for (int i = bind_first; i < issued; i++) begin
      if (!(jobs[i].bound || jobs[i].dropped || jobs[i].cut) && abort[jobs[i].ring]) begin
        jobs[i].dropped      = 1'b1;
        jobs[i].drop_cycle   = cycle;
        jobs[i].held_at_drop = (held_addr == jobs[i].addr);
        drops_held += int'(jobs[i].held_at_drop);
        if (jobs[i].last_beat >= 0) begin
          jobs[i].close_at = max2(jobs[i].last_beat + 1, cycle);
          drops_after_read++;
        end else if (jobs[i].fetched || jobs[i].held_at_drop) begin
          drops_in_flight++;
        end else begin
          jobs[i].close_at = max2(cycle, jobs[i].acc_cycle + 1);
          drops_before_fetch++;
        end
      end
    end
  endtask

  task automatic note_bind();
    int target;
    int unbound;
    target  = -1;
    unbound = 0;
    for (int i = bind_first; i < issued; i++) begin
      if (!(jobs[i].bound || jobs[i].dropped || jobs[i].cut)) begin
        if (target < 0) target = i;
        unbound++;
      end
    end
    if (unbound > unbound_max) unbound_max = unbound;
    if (bind_ready != (target >= 0)) begin
      $display("ERROR cycle %0d bind ready %0d with %0d jobs to bind", cycle, bind_ready, unbound);
      errors++;
    end
    if (bind_valid && bind_ready) begin
      if (target != bind_job) begin
        $display("ERROR cycle %0d bind for job %0d taken by job %0d", cycle, bind_job, target);
        errors++;
      end
      if (target >= 0) begin
        jobs[target].bound = 1'b1;
        if (jobs[target].acc_cycle == cycle) binds_same_cycle++;
        if (jobs[target].acc_cycle + 20 < cycle) binds_late++;
      end
    end
    while (bind_first < issued && (jobs[bind_first].bound || jobs[bind_first].dropped
                                   || jobs[bind_first].cut)) begin
      bind_first++;
    end
  endtask

  // Start, move or abort of a waiting job. A start or an abort frees the
  // buffer, which the large build holds until then.
  task automatic note_engine();
    int keep[$];
    foreach (waiting[k]) begin
      int j;
      int e;
      int s;
      j = waiting[k];
      e = jobs[j].engine;
      s = jobs[j].slot;
      if (jobs[j].take_due == cycle && taken[e][s]) begin
        starts++;
        if (Hold) jobs[j].close_at = cycle;
      end else if (jobs[j].move_due == cycle && move_valid) begin
        int to = jobs[j].move_to[jobs[j].moves_done];
        jobs[j].engine     = to / 2;
        jobs[j].slot       = to % 2;
        jobs[j].moves_done++;
        jobs[j].kill_cycle = Never;
        jobs[j].abort_seen = 1'b0;
        jobs[j].move_due   = Never;
        jobs[j].take_due   = Never;
        reread_q.push_back(j);
        moves_seen++;
        if (jobs[j].abort_after_move != 0) begin
          dir_ring  = jobs[j].ring;
          dir_from  = cycle + jobs[j].abort_after_move;
          dir_until = dir_from + 6;
          moved_aborts++;
        end
      end else if (abort[jobs[j].ring]) begin
        waits_aborted++;
        if (Hold) jobs[j].close_at = cycle;
      end else begin
        keep.push_back(j);
      end
    end
    waiting = keep;
  endtask

  // The last row of a read-out, or the one row of a dropped job. A job
  // written whole and not aborted on the way waits in its slot.
  task automatic finish_read(int j, bit drop);
    if (jobs[j].out_cycle < 0) jobs[j].out_cycle = cycle;
    jobs[j].close_at = cycle;
    if (drop || jobs[j].kill_cycle <= cycle) return;
    waits++;
    if (jobs[j].moves_done > 0) begin
      rereads++;
      rereads_err += int'(jobs[j].err);
    end
    if (Hold) jobs[j].close_at = Never;
    if (jobs[j].moves_done < jobs[j].moves) begin
      jobs[j].move_due = cycle + jobs[j].move_delay;
      jobs[j].take_due = Never;
    end else begin
      jobs[j].take_due = (jobs[j].take_delay == Never) ? Never : cycle + jobs[j].take_delay;
    end
    if (jobs[j].abort_waiting != Never) begin
      dir_ring  = jobs[j].ring;
      dir_from  = cycle + jobs[j].abort_waiting;
      dir_until = dir_from + 4;
    end
    waiting.push_back(j);
  endtask

  task automatic note_row();
    job_t job;
    int   j;
    int   rows;
    bit   again;
    bit   bad;
    bit   drop;
    while (checked < issued && (jobs[checked].dropped || jobs[checked].cut)) checked++;

    // A moved job is read out again ahead of the younger jobs, unless the
    // read-out of one of them had already started. Directed moves use a
    // slot of their own, so the row tells which.
    if (row_expected == 0 && reread_q.size() != 0) begin
      if (checked >= issued || (int'(wr.engine) == jobs[reread_q[0]].engine
                                && int'(wr.slot) == jobs[reread_q[0]].slot)) begin
        reread_job = reread_q.pop_front();
      end
    end
    again = reread_job >= 0;
    if (!again && checked >= issued) begin
      $display("ERROR cycle %0d row with no job to write", cycle);
      errors++;
      return;
    end
    j    = again ? reread_job : checked;
    job  = jobs[j];
    rows = (1 << job.n_log) / 16;
    rows_seen++;
    if (!job.bound) begin
      $display("ERROR cycle %0d row of job %0d, which has no bind", cycle, j);
      errors++;
    end

    // One row with last and err at row 0 ends a job killed by the abort. A
    // job is killed when its ring is aborted after the bind and no later
    // than the start of its read-out, four cycles ahead of its first row.
    drop = (row_expected == 0) && wr.last;
    if (row_expected == 0 && drop != (job.kill_cycle <= cycle - 4)) begin
      $display("ERROR cycle %0d job %0d %s, abort after its bind in cycle %0d", cycle, j,
               drop ? "dropped" : "written", job.kill_cycle);
      errors++;
    end
    if (drop) begin
      bad = (int'(wr.engine) != job.engine) || (int'(wr.slot) != job.slot) || (wr.row != '0)
          || !wr.err || (wr.llr != '0) || !job.abort_seen;
      if (bad) begin
        errors++;
        if (errors < 10)
          $display(
              "ERROR job %0d ring %0d killed (abort seen %0d): engine %0d slot %0d row %0d err %0d",
              j,
              job.ring,
              job.abort_seen,
              wr.engine,
              wr.slot,
              wr.row,
              wr.err
          );
      end
      killed++;
      moved_drops += int'(again);
      rows_expected++;
      finish_read(j, 1'b1);
      if (!again) checked++;
      reread_job = -1;
    end else begin
      bad = (int'(wr.engine) != job.engine) || (int'(wr.slot) != job.slot)
          || (int'(wr.row) != row_expected) || (wr.last != (row_expected == rows - 1))
          || (wr.err != (wr.last && job.err));
      for (int t = 0; t < 16; t++) begin
        if (int'($signed(wr.llr[t])) != job.llr[16*row_expected+t]) bad = 1'b1;
      end
      if (bad) begin
        errors++;
        if (errors < 10) begin
          $display("ERROR job %0d (E %0d N %0d mode %0d ring %0d abort %0d) row %0d", j,
                   job.e, 1 << job.n_log, job.mode, job.ring, job.abort_seen, row_expected);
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
        rows_expected += rows;
        row_expected = 0;
        finish_read(j, 1'b0);
        if (!again) checked++;
        reread_job = -1;
      end else begin
        row_expected++;
      end
    end
  endtask

  // busy[r] is high from the cycle after a request handshake of ring r until
  // the cycle in which the job's buffer is freed, or its last row is seen
  task automatic check_busy();
    logic [SHM_RINGS-1:0] expected;
    expected = '0;
    for (int i = open_first; i < issued; i++) begin
      if (!jobs[i].cut && jobs[i].acc_cycle < cycle && jobs[i].close_at >= cycle)
        expected[jobs[i].ring] = 1'b1;
    end
    if (busy != expected) begin
      busy_errors++;
      if (busy_errors < 10) $display("ERROR cycle %0d busy %b, expected %b", cycle, busy, expected);
    end
    while (open_first < issued && (jobs[open_first].cut || jobs[open_first].close_at <= cycle)) begin
      open_first++;
    end
  endtask

  always @(posedge clk) begin
    cycle++;
    if (!rst_ni) begin
      // rows of the job cut by reset are not checked
      if (issued > reset_job && !reset_seen) begin
        for (int i = open_first; i < issued; i++) begin
          if (jobs[i].close_at == Never) begin
            jobs[i].cut      = 1'b1;
            jobs[i].close_at = cycle;
          end
        end
        rows_expected += row_expected;
        checked      = issued;
        open_first   = issued;
        bind_first   = issued;
        fetch_next   = issued;
        row_expected = 0;
        reset_seen   = 1'b1;
        if (Hold) waiting_at_reset = waiting.size();
      end
      waiting.delete();
      reread_q.delete();
      reread_job = -1;
      held_addr  = -1;
    end else begin
      if (rd_req_valid && rd_req_ready) note_fetch();
      if (rd_rsp_valid && rd_rsp.last) note_last_beat();
      if (req_valid && req_ready) begin
        jobs[issued].accepted  = 1'b1;
        jobs[issued].acc_cycle = cycle;
        issued++;
      end
      note_drops();
      note_engine();
      for (int i = checked; i < issued; i++) begin
        if (jobs[i].bound && abort[jobs[i].ring] && jobs[i].kill_cycle == Never)
          jobs[i].kill_cycle = cycle;
      end
      foreach (reread_q[k]) begin
        if (abort[jobs[reread_q[k]].ring]) begin
          if (jobs[reread_q[k]].kill_cycle == Never) jobs[reread_q[k]].kill_cycle = cycle;
          jobs[reread_q[k]].abort_seen = 1'b1;
        end
      end
      if (reread_job >= 0 && abort[jobs[reread_job].ring] && jobs[reread_job].kill_cycle == Never)
        jobs[reread_job].kill_cycle = cycle;
      note_bind();

      // a job counts as seen by the abort from its handshake to its first row
      for (int i = checked; i < issued; i++) begin
        if (abort[jobs[i].ring] && !(i == checked && row_expected != 0 && reread_job < 0))
          jobs[i].abort_seen = 1'b1;
      end

      if (wr_valid) note_row();
      while (checked < issued && (jobs[checked].dropped || jobs[checked].cut)) checked++;
      check_busy();
      held_addr = (rd_req_valid && !rd_req_ready) ? int'(rd_req.addr) : -1;
    end
  end

  // ===========================================================================
  // Run control
  // ===========================================================================

  // The random start state seldom gives carry_q the value -128, so it is
  // placed in every lane before reset ends. The first job punctures with a
  // shift, and its first beat must not take these lanes into the bank.
  initial begin
    repeat (3) @(posedge clk);
    for (int j = 0; j < SHM_ROW_LLRS; j++) u_dut.u_fill.carry_q[j] = -8'sd128;
    #1 rst_ni = 1'b1;
  end

  // Latency runs from the request handshake to the last slot row. The
  // interval is between the last rows of the two jobs of one shape.
  task automatic report_cycles();
    $display("tb_rrec: cycles per job, DMA latency 16 and no stalls");
    $display("      E    N  mode  latency  interval  (E+N)/16  max(E,N)/16");
    for (int i = ideal_first; i < ideal_first + 2 * $size(Shapes); i += 2) begin
      int n = 1 << jobs[i].n_log;
      int latency = jobs[i].out_cycle - jobs[i].acc_cycle;
      int interval = jobs[i+1].out_cycle - jobs[i].out_cycle;
      int serial = (jobs[i].e + n + 15) / 16;
      int overlap = ((jobs[i].e > n ? jobs[i].e : n) + 15) / 16;
      $display("  %5d  %3d  %4d  %7d  %8d  %8d  %11d", jobs[i].e, n, jobs[i].mode, latency,
               interval, serial, overlap);
      if (latency > serial + 16 + 8 || interval > overlap + 16 + 6) begin
        $display("ERROR cycles above (E + N)/16 + 24 or max(E, N)/16 + 22");
        errors++;
      end
    end
  endtask

  // With a fixed latency L and reads overlapped, a job takes about
  // L / (reads open) plus its transfer, and never the whole L + transfer.
  task automatic report_latency_phase();
    int span = jobs[latency_last-1].out_cycle - jobs[latency_first].acc_cycle;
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

  // Each buffer is held from its prefetch to its last row, and in the large
  // build until its job starts a few cycles later, so the B buffers of the
  // feed give one job every (L + ceil(E / 16) + N / 16 + 10) / B cycles at
  // most. The rate is taken over whole rounds of all buffers after the
  // first round, whose buffers start empty, because the jobs of one round
  // finish together.
  task automatic report_rate();
    $display("tb_rrec: sustained rate with %0d buffers (%0d for the feed), read latency %0d, binds at once",
             Buffers, FeedBuffers, LongLatency);
    $display("      E    N  jobs  cycles/job  bound");
    for (int s = 0; s < 2; s++) begin
      int  first = rate_first[s] + Buffers;
      int  last = first + (rate_last[s] - 1 - first) / Buffers * Buffers;
      int  e = RateShapes[s][0];
      int  n = 1 << RateShapes[s][1];
      real per_job;
      real bound;
      per_job = real'(jobs[last].out_cycle - jobs[first].out_cycle) / real'(last - first);
      bound   = real'(LongLatency + (e + 15) / 16 + n / 16 + 10) / real'(FeedBuffers);
      $display("  %5d  %3d  %4d  %10.1f  %5.1f", e, n, last - first, per_job, bound);
      if (per_job > bound) begin
        $display("ERROR sustained rate below one job every %0.1f cycles", bound);
        errors++;
      end
    end
  endtask

  always @(posedge clk) begin
    if (cycle > Watchdog) begin
      $display("tb_rrec: stuck with %0d jobs taken, %0d written, request %0b/%0b, bind %0b/%0b",
               issued, checked, req_valid, req_ready, bind_valid, bind_ready);
      $fatal(1, "FAIL watchdog: %0d of %0d jobs checked", checked, jobs.size());
    end
    #1;
    if (rst_ni && checked == jobs.size() && open_first == jobs.size() && jobs.size() != 0) begin
      report_cycles();
      report_latency_phase();
      report_rate();
      $display("tb_rrec: %0d aborts, %0d jobs killed after their bind (%0d written whole)", aborts,
               killed, abort_full);
      $display(
          "tb_rrec: unbound jobs dropped %0d before the fetch, %0d with the read open (%0d held), %0d after it",
          drops_before_fetch, drops_in_flight, drops_held, drops_after_read);
      $display(
          "tb_rrec: %0d fetches passed over, %0d binds with the request, %0d late, %0d unbound at most",
          skipped_fetches, binds_same_cycle, binds_late, unbound_max);
      if (killed == 0 || drops_before_fetch == 0 || drops_in_flight == 0 || drops_after_read == 0
          || drops_held == 0 || skipped_fetches == 0) begin
        $display("ERROR the abort phase missed a case");
        errors++;
      end
      if (binds_same_cycle == 0 || binds_late == 0 || unbound_max < Buffers) begin
        $display("ERROR the bind timing missed a case");
        errors++;
      end
      $display(
          "tb_rrec: %0d jobs waited in their slots, %0d started, %0d aborted while waiting, %0d at reset",
          waits, starts, waits_aborted, waiting_at_reset);
      $display(
          "tb_rrec: %0d moves, %0d read out again whole (%0d with a read error), %0d dropped after %0d aborts behind a move",
          moves_seen, rereads, rereads_err, moved_drops, moved_aborts);
      if (Hold && (moves_seen != 7 || rereads != 5 || rereads_err != 1 || moved_drops != 1
                   || waits_aborted == 0 || waiting_at_reset != 2 || waiting.size() != 0)) begin
        $display("ERROR the engine side missed a case, %0d jobs left waiting", waiting.size());
        errors++;
      end
      if (!Hold && moves_seen != 0) begin
        $display("ERROR a move with one engine");
        errors++;
      end
      if (rows_seen != rows_expected) begin
        $display("ERROR %0d slot rows seen, %0d expected", rows_seen, rows_expected);
        errors++;
      end
      if (busy != '0) begin
        $display("ERROR busy %b at the end", busy);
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
