// =============================================================================
// tb_store.sv
// Construction store against direct constructions
// =============================================================================

// Testbench bookkeeping (model state, queues and counts) is updated with
// blocking assignments in clocked processes.
/* verilator lint_off BLKSEQ */

// Testbench variables are declared with their start value and then
// changed by the processes that own them.
/* verilator lint_off PROCASSINIT */

// Testbench helpers keep values in int and whole-word variables and read
// only the bits that matter.
/* verilator lint_off UNUSEDSIGNAL */

module tb_store;
  import shm_pkg::*;

  parameter int BUILD = 0;

  localparam shm_cfg_t CFG      = (BUILD == 0) ? SHM_CFG_LARGE : SHM_CFG_SMALL;
  localparam int       ENTRIES  = CFG.cons_entries;
  // store entries of each build as the specification gives them
  localparam int       SPEC_ENTRIES = (BUILD == 0) ? 8 : 4;
  localparam int       WATCHDOG = 1_000_000;
  localparam int       WAIT_MAX = 20_000;

  // ===========================================================================
  // Store and its construction unit
  // ===========================================================================

  logic                                   clk;
  logic                                   rst_ni;
  logic                                   look_valid;
  logic                                   look_ready;
  shm_cons_key_t                          look_key;
  logic            [    SHM_RING_W-1:0]   look_ring;
  logic            [   SHM_ENTRY_W-1:0]   look_entry;
  logic            [               3:0]   unref_valid;
  logic            [3:0][SHM_ENTRY_W-1:0] unref_entry;
  logic                                   fill_valid;
  logic                                   fill_ready;
  shm_store_fill_t                        fill;
  logic                                   cons_req_valid;
  logic                                   cons_req_ready;
  shm_cons_req_t                          cons_req;
  logic                                   cons_wr_valid;
  shm_cons_row_t                          cons_wr;
  logic                                   wr_valid;
  shm_cons_wr_t                           wr;
  logic                                   enc_req_valid;
  logic                                   enc_req_ready;
  shm_cons_req_t                          enc_req;
  logic            [     SHM_RINGS-1:0]   cons_busy;

  shm_cons #(
      .CFG(CFG)
  ) u_cons (
      .clk            (clk),
      .rst_ni         (rst_ni),
      .abort_i        ('0),
      .busy_o         (cons_busy),
      .dec_req_valid_i(cons_req_valid),
      .dec_req_ready_o(cons_req_ready),
      .dec_req_i      (cons_req),
      .enc_req_valid_i(enc_req_valid),
      .enc_req_ready_o(enc_req_ready),
      .enc_req_i      (enc_req),
      .wr_valid_o     (cons_wr_valid),
      .wr_o           (cons_wr)
  );

  shm_cons_store #(
      .CFG(CFG)
  ) u_dut (
      .clk             (clk),
      .rst_ni          (rst_ni),
      .look_valid_i    (look_valid),
      .look_ready_o    (look_ready),
      .look_key_i      (look_key),
      .look_ring_i     (look_ring),
      .look_entry_o    (look_entry),
      .unref_valid_i   (unref_valid),
      .unref_entry_i   (unref_entry),
      .fill_valid_i    (fill_valid),
      .fill_ready_o    (fill_ready),
      .fill_i          (fill),
      .cons_req_valid_o(cons_req_valid),
      .cons_req_ready_i(cons_req_ready),
      .cons_req_o      (cons_req),
      .cons_wr_valid_i (cons_wr_valid),
      .cons_wr_i       (cons_wr),
      .wr_valid_o      (wr_valid),
      .wr_o            (wr)
  );

  // ===========================================================================
  // Reference construction unit
  // ===========================================================================

  // A second construction unit, reset once, builds every key directly.
  logic                 ref_rst_ni;
  logic                 ref_req_valid;
  logic                 ref_req_ready;
  shm_cons_req_t        ref_req;
  logic                 ref_wr_valid;
  shm_cons_row_t        ref_wr;
  logic                 ref_enc_ready;
  logic [SHM_RINGS-1:0] ref_busy;

  shm_cons #(
      .CFG(CFG)
  ) u_ref (
      .clk            (clk),
      .rst_ni         (ref_rst_ni),
      .abort_i        ('0),
      .busy_o         (ref_busy),
      .dec_req_valid_i(ref_req_valid),
      .dec_req_ready_o(ref_req_ready),
      .dec_req_i      (ref_req),
      .enc_req_valid_i(1'b0),
      .enc_req_ready_o(ref_enc_ready),
      .enc_req_i      ('0),
      .wr_valid_o     (ref_wr_valid),
      .wr_o           (ref_wr)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ===========================================================================
  // Bookkeeping
  // ===========================================================================

  typedef struct {
    int              engine;
    bit              slot;
  } target_t;

  typedef struct {
    int              entry;
    shm_cons_key_t   key;
    target_t         to;
  } fill_exp_t;

  longint        cycle = 0;
  int            errors = 0;
  shm_cons_row_t ref_rows[string][$];
  shm_cons_row_t ref_got[$];
  bit            ref_done;

  // store model
  bit            m_valid [ENTRIES];
  shm_cons_key_t m_key   [ENTRIES];
  bit            m_built [ENTRIES];
  int            m_refs  [ENTRIES];
  int            m_pins  [ENTRIES];
  int            m_recent[$];
  int            m_req   [$];
  fill_exp_t     m_fills [$];
  shm_cons_wr_t  got     [$];

  // references held by the stimulus, one element each
  int            held    [$];

  // counts
  int            n_hits = 0;
  int            n_misses = 0;
  int            n_hits_building = 0;
  int            n_stalls = 0;
  int            n_pin_stalls = 0;
  int            n_fills_done = 0;
  int            n_two_targets = 0;
  int            n_same_unrefs = 0;
  int            n_four_unrefs = 0;
  int            n_requests = 0;
  int            n_enc_rows = 0;
  int            n_back_to_back = 0;
  int            n_taken[ENTRIES];
  int            refs_max = 0;
  int            pins_max = 0;
  int            look_waited = 0;
  longint        last_fill_end = -10;

  always_ff @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > longint'(WATCHDOG)) begin
      $display("FAIL watchdog after %0d cycles", cycle);
      $fatal(1, "FAIL watchdog");
    end
  end

  task automatic phase(input string what);
    $display("  cycle %0d: %s", cycle, what);
  endtask

  task automatic report(input string what);
    errors++;
    if (errors <= 30) $display("  mismatch at cycle %0d: %s", cycle, what);
  endtask

  function automatic string key_name(input shm_cons_key_t key);
    return $sformatf("A=%0d A'=%0d E=%0d K=%0d n=%0d mode=%0d dci=%0d", key.a, key.a_pad, key.e,
                     key.k, key.n_log, key.rm_mode, key.crc_dci);
  endfunction

  // DCI of A bits, or PBCH, at E coded bits
  function automatic shm_cons_key_t make_key(input int a, input int e, input bit pbch = 1'b0);
    shm_cons_key_t key;
    int            a_pad;
    int            k;
    a_pad       = pbch ? SHM_PBCH_A : ((a > SHM_A_MIN_PAD) ? a : SHM_A_MIN_PAD);
    k           = a_pad + 24;
    key         = '0;
    key.k       = SHM_DEC_K_W'(k);
    key.e       = SHM_E_W'(e);
    key.n_log   = shm_n_log(SHM_ENC_K_W'(k), SHM_E_W'(e), SHM_N_LOG_W'(CFG.dec_n_log_max));
    key.rm_mode = shm_rm_mode(SHM_ENC_K_W'(k), SHM_E_W'(e), key.n_log);
    key.a       = SHM_A_W'(pbch ? SHM_PBCH_A : a);
    key.a_pad   = SHM_A_W'(a_pad);
    key.crc_dci = !pbch;
    return key;
  endfunction

  // ===========================================================================
  // Reference rows
  // ===========================================================================

  always @(posedge clk) begin
    if (ref_rst_ni && ref_wr_valid) begin
      ref_got.push_back(ref_wr);
      if (ref_wr.last) ref_done = 1'b1;
    end
  end

  task automatic make_ref(input shm_cons_key_t key);
    shm_cons_req_t req;
    int            wait_cycles;
    if (ref_rows.exists(key_name(key))) return;
    req         = '0;
    req.encode  = 1'b0;
    req.ilv_en  = 1'b1;
    req.k       = SHM_ENC_K_W'(key.k);
    req.e       = key.e;
    req.n_log   = key.n_log;
    req.rm_mode = key.rm_mode;
    req.a       = key.a;
    req.a_pad   = key.a_pad;
    req.crc_dci = key.crc_dci;
    ref_got.delete();
    ref_done = 1'b0;
    @(negedge clk);
    ref_req       = req;
    ref_req_valid = 1'b1;
    #1;
    while (!ref_req_ready) begin
      @(negedge clk);
      #1;
    end
    @(posedge clk);
    ref_req_valid <= 1'b0;
    wait_cycles = 0;
    while (!ref_done && wait_cycles < 1000) begin
      @(posedge clk);
      wait_cycles++;
    end
    if (!ref_done) report({"reference construction without a last row, ", key_name(key)});
    ref_rows[key_name(key)] = ref_got;
  endtask

  // ===========================================================================
  // Store model
  // ===========================================================================

  function automatic int m_hit(input shm_cons_key_t key);
    for (int e = 0; e < ENTRIES; e++) if (m_valid[e] && m_key[e] == key) return e;
    return -1;
  endfunction

  function automatic bit m_free(input int e);
    return m_refs[e] == 0 && m_pins[e] == 0 && (!m_valid[e] || m_built[e]);
  endfunction

  // least recently used free entry
  function automatic int m_victim();
    for (int i = m_recent.size() - 1; i >= 0; i--) if (m_free(m_recent[i])) return m_recent[i];
    return -1;
  endfunction

  function automatic void m_use(input int e);
    foreach (m_recent[i]) begin
      if (m_recent[i] == e) begin
        m_recent.delete(i);
        break;
      end
    end
    m_recent.push_front(e);
  endfunction

  function automatic void m_reset();
    for (int e = 0; e < ENTRIES; e++) begin
      m_valid[e] = 1'b0;
      m_built[e] = 1'b0;
      m_refs[e]  = 0;
      m_pins[e]  = 0;
    end
    m_recent.delete();
    for (int e = ENTRIES - 1; e >= 0; e--) m_recent.push_back(e);
    m_req.delete();
    m_fills.delete();
    got.delete();
    held.delete();
  endfunction

  task automatic compare_fill(input fill_exp_t f);
    shm_cons_row_t expect_rows[$];
    string        tag;
    tag = $sformatf("fill of entry %0d (%s)", f.entry, key_name(f.key));
    if (!ref_rows.exists(key_name(f.key))) begin
      report({tag, " has no reference rows"});
      return;
    end
    expect_rows = ref_rows[key_name(f.key)];
    if (got.size() != expect_rows.size())
      report($sformatf("%s: %0d rows, a direct construction gives %0d", tag, got.size(),
                       expect_rows.size()));
    foreach (got[i]) begin
      if (i >= expect_rows.size()) break;
      if (got[i].kind != expect_rows[i].kind || got[i].row != expect_rows[i].row
          || got[i].last != expect_rows[i].last || got[i].data != expect_rows[i].data)
        report($sformatf("%s: row %0d is kind %0d row %0d last %0d data %h, expected %0d %0d %0d %h",
                         tag, i, got[i].kind, got[i].row, got[i].last, got[i].data,
                         expect_rows[i].kind, expect_rows[i].row,
                         expect_rows[i].last, expect_rows[i].data));
    end
  endtask

  // Every port is checked against the model at each rising edge, and the
  // model then takes that cycle's handshakes.
  always @(posedge clk) begin
    if (rst_ni) begin
      int exp_hit;
      int exp_victim;
      bit exp_ready;

      // references and pins as the model counts them
      for (int e = 0; e < ENTRIES; e++) begin
        if (int'(u_dut.refs_q[e]) != m_refs[e] || int'(u_dut.pins_q[e]) != m_pins[e])
          report($sformatf("entry %0d holds %0d references and %0d pins, expected %0d and %0d", e,
                           u_dut.refs_q[e], u_dut.pins_q[e], m_refs[e], m_pins[e]));
        if (m_refs[e] > refs_max) refs_max = m_refs[e];
        if (m_pins[e] > pins_max) pins_max = m_pins[e];
      end

      // lookup
      exp_hit    = m_hit(look_key);
      exp_victim = m_victim();
      exp_ready  = exp_victim >= 0;
      if (look_ready !== exp_ready)
        report($sformatf("look_ready %0d, expected %0d for %s", look_ready, exp_ready, key_name(look_key)));
      if (look_valid && !look_ready) begin
        n_stalls++;
        for (int e = 0; e < ENTRIES; e++)
          if (m_refs[e] == 0 && m_pins[e] != 0) begin
            n_pin_stalls++;
            break;
          end
      end
      if (look_valid && look_ready) begin
        int e;
        e = (exp_hit >= 0) ? exp_hit : exp_victim;
        if (int'(look_entry) != e)
          report($sformatf("lookup of %s took entry %0d, expected %0d (%s)", key_name(look_key), look_entry,
                           e, (exp_hit >= 0) ? "hit" : "least recently used free entry"));
        e = int'(look_entry);
        if (exp_hit >= 0) begin
          n_hits++;
          if (!m_built[e]) n_hits_building++;
        end else begin
          n_misses++;
          m_valid[e] = 1'b1;
          m_key[e]   = look_key;
          m_built[e] = 1'b0;
          m_req.push_back(e);
        end
        m_refs[e]++;
        n_taken[e]++;
        m_use(e);
      end

      // unrefs
      for (int i = 0; i < 4; i++) begin
        for (int j = i + 1; j < 4; j++) begin
          if (unref_valid[i] && unref_valid[j] && unref_entry[i] == unref_entry[j]) n_same_unrefs++;
        end
      end
      if (unref_valid == 4'b1111) n_four_unrefs++;
      for (int i = 0; i < 4; i++) begin
        if (unref_valid[i]) begin
          if (m_refs[int'(unref_entry[i])] == 0) report($sformatf("testbench dropped a reference of entry %0d it does not hold", unref_entry[i]));
          m_refs[int'(unref_entry[i])]--;
        end
      end

      // fills
      if (fill_valid && fill_ready) begin
        fill_exp_t f;
        f.entry = int'(fill.entry);
        f.key   = m_key[f.entry];
        f.to    = '{engine: int'(fill.engine), slot: fill.slot};
        if (!m_valid[f.entry]) report($sformatf("testbench filled from empty entry %0d", f.entry));
        m_pins[f.entry]++;
        // the same entry queued for the other engine right behind
        if (m_fills.size() != 0 && m_fills[$].entry == f.entry && m_fills[$].to.engine != f.to.engine)
          n_two_targets++;
        m_fills.push_back(f);
      end

      // construction requests, in miss order
      if (cons_req_valid && cons_req_ready) begin
        n_requests++;
        if (m_req.size() == 0) begin
          report($sformatf("construction request for entry %0d without a miss", cons_req.entry));
        end else begin
          int            e;
          shm_cons_key_t key;
          e   = m_req.pop_front();
          key = m_key[e];
          if (int'(cons_req.entry) != e) report($sformatf("construction request for entry %0d, expected %0d", cons_req.entry, e));
          if (cons_req.encode || !cons_req.ilv_en || cons_req.n_pc != '0 || cons_req.n_pc_wm
              || cons_req.k != SHM_ENC_K_W'(key.k) || cons_req.e != key.e || cons_req.n_log != key.n_log
              || cons_req.rm_mode != key.rm_mode || cons_req.a != key.a || cons_req.a_pad != key.a_pad
              || cons_req.crc_dci != key.crc_dci)
            report($sformatf("construction request for entry %0d does not carry %s", e, key_name(key)));
        end
      end

      // rows into the store
      if (cons_wr_valid && cons_wr.encode) n_enc_rows++;
      if (cons_wr_valid && !cons_wr.encode && cons_wr.last) m_built[int'(cons_wr.entry)] = 1'b1;

      // rows out of the store
      if (wr_valid) begin
        if (m_fills.size() == 0) begin
          report("row out of the store without a fill");
        end else begin
          if (got.size() == 0) begin
            if (!m_built[m_fills[0].entry])
              report($sformatf("fill of entry %0d started before its construction ended", m_fills[0].entry));
            if (last_fill_end == cycle - 1) n_back_to_back++;
          end
          if (int'(wr.engine) != m_fills[0].to.engine || wr.slot != m_fills[0].to.slot || wr.encode)
            report($sformatf("fill of entry %0d row to engine %0d slot %0d encode %0d, expected %0d/%0d/0",
                             m_fills[0].entry, wr.engine, wr.slot, wr.encode, m_fills[0].to.engine,
                             m_fills[0].to.slot));
          got.push_back(wr);
          if (wr.last) begin
            fill_exp_t f;
            f = m_fills.pop_front();
            compare_fill(f);
            m_pins[f.entry]--;
            got.delete();
            n_fills_done++;
            last_fill_end = cycle;
          end
        end
      end else if (got.size() != 0) begin
        report("gap inside a fill");
      end
    end
  end

  // ===========================================================================
  // Drivers
  // ===========================================================================

  task automatic lookup(input shm_cons_key_t key, output int entry);
    @(negedge clk);
    look_key   = key;
    look_ring  = SHM_RING_W'($urandom_range(0, SHM_RINGS - 1));
    look_valid = 1'b1;
    look_waited = 0;
    #1;
    while (!look_ready) begin
      @(negedge clk);
      look_waited++;
      #1;
    end
    entry = int'(look_entry);
    @(posedge clk);
    look_valid <= 1'b0;
    held.push_back(entry);
    #1;
  endtask

  task automatic drop_held(input int e);
    foreach (held[i]) begin
      if (held[i] == e) begin
        held.delete(i);
        return;
      end
    end
    report($sformatf("testbench holds no reference of entry %0d", e));
  endtask

  // Drop up to four references in one cycle, -1 for none. They go to
  // distinct ports in a random order.
  task automatic unref(input int e0, input int e1 = -1, input int e2 = -1, input int e3 = -1);
    int drops[$];
    int ports[$];
    drops = '{e0, e1, e2, e3};
    ports = '{0, 1, 2, 3};
    ports.shuffle();
    @(negedge clk);
    unref_valid = '0;
    unref_entry = '0;
    foreach (drops[i]) begin
      if (drops[i] >= 0) begin
        unref_valid[ports[i]] = 1'b1;
        unref_entry[ports[i]] = SHM_ENTRY_W'(drops[i]);
      end
    end
    @(posedge clk);
    unref_valid <= '0;
    foreach (drops[i]) if (drops[i] >= 0) drop_held(drops[i]);
    #1;
  endtask

  function automatic target_t random_to();
    target_t to;
    to.engine = $urandom_range(0, CFG.num_engines - 1);
    to.slot   = 1'($urandom);
    return to;
  endfunction

  task automatic push_fill(input int e, input target_t to);
    @(negedge clk);
    fill.entry  = SHM_ENTRY_W'(e);
    fill.engine = SHM_ENG_W'(to.engine);
    fill.slot   = to.slot;
    fill_valid  = 1'b1;
    #1;
    while (!fill_ready) begin
      @(negedge clk);
      #1;
    end
    @(posedge clk);
    fill_valid <= 1'b0;
    #1;
  endtask

  task automatic wait_built(input int e);
    int wait_cycles;
    wait_cycles = 0;
    while (!m_built[e] && wait_cycles < WAIT_MAX) begin
      @(posedge clk);
      wait_cycles++;
    end
    if (!m_built[e]) report($sformatf("entry %0d never built", e));
  endtask

  task automatic wait_fills();
    int wait_cycles;
    wait_cycles = 0;
    while ((m_fills.size() != 0 || got.size() != 0) && wait_cycles < WAIT_MAX) begin
      @(posedge clk);
      wait_cycles++;
    end
    if (m_fills.size() != 0) report($sformatf("%0d fills never ended", m_fills.size()));
  endtask

  task automatic drop_all();
    while (held.size() >= 4) unref(held[0], held[1], held[2], held[3]);
    while (held.size() >= 2) unref(held[0], held[1]);
    if (held.size() == 1) unref(held[0]);
  endtask

  task automatic do_reset();
    @(negedge clk);
    rst_ni      = 1'b0;
    look_valid  = 1'b0;
    unref_valid = '0;
    fill_valid  = 1'b0;
    m_reset();
    repeat (3) begin
      @(negedge clk);
      if (wr_valid || cons_req_valid) report("store active in reset");
    end
    rst_ni = 1'b1;
  endtask

  // ===========================================================================
  // Encode traffic
  // ===========================================================================

  // Encode constructions share the construction unit, and the store must
  // ignore their rows.
  bit enc_on = 1'b0;

  initial begin
    enc_req_valid = 1'b0;
    enc_req       = '0;
    forever begin
      repeat ($urandom_range(20, 300)) @(negedge clk);
      if (enc_on && rst_ni) begin
        shm_cons_req_t req;
        int            k;
        int            e;
        k           = ($urandom_range(0, 1) == 0) ? 30 : 100;
        e           = ($urandom_range(0, 1) == 0) ? 400 : 1000;
        req         = '0;
        req.ring    = SHM_RING_W'(SHM_RING_UCI);
        req.entry   = SHM_ENTRY_W'($urandom);
        req.encode  = 1'b1;
        req.k       = SHM_ENC_K_W'(k);
        req.e       = SHM_E_W'(e);
        req.n_log   = shm_n_log(req.k, req.e, SHM_N_LOG_W'(CFG.enc_n_log_max));
        req.rm_mode = shm_rm_mode(req.k, req.e, req.n_log);
        req.n_pc    = (k == 30) ? 2'd3 : 2'd0;
        req.n_pc_wm = (k == 30);
        enc_req       = req;
        enc_req_valid = 1'b1;
        #1;
        while (!enc_req_ready) begin
          @(negedge clk);
          #1;
        end
        @(posedge clk);
        enc_req_valid <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Sequence
  // ===========================================================================

  shm_cons_key_t pool[$];

  initial begin
    shm_cons_key_t f1_a11;
    shm_cons_key_t f1_a8;
    int            e0;
    int            e1;
    int            e2;
    int            entries[$];
    int            keys_of[$];

    rst_ni        = 1'b0;
    ref_rst_ni    = 1'b0;
    look_valid    = 1'b0;
    look_key      = '0;
    look_ring     = '0;
    unref_valid   = '0;
    unref_entry   = '0;
    fill_valid    = 1'b0;
    fill          = '0;
    ref_req_valid = 1'b0;
    ref_req       = '0;
    m_reset();
    repeat (5) @(posedge clk);
    rst_ni     <= 1'b1;
    ref_rst_ni <= 1'b1;
    @(posedge clk);

    // keys and their direct constructions
    f1_a11 = make_key(11, 108);
    f1_a8  = make_key(8, 108);
    pool.push_back(make_key(40, 108));
    pool.push_back(make_key(140, 8192));
    pool.push_back(make_key(1, 36));
    pool.push_back(make_key(60, 300));
    pool.push_back(make_key(20, 1000));
    pool.push_back(make_key(100, 200));
    pool.push_back(make_key(12, 600));
    pool.push_back(make_key(80, 4000));
    pool.push_back(make_key(SHM_PBCH_A, SHM_PBCH_E, 1'b1));
    pool.push_back(make_key(25, 50));
    pool.push_back(f1_a11);
    pool.push_back(f1_a8);
    pool.push_back(make_key(30, 150));
    pool.push_back(make_key(45, 400));
    pool.push_back(make_key(70, 864));
    pool.push_back(make_key(90, 2000));
    pool.push_back(make_key(16, 240));
    pool.push_back(make_key(50, 500));
    pool.push_back(make_key(33, 90));
    pool.push_back(make_key(120, 3000));
    foreach (pool[i]) make_ref(pool[i]);
    $display("tb_store: BUILD=%0d, %0d entries, %0d keys", BUILD, ENTRIES, pool.size());

    // -------------------------------------------------------------------------
    // hit on a complete entry, two unrefs of it in one cycle
    // -------------------------------------------------------------------------
    phase("hit on a complete entry, two unrefs of it in one cycle");
    lookup(pool[0], e0);
    wait_built(e0);
    repeat (3) @(posedge clk);
    lookup(pool[0], e1);
    if (e1 != e0) report($sformatf("hit on a complete entry took entry %0d, expected %0d", e1, e0));
    push_fill(e0, '{engine: 0, slot: 1'b0});
    wait_fills();
    unref(e0, e0);
    if (m_refs[e0] != 0 || u_dut.refs_q[e0] != '0) report("two unrefs of one entry in a cycle left a reference");

    // -------------------------------------------------------------------------
    // hit during construction, fills to two targets while it runs
    // -------------------------------------------------------------------------
    phase("hit during construction, fills to two targets while it runs");
    lookup(pool[1], e0);
    lookup(pool[1], e1);
    if (e1 != e0 || m_built[e0]) report("second lookup did not hit the entry under construction");
    push_fill(e0, '{engine: 0, slot: 1'b0});
    push_fill(e0, '{engine: CFG.num_engines - 1, slot: 1'b1});
    if (m_built[e0]) report("fills were queued only after the construction ended");
    wait_fills();
    unref(e0);
    unref(e0);

    // -------------------------------------------------------------------------
    // miss with least recently used replacement
    // -------------------------------------------------------------------------
    phase("miss with least recently used replacement");
    do_reset();
    @(posedge clk);
    entries.delete();
    for (int i = 0; i < ENTRIES; i++) begin
      lookup(pool[2+i], e0);
      entries.push_back(e0);
    end
    foreach (entries[i]) wait_built(entries[i]);
    drop_all();
    lookup(pool[4], e0);  // third key, hit
    unref(e0);
    lookup(pool[2], e0);  // first key, hit
    unref(e0);
    // keys 0 and 2 are now the latest used, so key 1's entry goes first and key 3's next
    lookup(pool[2+ENTRIES], e1);
    if (e1 != entries[1]) report($sformatf("miss replaced entry %0d, least recently used is %0d", e1, entries[1]));
    lookup(pool[3], e2);
    if (e2 != entries[3]) report($sformatf("miss replaced entry %0d, least recently used is %0d", e2, entries[3]));
    wait_built(e1);
    wait_built(e2);
    push_fill(e1, random_to());
    push_fill(e2, random_to());
    wait_fills();
    drop_all();

    // -------------------------------------------------------------------------
    // miss and hit with no free entry
    // -------------------------------------------------------------------------
    phase("a hit and a miss wait while every entry is held");
    entries.delete();
    for (int i = 0; i < ENTRIES; i++) begin
      lookup(pool[5+i], e0);
      entries.push_back(e0);
    end
    foreach (entries[i]) wait_built(entries[i]);
    begin
      bit taken;
      taken = 1'b0;
      fork
        begin
          lookup(pool[6], e0);
          taken = 1'b1;
        end
        begin
          repeat (30) @(posedge clk);
          if (taken) report("hit taken with every entry held");
          if (look_ready) report("look_ready high with every entry held");
          unref(entries[3]);
        end
      join
      if (e0 != entries[1]) report($sformatf("hit took entry %0d, its key is in %0d", e0, entries[1]));
    end
    lookup(pool[0], e1);
    if (e1 != entries[3]) report($sformatf("miss took entry %0d, the only free one is %0d", e1, entries[3]));
    drop_all();
    wait_built(e1);

    // -------------------------------------------------------------------------
    // a fill pins its entry after the job's reference is dropped
    // -------------------------------------------------------------------------
    phase("a fill pins its entry after the job's reference is dropped");
    do_reset();
    @(posedge clk);
    // every entry but one held, the last taken by a long construction whose
    // fill is queued at once and whose reference is then dropped
    entries.delete();
    for (int i = 1; i < ENTRIES; i++) begin
      lookup(pool[2+i], e1);
      entries.push_back(e1);
    end
    foreach (entries[i]) wait_built(entries[i]);
    lookup(pool[1], e0);
    push_fill(e0, random_to());
    unref(e0);
    // a built entry whose fill waits behind it
    push_fill(entries[0], random_to());
    unref(entries[0]);
    // a new key waits for the first fill to end
    begin
      int fills_before;
      fills_before = n_fills_done;
      lookup(pool[5+ENTRIES], e2);
      if (n_fills_done == fills_before) report("new key taken before any fill ended");
      if (e2 != e0) report($sformatf("new key took entry %0d, the first one whose fill ended is %0d", e2, e0));
    end
    wait_fills();
    drop_all();

    // -------------------------------------------------------------------------
    // A = 11 and A = 8 on one candidate of E = 108, both A' = 12
    // -------------------------------------------------------------------------
    phase("A = 11 and A = 8 on one candidate of E = 108, both A' = 12");
    if (f1_a11.a_pad != f1_a8.a_pad || f1_a11.n_log != f1_a8.n_log || f1_a11.rm_mode != f1_a8.rm_mode)
      report("the two DCI sizes differ in more than A");
    begin
      shm_cons_row_t r11[$];
      shm_cons_row_t r8[$];
      bit           differ;
      r11    = ref_rows[key_name(f1_a11)];
      r8     = ref_rows[key_name(f1_a8)];
      differ = (r11.size() != r8.size());
      foreach (r11[i]) if (i < r8.size() && r11[i].data != r8[i].data) differ = 1'b1;
      if (!differ) report("constructions of A = 11 and A = 8 are equal, the case proves nothing");
    end
    lookup(f1_a11, e0);
    lookup(f1_a8, e1);
    if (e0 == e1) report("A = 11 and A = 8 share a store entry");
    push_fill(e1, random_to());
    push_fill(e0, random_to());
    wait_fills();
    lookup(f1_a11, e2);
    if (e2 != e0) report("A = 11 looked up again missed");
    push_fill(e2, random_to());
    wait_fills();
    drop_all();

    // -------------------------------------------------------------------------
    // reset in the middle of a fill
    // -------------------------------------------------------------------------
    phase("reset in the middle of a fill");
    lookup(pool[1], e0);
    push_fill(e0, random_to());
    while (got.size() < 8) @(posedge clk);
    begin
      int requests;
      do_reset();
      repeat (5) begin
        @(posedge clk);
        if (wr_valid) report("row out of the store after reset");
      end
      requests = n_requests;
      lookup(pool[1], e1);
      repeat (3) @(posedge clk);
      if (n_requests != requests + 1) report("key looked up after reset did not miss");
      push_fill(e1, random_to());
      wait_fills();
      drop_all();
    end

    // -------------------------------------------------------------------------
    // every entry taken by a new key with no wait, and one key more waits
    // -------------------------------------------------------------------------
    phase($sformatf("%0d new keys held at once, and one more waits for a free entry", SPEC_ENTRIES));
    do_reset();
    @(posedge clk);
    entries.delete();
    for (int i = 0; i < SPEC_ENTRIES; i++) begin
      lookup(pool[i], e0);
      if (look_waited != 0)
        report($sformatf("new key %0d of %0d waited %0d cycles", i + 1, SPEC_ENTRIES, look_waited));
      foreach (entries[j])
        if (entries[j] == e0) report($sformatf("new keys %0d and %0d share entry %0d", j, i, e0));
      entries.push_back(e0);
    end
    foreach (entries[i]) wait_built(entries[i]);
    begin
      int freed;
      freed = entries[SPEC_ENTRIES/2+1];
      fork
        lookup(pool[SPEC_ENTRIES], e1);
        begin
          repeat (40) @(posedge clk);
          if (look_ready) report("look_ready high with every entry held");
          unref(freed);
        end
      join
      if (look_waited < 40) report($sformatf("key %0d waited only %0d cycles", SPEC_ENTRIES + 1, look_waited));
      if (e1 != freed) report($sformatf("key %0d took entry %0d, the one given back is %0d", SPEC_ENTRIES + 1, e1, freed));
    end
    wait_built(e1);
    drop_all();

    // The same with no reference held, while the constructions still run.
    // The first entry to be built is the first to free.
    do_reset();
    @(posedge clk);
    entries.delete();
    lookup(pool[1], e0);
    entries.push_back(e0);
    for (int i = 1; i < SPEC_ENTRIES; i++) begin
      lookup(pool[11+i], e0);
      entries.push_back(e0);
    end
    drop_all();
    if (m_built[entries[0]]) report("first construction ended before the references were dropped");
    lookup(pool[0], e1);
    if (look_waited == 0) report("new key taken while every entry was under construction");
    if (e1 != entries[0]) report($sformatf("new key took entry %0d, the first one built is %0d", e1, entries[0]));
    for (int i = 1; i < SPEC_ENTRIES; i++)
      if (m_built[entries[i]]) report($sformatf("construction %0d ended before the first one freed", i));
    foreach (entries[i]) wait_built(entries[i]);
    wait_built(e1);
    drop_all();

    // -------------------------------------------------------------------------
    // least recently used order over every entry
    // -------------------------------------------------------------------------
    phase($sformatf("least recently used order over %0d entries", ENTRIES));
    do_reset();
    @(posedge clk);
    entries.delete();
    for (int i = 0; i < ENTRIES; i++) begin
      lookup(pool[i], e0);
      entries.push_back(e0);
    end
    foreach (entries[i]) wait_built(entries[i]);
    drop_all();
    begin
      int order[$];
      int evict[$];
      for (int i = 0; i < ENTRIES; i++) order.push_back(i);
      order.shuffle();
      // every key used again in a random order, then the first of them once more
      foreach (order[i]) begin
        lookup(pool[order[i]], e0);
        if (e0 != entries[order[i]]) report($sformatf("key %0d moved from entry %0d to %0d", order[i], entries[order[i]], e0));
        unref(e0);
      end
      lookup(pool[order[0]], e0);
      unref(e0);
      for (int i = 1; i < ENTRIES; i++) evict.push_back(entries[order[i]]);
      evict.push_back(entries[order[0]]);
      foreach (evict[i]) begin
        lookup(pool[ENTRIES+i], e1);
        if (e1 != evict[i]) report($sformatf("new key %0d replaced entry %0d, least recently used is %0d", i, e1, evict[i]));
        unref(e1);
      end
    end
    for (int e = 0; e < ENTRIES; e++) wait_built(e);

    // -------------------------------------------------------------------------
    // references and pins of two entries that differ in the top entry bit
    // -------------------------------------------------------------------------
    phase("references and pins of two entries that differ in the top entry bit");
    do_reset();
    @(posedge clk);
    entries.delete();
    for (int i = 0; i < ENTRIES; i++) begin
      lookup(pool[i], e0);
      entries.push_back(e0);
    end
    foreach (entries[i]) wait_built(entries[i]);
    begin
      int top_key;
      int low_key;
      int top;
      int low;
      top     = ENTRIES - 1;
      low     = ENTRIES / 2 - 1;
      top_key = -1;
      low_key = -1;
      foreach (entries[i]) begin
        if (entries[i] == top) top_key = i;
        if (entries[i] == low) low_key = i;
      end
      // only the two entries stay held, so that the others are free
      for (int e = 0; e < ENTRIES; e++) if (e != top && e != low) unref(e);
      // every reference the count holds on the top entry, four on the low one
      for (int i = 1; i < (1 << $bits(u_dut.refs_q[0])) - 1; i++) lookup(pool[top_key], e0);
      for (int i = 1; i < 4; i++) lookup(pool[low_key], e0);
      if (u_dut.refs_q[top] != '1) report($sformatf("top entry holds %0d references", u_dut.refs_q[top]));
      unref(top, low, top, low);
      unref(low, top, top, top);
      // fills back to back, alternating between the two and then on the top entry alone
      for (int i = 0; i < 4; i++) push_fill((i % 2 == 0) ? top : low, random_to());
      for (int i = 0; i < 10; i++) push_fill(top, random_to());
      wait_fills();
    end
    drop_all();

    // -------------------------------------------------------------------------
    // random traffic with encode constructions beside it
    // -------------------------------------------------------------------------
    phase("random traffic with encode constructions beside it");
    enc_on = 1'b1;
    begin
      bit looks_done;
      looks_done = 1'b0;
      fork
        begin
          for (int i = 0; i < 3000; i++) begin
            int taken;
            // three lookups in four go to five keys, so entries are hit when complete as well
            if (held.size() < CFG.llr_buffers && $urandom_range(0, 2) != 0) begin
              if ($urandom_range(0, 3) != 0) lookup(pool[$urandom_range(0, 4)], taken);
              else lookup(pool[$urandom_range(0, pool.size() - 1)], taken);
            end else begin
              repeat ($urandom_range(0, 3)) @(posedge clk);
            end
          end
          looks_done = 1'b1;
        end
        // references are dropped until the lookups end, so none waits forever
        while (!looks_done) begin
          repeat ($urandom_range(0, 6)) @(posedge clk);
          if (held.size() != 0) begin
            int j;
            int e;
            j = $urandom_range(0, held.size() - 1);
            e = held[j];
            if ($urandom_range(0, 4) == 0 && m_fills.size() < 6) push_fill(e, random_to());
            else if (held.size() >= 4 && $urandom_range(0, 5) == 0)
              unref(e, held[(j+1)%held.size()], held[(j+2)%held.size()], held[(j+3)%held.size()]);
            else if (held.size() >= 2 && $urandom_range(0, 3) == 0) unref(e, held[(j+1)%held.size()]);
            else unref(e);
          end
        end
      join
    end
    enc_on = 1'b0;
    drop_all();
    wait_fills();
    repeat (400) @(posedge clk);

    // -------------------------------------------------------------------------
    // Results
    // -------------------------------------------------------------------------
    for (int e = 0; e < ENTRIES; e++)
      if (m_refs[e] != 0 || m_pins[e] != 0)
        report($sformatf("entry %0d left with %0d references and %0d fills", e, m_refs[e], m_pins[e]));
    if (m_req.size() != 0) report($sformatf("%0d misses without a construction request", m_req.size()));
    for (int e = 0; e < ENTRIES; e++)
      if (u_dut.refs_q[e] != '0 || u_dut.pins_q[e] != '0)
        report($sformatf("store entry %0d left with references or pins", e));

    $display("Lookups: %0d hits (%0d during construction), %0d misses, %0d cycles stalled (%0d with a pinned entry)",
             n_hits, n_hits_building, n_misses, n_stalls, n_pin_stalls);
    $display("Counts: at most %0d references and %0d pins on one entry", refs_max, pins_max);
    $display("Fills: %0d replayed (%0d to both engines, %0d back to back), %0d double unrefs (%0d cycles with four), %0d encode rows ignored",
             n_fills_done, n_two_targets, n_back_to_back, n_same_unrefs, n_four_unrefs, n_enc_rows);
    if (n_hits_building == 0) report("coverage: no hit during construction");
    if (n_stalls == 0 || n_pin_stalls == 0) report("coverage: no lookup stalled, or none by a pinned entry");
    if (n_same_unrefs == 0) report("coverage: no two unrefs of one entry in a cycle");
    if (n_four_unrefs == 0) report("coverage: no four unrefs in a cycle");
    if (n_enc_rows == 0) report("coverage: no encode rows beside the store");
    if (n_back_to_back == 0) report("coverage: no fill followed another without a gap");
    if (CFG.num_engines > 1 && n_two_targets == 0) report("coverage: no fill to two engines");
    for (int e = 0; e < ENTRIES; e++)
      if (n_taken[e] == 0) report($sformatf("coverage: entry %0d never taken", e));
    if (refs_max != (1 << $bits(u_dut.refs_q[0])) - 1) report("coverage: no entry held every reference its count holds");

    if (errors != 0) begin
      $display("FAIL %0d mismatches", errors);
      $fatal(1, "FAIL tb_store");
    end
    $display("PASS");
    $finish;
  end

endmodule
