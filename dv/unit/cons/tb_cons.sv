// =============================================================================
// tb_cons.sv
// Construction unit against the model and an encode reference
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
  import "DPI-C" function longint shm_model_node_row(input int r);
  import "DPI-C" function void shm_ref_encode(input int k, input int e, input int n_pc,
                                              input int n_wm);
  import "DPI-C" function int shm_ref_n_log();
  import "DPI-C" function int shm_ref_mode();
  import "DPI-C" function int shm_ref_free();
  import "DPI-C" function int shm_ref_weight_index();
  import "DPI-C" function int shm_ref_role(input int i);

  // ===========================================================================
  // DUT
  // ===========================================================================

  logic                 clk;
  logic                 rst_ni;
  logic [SHM_RINGS-1:0] abort;
  logic [SHM_RINGS-1:0] busy;
  logic                 dec_req_valid;
  logic                 dec_req_ready;
  shm_cons_req_t        dec_req;
  logic                 enc_req_valid;
  logic                 enc_req_ready;
  shm_cons_req_t        enc_req;
  logic                 wr_valid;
  shm_cons_row_t         wr;

  shm_cons #(
      .CFG(CFG)
  ) u_dut (
      .clk            (clk),
      .rst_ni         (rst_ni),
      .abort_i        (abort),
      .busy_o         (busy),
      .dec_req_valid_i(dec_req_valid),
      .dec_req_ready_o(dec_req_ready),
      .dec_req_i      (dec_req),
      .enc_req_valid_i(enc_req_valid),
      .enc_req_ready_o(enc_req_ready),
      .enc_req_i      (enc_req),
      .wr_valid_o     (wr_valid),
      .wr_o           (wr)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ===========================================================================
  // Bookkeeping
  // ===========================================================================

  typedef struct {
    bit     encode;
    bit     pbch;
    int     a;
    int     e;
    int     k;
    int     n_pc;
    int     n_wm;
    int     entry;
    longint start;
    bit     measure;
  } case_t;

  case_t        pending[$];
  shm_cons_row_t rows[$];
  longint       cycle = 0;
  int           errors;
  int           cases_done;
  int           geometry_errors;
  longint       cyc_max[16];
  longint       cyc_sum[16];
  int           cyc_count[16];
  int           mode_count[3];
  int           dec_sent = 0;
  int           enc_done;
  int           enc_sent;
  string        accept_log[$];
  int           overtakes = 0;
  int           overtake_max = 0;
  int           open_ring[SHM_RINGS];
  int           last_ring[$];
  int           busy_checks = 0;
  int           enc_mode_count[3];
  int           enc_wm_count[2];
  longint       enc_cyc_max[16];
  longint       enc_cyc_sum[16];
  int           enc_cyc_count[16];
  int           node_count[4][5];
  int           kzero_in_node = 0;
  int           pbch_done = 0;

  // requests with fewer free positions than K, outside what a search set sends
  int           overfull_pending = 0;
  int           overfull_free;
  int           overfull_done = 0;

  always_ff @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > longint'(WATCHDOG)) begin
      $display("FAIL watchdog after %0d cycles, %0d cases done", cycle, cases_done);
      $fatal(1, "FAIL watchdog");
    end
  end

  task automatic report(input string what);
    errors++;
    if (errors <= 20) $display("  mismatch: %s", what);
  endtask

  // ===========================================================================
  // Node types
  // ===========================================================================

  // first leaf and size of node j of a role row
  function automatic int node_first(input int j);
    if (j < 8) return 2 * j;
    if (j < 12) return 4 * (j - 8);
    if (j < 14) return 8 * (j - 12);
    return 0;
  endfunction

  function automatic int node_size(input int j);
    return (j < 8) ? 2 : (j < 12) ? 4 : (j < 14) ? 8 : 16;
  endfunction

  // Bits 4:2 of entry j against the expected type of node j, entry 15 and
  // bits 7:5 clear, and type counts per node size for the coverage check.
  task automatic check_nodes(input string tag, input shm_cons_row_t wr_row);
    logic [3*SHM_ROW_NODES-1:0] types;
    int                         r;
    r     = int'(wr_row.row);
    types = (3 * SHM_ROW_NODES)'(shm_model_node_row(r));
    if (shm_model_node_row(r) < 0) report($sformatf("%s row %0d has no node types in the model", tag, r));
    for (int j = 0; j < SHM_ROW_LLRS; j++) begin
      if (wr_row.data[j][7:5] != '0)
        report($sformatf("%s row %0d entry %0d bits 7:5 %0h", tag, r, j, wr_row.data[j][7:5]));
    end
    if (wr_row.data[15][4:2] != '0)
      report($sformatf("%s row %0d entry 15 node bits %0d", tag, r, wr_row.data[15][4:2]));
    for (int j = 0; j < SHM_ROW_NODES; j++) begin
      int size_log = (j < 8) ? 0 : (j < 12) ? 1 : (j < 14) ? 2 : 3;
      if (wr_row.data[j][4:2] != types[3*j+:3])
        report($sformatf("%s row %0d node %0d (%0d leaves from u%0d) type %0d expected %0d", tag, r, j,
                         node_size(j), 16 * r + node_first(j), wr_row.data[j][4:2], types[3*j+:3]));
      if (int'(types[3*j+:3]) < 5) node_count[size_log][types[3*j+:3]]++;
      if (types[3*j+:3] == 3'(SHM_NODE_R0) || types[3*j+:3] == 3'(SHM_NODE_REP))
        for (int i = 0; i < node_size(j); i++)
          if (shm_model_role(16 * r + node_first(j) + i) == 2) kzero_in_node++;
    end
  endtask

  // ===========================================================================
  // Encode row check
  // ===========================================================================

  // Exactly N / 16 role rows in order, the last one flagged, every role
  // from the reference and bits 7:2 of every entry zero.
  task automatic check_encode(input case_t c, input longint done_cycle);
    int    n_log, mode, n, role_rows;
    string tag;

    shm_ref_encode(c.k, c.e, c.n_pc, c.n_wm);
    n_log     = shm_ref_n_log();
    mode      = shm_ref_mode();
    n         = 1 << n_log;
    role_rows = n / 16;
    tag       = $sformatf("encode K=%0d E=%0d n_PC=%0d n_PC^wm=%0d", c.k, c.e, c.n_pc, c.n_wm);

    if (rows.size() != role_rows) report($sformatf("%s %0d rows, expected %0d", tag, rows.size(), role_rows));

    foreach (rows[r]) begin
      if (rows[r].entry != SHM_ENTRY_W'(c.entry) || !rows[r].encode)
        report($sformatf("%s row %0d entry/encode %0d/%0d", tag, r, rows[r].entry, rows[r].encode));
      if (rows[r].kind != SHM_CONS_ROLE) report($sformatf("%s row %0d kind %0d", tag, r, rows[r].kind));
      if (int'(rows[r].row) != r) report($sformatf("%s row %0d numbered %0d", tag, r, rows[r].row));
      if (rows[r].last != (r == rows.size() - 1))
        report($sformatf("%s last flag on row %0d of %0d", tag, r, rows.size()));
      for (int t = 0; t < 16; t++) begin
        int idx = 16 * r + t;
        if (rows[r].data[t][7:2] != '0) report($sformatf("%s u%0d upper bits %02h", tag, idx, rows[r].data[t]));
        if (int'(rows[r].data[t][1:0]) != shm_ref_role(idx))
          report($sformatf("%s role u%0d = %0d expected %0d", tag, idx, rows[r].data[t][1:0],
                           shm_ref_role(idx)));
      end
    end

    enc_mode_count[mode]++;
    enc_wm_count[c.n_wm]++;
    if (c.measure) begin
      longint cycles = done_cycle - c.start;
      enc_cyc_sum[n_log] += cycles;
      enc_cyc_count[n_log]++;
      if (cycles > enc_cyc_max[n_log]) enc_cyc_max[n_log] = cycles;
    end
    enc_done++;
  endtask

  // ===========================================================================
  // Decode row check
  // ===========================================================================

  task automatic check_case(input case_t c, input longint done_cycle);
    int    n_log, mode, k, n, role_rows, ilv_rows, crc_init;
    int    seen_param;
    bit    seen_role[64];
    bit    seen_ilv[64];
    logic [SHM_ROW_LLRS*8-1:0] flat;
    string tag;

    void'(shm_model_construct(c.a, c.e));
    n_log     = shm_model_n_log();
    mode      = shm_model_mode();
    k         = shm_model_k();
    crc_init  = c.pbch ? 0 : shm_model_crc_init();
    n         = 1 << n_log;
    role_rows = n / 16;
    ilv_rows  = (k + 15) / 16;
    tag       = $sformatf("A=%0d E=%0d", c.a, c.e);
    if (c.pbch) tag = {"PBCH ", tag};
    seen_param = 0;
    foreach (seen_role[j]) seen_role[j] = 1'b0;
    foreach (seen_ilv[j]) seen_ilv[j] = 1'b0;

    if (rows.size() == 0) report({tag, " no rows"});

    foreach (rows[r]) begin
      flat = rows[r].data;
      if (rows[r].entry != SHM_ENTRY_W'(c.entry) || rows[r].encode)
        report($sformatf("%s row %0d entry/encode %0d/%0d", tag, r, rows[r].entry, rows[r].encode));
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
            check_nodes(tag, rows[r]);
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
    if (c.pbch) pbch_done++;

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
        end else if (pending[0].encode) begin
          check_encode(pending.pop_front(), cycle);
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

  // PBCH takes the decode construction with A = 32 and E = 864 and no DCI
  // CRC initial value.
  task automatic send(input int a, input int e, input bit idle, input bit pbch = 1'b0);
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
    req.ring    = SHM_RING_W'($urandom_range(0, 1));
    req.entry   = SHM_ENTRY_W'($urandom_range(0, CFG.cons_entries - 1));
    req.encode  = 1'b0;
    req.ilv_en  = 1'b1;
    req.k       = SHM_ENC_K_W'(k);
    req.e       = SHM_E_W'(e);
    req.n_log   = SHM_N_LOG_W'(n_log);
    req.rm_mode = shm_rm_mode_e'(mode);
    req.a       = SHM_A_W'(a);
    req.a_pad   = SHM_A_W'((a > 12) ? a : 12);
    req.crc_dci = !pbch;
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
    c.encode  = 1'b0;
    c.pbch    = pbch;
    c.a       = a;
    c.e       = e;
    c.k       = k;
    c.n_pc    = 0;
    c.n_wm    = 0;
    c.entry   = int'(req.entry);
    c.start   = cycle - 1;
    c.measure = idle;
    pending.push_back(c);
    accept_log.push_back("D");
    dec_sent++;
  endtask

  // ===========================================================================
  // Encode stimulus
  // ===========================================================================

  int enc_k   [$];
  int enc_e   [$];
  int enc_npc [$];
  int enc_nwm [$];
  int enc_skipped = 0;

  // Only constructions that leave K + n_PC free positions are valid.
  function automatic void add_enc(input int k, input int e, input int n_pc, input int n_wm);
    if (k < 1 || k > 1023 || e < k || e > 8192) return;
    shm_ref_encode(k, e, n_pc, n_wm);
    if (shm_ref_free() < k + n_pc) begin
      enc_skipped++;
      return;
    end
    foreach (enc_k[i])
      if (enc_k[i] == k && enc_e[i] == e && enc_npc[i] == n_pc && enc_nwm[i] == n_wm) return;
    enc_k.push_back(k);
    enc_e.push_back(e);
    enc_npc.push_back(n_pc);
    enc_nwm.push_back(n_wm);
  endfunction

  function automatic void build_enc_cases();
    int e_list[$] = '{0, 1, 7, 40, 100, 188, 189, 190, 300, 480, 864, 1000, 1024, 1100, 2000, 4000, 8192};
    int k_list[$] = '{65, 100, 164, 300, 453, 500, 700, 864, 1000, 1023};
    int n_list[$] = '{600, 767, 768, 800, 1000, 1023, 1024, 1025, 1500, 2048, 4096, 8192};

    // UCI payloads of 12 to 25 bits: CRC6 and three parity checks up to 19,
    // CRC11 above. E - K + 3 above 192 selects the check by row weight, and
    // the other n_PC^wm value is tried at every E as well.
    for (int a = 12; a <= 25; a++) begin
      int k    = a + ((a <= 19) ? 6 : 11);
      int n_pc = (a <= 19) ? 3 : 0;
      foreach (e_list[i]) begin
        int e  = (e_list[i] < 200) ? k + e_list[i] : e_list[i];
        int wm = (n_pc != 0 && e - k + 3 > 192) ? 1 : 0;
        add_enc(k, e, n_pc, wm);
        if (n_pc != 0) add_enc(k, e, n_pc, 1 - wm);
        if (n_pc == 0) add_enc(k, e, 3, 1);
      end
    end

    // N = 1,024 by repetition, puncturing and shortening, with and without checks
    foreach (k_list[i]) begin
      foreach (n_list[j]) begin
        add_enc(k_list[i], n_list[j], 0, 0);
        if (j % 3 == 0) add_enc(k_list[i], n_list[j], 3, j % 2);
      end
    end

    // random shapes
    for (int i = 0; i < 300; i++) begin
      int k = ($urandom_range(0, 2) == 0) ? 18 + $urandom_range(0, 60) : 18 + $urandom_range(0, 1005);
      int e = ($urandom_range(0, 1) == 0) ? k + $urandom_range(0, 3 * k) : k + $urandom_range(0, 8192 - k);
      int n_pc = ($urandom_range(0, 1) == 0) ? 3 : 0;
      add_enc(k, e, n_pc, (n_pc != 0) ? $urandom_range(0, 1) : 0);
    end
  endfunction

  task automatic send_enc(input int k, input int e, input int n_pc, input int n_wm, input bit idle);
    shm_cons_req_t req;
    int            n_log;
    int            mode;
    case_t         c;

    shm_ref_encode(k, e, n_pc, n_wm);
    n_log = shm_ref_n_log();
    mode  = shm_ref_mode();

    if (int'(shm_n_log(SHM_ENC_K_W'(k), SHM_E_W'(e), 4'd10)) != n_log ||
        int'(shm_rm_mode(SHM_ENC_K_W'(k), SHM_E_W'(e), 4'(n_log))) != mode) begin
      geometry_errors++;
      if (geometry_errors <= 5)
        $display("  shm_pkg geometry differs at K=%0d E=%0d (n_max 10): n %0d/%0d mode %0d/%0d", k, e,
                 shm_n_log(SHM_ENC_K_W'(k), SHM_E_W'(e), 4'd10), n_log,
                 shm_rm_mode(SHM_ENC_K_W'(k), SHM_E_W'(e), 4'(n_log)), mode);
    end

    req         = '0;
    req.ring    = SHM_RING_W'(SHM_RING_UCI);
    req.entry   = SHM_ENTRY_W'($urandom_range(0, CFG.cons_entries - 1));
    req.encode  = 1'b1;
    req.ilv_en  = 1'b0;
    req.k       = SHM_ENC_K_W'(k);
    req.e       = SHM_E_W'(e);
    req.n_log   = SHM_N_LOG_W'(n_log);
    req.rm_mode = shm_rm_mode_e'(mode);
    req.crc_dci = 1'b0;
    req.n_pc    = 2'(n_pc);
    req.n_pc_wm = 1'(n_wm);

    @(negedge clk);
    enc_req       = req;
    enc_req_valid = 1'b1;
    #1;
    while (!enc_req_ready) begin
      @(negedge clk);
      #1;
    end
    @(posedge clk);
    enc_req_valid <= 1'b0;

    c.encode  = 1'b1;
    c.pbch    = 1'b0;
    c.a       = 0;
    c.e       = e;
    c.k       = k;
    c.n_pc    = n_pc;
    c.n_wm    = n_wm;
    c.entry   = int'(req.entry);
    c.start   = cycle - 1;
    c.measure = idle;
    pending.push_back(c);
    accept_log.push_back("E");
    enc_sent++;
  endtask

  task automatic wait_idle(input int limit);
    int wait_cycles;
    wait_cycles = 0;
    while (pending.size() != 0 && wait_cycles < limit) begin
      @(posedge clk);
      wait_cycles++;
    end
    if (pending.size() != 0) report($sformatf("%0d requests without a last row", pending.size()));
  endtask

  // ===========================================================================
  // Arbitration and busy monitors
  // ===========================================================================

  // At most one decode construction is accepted while an encode request waits.

  always @(posedge clk) begin
    if (rst_ni) begin
      if (enc_req_valid && !enc_req_ready && dec_req_valid && dec_req_ready) overtakes++;
      if (overtakes > overtake_max) overtake_max = overtakes;
      if (overtakes > 1) report($sformatf("encode request passed by %0d decode requests", overtakes));
      if (enc_req_valid && enc_req_ready) overtakes = 0;
    end
  end

  // An encode construction shows busy from the cycle after its request
  // handshake up to the cycle of its last row. Decode constructions belong
  // to no ring and never show busy, so they are queued with ring -1.
  always @(posedge clk) begin
    if (rst_ni) begin
      for (int r = 0; r < SHM_RINGS; r++) begin
        if (busy[r] != (open_ring[r] != 0))
          report($sformatf("busy[%0d] = %0d with %0d encode constructions open", r, busy[r],
                           open_ring[r]));
      end
      busy_checks++;
      if (wr_valid && wr.last) begin
        int ring;
        ring = last_ring.pop_front();
        if (ring >= 0) open_ring[ring]--;
      end
      if (dec_req_valid && dec_req_ready) last_ring.push_back(-1);
      if (enc_req_valid && enc_req_ready) begin
        open_ring[enc_req.ring]++;
        last_ring.push_back(int'(enc_req.ring));
      end
    end
  end

  // ===========================================================================
  // Threshold scan out of reset
  // ===========================================================================

  // The scan holds no valid stage and reports nothing from reset to its first
  // start. No port shows this, because the construction reads the scan only
  // after a start, so the stages are read in the hierarchy.
  bit scan_started = 1'b0;

  always @(posedge clk) begin
    if (!rst_ni) begin
      scan_started = 1'b0;
    end else begin
      if (!scan_started && (u_dut.u_count.issue_q || u_dut.u_count.s1_valid_q
          || u_dut.u_count.s2_valid_q || u_dut.u_count.s3_valid_q
          || u_dut.u_count.s4_valid_q || u_dut.u_count.done_o))
        report("threshold scan active before its first start");
      if (u_dut.u_count.start_i) scan_started = 1'b1;
    end
  end

  // Construction ignores abort and always completes, so abort toggles freely.
  initial begin
    abort = '0;
    forever begin
      repeat ($urandom_range(1, 60)) @(negedge clk);
      abort = SHM_RINGS'($urandom);
    end
  end

  // ===========================================================================
  // Sequence
  // ===========================================================================

  initial begin
    int idle_cases;
    int mixed_dec;
    int mixed_enc;

    errors          = 0;
    cases_done      = 0;
    enc_done        = 0;
    enc_sent        = 0;
    geometry_errors = 0;
    dec_req_valid   = 1'b0;
    dec_req         = '0;
    enc_req_valid   = 1'b0;
    enc_req         = '0;
    foreach (open_ring[i]) open_ring[i] = 0;
    foreach (mode_count[i]) mode_count[i] = 0;
    foreach (enc_mode_count[i]) enc_mode_count[i] = 0;
    foreach (enc_wm_count[i]) enc_wm_count[i] = 0;
    foreach (cyc_max[i]) begin
      cyc_max[i]       = 0;
      cyc_sum[i]       = 0;
      cyc_count[i]     = 0;
      enc_cyc_max[i]   = 0;
      enc_cyc_sum[i]   = 0;
      enc_cyc_count[i] = 0;
    end
    foreach (node_count[i, j]) node_count[i][j] = 0;

    rst_ni = 1'b0;
    repeat (5) @(posedge clk);
    rst_ni <= 1'b1;
    @(posedge clk);

    build_cases();
    build_enc_cases();
    $display("tb_cons: BUILD=%0d, %0d decode and %0d encode constructions (%0d encode shapes without room)",
             BUILD, case_a.size(), enc_k.size(), enc_skipped);

    // decode one at a time, then back to back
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
    wait_idle(CASE_MAX);

    // PBCH, one at a time and then back to back
    for (int i = 0; i < 6; i++) begin
      if (i < 3) begin
        while (pending.size() != 0) @(posedge clk);
        repeat ($urandom_range(0, 3)) @(posedge clk);
      end
      send(SHM_PBCH_A, SHM_PBCH_E, i < 3, 1'b1);
    end
    wait_idle(CASE_MAX);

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

    // encode one at a time, measured
    foreach (enc_k[i]) begin
      while (pending.size() != 0) @(posedge clk);
      repeat ($urandom_range(0, 3)) @(posedge clk);
      send_enc(enc_k[i], enc_e[i], enc_npc[i], enc_nwm[i], 1'b1);
      if (errors > 200) break;
    end
    wait_idle(CASE_MAX);

    // A decode request arrives while an encode request waits behind a
    // running decode: it is served first, and the next decode waits.
    accept_log.delete();
    fork
      begin
        send(case_a[0], case_e[0], 1'b0);
        repeat (8) @(posedge clk);
        send(case_a[1], case_e[1], 1'b0);
        send(case_a[2], case_e[2], 1'b0);
      end
      begin
        repeat (4) @(posedge clk);
        send_enc(30, 400, 3, 1, 1'b0);
      end
    join
    wait_idle(CASE_MAX);
    if (accept_log.size() != 4 || accept_log[0] != "D" || accept_log[1] != "D"
        || accept_log[2] != "E" || accept_log[3] != "D")
      report($sformatf("queued encode: acceptance order %p, expected D D E D", accept_log));

    // A decode request arrives while an encode runs, and waits for its last row.
    accept_log.delete();
    fork
      send_enc(864, 8192, 0, 0, 1'b0);
      begin
        repeat (6) @(posedge clk);
        send(case_a[3], case_e[3], 1'b0);
      end
    join
    wait_idle(CASE_MAX);
    if (accept_log.size() != 2 || accept_log[0] != "E" || accept_log[1] != "D")
      report($sformatf("running encode: acceptance order %p, expected E D", accept_log));

    // both streams at random, back to back
    mixed_dec = (case_a.size() < 400) ? case_a.size() : 400;
    mixed_enc = (enc_k.size() < 200) ? enc_k.size() : 200;
    fork
      for (int i = 0; i < mixed_dec; i++) begin
        automatic int j = $urandom_range(0, case_a.size() - 1);
        repeat ($urandom_range(0, 2) * $urandom_range(0, 40)) @(posedge clk);
        if ($urandom_range(0, 15) == 0) send(SHM_PBCH_A, SHM_PBCH_E, 1'b0, 1'b1);
        else send(case_a[j], case_e[j], 1'b0);
      end
      for (int i = 0; i < mixed_enc; i++) begin
        automatic int j = $urandom_range(0, enc_k.size() - 1);
        repeat ($urandom_range(0, 2) * $urandom_range(0, 60)) @(posedge clk);
        send_enc(enc_k[j], enc_e[j], enc_npc[j], enc_nwm[j], 1'b0);
      end
    join
    wait_idle(CASE_MAX);

    // cycles per N
    $display("Construction cycles, request accepted to last row:");
    $display("  %6s %6s %8s %8s %8s", "path", "N", "cases", "mean", "max");
    for (int n = 5; n <= 10; n++)
      if (cyc_count[n] != 0)
        $display("  %6s %6d %8d %8.1f %8d", "decode", 1 << n, cyc_count[n],
                 real'(cyc_sum[n]) / cyc_count[n], cyc_max[n]);
    for (int n = 5; n <= 10; n++)
      if (enc_cyc_count[n] != 0)
        $display("  %6s %6d %8d %8.1f %8d", "encode", 1 << n, enc_cyc_count[n],
                 real'(enc_cyc_sum[n]) / enc_cyc_count[n], enc_cyc_max[n]);
    $display("Decode modes: %0d repetition, %0d puncturing, %0d shortening", mode_count[0],
             mode_count[1], mode_count[2]);
    $display("Encode modes: %0d repetition, %0d puncturing, %0d shortening, n_PC^wm 0/1: %0d/%0d",
             enc_mode_count[0], enc_mode_count[1], enc_mode_count[2], enc_wm_count[0],
             enc_wm_count[1]);
    $display("Most decode requests taken while an encode request waited: %0d", overtake_max);
    $display("Decode node types checked:");
    $display("  %6s %8s %8s %8s %8s %8s", "leaves", "none", "rate-0", "rep", "rate-1", "SPC");
    for (int i = 0; i < 4; i++)
      $display("  %6d %8d %8d %8d %8d %8d", 2 << i, node_count[i][0], node_count[i][1],
               node_count[i][2], node_count[i][3], node_count[i][4]);
    $display("Known-zero leaves inside rate-0 and repetition nodes: %0d, PBCH constructions: %0d",
             kzero_in_node, pbch_done);
    if (geometry_errors != 0) $display("  shm_pkg geometry differs from the model in %0d cases", geometry_errors);

    if (cyc_max[9] > 110) report($sformatf("decode construction at N = 512 took %0d cycles", cyc_max[9]));
    if (enc_cyc_count[10] == 0 || enc_wm_count[0] == 0 || enc_wm_count[1] == 0 ||
        enc_mode_count[0] == 0 || enc_mode_count[1] == 0 || enc_mode_count[2] == 0)
      report("encode coverage: an N of 1,024, a mode or an n_PC^wm value was never checked");
    if (busy_checks == 0) report("busy never checked");
    for (int i = 0; i < 4; i++)
      for (int t = 0; t < 5; t++)
        if (node_count[i][t] == 0 && !(i == 0 && t == int'(SHM_NODE_SPC)))
          report($sformatf("node coverage: no node of %0d leaves of type %0d", 2 << i, t));
    if (kzero_in_node == 0) report("node coverage: no known-zero leaf inside a special node");
    if (pbch_done == 0) report("no PBCH construction checked");

    if (errors != 0 || geometry_errors != 0 || cases_done != dec_sent || enc_done != enc_sent) begin
      $display("FAIL %0d mismatches, %0d geometry differences, %0d of %0d decode and %0d of %0d encode cases checked",
               errors, geometry_errors, cases_done, dec_sent, enc_done, enc_sent);
      $fatal(1, "FAIL tb_cons");
    end
    $display("PASS");
    $finish;
  end

endmodule
