// =============================================================================
// tb_types.sv
// shm_top with extended, reordered bus types
// =============================================================================

// Memory model bookkeeping (queues, counts) is updated with blocking
// assignments in its clocked process.
/* verilator lint_off BLKSEQ */

module tb_types
  import shm_pkg::*;
#(
    parameter int BUILD = 0
);

  localparam shm_cfg_t    CFG      = (BUILD == 0) ? SHM_CFG_LARGE : SHM_CFG_SMALL;
  localparam int unsigned Watchdog = 20_000;

  // ===========================================================================
  // Bus types
  // ===========================================================================

  // AXI4 master, fields in reverse order, with region and user
  typedef struct packed {
    logic [5:0]              user;
    logic [3:0]              qos;
    logic [3:0]              region;
    logic [2:0]              prot;
    logic [3:0]              cache;
    logic                    lock;
    logic [1:0]              burst;
    logic [2:0]              size;
    logic [7:0]              len;
    logic [SHM_ADDR_W-1:0]   addr;
    logic [SHM_AXI_ID_W-1:0] id;
  } tb_aw_t;

  // AR differs from AW in its user width and field order
  typedef struct packed {
    logic [SHM_AXI_ID_W-1:0] id;
    logic [9:0]              user;
    logic [SHM_ADDR_W-1:0]   addr;
    logic [3:0]              region;
    logic [7:0]              len;
    logic [2:0]              size;
    logic [1:0]              burst;
    logic                    lock;
    logic [3:0]              cache;
    logic [2:0]              prot;
    logic [3:0]              qos;
  } tb_ar_t;

  typedef struct packed {
    logic                      last;
    logic [7:0]                user;
    logic [SHM_AXI_STRB_W-1:0] strb;
    logic [SHM_AXI_DATA_W-1:0] data;
  } tb_w_t;

  typedef struct packed {
    logic [1:0]              resp;
    logic [4:0]              user;
    logic [SHM_AXI_ID_W-1:0] id;
  } tb_b_t;

  typedef struct packed {
    logic                      last;
    logic [SHM_AXI_ID_W-1:0]   id;
    logic [6:0]                user;
    logic [1:0]                resp;
    logic [SHM_AXI_DATA_W-1:0] data;
  } tb_r_t;

  typedef struct packed {
    logic   r_ready;
    tb_ar_t ar;
    logic   ar_valid;
    logic   b_ready;
    logic   w_valid;
    tb_w_t  w;
    tb_aw_t aw;
    logic   aw_valid;
  } tb_axi_req_t;

  typedef struct packed {
    logic  r_valid;
    tb_r_t r;
    logic  ar_ready;
    tb_b_t b;
    logic  b_valid;
    logic  w_ready;
    logic  aw_ready;
  } tb_axi_rsp_t;

  // AXI4-Lite slave, with user fields
  typedef struct packed {
    logic [2:0]                 prot;
    logic [3:0]                 user;
    logic [SHM_LITE_ADDR_W-1:0] addr;
  } tb_lite_aw_t;

  typedef struct packed {
    logic [SHM_LITE_ADDR_W-1:0] addr;
    logic [1:0]                 user;
    logic [2:0]                 prot;
  } tb_lite_ar_t;

  typedef struct packed {
    logic [3:0]                   user;
    logic [SHM_LITE_DATA_W/8-1:0] strb;
    logic [SHM_LITE_DATA_W-1:0]   data;
  } tb_lite_w_t;

  typedef struct packed {
    logic [1:0]                 user;
    logic [1:0]                 resp;
    logic [SHM_LITE_DATA_W-1:0] data;
  } tb_lite_r_t;

  typedef struct packed {
    logic        r_ready;
    logic        ar_valid;
    tb_lite_ar_t ar;
    logic        b_ready;
    logic        w_valid;
    tb_lite_w_t  w;
    logic        aw_valid;
    tb_lite_aw_t aw;
  } tb_lite_req_t;

  typedef struct packed {
    logic       r_valid;
    tb_lite_r_t r;
    logic       ar_ready;
    logic [2:0] b_user;
    logic       b_valid;
    logic [1:0] b_resp;
    logic       w_ready;
    logic       aw_ready;
  } tb_lite_rsp_t;

  // ===========================================================================
  // Register map and memory layout
  // ===========================================================================

  localparam logic [31:0] ID         = 32'h000;
  localparam logic [31:0] BUILD_REG  = 32'h004;
  localparam logic [31:0] CTRL       = 32'h008;
  localparam logic [31:0] STATUS     = 32'h00C;
  localparam logic [31:0] IRQ_STATUS = 32'h010;
  localparam logic [31:0] IRQ_ENABLE = 32'h014;
  localparam logic [31:0] ERR_STATUS = 32'h020;
  localparam logic [31:0] VERSION    = 32'h028;
  localparam logic [31:0] RING_BASE  = 32'h160;
  localparam logic [31:0] RING_SIZE  = 32'h164;
  localparam logic [31:0] RING_PROD  = 32'h168;
  localparam logic [31:0] RING_CONS  = 32'h16C;
  localparam logic [31:0] RING_CTRL  = 32'h170;
  localparam logic [31:0] CPL_BASE   = 32'h200;
  localparam logic [31:0] CPL_SIZE   = 32'h204;
  localparam logic [31:0] CPL_PROD   = 32'h208;
  localparam logic [31:0] CPL_CTRL   = 32'h210;

  localparam int unsigned DescBase = 32'h0000_1000;
  localparam int unsigned CplBase  = 32'h0000_2000;
  localparam int unsigned CplLog   = 2;
  localparam int          Jobs     = 3;

  // ===========================================================================
  // Clock, reset, DUT
  // ===========================================================================

  logic         clk;
  logic         rst_ni;
  int unsigned  cyc;
  tb_axi_req_t  axi_req;
  tb_axi_rsp_t  axi_rsp;
  tb_lite_req_t lite_req;
  tb_lite_rsp_t lite_rsp;
  logic         irq;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) cyc <= cyc + 1;

  shm_top #(
      .CFG       (CFG),
      .axi_req_t (tb_axi_req_t),
      .axi_rsp_t (tb_axi_rsp_t),
      .lite_req_t(tb_lite_req_t),
      .lite_rsp_t(tb_lite_rsp_t)
  ) u_dut (
      .clk       (clk),
      .rst_ni    (rst_ni),
      .axi_req_o (axi_req),
      .axi_rsp_i (axi_rsp),
      .lite_req_i(lite_req),
      .lite_rsp_o(lite_rsp),
      .irq_o     (irq)
  );

  // ===========================================================================
  // Errors and watchdog
  // ===========================================================================

  int errors;

  function automatic void fail(string msg);
    errors++;
    $display("[%0d] ERROR: %s", cyc, msg);
  endfunction

  function automatic void check_eq(string what, logic [31:0] seen, logic [31:0] expected);
    if (seen !== expected) fail($sformatf("%s: seen 0x%08h, expected 0x%08h", what, seen, expected));
  endfunction

  function automatic bit percent(int unsigned pct);
    return $urandom_range(99) < pct;
  endfunction

  initial begin
    wait (cyc == Watchdog);
    $display("FAIL watchdog expired after %0d cycles", Watchdog);
    $fatal(1, "watchdog");
  end

  // ===========================================================================
  // AXI4 slave memory
  // ===========================================================================

  typedef struct {
    logic [SHM_AXI_ID_W-1:0] id;
    logic [SHM_ADDR_W-1:0]   addr;
    int                      beats;
  } burst_t;

  logic        [7:0]              mem      [int unsigned];
  burst_t                         rd_q     [$];
  burst_t                         wr_q     [$];
  logic        [SHM_AXI_ID_W-1:0] b_q      [$];
  burst_t                         aw_log   [$];
  burst_t                         ar_log   [$];
  int                             rd_beat;
  int                             wr_beat;
  int unsigned                    w_beats;

  function automatic void mem_wr32(int unsigned addr, logic [31:0] data);
    for (int b = 0; b < 4; b++) mem[addr+b] = data[8*b+:8];
  endfunction

  function automatic logic [31:0] mem_rd32(int unsigned addr);
    logic [31:0] data;
    for (int b = 0; b < 4; b++) data[8*b+:8] = mem.exists(addr + b) ? mem[addr+b] : 8'h00;
    return data;
  endfunction

  function automatic logic [127:0] mem_rd128(int unsigned addr);
    logic [127:0] data;
    for (int w = 0; w < 4; w++) data[32*w+:32] = mem_rd32(addr + 4 * w);
    return data;
  endfunction

  function automatic int unsigned beat_addr(burst_t burst, int beat);
    return (burst.addr & ~32'hF) + 16 * beat;
  endfunction

  // R and B stay stable while valid, so their user fields change only on a new beat.
  always @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      axi_rsp <= '0;
      rd_q.delete();
      wr_q.delete();
      b_q.delete();
      rd_beat = 0;
      wr_beat = 0;
    end else begin
      // handshakes of the cycle that ends
      if (axi_req.ar_valid && axi_rsp.ar_ready) begin
        rd_q.push_back('{axi_req.ar.id, axi_req.ar.addr, int'(axi_req.ar.len) + 1});
        ar_log.push_back(rd_q[$]);
      end
      if (axi_req.aw_valid && axi_rsp.aw_ready) begin
        wr_q.push_back('{axi_req.aw.id, axi_req.aw.addr, int'(axi_req.aw.len) + 1});
        aw_log.push_back(wr_q[$]);
      end
      if (axi_req.w_valid && axi_rsp.w_ready) begin
        for (int b = 0; b < 16; b++) begin
          if (axi_req.w.strb[b]) mem[beat_addr(wr_q[0], wr_beat)+b] = axi_req.w.data[8*b+:8];
        end
        if (axi_req.w.last != (wr_beat == wr_q[0].beats - 1)) fail("WLAST on the wrong beat");
        w_beats++;
        if (wr_beat == wr_q[0].beats - 1) begin
          b_q.push_back(wr_q[0].id);
          void'(wr_q.pop_front());
          wr_beat = 0;
        end else begin
          wr_beat++;
        end
      end
      if (axi_rsp.b_valid && axi_req.b_ready) void'(b_q.pop_front());
      if (axi_rsp.r_valid && axi_req.r_ready) begin
        if (rd_beat == rd_q[0].beats - 1) begin
          void'(rd_q.pop_front());
          rd_beat = 0;
        end else begin
          rd_beat++;
        end
      end

      // outputs of the next cycle
      axi_rsp.aw_ready <= percent(70);
      axi_rsp.ar_ready <= percent(70);
      axi_rsp.w_ready  <= wr_q.size() != 0 && percent(70);

      if (!axi_rsp.b_valid || axi_req.b_ready) begin
        axi_rsp.b_valid <= b_q.size() != 0 && percent(70);
        axi_rsp.b.id    <= (b_q.size() != 0) ? b_q[0] : '0;
        axi_rsp.b.resp  <= SHM_AXI_OKAY;
        axi_rsp.b.user  <= 5'($urandom_range(31, 1));
      end

      if (!axi_rsp.r_valid || axi_req.r_ready) begin
        axi_rsp.r_valid <= rd_q.size() != 0 && percent(70);
        if (rd_q.size() != 0) begin
          axi_rsp.r.id   <= rd_q[0].id;
          axi_rsp.r.data <= mem_rd128(beat_addr(rd_q[0], rd_beat));
          axi_rsp.r.last <= rd_beat == rd_q[0].beats - 1;
        end
        axi_rsp.r.resp <= SHM_AXI_OKAY;
        axi_rsp.r.user <= 7'($urandom_range(127, 1));
      end
    end
  end

  // ===========================================================================
  // Further fields and fixed attributes, in every valid cycle
  // ===========================================================================

  int unsigned aw_checked;
  int unsigned ar_checked;
  int unsigned w_checked;

  function automatic void check_attr(string channel, logic [2:0] size, logic [1:0] burst,
                                     logic lock, logic [3:0] cache, logic [2:0] prot,
                                     logic [3:0] qos);
    if (size != 3'd4 || burst != SHM_AXI_INCR || lock || cache != 4'b0011 || prot != '0 || qos != '0) begin
      fail($sformatf("%s size %0d burst %0d lock %0d cache %b prot %0d qos %0d", channel, size,
                     burst, lock, cache, prot, qos));
    end
  endfunction

  always @(posedge clk) begin
    if (rst_ni) begin
      if (axi_req.aw_valid) begin
        aw_checked++;
        if (axi_req.aw.region != '0 || axi_req.aw.user != '0) begin
          fail($sformatf("AW region 0x%0h user 0x%0h", axi_req.aw.region, axi_req.aw.user));
        end
        check_attr("AW", axi_req.aw.size, axi_req.aw.burst, axi_req.aw.lock, axi_req.aw.cache,
                   axi_req.aw.prot, axi_req.aw.qos);
      end
      if (axi_req.ar_valid) begin
        ar_checked++;
        if (axi_req.ar.region != '0 || axi_req.ar.user != '0) begin
          fail($sformatf("AR region 0x%0h user 0x%0h", axi_req.ar.region, axi_req.ar.user));
        end
        check_attr("AR", axi_req.ar.size, axi_req.ar.burst, axi_req.ar.lock, axi_req.ar.cache,
                   axi_req.ar.prot, axi_req.ar.qos);
      end
      if (axi_req.w_valid) begin
        w_checked++;
        if (axi_req.w.user != '0) fail($sformatf("W user 0x%0h", axi_req.w.user));
      end
      if (lite_rsp.b_valid && lite_rsp.b_user != '0) fail($sformatf("Lite B user 0x%0h", lite_rsp.b_user));
      if (lite_rsp.r_valid && lite_rsp.r.user != '0) fail($sformatf("Lite R user 0x%0h", lite_rsp.r.user));
    end
  end

  int unsigned irq_rises;
  logic        irq_q;

  always @(posedge clk) begin
    irq_q <= irq;
    if (rst_ni && irq && !irq_q) irq_rises++;
  end

  // ===========================================================================
  // Register driver
  // ===========================================================================

  // prot and user take random values on every access
  task automatic lite_write(input logic [31:0] addr, input logic [31:0] data);
    bit aw_done;
    bit w_done;
    lite_req.aw_valid <= 1'b1;
    lite_req.aw.addr  <= addr;
    lite_req.aw.prot  <= 3'($urandom);
    lite_req.aw.user  <= 4'($urandom);
    lite_req.w_valid  <= 1'b1;
    lite_req.w.data   <= data;
    lite_req.w.strb   <= 4'hF;
    lite_req.w.user   <= 4'($urandom);
    aw_done = 1'b0;
    w_done  = 1'b0;
    do begin
      @(posedge clk);
      if (lite_req.aw_valid && lite_rsp.aw_ready) begin
        aw_done = 1'b1;
        lite_req.aw_valid <= 1'b0;
      end
      if (lite_req.w_valid && lite_rsp.w_ready) begin
        w_done = 1'b1;
        lite_req.w_valid <= 1'b0;
      end
    end while (!(aw_done && w_done));
    lite_req.b_ready <= 1'b1;
    do @(posedge clk); while (!lite_rsp.b_valid);
    lite_req.b_ready <= 1'b0;
    check_eq($sformatf("write 0x%03h response", addr), 32'(lite_rsp.b_resp), 32'(SHM_AXI_OKAY));
  endtask

  task automatic lite_read(input logic [31:0] addr, output logic [31:0] data);
    lite_req.ar_valid <= 1'b1;
    lite_req.ar.addr  <= addr;
    lite_req.ar.prot  <= 3'($urandom);
    lite_req.ar.user  <= 2'($urandom);
    do @(posedge clk); while (!lite_rsp.ar_ready);
    lite_req.ar_valid <= 1'b0;
    lite_req.r_ready  <= 1'b1;
    do @(posedge clk); while (!lite_rsp.r_valid);
    lite_req.r_ready <= 1'b0;
    data = lite_rsp.r.data;
    check_eq($sformatf("read 0x%03h response", addr), 32'(lite_rsp.r.resp), 32'(SHM_AXI_OKAY));
  endtask

  task automatic read_check(input logic [31:0] addr, input logic [31:0] expected, input string name);
    logic [31:0] data;
    lite_read(addr, data);
    check_eq(name, data, expected);
  endtask

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  logic [ 7:0] types  [Jobs] = '{SHM_DESC_NOP, SHM_DESC_FENCE, SHM_DESC_NOP};
  logic [31:0] cookies[Jobs];

  initial begin
    logic [31:0] data;
    int unsigned waited;

    rst_ni   = 1'b0;
    lite_req = '0;
    repeat (4) @(posedge clk);
    rst_ni <= 1'b1;

    // identity
    read_check(ID, 32'h5348_4D53, "ID");
    read_check(VERSION, 32'h0001_0001, "VERSION");
    read_check(BUILD_REG, (BUILD == 0) ? 32'h0008_2002 : 32'h0008_0801, "BUILD");
    read_check(STATUS, 32'h1, "STATUS after reset");

    // descriptors with random reserved words, and a marked completion ring
    for (int j = 0; j < Jobs; j++) begin
      cookies[j] = $urandom;
      mem_wr32(DescBase + 64 * j, 32'(types[j]));
      mem_wr32(DescBase + 64 * j + 4, cookies[j]);
      for (int w = 2; w < 16; w++) mem_wr32(DescBase + 64 * j + 4 * w, $urandom);
    end
    for (int b = 0; b < (16 << CplLog); b++) mem[CplBase+b] = 8'hA5;

    // maintenance ring of 4 entries, completion ring of 4 entries
    lite_write(CPL_BASE, CplBase);
    lite_write(CPL_SIZE, CplLog);
    lite_write(CPL_CTRL, 32'h1);
    lite_write(IRQ_ENABLE, 32'h1);
    lite_write(RING_BASE, DescBase);
    lite_write(RING_SIZE, 32'd2);
    lite_write(RING_CTRL, 32'h1);
    lite_write(CTRL, 32'h1);
    read_check(CPL_BASE, CplBase, "CPL_BASE");
    read_check(RING_BASE, DescBase, "RING_BASE");
    lite_write(RING_PROD, Jobs);

    // every record written
    waited = 0;
    do begin
      lite_read(CPL_PROD, data);
      waited++;
    end while (data != Jobs && waited < 200);
    check_eq("CPL_PROD", data, Jobs);
    if (irq_rises == 0) fail("no interrupt");
    read_check(IRQ_STATUS, 32'h1, "IRQ_STATUS");
    read_check(RING_CONS, Jobs, "RING_CONS");
    read_check(ERR_STATUS, 32'h0, "ERR_STATUS");

    // records: cookie, index, ring 3, COOKIE_VALID, phase 1, OK, no counts, no failing index
    for (int j = 0; j < Jobs; j++) begin
      check_eq($sformatf("record %0d word 0", j), mem_rd32(CplBase + 16 * j), cookies[j]);
      check_eq($sformatf("record %0d word 1", j), mem_rd32(CplBase + 16 * j + 4),
               32'(j) | (32'd3 << 16) | (32'd1 << 30) | (32'd1 << 31));
      check_eq($sformatf("record %0d word 2", j), mem_rd32(CplBase + 16 * j + 8), 32'h0);
      check_eq($sformatf("record %0d word 3", j), mem_rd32(CplBase + 16 * j + 12), 32'h00FF_0000);
    end
    check_eq("unused completion entry", mem_rd32(CplBase + 16 * Jobs), 32'hA5A5_A5A5);

    // the interrupt clears with its status
    lite_write(IRQ_STATUS, 32'h1);
    repeat (3) @(posedge clk);
    if (irq) fail("interrupt still high after IRQ_STATUS was cleared");
    read_check(STATUS, 32'h1, "STATUS at the end");

    // bursts on the master
    foreach (aw_log[i]) begin
      if (aw_log[i].id != 4'd3 || aw_log[i].beats != 1 || aw_log[i].addr != CplBase + 16 * i) begin
        fail($sformatf("AW %0d: ID %0d, %0d beats at 0x%08h", i, aw_log[i].id, aw_log[i].beats,
                       aw_log[i].addr));
      end
    end
    foreach (ar_log[i]) begin
      if (ar_log[i].id != 4'd0 || ar_log[i].addr < DescBase || ar_log[i].addr >= DescBase + 64 * Jobs) begin
        fail($sformatf("AR %0d: ID %0d at 0x%08h", i, ar_log[i].id, ar_log[i].addr));
      end
    end
    check_eq("AW bursts", aw_log.size(), Jobs);
    check_eq("W beats", w_beats, Jobs);
    if (ar_log.size() == 0) fail("no descriptor read");
    $display("checked AW in %0d cycles, AR in %0d, W in %0d; %0d reads, %0d writes, %0d interrupts",
             aw_checked, ar_checked, w_checked, ar_log.size(), aw_log.size(), irq_rises);

    if (errors == 0) begin
      $display("PASS");
      $finish;
    end else begin
      $display("FAIL %0d errors", errors);
      $fatal(1, "tb_types failed");
    end
  end

endmodule
