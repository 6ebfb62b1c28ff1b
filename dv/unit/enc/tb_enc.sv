// =============================================================================
// tb_enc.sv
// UCI encoder with construction against a bit-serial reference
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

module tb_enc;
  import shm_pkg::*;

  parameter int BUILD = 0;

  localparam shm_cfg_t CFG = (BUILD == 0) ? SHM_CFG_LARGE : SHM_CFG_SMALL;
  localparam int WATCHDOG = 4_000_000;
  localparam int JOB_WAIT = 200_000;
  localparam int PAY_BASE = 32'h0010_0000;
  localparam int OUT_BASE = 32'h0400_0000;

  // ===========================================================================
  // DUT and construction
  // ===========================================================================

  logic                            clk;
  logic                            rst_ni;
  logic                            uci_valid;
  logic                            uci_ready;
  shm_uci_desc_t                   uci;
  logic                            cpl_valid;
  logic                            cpl_ready;
  shm_cpl_req_t                    cpl;
  logic                            pay_req_valid;
  logic                            pay_req_ready;
  shm_dma_rd_req_t                 pay_req;
  logic                            pay_rsp_valid;
  shm_dma_rd_rsp_t                 pay_rsp;
  logic                            cons_req_valid;
  logic                            cons_req_ready;
  shm_cons_req_t                   cons_req;
  logic                            cons_wr_valid;
  shm_cons_row_t                   cons_wr;
  logic                            wr_req_valid;
  logic                            wr_req_ready;
  shm_dma_wr_req_t                 wr_req;
  logic                            wr_dat_valid;
  logic                            wr_dat_ready;
  shm_dma_wr_dat_t                 wr_dat;
  logic                            wr_rsp_valid;
  shm_dma_wr_rsp_t                 wr_rsp;
  logic            [SHM_RINGS-1:0] abort;
  logic            [SHM_RINGS-1:0] enc_busy;
  logic            [SHM_RINGS-1:0] cons_busy;
  logic                            dec_req_valid;
  logic                            dec_req_ready;
  shm_cons_req_t                   dec_req;

  shm_enc #(
      .CFG(CFG)
  ) u_dut (
      .clk                 (clk),
      .rst_ni              (rst_ni),
      .uci_valid_i         (uci_valid),
      .uci_ready_o         (uci_ready),
      .uci_i               (uci),
      .cpl_valid_o         (cpl_valid),
      .cpl_ready_i         (cpl_ready),
      .cpl_o               (cpl),
      .pay_rd_req_valid_o  (pay_req_valid),
      .pay_rd_req_ready_i  (pay_req_ready),
      .pay_rd_req_o        (pay_req),
      .pay_rd_rsp_valid_i  (pay_rsp_valid),
      .pay_rd_rsp_i        (pay_rsp),
      .cons_req_valid_o    (cons_req_valid),
      .cons_req_ready_i    (cons_req_ready),
      .cons_req_o          (cons_req),
      .cons_wr_valid_i     (cons_wr_valid),
      .cons_wr_i           (cons_wr),
      .coded_wr_req_valid_o(wr_req_valid),
      .coded_wr_req_ready_i(wr_req_ready),
      .coded_wr_req_o      (wr_req),
      .coded_wr_dat_valid_o(wr_dat_valid),
      .coded_wr_dat_ready_i(wr_dat_ready),
      .coded_wr_dat_o      (wr_dat),
      .coded_wr_rsp_valid_i(wr_rsp_valid),
      .coded_wr_rsp_i      (wr_rsp),
      .abort_i             (abort),
      .busy_o              (enc_busy)
  );

  shm_cons #(
      .CFG(CFG)
  ) u_cons (
      .clk            (clk),
      .rst_ni         (rst_ni),
      .abort_i        (abort),
      .busy_o         (cons_busy),
      .dec_req_valid_i(dec_req_valid),
      .dec_req_ready_o(dec_req_ready),
      .dec_req_i      (dec_req),
      .enc_req_valid_i(cons_req_valid),
      .enc_req_ready_o(cons_req_ready),
      .enc_req_i      (cons_req),
      .wr_valid_o     (cons_wr_valid),
      .wr_o           (cons_wr)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ===========================================================================
  // Bookkeeping
  // ===========================================================================

  typedef bit bits_t[$];
  typedef byte unsigned bytes_t[$];

  typedef struct {
    shm_job_id_t id;
    int          a;
    int          e;
    int          pay_addr;
    int          out_addr;
    bit          read_err;
    bit          write_err;
    bit          err_sent;
    int          blocks;
    int          k;
    int          e_r;
    int          n_log;
    int          mode;
    int          n_pc;
    int          n_wm;
    longint      start;
    longint      done;
  } job_t;

  job_t         jobs                [$];
  bytes_t       roles               [int];  // key 2 * job + block
  byte unsigned pay_mem             [int];
  byte unsigned out_mem             [int];
  int           out_count           [int];
  int           exp_cons            [$];  // blocks in request order
  int           cons_open           [$];  // requested blocks awaiting rows
  int           exp_hdr             [$];  // blocks in hand-off order
  int           exp_cpl             [$];  // jobs in completion order
  int           word_block = -1;
  int           word_idx;
  bits_t        word_ref;
  longint       cycle = 0;
  int           errors = 0;
  int           checked_jobs = 0;
  int           checked_bytes = 0;
  int           next_pay = PAY_BASE;
  int           next_out = OUT_BASE;
  int           next_entry = 0;
  bit           aborting = 1'b0;
  int           mode_seen           [3] = '{default: 0};
  int           wm_seen             [2] = '{default: 0};
  int           stall_pct = 30;
  int           abort_cpls = 0;
  int           decode_rows = 0;
  int           blocks_handed = 0;

  always_ff @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > longint'(WATCHDOG)) begin
      $display("FAIL watchdog after %0d cycles", cycle);
      $fatal(1, "FAIL watchdog");
    end
  end

  function automatic void report(input string what);
    errors++;
    if (errors <= 30) $display("  mismatch at cycle %0d: %s", cycle, what);
  endfunction

  // ===========================================================================
  // Reference: parameters
  // ===========================================================================

  function automatic int ceil_log2(input int x);
    int c = 0;
    while ((1 << c) < x) c++;
    return c;
  endfunction

  // 38.212 clause 5.3.1 with n_max = 10 and n_min = 5
  function automatic int ref_n_log(input int k, input int e);
    int ce = ceil_log2(e);
    int n1 = (8 * e <= 9 * (1 << (ce - 1)) && 16 * k < 9 * e) ? ce - 1 : ce;
    int n2 = ceil_log2(8 * k);
    int n = n1;
    if (n2 < n) n = n2;
    if (n > 10) n = 10;
    if (n < 5) n = 5;
    return n;
  endfunction

  function automatic int ref_mode(input int k, input int e, input int n_log);
    if (e >= (1 << n_log)) return 0;
    if (16 * k <= 7 * e) return 1;
    return 2;
  endfunction

  function automatic job_t ref_job(input int a, input int e);
    job_t j;
    int   crc_len;
    j.a         = a;
    j.e         = e;
    j.blocks    = (a >= 1013 || (a >= 360 && e >= 1088)) ? 2 : 1;
    crc_len     = (a <= 19) ? 6 : 11;
    j.k         = (a + j.blocks - 1) / j.blocks + crc_len;
    j.e_r       = e / j.blocks;
    j.n_pc      = (a <= 19) ? 3 : 0;
    j.n_wm      = (j.n_pc != 0 && j.e_r - j.k + 3 > 192) ? 1 : 0;
    j.n_log     = ref_n_log(j.k, j.e_r);
    j.mode      = ref_mode(j.k, j.e_r, j.n_log);
    j.read_err  = 1'b0;
    j.write_err = 1'b0;
    j.err_sent  = 1'b0;
    return j;
  endfunction

  // ===========================================================================
  // Reference: code blocks
  // ===========================================================================

  function automatic bits_t payload_bits(input job_t j);
    bits_t a;
    for (int i = 0; i < j.a; i++) a.push_back(pay_mem[j.pay_addr+i/8][i%8]);
    return a;
  endfunction

  // c of one block, CRC bits shifted one at a time
  function automatic bits_t block_bits(input job_t j, input int block);
    bits_t a = payload_bits(j);
    bits_t padded;
    bits_t c;
    int len, crc_len, taps;
    bit [10:0] crc;
    crc_len = (j.a <= 19) ? 6 : 11;
    taps    = (crc_len == 6) ? 'h21 : 'h621;
    if (j.blocks == 2 && j.a % 2 == 1) padded.push_back(1'b0);
    foreach (a[i]) padded.push_back(a[i]);
    len = padded.size() / j.blocks;
    crc = '0;
    for (int i = 0; i < len; i++) begin
      bit b = padded[block*len+i];
      bit feedback = b ^ crc[crc_len-1];
      c.push_back(b);
      crc = (crc << 1) & ((1 << crc_len) - 1);
      if (feedback) crc ^= 11'(taps);
    end
    for (int m = 0; m < crc_len; m++) c.push_back(crc[crc_len-1-m]);
    return c;
  endfunction

  // u from the roles, parity checks by the cyclic register, then u G_N
  function automatic bits_t code_word(input job_t j, input int block, input int key);
    bits_t c = block_bits(j, block);
    bits_t d;
    int    n = 1 << j.n_log;
    int    k = 0;
    bit    [4:0] y = '0;
    for (int i = 0; i < n; i++) begin
      int role = int'(roles[key][i]);
      bit u = 1'b0;
      y = {y[0], y[4:1]};
      if (role == int'(SHM_ROLE_PC)) begin
        u = y[0];
      end else if (role == int'(SHM_ROLE_INFO)) begin
        u = c[k];
        k++;
        y[0] = y[0] ^ u;
      end
      d.push_back(u);
    end
    if (k != c.size())
      report(
          $sformatf(
          "job A=%0d E=%0d block %0d: %0d information roles for K=%0d", j.a, j.e, block, k, c.size()
          ));
    for (int s = 1; s < n; s <<= 1) begin
      for (int i = 0; i < n; i++) begin
        if ((i & s) == 0) d[i] = d[i] ^ d[i+s];
      end
    end
    return d;
  endfunction

  // ===========================================================================
  // Reference: rate matching and output
  // ===========================================================================

  localparam int Pattern[32] = '{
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

  function automatic bits_t rate_match(input job_t j, input bits_t d);
    bits_t y;
    bits_t e;
    bits_t f;
    int    n = d.size();
    int    t = 0;
    int    k;
    int    idx[int];
    for (int i = 0; i < n; i++) y.push_back(d[Pattern[32*i/n]*(n/32)+i%(n/32)]);
    for (int i = 0; i < j.e_r; i++) begin
      if (j.mode == 0) e.push_back(y[i%n]);
      else if (j.mode == 1) e.push_back(y[i+n-j.e_r]);
      else e.push_back(y[i]);
    end
    while (t * (t + 1) / 2 < j.e_r) t++;
    k = 0;
    for (int r = 0; r < t; r++) begin
      for (int col = 0; col < t - r; col++) begin
        if (k < j.e_r) idx[r*t+col] = k;
        k++;
      end
    end
    for (int col = 0; col < t; col++) begin
      for (int r = 0; r < t - col; r++) begin
        if (idx.exists(r * t + col)) f.push_back(e[idx[r*t+col]]);
      end
    end
    return f;
  endfunction

  function automatic bytes_t expected_bytes(input int job);
    job_t   j = jobs[job];
    bits_t  g;
    bytes_t out;
    for (int b = 0; b < j.blocks; b++) begin
      bits_t f = rate_match(j, code_word(j, b, 2 * job + b));
      foreach (f[i]) g.push_back(f[i]);
    end
    while (g.size() < j.e) g.push_back(1'b0);
    for (int i = 0; i < (j.e + 7) / 8; i++) begin
      byte unsigned value = '0;
      for (int t = 0; t < 8; t++) begin
        if (8 * i + t < j.e) value[t] = g[8*i+t];
      end
      out.push_back(value);
    end
    return out;
  endfunction

  function automatic int job_at_out(input int addr);
    foreach (jobs[i]) begin
      if (addr >= jobs[i].out_addr && addr < jobs[i].out_addr + (jobs[i].e + 7) / 8) return i;
    end
    return -1;
  endfunction

  function automatic int job_at_payload(input int addr);
    foreach (jobs[i]) begin
      if (addr == jobs[i].pay_addr) return i;
    end
    return -1;
  endfunction

  // ===========================================================================
  // Construction monitor
  // ===========================================================================

  always @(posedge clk) begin
    if (rst_ni && cons_req_valid && cons_req_ready) begin
      if (exp_cons.size() == 0) begin
        report("construction request with no block expected");
      end else begin
        automatic int   key = exp_cons.pop_front();
        automatic job_t j = jobs[key/2];
        if (cons_req.k != SHM_ENC_K_W'(j.k) || cons_req.e != SHM_E_W'(j.e_r) ||
            cons_req.n_log != SHM_N_LOG_W'(j.n_log) || int'(cons_req.rm_mode) != j.mode ||
            cons_req.n_pc != 2'(j.n_pc) || cons_req.n_pc_wm != 1'(j.n_wm) || !cons_req.encode ||
            cons_req.ring != SHM_RING_W'(SHM_RING_UCI) || cons_req.ilv_en || cons_req.crc_dci)
          report($sformatf(
                 "construction request A=%0d E=%0d: k %0d e %0d n_log %0d mode %0d pc %0d/%0d",
                 j.a,
                 j.e,
                 cons_req.k,
                 cons_req.e,
                 cons_req.n_log,
                 cons_req.rm_mode,
                 cons_req.n_pc,
                 cons_req.n_pc_wm
                 ));
        roles[key] = {};
        cons_open.push_back(key);
        mode_seen[j.mode]++;
        wm_seen[j.n_wm]++;
      end
    end
    if (rst_ni && cons_wr_valid && !cons_wr.encode) decode_rows++;
    if (rst_ni && cons_wr_valid && cons_wr.encode) begin
      if (cons_open.size() == 0) begin
        report("encode row with no construction open");
      end else begin
        automatic int key = cons_open[0];
        if (cons_wr.kind != SHM_CONS_ROLE || int'(cons_wr.row) != roles[key].size() / 16)
          report($sformatf(
                 "encode row kind %0d number %0d, expected row %0d",
                 cons_wr.kind,
                 cons_wr.row,
                 roles[key].size() / 16
                 ));
        for (int t = 0; t < 16; t++) roles[key].push_back(cons_wr.data[t]);
        if (cons_wr.last) begin
          if (roles[key].size() != (1 << jobs[key/2].n_log))
            report($sformatf(
                   "construction of %0d roles for N=%0d", roles[key].size(), 1 << jobs[key/2].n_log
                   ));
          void'(cons_open.pop_front());
        end
      end
    end
  end

  // ===========================================================================
  // Block hand-off monitor
  // ===========================================================================

  // The front's headers and code words are compared before rate matching,
  // so that a mismatch points at the right half.
  always @(posedge clk) begin
    if (rst_ni && u_dut.blk_valid && u_dut.blk_ready) begin
      automatic shm_enc_blk_t h = u_dut.blk;
      if (exp_hdr.size() == 0) begin
        report("block header with no block expected");
      end else begin
        automatic int   key = exp_hdr.pop_front();
        automatic job_t j = jobs[key/2];
        automatic bit   err = j.read_err;
        automatic bit   first = err || key % 2 == 0;
        automatic bit   last = err || key % 2 == j.blocks - 1;
        if (h.job != j.id || h.err != err || h.first != first || h.last != last ||
            (!err && (h.n_log != SHM_N_LOG_W'(j.n_log) || int'(h.rm_mode) != j.mode ||
                      h.e_r != SHM_E_W'(j.e_r) || h.e_total != SHM_E_W'(j.e) ||
                      h.out_addr != SHM_ADDR_W'(j.out_addr))))
          report($sformatf(
                 "header of job A=%0d E=%0d block %0d: err %0d first %0d last %0d n_log %0d e_r %0d",
                 j.a,
                 j.e,
                 key % 2,
                 h.err,
                 h.first,
                 h.last,
                 h.n_log,
                 h.e_r
                 ));
        blocks_handed++;
        if (err && j.blocks == 2) void'(exp_hdr.pop_front());
        if (!err) begin
          word_block = key;
          word_idx   = 0;
          word_ref   = code_word(j, key % 2, key);
        end
      end
    end
    if (rst_ni && u_dut.word_valid && u_dut.word_ready) begin
      automatic shm_enc_word_t w = u_dut.word;
      if (word_block < 0) begin
        report("code word with no header");
      end else begin
        logic [31:0] expect_word;
        automatic int words = word_ref.size() / 32;
        for (int t = 0; t < 32; t++) expect_word[t] = word_ref[32*word_idx+t];
        if (w.data != expect_word || w.last != (word_idx == words - 1))
          report($sformatf(
                 "job A=%0d block %0d word %0d: %08h last %0d, expected %08h",
                 jobs[word_block/2].a,
                 word_block % 2,
                 word_idx,
                 w.data,
                 w.last,
                 expect_word
                 ));
        word_idx++;
        if (w.last) word_block = -1;
      end
    end
  end

  // ===========================================================================
  // Payload read client
  // ===========================================================================

  typedef struct {
    int     addr;
    int     beats;
    int     tag;
    longint due;
    int     err_beat;
  } read_t;

  read_t reads[$];
  int    read_beat = 0;

  always @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      pay_req_ready <= 1'b0;
      pay_rsp_valid <= 1'b0;
      reads     = {};
      read_beat = 0;
    end else begin
      if (pay_req_valid && pay_req_ready) begin
        read_t r;
        automatic int    job = job_at_payload(int'(pay_req.addr));
        r.addr     = int'(pay_req.addr);
        r.beats    = (int'(pay_req.len) + 15) / 16;
        r.tag      = int'(pay_req.tag);
        r.due      = cycle + ((stall_pct == 0) ? 64'd10 : 64'($urandom_range(24, 4)));
        r.err_beat = -1;
        if (job < 0) begin
          report($sformatf("payload read at %08h of no job", pay_req.addr));
        end else begin
          if (int'(pay_req.len) != (jobs[job].a + 7) / 8)
            report($sformatf("payload read of %0d bytes for A=%0d", pay_req.len, jobs[job].a));
          if (jobs[job].read_err) r.err_beat = $urandom_range(r.beats - 1);
        end
        reads.push_back(r);
      end
      pay_req_ready <= $urandom_range(99) >= stall_pct;

      pay_rsp_valid <= 1'b0;
      if (reads.size() != 0 && cycle >= reads[0].due && $urandom_range(99) >= stall_pct / 2) begin
        shm_dma_rd_rsp_t rsp;
        for (int i = 0; i < 16; i++) begin
          automatic int addr = reads[0].addr + 16 * read_beat + i;
          rsp.data[8*i+:8] = pay_mem.exists(addr) ? pay_mem[addr] : 8'($urandom);
        end
        rsp.tag  = SHM_DMA_TAG_W'(reads[0].tag);
        rsp.last = read_beat == reads[0].beats - 1;
        rsp.err  = read_beat == reads[0].err_beat;
        pay_rsp_valid <= 1'b1;
        pay_rsp       <= rsp;
        if (rsp.last) begin
          void'(reads.pop_front());
          read_beat = 0;
        end else begin
          read_beat++;
        end
      end
    end
  end

  // ===========================================================================
  // Coded-bit write client
  // ===========================================================================

  typedef struct {
    int addr;
    int len;
    int tag;
    int job;
  } write_t;

  typedef struct {
    longint due;
    int     tag;
    bit     err;
  } wresp_t;

  write_t writes         [$];
  wresp_t wresps         [$];
  int     write_beat = 0;

  always @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_req_ready <= 1'b0;
      wr_dat_ready <= 1'b0;
      wr_rsp_valid <= 1'b0;
      writes     = {};
      wresps     = {};
      write_beat = 0;
    end else begin
      if (wr_req_valid && wr_req_ready) begin
        write_t w;
        w.addr = int'(wr_req.addr);
        w.len  = int'(wr_req.len);
        w.tag  = int'(wr_req.tag);
        w.job  = job_at_out(w.addr);
        if (w.len == 0 || w.job < 0 || job_at_out(w.addr + w.len - 1) != w.job)
          report($sformatf("write of %0d bytes at %08h outside a job's output", w.len, w.addr));
        else if (jobs[w.job].read_err) report("write for a job whose payload read failed");
        writes.push_back(w);
      end
      wr_req_ready <= $urandom_range(99) >= stall_pct;

      if (wr_dat_valid && wr_dat_ready) begin
        if (writes.size() == 0) begin
          report("write data before its request");
        end else begin
          automatic int beats = (writes[0].len + 15) / 16;
          for (int i = 0; i < 16; i++) begin
            automatic int offset = 16 * write_beat + i;
            if (offset < writes[0].len) begin
              automatic int addr = writes[0].addr + offset;
              out_mem[addr]   = wr_dat.data[8*i+:8];
              out_count[addr] = out_count.exists(addr) ? out_count[addr] + 1 : 1;
            end
          end
          if (wr_dat.last != (write_beat == beats - 1))
            report($sformatf("write beat %0d of %0d with last %0d", write_beat, beats, wr_dat.last
                   ));
          if (write_beat == beats - 1) begin
            wresp_t r;
            r.due = cycle + ((stall_pct == 0) ? 64'd8 : 64'($urandom_range(20, 2)));
            r.tag = writes[0].tag;
            r.err = 1'b0;
            if (writes[0].job >= 0 && jobs[writes[0].job].write_err && !jobs[writes[0].job].err_sent) begin
              r.err = 1'b1;
              jobs[writes[0].job].err_sent = 1'b1;
            end
            wresps.push_back(r);
            void'(writes.pop_front());
            write_beat = 0;
          end else begin
            write_beat++;
          end
        end
      end
      wr_dat_ready <= $urandom_range(99) >= stall_pct;

      wr_rsp_valid <= 1'b0;
      if (wresps.size() != 0 && cycle >= wresps[0].due) begin
        wr_rsp_valid <= 1'b1;
        wr_rsp.tag   <= SHM_DMA_TAG_W'(wresps[0].tag);
        wr_rsp.err   <= wresps[0].err;
        void'(wresps.pop_front());
      end
    end
  end

  // ===========================================================================
  // Completions
  // ===========================================================================

  task automatic check_output(input int job);
    job_t   j = jobs[job];
    bytes_t expect_bytes;
    int     bad = 0;
    if (j.read_err) begin
      for (int i = 0; i < (j.e + 7) / 8; i++) begin
        if (out_count.exists(j.out_addr + i)) bad++;
      end
      if (bad != 0)
        report($sformatf("job A=%0d E=%0d: %0d bytes written after a read error", j.a, j.e, bad));
      return;
    end
    if (j.write_err) return;
    expect_bytes = expected_bytes(job);
    foreach (expect_bytes[i]) begin
      int addr = j.out_addr + i;
      if (!out_count.exists(addr) || out_mem[addr] != expect_bytes[i]) begin
        bad++;
        if (bad <= 4)
          report($sformatf(
                 "job A=%0d E=%0d byte %0d: %02h written %0d times, expected %02h",
                 j.a,
                 j.e,
                 i,
                 out_mem.exists(
                     addr
                 ) ? out_mem[addr] : 8'h00,
                 out_count.exists(
                     addr
                 ) ? out_count[addr] : 0,
                 expect_bytes[i]
                 ));
      end
    end
    checked_bytes += expect_bytes.size();
  endtask

  always @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      cpl_ready <= 1'b0;
    end else begin
      if (cpl_valid && cpl_ready) begin
        // a completion that meets the abort is dropped by the tracker
        if (aborting) begin
          abort_cpls++;
        end else if (exp_cpl.size() == 0) begin
          report("completion with no job open");
        end else begin
          automatic int job = exp_cpl.pop_front();
          shm_status_e  status;
          status = jobs[job].read_err ? SHM_ST_READ_ERR :
                   jobs[job].write_err ? SHM_ST_WRITE_ERR : SHM_ST_OK;
          jobs[job].done = cycle;
          if (cpl.job != jobs[job].id || cpl.status != status || cpl.count != '0 ||
              cpl.skipped != '0 || cpl.fail_idx != 8'hFF)
            report($sformatf(
                   "completion of job A=%0d E=%0d: status %02h count %0d fail %02h, expected %02h",
                   jobs[job].a,
                   jobs[job].e,
                   cpl.status,
                   cpl.count,
                   cpl.fail_idx,
                   status
                   ));
          check_output(job);
          checked_jobs++;
        end
      end
      cpl_ready <= $urandom_range(99) >= stall_pct;
    end
  end

  // ===========================================================================
  // Ring rules
  // ===========================================================================

  // A request raised in the first abort cycle was decided before the abort.
  logic pay_req_valid_q;
  logic cons_req_valid_q;
  logic wr_req_valid_q;
  logic abort_q;
  logic abort_held;

  assign abort_held = abort[SHM_RING_UCI] && abort_q;

  always @(posedge clk) begin
    pay_req_valid_q  <= pay_req_valid;
    cons_req_valid_q <= cons_req_valid;
    wr_req_valid_q   <= wr_req_valid;
    abort_q          <= abort[SHM_RING_UCI];
    if (rst_ni) begin
      if (enc_busy[SHM_RING_UCI-1:0] != '0 || enc_busy[SHM_RINGS-1:SHM_RING_UCI+1] != '0)
        report($sformatf("busy on rings %b", enc_busy));
      if (abort_held && pay_req_valid && !pay_req_valid_q)
        report("payload read raised during abort");
      if (abort_held && cons_req_valid && !cons_req_valid_q)
        report("construction request raised during abort");
      if (abort_held && wr_req_valid && !wr_req_valid_q) report("write raised during abort");
      if (abort[SHM_RING_UCI] && uci_ready) report("descriptor taken during abort");
      if (!enc_busy[SHM_RING_UCI] && (reads.size() != 0 || writes.size() != 0 || wresps.size() != 0 ||
                                      cons_open.size() != 0))
        report("encoder not busy with a transfer or construction open");
    end
  end

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  function automatic int add_job(input int a, input int e, input bit read_err = 1'b0,
                                 input bit write_err = 1'b0);
    job_t j = ref_job(a, e);
    int   idx = jobs.size();
    j.read_err  = read_err;
    j.write_err = write_err;
    j.pay_addr  = next_pay + $urandom_range(15);
    j.out_addr  = next_out + $urandom_range(15);
    next_pay    = (j.pay_addr + (a + 7) / 8 + 64) & ~15;
    next_out    = (j.out_addr + (e + 7) / 8 + 64) & ~15;
    j.id.ring   = SHM_RING_W'(SHM_RING_UCI);
    j.id.entry  = SHM_RJOB_W'(next_entry);
    next_entry  = (next_entry + 1) % SHM_RING_JOBS;
    for (int i = 0; i < (a + 7) / 8; i++) pay_mem[j.pay_addr+i] = 8'($urandom);
    jobs.push_back(j);
    for (int b = 0; b < j.blocks; b++) begin
      exp_cons.push_back(2 * idx + b);
      exp_hdr.push_back(2 * idx + b);
    end
    exp_cpl.push_back(idx);
    return idx;
  endfunction

  // Driven and sampled at the falling edge, where ready is settled.
  task automatic send(input int job);
    bit taken;
    @(negedge clk);
    uci.job          = jobs[job].id;
    uci.payload_addr = SHM_ADDR_W'(jobs[job].pay_addr);
    uci.a            = SHM_UCI_A_W'(jobs[job].a);
    uci.e            = SHM_E_W'(jobs[job].e);
    uci.out_addr     = SHM_ADDR_W'(jobs[job].out_addr);
    uci_valid        = 1'b1;
    do begin
      taken = uci_ready;
      @(negedge clk);
    end while (!taken);
    jobs[job].start = cycle;
    uci_valid = 1'b0;
    repeat ($urandom_range(stall_pct / 10)) @(negedge clk);
  endtask

  task automatic drain(input string what);
    longint limit = cycle + longint'(JOB_WAIT);
    while ((exp_cpl.size() != 0 || enc_busy[SHM_RING_UCI]) && cycle < limit) @(posedge clk);
    if (exp_cpl.size() != 0) begin
      report($sformatf("%s: %0d jobs not completed", what, exp_cpl.size()));
      exp_cpl = {};
    end
    repeat (4) @(posedge clk);
  endtask

  task automatic run(input int a, input int e, input bit read_err = 1'b0,
                     input bit write_err = 1'b0);
    send(add_job(a, e, read_err, write_err));
  endtask

  // A must have E_r >= K_r + n_PC
  function automatic bit fits(input int a, input int e);
    job_t j = ref_job(a, e);
    return j.e_r >= j.k + j.n_pc && e <= SHM_E_MAX;
  endfunction

  task automatic measure(input int a, input int e);
    int job;
    stall_pct = 0;
    job = add_job(a, e);
    send(job);
    drain("measure");
    $display("  cycles from descriptor to completion, A=%0d E=%0d: %0d", a, e,
             jobs[job].done - jobs[job].start);
  endtask

  // Three jobs, then the abort of ring 2 after delay cycles. The abort is held
  // until the encoder and the construction unit are quiet.
  task automatic abort_after(input int delay, input bit at_write = 1'b0);
    automatic int first = jobs.size();
    run(1706, 8192);
    run(500, 3000);
    run(30, 100);
    if (at_write) begin
      automatic longint limit = cycle + longint'(JOB_WAIT);
      while (writes.size() + wresps.size() == 0 && cycle < limit) @(posedge clk);
    end
    repeat (delay) @(posedge clk);
    aborting = 1'b1;
    abort[SHM_RING_UCI] <= 1'b1;
    $display(
        "  abort %0d cycles after %0s: %0d reads, %0d constructions, %0d writes open, %0d blocks handed",
        delay, at_write ? "the first write" : "the jobs", reads.size(), cons_open.size(),
        writes.size() + wresps.size(), blocks_handed);
    repeat (4) @(posedge clk);
    while (enc_busy[SHM_RING_UCI] || cons_busy[SHM_RING_UCI]) @(posedge clk);
    if (reads.size() != 0 || writes.size() != 0 || wresps.size() != 0)
      report("transfers open after the abort");
    abort[SHM_RING_UCI] <= 1'b0;
    @(posedge clk);
    aborting   = 1'b0;
    exp_cons   = {};
    exp_hdr    = {};
    exp_cpl    = {};
    word_block = -1;
    if (first == jobs.size()) report("abort phase sent no job");
  endtask

  // Decode constructions share the row bus and go first in the construction
  // unit, so some are mixed in.
  bit decode_on = 1'b1;

  task automatic decode_traffic();
    bit taken;
    forever begin
      repeat ($urandom_range(400, 40)) @(negedge clk);
      if (!decode_on) continue;
      dec_req         = '0;
      dec_req.ring    = SHM_RING_W'(SHM_RING_SEARCH);
      dec_req.ilv_en  = 1'b1;
      dec_req.crc_dci = 1'b1;
      dec_req.a       = SHM_A_W'(40);
      dec_req.k       = SHM_ENC_K_W'(64);
      dec_req.e       = SHM_E_W'($urandom_range(400, 64));
      dec_req.n_log   = shm_n_log(dec_req.k, dec_req.e, 4'd9);
      dec_req.rm_mode = shm_rm_mode(dec_req.k, dec_req.e, dec_req.n_log);
      dec_req_valid   = 1'b1;
      do begin
        taken = dec_req_ready;
        @(negedge clk);
      end while (!taken);
      dec_req_valid = 1'b0;
    end
  endtask

  // cycles between completions once a queue of equal jobs runs steadily
  task automatic measure_stream(input int a, input int e, input int count);
    automatic int first;
    stall_pct = 0;
    first     = jobs.size();
    fork
      for (int n = 0; n < count; n++) run(a, e);
    join_none
    wait (jobs.size() == first + count);
    drain("stream");
    $display("  cycles per job back to back, A=%0d E=%0d: %0d", a, e,
             (jobs[first+count-1].done - jobs[first+1].done) / (longint'(count) - 64'sd2));
  endtask

  initial begin
    automatic int sweep_e[6] = '{18, 40, 100, 190, 230, 600};

    rst_ni        = 1'b0;
    uci_valid     = 1'b0;
    uci           = '0;
    abort         = '0;
    dec_req_valid = 1'b0;
    dec_req       = '0;
    repeat (5) @(posedge clk);
    rst_ni = 1'b1;
    repeat (5) @(posedge clk);
    fork
      decode_traffic();
    join_none

    // parity-check sizes over both n_PC^wm values
    $display("phase: A 12 to 25");
    for (int a = 12; a <= 25; a++) begin
      foreach (sweep_e[i]) begin
        if (fits(a, sweep_e[i])) run(a, sweep_e[i]);
      end
    end
    drain("A 12 to 25");

    // segmentation, CRC length and rate-matching edges
    $display("phase: edges");
    run(12, 21);
    run(12, 207);
    run(12, 208);
    run(19, 214);
    run(19, 215);
    run(20, 31);
    run(19, 100);
    run(20, 100);
    run(19, 300);
    run(20, 300);
    run(359, 1087);
    run(359, 1088);
    run(360, 1087);
    run(360, 1088);
    run(361, 1088);
    run(1012, 2000);
    run(1013, 2000);
    run(1013, 1087);
    run(100, 253);
    run(100, 254);
    run(50, 61);
    run(50, 64);
    run(50, 65);
    run(200, 211);
    run(200, 255);
    run(200, 256);
    run(200, 257);
    run(100, 8128);
    run(1706, 8192);
    run(1705, 8191);
    drain("edges");

    // random sizes
    $display("phase: random");
    for (int n = 0; n < 40; n++) begin
      automatic int a = $urandom_range(1706, 12);
      automatic int e = $urandom_range(8192, 1);
      if (n % 3 == 0) a = $urandom_range(140, 12);
      if (fits(a, e)) run(a, e);
    end
    drain("random");

    // bus errors between good jobs
    $display("phase: errors");
    run(40, 200);
    run(40, 200, 1'b1, 1'b0);
    run(1500, 3000, 1'b1, 1'b0);
    run(40, 200);
    run(300, 2000, 1'b0, 1'b1);
    run(1200, 4001, 1'b0, 1'b1);
    run(77, 500);
    drain("errors");

    // abort while a job is fetched, while its blocks drain and while it writes
    $display("phase: abort");
    abort_after(300);
    abort_after(12);
    abort_after(3, 1'b1);
    run(60, 400);
    run(1100, 2500);
    drain("after abort");

    // cycle figures, alone and without stalls
    $display("phase: cycles");
    decode_on = 1'b0;
    repeat (500) @(posedge clk);
    measure(1706, 8192);
    measure(20, 100);
    measure_stream(20, 100, 12);
    measure_stream(200, 1000, 8);
    measure_stream(1706, 8192, 4);

    $display("jobs checked %0d, bytes checked %0d, modes %0d/%0d/%0d, n_PC^wm %0d/%0d",
             checked_jobs, checked_bytes, mode_seen[0], mode_seen[1], mode_seen[2], wm_seen[0],
             wm_seen[1]);
    $display("completions met by the abort %0d, decode rows on the bus %0d", abort_cpls,
             decode_rows);
    if (mode_seen[0] == 0 || mode_seen[1] == 0 || mode_seen[2] == 0 || wm_seen[1] == 0)
      report("a rate-matching mode or n_PC^wm value was not reached");
    if (errors == 0 && checked_jobs > 100) begin
      $display("PASS");
    end else begin
      $display("FAIL %0d mismatches, %0d jobs checked", errors, checked_jobs);
      $fatal(1, "FAIL");
    end
    $finish;
  end

endmodule
