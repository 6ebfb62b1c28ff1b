// =============================================================================
// tb_dma.sv
// Unit testbench of the AXI4 master
// =============================================================================

// Testbench bookkeeping (counts, queues, expected values and model state) is
// updated with blocking assignments in clocked processes.
/* verilator lint_off BLKSEQ */

// Testbench helpers keep values in int and whole-word variables and read
// only the bits that matter.
/* verilator lint_off UNUSEDSIGNAL */

module tb_dma #(
    parameter int BUILD = 0
);

  import shm_pkg::*;
  import tb_dma_pkg::*;

  localparam shm_cfg_t CFG = (BUILD == 0) ? SHM_CFG_LARGE : SHM_CFG_SMALL;
  localparam int unsigned RdClients = SHM_RD_CLIENTS;
  localparam int unsigned WrClients = SHM_WR_CLIENTS;
  localparam longint Watchdog = 400000;

  typedef struct {
    logic [31:0] addr;
    int unsigned len;
    logic [7:0]  tag;
    int unsigned first_bad;
    bit          issued;
  } rd_item_t;

  typedef struct {
    logic [31:0] addr;
    int unsigned len;
    logic [7:0]  tag;
    bit          err;
  } wr_item_t;

  // ===========================================================================
  // Clock, reset and watchdog
  // ===========================================================================

  logic   clk;
  logic   rst_ni;
  longint cycle;
  string  phase;

  initial begin
    clk = 1'b0;
    forever #1ns clk = ~clk;
  end

  initial cycle = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > Watchdog) begin
      $display("FAIL watchdog after %0d cycles in phase %s", cycle, phase);
      $fatal(1, "watchdog");
    end
  end

  // ===========================================================================
  // Device under test
  // ===========================================================================

  shm_axi_req_t          axi_req;
  shm_axi_rsp_t          axi_rsp;

  logic                  rd_req_valid  [RdClients];
  logic                  rd_req_ready  [RdClients];
  shm_dma_rd_req_t       rd_req        [RdClients];
  logic                  rd_rsp_valid  [RdClients];
  shm_dma_rd_rsp_t       rd_rsp        [RdClients];
  logic                  rd_cancel     [RdClients];
  logic            [7:0] rd_cancel_tag [RdClients];
  logic            [7:0] rd_cancel_mask[RdClients];
  logic                  rd_issued     [RdClients];
  logic            [7:0] rd_issued_tag [RdClients];

  logic                  wr_req_valid  [WrClients];
  logic                  wr_req_ready  [WrClients];
  shm_dma_wr_req_t       wr_req        [WrClients];
  logic                  wr_dat_valid  [WrClients];
  logic                  wr_dat_ready  [WrClients];
  shm_dma_wr_dat_t       wr_dat        [WrClients];
  logic                  wr_rsp_valid  [WrClients];
  shm_dma_wr_rsp_t       wr_rsp        [WrClients];

  shm_dma #(
      .CFG      (CFG),
      .axi_req_t(shm_axi_req_t),
      .axi_rsp_t(shm_axi_rsp_t)
  ) u_dma (
      .clk             (clk),
      .rst_ni          (rst_ni),
      .axi_req_o       (axi_req),
      .axi_rsp_i       (axi_rsp),
      .rd_req_valid_i  (rd_req_valid),
      .rd_req_ready_o  (rd_req_ready),
      .rd_req_i        (rd_req),
      .rd_rsp_valid_o  (rd_rsp_valid),
      .rd_rsp_o        (rd_rsp),
      .rd_cancel_i     (rd_cancel),
      .rd_cancel_tag_i (rd_cancel_tag),
      .rd_cancel_mask_i(rd_cancel_mask),
      .rd_issued_o     (rd_issued),
      .rd_issued_tag_o (rd_issued_tag),
      .wr_req_valid_i  (wr_req_valid),
      .wr_req_ready_o  (wr_req_ready),
      .wr_req_i        (wr_req),
      .wr_dat_valid_i  (wr_dat_valid),
      .wr_dat_ready_o  (wr_dat_ready),
      .wr_dat_i        (wr_dat),
      .wr_rsp_valid_o  (wr_rsp_valid),
      .wr_rsp_o        (wr_rsp)
  );

  // ===========================================================================
  // Memory model
  // ===========================================================================

  int unsigned ready_pct;
  int unsigned valid_pct;
  int unsigned latency_max;
  int unsigned gap_pct;
  logic        aw_wait_w;
  int unsigned mem_errors;
  int unsigned reads_open_max;
  int unsigned reads_open;
  int unsigned writes_open;
  int unsigned w_early;

  tb_dma_axi_mem #(
      .READ_BURSTS (CFG.read_bursts),
      .WRITE_BURSTS(8)
  ) u_mem (
      .clk             (clk),
      .rst_ni          (rst_ni),
      .ready_pct_i     (ready_pct),
      .valid_pct_i     (valid_pct),
      .latency_max_i   (latency_max),
      .aw_wait_w_i     (aw_wait_w),
      .axi_req_i       (axi_req),
      .axi_rsp_o       (axi_rsp),
      .errors_o        (mem_errors),
      .reads_open_max_o(reads_open_max),
      .reads_open_o    (reads_open),
      .writes_open_o   (writes_open),
      .w_early_o       (w_early)
  );

  // ===========================================================================
  // Scoreboard state
  // ===========================================================================

  int unsigned            errors;
  rd_item_t               rd_gen       [RdClients] [        $];
  rd_item_t               rd_open      [RdClients] [        $];
  bit                     rd_shown     [RdClients];
  rd_item_t               rd_cur       [RdClients];
  int unsigned            rd_beat      [RdClients];
  int unsigned            rd_done      [RdClients];
  int unsigned            rd_err_beats;

  wr_item_t               wr_gen       [WrClients] [        $];
  wr_item_t               wr_open      [WrClients] [        $];
  bit                     wr_shown     [WrClients];
  wr_item_t               wr_cur       [WrClients];
  shm_dma_wr_dat_t        wr_beats     [WrClients] [        $];
  int unsigned            wr_done      [WrClients];
  int unsigned            wr_err_rsps;

  logic            [31:0] wr_next      [        2] [WrClients];

  task automatic fail(input string msg);
    errors++;
    if (errors < 20) $display("ERROR %0t [%s]: %s", $time, phase, msg);
  endtask

  function automatic bit chance(input int unsigned pct);
    return ($urandom % 100) < pct;
  endfunction

  // ===========================================================================
  // Request generation
  // ===========================================================================

  function automatic int unsigned rand_len();
    int unsigned pick;
    pick = $urandom % 100;
    if (pick < 40) return $urandom_range(64, 1);
    if (pick < 75) return $urandom_range(400, 65);
    if (pick < 95) return $urandom_range(2048, 401);
    return $urandom_range(9000, 2049);
  endfunction

  function automatic void add_read(input int unsigned c, input logic [31:0] addr,
                                   input int unsigned len);
    rd_item_t item;
    item.addr      = addr;
    item.len       = len;
    item.tag       = 8'($urandom);
    item.first_bad = len;
    item.issued    = 1'b0;
    for (int unsigned i = 0; i < len; i++) begin
      if (rd_resp(addr + i) != 2'b00) begin
        item.first_bad = i;
        break;
      end
      // the rest of a clean beat is clean too
      if (((addr + i) & 32'hf) != 32'hf && i + 1 < len) begin
        i = i + (15 - ((addr + i) & 32'hf));
      end
    end
    rd_gen[c].push_back(item);
  endfunction

  function automatic logic [31:0] rand_read_addr(input bit with_errors);
    logic [31:0] base;
    logic [31:0] addr;
    base = (with_errors && chance(50)) ? RD_ERR_BASE : RD_CLEAN_BASE;
    addr = base + ($urandom % (RD_SPAN - 32'h1_0000));
    // one request in four starts just below a 4 KB boundary
    if (chance(25)) addr = {addr[31:12], 12'hfff} - 32'($urandom_range(40, 0));
    return addr;
  endfunction

  function automatic void add_write(input int unsigned c, input bit to_err, input int unsigned len,
                                    input int unsigned skip);
    wr_item_t        item;
    logic     [31:0] addr;
    addr = wr_next[to_err][c] + 32'(skip);
    item.addr = addr;
    item.len = len;
    item.tag = 8'($urandom);
    item.err = 1'b0;
    for (int unsigned i = 0; i < len; i++) begin
      wr_expect[addr+i] = 8'($urandom);
      if (wr_resp(addr + i) != 2'b00) item.err = 1'b1;
    end
    wr_next[to_err][c] = addr + len;
    wr_gen[c].push_back(item);
  endfunction

  function automatic void add_random_write(input int unsigned c, input bit with_errors);
    bit                 to_err;
    int unsigned        skip;
    logic        [31:0] next;
    to_err = with_errors && chance(50);
    skip   = $urandom_range(40, 1);
    next   = wr_next[to_err][c];
    if (chance(25)) skip = 32'h1000 - 32'(next[11:0]) - $urandom_range(40, 0) + 1;
    add_write(c, to_err, rand_len(), skip);
  endfunction

  // packed data beats of one write request, random bytes past its end
  function automatic void queue_beats(input int unsigned c, input wr_item_t item);
    int unsigned beats;
    beats = (item.len + 15) / 16;
    for (int unsigned k = 0; k < beats; k++) begin
      shm_dma_wr_dat_t beat;
      beat.last = (k == beats - 1);
      for (int unsigned b = 0; b < 16; b++) begin
        beat.data[8*b+:8] = (16 * k + b < item.len) ? wr_expect[item.addr+16*k+b] : 8'($urandom);
      end
      wr_beats[c].push_back(beat);
    end
  endfunction

  // ===========================================================================
  // Read clients
  // ===========================================================================

  function automatic string name(input logic [31:0] addr, input int unsigned len);
    return $sformatf("%h+%0d", addr, len);
  endfunction

  // one response beat against the open request at the head of the client
  task automatic check_read_beat(input int c);
    rd_item_t              item;
    shm_dma_rd_rsp_t       rsp;
    int unsigned           k;
    int unsigned           beats;
    bit                    want_err;
    logic            [7:0] want;
    string                 what;

    item     = rd_open[c][0];
    rsp      = rd_rsp[c];
    k        = rd_beat[c];
    beats    = (item.len + 15) / 16;
    want_err = item.first_bad < item.len && 16 * k + 15 >= item.first_bad;

    for (int unsigned b = 0; b < 16 && 16 * k + b < item.len; b++) begin
      want = rd_byte(item.addr + 16 * k + b);
      if (rsp.data[8*b+:8] != want) begin
        what = name(item.addr, item.len);
        fail($sformatf("read %0d %s beat %0d byte %0d is %h", c, what, k, b, rsp.data[8*b+:8]));
        break;
      end
    end
    if (rsp.tag != item.tag) begin
      fail($sformatf("read %0d tag %h, not %h", c, rsp.tag, item.tag));
    end
    if (rsp.last != (k == beats - 1)) begin
      fail($sformatf("read %0d %s last on beat %0d of %0d", c, name(item.addr, item.len), k, beats
           ));
    end
    if (rsp.err != want_err) begin
      what = $sformatf("%s first bad byte %0d", name(item.addr, item.len), item.first_bad);
      fail($sformatf("read %0d %s err %0d on beat %0d", c, what, rsp.err, k));
    end
    if (rsp.err) rd_err_beats++;

    if (k == beats - 1) begin
      void'(rd_open[c].pop_front());
      rd_beat[c] = 0;
      rd_done[c]++;
    end else begin
      rd_beat[c] = k + 1;
    end
  endtask

  task automatic check_write_rsp(input int c);
    wr_item_t        item;
    logic     [31:0] addr;
    string           what;

    item = wr_open[c].pop_front();
    if (wr_rsp[c].tag != item.tag) begin
      fail($sformatf("write %0d tag %h, not %h", c, wr_rsp[c].tag, item.tag));
    end
    if (wr_rsp[c].err != item.err) begin
      what = name(item.addr, item.len);
      fail($sformatf("write %0d %s err %0d, not %0d", c, what, wr_rsp[c].err, item.err));
    end
    if (wr_rsp[c].err) wr_err_rsps++;

    // a failed request may leave some of its pages unwritten
    if (!item.err) begin
      for (int unsigned i = 0; i < item.len; i++) begin
        addr = item.addr + i;
        if (!wr_mem.exists(addr) || wr_mem[addr] != wr_expect[addr]) begin
          fail($sformatf("write %0d %s byte %0d not written", c, name(item.addr, item.len), i));
          break;
        end
      end
    end
    wr_done[c]++;
  endtask

  // ===========================================================================
  // Read clients
  // ===========================================================================

  // A cancel drops every matching request whose first burst has not been
  // issued, the one taken in the cancel cycle included. Those get no data.
  int unsigned       cancel_pct;
  logic        [7:0] cancel_masks  [] = '{8'h00, 8'h01, 8'h03, 8'h06, 8'hFF};
  int unsigned       cancel_taken;
  int unsigned       cancel_queued;
  int unsigned       direct_issues;
  bit                direct_due;
  logic              ar_valid_prev;

  function automatic bit cancel_hit(input int c, input logic [7:0] tag);
    return rd_cancel[c] && ((tag ^ rd_cancel_tag[c]) & rd_cancel_mask[c]) == 8'h00;
  endfunction

  // A forced cancel matches one tag exactly, as an abort of one job does.
  bit                cancel_force    [RdClients];
  logic        [7:0] cancel_force_tag[RdClients];

  // ===========================================================================
  // Read bursts
  // ===========================================================================

  // The bursts of a request, from the burst rule, are queued when its first
  // burst issues and compared with AR in order, per client.
  typedef struct {
    logic [31:0] addr;
    int unsigned len;
  } burst_t;

  burst_t      ar_expect    [RdClients][$];
  int unsigned ar_lens      [RdClients][$];
  int unsigned ar_checked;
  int unsigned long_open;
  int unsigned long_open_max;

  function automatic void expect_bursts(input int unsigned c, input rd_item_t item);
    logic [31:0] beat;
    logic [31:0] last;
    logic [31:0] stop;
    logic [31:0] block;
    block = (c == SHM_RD_LLR) ? 32'd1024 : 32'd256;
    beat  = item.addr & ~32'hf;
    last  = (item.addr + item.len - 1) & ~32'hf;
    forever begin
      stop = (beat | (block - 1)) & ~32'hf;
      if (last < stop) stop = last;
      ar_expect[c].push_back('{addr: beat, len: (stop - beat) / 16});
      if (stop == last) break;
      beat = stop + 16;
    end
  endfunction

  task automatic check_ar();
    int     unsigned c;
    burst_t          want;
    if (!(axi_req.ar_valid && axi_rsp.ar_ready)) return;
    c = int'(axi_req.ar.id);
    ar_lens[c].push_back(int'(axi_req.ar.len));
    if (axi_req.ar.len == 8'd63) long_open++;
    if (long_open > long_open_max) long_open_max = long_open;
    if (ar_expect[c].size() == 0) begin
      fail($sformatf("AR id %0d at %h with no burst expected", c, axi_req.ar.addr));
      return;
    end
    want = ar_expect[c].pop_front();
    ar_checked++;
    if (axi_req.ar.addr != want.addr || int'(axi_req.ar.len) != want.len) begin
      fail($sformatf("AR id %0d at %h len %0d, expected %h len %0d", c, axi_req.ar.addr,
                     axi_req.ar.len, want.addr, want.len));
    end
  endtask

  task automatic check_r_last();
    int unsigned c;
    if (!(axi_rsp.r_valid && axi_req.r_ready && axi_rsp.r.last)) return;
    c = int'(axi_rsp.r.id);
    if (ar_lens[c].size() == 0) return;
    if (ar_lens[c].pop_front() == 63) long_open--;
  endtask

  always @(posedge clk) begin
    if (!rst_ni) begin
      long_open = 0;
    end else begin
      check_ar();
      check_r_last();
    end

    for (int c = 0; c < RdClients; c++) begin
      shm_dma_rd_req_t req;

      if (!rst_ni) begin
        if (rd_req_ready[c] || rd_rsp_valid[c] || rd_issued[c]) begin
          fail($sformatf("read client %0d active in reset", c));
        end
        rd_open[c].delete();
        rd_beat[c] = 0;
        ar_expect[c].delete();
        ar_lens[c].delete();
      end else begin
        // the first burst of the oldest request not yet issued
        if (rd_issued[c]) begin
          int k;
          k = -1;
          for (int i = 0; i < rd_open[c].size() && k < 0; i++) begin
            if (!rd_open[c][i].issued) k = i;
          end
          if (k < 0) begin
            fail($sformatf("read %0d issue with nothing waiting", c));
          end else begin
            if (rd_issued_tag[c] != rd_open[c][k].tag) begin
              fail($sformatf(
                   "read %0d issue of tag %h, not %h", c, rd_issued_tag[c], rd_open[c][k].tag));
            end
            if (cancel_hit(c, rd_issued_tag[c])) begin
              fail($sformatf("read %0d issue of tag %h in its cancel cycle", c, rd_issued_tag[c]));
            end
            rd_open[c][k].issued = 1'b1;
            expect_bursts(c, rd_open[c][k]);
          end
        end
        if (rd_cancel[c]) begin
          for (int i = rd_open[c].size() - 1; i >= 0; i--) begin
            if (!rd_open[c][i].issued && cancel_hit(c, rd_open[c][i].tag)) begin
              rd_open[c].delete(i);
              cancel_queued++;
            end
          end
        end
        if (rd_req_valid[c] && rd_req_ready[c]) begin
          if (cancel_hit(c, rd_cur[c].tag)) cancel_taken++;
          else rd_open[c].push_back(rd_cur[c]);
          rd_shown[c] = 1'b0;
        end
        if (rd_rsp_valid[c]) begin
          if (rd_open[c].size() == 0) fail($sformatf("read %0d response with nothing open", c));
          else if (!rd_open[c][0].issued) fail($sformatf("read %0d response before its issue", c));
          else check_read_beat(c);
        end
      end

      // requests are shown in reset too, and must not be taken
      if (!rd_shown[c] && rd_gen[c].size() != 0 && chance(gap_pct)) begin
        rd_cur[c]   = rd_gen[c].pop_front();
        rd_shown[c] = 1'b1;
      end
      req.addr = rd_cur[c].addr;
      req.len  = 16'(rd_cur[c].len);
      req.tag  = rd_cur[c].tag;
      rd_req_valid[c]   <= rd_shown[c];
      rd_req[c]         <= rd_shown[c] ? req : '0;
      rd_cancel[c]      <= rst_ni && (cancel_force[c] || chance(cancel_pct));
      rd_cancel_tag[c]  <= cancel_force[c] ? cancel_force_tag[c] : 8'($urandom);
      rd_cancel_mask[c] <= cancel_force[c] ? 8'hFF
          : cancel_masks[$urandom_range(cancel_masks.size()-1)];
    end

    // ARVALID of the descriptor client rises in the cycle after its issue
    if (rst_ni && direct_due) begin
      if (!axi_req.ar_valid || axi_req.ar.id != 4'(SHM_RD_DESC) || ar_valid_prev) begin
        fail("descriptor read not on AR in the cycle after its issue");
      end
    end
    direct_due = rst_ni && rd_issued[SHM_RD_DESC];
    if (direct_due) direct_issues++;
    ar_valid_prev = rst_ni && axi_req.ar_valid;
  end

  // ===========================================================================
  // Starvation
  // ===========================================================================

  // A client with work must see one of its own transfers at least this often,
  // however long the requests of the others are.
  localparam int unsigned StallLimit = 1500;

  int unsigned rd_stall[RdClients];
  int unsigned wr_stall[WrClients];

  always @(posedge clk) begin
    for (int c = 0; c < RdClients; c++) begin
      bit busy;
      bit moved;
      busy  = rd_shown[c] || rd_open[c].size() != 0;
      moved = rd_req_valid[c] && rd_req_ready[c] || rd_rsp_valid[c];
      rd_stall[c] <= (rst_ni && busy && !moved) ? rd_stall[c] + 1 : 0;
      if (rd_stall[c] == StallLimit) fail($sformatf("read client %0d starved", c));
    end
    for (int c = 0; c < WrClients; c++) begin
      bit busy;
      bit moved;
      busy = wr_shown[c] || wr_open[c].size() != 0 || wr_beats[c].size() != 0;
      moved = wr_req_valid[c] && wr_req_ready[c] || wr_dat_valid[c] && wr_dat_ready[c]
          || wr_rsp_valid[c];
      wr_stall[c] <= (rst_ni && busy && !moved) ? wr_stall[c] + 1 : 0;
      if (wr_stall[c] == StallLimit) fail($sformatf("write client %0d starved", c));
    end
  end

  // ===========================================================================
  // Write clients
  // ===========================================================================

  always @(posedge clk) begin
    for (int c = 0; c < WrClients; c++) begin
      shm_dma_wr_req_t req;
      bit              offer;

      if (!rst_ni) begin
        if (wr_req_ready[c] || wr_dat_ready[c] || wr_rsp_valid[c]) begin
          fail($sformatf("write client %0d active in reset", c));
        end
        wr_open[c].delete();
        wr_beats[c].delete();
        if (wr_shown[c]) queue_beats(c, wr_cur[c]);
      end else begin
        if (wr_req_valid[c] && wr_req_ready[c]) begin
          wr_open[c].push_back(wr_cur[c]);
          wr_shown[c] = 1'b0;
        end
        if (wr_dat_valid[c] && wr_dat_ready[c]) begin
          void'(wr_beats[c].pop_front());
        end
        if (wr_rsp_valid[c]) begin
          if (wr_open[c].size() == 0) fail($sformatf("write %0d response with nothing open", c));
          else check_write_rsp(c);
        end
      end

      if (!wr_shown[c] && wr_gen[c].size() != 0 && chance(gap_pct)) begin
        wr_cur[c]   = wr_gen[c].pop_front();
        wr_shown[c] = 1'b1;
        queue_beats(c, wr_cur[c]);
      end
      req.addr = wr_cur[c].addr;
      req.len  = 16'(wr_cur[c].len);
      req.tag  = wr_cur[c].tag;
      wr_req_valid[c] <= wr_shown[c];
      wr_req[c]       <= wr_shown[c] ? req : '0;

      // data may be offered before its request is taken
      offer = wr_dat_valid[c] && !wr_dat_ready[c] || chance(gap_pct);
      wr_dat_valid[c] <= wr_beats[c].size() != 0 && offer;
      wr_dat[c]       <= (wr_beats[c].size() != 0) ? wr_beats[c][0] : '0;
    end
  end

  // ===========================================================================
  // Sequence
  // ===========================================================================

  function automatic bit idle();
    for (int c = 0; c < RdClients; c++) begin
      if (rd_gen[c].size() != 0 || rd_open[c].size() != 0 || rd_shown[c]) return 1'b0;
    end
    for (int c = 0; c < WrClients; c++) begin
      if (wr_gen[c].size() != 0 || wr_open[c].size() != 0 || wr_shown[c]) return 1'b0;
      if (wr_beats[c].size() != 0) return 1'b0;
    end
    return 1'b1;
  endfunction

  task automatic drain();
    while (!idle()) @(posedge clk);
    repeat (20) @(posedge clk);
    if (reads_open != 0 || writes_open != 0) begin
      fail($sformatf("%0d reads and %0d writes left open", reads_open, writes_open));
    end
  endtask

  task automatic random_traffic(input int unsigned reads, input int unsigned writes,
                                input bit with_errors);
    for (int unsigned n = 0; n < reads; n++) begin
      for (int c = 0; c < RdClients; c++) add_read(c, rand_read_addr(with_errors), rand_len());
    end
    for (int unsigned n = 0; n < writes; n++) begin
      for (int c = 0; c < WrClients; c++) add_random_write(c, with_errors);
    end
  endtask

  task automatic directed_traffic();
    int unsigned lens[] = '{1, 2, 15, 16, 17, 31, 32, 33, 255, 256, 257, 4096};
    int unsigned offsets[] = '{0, 1, 7, 15};
    logic [31:0] page;
    page = RD_CLEAN_BASE;
    foreach (offsets[o]) begin
      foreach (lens[l]) begin
        int c;
        c    = (o * 12 + l) % RdClients;
        page = page + 32'h2000;
        add_read(c, page + offsets[o], lens[l]);
        add_write(c, 1'b0, lens[l], 32'h2000 - 32'(wr_next[0][c][11:0]) + offsets[o]);
      end
    end
    // crossings and the longest request
    add_read(0, RD_CLEAN_BASE + 32'h8_0ffb, 10);
    add_read(1, RD_CLEAN_BASE + 32'h9_0ff0, 4112);
    add_read(2, RD_CLEAN_BASE + 32'ha_0001, 65535);
    add_read(3, RD_CLEAN_BASE + 32'hb_0000, 65535);
    add_write(0, 1'b0, 10, 32'h1000 - 32'(wr_next[0][0][11:0]) - 5);
    add_write(3, 1'b0, 4112, 32'h1000 - 32'(wr_next[0][3][11:0]) - 16);
    add_write(1, 1'b0, 65535, 32'h1000 - 32'(wr_next[0][1][11:0]) + 3);
  endtask

  // Every byte offset of the first and of the last beat, on the LLR client
  // and on a client of 16-beat bursts, with the requests placed across 1 KB
  // and 4 KB boundaries.
  task automatic burst_shapes();
    int unsigned clients[] = '{SHM_RD_LLR, SHM_RD_CAND};
    logic [31:0] base;
    logic [31:0] addr;
    logic [31:0] last;
    base = RD_CLEAN_BASE + 32'h20_0000;
    foreach (clients[i]) begin
      for (int unsigned first = 0; first < 16; first++) begin
        for (int unsigned final_byte = 0; final_byte < 16; final_byte++) begin
          base = base + 32'h2000;
          if (chance(50)) addr = base + 32'h400 - 16 * $urandom_range(5, 0) + first;
          else addr = base + 32'h1000 - 16 * $urandom_range(70, 1) + first;
          last = (addr & ~32'hf) + 16 * $urandom_range(140, (final_byte < first) ? 1 : 0)
              + final_byte;
          add_read(clients[i], addr, last - addr + 1);
        end
      end
    end
  endtask

  // the beat of a 1 KB block in the error window that alone answers with an error
  function automatic logic [31:0] lone_error_block(output int unsigned bad_beat);
    for (logic [31:0] block = RD_ERR_BASE; block < RD_ERR_BASE + RD_SPAN; block += 32'h400) begin
      int unsigned bad;
      bad = 0;
      for (int unsigned k = 0; k < 64; k++) begin
        if (rd_resp(block + 16 * k) != 2'b00) begin
          bad++;
          bad_beat = k;
        end
      end
      if (bad == 1 && bad_beat >= 16 && bad_beat < 48) return block;
    end
    return '0;
  endfunction

  task automatic settings(input int unsigned ready, input int unsigned valid,
                          input int unsigned latency, input int unsigned gap);
    ready_pct   = ready;
    valid_pct   = valid;
    latency_max = latency;
    gap_pct     = gap;
  endtask

  initial begin
    errors       = 0;
    rd_err_beats = 0;
    wr_err_rsps  = 0;
    // a client keeps its cancel low in reset, from the start
    for (int c = 0; c < RdClients; c++) begin
      rd_shown[c]  = 1'b0;
      rd_done[c]   = 0;
      rd_beat[c]   = 0;
      rd_cancel[c] = 1'b0;
      cancel_force[c] = 1'b0;
    end
    ar_checked    = 0;
    long_open     = 0;
    long_open_max = 0;
    for (int c = 0; c < WrClients; c++) begin
      wr_shown[c]   = 1'b0;
      wr_done[c]    = 0;
      wr_next[0][c] = WR_CLEAN_BASE + WR_SPAN * c;
      wr_next[1][c] = WR_ERR_BASE + WR_SPAN * c;
    end
    settings(70, 80, 30, 60);
    aw_wait_w     = 1'b0;
    cancel_pct    = 0;
    cancel_taken  = 0;
    cancel_queued = 0;
    direct_issues = 0;
    direct_due    = 1'b0;
    // a falling edge at the start so the asynchronous reset path is used
    phase         = "reset";
    rst_ni        = 1'b1;
    #0.25ns rst_ni = 1'b0;
    repeat (6) @(posedge clk);
    @(negedge clk);
    rst_ni = 1'b1;

    phase  = "directed";
    directed_traffic();
    drain();

    // one long LLR read and one long write at full bus rate
    phase = "throughput";
    settings(100, 100, 1, 100);
    begin
      longint start;
      longint elapsed;
      start = cycle;
      add_read(SHM_RD_LLR, RD_CLEAN_BASE + 32'h40_0000, 8192);
      add_write(SHM_WR_HIT, 1'b0, 4096, 32'h1000 - 32'(wr_next[0][SHM_WR_HIT][11:0]));
      drain();
      elapsed = cycle - start - 20;
      $display("512 read beats and 256 write beats in %0d cycles", elapsed);
      if (elapsed > 512 + 40) fail($sformatf("long transfers took %0d cycles", elapsed));
    end

    phase = "burst shapes";
    settings(90, 90, 20, 100);
    burst_shapes();
    drain();

    // Eight 64-beat LLR bursts are in flight at a read latency of up to 150,
    // and the other read clients wait for slots behind them.
    phase = "long bursts";
    settings(100, 100, 150, 100);
    begin
      longint start;
      longint elapsed;
      start = cycle;
      long_open_max = 0;
      for (int n = 0; n < 4; n++) add_read(SHM_RD_LLR, RD_CLEAN_BASE + 32'h50_0000 + 32'h4000 * n, 8192);
      add_read(SHM_RD_DESC, RD_CLEAN_BASE + 32'h58_0000, 64);
      add_read(SHM_RD_CAND, RD_CLEAN_BASE + 32'h58_1000, 1024);
      add_read(SHM_RD_PAYLOAD, RD_CLEAN_BASE + 32'h58_2003, 300);
      drain();
      elapsed = cycle - start - 20;
      $display("2048 LLR read beats at a latency of up to 150 in %0d cycles", elapsed);
      if (long_open_max != CFG.read_bursts) begin
        fail($sformatf("at most %0d long bursts were open, never %0d", long_open_max,
                       CFG.read_bursts));
      end
    end

    // The request fails from its bad beat on, and the rest of the burst and
    // the later bursts are still read and delivered.
    phase = "error in a long burst";
    settings(80, 80, 60, 100);
    begin
      logic        [31:0] block;
      int unsigned        bad_beat;
      int unsigned        err_before;
      block = lone_error_block(bad_beat);
      if (block == '0) begin
        fail("no 1 KB block with one error beat in the window");
      end else begin
        err_before = rd_err_beats;
        add_read(SHM_RD_LLR, block + 32'd5, 2 * 1024 - 20);
        drain();
        if (rd_err_beats - err_before != 128 - bad_beat) begin
          fail($sformatf("%0d error beats after beat %0d of the block, not %0d",
                         rd_err_beats - err_before, bad_beat, 128 - bad_beat));
        end
      end
    end

    // A cancel of a job whose first 64-beat burst has issued leaves that
    // request whole and drops the job's request that waits behind it.
    phase = "cancel after a long burst";
    settings(100, 100, 150, 100);
    begin
      int unsigned done_before;
      int unsigned dropped_before;
      done_before    = rd_done[SHM_RD_LLR];
      dropped_before = cancel_taken + cancel_queued;
      add_read(SHM_RD_LLR, RD_CLEAN_BASE + 32'h60_0007, 4096);
      rd_gen[SHM_RD_LLR][$].tag = 8'h5A;
      add_read(SHM_RD_LLR, RD_CLEAN_BASE + 32'h61_0000, 2048);
      rd_gen[SHM_RD_LLR][$].tag = 8'h5A;
      while (!(rd_issued[SHM_RD_LLR] && rd_issued_tag[SHM_RD_LLR] == 8'h5A)) @(posedge clk);
      @(negedge clk);
      cancel_force_tag[SHM_RD_LLR] = 8'h5A;
      cancel_force[SHM_RD_LLR]     = 1'b1;
      repeat (3) @(posedge clk);
      @(negedge clk);
      cancel_force[SHM_RD_LLR] = 1'b0;
      drain();
      if (rd_done[SHM_RD_LLR] - done_before != 1 || cancel_taken + cancel_queued - dropped_before != 1) begin
        fail($sformatf("%0d requests completed and %0d dropped, not 1 and 1",
                       rd_done[SHM_RD_LLR] - done_before, cancel_taken + cancel_queued - dropped_before));
      end
    end

    // the memory takes an AW only when W data waits for it
    phase = "random clean";
    settings(60, 70, 40, 50);
    aw_wait_w = 1'b1;
    random_traffic(60, 40, 1'b0);
    drain();

    aw_wait_w = 1'b0;
    phase = "full rate";
    settings(100, 100, 60, 100);
    random_traffic(40, 30, 1'b0);
    drain();

    phase = "random errors";
    settings(50, 60, 50, 40);
    random_traffic(60, 40, 1'b1);
    drain();

    // Cancels on every read client. Descriptor reads are 64-byte aligned, as
    // the registers issue them, and the others keep their random shapes.
    phase = "cancel";
    settings(60, 70, 40, 60);
    cancel_pct = 4;
    for (int n = 0; n < 80; n++) begin
      add_read(SHM_RD_DESC, RD_CLEAN_BASE + 32'h40 * $urandom_range(4095), 64);
    end
    random_traffic(30, 10, 1'b1);
    drain();
    cancel_pct = 0;
    if (cancel_taken == 0 || cancel_queued == 0) begin
      fail($sformatf(
           "cancels dropped %0d requests on the port and %0d inside", cancel_taken, cancel_queued));
    end

    phase = "reset in traffic";
    settings(60, 70, 40, 70);
    random_traffic(20, 20, 1'b1);
    repeat ($urandom_range(1500, 300)) @(posedge clk);
    @(negedge clk);
    rst_ni = 1'b0;
    for (int c = 0; c < RdClients; c++) rd_gen[c].delete();
    for (int c = 0; c < WrClients; c++) wr_gen[c].delete();
    // one request per client waits through the reset and goes in the first cycle after it
    for (int c = 0; c < RdClients; c++) add_read(c, rand_read_addr(1'b0), rand_len());
    for (int c = 0; c < WrClients; c++) add_random_write(c, 1'b0);
    settings(60, 70, 40, 100);
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_ni = 1'b1;
    phase  = "after reset";
    settings(60, 70, 40, 50);
    random_traffic(20, 20, 1'b0);
    drain();

    // ===========================================================================
    // Result
    // ===========================================================================

    if (reads_open_max != CFG.read_bursts) begin
      fail($sformatf("at most %0d reads were open, never %0d", reads_open_max, CFG.read_bursts));
    end
    if (rd_err_beats == 0) fail("no read error was seen");
    if (wr_err_rsps == 0) fail("no write error was seen");
    if (w_early == 0) fail("no W beat led its AW");
    for (int c = 0; c < RdClients; c++) begin
      $display("read client %0d: %0d requests", c, rd_done[c]);
    end
    for (int c = 0; c < WrClients; c++) begin
      $display("write client %0d: %0d requests", c, wr_done[c]);
    end
    $display("error beats %0d, error writes %0d, early W beats %0d, %0d cycles", rd_err_beats,
             wr_err_rsps, w_early, cycle);
    $display("cancelled %0d requests on the port and %0d inside, %0d descriptor issues",
             cancel_taken, cancel_queued, direct_issues);
    $display("%0d AR bursts checked against the burst rule", ar_checked);
    if (ar_checked == 0) fail("no AR burst was checked");
    if (errors + mem_errors != 0) begin
      $display("FAIL %0d testbench and %0d memory model errors", errors, mem_errors);
      $fatal(1, "tb_dma failed");
    end
    $display("PASS");
    $finish;
  end

endmodule
