// =============================================================================
// tb_sclsmoke.sv
// Directed round trips through one decode engine
// =============================================================================

module tb_sclsmoke
  import shm_pkg::*;
#(
    parameter int BUILD = 0
);

  localparam shm_cfg_t CFG = (BUILD == 0) ? SHM_CFG_LARGE : SHM_CFG_SMALL;
  localparam int TableN = 992 + 164;
  localparam string TablePath = "dv/tests/cases/sclsmoke_tables.hex";
  localparam int WatchdogCycles = 400_000;

  // ===========================================================================
  // Clock, reset and the engine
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
  // only the slot flags and the job counter strobe are checked here
  /* verilator lint_off UNUSEDSIGNAL */
  shm_eng_status_t status;
  /* verilator lint_on UNUSEDSIGNAL */

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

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
      .move_valid_i(1'b0),
      .abort_i     ('0),
      .busy_o      ()
  );

  int unsigned cycle;
  int          errors;

  // idle cycles before the latest decode and the idle cycle of its take
  logic        active_q;
  int          idle_run;
  int          taken_at;
  int          last_gap;
  int          last_taken_at;

  always @(posedge clk) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      idle_run <= 0;
      taken_at <= 0;
    end else begin
      active_q <= status.active;
      if (status.active) begin
        idle_run <= 0;
        if (!active_q) begin
          last_gap      <= idle_run;
          last_taken_at <= taken_at;
        end
      end else begin
        idle_run <= idle_run + 1;
        if (status.taken != '0) taken_at <= idle_run + 1;
      end
    end
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $display("FAIL watchdog after %0d cycles", cycle);
      $fatal(1, "watchdog");
    end
  end

  // ===========================================================================
  // Code construction
  // ===========================================================================

  logic [9:0] tables[TableN];

  // one encoded frame with everything the engine is told about it
  typedef struct {
    int          n_log;
    int          a;
    int          a_pad;
    int          k;
    logic [1:0]  role[512];
    logic [7:0]  pi[176];
    logic [23:0] crc_init;
    logic        payload[140];
    logic [7:0]  llr[512];
  } frame_t;

  function automatic int order_base(int n_log);
    int base = 0;
    for (int i = 5; i < n_log; i++) base += 1 << i;
    return base;
  endfunction

  // parity bits p_0..p_23 of CRC24C over the given bits, p_0 first
  function automatic logic [23:0] crc24c(logic bits[], int count);
    logic [23:0] reg_q = '0;
    logic [23:0] out;
    for (int i = 0; i < count + 24; i++) begin
      logic in_bit;
      logic top;
      in_bit = (i < count) ? bits[i] : 1'b0;
      top    = reg_q[23];
      reg_q  = {reg_q[22:0], in_bit};
      if (top) reg_q = reg_q ^ 24'hB2B117;
    end
    for (int r = 0; r < 24; r++) out[r] = reg_q[23-r];
    return out;
  endfunction

  task automatic build_frame(output frame_t f, input int n_log, input int a, input int a_pad,
                             input logic [15:0] rnti, input bit noiseless, input int amplitude);
    int          n = 1 << n_log;
    int          k = a_pad + 24;
    logic        info           [512];
    logic        c              [200];
    logic        u              [512];
    logic        seq            [ ];
    logic [23:0] parity;
    logic [23:0] ones;
    int          kk;
    int          pos;

    f.n_log = n_log;
    f.a     = a;
    f.a_pad = a_pad;
    f.k     = k;

    // the k most reliable positions carry c'
    foreach (info[i]) info[i] = 1'b0;
    for (int i = n - k; i < n; i++) info[9'(tables[order_base(n_log)+i])] = 1'b1;

    // input-bit interleaver for this K
    kk = 0;
    for (int i = 0; i < 164; i++) begin
      if (int'(tables[992+i]) >= 164 - k) begin
        f.pi[kk] = 8'(int'(tables[992+i]) - (164 - k));
        kk++;
      end
    end

    // payload, padding and CRC with the RNTI mask
    for (int i = 0; i < 140; i++) f.payload[i] = (i < a) ? 1'($urandom_range(1)) : 1'b0;
    seq = new[24 + a_pad];
    for (int i = 0; i < 24; i++) seq[i] = 1'b1;
    for (int i = 0; i < a_pad; i++) seq[24+i] = (i < a) ? f.payload[i] : 1'b0;
    parity = crc24c(seq, 24 + a_pad);
    for (int j = 0; j < 16; j++) parity[8+j] ^= rnti[15-j];
    for (int i = 0; i < a_pad; i++) seq[24+i] = 1'b0;
    ones       = crc24c(seq, 24 + a_pad);
    f.crc_init = ones;
    for (int i = 0; i < a_pad; i++) c[i] = seq[24+i] | ((i < a) ? f.payload[i] : 1'b0);
    for (int r = 0; r < 24; r++) c[a_pad+r] = parity[r];

    // roles and u
    kk = 0;
    for (int i = 0; i < 512; i++) begin
      f.role[i] = SHM_ROLE_FROZEN;
      u[i]      = 1'b0;
    end
    for (int i = 0; i < n; i++) begin
      if (info[i]) begin
        pos       = int'(f.pi[kk]);
        u[i]      = c[pos];
        f.role[i] = (pos >= a && pos < a_pad) ? SHM_ROLE_KZERO : SHM_ROLE_INFO;
        kk++;
      end
    end

    // x = u G_N
    for (int s = 1; s < n; s = s * 2) begin
      for (int i = 0; i < n; i++) begin
        if ((i & s) == 0) u[i] = u[i] ^ u[i+s];
      end
    end

    for (int i = 0; i < n; i++) begin
      if (noiseless) begin
        f.llr[i] = u[i] ? 8'(-amplitude) : 8'(amplitude);
      end else begin
        f.llr[i] = 8'($urandom_range(254) - 127);
      end
    end
  endtask

  // ===========================================================================
  // Port drivers
  // ===========================================================================

  // The list size code and the RNTI index are ints for the callers, and the
  // result's cycle count is not checked.
  /* verilator lint_off UNUSEDSIGNAL */
  task automatic send_job(input logic slot, input frame_t f, input int list_log,
                          input logic [3:0] rnti_en, input logic [3:0][15:0] rntis,
                          input logic ee_dis, input logic [15:0] limit,
                          input logic [SHM_WIN_W-1:0] tag);
    shm_slot_job_t j;
    j                  = '0;
    j.slot             = slot;
    j.job.tag          = tag;
    j.job.a            = 8'(f.a);
    j.job.a_pad        = 8'(f.a_pad);
    j.job.k            = 8'(f.k);
    j.job.n_log        = 4'(f.n_log);
    j.job.e            = 14'(1 << f.n_log);
    j.job.list_log     = 2'(list_log);
    j.job.rnti_en      = rnti_en;
    j.job.rnti         = rntis;
    j.job.ee_dis       = ee_dis;
    j.job.metric_limit = limit;
    // Bitwise rule throughout: the expected results and the tables were made
    // under it, and the role rows sent here carry no node types.
    j.job.fast_dis     = 1'b1;
    while (!status.slot_free[slot]) @(negedge clk);
    job_valid = 1'b1;
    job       = j;
    forever begin
      logic taken;
      #0.2;
      taken = job_ready;
      @(negedge clk);
      if (taken) break;
    end
    job_valid = 1'b0;
  endtask

  task automatic send_rows(input logic slot, input frame_t f, input logic llr_err);
    int           n = 1 << f.n_log;
    int           rows = n / 16;
    int           ilv_rows = (f.k + 15) / 16;
    int           order                      [$];
    shm_cons_wr_t c;
    shm_llr_wr_t  l;

    // construction rows in a shuffled kind order, PARAM first or last at random
    order = {};
    for (int r = 0; r < rows; r++) order.push_back(r);
    for (int r = 0; r < ilv_rows; r++) order.push_back(100 + r);
    order.push_back(200);
    order.shuffle();
    foreach (order[i]) begin
      c        = '0;
      c.engine = '0;
      c.slot   = slot;
      c.last   = (i == order.size() - 1);
      if (order[i] == 200) begin
        c.kind      = SHM_CONS_PARAM;
        c.data[2:0] = f.crc_init;
      end else if (order[i] >= 100) begin
        c.kind = SHM_CONS_ILV;
        c.row  = 6'(order[i] - 100);
        for (int t = 0; t < 16; t++) begin
          if (16 * c.row + t < f.k) c.data[t] = f.pi[16*c.row+t];
        end
      end else begin
        c.kind = SHM_CONS_ROLE;
        c.row  = 6'(order[i]);
        for (int t = 0; t < 16; t++) c.data[t] = 8'(f.role[16*order[i]+t]);
      end
      cons_valid = 1'b1;
      cons       = c;
      @(negedge clk);
      cons_valid = 1'b0;
      if ($urandom_range(3) == 0) @(negedge clk);
    end

    // LLR rows in random order
    order = {};
    for (int r = 0; r < rows; r++) order.push_back(r);
    order.shuffle();
    foreach (order[i]) begin
      l      = '0;
      l.slot = slot;
      l.row  = 5'(order[i]);
      l.last = (i == order.size() - 1);
      l.err  = l.last && llr_err;
      for (int t = 0; t < 16; t++) l.llr[t] = f.llr[16*order[i]+t];
      llr_valid = 1'b1;
      llr       = l;
      @(negedge clk);
      llr_valid = 1'b0;
    end
  endtask

  // no ring is aborted here, so every result taken is counted
  task automatic get_result(output shm_dec_result_t r);
    res_ready = 1'b1;
    forever begin
      logic taken;
      #0.2;
      taken = res_valid;
      r     = res;
      if (taken && (r.aborted || !status.job_done)) begin
        errors++;
        $display("ERROR result of tag %0d taken with aborted %0b, counted %0b", r.tag, r.aborted,
                 status.job_done);
      end
      @(negedge clk);
      if (taken) break;
    end
    res_ready = 1'b0;
  endtask

  task automatic check_hit(input string name, input frame_t f, input shm_dec_result_t r,
                           input int rnti_idx);
    logic ok;
    ok = r.status == SHM_DEC_HIT && r.rnti_idx == 2'(rnti_idx) && r.metric == 0;
    for (int i = 0; i < 140; i++) begin
      if (r.payload[i] !== f.payload[i]) ok = 1'b0;
    end
    if (!ok) begin
      errors++;
      $display("ERROR %s: status %0d rnti %0d metric %0d early %0b", name, r.status, r.rnti_idx,
               r.metric, r.early_exit);
    end else begin
      $display("ok    %s: %0d cycles", name, r.cycles);
    end
  endtask
  /* verilator lint_on UNUSEDSIGNAL */

  // ===========================================================================
  // Tests
  // ===========================================================================

  initial begin
    frame_t                      f;
    frame_t                      g;
    shm_dec_result_t             r;
    shm_dec_result_t             r2;
    logic            [3:0][15:0] rntis;
    int                          misses;
    int                          early;

    // the tables must be there and hold permutations, or nothing below means anything
    begin
      int fd;
      int sum_order;
      int sum_ilv;
      fd = $fopen(TablePath, "r");
      if (fd == 0) begin
        $display("FAIL cannot open %s (run from the repository root)", TablePath);
        $fatal(1, "sclsmoke tables");
      end
      $fclose(fd);
      $readmemh(TablePath, tables);
      sum_order = 0;
      sum_ilv   = 0;
      for (int i = 0; i < 32; i++) sum_order += int'(tables[i]);
      for (int i = 0; i < 164; i++) sum_ilv += int'(tables[992+i]);
      if (sum_order != 496 || sum_ilv != 13366) begin
        $display("FAIL %s does not hold the expected tables", TablePath);
        $fatal(1, "sclsmoke tables");
      end
    end
    errors     = 0;
    cycle      = 0;
    rst_ni     = 1'b0;
    job_valid  = 1'b0;
    job        = '0;
    cons_valid = 1'b0;
    cons       = '0;
    llr_valid  = 1'b0;
    llr        = '0;
    res_ready  = 1'b0;
    repeat (5) @(negedge clk);
    rst_ni = 1'b1;
    repeat (2) @(negedge clk);

    rntis = {16'hBEEF, 16'h1234, 16'hFFFF, 16'hC0DE};

    // noiseless round trips at every N and list size
    for (int n_log = 5; n_log <= 9; n_log++) begin
      for (int list_log = 0; list_log < 4; list_log++) begin
        int a;
        int a_pad;
        a     = (n_log == 5) ? 4 : (n_log == 6) ? 20 : (n_log == 7) ? 40 : 100;
        a_pad = (n_log == 5) ? 6 : (a < 12 ? 12 : a);
        build_frame(f, n_log, a, a_pad, rntis[0], 1'b1, 20);
        send_job(1'b0, f, list_log, 4'b0001, rntis, 1'b0, 16'd0, SHM_WIN_W'(list_log));
        send_rows(1'b0, f, 1'b0);
        get_result(r);
        check_hit($sformatf("noiseless N=%0d L=%0d A=%0d", 1 << n_log, 1 << list_log, a), f, r, 0);
      end
    end

    // all-maximum LLRs saturate every g and keep the metrics at zero
    build_frame(f, 8, 60, 60, rntis[0], 1'b1, 127);
    send_job(1'b1, f, 3, 4'b0001, rntis, 1'b0, 16'd0, SHM_WIN_W'(4));
    send_rows(1'b1, f, 1'b0);
    get_result(r);
    check_hit("all-maximum LLRs N=256 L=8", f, r, 0);

    // short payload with known-zero padding, RNTI 2 of three enabled
    for (int list_log = 0; list_log < 4; list_log++) begin
      build_frame(f, 7, 7, 12, rntis[2], 1'b1, 9);
      send_job(1'b1, f, list_log, 4'b1101, rntis, 1'b0, 16'd0, SHM_WIN_W'(9));
      send_rows(1'b1, f, 1'b0);
      get_result(r);
      check_hit($sformatf("padding N=128 L=%0d A=7 rnti 2", 1 << list_log), f, r, 2);
    end

    // two slots back to back with different N and list size
    build_frame(f, 9, 60, 60, rntis[1], 1'b1, 30);
    build_frame(g, 6, 12, 12, rntis[3], 1'b1, 5);
    send_job(1'b0, f, 3, 4'b1111, rntis, 1'b1, 16'd0, SHM_WIN_W'(3));
    send_job(1'b1, g, 1, 4'b1010, rntis, 1'b0, 16'd0, SHM_WIN_W'(5));
    send_rows(1'b1, g, 1'b0);
    send_rows(1'b0, f, 1'b0);
    get_result(r);
    get_result(r2);
    if (r.tag == SHM_WIN_W'(5)) begin
      shm_dec_result_t t;
      t  = r;
      r  = r2;
      r2 = t;
    end
    check_hit("two slots, first N=512 L=8", f, r, 1);
    check_hit("two slots, second N=64 L=2", g, r2, 3);

    // A job loaded beside a decode is taken in the cycle after the decode
    // ends and decodes from the next, so the engine idles one cycle.
    build_frame(f, 9, 100, 100, rntis[0], 1'b1, 20);
    build_frame(g, 8, 40, 40, rntis[2], 1'b1, 20);
    send_job(1'b0, f, 3, 4'b0001, rntis, 1'b1, 16'd0, SHM_WIN_W'(10));
    send_rows(1'b0, f, 1'b0);
    send_job(1'b1, g, 2, 4'b0100, rntis, 1'b1, 16'd0, SHM_WIN_W'(11));
    send_rows(1'b1, g, 1'b0);
    if (!status.active) begin
      errors++;
      $display("ERROR back to back: the first decode ended before the second job was loaded");
    end
    get_result(r);
    get_result(r2);
    check_hit("back to back, first N=512 L=8", f, r, 0);
    check_hit("back to back, second N=256 L=4", g, r2, 2);
    if (last_gap != 1 || last_taken_at != 1) begin
      errors++;
      $display("ERROR back to back: %0d idle cycles between the decodes, taken in idle cycle %0d", last_gap,
               last_taken_at);
    end else begin
      $display("ok    back to back: one idle cycle between the decodes");
    end

    // LLR fetch error returns without decoding
    build_frame(f, 8, 30, 30, rntis[0], 1'b1, 20);
    send_job(1'b0, f, 3, 4'b0001, rntis, 1'b0, 16'd0, SHM_WIN_W'(7));
    send_rows(1'b0, f, 1'b1);
    get_result(r);
    if (r.status != SHM_DEC_LLR_ERR || r.tag != SHM_WIN_W'(7) || r.metric != 0) begin
      errors++;
      $display("ERROR llr error: status %0d tag %0d", r.status, r.tag);
    end else begin
      $display("ok    llr error");
    end

    // noise only at list 8 must miss
    misses = 0;
    early  = 0;
    for (int i = 0; i < 12; i++) begin
      build_frame(f, 7 + (i % 3), 40, 40, rntis[0], 1'b0, 0);
      send_job(1'(i), f, 3, 4'b1111, rntis, 1'b0, (i % 2 != 0) ? 16'd300 : 16'd0, SHM_WIN_W'(i));
      send_rows(1'(i), f, 1'b0);
      get_result(r);
      if (r.status == SHM_DEC_MISS) misses++;
      if (r.early_exit) early++;
    end
    if (misses < 11) begin
      errors++;
      $display("ERROR noise only: %0d of 12 missed", misses);
    end else begin
      $display("ok    noise only: %0d of 12 missed, %0d by early exit", misses, early);
    end

    // reset in mid-decode, then a job in the first cycle after reset
    build_frame(f, 8, 50, 50, rntis[0], 1'b1, 20);
    send_job(1'b0, f, 3, 4'b0001, rntis, 1'b0, 16'd0, SHM_WIN_W'(2));
    send_rows(1'b0, f, 1'b0);
    repeat (300) @(negedge clk);
    rst_ni = 1'b0;
    repeat (3) @(negedge clk);
    if (status.slot_free != 2'b11 || res_valid || status.active) begin
      errors++;
      $display("ERROR reset: slots %b result %0b active %0b", status.slot_free, res_valid,
               status.active);
    end
    build_frame(f, 7, 30, 30, rntis[0], 1'b1, 20);
    rst_ni = 1'b1;
    send_job(1'b1, f, 2, 4'b0001, rntis, 1'b0, 16'd0, SHM_WIN_W'(6));
    send_rows(1'b1, f, 1'b0);
    get_result(r);
    check_hit("job right after a reset in mid-decode", f, r, 0);

    // cycle count at the target size
    build_frame(f, 9, 140, 140, rntis[0], 1'b1, 25);
    send_job(1'b1, f, 3, 4'b0001, rntis, 1'b1, 16'd0, SHM_WIN_W'(1));
    send_rows(1'b1, f, 1'b0);
    get_result(r);
    check_hit("N=512 K=164 L=8 early exit off", f, r, 0);
    $display("cycles N=512 K=164 L=8: %0d (build %0d)", r.cycles, BUILD);

    if (errors == 0) begin
      $display("PASS");
      $finish;
    end else begin
      $display("FAIL %0d errors", errors);
      $fatal(1, "sclsmoke");
    end
  end

endmodule
