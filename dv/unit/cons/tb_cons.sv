// =============================================================================
// tb_cons.sv
// Construction unit against the model
// =============================================================================

module tb_cons;
  import shm_pkg::*;

  parameter int BUILD = 0;

  localparam shm_cfg_t CFG      = (BUILD == 0) ? SHM_CFG_LARGE : SHM_CFG_SMALL;
  localparam int       WATCHDOG = 2_000_000;
  localparam int       CASE_MAX = 4_000;

  // ===========================================================================
  // Model
  // ===========================================================================

  import "DPI-C" function int shm_model_construct(input int a, input int e);
  import "DPI-C" function int shm_model_n_log();
  import "DPI-C" function int shm_model_mode();
  import "DPI-C" function int shm_model_k();
  import "DPI-C" function int shm_model_crc_init();
  import "DPI-C" function int shm_model_role(input int i);
  import "DPI-C" function int shm_model_pi(input int k);

  // ===========================================================================
  // DUT
  // ===========================================================================

  logic          clk;
  logic          rst_ni;
  logic          dec_req_valid;
  logic          dec_req_ready;
  shm_cons_req_t dec_req;
  logic          enc_req_ready;
  logic          wr_valid;
  shm_cons_wr_t  wr;

  shm_cons #(
      .CFG(CFG)
  ) u_dut (
      .clk            (clk),
      .rst_ni         (rst_ni),
      .dec_req_valid_i(dec_req_valid),
      .dec_req_ready_o(dec_req_ready),
      .dec_req_i      (dec_req),
      .enc_req_valid_i(1'b0),
      .enc_req_ready_o(enc_req_ready),
      .enc_req_i      ('0),
      .wr_valid_o     (wr_valid),
      .wr_o           (wr)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ===========================================================================
  // Bookkeeping
  // ===========================================================================

  typedef struct {
    int a;
    int e;
    int engine;
    int slot;
    longint start;
    bit measure;
  } case_t;

  case_t        pending[$];
  shm_cons_wr_t rows[$];
  longint       cycle = 0;
  int           errors;
  int           cases_done;
  int           geometry_errors;
  longint       cyc_max[16];
  longint       cyc_sum[16];
  int           cyc_count[16];
  int           mode_count[3];

  // requests with fewer free positions than K, outside what a search set sends
  int           overfull_pending = 0;
  int           overfull_free;
  int           overfull_done = 0;

  always_ff @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $display("FAIL watchdog after %0d cycles, %0d cases done", cycle, cases_done);
      $fatal(1, "FAIL watchdog");
    end
  end

  task automatic report(input string what);
    errors++;
    if (errors <= 20) $display("  mismatch: %s", what);
  endtask

  // ===========================================================================
  // Row check
  // ===========================================================================

  task automatic check_case(input case_t c, input longint done_cycle);
    int    n_log, mode, k, n, role_rows, ilv_rows, crc_init;
    int    seen_param;
    bit    seen_role[64];
    bit    seen_ilv[16];
    logic [SHM_ROW_LLRS*8-1:0] flat;
    string tag;

    void'(shm_model_construct(c.a, c.e));
    n_log     = shm_model_n_log();
    mode      = shm_model_mode();
    k         = shm_model_k();
    crc_init  = shm_model_crc_init();
    n         = 1 << n_log;
    role_rows = n / 16;
    ilv_rows  = (k + 15) / 16;
    tag       = $sformatf("A=%0d E=%0d", c.a, c.e);
    seen_param = 0;
    foreach (seen_role[j]) seen_role[j] = 1'b0;
    foreach (seen_ilv[j]) seen_ilv[j] = 1'b0;

    if (rows.size() == 0) report({tag, " no rows"});

    foreach (rows[r]) begin
      flat = rows[r].data;
      if (rows[r].engine != SHM_ENG_W'(c.engine) || rows[r].slot != 1'(c.slot) || rows[r].encode)
        report($sformatf("%s row %0d engine/slot/encode %0d/%0d/%0d", tag, r, rows[r].engine,
                         rows[r].slot, rows[r].encode));
      if (rows[r].last != (r == rows.size() - 1))
        report($sformatf("%s last flag on row %0d of %0d", tag, r, rows.size()));

      case (rows[r].kind)
        SHM_CONS_PARAM: begin
          seen_param++;
          if (flat[23:0] != 24'(crc_init))
            report($sformatf("%s crc_init %06h expected %06h", tag, flat[23:0], crc_init));
        end
        SHM_CONS_ROLE: begin
          if (int'(rows[r].row) >= role_rows) begin
            report($sformatf("%s role row %0d beyond N=%0d", tag, rows[r].row, n));
          end else begin
            if (seen_role[rows[r].row]) report($sformatf("%s role row %0d twice", tag, rows[r].row));
            seen_role[rows[r].row] = 1'b1;
            for (int t = 0; t < 16; t++) begin
              int idx = 16 * int'(rows[r].row) + t;
              if (int'(rows[r].data[t][1:0]) != shm_model_role(idx))
                report($sformatf("%s role u%0d = %0d expected %0d", tag, idx, rows[r].data[t][1:0],
                                 shm_model_role(idx)));
            end
          end
        end
        SHM_CONS_ILV: begin
          if (int'(rows[r].row) >= ilv_rows) begin
            report($sformatf("%s interleaver row %0d beyond K=%0d", tag, rows[r].row, k));
          end else begin
            if (seen_ilv[rows[r].row]) report($sformatf("%s interleaver row %0d twice", tag, rows[r].row));
            seen_ilv[rows[r].row] = 1'b1;
            for (int t = 0; t < 16; t++) begin
              int idx = 16 * int'(rows[r].row) + t;
              if (idx < k && int'(rows[r].data[t]) != shm_model_pi(idx))
                report($sformatf("%s Pi(%0d) = %0d expected %0d", tag, idx, rows[r].data[t],
                                 shm_model_pi(idx)));
            end
          end
        end
        default: report($sformatf("%s row kind %0d", tag, rows[r].kind));
      endcase
    end

    if (seen_param != 1) report($sformatf("%s %0d parameter rows", tag, seen_param));
    for (int j = 0; j < role_rows; j++) if (!seen_role[j]) report($sformatf("%s role row %0d missing", tag, j));
    for (int j = 0; j < ilv_rows; j++) if (!seen_ilv[j]) report($sformatf("%s interleaver row %0d missing", tag, j));

    mode_count[mode]++;

    if (c.measure) begin
      longint cycles = done_cycle - c.start;
      cyc_sum[n_log] += cycles;
      cyc_count[n_log]++;
      if (cycles > cyc_max[n_log]) cyc_max[n_log] = cycles;
    end
    cases_done++;
  endtask

  // rows have no ready, so every valid cycle is taken here
  always @(posedge clk) begin
    if (rst_ni && wr_valid) begin
`ifdef TB_TRACE
      $display("%0d row kind %0d row %0d last %0d", cycle, wr.kind, wr.row, wr.last);
`endif
      rows.push_back(wr);
      if (wr.last && overfull_pending != 0) begin
        int info;
        info = 0;
        foreach (rows[i])
          if (rows[i].kind == SHM_CONS_ROLE)
            for (int t = 0; t < SHM_ROW_LLRS; t++)
              if (rows[i].data[t][1:0] == SHM_ROLE_INFO || rows[i].data[t][1:0] == SHM_ROLE_KZERO)
                info++;
        if (info != overfull_free)
          report($sformatf("K above the free positions: %0d information positions, expected %0d",
                           info, overfull_free));
        overfull_pending--;
        overfull_done++;
        rows.delete();
      end else if (wr.last) begin
        if (pending.size() == 0) begin
          report("rows without a request");
        end else begin
          check_case(pending.pop_front(), cycle);
        end
        rows.delete();
      end
    end
  end

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  int case_a[$];
  int case_e[$];

  function automatic void add_case(input int a, input int e);
    int k = ((a > 12) ? a : 12) + 24;
    if (e < k || e > 8192) return;
    foreach (case_e[i]) if (case_a[i] == a && case_e[i] == e) return;
    case_a.push_back(a);
    case_e.push_back(e);
  endfunction

  function automatic void build_cases();
    for (int a = 1; a <= 140; a++) begin
      int k = ((a > 12) ? a : 12) + 24;
      int sw = (16 * k + 6) / 7;  // smallest puncturing E
      add_case(a, k);
      add_case(a, k + 1);
      add_case(a, k + 7);
      add_case(a, sw - 1);
      add_case(a, sw);
      add_case(a, sw + 1);
      for (int m = 5; m <= 13; m++) begin
        add_case(a, (1 << m) - 1);
        add_case(a, 1 << m);
        add_case(a, (1 << m) + 1);
        add_case(a, (9 << m) / 16);
        add_case(a, (9 << m) / 16 + 1);
        add_case(a, (3 << m) / 4);
      end
      add_case(a, 864);
      add_case(a, 1728);
      add_case(a, 8192);
      add_case(a, k + $urandom_range(0, 600));
    end
  endfunction

  task automatic send(input int a, input int e, input bit idle);
    shm_cons_req_t req;
    int            k     = ((a > 12) ? a : 12) + 24;
    int            n_log;
    int            mode;
    case_t         c;

    void'(shm_model_construct(a, e));
    n_log = shm_model_n_log();
    mode  = shm_model_mode();

    if (int'(shm_n_log(SHM_ENC_K_W'(k), SHM_E_W'(e), 4'd9)) != n_log ||
        int'(shm_rm_mode(SHM_ENC_K_W'(k), SHM_E_W'(e), 4'(n_log))) != mode) begin
      geometry_errors++;
      if (geometry_errors <= 5)
        $display("  shm_pkg geometry differs at A=%0d E=%0d: n %0d/%0d mode %0d/%0d", a, e,
                 shm_n_log(SHM_ENC_K_W'(k), SHM_E_W'(e), 4'd9), n_log,
                 shm_rm_mode(SHM_ENC_K_W'(k), SHM_E_W'(e), 4'(n_log)), mode);
    end

    req         = '0;
    req.engine  = SHM_ENG_W'($urandom_range(0, 1));
    req.slot    = 1'($urandom_range(0, 1));
    req.encode  = 1'b0;
    req.ilv_en  = 1'b1;
    req.k       = SHM_ENC_K_W'(k);
    req.e       = SHM_E_W'(e);
    req.n_log   = SHM_N_LOG_W'(n_log);
    req.rm_mode = shm_rm_mode_e'(mode);
    req.a       = SHM_A_W'(a);
    req.a_pad   = SHM_A_W'((a > 12) ? a : 12);
    req.crc_dci = 1'b1;
    req.n_pc    = '0;
    req.n_pc_wm = 1'b0;

    // drive on the falling edge and look at ready a little later, since ready may follow valid
    @(negedge clk);
    dec_req       = req;
    dec_req_valid = 1'b1;
    #1;
    while (!dec_req_ready) begin
      @(negedge clk);
      #1;
    end
    @(posedge clk);
    dec_req_valid <= 1'b0;

`ifdef TB_TRACE
    $display("%0d request A=%0d E=%0d", cycle, a, e);
`endif
    c.a       = a;
    c.e       = e;
    c.engine  = req.engine;
    c.slot    = req.slot;
    c.start   = cycle - 1;
    c.measure = idle;
    pending.push_back(c);
  endtask

  initial begin
    int idle_cases;

    errors          = 0;
    cases_done      = 0;
    geometry_errors = 0;
    dec_req_valid   = 1'b0;
    dec_req         = '0;
    foreach (mode_count[i]) mode_count[i] = 0;
    foreach (cyc_max[i]) begin
      cyc_max[i]   = 0;
      cyc_sum[i]   = 0;
      cyc_count[i] = 0;
    end

    rst_ni = 1'b0;
    repeat (5) @(posedge clk);
    rst_ni <= 1'b1;
    @(posedge clk);

    build_cases();
    $display("tb_cons: BUILD=%0d, %0d constructions", BUILD, case_a.size());

    // one at a time, then back to back
    idle_cases = case_a.size() / 2;
    foreach (case_a[i]) begin
      bit idle;
      idle = (i < idle_cases);
      if (idle) begin
        while (pending.size() != 0) @(posedge clk);
        repeat ($urandom_range(0, 3)) @(posedge clk);
      end
      send(case_a[i], case_e[i], idle);
      if (errors > 200) break;
    end
    begin
      int wait_cycles;
      wait_cycles = 0;
      while (pending.size() != 0 && wait_cycles < CASE_MAX) begin
        @(posedge clk);
        wait_cycles++;
      end
    end
    if (pending.size() != 0) report($sformatf("%0d requests without a last row", pending.size()));

    // K = 164 with E = 100 leaves 100 free positions after shortening, and the
    // construction must still end, with every free position carrying information
    begin
      shm_cons_req_t req;
      int            wait_cycles;
      req         = '0;
      req.k       = SHM_ENC_K_W'(164);
      req.e       = SHM_E_W'(100);
      req.n_log   = shm_n_log(req.k, req.e, 4'd9);
      req.rm_mode = shm_rm_mode(req.k, req.e, req.n_log);
      req.ilv_en  = 1'b1;
      req.a       = SHM_A_W'(140);
      req.a_pad   = SHM_A_W'(140);
      req.crc_dci = 1'b1;
      overfull_free    = 100;
      overfull_pending = 1;
      @(negedge clk);
      dec_req       = req;
      dec_req_valid = 1'b1;
      #1;
      while (!dec_req_ready) begin
        @(negedge clk);
        #1;
      end
      @(posedge clk);
      dec_req_valid <= 1'b0;
      wait_cycles = 0;
      while (overfull_done == 0 && wait_cycles < 2000) begin
        @(posedge clk);
        wait_cycles++;
      end
      if (overfull_done == 0) report("K above the free positions: no last row");
    end

    // cycles per N
    $display("Construction cycles, request accepted to last row:");
    $display("  %6s %8s %8s %8s", "N", "cases", "mean", "max");
    for (int n = 5; n <= 9; n++)
      if (cyc_count[n] != 0)
        $display("  %6d %8d %8.1f %8d", 1 << n, cyc_count[n], real'(cyc_sum[n]) / cyc_count[n], cyc_max[n]);
    $display("Modes: %0d repetition, %0d puncturing, %0d shortening", mode_count[0], mode_count[1], mode_count[2]);
    if (geometry_errors != 0) $display("  shm_pkg geometry differs from the model in %0d cases", geometry_errors);

    if (errors != 0 || geometry_errors != 0 || cases_done != case_a.size()) begin
      $display("FAIL %0d mismatches, %0d geometry differences, %0d of %0d cases checked", errors,
               geometry_errors, cases_done, case_a.size());
      $fatal(1, "FAIL tb_cons");
    end
    $display("PASS");
    $finish;
  end

endmodule
